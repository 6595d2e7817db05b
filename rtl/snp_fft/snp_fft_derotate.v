// Search window derotator

module snp_fft_derotate #(
    parameter WORD_DEPTH = 4,
    parameter WORD_COUNT_WIDTH = 3
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        test_en,
    input  wire                        srst,
    input  wire                        head_valid,
    input  wire [                31:0] head_inc,
    input  wire [                11:0] head_offset,
    input  wire                        head_take,
    input  wire                        head_pop,
    output reg                         phase_ready,
    input  wire                        in_valid,
    input  wire [                63:0] in_data,
    output wire                        in_room,
    input  wire [WORD_COUNT_WIDTH-1:0] word_count,
    output wire                        out_valid,
    output wire [                63:0] out_data,
    output wire                        busy
);

  `include "snp_defs.vh"
  `include "snp_fft_defs.vh"

  localparam integer PRODUCT_W = 2 * SNP_SAMPLE_W;
  localparam integer SUM_W = PRODUCT_W + 2;
  localparam integer IN_DEPTH = 2;
  localparam integer IN_COUNT_WIDTH = 2;
  localparam integer OFFSET_W = SNP_FFT_ROT_OFFSET_W;
  localparam integer INDEX_W = SNP_FFT_ROT_INDEX_W;
  localparam [31:0] WORD_DEPTH_WORD = WORD_DEPTH;
  localparam [WORD_COUNT_WIDTH:0] WORD_LIMIT = WORD_DEPTH_WORD[WORD_COUNT_WIDTH:0];
  localparam [SNP_PHASE_W-1:0] PHASE_HALF_STEP = 32'h0020_0000;
  localparam [3:0] STEP_LAST = OFFSET_W[3:0] - 4'd1;
  localparam signed [SUM_W-1:0] ROUND_15 = 34'sd16384;

  `include "snp_fe_math.vh"

  // Start phase of the head request, rot_inc * rot_offset by shift and add, top bit first
  reg [SNP_PHASE_W-1:0] rot_start;
  reg [3:0] rot_step;
  wire rot_iterate = head_valid && !phase_ready && !srst;
  wire [OFFSET_W-1:0] rot_offset_bits = head_offset >> (STEP_LAST - rot_step);
  wire [SNP_PHASE_W-1:0] rot_partial = rot_step == 4'd0 ? {SNP_PHASE_W{1'b0}} :
      {rot_start[SNP_PHASE_W-2:0], 1'b0};
  wire [SNP_PHASE_W-1:0] rot_start_next = rot_partial +
      (rot_offset_bits[0] ? head_inc : {SNP_PHASE_W{1'b0}});
  wire rot_start_clk;

  snp_clk_gate u_gate_start (
      .clk    (clk),
      .en     (rot_iterate),
      .test_en(test_en),
      .gclk   (rot_start_clk)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_step    <= 4'd0;
      phase_ready <= 1'b0;
    end else if (srst || head_pop) begin
      rot_step    <= 4'd0;
      phase_ready <= 1'b0;
    end else if (rot_iterate) begin
      rot_step <= rot_step + 4'd1;
      if (rot_step == STEP_LAST) begin
        phase_ready <= 1'b1;
      end
    end
  end

  always @(posedge rot_start_clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_start <= {SNP_PHASE_W{1'b0}};
    end else begin
      rot_start <= rot_start_next;
    end
  end

  // Buffer words waiting for the multipliers
  wire rot_in_full;
  wire rot_in_empty;
  wire [63:0] rot_in_word;
  wire [IN_COUNT_WIDTH-1:0] rot_in_count;
  reg rot_s1;
  reg rot_s2;
  reg rot_s3;
  reg rot_s4;
  wire [2:0] rot_inflight = {2'b00, rot_s1} + {2'b00, rot_s2} + {2'b00, rot_s3} + {2'b00, rot_s4};
  wire                      rot_out_room = {1'b0, word_count} + {{(WORD_COUNT_WIDTH - 2) {1'b0}},
      rot_inflight} < WORD_LIMIT;
  wire rot_pop = !rot_in_empty && !rot_s1 && rot_out_room && !srst;

  snp_fifo #(
      .WIDTH      (SNP_PAIR_W),
      .DEPTH      (IN_DEPTH),
      .COUNT_WIDTH(IN_COUNT_WIDTH)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_en  (test_en),
      .clr      (srst),
      .push     (in_valid),
      .push_data(in_data),
      .full     (rot_in_full),
      .pop      (rot_pop),
      .pop_data (rot_in_word),
      .empty    (rot_in_empty),
      .count    (rot_in_count)
  );

  assign in_room = {1'b0, rot_in_count} + {2'b00, in_valid} < IN_DEPTH[2:0];

  // Phase of the next word, loaded once per request
  reg  [SNP_PHASE_W-1:0] rot_phase;
  reg  [SNP_PHASE_W-1:0] rot_inc;
  wire [SNP_PHASE_W-1:0] rot_phase_round = rot_phase + PHASE_HALF_STEP;
  wire                   rot_phase_load = head_take || rot_pop;
  wire                   rot_phase_clk;
  wire                   rot_inc_clk;

  snp_clk_gate u_gate_phase (
      .clk    (clk),
      .en     (rot_phase_load),
      .test_en(test_en),
      .gclk   (rot_phase_clk)
  );

  snp_clk_gate u_gate_inc (
      .clk    (clk),
      .en     (head_take),
      .test_en(test_en),
      .gclk   (rot_inc_clk)
  );

  always @(posedge rot_phase_clk) begin
    rot_phase <= head_take ? rot_start : rot_phase + rot_inc;
  end

  always @(posedge rot_inc_clk) begin
    rot_inc <= head_inc;
  end

  // Sine and cosine of the popped word, held for both antennas
  wire               rot_table_clk;
  wire signed [15:0] rot_cos;
  wire signed [15:0] rot_sin;

  snp_clk_gate u_gate_table (
      .clk    (clk),
      .en     (rot_pop),
      .test_en(test_en),
      .gclk   (rot_table_clk)
  );

  snp_sincos u_sincos (
      .clk  (rot_table_clk),
      .phase(rot_phase_round[SNP_PHASE_W-1-:INDEX_W]),
      .cos  (rot_cos),
      .sin  (rot_sin)
  );

  // Stage valids, antenna 0 in s1 and s3, antenna 1 in s2 and s4
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_s1 <= 1'b0;
      rot_s2 <= 1'b0;
      rot_s3 <= 1'b0;
      rot_s4 <= 1'b0;
    end else if (srst) begin
      rot_s1 <= 1'b0;
      rot_s2 <= 1'b0;
      rot_s3 <= 1'b0;
      rot_s4 <= 1'b0;
    end else begin
      rot_s1 <= rot_pop;
      rot_s2 <= rot_s1;
      rot_s3 <= rot_s2;
      rot_s4 <= rot_s3;
    end
  end

  // Multiplier operands, antenna 0 on the pop and antenna 1 a cycle later
  reg signed [SNP_SAMPLE_W-1:0] rot_x_re;
  reg signed [SNP_SAMPLE_W-1:0] rot_x_im;
  reg        [            31:0] rot_hold;
  wire                          rot_operand_load = rot_pop || rot_s1;
  wire                          rot_operand_clk;
  wire                          rot_hold_clk;

  snp_clk_gate u_gate_operand (
      .clk    (clk),
      .en     (rot_operand_load),
      .test_en(test_en),
      .gclk   (rot_operand_clk)
  );

  snp_clk_gate u_gate_hold (
      .clk    (clk),
      .en     (rot_pop),
      .test_en(test_en),
      .gclk   (rot_hold_clk)
  );

  always @(posedge rot_operand_clk) begin
    if (rot_pop) begin
      rot_x_re <= rot_in_word[SNP_PAIR_A0_I_LSB+:SNP_SAMPLE_W];
      rot_x_im <= rot_in_word[SNP_PAIR_A0_Q_LSB+:SNP_SAMPLE_W];
    end else begin
      rot_x_re <= rot_hold[0+:SNP_SAMPLE_W];
      rot_x_im <= rot_hold[SNP_SAMPLE_W+:SNP_SAMPLE_W];
    end
  end

  always @(posedge rot_hold_clk) begin
    rot_hold <= rot_in_word[SNP_PAIR_A1_I_LSB+:2*SNP_SAMPLE_W];
  end

  // Products, clocked from the first operand to the last result. Each product is formed by
  // two snp_mul, on the unsigned low byte and the signed high byte of the table value, which
  // keeps the first multiplier stage within the clock at the slow corner. The sum is exact.
  localparam integer LOW_WIDTH = SNP_SAMPLE_W / 2;
  localparam integer HIGH_WIDTH = SNP_SAMPLE_W - LOW_WIDTH;
  localparam integer LOW_PRODUCT_W = SNP_SAMPLE_W + LOW_WIDTH + 1;
  localparam integer HIGH_PRODUCT_W = SNP_SAMPLE_W + HIGH_WIDTH;

  wire                             rot_mul_load = rot_s1 || rot_s2 || rot_s3;
  wire                             rot_mul_clk;
  wire signed [       LOW_WIDTH:0] rot_cos_low = {1'b0, rot_cos[LOW_WIDTH-1:0]};
  wire signed [       LOW_WIDTH:0] rot_sin_low = {1'b0, rot_sin[LOW_WIDTH-1:0]};
  wire signed [    HIGH_WIDTH-1:0] rot_cos_high = rot_cos[SNP_SAMPLE_W-1:LOW_WIDTH];
  wire signed [    HIGH_WIDTH-1:0] rot_sin_high = rot_sin[SNP_SAMPLE_W-1:LOW_WIDTH];
  wire signed [ LOW_PRODUCT_W-1:0] rot_re_cos_low;
  wire signed [ LOW_PRODUCT_W-1:0] rot_im_sin_low;
  wire signed [ LOW_PRODUCT_W-1:0] rot_im_cos_low;
  wire signed [ LOW_PRODUCT_W-1:0] rot_re_sin_low;
  wire signed [HIGH_PRODUCT_W-1:0] rot_re_cos_high;
  wire signed [HIGH_PRODUCT_W-1:0] rot_im_sin_high;
  wire signed [HIGH_PRODUCT_W-1:0] rot_im_cos_high;
  wire signed [HIGH_PRODUCT_W-1:0] rot_re_sin_high;

  snp_clk_gate u_gate_mul (
      .clk    (clk),
      .en     (rot_mul_load),
      .test_en(test_en),
      .gclk   (rot_mul_clk)
  );

  snp_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(LOW_WIDTH + 1)
  ) u_mul_re_cos_low (
      .clk(rot_mul_clk),
      .a  (rot_x_re),
      .b  (rot_cos_low),
      .p  (rot_re_cos_low)
  );

  snp_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(HIGH_WIDTH)
  ) u_mul_re_cos_high (
      .clk(rot_mul_clk),
      .a  (rot_x_re),
      .b  (rot_cos_high),
      .p  (rot_re_cos_high)
  );

  snp_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(LOW_WIDTH + 1)
  ) u_mul_im_sin_low (
      .clk(rot_mul_clk),
      .a  (rot_x_im),
      .b  (rot_sin_low),
      .p  (rot_im_sin_low)
  );

  snp_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(HIGH_WIDTH)
  ) u_mul_im_sin_high (
      .clk(rot_mul_clk),
      .a  (rot_x_im),
      .b  (rot_sin_high),
      .p  (rot_im_sin_high)
  );

  snp_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(LOW_WIDTH + 1)
  ) u_mul_im_cos_low (
      .clk(rot_mul_clk),
      .a  (rot_x_im),
      .b  (rot_cos_low),
      .p  (rot_im_cos_low)
  );

  snp_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(HIGH_WIDTH)
  ) u_mul_im_cos_high (
      .clk(rot_mul_clk),
      .a  (rot_x_im),
      .b  (rot_cos_high),
      .p  (rot_im_cos_high)
  );

  snp_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(LOW_WIDTH + 1)
  ) u_mul_re_sin_low (
      .clk(rot_mul_clk),
      .a  (rot_x_re),
      .b  (rot_sin_low),
      .p  (rot_re_sin_low)
  );

  snp_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(HIGH_WIDTH)
  ) u_mul_re_sin_high (
      .clk(rot_mul_clk),
      .a  (rot_x_re),
      .b  (rot_sin_high),
      .p  (rot_re_sin_high)
  );

  // Join the byte products
  function signed [SUM_W-1:0] join_bytes;
    input signed [HIGH_PRODUCT_W-1:0] high;
    input signed [LOW_PRODUCT_W-1:0] low;
    begin
      join_bytes = {{(SUM_W - HIGH_PRODUCT_W - LOW_WIDTH) {high[HIGH_PRODUCT_W-1]}}, high,
                    {LOW_WIDTH{1'b0}}} + {{(SUM_W - LOW_PRODUCT_W) {low[LOW_PRODUCT_W-1]}}, low};
    end
  endfunction

  // Multiply by exp(-j phase), round and saturate
  wire signed [         SUM_W-1:0] rot_re_cos = join_bytes(rot_re_cos_high, rot_re_cos_low);
  wire signed [         SUM_W-1:0] rot_im_sin = join_bytes(rot_im_sin_high, rot_im_sin_low);
  wire signed [         SUM_W-1:0] rot_im_cos = join_bytes(rot_im_cos_high, rot_im_cos_low);
  wire signed [         SUM_W-1:0] rot_re_sin = join_bytes(rot_re_sin_high, rot_re_sin_low);
  wire signed [         SUM_W-1:0] rot_sum_re = rot_re_cos + rot_im_sin + ROUND_15;
  wire signed [         SUM_W-1:0] rot_sum_im = rot_im_cos - rot_re_sin + ROUND_15;
  wire signed [  SNP_SAMPLE_W-1:0] rot_y_re = sat16(rot_sum_re >>> 15);
  wire signed [  SNP_SAMPLE_W-1:0] rot_y_im = sat16(rot_sum_im >>> 15);

  // Hold antenna 0 until antenna 1 completes the word
  reg         [2*SNP_SAMPLE_W-1:0] rot_ant0;
  wire                             rot_ant0_clk;

  snp_clk_gate u_gate_ant0 (
      .clk    (clk),
      .en     (rot_s3),
      .test_en(test_en),
      .gclk   (rot_ant0_clk)
  );

  always @(posedge rot_ant0_clk) begin
    rot_ant0 <= {rot_y_im, rot_y_re};
  end

  assign out_valid = rot_s4;
  assign out_data  = {rot_y_im, rot_y_re, rot_ant0};
  assign busy      = !rot_in_empty || in_valid || rot_s1 || rot_s2 || rot_s3 || rot_s4;

endmodule

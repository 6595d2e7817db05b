// FFT twiddle rotation

module snp_fft_rotate #(
    parameter LOG2_BLOCK = 9,
    parameter [9:0] COUNT_INIT = 10'd0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        srst,
    input  wire        in_valid,
    input  wire [20:0] in_re,
    input  wire [20:0] in_im,
    input  wire        in_inverse,
    output wire        out_valid,
    output wire [20:0] out_re,
    output wire [20:0] out_im,
    output wire        out_inverse,
    output wire        busy
);

  `include "snp_defs.vh"
  `include "snp_fft_defs.vh"

  localparam integer DATA_WIDTH = SNP_FFT_INTERNAL_W;
  localparam integer TWIDDLE_WIDTH = SNP_FFT_TWIDDLE_W;
  localparam integer FRACTION = SNP_FFT_TWIDDLE_FRAC;
  localparam integer PRODUCT_WIDTH = DATA_WIDTH + TWIDDLE_WIDTH;
  localparam integer LOW_WIDTH = TWIDDLE_WIDTH / 2;
  localparam integer HIGH_WIDTH = TWIDDLE_WIDTH - LOW_WIDTH;
  localparam integer LOW_PRODUCT_WIDTH = DATA_WIDTH + LOW_WIDTH + 1;
  localparam integer HIGH_PRODUCT_WIDTH = DATA_WIDTH + HIGH_WIDTH;
  localparam integer HIGH_MSB = HIGH_PRODUCT_WIDTH - 1;
  localparam integer LOW_MSB = LOW_PRODUCT_WIDTH - 1;
  localparam integer LOW_EXTEND = PRODUCT_WIDTH - LOW_PRODUCT_WIDTH;
  localparam integer INDEX_WIDTH = LOG2_BLOCK - 2;
  localparam integer SPREAD = SNP_FFT_LOG2N - LOG2_BLOCK;
  localparam integer STAGES = 6;
  localparam [9:0] COUNT_ONE = 10'd1;
  localparam [1:0] QUARTER_ONE = 2'd1;
  localparam [1:0] QUARTER_TWO = 2'd2;
  localparam [1:0] QUARTER_THREE = 2'd3;
  localparam [8:0] ANGLE_ZERO = 9'd0;
  localparam [DATA_WIDTH-1:0] ROUND_ONE = 1;

  reg [9:0] fft_count;
  wire [8:0] fft_sample = fft_count[9:1];
  wire [1:0] fft_quarter = fft_sample[LOG2_BLOCK-1:LOG2_BLOCK-2];
  wire [INDEX_WIDTH-1:0] fft_index = fft_sample[INDEX_WIDTH-1:0];
  wire [INDEX_WIDTH:0] fft_index_double = {fft_index, 1'b0};
  wire [INDEX_WIDTH+1:0] fft_power;
  wire [8:0] fft_angle;

  // Stage registers
  reg [STAGES-1:0] fft_valid;
  reg [STAGES-1:0] fft_inverse;
  reg [STAGES-1:0] fft_trivial;
  reg [DATA_WIDTH-1:0] fft_re_s1;
  reg [DATA_WIDTH-1:0] fft_im_s1;
  reg [DATA_WIDTH-1:0] fft_re_s2;
  reg [DATA_WIDTH-1:0] fft_im_s2;
  reg [DATA_WIDTH-1:0] fft_re_s3;
  reg [DATA_WIDTH-1:0] fft_im_s3;
  reg [DATA_WIDTH-1:0] fft_re_s4;
  reg [DATA_WIDTH-1:0] fft_im_s4;
  reg [DATA_WIDTH-1:0] fft_re_s5;
  reg [DATA_WIDTH-1:0] fft_im_s5;
  reg [DATA_WIDTH-1:0] fft_re_s6;
  reg [DATA_WIDTH-1:0] fft_im_s6;
  reg [8:0] fft_angle_s1;
  reg [6:0] fft_table_index;
  reg [1:0] fft_table_quarter;
  wire signed [TWIDDLE_WIDTH-1:0] fft_table_cosine;
  wire signed [TWIDDLE_WIDTH-1:0] fft_table_sine;
  reg signed [TWIDDLE_WIDTH-1:0] fft_cosine;
  reg signed [TWIDDLE_WIDTH-1:0] fft_sine;
  reg signed [TWIDDLE_WIDTH-1:0] fft_w_re_s2;
  reg signed [TWIDDLE_WIDTH-1:0] fft_w_im_s2;
  reg signed [TWIDDLE_WIDTH-1:0] fft_w_re_copy_s2;
  reg signed [TWIDDLE_WIDTH-1:0] fft_w_im_copy_s2;
  wire signed [TWIDDLE_WIDTH-1:0] fft_w_im;
  reg signed [DATA_WIDTH-1:0] fft_mul_re_s2;
  reg signed [DATA_WIDTH-1:0] fft_mul_im_s2;
  wire signed [LOW_WIDTH:0] fft_w_re_low = {1'b0, fft_w_re_s2[LOW_WIDTH-1:0]};
  wire signed [LOW_WIDTH:0] fft_w_im_low = {1'b0, fft_w_im_s2[LOW_WIDTH-1:0]};
  wire signed [HIGH_WIDTH-1:0] fft_w_re_high = fft_w_re_s2[TWIDDLE_WIDTH-1:LOW_WIDTH];
  wire signed [HIGH_WIDTH-1:0] fft_w_im_high = fft_w_im_s2[TWIDDLE_WIDTH-1:LOW_WIDTH];
  wire signed [LOW_WIDTH:0] fft_w_re_copy_low = {1'b0, fft_w_re_copy_s2[LOW_WIDTH-1:0]};
  wire signed [LOW_WIDTH:0] fft_w_im_copy_low = {1'b0, fft_w_im_copy_s2[LOW_WIDTH-1:0]};
  wire signed [HIGH_WIDTH-1:0] fft_w_re_copy_high = fft_w_re_copy_s2[TWIDDLE_WIDTH-1:LOW_WIDTH];
  wire signed [HIGH_WIDTH-1:0] fft_w_im_copy_high = fft_w_im_copy_s2[TWIDDLE_WIDTH-1:LOW_WIDTH];
  wire signed [LOW_PRODUCT_WIDTH-1:0] fft_low_rr;
  wire signed [LOW_PRODUCT_WIDTH-1:0] fft_low_ii;
  wire signed [LOW_PRODUCT_WIDTH-1:0] fft_low_ri;
  wire signed [LOW_PRODUCT_WIDTH-1:0] fft_low_ir;
  wire signed [HIGH_PRODUCT_WIDTH-1:0] fft_high_rr;
  wire signed [HIGH_PRODUCT_WIDTH-1:0] fft_high_ii;
  wire signed [HIGH_PRODUCT_WIDTH-1:0] fft_high_ri;
  wire signed [HIGH_PRODUCT_WIDTH-1:0] fft_high_ir;
  reg signed [PRODUCT_WIDTH:0] fft_sum_re_s5;
  reg signed [PRODUCT_WIDTH:0] fft_sum_im_s5;

  // Count frame positions of the incoming data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_count <= COUNT_INIT;
    end else if (srst) begin
      fft_count <= COUNT_INIT;
    end else if (in_valid) begin
      fft_count <= fft_count + COUNT_ONE;
    end
  end

  // Twiddle power i r for quarter r order 0, 2, 1, 3
  assign fft_power = fft_quarter == QUARTER_ONE ? {1'b0, fft_index_double} :
      fft_quarter == QUARTER_TWO ? {2'b00, fft_index} :
      fft_quarter == QUARTER_THREE ? {1'b0, fft_index_double} + {2'b00, fft_index} :
      {(INDEX_WIDTH + 2) {1'b0}};

  generate
    if (SPREAD > 0) begin : g_spread
      assign fft_angle = {fft_power, {SPREAD{1'b0}}};
    end else begin : g_no_spread
      assign fft_angle = fft_power;
    end
  endgenerate

  // Valid, direction and bypass flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_valid <= {STAGES{1'b0}};
    end else if (srst) begin
      fft_valid <= {STAGES{1'b0}};
    end else begin
      fft_valid <= {fft_valid[STAGES-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    fft_inverse <= {fft_inverse[STAGES-2:0], in_inverse};
    fft_trivial <= {fft_trivial[STAGES-2:0], fft_angle == ANGLE_ZERO};
  end

  // Stage gates. Data that bypasses the multipliers loads only for a
  // trivial twiddle, and the multiplier path only for a real rotation.
  wire fft_s1_load = in_valid;
  wire fft_bypass_s2_load = fft_valid[0] && fft_trivial[0];
  wire fft_bypass_s3_load = fft_valid[1] && fft_trivial[1];
  wire fft_bypass_s4_load = fft_valid[2] && fft_trivial[2];
  wire fft_bypass_s5_load = fft_valid[3] && fft_trivial[3];
  wire fft_operand_load = fft_valid[0] && !fft_trivial[0];
  wire fft_product_load = fft_valid[1] && !fft_trivial[1] || fft_valid[2] && !fft_trivial[2];
  wire fft_sum_load = fft_valid[3] && !fft_trivial[3];
  wire fft_s6_load = fft_valid[4];
  wire fft_s1_clk;
  wire fft_bypass_s2_clk;
  wire fft_bypass_s3_clk;
  wire fft_bypass_s4_clk;
  wire fft_bypass_s5_clk;
  wire fft_operand_clk;
  wire fft_product_clk;
  wire fft_sum_clk;
  wire fft_s6_clk;

  snp_clk_gate u_gate_s1 (
      .clk    (clk),
      .en     (fft_s1_load),
      .test_en(test_en),
      .gclk   (fft_s1_clk)
  );

  snp_clk_gate u_gate_bypass_s2 (
      .clk    (clk),
      .en     (fft_bypass_s2_load),
      .test_en(test_en),
      .gclk   (fft_bypass_s2_clk)
  );

  snp_clk_gate u_gate_bypass_s3 (
      .clk    (clk),
      .en     (fft_bypass_s3_load),
      .test_en(test_en),
      .gclk   (fft_bypass_s3_clk)
  );

  snp_clk_gate u_gate_bypass_s4 (
      .clk    (clk),
      .en     (fft_bypass_s4_load),
      .test_en(test_en),
      .gclk   (fft_bypass_s4_clk)
  );

  snp_clk_gate u_gate_bypass_s5 (
      .clk    (clk),
      .en     (fft_bypass_s5_load),
      .test_en(test_en),
      .gclk   (fft_bypass_s5_clk)
  );

  snp_clk_gate u_gate_operand (
      .clk    (clk),
      .en     (fft_operand_load),
      .test_en(test_en),
      .gclk   (fft_operand_clk)
  );

  snp_clk_gate u_gate_product (
      .clk    (clk),
      .en     (fft_product_load),
      .test_en(test_en),
      .gclk   (fft_product_clk)
  );

  snp_clk_gate u_gate_sum (
      .clk    (clk),
      .en     (fft_sum_load),
      .test_en(test_en),
      .gclk   (fft_sum_clk)
  );

  snp_clk_gate u_gate_s6 (
      .clk    (clk),
      .en     (fft_s6_load),
      .test_en(test_en),
      .gclk   (fft_s6_clk)
  );

  // Register the angle
  always @(posedge fft_s1_clk) begin
    fft_re_s1 <= in_re;
    fft_im_s1 <= in_im;
    fft_angle_s1 <= fft_angle;
  end

  // Unfold the quarter-wave table
  always @(*) begin
    fft_table_quarter = fft_angle_s1[8:7];
    fft_table_index   = fft_angle_s1[6:0];
  end

  snp_fft_twiddle u_twiddle (
      .index (fft_table_index),
      .cosine(fft_table_cosine),
      .sine  (fft_table_sine)
  );

  always @(*) begin
    case (fft_table_quarter)
      QUARTER_ONE: begin
        fft_cosine = -fft_table_sine;
        fft_sine   = fft_table_cosine;
      end
      QUARTER_TWO: begin
        fft_cosine = -fft_table_cosine;
        fft_sine   = -fft_table_sine;
      end
      QUARTER_THREE: begin
        fft_cosine = fft_table_sine;
        fft_sine   = -fft_table_cosine;
      end
      default: begin
        fft_cosine = fft_table_cosine;
        fft_sine   = fft_table_sine;
      end
    endcase
  end

  assign fft_w_im = fft_inverse[0] ? fft_sine : -fft_sine;

  // Load the multiplier operands only for a real rotation
  always @(posedge fft_bypass_s2_clk) begin
    fft_re_s2 <= fft_re_s1;
    fft_im_s2 <= fft_im_s1;
  end

  always @(posedge fft_operand_clk) begin
    fft_mul_re_s2 <= fft_re_s1;
    fft_mul_im_s2 <= fft_im_s1;
  end

  // Keep every twiddle bit in a flop of its own. Block 8 has only four
  // twiddles, so many bits are equal, and synthesis merged them into one
  // flop that drove over 300 multiplier inputs. The load condition stays
  // inside the gated block on purpose, because the hold path through each
  // flop's own output is what stops the merge. The copies give the cross
  // products twiddle flops of their own, which halves the fanout of each bit.
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < TWIDDLE_WIDTH; bit_index = bit_index + 1) begin : g_twiddle
      (* keep *)
      always @(posedge fft_operand_clk) begin
        if (fft_operand_load) begin
          fft_w_re_s2[bit_index] <= fft_cosine[bit_index];
          fft_w_im_s2[bit_index] <= fft_w_im[bit_index];
          fft_w_re_copy_s2[bit_index] <= fft_cosine[bit_index];
          fft_w_im_copy_s2[bit_index] <= fft_w_im[bit_index];
        end
      end
    end
  endgenerate

  // Form the products in halves of the twiddle. A full 16-bit twiddle left
  // the first multiplier stage 1.5 ns over the period at the slow corner, and
  // the halves put at most five partial products in each first stage.
  snp_mul #(
      .A_WIDTH(DATA_WIDTH),
      .B_WIDTH(LOW_WIDTH + 1)
  ) u_mul_low_rr (
      .clk(fft_product_clk),
      .a  (fft_mul_re_s2),
      .b  (fft_w_re_low),
      .p  (fft_low_rr)
  );

  snp_mul #(
      .A_WIDTH(DATA_WIDTH),
      .B_WIDTH(LOW_WIDTH + 1)
  ) u_mul_low_ii (
      .clk(fft_product_clk),
      .a  (fft_mul_im_s2),
      .b  (fft_w_im_low),
      .p  (fft_low_ii)
  );

  snp_mul #(
      .A_WIDTH(DATA_WIDTH),
      .B_WIDTH(LOW_WIDTH + 1)
  ) u_mul_low_ri (
      .clk(fft_product_clk),
      .a  (fft_mul_re_s2),
      .b  (fft_w_im_copy_low),
      .p  (fft_low_ri)
  );

  snp_mul #(
      .A_WIDTH(DATA_WIDTH),
      .B_WIDTH(LOW_WIDTH + 1)
  ) u_mul_low_ir (
      .clk(fft_product_clk),
      .a  (fft_mul_im_s2),
      .b  (fft_w_re_copy_low),
      .p  (fft_low_ir)
  );

  snp_mul #(
      .A_WIDTH(DATA_WIDTH),
      .B_WIDTH(HIGH_WIDTH)
  ) u_mul_high_rr (
      .clk(fft_product_clk),
      .a  (fft_mul_re_s2),
      .b  (fft_w_re_high),
      .p  (fft_high_rr)
  );

  snp_mul #(
      .A_WIDTH(DATA_WIDTH),
      .B_WIDTH(HIGH_WIDTH)
  ) u_mul_high_ii (
      .clk(fft_product_clk),
      .a  (fft_mul_im_s2),
      .b  (fft_w_im_high),
      .p  (fft_high_ii)
  );

  snp_mul #(
      .A_WIDTH(DATA_WIDTH),
      .B_WIDTH(HIGH_WIDTH)
  ) u_mul_high_ri (
      .clk(fft_product_clk),
      .a  (fft_mul_re_s2),
      .b  (fft_w_im_copy_high),
      .p  (fft_high_ri)
  );

  snp_mul #(
      .A_WIDTH(DATA_WIDTH),
      .B_WIDTH(HIGH_WIDTH)
  ) u_mul_high_ir (
      .clk(fft_product_clk),
      .a  (fft_mul_im_s2),
      .b  (fft_w_re_copy_high),
      .p  (fft_high_ir)
  );

  // Carry the bypass data beside the multipliers
  always @(posedge fft_bypass_s3_clk) begin
    fft_re_s3 <= fft_re_s2;
    fft_im_s3 <= fft_im_s2;
  end

  always @(posedge fft_bypass_s4_clk) begin
    fft_re_s4 <= fft_re_s3;
    fft_im_s4 <= fft_im_s3;
  end

  always @(posedge fft_bypass_s5_clk) begin
    fft_re_s5 <= fft_re_s4;
    fft_im_s5 <= fft_im_s4;
  end

  // Add the products, the high halves weighted by the low half width
  wire [HIGH_PRODUCT_WIDTH:0] fft_high_re = {fft_high_rr[HIGH_MSB], fft_high_rr} -
      {fft_high_ii[HIGH_MSB], fft_high_ii};
  wire [HIGH_PRODUCT_WIDTH:0] fft_high_im = {fft_high_ri[HIGH_MSB], fft_high_ri} +
      {fft_high_ir[HIGH_MSB], fft_high_ir};
  wire [LOW_PRODUCT_WIDTH:0] fft_low_re = {fft_low_rr[LOW_MSB], fft_low_rr} -
      {fft_low_ii[LOW_MSB], fft_low_ii};
  wire [LOW_PRODUCT_WIDTH:0] fft_low_im = {fft_low_ri[LOW_MSB], fft_low_ri} +
      {fft_low_ir[LOW_MSB], fft_low_ir};

  always @(posedge fft_sum_clk) begin
    fft_sum_re_s5 <= {fft_high_re, {LOW_WIDTH{1'b0}}} +
        {{LOW_EXTEND{fft_low_re[LOW_PRODUCT_WIDTH]}}, fft_low_re};
    fft_sum_im_s5 <= {fft_high_im, {LOW_WIDTH{1'b0}}} +
        {{LOW_EXTEND{fft_low_im[LOW_PRODUCT_WIDTH]}}, fft_low_im};
  end

  // Round to the internal width, or bypass a twiddle of one
  always @(posedge fft_s6_clk) begin
    if (fft_trivial[4]) begin
      fft_re_s6 <= fft_re_s5;
      fft_im_s6 <= fft_im_s5;
    end else begin
      fft_re_s6 <= fft_sum_re_s5[FRACTION+DATA_WIDTH-1:FRACTION] +
          (fft_sum_re_s5[FRACTION-1] ? ROUND_ONE : {DATA_WIDTH{1'b0}});
      fft_im_s6 <= fft_sum_im_s5[FRACTION+DATA_WIDTH-1:FRACTION] +
          (fft_sum_im_s5[FRACTION-1] ? ROUND_ONE : {DATA_WIDTH{1'b0}});
    end
  end

  assign out_valid = fft_valid[STAGES-1];
  assign out_re = fft_re_s6;
  assign out_im = fft_im_s6;
  assign out_inverse = fft_inverse[STAGES-1];
  assign busy = |fft_valid;

endmodule

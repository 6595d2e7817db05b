// FFT cyclic-prefix correlator

module snp_fft_cp (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        srst,
    input  wire        early_valid,
    input  wire        late_valid,
    input  wire        late_mask,
    input  wire        late_last,
    input  wire [63:0] data,
    input  wire        pop,
    output wire        result_valid,
    output wire [39:0] result_re,
    output wire [39:0] result_im,
    output wire        room,
    output wire        busy
);

  `include "snp_defs.vh"

  localparam integer SAMPLE_WIDTH = SNP_SAMPLE_W;
  localparam integer PRODUCT_WIDTH = 2 * SAMPLE_WIDTH;
  localparam integer TERM_WIDTH = PRODUCT_WIDTH + 1;
  localparam integer SUM_WIDTH = 40;
  localparam integer RESULT_DEPTH = 4;
  localparam integer COUNT_WIDTH = 3;
  localparam [31:0] DEPTH_WORD = RESULT_DEPTH;
  localparam [COUNT_WIDTH-1:0] DEPTH_COUNT = DEPTH_WORD[COUNT_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] COUNT_ONE = 1;

  reg [SNP_PAIR_W-1:0] cp_early_hold;
  reg [SAMPLE_WIDTH-1:0] cp_early_a1_re;
  reg [SAMPLE_WIDTH-1:0] cp_early_a1_im;
  reg [SAMPLE_WIDTH-1:0] cp_late_a1_re;
  reg [SAMPLE_WIDTH-1:0] cp_late_a1_im;
  reg cp_last_s1;
  reg cp_issue_a0;
  reg cp_issue_a1;
  reg [1:0] cp_product_valid;
  reg [1:0] cp_product_last;
  reg cp_term_valid;
  reg cp_term_last;
  reg signed [TERM_WIDTH-1:0] cp_term_re;
  reg signed [TERM_WIDTH-1:0] cp_term_im;
  reg signed [SUM_WIDTH-1:0] cp_sum_re;
  reg signed [SUM_WIDTH-1:0] cp_sum_im;
  reg cp_push;
  reg signed [SUM_WIDTH-1:0] cp_push_re;
  reg signed [SUM_WIDTH-1:0] cp_push_im;
  wire [SNP_PAIR_W-1:0] cp_early_word;
  reg signed [SAMPLE_WIDTH-1:0] cp_early_re;
  reg signed [SAMPLE_WIDTH-1:0] cp_early_im;
  reg signed [SAMPLE_WIDTH-1:0] cp_late_re;
  reg signed [SAMPLE_WIDTH-1:0] cp_late_im;
  wire signed [PRODUCT_WIDTH-1:0] cp_product_rr;
  wire signed [PRODUCT_WIDTH-1:0] cp_product_ii;
  wire signed [PRODUCT_WIDTH-1:0] cp_product_ir;
  wire signed [PRODUCT_WIDTH-1:0] cp_product_ri;
  wire signed [SUM_WIDTH-1:0] cp_sum_next_re;
  wire signed [SUM_WIDTH-1:0] cp_sum_next_im;
  wire [COUNT_WIDTH-1:0] cp_count;
  wire cp_full;
  wire cp_empty;
  wire [2*SUM_WIDTH-1:0] cp_result;

  // Group gates
  wire fft_hold_load = early_valid;
  wire fft_late_load = late_valid;
  wire fft_operand_load = late_valid || cp_issue_a0;
  wire fft_product_load = cp_issue_a0 || cp_issue_a1 || cp_product_valid[0];
  wire fft_term_load = cp_product_valid[1];
  wire fft_sum_load = cp_term_valid || srst;
  wire fft_result_load = cp_term_valid && cp_term_last;
  wire fft_hold_clk;
  wire fft_late_clk;
  wire fft_operand_clk;
  wire fft_product_clk;
  wire fft_term_clk;
  wire fft_sum_clk;
  wire fft_result_clk;

  snp_clk_gate u_gate_hold (
      .clk    (clk),
      .en     (fft_hold_load),
      .test_en(test_en),
      .gclk   (fft_hold_clk)
  );

  snp_clk_gate u_gate_late (
      .clk    (clk),
      .en     (fft_late_load),
      .test_en(test_en),
      .gclk   (fft_late_clk)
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

  snp_clk_gate u_gate_term (
      .clk    (clk),
      .en     (fft_term_load),
      .test_en(test_en),
      .gclk   (fft_term_clk)
  );

  snp_clk_gate u_gate_sum (
      .clk    (clk),
      .en     (fft_sum_load),
      .test_en(test_en),
      .gclk   (fft_sum_clk)
  );

  snp_clk_gate u_gate_result (
      .clk    (clk),
      .en     (fft_result_load),
      .test_en(test_en),
      .gclk   (fft_result_clk)
  );

  // Hold the early sample until its late partner arrives
  always @(posedge fft_hold_clk) begin
    cp_early_hold <= data;
  end

  assign cp_early_word = late_mask ? {SNP_PAIR_W{1'b0}} : cp_early_hold;

  // Load the multiplier operands with antenna 0 and keep antenna 1 for the
  // next cycle. The antenna select sits in front of these registers, because
  // the multipliers take their inputs straight from flops.
  always @(posedge fft_late_clk) begin
    cp_early_a1_re <= cp_early_word[SNP_PAIR_A1_I_LSB+:SAMPLE_WIDTH];
    cp_early_a1_im <= cp_early_word[SNP_PAIR_A1_Q_LSB+:SAMPLE_WIDTH];
    cp_late_a1_re <= data[SNP_PAIR_A1_I_LSB+:SAMPLE_WIDTH];
    cp_late_a1_im <= data[SNP_PAIR_A1_Q_LSB+:SAMPLE_WIDTH];
    cp_last_s1 <= late_last;
  end

  always @(posedge fft_operand_clk) begin
    if (late_valid) begin
      cp_early_re <= cp_early_word[SNP_PAIR_A0_I_LSB+:SAMPLE_WIDTH];
      cp_early_im <= cp_early_word[SNP_PAIR_A0_Q_LSB+:SAMPLE_WIDTH];
      cp_late_re  <= data[SNP_PAIR_A0_I_LSB+:SAMPLE_WIDTH];
      cp_late_im  <= data[SNP_PAIR_A0_Q_LSB+:SAMPLE_WIDTH];
    end else begin
      cp_early_re <= cp_early_a1_re;
      cp_early_im <= cp_early_a1_im;
      cp_late_re  <= cp_late_a1_re;
      cp_late_im  <= cp_late_a1_im;
    end
  end

  // Issue antenna 0, then antenna 1. Late samples are at least two cycles
  // apart, because an early read always sits between them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_issue_a0 <= 1'b0;
      cp_issue_a1 <= 1'b0;
      cp_product_valid <= 2'b00;
      cp_term_valid <= 1'b0;
    end else if (srst) begin
      cp_issue_a0 <= 1'b0;
      cp_issue_a1 <= 1'b0;
      cp_product_valid <= 2'b00;
      cp_term_valid <= 1'b0;
    end else begin
      cp_issue_a0 <= late_valid;
      cp_issue_a1 <= cp_issue_a0;
      cp_product_valid <= {cp_product_valid[0], cp_issue_a0 | cp_issue_a1};
      cp_term_valid <= cp_product_valid[1];
    end
  end

  always @(posedge clk) begin
    cp_product_last <= {cp_product_last[0], cp_issue_a1 & cp_last_s1};
    cp_term_last <= cp_product_last[1];
  end

  // Products of early times conjugate late
  snp_mul #(
      .A_WIDTH(SAMPLE_WIDTH),
      .B_WIDTH(SAMPLE_WIDTH)
  ) u_mul_rr (
      .clk(fft_product_clk),
      .a  (cp_early_re),
      .b  (cp_late_re),
      .p  (cp_product_rr)
  );

  snp_mul #(
      .A_WIDTH(SAMPLE_WIDTH),
      .B_WIDTH(SAMPLE_WIDTH)
  ) u_mul_ii (
      .clk(fft_product_clk),
      .a  (cp_early_im),
      .b  (cp_late_im),
      .p  (cp_product_ii)
  );

  snp_mul #(
      .A_WIDTH(SAMPLE_WIDTH),
      .B_WIDTH(SAMPLE_WIDTH)
  ) u_mul_ir (
      .clk(fft_product_clk),
      .a  (cp_early_im),
      .b  (cp_late_re),
      .p  (cp_product_ir)
  );

  snp_mul #(
      .A_WIDTH(SAMPLE_WIDTH),
      .B_WIDTH(SAMPLE_WIDTH)
  ) u_mul_ri (
      .clk(fft_product_clk),
      .a  (cp_early_re),
      .b  (cp_late_im),
      .p  (cp_product_ri)
  );

  // Form the terms
  always @(posedge fft_term_clk) begin
    cp_term_re <= {cp_product_rr[PRODUCT_WIDTH-1], cp_product_rr} +
        {cp_product_ii[PRODUCT_WIDTH-1], cp_product_ii};
    cp_term_im <= {cp_product_ir[PRODUCT_WIDTH-1], cp_product_ir} -
        {cp_product_ri[PRODUCT_WIDTH-1], cp_product_ri};
  end

  // Accumulate, clearing the sums with each result. The sums are cleared
  // rather than a zero selected in front of the adders, because the select
  // drove over 200 loads ahead of the 40-bit carry chain.
  assign cp_sum_next_re = cp_sum_re +
      {{(SUM_WIDTH - TERM_WIDTH) {cp_term_re[TERM_WIDTH-1]}}, cp_term_re};
  assign cp_sum_next_im = cp_sum_im +
      {{(SUM_WIDTH - TERM_WIDTH) {cp_term_im[TERM_WIDTH-1]}}, cp_term_im};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_push <= 1'b0;
    end else if (srst) begin
      cp_push <= 1'b0;
    end else begin
      cp_push <= cp_term_valid && cp_term_last;
    end
  end

  always @(posedge fft_sum_clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_sum_re <= {SUM_WIDTH{1'b0}};
      cp_sum_im <= {SUM_WIDTH{1'b0}};
    end else if (srst || cp_term_last) begin
      cp_sum_re <= {SUM_WIDTH{1'b0}};
      cp_sum_im <= {SUM_WIDTH{1'b0}};
    end else begin
      cp_sum_re <= cp_sum_next_re;
      cp_sum_im <= cp_sum_next_im;
    end
  end

  always @(posedge fft_result_clk) begin
    cp_push_re <= cp_sum_next_re;
    cp_push_im <= cp_sum_next_im;
  end

  // Results wait here for the end of their transform
  snp_fifo #(
      .WIDTH      (2 * SUM_WIDTH),
      .DEPTH      (RESULT_DEPTH),
      .COUNT_WIDTH(COUNT_WIDTH)
  ) u_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_en  (test_en),
      .clr      (srst),
      .push     (cp_push),
      .push_data({cp_push_im, cp_push_re}),
      .full     (cp_full),
      .pop      (pop),
      .pop_data (cp_result),
      .empty    (cp_empty),
      .count    (cp_count)
  );

  assign result_valid = !cp_empty;
  assign result_re = cp_result[SUM_WIDTH-1:0];
  assign result_im = cp_result[2*SUM_WIDTH-1:SUM_WIDTH];

  // Leave room for a result still in the pipeline and one more request
  assign room = cp_count + (busy ? COUNT_ONE : {COUNT_WIDTH{1'b0}}) < DEPTH_COUNT;
  assign busy = cp_issue_a0 | cp_issue_a1 | (|cp_product_valid) | cp_term_valid | cp_push;

endmodule

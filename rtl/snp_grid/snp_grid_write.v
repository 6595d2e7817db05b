// Grid write pipeline

module snp_grid_write (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        seq_srst,
    input  wire [31:0] cfg_carrier_inc,
    input  wire        fft_out_valid,
    input  wire [ 8:0] fft_out_bin,
    input  wire        fft_out_ant,
    input  wire [15:0] fft_out_re,
    input  wire [15:0] fft_out_im,
    input  wire [ 5:0] fft_out_exp,
    input  wire        fft_out_bank,
    input  wire [ 3:0] fft_out_sym,
    input  wire [ 4:0] fft_out_gain,
    input  wire        fft_out_overrun,
    input  wire        fft_out_inverse,
    input  wire        fft_out_search,
    input  wire        fft_out_last,
    input  wire [21:0] grid_ramp_delay,
    output wire        grid_ramp_bank,
    output wire [ 3:0] grid_ramp_sym,
    output wire        grid_wnext_valid,
    output wire        grid_wnext_bank,
    output wire [ 2:0] grid_wnext_macro,
    output wire        grid_wfirst_valid,
    output wire        grid_wfirst_bank,
    output wire [ 3:0] grid_wfirst_sym,
    output wire        grid_wfirst_search,
    output reg         grid_wr_valid,
    output reg         grid_wr_bank,
    output reg  [ 2:0] grid_wr_macro,
    output reg  [ 9:0] grid_wr_row,
    output reg  [63:0] grid_wr_data,
    output reg         grid_wr_done,
    output reg         grid_wr_done_bank,
    output reg  [ 3:0] grid_wr_done_sym,
    output reg  [ 5:0] grid_wr_done_exp0,
    output reg  [ 5:0] grid_wr_done_exp1,
    output reg         grid_wr_done_overrun,
    output reg         grid_wr_done_search,
    output wire        grid_write_busy
);

  `include "snp_defs.vh"
  `include "snp_grid_map.vh"

  localparam integer STAGES = 12;
  localparam integer FACTOR_W = 16;
  localparam integer PRODUCT_W = 32;
  localparam integer SUM_W = 34;
  localparam integer THETA_B_W = 15;
  localparam integer FREQ_W = 9;
  localparam integer RAMP_W = SNP_GRID_RAMP_W;
  localparam integer RAMP_P_W = RAMP_W + FREQ_W;
  localparam integer RAMP_TURN_SHIFT = 32 - SNP_GRID_RAMP_FRAC - SNP_FFT_LOG2N;
  localparam [8:0] BIN_POS_END = 9'd150;
  localparam [8:0] BIN_NEG_START = 9'd362;
  localparam [8:0] NEG_TO_SC = 9'd362;
  localparam [8:0] POS_TO_SC = 9'd150;
  localparam [8:0] SEARCH_POS_END = 9'd120;
  localparam [8:0] SEARCH_NEG_START = 9'd392;
  localparam [8:0] SEARCH_FIRST = SNP_GRID_SEARCH_SC_FIRST[8:0];
  localparam [1:0] SEARCH_SYM0 = SNP_GRID_SEARCH_SYM0[1:0];
  localparam [31:0] PHASE_HALF_STEP = 32'h0020_0000;
  localparam signed [SUM_W-1:0] ROUND_14 = 34'sd8192;
  localparam signed [PRODUCT_W-1:0] ROUND_15 = 32'sd16384;

  // Useful part start of each symbol, offset plus cyclic prefix
  function [14:0] useful_start;
    input [3:0] sym;
    begin
      case (sym)
        4'd0: useful_start = {1'b0, SNP_SYM_OFFSET_0} + SNP_CP_LONG[14:0];
        4'd1: useful_start = {1'b0, SNP_SYM_OFFSET_1} + SNP_CP_SHORT[14:0];
        4'd2: useful_start = {1'b0, SNP_SYM_OFFSET_2} + SNP_CP_SHORT[14:0];
        4'd3: useful_start = {1'b0, SNP_SYM_OFFSET_3} + SNP_CP_SHORT[14:0];
        4'd4: useful_start = {1'b0, SNP_SYM_OFFSET_4} + SNP_CP_SHORT[14:0];
        4'd5: useful_start = {1'b0, SNP_SYM_OFFSET_5} + SNP_CP_SHORT[14:0];
        4'd6: useful_start = {1'b0, SNP_SYM_OFFSET_6} + SNP_CP_SHORT[14:0];
        4'd7: useful_start = {1'b0, SNP_SYM_OFFSET_7} + SNP_CP_LONG[14:0];
        4'd8: useful_start = {1'b0, SNP_SYM_OFFSET_8} + SNP_CP_SHORT[14:0];
        4'd9: useful_start = {1'b0, SNP_SYM_OFFSET_9} + SNP_CP_SHORT[14:0];
        4'd10: useful_start = {1'b0, SNP_SYM_OFFSET_10} + SNP_CP_SHORT[14:0];
        4'd11: useful_start = {1'b0, SNP_SYM_OFFSET_11} + SNP_CP_SHORT[14:0];
        4'd12: useful_start = {1'b0, SNP_SYM_OFFSET_12} + SNP_CP_SHORT[14:0];
        default: useful_start = {1'b0, SNP_SYM_OFFSET_13} + SNP_CP_SHORT[14:0];
      endcase
    end
  endfunction

  // Gain mantissa, round(16384 * 2^(-r/4))
  function [15:0] gain_mantissa;
    input [1:0] fraction;
    begin
      case (fraction)
        2'd0: gain_mantissa = 16'd16384;
        2'd1: gain_mantissa = 16'd13777;
        2'd2: gain_mantissa = 16'd11585;
        default: gain_mantissa = 16'd9742;
      endcase
    end
  endfunction

  // Saturate to 16 bits
  function signed [15:0] sat16;
    input signed [SUM_W-1:0] value;
    begin
      if (value > 34'sd32767) begin
        sat16 = 16'sh7fff;
      end else if (value < -34'sd32768) begin
        sat16 = -16'sh8000;
      end else begin
        sat16 = value[15:0];
      end
    end
  endfunction

  // Sign-extend a product
  function signed [SUM_W-1:0] widen;
    input signed [PRODUCT_W-1:0] value;
    begin
      widen = {{(SUM_W - PRODUCT_W) {value[PRODUCT_W-1]}}, value};
    end
  endfunction

  // Find the first output of each transform
  reg grid_expect_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_expect_first <= 1'b1;
    end else if (seq_srst) begin
      grid_expect_first <= 1'b1;
    end else if (fft_out_valid) begin
      grid_expect_first <= fft_out_last || (fft_out_inverse && grid_expect_first);
    end
  end

  // Keep bins -150 to 149, or -120 to 119 of a search window at SSB subcarriers 0 to 239
  wire grid_take = fft_out_valid && !fft_out_inverse && !seq_srst;
  wire grid_bin_pos = fft_out_bin < (fft_out_search ? SEARCH_POS_END : BIN_POS_END);
  wire grid_bin_neg = fft_out_bin >= (fft_out_search ? SEARCH_NEG_START : BIN_NEG_START);
  wire [SNP_SC_W-1:0] grid_sc_full = grid_bin_pos ? fft_out_bin + POS_TO_SC :
      fft_out_bin - NEG_TO_SC;
  wire [SNP_SC_W-1:0] grid_sc_in = fft_out_search ? grid_sc_full - SEARCH_FIRST : grid_sc_full;

  // Stage registers, index 1 to STAGES
  localparam integer PAY_W = 6 + SNP_SYM_W + SNP_GAIN_W + SNP_EXP_W + SNP_SC_W + 32;

  reg grid_valid_s[1:STAGES];
  reg grid_first_s[1:STAGES];
  wire grid_kept_s[1:STAGES];
  wire grid_ant_s[1:STAGES];
  wire grid_last_s[1:STAGES];
  wire grid_bank_s[1:STAGES];
  wire grid_over_s[1:STAGES];
  wire grid_search_s[1:STAGES];
  wire [SNP_SYM_W-1:0] grid_sym_s[1:STAGES];
  wire [SNP_GAIN_W-1:0] grid_gain_s[1:STAGES];
  wire [SNP_EXP_W-1:0] grid_exp_s[1:STAGES];
  wire [SNP_SC_W-1:0] grid_sc_s[1:STAGES];
  wire [15:0] grid_re_s[1:STAGES];
  wire [15:0] grid_im_s[1:STAGES];
  wire [PAY_W-1:0] grid_pay_s[0:STAGES];

  // Advance the control tags
  always @(posedge clk or negedge rst_n) begin : shift_tags
    integer stage;
    if (!rst_n) begin
      for (stage = 1; stage <= STAGES; stage = stage + 1) begin
        grid_valid_s[stage] <= 1'b0;
        grid_first_s[stage] <= 1'b0;
      end
    end else if (seq_srst) begin
      for (stage = 1; stage <= STAGES; stage = stage + 1) begin
        grid_valid_s[stage] <= 1'b0;
        grid_first_s[stage] <= 1'b0;
      end
    end else begin
      grid_valid_s[1] <= grid_take;
      grid_first_s[1] <= grid_take && grid_expect_first;
      for (stage = 2; stage <= STAGES; stage = stage + 1) begin
        grid_valid_s[stage] <= grid_valid_s[stage-1];
        grid_first_s[stage] <= grid_first_s[stage-1];
      end
    end
  end

  // Advance the payload, each stage on its own gate
  wire [SNP_EXP_W-1:0] grid_exp_in = fft_out_exp - {3'b000, fft_out_gain[4:2]};

  assign grid_pay_s[0] = {
    grid_bin_pos || grid_bin_neg,
    fft_out_ant,
    fft_out_last,
    fft_out_bank,
    fft_out_overrun,
    fft_out_search,
    fft_out_sym,
    fft_out_gain,
    grid_exp_in,
    grid_sc_in,
    fft_out_re,
    fft_out_im
  };

  genvar stage_index;
  generate
    for (stage_index = 1; stage_index <= STAGES; stage_index = stage_index + 1) begin : g_stage
      wire grid_stage_load;
      wire grid_stage_clk;
      reg [PAY_W-1:0] grid_pay;

      if (stage_index == 1) begin : g_first
        assign grid_stage_load = grid_take;
      end else begin : g_later
        assign grid_stage_load = grid_valid_s[stage_index-1];
      end

      snp_clk_gate u_gate_stage (
          .clk    (clk),
          .en     (grid_stage_load),
          .test_en(test_en),
          .gclk   (grid_stage_clk)
      );

      always @(posedge grid_stage_clk) grid_pay <= grid_pay_s[stage_index-1];

      assign grid_pay_s[stage_index] = grid_pay;
      assign {
        grid_kept_s[stage_index],
        grid_ant_s[stage_index],
        grid_last_s[stage_index],
        grid_bank_s[stage_index],
        grid_over_s[stage_index],
        grid_search_s[stage_index],
        grid_sym_s[stage_index],
        grid_gain_s[stage_index],
        grid_exp_s[stage_index],
        grid_sc_s[stage_index],
        grid_re_s[stage_index],
        grid_im_s[stage_index]
      } = grid_pay;
    end
  endgenerate

  // Carrier phase at the useful part of the symbol, symbol 2 + s mod 4 for search slot s
  wire        [             3:0] grid_phase_sym = grid_search_s[1] ?
      {2'b00, grid_sym_s[1][1:0]} + {2'b00, SEARCH_SYM0} : grid_sym_s[1];
  wire signed [31:0] grid_theta_a = cfg_carrier_inc;
  wire signed [THETA_B_W-1:0] grid_theta_b = useful_start(grid_phase_sym);
  wire signed [32+THETA_B_W-1:0] grid_theta_s3;

  snp_mul #(
      .A_WIDTH(32),
      .B_WIDTH(THETA_B_W)
  ) u_mul_theta (
      .clk(clk),
      .a  (grid_theta_a),
      .b  (grid_theta_b),
      .p  (grid_theta_s3)
  );

  // Delay ramp of the bin, f times the symbol's delay over 512, in turns
  assign grid_ramp_bank = grid_bank_s[1];
  assign grid_ramp_sym  = grid_sym_s[1];
  wire signed [  FREQ_W-1:0] grid_freq_s1 = grid_sc_s[1] - POS_TO_SC;
  wire signed [  RAMP_W-1:0] grid_ramp_a = grid_search_s[1] ? {RAMP_W{1'b0}} : grid_ramp_delay;
  wire signed [RAMP_P_W-1:0] grid_ramp_s3;

  snp_mul #(
      .A_WIDTH(RAMP_W),
      .B_WIDTH(FREQ_W)
  ) u_mul_ramp (
      .clk(clk),
      .a  (grid_ramp_a),
      .b  (grid_freq_s1),
      .p  (grid_ramp_s3)
  );

  wire [31:0] grid_ramp_turn = {grid_ramp_s3[31-RAMP_TURN_SHIFT:0], {RAMP_TURN_SHIFT{1'b0}}};
  wire [31:0] grid_theta_round = grid_theta_s3[31:0] + grid_ramp_turn + PHASE_HALF_STEP;
  reg  [ 9:0] grid_index_s4;

  always @(posedge clk) begin
    if (grid_valid_s[3]) begin
      grid_index_s4 <= grid_theta_round[31:22];
    end
  end

  wire [15:0] grid_cos_s5;
  wire [15:0] grid_sin_s5;

  snp_sincos u_sincos (
      .clk  (clk),
      .phase(grid_index_s4),
      .cos  (grid_cos_s5),
      .sin  (grid_sin_s5)
  );

  // Scale the rotation by the gain mantissa
  wire signed [15:0] grid_mantissa_s5 = gain_mantissa(grid_gain_s[5][1:0]);
  wire signed [PRODUCT_W-1:0] grid_fc_s7;
  wire signed [PRODUCT_W-1:0] grid_fs_s7;

  snp_mul #(
      .A_WIDTH(16),
      .B_WIDTH(16)
  ) u_mul_factor_cos (
      .clk(clk),
      .a  (grid_mantissa_s5),
      .b  (grid_cos_s5),
      .p  (grid_fc_s7)
  );

  snp_mul #(
      .A_WIDTH(16),
      .B_WIDTH(16)
  ) u_mul_factor_sin (
      .clk(clk),
      .a  (grid_mantissa_s5),
      .b  (grid_sin_s5),
      .p  (grid_fs_s7)
  );

  wire signed [PRODUCT_W-1:0] grid_fc_round = grid_fc_s7 + ROUND_15;
  wire signed [PRODUCT_W-1:0] grid_fs_round = grid_fs_s7 + ROUND_15;
  reg signed [FACTOR_W-1:0] grid_factor_re;
  reg signed [FACTOR_W-1:0] grid_factor_im;

  // Load each bin's factor as the bin reaches the multipliers
  wire grid_factor_load = grid_valid_s[7];
  wire grid_factor_clk;

  snp_clk_gate u_gate_factor (
      .clk    (clk),
      .en     (grid_factor_load),
      .test_en(test_en),
      .gclk   (grid_factor_clk)
  );

  always @(posedge grid_factor_clk) begin
    grid_factor_re <= grid_fc_round[30:15];
    grid_factor_im <= grid_fs_round[30:15];
  end

  // Compensate each bin
  wire signed [15:0] grid_xr_s8 = grid_re_s[8];
  wire signed [15:0] grid_xi_s8 = grid_im_s[8];
  wire signed [PRODUCT_W-1:0] grid_xr_cr_s10;
  wire signed [PRODUCT_W-1:0] grid_xi_ci_s10;
  wire signed [PRODUCT_W-1:0] grid_xr_ci_s10;
  wire signed [PRODUCT_W-1:0] grid_xi_cr_s10;

  snp_mul #(
      .A_WIDTH(16),
      .B_WIDTH(FACTOR_W)
  ) u_mul_xr_cr (
      .clk(clk),
      .a  (grid_xr_s8),
      .b  (grid_factor_re),
      .p  (grid_xr_cr_s10)
  );

  snp_mul #(
      .A_WIDTH(16),
      .B_WIDTH(FACTOR_W)
  ) u_mul_xi_ci (
      .clk(clk),
      .a  (grid_xi_s8),
      .b  (grid_factor_im),
      .p  (grid_xi_ci_s10)
  );

  snp_mul #(
      .A_WIDTH(16),
      .B_WIDTH(FACTOR_W)
  ) u_mul_xr_ci (
      .clk(clk),
      .a  (grid_xr_s8),
      .b  (grid_factor_im),
      .p  (grid_xr_ci_s10)
  );

  snp_mul #(
      .A_WIDTH(16),
      .B_WIDTH(FACTOR_W)
  ) u_mul_xi_cr (
      .clk(clk),
      .a  (grid_xi_s8),
      .b  (grid_factor_re),
      .p  (grid_xi_cr_s10)
  );

  reg signed [SUM_W-1:0] grid_sum_re_s11;
  reg signed [SUM_W-1:0] grid_sum_im_s11;

  wire grid_sum_load = grid_valid_s[10];
  wire grid_sum_clk;

  snp_clk_gate u_gate_sum (
      .clk    (clk),
      .en     (grid_sum_load),
      .test_en(test_en),
      .gclk   (grid_sum_clk)
  );

  always @(posedge grid_sum_clk) begin
    grid_sum_re_s11 <= widen(grid_xr_cr_s10) - widen(grid_xi_ci_s10) + ROUND_14;
    grid_sum_im_s11 <= widen(grid_xr_ci_s10) + widen(grid_xi_cr_s10) + ROUND_14;
  end

  reg signed [15:0] grid_yr_s12;
  reg signed [15:0] grid_yi_s12;

  wire grid_result_load = grid_valid_s[11];
  wire grid_result_clk;

  snp_clk_gate u_gate_result (
      .clk    (clk),
      .en     (grid_result_load),
      .test_en(test_en),
      .gclk   (grid_result_clk)
  );

  always @(posedge grid_result_clk) begin
    grid_yr_s12 <= sat16(grid_sum_re_s11 >>> 14);
    grid_yi_s12 <= sat16(grid_sum_im_s11 >>> 14);
  end

  // Announce the write one cycle ahead for the readers' arbitration
  wire grid_pair_s12 = grid_valid_s[12] && grid_ant_s[12];
  assign grid_wnext_valid = grid_pair_s12 && grid_kept_s[12];
  assign grid_wnext_bank = grid_bank_s[12];
  assign grid_wnext_macro = grid_search_s[12] ? search_macro(
      grid_sym_s[12]
  ) : sym_macro(
      grid_sym_s[12]
  );

  // Mark the first bin of each transform one cycle before its first write
  assign grid_wfirst_valid = grid_first_s[12];
  assign grid_wfirst_bank = grid_bank_s[12];
  assign grid_wfirst_sym = grid_sym_s[12];
  assign grid_wfirst_search = grid_search_s[12];

  // Pair antenna 0 with antenna 1 and write the word
  reg [31:0] grid_ant0_hold;
  reg        grid_ant0_held;
  reg [ 5:0] grid_exp0_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_ant0_held <= 1'b0;
      grid_wr_valid  <= 1'b0;
      grid_wr_done   <= 1'b0;
    end else if (seq_srst) begin
      grid_ant0_held <= 1'b0;
      grid_wr_valid  <= 1'b0;
      grid_wr_done   <= 1'b0;
    end else begin
      grid_wr_valid <= grid_wnext_valid;
      grid_wr_done  <= grid_pair_s12 && grid_last_s[12];
      if (grid_valid_s[12] && !grid_ant_s[12]) begin
        grid_ant0_held <= 1'b1;
      end else if (grid_pair_s12) begin
        grid_ant0_held <= 1'b0;
      end
    end
  end

  // Hold antenna 0 of a bin
  wire grid_hold_load = grid_valid_s[12] && !grid_ant_s[12] && !seq_srst;
  wire grid_hold_clk;

  snp_clk_gate u_gate_hold (
      .clk    (clk),
      .en     (grid_hold_load),
      .test_en(test_en),
      .gclk   (grid_hold_clk)
  );

  always @(posedge grid_hold_clk) begin
    if (grid_hold_load) begin
      grid_ant0_hold <= {grid_yi_s12, grid_yr_s12};
      grid_exp0_hold <= grid_exp_s[12];
    end
  end

  // Row of the word, packed for a search slot
  wire [9:0] grid_row_base_s12 = grid_search_s[12] ? search_row_base(
      grid_sym_s[12]
  ) : sym_row_base(
      grid_sym_s[12]
  );
  wire [9:0] grid_row_s12 = grid_row_base_s12 + {1'b0, grid_sc_s[12]};

  // Load the word and its symbol on the pair
  wire grid_store_load = grid_pair_s12 && !seq_srst;
  wire grid_store_clk;

  snp_clk_gate u_gate_store (
      .clk    (clk),
      .en     (grid_store_load),
      .test_en(test_en),
      .gclk   (grid_store_clk)
  );

  always @(posedge grid_store_clk) begin
    if (grid_store_load) begin
      grid_wr_bank         <= grid_bank_s[12];
      grid_wr_macro        <= grid_wnext_macro;
      grid_wr_row          <= grid_row_s12;
      grid_wr_data         <= {grid_yi_s12, grid_yr_s12, grid_ant0_hold};
      grid_wr_done_bank    <= grid_bank_s[12];
      grid_wr_done_sym     <= grid_sym_s[12];
      grid_wr_done_exp0    <= grid_exp0_hold;
      grid_wr_done_exp1    <= grid_exp_s[12];
      grid_wr_done_overrun <= grid_over_s[12];
      grid_wr_done_search  <= grid_search_s[12];
    end
  end

  // Busy while any bin or half pair is inside
  reg grid_any_valid;

  always @(*) begin : find_valid
    integer stage;
    grid_any_valid = 1'b0;
    for (stage = 1; stage <= STAGES; stage = stage + 1) begin
      grid_any_valid = grid_any_valid | grid_valid_s[stage];
    end
  end

  assign grid_write_busy = grid_any_valid | grid_ant0_held | grid_wr_valid | grid_wr_done;

endmodule

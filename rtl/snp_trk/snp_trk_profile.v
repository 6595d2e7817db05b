// Tracking delay profile

module snp_trk_profile (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        srst,
    input  wire        ram_sleep_req,
    input  wire [ 3:0] thr_shift,
    input  wire        comb6,
    input  wire        in_valid,
    input  wire [ 8:0] in_bin,
    input  wire        in_ant,
    input  wire [15:0] in_re,
    input  wire [15:0] in_im,
    input  wire        in_last,
    output wire        frame_first,
    output reg         result_valid,
    output reg         result_present,
    output reg  [ 7:0] result_first,
    output reg  [ 8:0] result_spread,
    output reg  [ 1:0] result_class,
    output wire        busy
);

  `include "snp_trk_defs.vh"

  localparam integer ADDR_W = SNP_TRK_PROFILE_ADDR_W;
  localparam integer WORD_W = SNP_TRK_WORD_W;
  localparam integer MANT_W = SNP_TRK_MANT_W;
  localparam integer EXP_W = WORD_W - MANT_W;
  localparam integer HALF_W = 32;
  localparam integer POWER_W = SNP_TRK_POWER_W;
  localparam integer FOLD_W = SNP_TRK_FOLD_W;
  localparam integer POS_W = 6;
  localparam integer V_W = SNP_TRK_MOMENT_BITS;
  localparam integer S0_W = 18;
  localparam integer S1_W = 23;
  localparam integer S2_W = 28;
  localparam integer M1_W = 28;
  localparam integer M2_W = 56;
  localparam integer COUNT_W = 10;
  localparam integer SPREAD_W = SNP_TRK_SPREAD_W;
  localparam [31:0] READS_WORD = SNP_TRK_PROFILE_DEPTH;
  localparam [31:0] LAST_TAP_WORD = SNP_TRK_SPREAD_TAPS - 1;
  localparam [31:0] MANT_TOP_WORD = MANT_W - 1;
  localparam [31:0] MOMENT_TOP_WORD = V_W - 1;
  localparam [COUNT_W-1:0] READS = READS_WORD[COUNT_W-1:0];
  localparam [7:0] LAST_TAP = LAST_TAP_WORD[7:0];
  localparam [31:0] COMB4_LO_WORD = SNP_TRK_COMB4_FIRST + 128;
  localparam [31:0] COMB4_HI_WORD = SNP_TRK_COMB4_LAST + 128;
  localparam [31:0] COMB6_LO_WORD = SNP_TRK_COMB6_FIRST + 128;
  localparam [31:0] COMB6_HI_WORD = SNP_TRK_COMB6_LAST + 128;
  localparam [POS_W-1:0] MANT_TOP = MANT_TOP_WORD[POS_W-1:0];
  localparam [POS_W-1:0] MOMENT_TOP = MOMENT_TOP_WORD[POS_W-1:0];

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_READ = 3'd1;
  localparam [2:0] ST_DRAIN = 3'd2;
  localparam [2:0] ST_CROSS = 3'd3;
  localparam [2:0] ST_ROOT = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;

  // Pack and unpack a power word
  function [POS_W-1:0] lead_one;
    input [FOLD_W-1:0] value;
    integer index;
    begin
      lead_one = {POS_W{1'b0}};
      for (index = 0; index < FOLD_W; index = index + 1) begin
        if (value[index]) lead_one = index[POS_W-1:0];
      end
    end
  endfunction

  function [POWER_W-1:0] unpack;
    input [WORD_W-1:0] word;
    reg [POWER_W+31:0] wide;
    begin
      wide   = {{(POWER_W + 32 - MANT_W) {1'b0}}, word[MANT_W-1:0]} << word[WORD_W-1:MANT_W];
      unpack = wide[POWER_W-1:0];
    end
  endfunction

  // Write path registers
  reg                        prof_writing;
  reg                        prof_valid_s0;
  reg signed  [        15:0] prof_re_s0;
  reg signed  [        15:0] prof_im_s0;
  reg         [         4:0] prof_valid_pipe;
  reg         [  ADDR_W-1:0] prof_bin_s1;
  reg         [  ADDR_W-1:0] prof_bin_s2;
  reg         [  ADDR_W-1:0] prof_bin_s3;
  reg         [  ADDR_W-1:0] prof_bin_s4;
  reg         [  ADDR_W-1:0] prof_bin_s0;
  reg         [         2:0] prof_ant_pipe;
  reg         [         6:0] prof_last_pipe;
  wire signed [  HALF_W-1:0] prof_rr_s2;
  wire signed [  HALF_W-1:0] prof_ii_s2;
  reg         [  HALF_W-1:0] prof_power0_s3;
  reg         [ POWER_W-1:0] prof_power_s3;
  reg                        prof_pair_s3;
  reg         [  WORD_W-1:0] prof_word_s4;
  reg                        prof_pair_s4;
  reg         [ POWER_W-1:0] prof_low_s5;
  reg         [  FOLD_W-1:0] prof_fold_s5;
  reg                        prof_fold_valid_s5;
  reg         [  FOLD_W-1:0] prof_peak;
  wire        [  HALF_W-1:0] prof_power_sum;
  wire        [ POWER_W-1:0] prof_power_pair;
  wire        [   POS_W-1:0] prof_power_lead;
  wire        [   POS_W-1:0] prof_pack_exp;
  wire        [ POWER_W-1:0] prof_pack_mant;

  // Read pass registers
  reg         [         2:0] pass_state;
  reg         [ COUNT_W-1:0] pass_count;
  reg         [  FOLD_W-1:0] pass_thr;
  reg         [   POS_W-1:0] pass_scale;
  reg                        pass_present;
  reg         [         7:0] pass_lo;
  reg         [         7:0] pass_hi;
  reg                        pass_valid_r1;
  reg                        pass_odd_r1;
  reg         [         7:0] pass_u_r1;
  reg                        pass_valid_r2;
  reg                        pass_odd_r2;
  reg         [         7:0] pass_u_r2;
  reg         [ POWER_W-1:0] pass_value_r2;
  reg         [ POWER_W-1:0] pass_low_r3;
  reg                        pass_valid_r3;
  reg         [         7:0] pass_u_r3;
  reg         [  FOLD_W-1:0] pass_q_r3;
  reg                        pass_found;
  reg         [         7:0] pass_first;
  reg                        pass_window;
  reg         [         4:0] pass_r;
  reg         [         9:0] pass_rsq;
  reg                        mom_valid_r4;
  reg signed  [       V_W:0] mom_v_r4;
  reg signed  [         5:0] mom_r_r4;
  reg signed  [        10:0] mom_rsq_r4;
  reg         [         1:0] mom_valid_pipe;
  wire signed [     V_W+6:0] mom_vr_r6;
  wire signed [    V_W+11:0] mom_vrsq_r6;
  reg signed  [    S0_W-1:0] mom_s0;
  reg signed  [    S1_W-1:0] mom_s1;
  reg signed  [    S2_W-1:0] mom_s2;
  reg         [         2:0] cross_wait;
  reg signed  [    M2_W-1:0] cross_first;
  wire signed [    M2_W-1:0] cross_diff;
  reg signed  [    M2_W-1:0] root_limit;
  reg         [         3:0] root_bit;
  reg         [         2:0] root_wait;
  reg         [SPREAD_W-1:0] root_sd;
  reg signed  [  SPREAD_W:0] root_cand;
  wire signed [    M1_W-1:0] root_m1;
  reg signed  [    M1_W-1:0] wide_a;
  reg signed  [    M1_W-1:0] wide_b;
  wire signed [    M2_W-1:0] wide_p;
  wire                       pass_ge;
  wire                       pass_in_range;
  wire                       pass_start;
  wire                       pass_read;
  wire        [  ADDR_W-1:0] pass_addr;
  wire        [  WORD_W-1:0] ram_rdata;
  wire                       ram_en;
  wire                       ram_we;
  wire        [  ADDR_W-1:0] ram_addr;
  wire                       ram_sleep;
  wire        [         7:0] pass_u;
  wire        [         7:0] pass_offset;
  wire        [   POS_W-1:0] pass_peak_lead;
  wire        [ POWER_W-1:0] prof_value_s4;
  wire        [ POWER_W-1:0] pass_value_r1;

  // Input stage
  assign frame_first = in_valid && !prof_writing;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prof_writing <= 1'b0;
      prof_valid_s0 <= 1'b0;
      prof_valid_pipe <= 5'd0;
      prof_fold_valid_s5 <= 1'b0;
    end else if (srst) begin
      prof_writing <= 1'b0;
      prof_valid_s0 <= 1'b0;
      prof_valid_pipe <= 5'd0;
      prof_fold_valid_s5 <= 1'b0;
    end else begin
      if (in_valid) prof_writing <= !in_last;
      prof_valid_s0 <= in_valid;
      prof_valid_pipe <= {prof_valid_pipe[3:0], prof_valid_s0};
      prof_fold_valid_s5 <= prof_valid_pipe[3] && prof_pair_s4 && prof_bin_s4[ADDR_W-1];
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      prof_re_s0  <= in_re;
      prof_im_s0  <= in_im;
      prof_bin_s0 <= in_bin;
    end
    prof_bin_s1   <= prof_bin_s0;
    prof_bin_s2   <= prof_bin_s1;
    prof_bin_s3   <= prof_bin_s2;
    prof_ant_pipe <= {prof_ant_pipe[1:0], in_ant};
  end

  // Reset the last-beat markers, because they count as work in busy and a
  // marker left over from power-up would hold the unit gate open
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prof_last_pipe <= 7'd0;
    end else begin
      prof_last_pipe <= {prof_last_pipe[5:0], in_valid && in_last};
    end
  end

  // Squares of both components
  snp_mul #(
      .A_WIDTH(16),
      .B_WIDTH(16)
  ) u_mul_rr (
      .clk(clk),
      .a  (prof_re_s0),
      .b  (prof_re_s0),
      .p  (prof_rr_s2)
  );

  snp_mul #(
      .A_WIDTH(16),
      .B_WIDTH(16)
  ) u_mul_ii (
      .clk(clk),
      .a  (prof_im_s0),
      .b  (prof_im_s0),
      .p  (prof_ii_s2)
  );

  // Bin power over both antennas
  assign prof_power_sum  = prof_rr_s2 + prof_ii_s2;
  assign prof_power_pair = {1'b0, prof_power0_s3} + {1'b0, prof_power_sum};

  always @(posedge clk) begin
    if (prof_valid_pipe[1] && !prof_ant_pipe[2]) prof_power0_s3 <= prof_power_sum;
    if (prof_valid_pipe[1] && prof_ant_pipe[2]) prof_power_s3 <= prof_power_pair;
    prof_pair_s3 <= prof_valid_pipe[1] && prof_ant_pipe[2];
  end

  // Pack the power into exponent and mantissa
  assign prof_power_lead = lead_one({1'b0, prof_power_s3});
  assign prof_pack_exp = (prof_power_lead > MANT_TOP) ? prof_power_lead - MANT_TOP : {POS_W{1'b0}};
  assign prof_pack_mant = prof_power_s3 >> prof_pack_exp;

  always @(posedge clk) begin
    prof_word_s4 <= {prof_pack_exp[EXP_W-1:0], prof_pack_mant[MANT_W-1:0]};
    prof_bin_s4  <= prof_bin_s3;
    prof_pair_s4 <= prof_pair_s3;
  end

  assign prof_value_s4 = unpack(prof_word_s4);
  assign pass_value_r1 = unpack(ram_rdata);

  // Fold bins j and j + 256, which leave the FFT one after the other
  always @(posedge clk) begin
    if (prof_valid_pipe[3] && prof_pair_s4 && !prof_bin_s4[ADDR_W-1]) begin
      prof_low_s5 <= prof_value_s4;
    end
    prof_fold_s5 <= {1'b0, prof_low_s5} + {1'b0, prof_value_s4};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prof_peak <= {FOLD_W{1'b0}};
    end else if (frame_first) begin
      prof_peak <= {FOLD_W{1'b0}};
    end else if (prof_fold_valid_s5 && prof_fold_s5 > prof_peak) begin
      prof_peak <= prof_fold_s5;
    end
  end

  // Profile RAM, writes from the pipeline and reads from the pass
  assign pass_u = pass_count[8:1];
  assign pass_offset = {~pass_u[7], pass_u[6:0]};
  assign pass_addr = {pass_count[0], pass_offset};
  assign pass_read = (pass_state == ST_READ);
  assign ram_we = prof_valid_pipe[3] && prof_pair_s4;
  assign ram_en = ram_we || pass_read;
  assign ram_addr = ram_we ? prof_bin_s4 : pass_addr;
  assign ram_sleep = ram_sleep_req || !(prof_writing || prof_valid_s0 || (|prof_valid_pipe) ||
                                        (|prof_last_pipe) || pass_read);

  snp_ram_1p #(
      .DEPTH     (SNP_TRK_PROFILE_DEPTH),
      .WIDTH     (WORD_W),
      .ADDR_WIDTH(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .test_en(test_en),
      .sleep(ram_sleep),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wmask({WORD_W{1'b1}}),
      .wdata(prof_word_s4),
      .rdata(ram_rdata)
  );

  // Pass control. The pass starts once the last fold has reached the peak,
  // and a new inverse frame cancels a pass still running.
  assign pass_start = prof_last_pipe[6] && !frame_first;
  assign pass_peak_lead = lead_one(prof_peak);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_state <= ST_IDLE;
      pass_count <= {COUNT_W{1'b0}};
      cross_wait <= 3'd0;
      root_bit <= 4'd0;
      root_wait <= 3'd0;
      result_valid <= 1'b0;
    end else if (srst || frame_first) begin
      pass_state <= ST_IDLE;
      pass_count <= {COUNT_W{1'b0}};
      cross_wait <= 3'd0;
      root_bit <= 4'd0;
      root_wait <= 3'd0;
      result_valid <= 1'b0;
    end else begin
      result_valid <= 1'b0;
      case (pass_state)
        ST_IDLE: begin
          if (pass_start) begin
            pass_state <= ST_READ;
            pass_count <= {COUNT_W{1'b0}};
          end
        end
        ST_READ: begin
          pass_count <= pass_count + 1'b1;
          if (pass_count == READS - 1'b1) pass_state <= ST_DRAIN;
        end
        ST_DRAIN: begin
          cross_wait <= 3'd0;
          if (!pass_valid_r1 && !pass_valid_r2 && !pass_valid_r3 && !mom_valid_r4 &&
              mom_valid_pipe == 2'b00) begin
            pass_state <= ST_CROSS;
          end
        end
        ST_CROSS: begin
          cross_wait <= cross_wait + 1'b1;
          if (cross_wait == 3'd6) begin
            pass_state <= ST_ROOT;
            root_bit   <= 4'd8;
            root_wait  <= 3'd0;
          end
        end
        ST_ROOT: begin
          root_wait <= root_wait + 1'b1;
          if (root_wait == 3'd5) begin
            root_wait <= 3'd0;
            root_bit  <= root_bit - 1'b1;
            if (root_bit == 4'd0) pass_state <= ST_DONE;
          end
        end
        default: begin
          pass_state   <= ST_IDLE;
          result_valid <= 1'b1;
        end
      endcase
    end
  end

  // Threshold and moment scale from the peak
  always @(posedge clk) begin
    if (pass_state == ST_IDLE && pass_start) begin
      pass_thr <= prof_peak >> (thr_shift + SNP_TRK_THR_OFFSET[3:0]);
      pass_scale <= (pass_peak_lead > MOMENT_TOP) ? pass_peak_lead - MOMENT_TOP : {POS_W{1'b0}};
      pass_present <= (prof_peak != {FOLD_W{1'b0}});
      pass_lo <= comb6 ? COMB6_LO_WORD[7:0] : COMB4_LO_WORD[7:0];
      pass_hi <= comb6 ? COMB6_HI_WORD[7:0] : COMB4_HI_WORD[7:0];
    end
  end

  // Read data, then the folded value of each delay
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_r1 <= 1'b0;
      pass_valid_r2 <= 1'b0;
      pass_valid_r3 <= 1'b0;
    end else if (srst || frame_first) begin
      pass_valid_r1 <= 1'b0;
      pass_valid_r2 <= 1'b0;
      pass_valid_r3 <= 1'b0;
    end else begin
      pass_valid_r1 <= pass_read;
      pass_valid_r2 <= pass_valid_r1;
      pass_valid_r3 <= pass_valid_r2 && pass_odd_r2;
    end
  end

  always @(posedge clk) begin
    pass_odd_r1 <= pass_count[0];
    pass_u_r1 <= pass_u;
    pass_odd_r2 <= pass_odd_r1;
    pass_u_r2 <= pass_u_r1;
    pass_value_r2 <= pass_value_r1;
    if (pass_valid_r2 && !pass_odd_r2) pass_low_r3 <= pass_value_r2;
    pass_q_r3 <= {1'b0, pass_low_r3} + {1'b0, pass_value_r2};
    pass_u_r3 <= pass_u_r2;
  end

  // First path and the taps of the spread window, both inside the
  // unambiguous delays of the comb, because the profile repeats beyond them
  assign pass_ge = (pass_q_r3 >= pass_thr);
  assign pass_in_range = (pass_u_r3 >= pass_lo) && (pass_u_r3 <= pass_hi);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_found <= 1'b0;
      pass_window <= 1'b0;
      pass_first <= 8'd0;
      pass_r <= 5'd0;
      pass_rsq <= 10'd0;
      mom_valid_r4 <= 1'b0;
    end else if (srst || frame_first || (pass_state == ST_IDLE && pass_start)) begin
      pass_found <= 1'b0;
      pass_window <= 1'b0;
      pass_first <= 8'd0;
      pass_r <= 5'd0;
      pass_rsq <= 10'd0;
      mom_valid_r4 <= 1'b0;
    end else begin
      mom_valid_r4 <= 1'b0;
      if (pass_valid_r3) begin
        if (!pass_found && pass_ge && pass_in_range) begin
          pass_found <= 1'b1;
          pass_window <= (pass_u_r3 != pass_hi);
          pass_first <= pass_u_r3;
          pass_r <= 5'd0;
          pass_rsq <= 10'd0;
          mom_valid_r4 <= 1'b1;
        end else if (pass_window) begin
          pass_r <= pass_r + 1'b1;
          pass_rsq <= pass_rsq + {4'd0, pass_r, 1'b0} + 10'd1;
          pass_window <= ({3'd0, pass_r} + 8'd1 < LAST_TAP) && (pass_u_r3 != pass_hi);
          mom_valid_r4 <= pass_ge;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (pass_valid_r3 && !pass_found && pass_ge && pass_in_range) begin
      mom_r_r4   <= 6'sd0;
      mom_rsq_r4 <= 11'sd0;
    end else begin
      mom_r_r4   <= {1'b0, pass_r + 1'b1};
      mom_rsq_r4 <= {1'b0, pass_rsq + {4'd0, pass_r, 1'b0} + 10'd1};
    end
    mom_v_r4 <= {1'b0, pass_q_r3[pass_scale+:V_W]};
  end

  // Moment products
  snp_mul #(
      .A_WIDTH(V_W + 1),
      .B_WIDTH(6)
  ) u_mul_vr (
      .clk(clk),
      .a  (mom_v_r4),
      .b  (mom_r_r4),
      .p  (mom_vr_r6)
  );

  snp_mul #(
      .A_WIDTH(V_W + 1),
      .B_WIDTH(11)
  ) u_mul_vrsq (
      .clk(clk),
      .a  (mom_v_r4),
      .b  (mom_rsq_r4),
      .p  (mom_vrsq_r6)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mom_valid_pipe <= 2'b00;
      mom_s0 <= {S0_W{1'b0}};
      mom_s1 <= {S1_W{1'b0}};
      mom_s2 <= {S2_W{1'b0}};
    end else if (srst || frame_first || (pass_state == ST_IDLE && pass_start)) begin
      mom_valid_pipe <= 2'b00;
      mom_s0 <= {S0_W{1'b0}};
      mom_s1 <= {S1_W{1'b0}};
      mom_s2 <= {S2_W{1'b0}};
    end else begin
      mom_valid_pipe <= {mom_valid_pipe[0], mom_valid_r4};
      if (mom_valid_r4) mom_s0 <= mom_s0 + {{(S0_W - V_W - 1) {1'b0}}, mom_v_r4};
      if (mom_valid_pipe[1]) begin
        mom_s1 <= mom_s1 + {{(S1_W - V_W - 7) {mom_vr_r6[V_W+6]}}, mom_vr_r6};
        mom_s2 <= mom_s2 + {{(S2_W - V_W - 12) {mom_vrsq_r6[V_W+11]}}, mom_vrsq_r6};
      end
    end
  end

  // Spread bit by bit: keep a bit while (sd S0)^2 <= 256 X
  always @(*) begin
    root_cand = {1'b0, root_sd | (9'd1 << root_bit)};
  end

  snp_mul #(
      .A_WIDTH(SPREAD_W + 1),
      .B_WIDTH(S0_W)
  ) u_mul_m1 (
      .clk(clk),
      .a  (root_cand),
      .b  (mom_s0),
      .p  (root_m1)
  );

  // Share one wide multiplier between S0 S2, S1^2 and the squares of the
  // search, because each runs once per profile
  always @(posedge clk) begin
    if (pass_state == ST_CROSS && cross_wait == 3'd0) begin
      wide_a <= {{(M1_W - S0_W) {mom_s0[S0_W-1]}}, mom_s0};
      wide_b <= mom_s2;
    end else if (pass_state == ST_CROSS && cross_wait == 3'd3) begin
      wide_a <= {{(M1_W - S1_W) {mom_s1[S1_W-1]}}, mom_s1};
      wide_b <= {{(M1_W - S1_W) {mom_s1[S1_W-1]}}, mom_s1};
    end else if (pass_state == ST_ROOT && root_wait == 3'd2) begin
      wide_a <= root_m1;
      wide_b <= root_m1;
    end
  end

  snp_mul #(
      .A_WIDTH(M1_W),
      .B_WIDTH(M1_W)
  ) u_mul_wide (
      .clk(clk),
      .a  (wide_a),
      .b  (wide_b),
      .p  (wide_p)
  );

  assign cross_diff = cross_first - wide_p;

  always @(posedge clk) begin
    if (pass_state == ST_CROSS && cross_wait == 3'd3) cross_first <= wide_p;
    if (pass_state == ST_CROSS && cross_wait == 3'd6) begin
      root_limit <= {cross_diff[M2_W-9:0], 8'd0};
    end
    if (pass_state == ST_CROSS) begin
      root_sd <= {SPREAD_W{1'b0}};
    end else if (pass_state == ST_ROOT && root_wait == 3'd5 && wide_p <= root_limit) begin
      root_sd <= root_cand[SPREAD_W-1:0];
    end
  end

  // Results
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_present <= 1'b0;
      result_first   <= 8'd0;
      result_spread  <= {SPREAD_W{1'b0}};
      result_class   <= 2'd0;
    end else if (pass_state == ST_DONE) begin
      result_present <= pass_present && pass_found;
      result_first   <= pass_present && pass_found ? pass_first - 8'd128 : 8'd0;
      result_spread  <= pass_present && pass_found ? root_sd : {SPREAD_W{1'b0}};
      if (!(pass_present && pass_found) || root_sd < 9'd16) result_class <= 2'd0;
      else if (root_sd < 9'd32) result_class <= 2'd1;
      else if (root_sd < 9'd64) result_class <= 2'd2;
      else result_class <= 2'd3;
    end
  end

  assign busy = prof_writing || prof_valid_s0 || (|prof_valid_pipe) || (|prof_last_pipe) ||
      (pass_state != ST_IDLE) || result_valid;

endmodule

// SSS correlator and metric store

module snp_sss_corr #(
    parameter integer LEADERS  = 4,
    parameter integer LEADER_W = 11
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              test_en,
    input  wire                              seq_srst,
    input  wire                              seq_ram_sleep_sss,
    input  wire                              sss_store_sleep,
    input  wire                              sss_buf_we,
    input  wire       [                 8:0] sss_buf_waddr,
    input  wire       [                31:0] sss_buf_wdata,
    input  wire                              sss_corr_start,
    input  wire                              sss_corr_search,
    input  wire       [                 1:0] sss_corr_nid2,
    input  wire       [                 8:0] sss_corr_nid1,
    input  wire       [                 1:0] sss_corr_cand,
    input  wire                              sss_corr_fresh,
    output reg                               sss_corr_done,
    output reg signed [                15:0] sss_corr_m1,
    output reg signed [                15:0] sss_corr_m2,
    output wire       [                 8:0] sss_corr_id1,
    output wire       [                 1:0] sss_corr_shift1,
    output reg signed [                22:0] sss_corr_c_re,
    output reg signed [                22:0] sss_corr_c_im,
    output reg signed [                15:0] sss_corr_s_re,
    output reg signed [                15:0] sss_corr_s_im,
    output wire       [LEADERS*LEADER_W-1:0] sss_corr_leaders,
    output reg                               sss_corr_found,
    output wire                              sss_corr_busy
);

  `include "snp_sss_tables.vh"

  localparam integer SEQ_W = 127;
  localparam integer ACC_W = 23;
  localparam [6:0] RE_LAST = 7'd126;
  localparam [8:0] SHIFT_BASE = 9'd127;
  localparam [6:0] STORE_READ_RE = 7'd64;
  localparam [8:0] ID1_LAST = 9'd335;
  localparam [6:0] ID1_WRAP = 7'd111;
  localparam [1:0] SHIFT_LAST = 2'd2;
  localparam [1:0] SHIFT_ZERO = 2'd1;
  localparam signed [15:0] METRIC_MIN = -16'sd32768;
  localparam signed [15:0] METRIC_MAX = 16'sd32767;
  localparam integer SUM_W = 25;
  localparam integer FOUND_W = 32;
  localparam integer TERM_W = ACC_W - 5;
  localparam signed [TERM_W:0] SUM_MAX = 32767;
  localparam signed [TERM_W:0] SUM_MIN = -32768;
  localparam integer PAIR_W = 32;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SEEK = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;
  localparam [1:0] ST_DRAIN = 2'd3;

  // Hypothesis tag carried down the pipeline
  localparam integer HYP_W = 10;
  localparam integer ID1_W = 9;
  localparam integer SHIFT_W = 2;
  localparam integer TAG_W = HYP_W + ID1_W + SHIFT_W;

  // Flags of one RE, then the tag
  localparam integer FLAG_W = 4;
  localparam integer SIGN_BIT = TAG_W + 3;
  localparam integer FIRST_BIT = TAG_W + 2;
  localparam integer LAST_BIT = TAG_W + 1;
  localparam integer FINAL_BIT = TAG_W;

  // Rotate a sequence register by a constant, bit k becomes x(k + amount)
  function [SEQ_W-1:0] rotate;
    input [SEQ_W-1:0] x;
    input integer amount;
    begin
      rotate = (x >> amount) | (x << (SEQ_W - amount));
    end
  endfunction

  reg [1:0] sss_corr_state;
  reg sss_corr_mode_search;
  reg sss_corr_fresh_q;
  reg [1:0] sss_corr_cand_q;
  reg [8:0] sss_corr_target;

  reg [8:0] sss_corr_id1_s0;
  reg [6:0] sss_corr_wrap_s0;
  reg [1:0] sss_corr_shift_s0;
  reg [6:0] sss_corr_re_s0;
  reg [9:0] sss_corr_hyp_s0;
  reg [SEQ_W-1:0] sss_corr_base0;
  reg [SEQ_W-1:0] sss_corr_base1;
  reg [SEQ_W-1:0] sss_corr_work0;
  reg [SEQ_W-1:0] sss_corr_work1;

  // Base sequences of the next identity
  wire sss_corr_wrap = sss_corr_wrap_s0 == ID1_WRAP;
  wire [SEQ_W-1:0] sss_corr_wrap_base0 = rotate(sss_corr_base0, 15);
  wire [SEQ_W-1:0] sss_corr_next_base0 = sss_corr_wrap ? sss_corr_wrap_base0 : sss_corr_base0;
  wire [SEQ_W-1:0] sss_corr_next_base1 = sss_corr_wrap ? SSS_SEQ_X1 : rotate(sss_corr_base1, 1);

  // Initial bases for root N_ID2
  reg [SEQ_W-1:0] sss_corr_init0;

  always @(*) begin
    case (sss_corr_nid2)
      2'd1: sss_corr_init0 = rotate(SSS_SEQ_X0, 5);
      2'd2: sss_corr_init0 = rotate(SSS_SEQ_X0, 10);
      default: sss_corr_init0 = SSS_SEQ_X0;
    endcase
  end

  // Hypothesis position
  wire sss_corr_running = sss_corr_state == ST_RUN;
  wire sss_corr_re_last = sss_corr_re_s0 == RE_LAST;
  wire sss_corr_id_last = !sss_corr_mode_search || sss_corr_shift_s0 == SHIFT_LAST;
  wire sss_corr_sign_s0 = sss_corr_work0[0] ^ sss_corr_work1[0];
  wire sss_corr_all_last = sss_corr_re_last && sss_corr_id_last &&
      (!sss_corr_mode_search || sss_corr_id1_s0 == ID1_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_corr_state       <= ST_IDLE;
      sss_corr_mode_search <= 1'b0;
      sss_corr_fresh_q     <= 1'b0;
      sss_corr_cand_q      <= 2'd0;
      sss_corr_target      <= 9'd0;
      sss_corr_id1_s0      <= 9'd0;
      sss_corr_wrap_s0     <= 7'd0;
      sss_corr_shift_s0    <= 2'd0;
      sss_corr_re_s0       <= 7'd0;
      sss_corr_hyp_s0      <= 10'd0;
      sss_corr_base0       <= {SEQ_W{1'b0}};
      sss_corr_base1       <= {SEQ_W{1'b0}};
      sss_corr_work0       <= {SEQ_W{1'b0}};
      sss_corr_work1       <= {SEQ_W{1'b0}};
    end else if (seq_srst) begin
      sss_corr_state <= ST_IDLE;
    end else begin
      case (sss_corr_state)
        ST_IDLE: begin
          if (sss_corr_start) begin
            sss_corr_mode_search <= sss_corr_search;
            sss_corr_fresh_q     <= sss_corr_fresh || !sss_corr_search;
            sss_corr_cand_q      <= sss_corr_cand;
            sss_corr_target      <= sss_corr_search ? 9'd0 : sss_corr_nid1;
            sss_corr_id1_s0      <= 9'd0;
            sss_corr_wrap_s0     <= 7'd0;
            sss_corr_shift_s0    <= sss_corr_search ? 2'd0 : SHIFT_ZERO;
            sss_corr_re_s0       <= 7'd0;
            sss_corr_hyp_s0      <= 10'd0;
            sss_corr_base0       <= sss_corr_init0;
            sss_corr_base1       <= SSS_SEQ_X1;
            sss_corr_state       <= ST_SEEK;
          end
        end

        // Step the bases to the identity of an SSB job
        ST_SEEK: begin
          if (sss_corr_id1_s0 == sss_corr_target) begin
            sss_corr_work0 <= sss_corr_base0;
            sss_corr_work1 <= sss_corr_base1;
            sss_corr_state <= ST_RUN;
          end else begin
            sss_corr_id1_s0  <= sss_corr_id1_s0 + 9'd1;
            sss_corr_wrap_s0 <= sss_corr_wrap ? 7'd0 : sss_corr_wrap_s0 + 7'd1;
            sss_corr_base0   <= sss_corr_next_base0;
            sss_corr_base1   <= sss_corr_next_base1;
          end
        end

        ST_RUN: begin
          sss_corr_re_s0 <= sss_corr_re_last ? 7'd0 : sss_corr_re_s0 + 7'd1;
          if (!sss_corr_re_last) begin
            sss_corr_work0 <= rotate(sss_corr_work0, 1);
            sss_corr_work1 <= rotate(sss_corr_work1, 1);
          end else if (sss_corr_all_last) begin
            sss_corr_state <= ST_DRAIN;
          end else if (sss_corr_id_last) begin
            sss_corr_hyp_s0   <= sss_corr_hyp_s0 + 10'd1;
            sss_corr_shift_s0 <= 2'd0;
            sss_corr_id1_s0   <= sss_corr_id1_s0 + 9'd1;
            sss_corr_wrap_s0  <= sss_corr_wrap ? 7'd0 : sss_corr_wrap_s0 + 7'd1;
            sss_corr_base0    <= sss_corr_next_base0;
            sss_corr_base1    <= sss_corr_next_base1;
            sss_corr_work0    <= sss_corr_next_base0;
            sss_corr_work1    <= sss_corr_next_base1;
          end else begin
            sss_corr_hyp_s0   <= sss_corr_hyp_s0 + 10'd1;
            sss_corr_shift_s0 <= sss_corr_shift_s0 + 2'd1;
            sss_corr_work0    <= sss_corr_base0;
            sss_corr_work1    <= sss_corr_base1;
          end
        end

        // Wait for the last metric to be written
        ST_DRAIN: begin
          if (sss_corr_done) begin
            sss_corr_state <= ST_IDLE;
          end
        end

        default: sss_corr_state <= ST_IDLE;
      endcase
    end
  end

  // Product buffer, written by the front end, read here
  wire [31:0] sss_buf_rdata;
  reg  [ 8:0] sss_buf_raddr;

  always @(*) begin
    if (!sss_corr_mode_search) sss_buf_raddr = {2'd0, sss_corr_re_s0};
    else if (sss_corr_shift_s0 == 2'd0) sss_buf_raddr = {2'd0, sss_corr_re_s0};
    else if (sss_corr_shift_s0 == 2'd1) sss_buf_raddr = {2'd0, sss_corr_re_s0} + SHIFT_BASE;
    else sss_buf_raddr = {2'd0, sss_corr_re_s0} + {SHIFT_BASE[7:0], 1'b0};
  end

  snp_ram_1p #(
      .DEPTH     (381),
      .WIDTH     (32),
      .ADDR_WIDTH(9)
  ) u_buf (
      .clk  (clk),
      .test_en(test_en),
      .sleep(seq_ram_sleep_sss),
      .en   (sss_buf_we || sss_corr_running),
      .we   (sss_buf_we),
      .addr (sss_buf_we ? sss_buf_waddr : sss_buf_raddr),
      .wmask({32{1'b1}}),
      .wdata(sss_buf_wdata),
      .rdata(sss_buf_rdata)
  );

  // Accumulate one hypothesis
  wire [TAG_W-1:0] sss_corr_tag_s0 = {sss_corr_hyp_s0, sss_corr_id1_s0, sss_corr_shift_s0};
  reg sss_corr_valid_s1;
  reg [FLAG_W+TAG_W-1:0] sss_corr_item_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_corr_valid_s1 <= 1'b0;
      sss_corr_item_s1  <= {(FLAG_W + TAG_W) {1'b0}};
    end else begin
      sss_corr_valid_s1 <= sss_corr_running && !seq_srst;
      sss_corr_item_s1 <= {
        sss_corr_sign_s0,
        sss_corr_re_s0 == 7'd0,
        sss_corr_re_last,
        sss_corr_all_last,
        sss_corr_tag_s0
      };
    end
  end

  // Register the buffer data, the macro read leaves no room for the add
  reg sss_corr_valid_r;
  reg [FLAG_W+TAG_W-1:0] sss_corr_item_r;
  reg signed [15:0] sss_corr_z_re;
  reg signed [15:0] sss_corr_z_im;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_corr_valid_r <= 1'b0;
      sss_corr_item_r  <= {(FLAG_W + TAG_W) {1'b0}};
      sss_corr_z_re    <= 16'sd0;
      sss_corr_z_im    <= 16'sd0;
    end else begin
      sss_corr_valid_r <= sss_corr_valid_s1 && !seq_srst;
      sss_corr_item_r  <= sss_corr_item_s1;
      if (sss_corr_valid_s1) begin
        sss_corr_z_re <= sss_buf_rdata[15:0];
        sss_corr_z_im <= sss_buf_rdata[31:16];
      end
    end
  end

  wire sss_corr_sign_r = sss_corr_item_r[SIGN_BIT];
  wire sss_corr_first_r = sss_corr_item_r[FIRST_BIT];
  wire sss_corr_last_r = sss_corr_item_r[LAST_BIT];
  wire sss_corr_final_r = sss_corr_item_r[FINAL_BIT];
  wire [TAG_W-1:0] sss_corr_tag_r = sss_corr_item_r[TAG_W-1:0];

  reg signed [ACC_W-1:0] sss_corr_acc_re;
  reg signed [ACC_W-1:0] sss_corr_acc_im;
  wire signed [ACC_W-1:0] sss_corr_base_re = sss_corr_first_r ? {ACC_W{1'b0}} : sss_corr_acc_re;
  wire signed [ACC_W-1:0] sss_corr_base_im = sss_corr_first_r ? {ACC_W{1'b0}} : sss_corr_acc_im;

  reg sss_corr_valid_s2;
  reg sss_corr_final_s2;
  reg [TAG_W-1:0] sss_corr_tag_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_corr_acc_re   <= {ACC_W{1'b0}};
      sss_corr_acc_im   <= {ACC_W{1'b0}};
      sss_corr_valid_s2 <= 1'b0;
      sss_corr_final_s2 <= 1'b0;
      sss_corr_tag_s2   <= {TAG_W{1'b0}};
    end else begin
      sss_corr_valid_s2 <= sss_corr_valid_r && sss_corr_last_r && !seq_srst;
      sss_corr_final_s2 <= sss_corr_final_r;
      sss_corr_tag_s2   <= sss_corr_tag_r;
      if (sss_corr_valid_r) begin
        if (sss_corr_sign_r) begin
          sss_corr_acc_re <= sss_corr_base_re - {{(ACC_W - 16) {sss_corr_z_re[15]}}, sss_corr_z_re};
          sss_corr_acc_im <= sss_corr_base_im - {{(ACC_W - 16) {sss_corr_z_im[15]}}, sss_corr_z_im};
        end else begin
          sss_corr_acc_re <= sss_corr_base_re + {{(ACC_W - 16) {sss_corr_z_re[15]}}, sss_corr_z_re};
          sss_corr_acc_im <= sss_corr_base_im + {{(ACC_W - 16) {sss_corr_z_im[15]}}, sss_corr_z_im};
        end
      end
    end
  end

  // Read the stored sum in mid-hypothesis, write the new one after it
  wire sss_corr_store_read = sss_corr_running && sss_corr_mode_search &&
      sss_corr_re_s0 == STORE_READ_RE;
  reg sss_corr_store_read_q;
  reg signed [15:0] sss_corr_old_re;
  reg signed [15:0] sss_corr_old_im;
  wire [PAIR_W-1:0] sss_corr_store_rdata;

  // Burst term of the sum, rnd(A, 5)
  wire signed [ACC_W-1:0] sss_corr_round_re = sss_corr_acc_re + 23'sd16;
  wire signed [ACC_W-1:0] sss_corr_round_im = sss_corr_acc_im + 23'sd16;

  localparam integer RESULT_W = TAG_W + 2 * ACC_W;

  reg sss_corr_valid_s3;
  reg sss_corr_final_s3;
  reg [RESULT_W-1:0] sss_corr_result_s3;
  reg signed [TERM_W-1:0] sss_corr_term_re_s3;
  reg signed [TERM_W-1:0] sss_corr_term_im_s3;
  reg sss_corr_valid_s4;
  reg sss_corr_final_s4;
  reg [RESULT_W-1:0] sss_corr_result_s4;
  reg signed [15:0] sss_corr_sum_re_s4;
  reg signed [15:0] sss_corr_sum_im_s4;

  // Saturate a sum of the stored value and the burst term to 16 bits
  function [15:0] saturate_sum;
    input [15:0] old;
    input [TERM_W-1:0] term;
    input fresh;
    reg signed [TERM_W:0] wide;
    begin
      wide = $signed({term[TERM_W-1], term});
      if (!fresh) wide = wide + $signed({{(TERM_W - 15) {old[15]}}, old});
      if (wide > SUM_MAX) saturate_sum = 16'h7fff;
      else if (wide < SUM_MIN) saturate_sum = 16'h8000;
      else saturate_sum = wide[15:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_corr_store_read_q <= 1'b0;
      sss_corr_old_re       <= 16'sd0;
      sss_corr_old_im       <= 16'sd0;
      sss_corr_valid_s3     <= 1'b0;
      sss_corr_final_s3     <= 1'b0;
      sss_corr_result_s3    <= {RESULT_W{1'b0}};
      sss_corr_term_re_s3   <= {TERM_W{1'b0}};
      sss_corr_term_im_s3   <= {TERM_W{1'b0}};
      sss_corr_valid_s4     <= 1'b0;
      sss_corr_final_s4     <= 1'b0;
      sss_corr_result_s4    <= {RESULT_W{1'b0}};
      sss_corr_sum_re_s4    <= 16'sd0;
      sss_corr_sum_im_s4    <= 16'sd0;
    end else begin
      sss_corr_store_read_q <= sss_corr_store_read;
      if (sss_corr_store_read_q) begin
        sss_corr_old_re <= sss_corr_store_rdata[15:0];
        sss_corr_old_im <= sss_corr_store_rdata[31:16];
      end

      sss_corr_valid_s3 <= sss_corr_valid_s2 && !seq_srst;
      sss_corr_final_s3 <= sss_corr_final_s2;
      if (sss_corr_valid_s2) begin
        sss_corr_result_s3  <= {sss_corr_tag_s2, sss_corr_acc_re, sss_corr_acc_im};
        sss_corr_term_re_s3 <= sss_corr_round_re[ACC_W-1:5];
        sss_corr_term_im_s3 <= sss_corr_round_im[ACC_W-1:5];
      end

      sss_corr_valid_s4 <= sss_corr_valid_s3 && !seq_srst;
      sss_corr_final_s4 <= sss_corr_final_s3;
      if (sss_corr_valid_s3) begin
        sss_corr_result_s4 <= sss_corr_result_s3;
        sss_corr_sum_re_s4 <= saturate_sum(sss_corr_old_re, sss_corr_term_re_s3, sss_corr_fresh_q);
        sss_corr_sum_im_s4 <= saturate_sum(sss_corr_old_im, sss_corr_term_im_s3, sss_corr_fresh_q);
      end
    end
  end

  // Metric store, 1024 words per candidate, the sum of each identity and shift
  wire [HYP_W-1:0] sss_corr_hyp_s4 = sss_corr_result_s4[RESULT_W-1-:HYP_W];
  wire sss_corr_store_write = sss_corr_valid_s4 && sss_corr_mode_search;

  snp_ram_1p #(
      .DEPTH     (4096),
      .WIDTH     (PAIR_W),
      .ADDR_WIDTH(12)
  ) u_store (
      .clk(clk),
      .test_en(test_en),
      .sleep(sss_store_sleep),
      .en(sss_corr_store_read || sss_corr_store_write),
      .we(sss_corr_store_write),
      .addr (sss_corr_store_write ? {sss_corr_cand_q, sss_corr_hyp_s4} :
                                    {sss_corr_cand_q, sss_corr_hyp_s0}),
      .wmask({PAIR_W{1'b1}}),
      .wdata({sss_corr_sum_im_s4, sss_corr_sum_re_s4}),
      .rdata(sss_corr_store_rdata)
  );

  // Magnitude of the sum, larger part plus 3/8 of the smaller, capped
  wire [16:0] sss_corr_abs_re = sss_corr_sum_re_s4[15] ? 17'd0 - {1'b1, sss_corr_sum_re_s4} :
      {1'b0, sss_corr_sum_re_s4};
  wire [16:0] sss_corr_abs_im = sss_corr_sum_im_s4[15] ? 17'd0 - {1'b1, sss_corr_sum_im_s4} :
      {1'b0, sss_corr_sum_im_s4};
  wire sss_corr_re_larger = sss_corr_abs_re > sss_corr_abs_im;
  wire [16:0] sss_corr_larger = sss_corr_re_larger ? sss_corr_abs_re : sss_corr_abs_im;
  wire [16:0] sss_corr_smaller = sss_corr_re_larger ? sss_corr_abs_im : sss_corr_abs_re;
  wire [18:0] sss_corr_smaller_3 = {1'b0, sss_corr_smaller, 1'b0} + {2'd0, sss_corr_smaller};
  wire [18:0] sss_corr_mag = {2'd0, sss_corr_larger} + {3'd0, sss_corr_smaller_3[18:3]};
  wire [15:0] sss_corr_metric = sss_corr_mag > 19'd32767 ? METRIC_MAX : sss_corr_mag[15:0];

  reg sss_corr_valid_s5;
  reg sss_corr_final_s5;
  reg [RESULT_W-1:0] sss_corr_result_s5;
  reg signed [15:0] sss_corr_sum_re_s5;
  reg signed [15:0] sss_corr_sum_im_s5;
  reg signed [15:0] sss_corr_metric_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_corr_valid_s5  <= 1'b0;
      sss_corr_final_s5  <= 1'b0;
      sss_corr_result_s5 <= {RESULT_W{1'b0}};
      sss_corr_sum_re_s5 <= 16'sd0;
      sss_corr_sum_im_s5 <= 16'sd0;
      sss_corr_metric_s5 <= 16'sd0;
    end else begin
      sss_corr_valid_s5 <= sss_corr_valid_s4 && !seq_srst;
      sss_corr_final_s5 <= sss_corr_final_s4;
      if (sss_corr_valid_s4) begin
        sss_corr_result_s5 <= sss_corr_result_s4;
        sss_corr_sum_re_s5 <= sss_corr_sum_re_s4;
        sss_corr_sum_im_s5 <= sss_corr_sum_im_s4;
        sss_corr_metric_s5 <= sss_corr_metric;
      end
    end
  end

  // Unpack the hypothesis that ends
  wire [HYP_W-1:0] sss_corr_hyp_s5;
  wire [ID1_W-1:0] sss_corr_id1_s5;
  wire [SHIFT_W-1:0] sss_corr_shift_s5;
  wire signed [ACC_W-1:0] sss_corr_a_re_s5;
  wire signed [ACC_W-1:0] sss_corr_a_im_s5;

  assign {sss_corr_hyp_s5, sss_corr_id1_s5, sss_corr_shift_s5, sss_corr_a_re_s5, sss_corr_a_im_s5} =
      sss_corr_result_s5;

  // Four leaders in falling metric, a tie keeps the lower hypothesis ahead
  reg [LEADERS-1:0] sss_lead_valid;
  reg signed [15:0] sss_lead_metric[0:LEADERS-1];
  reg [LEADER_W-1:0] sss_lead_hyp[0:LEADERS-1];
  wire sss_corr_first_hyp = sss_corr_hyp_s5 == 10'd0;
  wire [LEADERS-1:0] sss_lead_ahead;
  genvar place;
  generate
    for (place = 0; place < LEADERS; place = place + 1) begin : g_ahead
      assign sss_lead_ahead[place] = sss_lead_valid[place] &&
          sss_lead_metric[place] >= sss_corr_metric_s5;
    end
  endgenerate
  wire sss_corr_new_best = sss_corr_first_hyp || !sss_lead_ahead[0];
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_lead_valid <= {LEADERS{1'b0}};
      for (slot = 0; slot < LEADERS; slot = slot + 1) begin
        sss_lead_metric[slot] <= METRIC_MIN;
        sss_lead_hyp[slot]    <= {LEADER_W{1'b0}};
      end
    end else if (sss_corr_valid_s5) begin
      if (sss_corr_first_hyp) begin
        sss_lead_valid     <= {{(LEADERS - 1) {1'b0}}, 1'b1};
        sss_lead_metric[0] <= sss_corr_metric_s5;
        sss_lead_hyp[0]    <= {sss_corr_id1_s5, sss_corr_shift_s5};
      end else begin
        if (!sss_lead_ahead[0]) begin
          sss_lead_valid[0]  <= 1'b1;
          sss_lead_metric[0] <= sss_corr_metric_s5;
          sss_lead_hyp[0]    <= {sss_corr_id1_s5, sss_corr_shift_s5};
        end
        for (slot = 1; slot < LEADERS; slot = slot + 1) begin
          if (!sss_lead_ahead[slot] && sss_lead_ahead[slot-1]) begin
            sss_lead_valid[slot]  <= 1'b1;
            sss_lead_metric[slot] <= sss_corr_metric_s5;
            sss_lead_hyp[slot]    <= {sss_corr_id1_s5, sss_corr_shift_s5};
          end else if (!sss_lead_ahead[slot]) begin
            sss_lead_valid[slot]  <= sss_lead_valid[slot-1];
            sss_lead_metric[slot] <= sss_lead_metric[slot-1];
            sss_lead_hyp[slot]    <= sss_lead_hyp[slot-1];
          end
        end
      end
    end
  end

  assign {sss_corr_id1, sss_corr_shift1} = sss_lead_hyp[0];
  generate
    for (place = 0; place < LEADERS; place = place + 1) begin : g_leaders
      assign sss_corr_leaders[LEADER_W*place+:LEADER_W] = sss_lead_hyp[place];
    end
  endgenerate

  always @(*) begin
    sss_corr_m1 = sss_lead_metric[0];
    sss_corr_m2 = sss_lead_valid[1] ? sss_lead_metric[1] : METRIC_MIN;
  end

  // Pairs of the best hypothesis: this burst and the sum
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_corr_done <= 1'b0;
      sss_corr_c_re <= {ACC_W{1'b0}};
      sss_corr_c_im <= {ACC_W{1'b0}};
      sss_corr_s_re <= 16'sd0;
      sss_corr_s_im <= 16'sd0;
    end else begin
      sss_corr_done <= sss_corr_valid_s5 && sss_corr_final_s5 && !seq_srst;
      if (sss_corr_valid_s5 && sss_corr_new_best) begin
        sss_corr_c_re <= sss_corr_a_re_s5;
        sss_corr_c_im <= sss_corr_a_im_s5;
        sss_corr_s_re <= sss_corr_sum_re_s5;
        sss_corr_s_im <= sss_corr_sum_im_s5;
      end
    end
  end

  // Sum of the metrics of the item, the noise reference of the found bit
  reg [SUM_W-1:0] sss_corr_metric_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_corr_metric_sum <= {SUM_W{1'b0}};
    end else if (sss_corr_valid_s5) begin
      sss_corr_metric_sum <= (sss_corr_first_hyp ? {SUM_W{1'b0}} : sss_corr_metric_sum) +
          {{(SUM_W - 15) {1'b0}}, sss_corr_metric_s5[14:0]};
    end
  end

  // Found when 8064 M1 >= 33 S, registered twice
  wire [FOUND_W-1:0] sss_corr_sum_wide = {{(FOUND_W - SUM_W) {1'b0}}, sss_corr_metric_sum};
  wire [FOUND_W-1:0] sss_corr_m1_wide = {{(FOUND_W - 15) {1'b0}}, sss_corr_m1[14:0]};
  wire [FOUND_W-1:0] sss_corr_m1_scaled = (sss_corr_m1_wide << 13) - (sss_corr_m1_wide << 7);
  reg  [FOUND_W-1:0] sss_corr_bar;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_corr_bar   <= {FOUND_W{1'b0}};
      sss_corr_found <= 1'b0;
    end else begin
      sss_corr_bar <= (sss_corr_sum_wide << 5) + sss_corr_sum_wide;
      sss_corr_found <= !sss_corr_m1[15] && sss_corr_m1 != 16'sd0 &&
          sss_corr_m1_scaled >= sss_corr_bar;
    end
  end

  assign sss_corr_busy = sss_corr_state != ST_IDLE;

endmodule

// SSS correlator and metric store

module snp_sss_corr (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              seq_srst,
    input  wire              seq_ram_sleep_sss,
    input  wire              sss_store_sleep,
    input  wire              sss_buf_we,
    input  wire       [ 8:0] sss_buf_waddr,
    input  wire       [31:0] sss_buf_wdata,
    input  wire              sss_corr_start,
    input  wire              sss_corr_search,
    input  wire       [ 1:0] sss_corr_nid2,
    input  wire       [ 8:0] sss_corr_nid1,
    input  wire       [ 1:0] sss_corr_cand,
    input  wire              sss_corr_fresh,
    output reg               sss_corr_done,
    output reg signed [15:0] sss_corr_m1,
    output reg signed [15:0] sss_corr_m2,
    output reg        [ 8:0] sss_corr_id1,
    output reg        [ 1:0] sss_corr_shift1,
    output reg signed [22:0] sss_corr_c_re,
    output reg signed [22:0] sss_corr_c_im,
    output reg               sss_corr_found,
    output wire              sss_corr_busy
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
  localparam integer MAG_W = 24;
  localparam integer SUM_W = 25;
  localparam integer FOUND_W = 32;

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

  // Read the stored metric in mid-hypothesis, write the new one after it
  wire sss_corr_store_read = sss_corr_running && sss_corr_mode_search &&
      sss_corr_re_s0 == STORE_READ_RE;
  reg sss_corr_store_read_q;
  reg signed [15:0] sss_corr_old;
  wire [15:0] sss_corr_store_rdata;

  // Magnitude of the sum, larger part plus 3/8 of the smaller
  wire [ACC_W-1:0] sss_corr_abs_re = sss_corr_acc_re[ACC_W-1] ? -sss_corr_acc_re : sss_corr_acc_re;
  wire [ACC_W-1:0] sss_corr_abs_im = sss_corr_acc_im[ACC_W-1] ? -sss_corr_acc_im : sss_corr_acc_im;
  wire sss_corr_re_larger = sss_corr_abs_re > sss_corr_abs_im;
  wire [ACC_W-1:0] sss_corr_larger = sss_corr_re_larger ? sss_corr_abs_re : sss_corr_abs_im;
  wire [ACC_W-1:0] sss_corr_smaller = sss_corr_re_larger ? sss_corr_abs_im : sss_corr_abs_re;
  wire [MAG_W:0] sss_corr_smaller_3 = {1'b0, sss_corr_smaller, 1'b0} + {2'd0, sss_corr_smaller};
  wire [MAG_W:0] sss_corr_mag = {2'd0, sss_corr_larger} + (sss_corr_smaller_3 >> 3);
  wire [MAG_W:0] sss_corr_mag_round = (sss_corr_mag + 25'd8) >> 4;
  wire [15:0] sss_corr_u = sss_corr_mag_round > 25'd32767 ? METRIC_MAX : sss_corr_mag_round[15:0];

  // Register the burst metric, then accumulate it over the bursts
  localparam integer RESULT_W = TAG_W + 2 * ACC_W;

  reg sss_corr_valid_s3;
  reg sss_corr_final_s3;
  reg [RESULT_W-1:0] sss_corr_result_s3;
  reg signed [15:0] sss_corr_u_s3;
  reg sss_corr_valid_s4;
  reg sss_corr_final_s4;
  reg [RESULT_W-1:0] sss_corr_result_s4;
  reg signed [15:0] sss_corr_metric_s4;

  wire signed [16:0] sss_corr_sum = {sss_corr_u_s3[15], sss_corr_u_s3} +
      (sss_corr_fresh_q ? 17'sd0 : {sss_corr_old[15], sss_corr_old});
  wire signed [15:0] sss_corr_metric = (sss_corr_sum > 17'sd32767) ? METRIC_MAX :
      (sss_corr_sum < -17'sd32768) ? METRIC_MIN : sss_corr_sum[15:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_corr_store_read_q <= 1'b0;
      sss_corr_old          <= 16'sd0;
      sss_corr_valid_s3     <= 1'b0;
      sss_corr_final_s3     <= 1'b0;
      sss_corr_result_s3    <= {RESULT_W{1'b0}};
      sss_corr_u_s3         <= 16'sd0;
      sss_corr_valid_s4     <= 1'b0;
      sss_corr_final_s4     <= 1'b0;
      sss_corr_result_s4    <= {RESULT_W{1'b0}};
      sss_corr_metric_s4    <= 16'sd0;
    end else begin
      sss_corr_store_read_q <= sss_corr_store_read;
      if (sss_corr_store_read_q) begin
        sss_corr_old <= sss_corr_store_rdata;
      end

      sss_corr_valid_s3 <= sss_corr_valid_s2 && !seq_srst;
      sss_corr_final_s3 <= sss_corr_final_s2;
      if (sss_corr_valid_s2) begin
        sss_corr_result_s3 <= {sss_corr_tag_s2, sss_corr_acc_re, sss_corr_acc_im};
        sss_corr_u_s3      <= sss_corr_u;
      end

      sss_corr_valid_s4 <= sss_corr_valid_s3 && !seq_srst;
      sss_corr_final_s4 <= sss_corr_final_s3;
      if (sss_corr_valid_s3) begin
        sss_corr_result_s4 <= sss_corr_result_s3;
        sss_corr_metric_s4 <= sss_corr_metric;
      end
    end
  end

  // Unpack the hypothesis that ends
  wire [HYP_W-1:0] sss_corr_hyp_s4;
  wire [ID1_W-1:0] sss_corr_id1_s4;
  wire [SHIFT_W-1:0] sss_corr_shift_s4;
  wire signed [ACC_W-1:0] sss_corr_a_re_s4;
  wire signed [ACC_W-1:0] sss_corr_a_im_s4;

  assign {sss_corr_hyp_s4, sss_corr_id1_s4, sss_corr_shift_s4, sss_corr_a_re_s4, sss_corr_a_im_s4} =
      sss_corr_result_s4;

  // Metric store, 1024 words per candidate
  wire sss_corr_store_write = sss_corr_valid_s4 && sss_corr_mode_search;

  snp_ram_1p #(
      .DEPTH     (4096),
      .WIDTH     (16),
      .ADDR_WIDTH(12)
  ) u_store (
      .clk(clk),
      .sleep(sss_store_sleep),
      .en(sss_corr_store_read || sss_corr_store_write),
      .we(sss_corr_store_write),
      .addr (sss_corr_store_write ? {sss_corr_cand_q, sss_corr_hyp_s4} :
                                    {sss_corr_cand_q, sss_corr_hyp_s0}),
      .wmask({16{1'b1}}),
      .wdata(sss_corr_metric_s4),
      .rdata(sss_corr_store_rdata)
  );

  // Two largest metrics, the first hypothesis always loads
  wire sss_corr_first_hyp = sss_corr_hyp_s4 == 10'd0;
  wire sss_corr_new_best = sss_corr_first_hyp || sss_corr_metric_s4 > sss_corr_m1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_corr_done   <= 1'b0;
      sss_corr_m1     <= METRIC_MIN;
      sss_corr_m2     <= METRIC_MIN;
      sss_corr_id1    <= 9'd0;
      sss_corr_shift1 <= SHIFT_ZERO;
      sss_corr_c_re   <= {ACC_W{1'b0}};
      sss_corr_c_im   <= {ACC_W{1'b0}};
    end else begin
      sss_corr_done <= sss_corr_valid_s4 && sss_corr_final_s4 && !seq_srst;
      if (sss_corr_valid_s4) begin
        if (sss_corr_new_best) begin
          sss_corr_m2     <= sss_corr_first_hyp ? METRIC_MIN : sss_corr_m1;
          sss_corr_m1     <= sss_corr_metric_s4;
          sss_corr_id1    <= sss_corr_id1_s4;
          sss_corr_shift1 <= sss_corr_shift_s4;
          sss_corr_c_re   <= sss_corr_a_re_s4;
          sss_corr_c_im   <= sss_corr_a_im_s4;
        end else if (sss_corr_metric_s4 > sss_corr_m2) begin
          sss_corr_m2 <= sss_corr_metric_s4;
        end
      end
    end
  end

  // Sum of the metrics of the item, the noise reference of the found bit
  reg [SUM_W-1:0] sss_corr_metric_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_corr_metric_sum <= {SUM_W{1'b0}};
    end else if (sss_corr_valid_s4) begin
      sss_corr_metric_sum <= (sss_corr_first_hyp ? {SUM_W{1'b0}} : sss_corr_metric_sum) +
          {{(SUM_W - 15) {1'b0}}, sss_corr_metric_s4[14:0]};
    end
  end

  // Bursts summed in the metrics of each candidate, up to 7
  reg [2:0] sss_corr_bursts[0:3];
  reg [2:0] sss_corr_count;
  integer cand;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_corr_count <= 3'd0;
      for (cand = 0; cand < 4; cand = cand + 1) begin
        sss_corr_bursts[cand] <= 3'd0;
      end
    end else if (sss_corr_state == ST_IDLE && sss_corr_start) begin
      if (!sss_corr_search || sss_corr_fresh) begin
        sss_corr_count <= 3'd1;
      end else if (sss_corr_bursts[sss_corr_cand] != 3'd7) begin
        sss_corr_count <= sss_corr_bursts[sss_corr_cand] + 3'd1;
      end else begin
        sss_corr_count <= 3'd7;
      end
      if (sss_corr_search) begin
        sss_corr_bursts[sss_corr_cand] <= sss_corr_fresh ? 3'd1 :
            (sss_corr_bursts[sss_corr_cand] == 3'd7 ? 3'd7 : sss_corr_bursts[sss_corr_cand] + 3'd1);
      end
    end
  end

  // Threshold factor in eighths, lower as the bursts average the noise
  reg [5:0] sss_corr_factor;

  always @(*) begin
    case (sss_corr_count)
      3'd0, 3'd1: sss_corr_factor = 6'd33;
      3'd2: sss_corr_factor = 6'd26;
      3'd3: sss_corr_factor = 6'd23;
      3'd4: sss_corr_factor = 6'd21;
      default: sss_corr_factor = 6'd20;
    endcase
  end

  // Found when 8064 M1 >= factor S, registered twice
  wire [FOUND_W-1:0] sss_corr_sum_wide = {{(FOUND_W - SUM_W) {1'b0}}, sss_corr_metric_sum};
  wire [FOUND_W-1:0] sss_corr_m1_wide = {{(FOUND_W - 15) {1'b0}}, sss_corr_m1[14:0]};
  wire [FOUND_W-1:0] sss_corr_m1_scaled = (sss_corr_m1_wide << 13) - (sss_corr_m1_wide << 7);
  reg [FOUND_W-1:0] sss_corr_bar;
  reg [FOUND_W-1:0] sss_corr_bar_terms[0:5];
  integer term;

  always @(*) begin
    for (term = 0; term < 6; term = term + 1) begin
      sss_corr_bar_terms[term] = sss_corr_factor[term] ? sss_corr_sum_wide << term : {FOUND_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_corr_bar   <= {FOUND_W{1'b0}};
      sss_corr_found <= 1'b0;
    end else begin
      sss_corr_bar <= (sss_corr_bar_terms[0] + sss_corr_bar_terms[1]) +
          (sss_corr_bar_terms[2] + sss_corr_bar_terms[3]) +
          (sss_corr_bar_terms[4] + sss_corr_bar_terms[5]);
      sss_corr_found <= !sss_corr_m1[15] && sss_corr_m1 != 16'sd0 &&
          sss_corr_m1_scaled >= sss_corr_bar;
    end
  end

  assign sss_corr_busy = sss_corr_state != ST_IDLE;

endmodule

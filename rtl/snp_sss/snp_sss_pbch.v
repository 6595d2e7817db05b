// PBCH DMRS sums kept by identity

module snp_sss_pbch #(
    parameter integer LEADERS  = 4,
    parameter integer LEADER_W = 11
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              seq_srst,
    input  wire                              sss_store_sleep,
    input  wire                              sss_item_start,
    input  wire                              sss_item_search,
    input  wire       [                 1:0] sss_item_cand,
    input  wire                              sss_item_fresh,
    input  wire                              sss_corr_done,
    input  wire       [LEADERS*LEADER_W-1:0] sss_corr_leaders,
    input  wire       [                 4:0] sss_norm_shift,
    input  wire       [                 7:0] cfg_search_margin,
    input  wire                              sss_hyp_valid,
    input  wire       [                 2:0] sss_hyp_ibar,
    input  wire       [                 1:0] sss_hyp_leader,
    input  wire       [                26:0] sss_hyp_d,
    input  wire       [                41:0] sss_hyp_q_re,
    input  wire       [                41:0] sss_hyp_q_im,
    output reg                               sss_pbch_done,
    output reg        [                 2:0] sss_pbch_best,
    output reg signed [                19:0] sss_pbch_q_re,
    output reg signed [                19:0] sss_pbch_q_im,
    output reg                               sss_pbch_lead,
    output wire                              sss_pbch_busy
);

  localparam integer CANDS = 4;
  localparam integer ENTRIES = 8;
  localparam integer WORDS = CANDS * ENTRIES;
  localparam integer HYP_W = LEADER_W;
  localparam integer STAMP_W = 4;
  localparam integer D_W = 27;
  localparam integer Q_W = 42;
  localparam integer TERM_W = 16;
  localparam integer SUM_W = 20;
  localparam integer WORD_W = 64;
  localparam [STAMP_W-1:0] STAMP_MAX = 4'd15;
  localparam [SUM_W-1:0] D_SUM_MAX = 20'hfffff;
  localparam [1:0] LEADER_LAST = 2'd3;
  localparam [2:0] IBAR_LAST = 3'd7;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_HIT = 3'd1;
  localparam [2:0] ST_ALLOC = 3'd2;
  localparam [2:0] ST_RUN = 3'd3;
  localparam [2:0] ST_LEAD = 3'd4;

  reg [2:0] sss_pbch_state;
  reg sss_search_q;
  reg [1:0] sss_cand_q;
  reg [1:0] sss_alloc;
  reg [2:0] sss_wait;
  wire sss_update_last;

  // Entry table: valid, used in this burst, hypothesis and the burst it last led
  reg [WORDS-1:0] sss_entry_valid;
  reg [WORDS-1:0] sss_entry_used;
  reg [HYP_W-1:0] sss_entry_hyp[0:WORDS-1];
  reg [STAMP_W-1:0] sss_entry_stamp[0:WORDS-1];
  reg [STAMP_W-1:0] sss_bursts[0:CANDS-1];

  // Slot of each leader and whether its sums start from zero
  reg [2:0] sss_slot[0:LEADERS-1];
  reg [LEADERS-1:0] sss_slot_fresh;
  reg [LEADERS-1:0] sss_slot_hit;

  // Entries of the candidate, and the leaders
  wire [ENTRIES-1:0] sss_cand_valid = sss_entry_valid[ENTRIES*sss_cand_q+:ENTRIES];
  wire [ENTRIES-1:0] sss_cand_used = sss_entry_used[ENTRIES*sss_cand_q+:ENTRIES];
  wire [HYP_W-1:0] sss_leader_hyp[0:LEADERS-1];
  genvar leader_index;
  generate
    for (leader_index = 0; leader_index < LEADERS; leader_index = leader_index + 1) begin : g_leader
      assign sss_leader_hyp[leader_index] = sss_corr_leaders[HYP_W*leader_index+:HYP_W];
    end
  endgenerate

  // Hits of the four leaders
  reg [LEADERS-1:0] sss_hit;
  reg [2:0] sss_hit_slot[0:LEADERS-1];
  integer leader;
  integer entry;

  always @(*) begin
    for (leader = 0; leader < LEADERS; leader = leader + 1) begin
      sss_hit[leader] = 1'b0;
      sss_hit_slot[leader] = 3'd0;
      for (entry = ENTRIES - 1; entry >= 0; entry = entry - 1) begin
        if (sss_cand_valid[entry] &&
            sss_entry_hyp[ENTRIES*sss_cand_q+entry] == sss_leader_hyp[leader]) begin
          sss_hit[leader] = 1'b1;
          sss_hit_slot[leader] = entry[2:0];
        end
      end
    end
  end

  // Victim of a new leader: the lowest empty entry, else the oldest not used in this burst
  integer candidate_entry;
  reg sss_empty_any;
  reg [2:0] sss_empty_slot;
  reg sss_old_any;
  reg [2:0] sss_old_slot;
  reg [STAMP_W-1:0] sss_old_stamp;

  always @(*) begin
    sss_empty_any  = 1'b0;
    sss_empty_slot = 3'd0;
    for (
        candidate_entry = ENTRIES - 1; candidate_entry >= 0; candidate_entry = candidate_entry - 1
    ) begin
      if (!sss_cand_valid[candidate_entry]) begin
        sss_empty_any  = 1'b1;
        sss_empty_slot = candidate_entry[2:0];
      end
    end
    sss_old_any   = 1'b0;
    sss_old_slot  = 3'd0;
    sss_old_stamp = STAMP_MAX;
    for (
        candidate_entry = 0; candidate_entry < ENTRIES; candidate_entry = candidate_entry + 1
    ) begin
      if (!sss_cand_used[candidate_entry] &&
          (!sss_old_any || sss_entry_stamp[ENTRIES*sss_cand_q+candidate_entry] < sss_old_stamp)) begin
        sss_old_any   = 1'b1;
        sss_old_slot  = candidate_entry[2:0];
        sss_old_stamp = sss_entry_stamp[ENTRIES*sss_cand_q+candidate_entry];
      end
    end
  end

  wire [2:0] sss_victim = sss_empty_any ? sss_empty_slot : sss_old_slot;
  wire [4:0] sss_victim_word = {sss_cand_q, sss_victim};
  wire [STAMP_W-1:0] sss_stamp_now = sss_bursts[sss_cand_q];

  // Table and entry state
  integer word;
  integer cand;
  integer slot_leader;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_pbch_state  <= ST_IDLE;
      sss_search_q    <= 1'b0;
      sss_cand_q      <= 2'd0;
      sss_alloc       <= 2'd0;
      sss_wait        <= 3'd0;
      sss_entry_valid <= {WORDS{1'b0}};
      sss_entry_used  <= {WORDS{1'b0}};
      sss_slot_fresh  <= {LEADERS{1'b0}};
      sss_slot_hit    <= {LEADERS{1'b0}};
      for (word = 0; word < WORDS; word = word + 1) begin
        sss_entry_hyp[word]   <= {HYP_W{1'b0}};
        sss_entry_stamp[word] <= {STAMP_W{1'b0}};
      end
      for (cand = 0; cand < CANDS; cand = cand + 1) begin
        sss_bursts[cand] <= {STAMP_W{1'b0}};
      end
      for (slot_leader = 0; slot_leader < LEADERS; slot_leader = slot_leader + 1) begin
        sss_slot[slot_leader] <= 3'd0;
      end
    end else if (seq_srst) begin
      sss_pbch_state  <= ST_IDLE;
      sss_entry_valid <= {WORDS{1'b0}};
    end else begin
      case (sss_pbch_state)
        // Count the burst, a new generation empties the table of the candidate
        ST_IDLE: begin
          if (sss_item_start) begin
            sss_search_q <= sss_item_search;
            sss_cand_q   <= sss_item_cand;
            if (sss_item_search) begin
              sss_entry_used[ENTRIES*sss_item_cand+:ENTRIES] <= {ENTRIES{1'b0}};
              if (sss_item_fresh) begin
                sss_entry_valid[ENTRIES*sss_item_cand+:ENTRIES] <= {ENTRIES{1'b0}};
                sss_bursts[sss_item_cand] <= 4'd1;
              end else if (sss_bursts[sss_item_cand] != STAMP_MAX) begin
                sss_bursts[sss_item_cand] <= sss_bursts[sss_item_cand] + 4'd1;
              end
              sss_pbch_state <= ST_HIT;
            end
          end
        end

        // Leaders already in the table keep their entries
        ST_HIT: begin
          if (sss_corr_done) begin
            for (slot_leader = 0; slot_leader < LEADERS; slot_leader = slot_leader + 1) begin
              sss_slot[slot_leader] <= sss_hit_slot[slot_leader];
              if (sss_hit[slot_leader]) begin
                sss_entry_used[{sss_cand_q, sss_hit_slot[slot_leader]}]  <= 1'b1;
                sss_entry_stamp[{sss_cand_q, sss_hit_slot[slot_leader]}] <= sss_stamp_now;
              end
            end
            sss_slot_hit   <= sss_hit;
            sss_slot_fresh <= ~sss_hit;
            sss_alloc      <= 2'd0;
            sss_pbch_state <= ST_ALLOC;
          end
        end

        // New leaders take entries one at a time
        ST_ALLOC: begin
          if (!sss_slot_hit[sss_alloc]) begin
            sss_slot[sss_alloc] <= sss_victim;
            sss_entry_valid[sss_victim_word] <= 1'b1;
            sss_entry_used[sss_victim_word] <= 1'b1;
            sss_entry_hyp[sss_victim_word] <= sss_leader_hyp[sss_alloc];
            sss_entry_stamp[sss_victim_word] <= sss_stamp_now;
          end
          sss_alloc <= sss_alloc + 2'd1;
          if (sss_alloc == LEADER_LAST) begin
            sss_pbch_state <= ST_RUN;
          end
        end

        ST_RUN: begin
          if (sss_update_last) begin
            sss_wait       <= 3'd0;
            sss_pbch_state <= ST_LEAD;
          end
        end

        // Wait for the margin product
        ST_LEAD: begin
          sss_wait <= sss_wait + 3'd1;
          if (sss_wait == 3'd3) begin
            sss_pbch_state <= ST_IDLE;
          end
        end

        default: sss_pbch_state <= ST_IDLE;
      endcase
    end
  end

  // Normalize the metric and the pair sum of a hypothesis by the energy shift
  function [TERM_W-1:0] scale_metric;
    input [D_W-1:0] value;
    input [4:0] shift;
    reg [D_W:0] wide;
    begin
      wide = ({1'b0, value} + ({{D_W{1'b0}}, 1'b1} << shift)) >> (shift + 5'd1);
      scale_metric = wide > 28'd65535 ? 16'hffff : wide[TERM_W-1:0];
    end
  endfunction

  function [TERM_W-1:0] scale_pair;
    input [Q_W-1:0] value;
    input [5:0] shift;
    reg signed [Q_W:0] wide;
    begin
      wide = ($signed({value[Q_W-1], value}) + $signed({{Q_W{1'b0}}, 1'b1} << (shift - 6'd1))) >>>
          shift;
      if (wide > 43'sd32767) scale_pair = 16'h7fff;
      else if (wide < -43'sd32768) scale_pair = 16'h8000;
      else scale_pair = wide[TERM_W-1:0];
    end
  endfunction

  function [SUM_W-1:0] add_pair;
    input [SUM_W-1:0] old;
    input [TERM_W-1:0] term;
    input fresh;
    reg signed [SUM_W:0] wide;
    begin
      wide = $signed({{(SUM_W - TERM_W + 1) {term[TERM_W-1]}}, term});
      if (!fresh) wide = wide + $signed({old[SUM_W-1], old});
      if (wide > 21'sd524287) add_pair = 20'h7ffff;
      else if (wide < -21'sd524288) add_pair = 20'h80000;
      else add_pair = wide[SUM_W-1:0];
    end
  endfunction

  // Terms of a hypothesis, then read, add and write its entry word
  wire sss_update = sss_hyp_valid && sss_search_q && sss_pbch_state == ST_RUN;
  reg sss_read_s1;
  reg sss_add_s2;
  reg sss_write_s3;
  reg [2:0] sss_ibar_s1;
  reg [2:0] sss_ibar_s2;
  reg [2:0] sss_ibar_s3;
  reg [1:0] sss_leader_s1;
  reg [1:0] sss_leader_s2;
  reg [1:0] sss_leader_s3;
  reg sss_fresh_s2;
  reg [TERM_W-1:0] sss_term_d_s1;
  reg [TERM_W-1:0] sss_term_re_s1;
  reg [TERM_W-1:0] sss_term_im_s1;
  reg [TERM_W-1:0] sss_term_d_s2;
  reg [TERM_W-1:0] sss_term_re_s2;
  reg [TERM_W-1:0] sss_term_im_s2;
  reg [SUM_W-1:0] sss_sum_d_s3;
  reg [SUM_W-1:0] sss_sum_re_s3;
  reg [SUM_W-1:0] sss_sum_im_s3;
  reg [7:0] sss_addr_s2;
  reg [7:0] sss_addr_s3;
  wire [WORD_W-1:0] sss_word_rdata;
  wire [7:0] sss_addr_s1 = {sss_cand_q, sss_slot[sss_leader_s1], sss_ibar_s1};
  wire [SUM_W:0] sss_d_wide = {1'b0, sss_fresh_s2 ? {SUM_W{1'b0}} : sss_word_rdata[59:40]} +
      {{(SUM_W - TERM_W + 1) {1'b0}}, sss_term_d_s2};
  assign sss_update_last = sss_write_s3 && sss_leader_s3 == LEADER_LAST && sss_ibar_s3 == IBAR_LAST;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_read_s1  <= 1'b0;
      sss_add_s2   <= 1'b0;
      sss_write_s3 <= 1'b0;
    end else begin
      sss_read_s1  <= sss_update && !seq_srst;
      sss_add_s2   <= sss_read_s1 && !seq_srst;
      sss_write_s3 <= sss_add_s2 && !seq_srst;
    end
  end

  always @(posedge clk) begin
    if (sss_update) begin
      sss_ibar_s1    <= sss_hyp_ibar;
      sss_leader_s1  <= sss_hyp_leader;
      sss_term_d_s1  <= scale_metric(sss_hyp_d, {1'b0, sss_norm_shift[4:1]});
      sss_term_re_s1 <= scale_pair(sss_hyp_q_re, {1'b0, sss_norm_shift} + 6'd2);
      sss_term_im_s1 <= scale_pair(sss_hyp_q_im, {1'b0, sss_norm_shift} + 6'd2);
    end
    if (sss_read_s1) begin
      sss_ibar_s2    <= sss_ibar_s1;
      sss_leader_s2  <= sss_leader_s1;
      sss_addr_s2    <= sss_addr_s1;
      sss_fresh_s2   <= sss_slot_fresh[sss_leader_s1];
      sss_term_d_s2  <= sss_term_d_s1;
      sss_term_re_s2 <= sss_term_re_s1;
      sss_term_im_s2 <= sss_term_im_s1;
    end
    if (sss_add_s2) begin
      sss_ibar_s3   <= sss_ibar_s2;
      sss_leader_s3 <= sss_leader_s2;
      sss_addr_s3   <= sss_addr_s2;
      sss_sum_d_s3  <= sss_d_wide[SUM_W] ? D_SUM_MAX : sss_d_wide[SUM_W-1:0];
      sss_sum_re_s3 <= add_pair(sss_word_rdata[19:0], sss_term_re_s2, sss_fresh_s2);
      sss_sum_im_s3 <= add_pair(sss_word_rdata[39:20], sss_term_im_s2, sss_fresh_s2);
    end
  end

  // PBCH store, one word per candidate, entry and hypothesis
  snp_ram_1p #(
      .DEPTH     (256),
      .WIDTH     (WORD_W),
      .ADDR_WIDTH(8)
  ) u_store (
      .clk  (clk),
      .sleep(sss_store_sleep),
      .en   (sss_read_s1 || sss_write_s3),
      .we   (sss_write_s3),
      .addr (sss_write_s3 ? sss_addr_s3 : sss_addr_s1),
      .wmask({WORD_W{1'b1}}),
      .wdata({4'd0, sss_sum_d_s3, sss_sum_im_s3, sss_sum_re_s3}),
      .rdata(sss_word_rdata)
  );

  // Best and second sums of the first leader, the lowest hypothesis on a tie
  reg [SUM_W-1:0] sss_first;
  reg [SUM_W-1:0] sss_second;
  wire sss_track = sss_write_s3 && sss_leader_s3 == 2'd0;
  wire sss_above_first = sss_ibar_s3 == 3'd0 || sss_sum_d_s3 > sss_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_first     <= {SUM_W{1'b0}};
      sss_second    <= {SUM_W{1'b0}};
      sss_pbch_best <= 3'd0;
      sss_pbch_q_re <= {SUM_W{1'b0}};
      sss_pbch_q_im <= {SUM_W{1'b0}};
    end else if (sss_track) begin
      if (sss_above_first) begin
        sss_first     <= sss_sum_d_s3;
        sss_second    <= sss_ibar_s3 == 3'd0 ? {SUM_W{1'b0}} : sss_first;
        sss_pbch_best <= sss_ibar_s3;
        sss_pbch_q_re <= sss_sum_re_s3;
        sss_pbch_q_im <= sss_sum_im_s3;
      end else if (sss_sum_d_s3 > sss_second) begin
        sss_second <= sss_sum_d_s3;
      end
    end
  end

  // Lead of the best hypothesis, 16 first >= (16 + margin) second
  wire signed [30:0] sss_margin_product;
  wire sss_margin_load = sss_pbch_state == ST_LEAD;
  wire sss_margin_clk;

  snp_clk_gate u_gate_margin (
      .clk    (clk),
      .en     (sss_margin_load),
      .test_en(1'b0),
      .gclk   (sss_margin_clk)
  );

  snp_mul #(
      .A_WIDTH(10),
      .B_WIDTH(21)
  ) u_mul_margin (
      .clk(sss_margin_clk),
      .a  ({2'd0, cfg_search_margin} + 10'd16),
      .b  ({1'b0, sss_second}),
      .p  (sss_margin_product)
  );

  wire [30:0] sss_first_scaled = {7'd0, sss_first, 4'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_pbch_done <= 1'b0;
      sss_pbch_lead <= 1'b0;
    end else begin
      sss_pbch_done <= sss_pbch_state == ST_LEAD && sss_wait == 3'd3 && !seq_srst;
      if (sss_pbch_state == ST_LEAD && sss_wait == 3'd2) begin
        sss_pbch_lead <= sss_first_scaled >= sss_margin_product;
      end
    end
  end

  assign sss_pbch_busy = sss_pbch_state != ST_IDLE;

endmodule

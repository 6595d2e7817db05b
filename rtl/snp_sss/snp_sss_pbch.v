// PBCH DMRS sums kept by identity

module snp_sss_pbch #(
    parameter integer LEADERS  = 4,
    parameter integer LEADER_W = 11
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              test_en,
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
  localparam [2:0] ST_MARK = 3'd5;

  reg [2:0] sss_pbch_state;
  reg sss_search_q;
  reg [1:0] sss_cand_q;
  reg [1:0] sss_alloc;
  reg sss_alloc_write;
  reg [2:0] sss_victim_q;
  reg [9:0] sss_margin_op;
  reg [2:0] sss_wait;
  wire sss_update_last;

  // Entry table: valid, used in this burst, hypothesis and the burst it last led
  wire [WORDS-1:0] sss_entry_valid;
  wire [WORDS-1:0] sss_entry_used;
  wire [HYP_W-1:0] sss_entry_hyp[0:WORDS-1];
  wire [STAMP_W-1:0] sss_entry_stamp[0:WORDS-1];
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
  wire [4:0] sss_victim_word = {sss_cand_q, sss_victim_q};
  wire [STAMP_W-1:0] sss_stamp_now = sss_bursts[sss_cand_q];

  // Writes of the table words
  wire sss_take_item = sss_pbch_state == ST_IDLE && sss_item_start && sss_item_search;
  wire sss_take_hits = sss_pbch_state == ST_MARK;
  wire sss_take_new = sss_pbch_state == ST_ALLOC && sss_alloc_write && !sss_slot_hit[sss_alloc];
  genvar word_index;
  generate
    for (word_index = 0; word_index < WORDS; word_index = word_index + 1) begin : g_entry
      localparam [4:0] WORD = word_index;
      wire [1:0] word_cand = WORD[4:3];
      wire [2:0] word_slot = WORD[2:0];
      wire word_item = sss_take_item && sss_item_cand == word_cand;
      wire word_new = sss_take_new && sss_victim_word == WORD;
      wire word_hit = sss_take_hits && sss_cand_q == word_cand &&
          (sss_slot_hit[0] && sss_slot[0] == word_slot || sss_slot_hit[1] && sss_slot[1] == word_slot ||
           sss_slot_hit[2] && sss_slot[2] == word_slot || sss_slot_hit[3] && sss_slot[3] == word_slot);
      wire sss_entry_load = seq_srst || word_item || word_hit || word_new;
      wire sss_entry_clk;
      reg entry_valid;
      reg entry_used;
      reg [HYP_W-1:0] entry_hyp;
      reg [STAMP_W-1:0] entry_stamp;

      snp_clk_gate u_gate_entry (
          .clk    (clk),
          .en     (sss_entry_load),
          .test_en(test_en),
          .gclk   (sss_entry_clk)
      );

      always @(posedge sss_entry_clk or negedge rst_n) begin
        if (!rst_n) begin
          entry_valid <= 1'b0;
          entry_used  <= 1'b0;
          entry_hyp   <= {HYP_W{1'b0}};
          entry_stamp <= {STAMP_W{1'b0}};
        end else if (seq_srst) begin
          entry_valid <= 1'b0;
        end else if (word_item) begin
          entry_used <= 1'b0;
          if (sss_item_fresh) begin
            entry_valid <= 1'b0;
          end
        end else if (word_new) begin
          entry_valid <= 1'b1;
          entry_used  <= 1'b1;
          entry_hyp   <= sss_leader_hyp[sss_alloc];
          entry_stamp <= sss_stamp_now;
        end else begin
          entry_used  <= 1'b1;
          entry_stamp <= sss_stamp_now;
        end
      end

      assign sss_entry_valid[word_index] = entry_valid;
      assign sss_entry_used[word_index]  = entry_used;
      assign sss_entry_hyp[word_index]   = entry_hyp;
      assign sss_entry_stamp[word_index] = entry_stamp;
    end
  endgenerate

  // Item state
  integer cand;
  integer slot_leader;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_pbch_state  <= ST_IDLE;
      sss_search_q    <= 1'b0;
      sss_cand_q      <= 2'd0;
      sss_alloc       <= 2'd0;
      sss_alloc_write <= 1'b0;
      sss_victim_q    <= 3'd0;
      sss_margin_op   <= 10'd16;
      sss_wait        <= 3'd0;
      sss_slot_fresh  <= {LEADERS{1'b0}};
      sss_slot_hit    <= {LEADERS{1'b0}};
      for (cand = 0; cand < CANDS; cand = cand + 1) begin
        sss_bursts[cand] <= {STAMP_W{1'b0}};
      end
      for (slot_leader = 0; slot_leader < LEADERS; slot_leader = slot_leader + 1) begin
        sss_slot[slot_leader] <= 3'd0;
      end
    end else if (seq_srst) begin
      sss_pbch_state <= ST_IDLE;
    end else begin
      case (sss_pbch_state)
        // Count the burst, a new generation empties the table of the candidate
        ST_IDLE: begin
          if (sss_item_start) begin
            sss_search_q  <= sss_item_search;
            sss_cand_q    <= sss_item_cand;
            sss_margin_op <= {2'd0, cfg_search_margin} + 10'd16;
            if (sss_item_search) begin
              if (sss_item_fresh) begin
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
            end
            sss_slot_hit   <= sss_hit;
            sss_slot_fresh <= ~sss_hit;
            sss_pbch_state <= ST_MARK;
          end
        end

        ST_MARK: begin
          sss_alloc       <= 2'd0;
          sss_alloc_write <= 1'b0;
          sss_pbch_state  <= ST_ALLOC;
        end

        // New leaders take entries one at a time, the victim is registered before the write
        ST_ALLOC: begin
          sss_alloc_write <= !sss_alloc_write;
          if (!sss_alloc_write) begin
            sss_victim_q <= sss_victim;
          end else begin
            if (!sss_slot_hit[sss_alloc]) begin
              sss_slot[sss_alloc] <= sss_victim_q;
            end
            sss_alloc <= sss_alloc + 2'd1;
            if (sss_alloc == LEADER_LAST) begin
              sss_pbch_state <= ST_RUN;
            end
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

  // Rounding in two steps: shift by one less than the amount, then add one and halve
  function [TERM_W-1:0] round_metric;
    input [D_W-1:0] value;
    reg [D_W:0] wide;
    begin
      wide = ({1'b0, value} + {{D_W{1'b0}}, 1'b1}) >> 1;
      round_metric = wide > 28'd65535 ? 16'hffff : wide[TERM_W-1:0];
    end
  endfunction

  function [TERM_W-1:0] round_pair;
    input [Q_W-1:0] value;
    reg signed [Q_W:0] wide;
    begin
      wide = ($signed({value[Q_W-1], value}) + $signed({{Q_W{1'b0}}, 1'b1})) >>> 1;
      if (wide > 43'sd32767) round_pair = 16'h7fff;
      else if (wide < -43'sd32768) round_pair = 16'h8000;
      else round_pair = wide[TERM_W-1:0];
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

  // Shift, round, read, add and write the entry word of a hypothesis. The hypotheses of an
  // item come at least 144 cycles apart, so each group holds until the write.
  wire sss_update = sss_hyp_valid && sss_search_q && sss_pbch_state == ST_RUN;
  reg sss_round_s1;
  reg sss_read_s2;
  reg sss_hold_s3;
  reg sss_add_s4;
  reg sss_write_s5;
  reg [2:0] sss_ibar_q;
  reg [1:0] sss_leader_q;
  reg [D_W-1:0] sss_shift_d;
  reg [Q_W-1:0] sss_shift_re;
  reg [Q_W-1:0] sss_shift_im;
  reg [TERM_W-1:0] sss_term_d;
  reg [TERM_W-1:0] sss_term_re;
  reg [TERM_W-1:0] sss_term_im;
  reg [3*SUM_W-1:0] sss_word_q;
  reg [SUM_W-1:0] sss_sum_d;
  reg [SUM_W-1:0] sss_sum_re;
  reg [SUM_W-1:0] sss_sum_im;
  wire [WORD_W-1:0] sss_word_rdata;
  wire [7:0] sss_addr = {sss_cand_q, sss_slot[sss_leader_q], sss_ibar_q};
  wire sss_fresh = sss_slot_fresh[sss_leader_q];
  wire [SUM_W:0] sss_d_wide = {1'b0, sss_fresh ? {SUM_W{1'b0}} : sss_word_q[3*SUM_W-1:2*SUM_W]} +
      {{(SUM_W - TERM_W + 1) {1'b0}}, sss_term_d};
  assign sss_update_last = sss_write_s5 && sss_leader_q == LEADER_LAST && sss_ibar_q == IBAR_LAST;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_round_s1 <= 1'b0;
      sss_read_s2  <= 1'b0;
      sss_hold_s3  <= 1'b0;
      sss_add_s4   <= 1'b0;
      sss_write_s5 <= 1'b0;
    end else begin
      sss_round_s1 <= sss_update && !seq_srst;
      sss_read_s2  <= sss_round_s1 && !seq_srst;
      sss_hold_s3  <= sss_read_s2 && !seq_srst;
      sss_add_s4   <= sss_hold_s3 && !seq_srst;
      sss_write_s5 <= sss_add_s4 && !seq_srst;
    end
  end

  // Shifted values, terms, stored word and sums, each group on its own gate
  wire sss_shift_clk;
  wire sss_term_clk;
  wire sss_word_clk;
  wire sss_sum_clk;

  snp_clk_gate u_gate_shift (
      .clk    (clk),
      .en     (sss_update),
      .test_en(test_en),
      .gclk   (sss_shift_clk)
  );

  snp_clk_gate u_gate_term (
      .clk    (clk),
      .en     (sss_round_s1),
      .test_en(test_en),
      .gclk   (sss_term_clk)
  );

  snp_clk_gate u_gate_word (
      .clk    (clk),
      .en     (sss_hold_s3),
      .test_en(test_en),
      .gclk   (sss_word_clk)
  );

  snp_clk_gate u_gate_sum (
      .clk    (clk),
      .en     (sss_add_s4),
      .test_en(test_en),
      .gclk   (sss_sum_clk)
  );

  // The metric is rounded by (r >> 1) + 1 bits and the pair sum by r + 2
  always @(posedge sss_shift_clk) begin
    sss_ibar_q   <= sss_hyp_ibar;
    sss_leader_q <= sss_hyp_leader;
    sss_shift_d  <= sss_hyp_d >> sss_norm_shift[4:1];
    sss_shift_re <= $signed(sss_hyp_q_re) >>> ({1'b0, sss_norm_shift} + 6'd1);
    sss_shift_im <= $signed(sss_hyp_q_im) >>> ({1'b0, sss_norm_shift} + 6'd1);
  end

  always @(posedge sss_term_clk) begin
    sss_term_d  <= round_metric(sss_shift_d);
    sss_term_re <= round_pair(sss_shift_re);
    sss_term_im <= round_pair(sss_shift_im);
  end

  always @(posedge sss_word_clk) begin
    sss_word_q <= sss_word_rdata[3*SUM_W-1:0];
  end

  always @(posedge sss_sum_clk) begin
    sss_sum_d  <= sss_d_wide[SUM_W] ? D_SUM_MAX : sss_d_wide[SUM_W-1:0];
    sss_sum_re <= add_pair(sss_word_q[SUM_W-1:0], sss_term_re, sss_fresh);
    sss_sum_im <= add_pair(sss_word_q[2*SUM_W-1:SUM_W], sss_term_im, sss_fresh);
  end

  // PBCH store, one word per candidate, entry and hypothesis
  snp_ram_1p #(
      .DEPTH     (256),
      .WIDTH     (WORD_W),
      .ADDR_WIDTH(8)
  ) u_store (
      .clk  (clk),
      .test_en(test_en),
      .sleep(sss_store_sleep),
      .en   (sss_read_s2 || sss_write_s5),
      .we   (sss_write_s5),
      .addr (sss_addr),
      .wmask({WORD_W{1'b1}}),
      .wdata({4'd0, sss_sum_d, sss_sum_im, sss_sum_re}),
      .rdata(sss_word_rdata)
  );

  // Best and second sums of the first leader, the lowest hypothesis on a tie
  reg [SUM_W-1:0] sss_first;
  reg [SUM_W-1:0] sss_second;
  wire sss_track = sss_write_s5 && sss_leader_q == 2'd0;
  wire sss_above_first = sss_ibar_q == 3'd0 || sss_sum_d > sss_first;
  wire sss_best_clk;

  snp_clk_gate u_gate_best (
      .clk    (clk),
      .en     (sss_track),
      .test_en(test_en),
      .gclk   (sss_best_clk)
  );

  always @(posedge sss_best_clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_first     <= {SUM_W{1'b0}};
      sss_second    <= {SUM_W{1'b0}};
      sss_pbch_best <= 3'd0;
      sss_pbch_q_re <= {SUM_W{1'b0}};
      sss_pbch_q_im <= {SUM_W{1'b0}};
    end else begin
      if (sss_above_first) begin
        sss_first     <= sss_sum_d;
        sss_second    <= sss_ibar_q == 3'd0 ? {SUM_W{1'b0}} : sss_first;
        sss_pbch_best <= sss_ibar_q;
        sss_pbch_q_re <= sss_sum_re;
        sss_pbch_q_im <= sss_sum_im;
      end else if (sss_sum_d > sss_second) begin
        sss_second <= sss_sum_d;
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
      .test_en(test_en),
      .gclk   (sss_margin_clk)
  );

  snp_mul #(
      .A_WIDTH(10),
      .B_WIDTH(21)
  ) u_mul_margin (
      .clk(sss_margin_clk),
      .a  (sss_margin_op),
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

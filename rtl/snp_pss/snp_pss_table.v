// PSS track list, period merge and candidate table

module snp_pss_table (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         pss_clear,
    input  wire         pss_table_clear,
    input  wire         pss_event,
    input  wire [ 18:0] pss_newest,
    input  wire [404:0] pss_window_power,
    input  wire [ 44:0] pss_window_hyp,
    input  wire [719:0] pss_window_prod,
    input  wire [ 74:0] pss_window_energy,
    input  wire         pss_period_end,
    input  wire [  7:0] pss_chal_valid,
    input  wire [ 15:0] pss_chal_root,
    input  wire [ 23:0] pss_chal_hyp,
    input  wire [151:0] pss_chal_pos,
    input  wire [215:0] pss_chal_power,
    input  wire [119:0] pss_chal_energy,
    input  wire [383:0] pss_chal_prod,
    input  wire [127:0] pss_chal_metric,
    input  wire [  3:0] seq_cand_lock,
    output wire         pss_walk_done,
    output wire [  2:0] pss_last_valid,
    output wire [ 56:0] pss_last_pos,
    output reg          pss_chal_clear,
    output wire         pss_merging,
    output wire [  3:0] pss_cand_valid,
    output wire [ 83:0] pss_cand_timing,
    output wire [  7:0] pss_cand_root,
    output wire [ 63:0] pss_cand_cfo,
    output wire [ 63:0] pss_cand_metric,
    output wire [ 15:0] pss_cand_gen,
    output wire [  3:0] pss_cand_fresh,
    output wire [  1:0] pss_best,
    output wire         pss_period_done,
    output wire         pss_table_idle
);

  localparam integer ENTRIES = 4;
  localparam integer TRACKS = 32;
  localparam integer TRACK_IW = 5;
  localparam integer CHALLENGERS = 8;
  localparam integer INDEX_W = 19;
  localparam integer POWER_W = 27;
  localparam integer ENERGY_W = 15;
  localparam integer PROD_W = 48;
  localparam integer PART_W = 24;
  localparam integer PACC_W = 32;
  localparam integer NACC_W = 24;
  localparam integer DACC_W = 32;
  localparam integer METRIC_W = 16;
  localparam integer CFO_W = 16;
  localparam integer GEN_W = 4;
  localparam integer COUNT_W = 4;

  // Track word fields, low to high
  localparam integer F_ROOT = 0;
  localparam integer F_HYP = F_ROOT + 2;
  localparam integer F_POS = F_HYP + 3;
  localparam integer F_OFFSET = F_POS + INDEX_W;
  localparam integer F_SEEN = F_OFFSET + 3;
  localparam integer F_COUNT = F_SEEN + 1;
  localparam integer F_PACC = F_COUNT + COUNT_W;
  localparam integer F_NACC = F_PACC + PACC_W;
  localparam integer F_DRE = F_NACC + NACC_W;
  localparam integer F_DIM = F_DRE + DACC_W;
  localparam integer F_METRIC = F_DIM + DACC_W;
  localparam integer TRACK_W = F_METRIC + METRIC_W;

  localparam [3:0] MERGE_IDLE = 4'd0;
  localparam [3:0] MERGE_FOLD = 4'd1;
  localparam [3:0] MERGE_PICK = 4'd2;
  localparam [3:0] MERGE_SCAN = 4'd3;
  localparam [3:0] MERGE_SORT = 4'd4;
  localparam [3:0] MERGE_SELECT = 4'd5;
  localparam [3:0] MERGE_BEST = 4'd6;
  localparam [3:0] MERGE_ASSIGN = 4'd7;
  localparam [3:0] MERGE_CFO = 4'd8;
  localparam [3:0] MERGE_WAIT = 4'd9;
  localparam [3:0] MERGE_DONE = 4'd10;

  reg  [                3:0] pss_state;
  wire                       merging = pss_state != MERGE_IDLE;

  // Track list, entries 0 to fill - 1 valid, and the order list of entries by listed position
  reg  [         TRACK_IW:0] pss_fill;
  wire [         TRACKS-1:0] track_load;
  wire [        TRACK_W-1:0] track_write;
  wire [TRACKS*TRACK_IW-1:0] order_words;
  wire [         TRACKS-1:0] order_load;
  wire [TRACKS*TRACK_IW-1:0] order_write;
  wire [       TRACK_IW-1:0] port_a_slot;
  wire [       TRACK_IW-1:0] port_b_slot;
  wire [        TRACK_W-1:0] port_a;
  wire [        TRACK_W-1:0] port_b;

  snp_pss_list u_list (
      .clk            (clk),
      .pss_track_load (track_load),
      .pss_track_write(track_write),
      .pss_order_load (order_load),
      .pss_order_write(order_write),
      .pss_port_a_slot(port_a_slot),
      .pss_port_b_slot(port_b_slot),
      .pss_port_a     (port_a),
      .pss_port_b     (port_b),
      .pss_order_words(order_words)
  );

  wire [INDEX_W-1:0] a_pos = port_a[F_POS+:INDEX_W];
  wire [METRIC_W-1:0] a_metric = port_a[F_METRIC+:METRIC_W];
  wire [COUNT_W-1:0] a_count = port_a[F_COUNT+:COUNT_W];
  wire [METRIC_W:0] a_key = {a_count >= 4'd2, a_metric};

  // Walk the list with the positions and measure each entry over its window
  wire pss_walking;
  wire [TRACK_IW-1:0] walk_slot;
  wire pss_u1_valid;
  wire pss_u2_valid;
  wire [TRACK_IW-1:0] pss_u2_slot;
  wire [POWER_W-1:0] pss_u2_power;
  wire [ENERGY_W-1:0] pss_u2_energy;
  wire [PART_W-1:0] pss_u2_re;
  wire [PART_W-1:0] pss_u2_im;
  wire [2:0] pss_u2_offset;

  snp_pss_measure u_measure (
      .clk              (clk),
      .rst_n            (rst_n),
      .pss_clear        (pss_clear),
      .pss_period_end   (pss_period_end),
      .pss_event        (pss_event),
      .pss_merging      (merging),
      .pss_fill         (pss_fill),
      .pss_order_words  (order_words),
      .pss_entry_pos    (a_pos),
      .pss_entry_root   (port_a[F_ROOT+:2]),
      .pss_entry_odd    (port_a[F_HYP]),
      .pss_newest       (pss_newest),
      .pss_window_power (pss_window_power),
      .pss_window_hyp   (pss_window_hyp),
      .pss_window_prod  (pss_window_prod),
      .pss_window_energy(pss_window_energy),
      .pss_walking      (pss_walking),
      .pss_walk_slot    (walk_slot),
      .pss_walk_done    (pss_walk_done),
      .pss_last_valid   (pss_last_valid),
      .pss_last_pos     (pss_last_pos),
      .pss_u1_valid     (pss_u1_valid),
      .pss_u2_valid     (pss_u2_valid),
      .pss_u2_slot      (pss_u2_slot),
      .pss_u2_power     (pss_u2_power),
      .pss_u2_energy    (pss_u2_energy),
      .pss_u2_re        (pss_u2_re),
      .pss_u2_im        (pss_u2_im),
      .pss_u2_offset    (pss_u2_offset)
  );

  // Merge sequence, which finishes even when the search stops under it
  reg [TRACK_IW:0] pss_item;
  reg [CHALLENGERS-1:0] pss_taken;
  reg [2:0] pss_pick;
  reg pss_insert_valid;
  reg [TRACK_IW-1:0] pss_insert_slot;
  reg [METRIC_W-1:0] pss_min_metric;
  reg [TRACK_IW-1:0] pss_min_slot;
  reg [TRACK_IW-1:0] pss_carry;
  reg [INDEX_W-1:0] pss_carry_pos;
  reg pss_swapped;
  reg [1:0] pss_round;
  reg [TRACK_IW-1:0] pss_winner[0:ENTRIES-1];
  reg [ENTRIES-1:0] pss_won;
  reg pss_round_found;
  reg [METRIC_W:0] pss_round_key;
  reg [TRACK_IW-1:0] pss_round_slot;
  reg [1:0] pss_cfo_item;

  // Fold: move a measured entry, count its period and take its metric
  wire [13:0] power_log;
  wire [13:0] energy_log;

  snp_pss_log u_power_log (
      .value(port_b[F_PACC+:PACC_W]),
      .log  (power_log)
  );

  snp_pss_log u_energy_log (
      .value({8'd0, port_b[F_NACC+:NACC_W]}),
      .log  (energy_log)
  );

  wire [METRIC_W-1:0] fold_metric = power_log > energy_log ? {2'd0, power_log - energy_log} : {METRIC_W{1'b0}};
  wire fold_seen = port_b[F_SEEN];
  wire [COUNT_W-1:0] fold_count = port_b[F_COUNT+:COUNT_W];
  wire [INDEX_W-1:0] fold_pos = port_b[F_POS+:INDEX_W] + {{(INDEX_W - 3) {port_b[F_OFFSET+2]}}, port_b[F_OFFSET+:3]};

  // Strongest challenger not yet taken, lowest slot of equal metrics
  reg have_challenger;
  reg [2:0] challenger;
  reg [METRIC_W-1:0] challenger_metric;
  integer slot;
  always @(*) begin
    have_challenger = 1'b0;
    challenger = 3'd0;
    challenger_metric = {METRIC_W{1'b0}};
    for (slot = CHALLENGERS - 1; slot >= 0; slot = slot - 1) begin
      if (pss_chal_valid[slot] && !pss_taken[slot] &&
          (!have_challenger || pss_chal_metric[slot*METRIC_W+:METRIC_W] >= challenger_metric)) begin
        have_challenger = 1'b1;
        challenger = slot[2:0];
        challenger_metric = pss_chal_metric[slot*METRIC_W+:METRIC_W];
      end
    end
  end

  wire list_full = pss_fill[TRACK_IW];
  wire scan_last = pss_item == 6'd31;
  wire replace = pss_state == MERGE_SCAN && scan_last &&
      {1'b0, pss_chal_metric[pss_pick*METRIC_W+:METRIC_W]} > {1'b0, (a_metric <= pss_min_metric || pss_item == 0) ? a_metric : pss_min_metric};
  wire [TRACK_IW-1:0] replace_slot = a_metric <= pss_min_metric ? pss_item[TRACK_IW-1:0] : pss_min_slot;

  // Sort: carry the larger position forward and write one order word a cycle
  wire sort_step = pss_state == MERGE_SORT && pss_item != 0;
  wire sort_last = pss_item == pss_fill - 1'b1;
  wire sort_swap = sort_step && pss_carry_pos > a_pos;

  // Select: four rounds over the list, the lowest entry of equal keys
  reg a_won;
  integer won;
  always @(*) begin
    a_won = 1'b0;
    for (won = 0; won < ENTRIES; won = won + 1) begin
      if (pss_won[won] && pss_winner[won] == pss_item[TRACK_IW-1:0]) begin
        a_won = 1'b1;
      end
    end
  end
  wire select_take = pss_state == MERGE_SELECT && !a_won && (!pss_round_found || a_key > pss_round_key);
  wire select_last = pss_item == pss_fill - 1'b1;

  assign port_a_slot = pss_state == MERGE_SORT ? order_words[pss_item[TRACK_IW-1:0]*TRACK_IW+:TRACK_IW] :
      merging ? pss_item[TRACK_IW-1:0] : walk_slot;

  // Candidate table
  reg [ENTRIES-1:0] pss_valid;
  reg [ENTRIES-1:0] pss_linked;
  reg [TRACK_IW-1:0] pss_track[0:ENTRIES-1];
  reg [1:0] pss_root[0:ENTRIES-1];
  reg [2:0] pss_hyp[0:ENTRIES-1];
  reg [INDEX_W-1:0] pss_pos[0:ENTRIES-1];
  reg [METRIC_W-1:0] pss_metric[0:ENTRIES-1];
  reg [CFO_W-1:0] pss_cfo[0:ENTRIES-1];
  reg [GEN_W-1:0] pss_gen[0:ENTRIES-1];
  reg [1:0] pss_best_entry;
  reg [ENTRIES-1:0] pss_hold;
  reg [1:0] pss_place;

  assign port_b_slot = pss_state == MERGE_FOLD ? pss_item[TRACK_IW-1:0] :
      (pss_state == MERGE_CFO || pss_state == MERGE_WAIT) ? pss_track[pss_cfo_item] : pss_u2_slot;

  // Slot of winner pss_place: the slot that keeps it, else the lowest free one
  reg [1:0] keep_slot;
  reg keep_found;
  reg [1:0] free_slot;
  integer probe;
  integer clear_slot;
  always @(*) begin
    keep_slot  = 2'd0;
    keep_found = 1'b0;
    free_slot  = 2'd0;
    for (probe = ENTRIES - 1; probe >= 0; probe = probe - 1) begin
      if (pss_hold[probe] && pss_track[probe] == pss_winner[pss_place]) begin
        keep_found = 1'b1;
        keep_slot  = probe[1:0];
      end
      if (!pss_hold[probe]) begin
        free_slot = probe[1:0];
      end
    end
  end
  wire [1:0] place_slot = keep_found ? keep_slot : free_slot;
  wire assign_step = pss_state == MERGE_ASSIGN && pss_won[pss_place];

  // Slots kept at the start of the assignment
  reg [ENTRIES-1:0] keep_start;
  integer keep;
  integer keep_winner;
  always @(*) begin
    for (keep = 0; keep < ENTRIES; keep = keep + 1) begin
      keep_start[keep] = 1'b0;
      for (keep_winner = 0; keep_winner < ENTRIES; keep_winner = keep_winner + 1) begin
        if (pss_valid[keep] && pss_linked[keep] && pss_won[keep_winner] &&
            pss_track[keep] == pss_winner[keep_winner]) begin
          keep_start[keep] = 1'b1;
        end
      end
    end
  end

  wire cordic_done;
  wire [CFO_W-1:0] cordic_cfo;
  wire cordic_start = pss_state == MERGE_CFO && pss_valid[pss_cfo_item] && pss_linked[pss_cfo_item];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_state        <= MERGE_IDLE;
      pss_item         <= {(TRACK_IW + 1) {1'b0}};
      pss_taken        <= {CHALLENGERS{1'b0}};
      pss_pick         <= 3'd0;
      pss_chal_clear   <= 1'b0;
      pss_insert_valid <= 1'b0;
      pss_fill         <= {(TRACK_IW + 1) {1'b0}};
      pss_swapped      <= 1'b0;
      pss_round        <= 2'd0;
      pss_won          <= {ENTRIES{1'b0}};
      pss_round_found  <= 1'b0;
      pss_place        <= 2'd0;
      pss_cfo_item     <= 2'd0;
      pss_hold         <= {ENTRIES{1'b0}};
    end else if (pss_table_clear) begin
      pss_state        <= MERGE_IDLE;
      pss_item         <= {(TRACK_IW + 1) {1'b0}};
      pss_taken        <= {CHALLENGERS{1'b0}};
      pss_pick         <= 3'd0;
      pss_chal_clear   <= 1'b0;
      pss_insert_valid <= 1'b0;
      pss_fill         <= {(TRACK_IW + 1) {1'b0}};
      pss_swapped      <= 1'b0;
      pss_round        <= 2'd0;
      pss_won          <= {ENTRIES{1'b0}};
      pss_round_found  <= 1'b0;
      pss_place        <= 2'd0;
      pss_cfo_item     <= 2'd0;
      pss_hold         <= {ENTRIES{1'b0}};
    end else begin
      pss_chal_clear   <= 1'b0;
      pss_insert_valid <= 1'b0;
      if (pss_insert_valid && !list_full) begin
        pss_fill <= pss_fill + 1'b1;
      end
      case (pss_state)
        MERGE_IDLE: begin
          if (pss_period_end) begin
            pss_state <= MERGE_FOLD;
            pss_item  <= {(TRACK_IW + 1) {1'b0}};
          end
        end
        MERGE_FOLD: begin
          if (pss_item >= pss_fill) begin
            pss_state <= MERGE_PICK;
            pss_taken <= {CHALLENGERS{1'b0}};
          end else begin
            pss_item <= pss_item + 1'b1;
          end
        end
        MERGE_PICK: begin
          // Wait one cycle for the last write, so that fill and metrics are current
          if (pss_insert_valid) begin
            pss_state <= MERGE_PICK;
          end else if (!have_challenger) begin
            pss_state <= MERGE_SORT;
            pss_item  <= {(TRACK_IW + 1) {1'b0}};
          end else begin
            pss_taken[challenger] <= 1'b1;
            pss_pick              <= challenger;
            if (list_full) begin
              pss_state <= MERGE_SCAN;
              pss_item  <= {(TRACK_IW + 1) {1'b0}};
            end else begin
              pss_insert_valid <= 1'b1;
            end
          end
        end
        MERGE_SCAN: begin
          pss_item <= pss_item + 1'b1;
          if (scan_last) begin
            pss_state        <= MERGE_PICK;
            pss_insert_valid <= replace;
          end
        end
        MERGE_SORT: begin
          if (pss_fill <= 1) begin
            pss_state <= MERGE_SELECT;
            pss_item  <= {(TRACK_IW + 1) {1'b0}};
          end else if (pss_item == 0) begin
            pss_item    <= 1;
            pss_swapped <= 1'b0;
          end else if (sort_last) begin
            pss_item <= {(TRACK_IW + 1) {1'b0}};
            if (!pss_swapped && !sort_swap) begin
              pss_state <= MERGE_SELECT;
            end
          end else begin
            pss_item <= pss_item + 1'b1;
            if (sort_swap) begin
              pss_swapped <= 1'b1;
            end
          end
        end
        MERGE_SELECT: begin
          if (pss_fill == 0) begin
            pss_state <= MERGE_BEST;
          end else if (select_last) begin
            pss_item        <= {(TRACK_IW + 1) {1'b0}};
            pss_round_found <= 1'b0;
            pss_round       <= pss_round + 2'd1;
            if (pss_round_found || select_take) begin
              pss_won[pss_round] <= 1'b1;
            end
            if (pss_round == 2'd3) begin
              pss_state <= MERGE_BEST;
            end
          end else begin
            pss_item <= pss_item + 1'b1;
            if (select_take) begin
              pss_round_found <= 1'b1;
            end
          end
        end
        MERGE_BEST: begin
          pss_state <= MERGE_ASSIGN;
          pss_place <= 2'd0;
          pss_hold  <= keep_start;
        end
        MERGE_ASSIGN: begin
          if (assign_step) begin
            pss_hold[place_slot] <= 1'b1;
          end
          pss_place <= pss_place + 2'd1;
          if (pss_place == 2'd3) begin
            pss_state    <= MERGE_CFO;
            pss_cfo_item <= 2'd0;
          end
        end
        MERGE_CFO: begin
          if (cordic_start) begin
            pss_state <= MERGE_WAIT;
          end else if (pss_cfo_item == 2'd3) begin
            pss_state <= MERGE_DONE;
          end else begin
            pss_cfo_item <= pss_cfo_item + 2'd1;
          end
        end
        MERGE_WAIT: begin
          if (cordic_done) begin
            if (pss_cfo_item == 2'd3) begin
              pss_state <= MERGE_DONE;
            end else begin
              pss_state    <= MERGE_CFO;
              pss_cfo_item <= pss_cfo_item + 2'd1;
            end
          end
        end
        default: begin
          pss_state      <= MERGE_IDLE;
          pss_chal_clear <= 1'b1;
          pss_round      <= 2'd0;
          pss_won        <= {ENTRIES{1'b0}};
        end
      endcase
    end
  end

  // Scan, sort and select registers
  always @(posedge clk) begin
    if (pss_state == MERGE_PICK) begin
      pss_insert_slot <= list_full ? pss_insert_slot : pss_fill[TRACK_IW-1:0];
    end
    if (pss_state == MERGE_SCAN) begin
      if (pss_item == 0 || a_metric <= pss_min_metric) begin
        pss_min_metric <= a_metric;
        pss_min_slot   <= pss_item[TRACK_IW-1:0];
      end
      if (scan_last) begin
        pss_insert_slot <= replace_slot;
      end
    end
    if (pss_state == MERGE_SORT) begin
      if (pss_item == 0 || !sort_swap) begin
        pss_carry     <= port_a_slot;
        pss_carry_pos <= a_pos;
      end
    end
    if (select_take) begin
      pss_round_key  <= a_key;
      pss_round_slot <= pss_item[TRACK_IW-1:0];
    end
    if (pss_state == MERGE_SELECT && select_last) begin
      pss_winner[pss_round] <= select_take ? pss_item[TRACK_IW-1:0] : pss_round_slot;
    end
  end

  // Track list writes: update, fold or insert, one entry a cycle
  wire [PACC_W:0] pacc_sum = {1'b0, port_b[F_PACC+:PACC_W]} + {6'd0, pss_u2_power};
  wire [NACC_W:0] nacc_sum = {1'b0, port_b[F_NACC+:NACC_W]} + {10'd0, pss_u2_energy};
  wire [DACC_W-1:0] dre_sum = port_b[F_DRE+:DACC_W] + {{(DACC_W - PART_W) {pss_u2_re[PART_W-1]}}, pss_u2_re};
  wire [DACC_W-1:0] dim_sum = port_b[F_DIM+:DACC_W] + {{(DACC_W - PART_W) {pss_u2_im[PART_W-1]}}, pss_u2_im};
  wire [2:0] pick = pss_pick;

  reg [TRACK_W-1:0] track_value;
  always @(*) begin
    track_value = port_b;
    if (pss_insert_valid) begin
      track_value[F_ROOT+:2] = pss_chal_root[pick*2+:2];
      track_value[F_HYP+:3] = pss_chal_hyp[pick*3+:3];
      track_value[F_POS+:INDEX_W] = pss_chal_pos[pick*INDEX_W+:INDEX_W];
      track_value[F_OFFSET+:3] = 3'd0;
      track_value[F_SEEN] = 1'b0;
      track_value[F_COUNT+:COUNT_W] = 4'd1;
      track_value[F_PACC+:PACC_W] = {5'd0, pss_chal_power[pick*POWER_W+:POWER_W]};
      track_value[F_NACC+:NACC_W] = {9'd0, pss_chal_energy[pick*ENERGY_W+:ENERGY_W]};
      track_value[F_DRE+:DACC_W] = {
        {(DACC_W - PART_W) {pss_chal_prod[pick*PROD_W+PART_W-1]}},
        pss_chal_prod[pick*PROD_W+:PART_W]
      };
      track_value[F_DIM+:DACC_W] = {
        {(DACC_W - PART_W) {pss_chal_prod[pick*PROD_W+PROD_W-1]}},
        pss_chal_prod[pick*PROD_W+PART_W+:PART_W]
      };
      track_value[F_METRIC+:METRIC_W] = pss_chal_metric[pick*METRIC_W+:METRIC_W];
    end else if (pss_state == MERGE_FOLD) begin
      if (fold_seen) begin
        track_value[F_POS+:INDEX_W]   = fold_pos;
        track_value[F_COUNT+:COUNT_W] = fold_count == 4'd15 ? fold_count : fold_count + 4'd1;
      end
      track_value[F_OFFSET+:3]        = 3'd0;
      track_value[F_SEEN]             = 1'b0;
      track_value[F_METRIC+:METRIC_W] = fold_metric;
    end else begin
      track_value[F_PACC+:PACC_W] = pacc_sum[PACC_W] ? {PACC_W{1'b1}} : pacc_sum[PACC_W-1:0];
      track_value[F_NACC+:NACC_W] = nacc_sum[NACC_W] ? {NACC_W{1'b1}} : nacc_sum[NACC_W-1:0];
      track_value[F_DRE+:DACC_W]  = dre_sum;
      track_value[F_DIM+:DACC_W]  = dim_sum;
      track_value[F_SEEN]         = 1'b1;
      track_value[F_OFFSET+:3]    = pss_u2_offset;
    end
  end
  assign track_write = track_value;

  // Gate enables from the registered write commands
  genvar load;
  generate
    for (load = 0; load < TRACKS; load = load + 1) begin : g_load
      assign track_load[load] = (pss_u2_valid && pss_u2_slot == load) ||
          (pss_state == MERGE_FOLD && pss_item < pss_fill && pss_item == load) ||
          (pss_insert_valid && pss_insert_slot == load);
      assign order_load[load] = (pss_insert_valid && !list_full && pss_insert_slot == load) ||
          (sort_step && (pss_item - 1'b1 == load || (sort_last && pss_item == load)));
      assign order_write[load*TRACK_IW+:TRACK_IW] = pss_state == MERGE_SORT ?
          (pss_item == load ? (sort_swap ? pss_carry : port_a_slot) : (sort_swap ? port_a_slot : pss_carry)) :
          pss_insert_slot;
    end
  endgenerate

  // Candidate slots: unlink a replaced entry, place the winners
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_valid      <= {ENTRIES{1'b0}};
      pss_linked     <= {ENTRIES{1'b0}};
      pss_best_entry <= 2'd0;
      for (clear_slot = 0; clear_slot < ENTRIES; clear_slot = clear_slot + 1) begin
        pss_gen[clear_slot] <= {GEN_W{1'b0}};
      end
    end else if (pss_table_clear) begin
      pss_valid      <= {ENTRIES{1'b0}};
      pss_linked     <= {ENTRIES{1'b0}};
      pss_best_entry <= 2'd0;
      for (clear_slot = 0; clear_slot < ENTRIES; clear_slot = clear_slot + 1) begin
        pss_gen[clear_slot] <= {GEN_W{1'b0}};
      end
    end else begin
      if (pss_insert_valid && list_full) begin
        for (clear_slot = 0; clear_slot < ENTRIES; clear_slot = clear_slot + 1) begin
          if (pss_track[clear_slot] == pss_insert_slot) begin
            pss_linked[clear_slot] <= 1'b0;
          end
        end
      end
      if (assign_step) begin
        if (!keep_found) begin
          pss_valid[place_slot]  <= 1'b1;
          pss_linked[place_slot] <= 1'b1;
          if (pss_valid[place_slot]) begin
            pss_gen[place_slot] <= pss_gen[place_slot] + 1'b1;
          end
        end
        if (pss_place == 2'd0) begin
          pss_best_entry <= place_slot;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (assign_step && !keep_found) begin
      pss_track[place_slot] <= pss_winner[pss_place];
    end
    if (pss_state == MERGE_WAIT && cordic_done) begin
      pss_cfo[pss_cfo_item]    <= cordic_cfo;
      pss_root[pss_cfo_item]   <= port_b[F_ROOT+:2];
      pss_hyp[pss_cfo_item]    <= port_b[F_HYP+:3];
      pss_pos[pss_cfo_item]    <= port_b[F_POS+:INDEX_W];
      pss_metric[pss_cfo_item] <= port_b[F_METRIC+:METRIC_W];
    end
  end

  snp_pss_cordic u_cordic (
      .clk             (clk),
      .rst_n           (rst_n),
      .pss_cordic_start(cordic_start),
      .pss_cordic_re   (port_b[F_DRE+:DACC_W]),
      .pss_cordic_im   (port_b[F_DIM+:DACC_W]),
      .pss_cordic_root (port_b[F_ROOT+:2]),
      .pss_cordic_hyp  (port_b[F_HYP+:3]),
      .pss_cordic_done (cordic_done),
      .pss_cordic_cfo  (cordic_cfo)
  );

  // Publish the table
  wire [ENTRIES*INDEX_W-1:0] pss_pos_flat;
  wire [ENTRIES*2-1:0] pss_root_flat;
  wire [ENTRIES*CFO_W-1:0] pss_cfo_flat;
  wire [ENTRIES*METRIC_W-1:0] pss_metric_flat;
  wire [ENTRIES*GEN_W-1:0] pss_gen_flat;
  wire publish_idle;

  genvar flat;
  generate
    for (flat = 0; flat < ENTRIES; flat = flat + 1) begin : g_flat
      assign pss_pos_flat[flat*INDEX_W+:INDEX_W] = pss_pos[flat];
      assign pss_root_flat[flat*2+:2] = pss_root[flat];
      assign pss_cfo_flat[flat*CFO_W+:CFO_W] = pss_cfo[flat];
      assign pss_metric_flat[flat*METRIC_W+:METRIC_W] = pss_metric[flat];
      assign pss_gen_flat[flat*GEN_W+:GEN_W] = pss_gen[flat];
    end
  endgenerate

  snp_pss_publish u_publish (
      .clk             (clk),
      .rst_n           (rst_n),
      .pss_clear       (pss_clear),
      .pss_table_clear (pss_table_clear),
      .pss_merging     (merging),
      .pss_merge_done  (pss_state == MERGE_DONE),
      .seq_cand_lock   (seq_cand_lock),
      .pss_valid       (pss_valid),
      .pss_pos         (pss_pos_flat),
      .pss_root        (pss_root_flat),
      .pss_cfo         (pss_cfo_flat),
      .pss_metric      (pss_metric_flat),
      .pss_gen         (pss_gen_flat),
      .pss_best_entry  (pss_best_entry),
      .pss_cand_valid  (pss_cand_valid),
      .pss_cand_timing (pss_cand_timing),
      .pss_cand_root   (pss_cand_root),
      .pss_cand_cfo    (pss_cand_cfo),
      .pss_cand_metric (pss_cand_metric),
      .pss_cand_gen    (pss_cand_gen),
      .pss_cand_fresh  (pss_cand_fresh),
      .pss_best        (pss_best),
      .pss_period_done (pss_period_done),
      .pss_publish_idle(publish_idle)
  );

  assign pss_merging = merging;
  assign pss_table_idle = !merging && !pss_walking && !pss_u1_valid && !pss_u2_valid && publish_idle;

endmodule

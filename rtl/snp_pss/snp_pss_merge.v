// PSS track list upkeep at the end of a period

module snp_pss_merge (
    clk,
    rst_n,
    test_en,
    pss_table_clear,
    pss_period_end,
    pss_chal_valid,
    pss_chal_root,
    pss_chal_hyp,
    pss_chal_pos,
    pss_chal_power,
    pss_chal_energy,
    pss_chal_prod,
    pss_chal_metric,
    pss_order_words,
    pss_port_a,
    pss_port_b,
    pss_u2_valid,
    pss_u2_slot,
    pss_u2_power,
    pss_u2_energy,
    pss_u2_re,
    pss_u2_im,
    pss_u2_offset,
    pss_busy,
    pss_select_start,
    pss_fill,
    pss_free,
    pss_port_a_slot,
    pss_port_b_slot,
    pss_track_load,
    pss_track_write,
    pss_order_load,
    pss_order_write,
    pss_unlink_valid,
    pss_unlink_slot,
    pss_replace
);

  `include "snp_pss_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire pss_table_clear;
  input wire pss_period_end;
  input wire [SNP_PSS_CHALLENGERS-1:0] pss_chal_valid;
  input wire [SNP_PSS_CHAL_ROOT_W-1:0] pss_chal_root;
  input wire [SNP_PSS_CHAL_HYP_W-1:0] pss_chal_hyp;
  input wire [SNP_PSS_CHAL_POS_W-1:0] pss_chal_pos;
  input wire [SNP_PSS_CHAL_POWER_W-1:0] pss_chal_power;
  input wire [SNP_PSS_CHAL_ENERGY_W-1:0] pss_chal_energy;
  input wire [SNP_PSS_CHAL_PROD_W-1:0] pss_chal_prod;
  input wire [SNP_PSS_CHAL_METRIC_W-1:0] pss_chal_metric;
  input wire [SNP_PSS_ORDER_W-1:0] pss_order_words;
  input wire [SNP_PSS_TRACK_W-1:0] pss_port_a;
  input wire [SNP_PSS_TRACK_W-1:0] pss_port_b;
  input wire pss_u2_valid;
  input wire [SNP_PSS_TRACK_IW-1:0] pss_u2_slot;
  input wire [SNP_PSS_POWER_W-1:0] pss_u2_power;
  input wire [SNP_PSS_ENERGY_W-1:0] pss_u2_energy;
  input wire [SNP_PSS_PART_W-1:0] pss_u2_re;
  input wire [SNP_PSS_PART_W-1:0] pss_u2_im;
  input wire [SNP_PSS_OFFSET_W-1:0] pss_u2_offset;
  output wire pss_busy;
  output reg pss_select_start;
  output reg [SNP_PSS_TRACK_IW:0] pss_fill;
  output reg [SNP_PSS_TRACKS-1:0] pss_free;
  output wire [SNP_PSS_TRACK_IW-1:0] pss_port_a_slot;
  output wire [SNP_PSS_TRACK_IW-1:0] pss_port_b_slot;
  output wire [SNP_PSS_TRACKS-1:0] pss_track_load;
  output wire [SNP_PSS_TRACK_W-1:0] pss_track_write;
  output wire [SNP_PSS_TRACKS-1:0] pss_order_load;
  output wire [SNP_PSS_ORDER_W-1:0] pss_order_write;
  output wire pss_unlink_valid;
  output wire [SNP_PSS_TRACK_IW-1:0] pss_unlink_slot;
  output wire pss_replace;

  localparam integer TRACKS = SNP_PSS_TRACKS;
  localparam integer TRACK_IW = SNP_PSS_TRACK_IW;
  localparam integer TRACK_W = SNP_PSS_TRACK_W;
  localparam integer CHALLENGERS = SNP_PSS_CHALLENGERS;
  localparam integer CHAL_IW = SNP_PSS_CHAL_IW;
  localparam integer ROOTS = SNP_PSS_ROOTS;
  localparam integer ROOT_W = SNP_PSS_ROOT_W;
  localparam integer HYP_W = SNP_PSS_HYP_W;
  localparam integer INDEX_W = SNP_PSS_INDEX_W;
  localparam integer POWER_W = SNP_PSS_POWER_W;
  localparam integer ENERGY_W = SNP_PSS_ENERGY_W;
  localparam integer PROD_W = SNP_PSS_PROD_W;
  localparam integer PART_W = SNP_PSS_PART_W;
  localparam integer PACC_W = SNP_PSS_PACC_W;
  localparam integer NACC_W = SNP_PSS_NACC_W;
  localparam integer DACC_W = SNP_PSS_DACC_W;
  localparam integer METRIC_W = SNP_PSS_METRIC_W;
  localparam integer COUNT_W = SNP_PSS_COUNT_W;
  localparam integer OFFSET_W = SNP_PSS_OFFSET_W;
  localparam integer KEY_W = SNP_PSS_KEY_W;
  localparam integer F_ROOT = SNP_PSS_F_ROOT;
  localparam integer F_HYP = SNP_PSS_F_HYP;
  localparam integer F_POS = SNP_PSS_F_POS;
  localparam integer F_OFFSET = SNP_PSS_F_OFFSET;
  localparam integer F_SEEN = SNP_PSS_F_SEEN;
  localparam integer F_COUNT = SNP_PSS_F_COUNT;
  localparam integer F_PACC = SNP_PSS_F_PACC;
  localparam integer F_NACC = SNP_PSS_F_NACC;
  localparam integer F_DRE = SNP_PSS_F_DRE;
  localparam integer F_DIM = SNP_PSS_F_DIM;
  localparam integer F_METRIC = SNP_PSS_F_METRIC;
  localparam integer F_REACH = SNP_PSS_F_REACH;
  localparam integer REACH_W = SNP_PSS_REACH_W;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  localparam [2:0] MERGE_IDLE = 3'd0;
  localparam [2:0] MERGE_FOLD = 3'd1;
  localparam [2:0] MERGE_PICK = 3'd2;
  localparam [2:0] MERGE_SCAN = 3'd3;
  localparam [2:0] MERGE_SORT = 3'd4;
  localparam [2:0] MERGE_JOIN = 3'd5;
  localparam [2:0] MERGE_REACH = 3'd6;

  reg [2:0] pss_state;
  reg [TRACK_IW:0] pss_item;
  reg [CHALLENGERS-1:0] pss_taken;
  reg [CHAL_IW-1:0] pss_pick;
  reg pss_insert_valid;
  reg pss_insert_new;
  reg [TRACK_IW-1:0] pss_insert_slot;
  reg pss_min_found;
  reg [KEY_W-1:0] pss_min_key;
  reg [TRACK_IW-1:0] pss_min_slot;
  reg [TRACK_IW-1:0] pss_carry;
  reg [INDEX_W-1:0] pss_carry_pos;
  reg pss_swapped;
  reg pss_reach_valid;
  reg [TRACK_IW-1:0] pss_reach_slot;
  reg [REACH_W-1:0] pss_reach_value;

  // Last used entry of each root in the join and reach passes
  reg [ROOTS-1:0] pss_prev_valid;
  reg [TRACK_IW-1:0] pss_prev_slot[0:ROOTS-1];
  reg [INDEX_W-1:0] pss_prev_pos[0:ROOTS-1];
  reg [KEY_W-1:0] pss_prev_key[0:ROOTS-1];

  assign pss_busy = pss_state != MERGE_IDLE;

  // Port A fields
  wire [ROOT_W-1:0] a_root = pss_port_a[F_ROOT+:ROOT_W];
  wire [INDEX_W-1:0] a_pos = pss_port_a[F_POS+:INDEX_W];
  wire [METRIC_W-1:0] a_metric = pss_port_a[F_METRIC+:METRIC_W];
  wire [COUNT_W-1:0] a_count = pss_port_a[F_COUNT+:COUNT_W];
  wire [KEY_W-1:0] a_key = {a_count >= 4'd2, a_metric};
  wire [TRACK_IW-1:0] a_slot = pss_port_a_slot;

  // Fold: move a measured entry, count its period and take its metric
  wire [SNP_PSS_LOG_W-1:0] power_log;
  wire [SNP_PSS_LOG_W-1:0] energy_log;

  snp_pss_log u_power_log (
      .value(pss_port_b[F_PACC+:PACC_W]),
      .log  (power_log)
  );

  snp_pss_log u_energy_log (
      .value({{(PACC_W - NACC_W) {1'b0}}, pss_port_b[F_NACC+:NACC_W]}),
      .log  (energy_log)
  );

  wire [METRIC_W-1:0] fold_metric = power_log > energy_log ? {2'd0, power_log - energy_log} : {METRIC_W{1'b0}};
  wire fold_seen = pss_port_b[F_SEEN];
  wire [COUNT_W-1:0] fold_count = pss_port_b[F_COUNT+:COUNT_W];
  wire [INDEX_W-1:0] fold_pos = pss_port_b[F_POS+:INDEX_W] +
      {{(INDEX_W - OFFSET_W) {pss_port_b[F_OFFSET+OFFSET_W-1]}}, pss_port_b[F_OFFSET+:OFFSET_W]};
  wire fold_step = pss_state == MERGE_FOLD && pss_item < pss_fill;

  // Strongest challenger not yet taken, lowest slot of equal metrics
  reg have_challenger;
  reg [CHAL_IW-1:0] challenger;
  reg [METRIC_W-1:0] challenger_metric;
  integer slot;
  always @(*) begin
    have_challenger = 1'b0;
    challenger = {CHAL_IW{1'b0}};
    challenger_metric = {METRIC_W{1'b0}};
    for (slot = CHALLENGERS - 1; slot >= 0; slot = slot - 1) begin
      if (pss_chal_valid[slot] && !pss_taken[slot] &&
          (!have_challenger || pss_chal_metric[slot*METRIC_W+:METRIC_W] >= challenger_metric)) begin
        have_challenger = 1'b1;
        challenger = slot[CHAL_IW-1:0];
        challenger_metric = pss_chal_metric[slot*METRIC_W+:METRIC_W];
      end
    end
  end

  // Lowest free entry
  reg have_free;
  reg [TRACK_IW-1:0] free_slot;
  integer probe;
  always @(*) begin
    have_free = 1'b0;
    free_slot = {TRACK_IW{1'b0}};
    for (probe = TRACKS - 1; probe >= 0; probe = probe - 1) begin
      if (pss_free[probe]) begin
        have_free = 1'b1;
        free_slot = probe[TRACK_IW-1:0];
      end
    end
  end

  // Scan: the lowest key among the entries weaker than the challenger, the highest entry of equal keys
  wire list_full = pss_fill[TRACK_IW];
  wire scan_last = pss_item == {1'b0, {TRACK_IW{1'b1}}};
  wire [METRIC_W-1:0] pick_metric = pss_chal_metric[pss_pick*METRIC_W+:METRIC_W];
  wire scan_take = pss_state == MERGE_SCAN && a_metric < pick_metric && (!pss_min_found || a_key <= pss_min_key);
  wire replace = scan_last && (pss_min_found || scan_take);
  wire [TRACK_IW-1:0] replace_slot = scan_take ? pss_item[TRACK_IW-1:0] : pss_min_slot;

  // Sort: carry the larger position forward and write one order word a cycle
  wire sort_step = pss_state == MERGE_SORT && pss_item != 0;
  wire sort_last = pss_item == pss_fill - 1'b1;
  wire sort_swap = sort_step && pss_carry_pos > a_pos;

  // Join and reach passes over the sorted list
  wire pass_step = (pss_state == MERGE_JOIN || pss_state == MERGE_REACH) && pss_item < pss_fill && !pss_free[a_slot];
  wire [INDEX_W-1:0] prev_pos = pss_prev_pos[a_root];
  wire [KEY_W-1:0] prev_key = pss_prev_key[a_root];
  wire [TRACK_IW-1:0] prev_slot = pss_prev_slot[a_root];
  wire [INDEX_W-1:0] distance = a_pos - prev_pos;
  wire prev_near = pss_prev_valid[a_root] && distance <= SNP_PSS_JOIN_REACH;
  wire join_step = pss_state == MERGE_JOIN && pass_step && prev_near;
  wire join_wins = a_key > prev_key || (a_key == prev_key && a_slot < prev_slot);
  wire [TRACK_IW-1:0] join_loser = join_wins ? prev_slot : a_slot;

  // The next entry lies at most one beyond the clearance, so the reach is the low bits of the gap
  wire reach_step = pss_state == MERGE_REACH && pass_step && pss_prev_valid[a_root] &&
      distance < SNP_PSS_CLEARANCE + SNP_PSS_REACH;
  wire [REACH_W-1:0] reach_value = distance < SNP_PSS_CLEARANCE ? {REACH_W{1'b0}} :
      distance[REACH_W-1:0] - SNP_PSS_CLEARANCE[REACH_W-1:0];
  wire prev_load = pass_step && !(join_step && !join_wins);

  assign pss_port_a_slot = pss_state == MERGE_SCAN ? pss_item[TRACK_IW-1:0] :
      pss_order_words[pss_item[TRACK_IW-1:0]*TRACK_IW+:TRACK_IW];
  assign pss_port_b_slot = pss_state == MERGE_FOLD ? pss_item[TRACK_IW-1:0] : pss_reach_valid ? pss_reach_slot : pss_u2_slot;
  assign pss_unlink_valid = pss_insert_valid || join_step;
  assign pss_unlink_slot = pss_insert_valid ? pss_insert_slot : join_loser;
  assign pss_replace = pss_insert_valid && list_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_state        <= MERGE_IDLE;
      pss_item         <= {(TRACK_IW + 1) {1'b0}};
      pss_taken        <= {CHALLENGERS{1'b0}};
      pss_insert_valid <= 1'b0;
      pss_fill         <= {(TRACK_IW + 1) {1'b0}};
      pss_swapped      <= 1'b0;
      pss_min_found    <= 1'b0;
      pss_prev_valid   <= {ROOTS{1'b0}};
      pss_reach_valid  <= 1'b0;
      pss_select_start <= 1'b0;
    end else if (pss_table_clear) begin
      pss_state        <= MERGE_IDLE;
      pss_item         <= {(TRACK_IW + 1) {1'b0}};
      pss_taken        <= {CHALLENGERS{1'b0}};
      pss_insert_valid <= 1'b0;
      pss_fill         <= {(TRACK_IW + 1) {1'b0}};
      pss_swapped      <= 1'b0;
      pss_min_found    <= 1'b0;
      pss_prev_valid   <= {ROOTS{1'b0}};
      pss_reach_valid  <= 1'b0;
      pss_select_start <= 1'b0;
    end else begin
      pss_insert_valid <= 1'b0;
      pss_reach_valid  <= reach_step;
      pss_select_start <= 1'b0;
      if (pss_insert_valid && pss_insert_new) begin
        pss_fill <= pss_fill + 1'b1;
      end
      case (pss_state)
        MERGE_FOLD: begin
          if (pss_item >= pss_fill) begin
            pss_state <= MERGE_PICK;
            pss_taken <= {CHALLENGERS{1'b0}};
          end else begin
            pss_item <= pss_item + 1'b1;
          end
        end
        MERGE_PICK: begin
          // Wait one cycle for the last write, so that fill, free and metrics are current
          if (!pss_insert_valid) begin
            if (!have_challenger) begin
              pss_state <= MERGE_SORT;
              pss_item  <= {(TRACK_IW + 1) {1'b0}};
            end else begin
              pss_taken[challenger] <= 1'b1;
              if (have_free || !list_full) begin
                pss_insert_valid <= 1'b1;
              end else begin
                pss_state     <= MERGE_SCAN;
                pss_item      <= {(TRACK_IW + 1) {1'b0}};
                pss_min_found <= 1'b0;
              end
            end
          end
        end
        MERGE_SCAN: begin
          pss_item <= pss_item + 1'b1;
          if (scan_take) begin
            pss_min_found <= 1'b1;
          end
          if (scan_last) begin
            pss_state        <= MERGE_PICK;
            pss_insert_valid <= replace;
          end
        end
        MERGE_SORT: begin
          if (pss_fill <= 1) begin
            pss_state      <= MERGE_JOIN;
            pss_item       <= {(TRACK_IW + 1) {1'b0}};
            pss_prev_valid <= {ROOTS{1'b0}};
          end else if (pss_item == 0) begin
            pss_item    <= 1;
            pss_swapped <= 1'b0;
          end else if (sort_last) begin
            pss_item <= {(TRACK_IW + 1) {1'b0}};
            if (!pss_swapped && !sort_swap) begin
              pss_state      <= MERGE_JOIN;
              pss_prev_valid <= {ROOTS{1'b0}};
            end
          end else begin
            pss_item <= pss_item + 1'b1;
            if (sort_swap) begin
              pss_swapped <= 1'b1;
            end
          end
        end
        MERGE_JOIN, MERGE_REACH: begin
          if (pss_item >= pss_fill) begin
            pss_item       <= {(TRACK_IW + 1) {1'b0}};
            pss_prev_valid <= {ROOTS{1'b0}};
            if (pss_state == MERGE_JOIN) begin
              pss_state <= MERGE_REACH;
            end else begin
              pss_state        <= MERGE_IDLE;
              pss_select_start <= 1'b1;
            end
          end else begin
            pss_item <= pss_item + 1'b1;
            if (prev_load) begin
              pss_prev_valid[a_root] <= 1'b1;
            end
          end
        end
        default: begin
          if (pss_period_end) begin
            pss_state <= MERGE_FOLD;
            pss_item  <= {(TRACK_IW + 1) {1'b0}};
          end
        end
      endcase
    end
  end

  // Scan, sort and pass registers
  always @(posedge clk) begin
    if (pss_state == MERGE_PICK && !pss_insert_valid && have_challenger) begin
      pss_pick        <= challenger;
      pss_insert_new  <= !have_free;
      pss_insert_slot <= have_free ? free_slot : pss_fill[TRACK_IW-1:0];
    end
    if (scan_take) begin
      pss_min_key  <= a_key;
      pss_min_slot <= pss_item[TRACK_IW-1:0];
    end
    if (pss_state == MERGE_SCAN && scan_last) begin
      pss_insert_new  <= 1'b0;
      pss_insert_slot <= replace_slot;
    end
    if (pss_state == MERGE_SORT) begin
      if (pss_item == 0 || !sort_swap) begin
        pss_carry     <= pss_port_a_slot;
        pss_carry_pos <= a_pos;
      end
    end
    if (reach_step) begin
      pss_reach_slot  <= prev_slot;
      pss_reach_value <= reach_value;
    end
  end

  // Previous entry of each root, one gate for the group
  wire pss_prev_clk;

  snp_clk_gate u_gate_prev (
      .clk    (clk),
      .en     (prev_load),
      .test_en(test_en),
      .gclk   (pss_prev_clk)
  );

  always @(posedge pss_prev_clk) begin
    pss_prev_slot[a_root] <= a_slot;
    pss_prev_pos[a_root]  <= a_pos;
    pss_prev_key[a_root]  <= a_key;
  end

  // Free entries, left by a join and taken by the next new peak
  wire free_load = pss_table_clear || pss_insert_valid || join_step;
  wire pss_free_clk;

  snp_clk_gate u_gate_free (
      .clk    (clk),
      .en     (free_load),
      .test_en(test_en),
      .gclk   (pss_free_clk)
  );

  always @(posedge pss_free_clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_free <= {TRACKS{1'b0}};
    end else if (pss_table_clear) begin
      pss_free <= {TRACKS{1'b0}};
    end else begin
      if (pss_insert_valid) begin
        pss_free[pss_insert_slot] <= 1'b0;
      end
      if (join_step) begin
        pss_free[join_loser] <= 1'b1;
      end
    end
  end

  // Track list writes: insert, fold, reach or measurement, one entry a cycle
  wire [PACC_W:0] pacc_sum = {1'b0, pss_port_b[F_PACC+:PACC_W]} + {{(PACC_W + 1 - POWER_W) {1'b0}}, pss_u2_power};
  wire [NACC_W:0] nacc_sum = {1'b0, pss_port_b[F_NACC+:NACC_W]} + {{(NACC_W + 1 - ENERGY_W) {1'b0}}, pss_u2_energy};
  wire [DACC_W-1:0] dre_sum = pss_port_b[F_DRE+:DACC_W] + {{(DACC_W - PART_W) {pss_u2_re[PART_W-1]}}, pss_u2_re};
  wire [DACC_W-1:0] dim_sum = pss_port_b[F_DIM+:DACC_W] + {{(DACC_W - PART_W) {pss_u2_im[PART_W-1]}}, pss_u2_im};
  wire [CHAL_IW-1:0] pick = pss_pick;

  reg [TRACK_W-1:0] track_value;
  always @(*) begin
    track_value = pss_port_b;
    if (pss_insert_valid) begin
      track_value[F_ROOT+:ROOT_W] = pss_chal_root[pick*ROOT_W+:ROOT_W];
      track_value[F_HYP+:HYP_W] = pss_chal_hyp[pick*HYP_W+:HYP_W];
      track_value[F_POS+:INDEX_W] = pss_chal_pos[pick*INDEX_W+:INDEX_W];
      track_value[F_OFFSET+:OFFSET_W] = {OFFSET_W{1'b0}};
      track_value[F_SEEN] = 1'b0;
      track_value[F_COUNT+:COUNT_W] = 4'd1;
      track_value[F_PACC+:PACC_W] = {
        {(PACC_W - POWER_W) {1'b0}}, pss_chal_power[pick*POWER_W+:POWER_W]
      };
      track_value[F_NACC+:NACC_W] = {
        {(NACC_W - ENERGY_W) {1'b0}}, pss_chal_energy[pick*ENERGY_W+:ENERGY_W]
      };
      track_value[F_DRE+:DACC_W] = {
        {(DACC_W - PART_W) {pss_chal_prod[pick*PROD_W+PART_W-1]}},
        pss_chal_prod[pick*PROD_W+:PART_W]
      };
      track_value[F_DIM+:DACC_W] = {
        {(DACC_W - PART_W) {pss_chal_prod[pick*PROD_W+PROD_W-1]}},
        pss_chal_prod[pick*PROD_W+PART_W+:PART_W]
      };
      track_value[F_METRIC+:METRIC_W] = pss_chal_metric[pick*METRIC_W+:METRIC_W];
      track_value[F_REACH+:REACH_W] = SNP_PSS_REACH[REACH_W-1:0];
    end else if (pss_state == MERGE_FOLD) begin
      if (fold_seen) begin
        track_value[F_POS+:INDEX_W]   = fold_pos;
        track_value[F_COUNT+:COUNT_W] = fold_count == COUNT_MAX ? fold_count : fold_count + 4'd1;
      end
      track_value[F_OFFSET+:OFFSET_W] = {OFFSET_W{1'b0}};
      track_value[F_SEEN]             = 1'b0;
      track_value[F_METRIC+:METRIC_W] = fold_metric;
      track_value[F_REACH+:REACH_W]   = SNP_PSS_REACH[REACH_W-1:0];
    end else if (pss_reach_valid) begin
      track_value[F_REACH+:REACH_W] = pss_reach_value;
    end else begin
      track_value[F_PACC+:PACC_W]     = pacc_sum[PACC_W] ? {PACC_W{1'b1}} : pacc_sum[PACC_W-1:0];
      track_value[F_NACC+:NACC_W]     = nacc_sum[NACC_W] ? {NACC_W{1'b1}} : nacc_sum[NACC_W-1:0];
      track_value[F_DRE+:DACC_W]      = dre_sum;
      track_value[F_DIM+:DACC_W]      = dim_sum;
      track_value[F_SEEN]             = 1'b1;
      track_value[F_OFFSET+:OFFSET_W] = pss_u2_offset;
    end
  end
  assign pss_track_write = track_value;

  // Gate enables from the registered write commands
  genvar load;
  generate
    for (load = 0; load < TRACKS; load = load + 1) begin : g_load
      assign pss_track_load[load] = (pss_u2_valid && pss_u2_slot == load) ||
          (fold_step && pss_item == load) || (pss_insert_valid && pss_insert_slot == load) ||
          (pss_reach_valid && pss_reach_slot == load);
      assign pss_order_load[load] = (pss_insert_valid && pss_insert_new && pss_insert_slot == load) ||
          (sort_step && (pss_item - 1'b1 == load || (sort_last && pss_item == load)));
      assign pss_order_write[load*TRACK_IW+:TRACK_IW] = pss_state == MERGE_SORT ?
          (pss_item == load ? (sort_swap ? pss_carry : pss_port_a_slot) : (sort_swap ? pss_port_a_slot : pss_carry)) :
          pss_insert_slot;
    end
  endgenerate

endmodule

// PSS candidate table and period merge

module snp_pss_table (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         pss_clear,
    input  wire         pss_table_clear,
    input  wire         pss_power_valid,
    input  wire [  1:0] pss_power_root,
    input  wire [  2:0] pss_power_hyp,
    input  wire [ 26:0] pss_power_value,
    input  wire [ 47:0] pss_power_prod,
    input  wire [ 18:0] pss_pos_index,
    input  wire [ 14:0] pss_pos_energy,
    input  wire         pss_period_end,
    input  wire [  3:0] pss_chal_valid,
    input  wire [  7:0] pss_chal_root,
    input  wire [ 11:0] pss_chal_hyp,
    input  wire [ 75:0] pss_chal_pos,
    input  wire [107:0] pss_chal_power,
    input  wire [ 59:0] pss_chal_energy,
    input  wire [191:0] pss_chal_prod,
    input  wire [ 63:0] pss_chal_metric,
    input  wire [  3:0] seq_cand_lock,
    output reg          pss_chal_clear,
    output wire         pss_merging,
    output wire [  3:0] pss_table_valid,
    output wire [  7:0] pss_table_root,
    output wire [ 75:0] pss_table_pos,
    output reg  [  3:0] pss_cand_valid,
    output reg  [ 83:0] pss_cand_timing,
    output reg  [  7:0] pss_cand_root,
    output reg  [ 63:0] pss_cand_cfo,
    output reg  [ 63:0] pss_cand_metric,
    output reg  [ 15:0] pss_cand_gen,
    output reg  [  1:0] pss_best,
    output reg          pss_period_done,
    output wire         pss_table_idle
);

  localparam integer ENTRIES = 4;
  localparam integer INDEX_W = 19;
  localparam integer TIMING_W = 21;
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
  localparam [TIMING_W-1:0] TIMING_BACK = 21'd525;
  localparam [METRIC_W:0] REPLACE_MARGIN = 17'd128;

  localparam [2:0] MERGE_IDLE = 3'd0;
  localparam [2:0] MERGE_FOLD = 3'd1;
  localparam [2:0] MERGE_METRIC = 3'd2;
  localparam [2:0] MERGE_INSERT = 3'd3;
  localparam [2:0] MERGE_CFO = 3'd4;
  localparam [2:0] MERGE_WAIT = 3'd5;
  localparam [2:0] MERGE_BEST = 3'd6;
  localparam [2:0] MERGE_DONE = 3'd7;

  // Working table
  reg [ENTRIES-1:0] pss_valid;
  reg [1:0] pss_root[0:ENTRIES-1];
  reg [2:0] pss_hyp[0:ENTRIES-1];
  reg [INDEX_W-1:0] pss_pos[0:ENTRIES-1];
  reg [PACC_W-1:0] pss_pacc[0:ENTRIES-1];
  reg [NACC_W-1:0] pss_nacc[0:ENTRIES-1];
  reg [DACC_W-1:0] pss_dre[0:ENTRIES-1];
  reg [DACC_W-1:0] pss_dim[0:ENTRIES-1];
  reg [METRIC_W-1:0] pss_metric[0:ENTRIES-1];
  reg [CFO_W-1:0] pss_cfo[0:ENTRIES-1];
  reg [GEN_W-1:0] pss_gen[0:ENTRIES-1];
  reg [1:0] pss_best_entry;

  // Measurements of the period
  reg [ENTRIES-1:0] pss_seen;
  reg [POWER_W-1:0] pss_meas_power[0:ENTRIES-1];
  reg [ENERGY_W-1:0] pss_meas_energy[0:ENTRIES-1];
  reg [PROD_W-1:0] pss_meas_prod[0:ENTRIES-1];

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_summary
      assign pss_table_root[entry*2+:2] = pss_root[entry];
      assign pss_table_pos[entry*INDEX_W+:INDEX_W] = pss_pos[entry];
    end
  endgenerate
  assign pss_table_valid = pss_valid;

  reg [2:0] pss_state;
  wire merging = pss_state != MERGE_IDLE;

  // Take the power of each candidate at its own position
  reg [ENTRIES-1:0] measure_hit;
  integer meas;
  integer slot;
  integer clear;
  integer fold;
  integer pub;
  integer probe;
  always @(*) begin
    for (probe = 0; probe < ENTRIES; probe = probe + 1) begin
      measure_hit[probe] = pss_power_valid && pss_valid[probe] && pss_pos[probe] == pss_pos_index &&
          pss_root[probe] == pss_power_root && pss_hyp[probe] == pss_power_hyp;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_seen <= {ENTRIES{1'b0}};
    end else if ((pss_clear && !merging) || pss_chal_clear) begin
      pss_seen <= {ENTRIES{1'b0}};
    end else begin
      pss_seen <= pss_seen | measure_hit;
    end
  end

  always @(posedge clk) begin
    for (meas = 0; meas < ENTRIES; meas = meas + 1) begin
      if (measure_hit[meas]) begin
        pss_meas_power[meas]  <= pss_power_value;
        pss_meas_energy[meas] <= pss_pos_energy;
        pss_meas_prod[meas]   <= pss_power_prod;
      end
    end
  end

  // Merge sequence, which finishes even when the search stops under it
  reg [1:0] pss_item;
  reg [ENTRIES-1:0] pss_taken;
  wire cordic_done;
  wire [CFO_W-1:0] cordic_cfo;

  // Metric of one entry
  wire [13:0] power_log;
  wire [13:0] energy_log;

  snp_pss_log u_power_log (
      .value(pss_pacc[pss_item]),
      .log  (power_log)
  );

  snp_pss_log u_energy_log (
      .value({8'd0, pss_nacc[pss_item]}),
      .log  (energy_log)
  );

  // Register the logarithms, and write the metric one cycle later
  reg [13:0] pss_power_log;
  reg [13:0] pss_energy_log;
  reg pss_log_valid;
  reg [1:0] pss_log_item;
  wire [METRIC_W-1:0] item_metric = pss_power_log > pss_energy_log ? {2'd0, pss_power_log - pss_energy_log} : {METRIC_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_log_valid <= 1'b0;
    end else begin
      pss_log_valid <= pss_state == MERGE_METRIC && !pss_table_clear;
    end
  end

  always @(posedge clk) begin
    pss_power_log  <= power_log;
    pss_energy_log <= energy_log;
    pss_log_item   <= pss_item;
  end

  // Strongest challenger not yet taken, lowest slot of equal metrics
  reg have_challenger;
  reg [1:0] challenger;
  reg [METRIC_W-1:0] challenger_metric;
  always @(*) begin
    have_challenger = 1'b0;
    challenger = 2'd0;
    challenger_metric = {METRIC_W{1'b0}};
    for (slot = ENTRIES - 1; slot >= 0; slot = slot - 1) begin
      if (pss_chal_valid[slot] && !pss_taken[slot] &&
          (!have_challenger || pss_chal_metric[slot*METRIC_W+:METRIC_W] >= challenger_metric)) begin
        have_challenger = 1'b1;
        challenger = slot[1:0];
        challenger_metric = pss_chal_metric[slot*METRIC_W+:METRIC_W];
      end
    end
  end

  // Lowest invalid entry, else the weakest (highest entry of equal metrics)
  reg have_free;
  reg [1:0] free_entry;
  reg [1:0] weak_entry;
  reg [METRIC_W-1:0] weak_metric;
  integer search;
  always @(*) begin
    have_free   = 1'b0;
    free_entry  = 2'd0;
    weak_entry  = 2'd0;
    weak_metric = pss_metric[0];
    for (search = ENTRIES - 1; search >= 0; search = search - 1) begin
      if (!pss_valid[search]) begin
        have_free  = 1'b1;
        free_entry = search[1:0];
      end
    end
    for (search = 1; search < ENTRIES; search = search + 1) begin
      if (pss_metric[search] <= weak_metric) begin
        weak_entry  = search[1:0];
        weak_metric = pss_metric[search];
      end
    end
  end

  // Best entry, lowest entry of equal metrics
  reg [1:0] best_entry;
  reg [METRIC_W-1:0] best_metric;
  reg best_found;
  integer scan;
  always @(*) begin
    best_entry  = 2'd0;
    best_metric = {METRIC_W{1'b0}};
    best_found  = 1'b0;
    for (scan = 0; scan < ENTRIES; scan = scan + 1) begin
      if (pss_valid[scan] && (!best_found || pss_metric[scan] > best_metric)) begin
        best_found  = 1'b1;
        best_entry  = scan[1:0];
        best_metric = pss_metric[scan];
      end
    end
  end

  // Replace only past the margin, because a challenger is the largest peak of a whole period
  wire [METRIC_W:0] weak_bar = {1'b0, weak_metric} + REPLACE_MARGIN;
  wire insert = pss_state == MERGE_INSERT && !pss_log_valid && have_challenger &&
      (have_free || {1'b0, challenger_metric} > weak_bar);
  wire [1:0] target = have_free ? free_entry : weak_entry;
  wire cordic_start = pss_state == MERGE_CFO && pss_valid[pss_item];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_state      <= MERGE_IDLE;
      pss_item       <= 2'd0;
      pss_taken      <= {ENTRIES{1'b0}};
      pss_chal_clear <= 1'b0;
    end else if (pss_table_clear) begin
      pss_state      <= MERGE_IDLE;
      pss_item       <= 2'd0;
      pss_taken      <= {ENTRIES{1'b0}};
      pss_chal_clear <= 1'b0;
    end else begin
      pss_chal_clear <= 1'b0;
      case (pss_state)
        MERGE_IDLE: begin
          if (pss_period_end) begin
            pss_state <= MERGE_FOLD;
          end
        end
        MERGE_FOLD: begin
          pss_state <= MERGE_METRIC;
          pss_item  <= 2'd0;
        end
        MERGE_METRIC: begin
          pss_item <= pss_item + 2'd1;
          if (pss_item == 2'd3) begin
            pss_state <= MERGE_INSERT;
            pss_taken <= {ENTRIES{1'b0}};
          end
        end
        MERGE_INSERT: begin
          if (pss_log_valid) begin
            pss_taken <= {ENTRIES{1'b0}};
          end else if (have_challenger) begin
            pss_taken[challenger] <= 1'b1;
          end else begin
            pss_state <= MERGE_CFO;
            pss_item  <= 2'd0;
          end
        end
        MERGE_CFO: begin
          if (pss_valid[pss_item]) begin
            pss_state <= MERGE_WAIT;
          end else if (pss_item == 2'd3) begin
            pss_state <= MERGE_BEST;
          end else begin
            pss_item <= pss_item + 2'd1;
          end
        end
        MERGE_WAIT: begin
          if (cordic_done) begin
            if (pss_item == 2'd3) begin
              pss_state <= MERGE_BEST;
            end else begin
              pss_state <= MERGE_CFO;
              pss_item  <= pss_item + 2'd1;
            end
          end
        end
        MERGE_BEST: begin
          pss_state <= MERGE_DONE;
        end
        default: begin
          pss_state      <= MERGE_IDLE;
          pss_chal_clear <= 1'b1;
        end
      endcase
    end
  end

  // Table updates
  wire [PACC_W:0] pacc_sum[0:ENTRIES-1];
  wire [NACC_W:0] nacc_sum[0:ENTRIES-1];

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_fold
      assign pacc_sum[entry] = {1'b0, pss_pacc[entry]} + {6'd0, pss_meas_power[entry]};
      assign nacc_sum[entry] = {1'b0, pss_nacc[entry]} + {10'd0, pss_meas_energy[entry]};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_valid      <= {ENTRIES{1'b0}};
      pss_best_entry <= 2'd0;
      for (clear = 0; clear < ENTRIES; clear = clear + 1) begin
        pss_gen[clear] <= {GEN_W{1'b0}};
      end
    end else if (pss_table_clear) begin
      pss_valid      <= {ENTRIES{1'b0}};
      pss_best_entry <= 2'd0;
      for (clear = 0; clear < ENTRIES; clear = clear + 1) begin
        pss_gen[clear] <= {GEN_W{1'b0}};
      end
    end else begin
      if (insert) begin
        pss_valid[target] <= 1'b1;
        if (!have_free) begin
          pss_gen[target] <= pss_gen[target] + 1'b1;
        end
      end
      if (pss_state == MERGE_BEST) begin
        pss_best_entry <= best_entry;
      end
    end
  end

  always @(posedge clk) begin
    if (pss_state == MERGE_FOLD) begin
      for (fold = 0; fold < ENTRIES; fold = fold + 1) begin
        if (pss_valid[fold] && pss_seen[fold]) begin
          pss_pacc[fold] <= pacc_sum[fold][PACC_W] ? {PACC_W{1'b1}} : pacc_sum[fold][PACC_W-1:0];
          pss_nacc[fold] <= nacc_sum[fold][NACC_W] ? {NACC_W{1'b1}} : nacc_sum[fold][NACC_W-1:0];
          pss_dre[fold] <= pss_dre[fold] + {{(DACC_W - PART_W) {pss_meas_prod[fold][PART_W-1]}}, pss_meas_prod[fold][PART_W-1:0]};
          pss_dim[fold] <= pss_dim[fold] + {{(DACC_W - PART_W) {pss_meas_prod[fold][PROD_W-1]}}, pss_meas_prod[fold][PROD_W-1:PART_W]};
        end
      end
    end
    if (pss_log_valid) begin
      pss_metric[pss_log_item] <= item_metric;
    end
    if (insert) begin
      pss_root[target] <= pss_chal_root[challenger*2+:2];
      pss_hyp[target] <= pss_chal_hyp[challenger*3+:3];
      pss_pos[target] <= pss_chal_pos[challenger*INDEX_W+:INDEX_W];
      pss_pacc[target] <= {5'd0, pss_chal_power[challenger*POWER_W+:POWER_W]};
      pss_nacc[target] <= {9'd0, pss_chal_energy[challenger*ENERGY_W+:ENERGY_W]};
      pss_dre[target] <= {
        {(DACC_W - PART_W) {pss_chal_prod[challenger*PROD_W+PART_W-1]}},
        pss_chal_prod[challenger*PROD_W+:PART_W]
      };
      pss_dim[target] <= {
        {(DACC_W - PART_W) {pss_chal_prod[challenger*PROD_W+PROD_W-1]}},
        pss_chal_prod[challenger*PROD_W+PART_W+:PART_W]
      };
      pss_metric[target] <= challenger_metric;
    end
    if (pss_state == MERGE_WAIT && cordic_done) begin
      pss_cfo[pss_item] <= cordic_cfo;
    end
  end

  snp_pss_cordic u_cordic (
      .clk             (clk),
      .rst_n           (rst_n),
      .pss_cordic_start(cordic_start),
      .pss_cordic_re   (pss_dre[pss_item]),
      .pss_cordic_im   (pss_dim[pss_item]),
      .pss_cordic_root (pss_root[pss_item]),
      .pss_cordic_hyp  (pss_hyp[pss_item]),
      .pss_cordic_done (cordic_done),
      .pss_cordic_cfo  (cordic_cfo)
  );

  // Publish each entry while its lock is low
  reg [ENTRIES-1:0] pss_stale;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_cand_valid  <= {ENTRIES{1'b0}};
      pss_cand_timing <= {(ENTRIES * TIMING_W) {1'b0}};
      pss_cand_root   <= {(ENTRIES * 2) {1'b0}};
      pss_cand_cfo    <= {(ENTRIES * CFO_W) {1'b0}};
      pss_cand_metric <= {(ENTRIES * METRIC_W) {1'b0}};
      pss_cand_gen    <= {(ENTRIES * GEN_W) {1'b0}};
      pss_best        <= 2'd0;
      pss_stale       <= {ENTRIES{1'b0}};
      pss_period_done <= 1'b0;
    end else if (pss_clear && pss_table_clear) begin
      pss_cand_valid  <= {ENTRIES{1'b0}};
      pss_best        <= 2'd0;
      pss_stale       <= {ENTRIES{1'b0}};
      pss_period_done <= 1'b0;
    end else begin
      pss_period_done <= pss_state == MERGE_DONE;
      for (pub = 0; pub < ENTRIES; pub = pub + 1) begin
        if (merging) begin
          pss_stale[pub] <= 1'b1;
        end else if (!seq_cand_lock[pub]) begin
          pss_stale[pub] <= 1'b0;
        end
        if (!seq_cand_lock[pub] && (!merging || pss_state == MERGE_DONE)) begin
          pss_cand_valid[pub]                     <= pss_valid[pub];
          pss_cand_timing[pub*TIMING_W+:TIMING_W] <= {pss_pos[pub], 2'b00} - TIMING_BACK;
          pss_cand_root[pub*2+:2]                 <= pss_root[pub];
          pss_cand_cfo[pub*CFO_W+:CFO_W]          <= pss_cfo[pub];
          pss_cand_metric[pub*METRIC_W+:METRIC_W] <= pss_metric[pub];
          pss_cand_gen[pub*GEN_W+:GEN_W]          <= pss_gen[pub];
        end
      end
      if (seq_cand_lock == {ENTRIES{1'b0}} && (!merging || pss_state == MERGE_DONE)) begin
        pss_best <= pss_best_entry;
      end
    end
  end

  assign pss_merging = merging;
  assign pss_table_idle = !merging && pss_stale == {ENTRIES{1'b0}} && !pss_period_done;

endmodule

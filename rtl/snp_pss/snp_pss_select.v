// PSS candidate selection and table

module snp_pss_select (
    clk,
    rst_n,
    pss_clear,
    pss_table_clear,
    pss_start,
    pss_merging,
    pss_fill,
    pss_free,
    pss_port_a,
    pss_port_b,
    pss_unlink_valid,
    pss_unlink_slot,
    seq_cand_lock,
    pss_busy,
    pss_port_a_slot,
    pss_port_b_slot,
    pss_chal_clear,
    pss_cand_valid,
    pss_cand_timing,
    pss_cand_root,
    pss_cand_cfo,
    pss_cand_metric,
    pss_cand_gen,
    pss_cand_fresh,
    pss_best,
    pss_period_done,
    pss_publish_idle
);

  `include "snp_pss_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire pss_clear;
  input wire pss_table_clear;
  input wire pss_start;
  input wire pss_merging;
  input wire [SNP_PSS_TRACK_IW:0] pss_fill;
  input wire [SNP_PSS_TRACKS-1:0] pss_free;
  input wire [SNP_PSS_TRACK_W-1:0] pss_port_a;
  input wire [SNP_PSS_TRACK_W-1:0] pss_port_b;
  input wire pss_unlink_valid;
  input wire [SNP_PSS_TRACK_IW-1:0] pss_unlink_slot;
  input wire [SNP_PSS_CANDIDATES-1:0] seq_cand_lock;
  output wire pss_busy;
  output wire [SNP_PSS_TRACK_IW-1:0] pss_port_a_slot;
  output wire [SNP_PSS_TRACK_IW-1:0] pss_port_b_slot;
  output reg pss_chal_clear;
  output wire [SNP_PSS_CANDIDATES-1:0] pss_cand_valid;
  output wire [SNP_PSS_CAND_TIMING_W-1:0] pss_cand_timing;
  output wire [SNP_PSS_CAND_ROOT_W-1:0] pss_cand_root;
  output wire [SNP_PSS_CAND_CFO_W-1:0] pss_cand_cfo;
  output wire [SNP_PSS_CAND_METRIC_W-1:0] pss_cand_metric;
  output wire [SNP_PSS_CAND_GEN_W-1:0] pss_cand_gen;
  output wire [SNP_PSS_CANDIDATES-1:0] pss_cand_fresh;
  output wire [SNP_PSS_CAND_IW-1:0] pss_best;
  output wire pss_period_done;
  output wire pss_publish_idle;

  localparam integer ENTRIES = SNP_PSS_CANDIDATES;
  localparam integer ENTRY_IW = SNP_PSS_CAND_IW;
  localparam integer TRACK_IW = SNP_PSS_TRACK_IW;
  localparam integer ROOT_W = SNP_PSS_ROOT_W;
  localparam integer HYP_W = SNP_PSS_HYP_W;
  localparam integer INDEX_W = SNP_PSS_INDEX_W;
  localparam integer METRIC_W = SNP_PSS_METRIC_W;
  localparam integer CFO_W = SNP_PSS_CFO_W;
  localparam integer GEN_W = SNP_PSS_GEN_W;
  localparam integer COUNT_W = SNP_PSS_COUNT_W;
  localparam integer KEY_W = SNP_PSS_KEY_W;
  localparam integer DACC_W = SNP_PSS_DACC_W;

  localparam [ENTRY_IW-1:0] LAST_ENTRY = {ENTRY_IW{1'b1}};

  localparam [2:0] SELECT_IDLE = 3'd0;
  localparam [2:0] SELECT_SCAN = 3'd1;
  localparam [2:0] SELECT_BEST = 3'd2;
  localparam [2:0] SELECT_ASSIGN = 3'd3;
  localparam [2:0] SELECT_CFO = 3'd4;
  localparam [2:0] SELECT_WAIT = 3'd5;
  localparam [2:0] SELECT_DONE = 3'd6;

  reg [2:0] pss_state;
  reg [TRACK_IW:0] pss_item;
  reg [ENTRY_IW-1:0] pss_round;
  reg [TRACK_IW-1:0] pss_winner[0:ENTRIES-1];
  reg [ENTRIES-1:0] pss_won;
  reg pss_round_found;
  reg [KEY_W-1:0] pss_round_key;
  reg [TRACK_IW-1:0] pss_round_slot;
  reg [ENTRY_IW-1:0] pss_place;
  reg [ENTRY_IW-1:0] pss_cfo_item;
  reg [ENTRIES-1:0] pss_hold;
  reg [ENTRIES-1:0] pss_new;

  assign pss_busy = pss_state != SELECT_IDLE;

  wire [METRIC_W-1:0] a_metric = pss_port_a[SNP_PSS_F_METRIC+:METRIC_W];
  wire [COUNT_W-1:0] a_count = pss_port_a[SNP_PSS_F_COUNT+:COUNT_W];
  wire [KEY_W-1:0] a_key = {a_count >= 4'd2, a_metric};

  // Candidate slots
  reg [ENTRIES-1:0] pss_valid;
  reg [ENTRIES-1:0] pss_linked;
  reg [TRACK_IW-1:0] pss_track[0:ENTRIES-1];
  reg [ROOT_W-1:0] pss_root[0:ENTRIES-1];
  reg [HYP_W-1:0] pss_hyp[0:ENTRIES-1];
  reg [INDEX_W-1:0] pss_pos[0:ENTRIES-1];
  reg [METRIC_W-1:0] pss_metric[0:ENTRIES-1];
  reg [CFO_W-1:0] pss_cfo[0:ENTRIES-1];
  reg [GEN_W-1:0] pss_gen[0:ENTRIES-1];
  reg [ENTRY_IW-1:0] pss_best_entry;

  // Four rounds over the used entries, the lowest entry of equal keys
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
  wire select_take = pss_state == SELECT_SCAN && !a_won && !pss_free[pss_item[TRACK_IW-1:0]] &&
      (!pss_round_found || a_key > pss_round_key);
  wire select_last = pss_item == pss_fill - 1'b1;

  assign pss_port_a_slot = pss_item[TRACK_IW-1:0];
  assign pss_port_b_slot = pss_track[pss_cfo_item];

  // Slot of winner pss_place: the slot that keeps it, else the lowest free one
  reg [ENTRY_IW-1:0] keep_slot;
  reg keep_found;
  reg [ENTRY_IW-1:0] free_slot;
  integer probe;
  integer clear_slot;
  always @(*) begin
    keep_slot  = {ENTRY_IW{1'b0}};
    keep_found = 1'b0;
    free_slot  = {ENTRY_IW{1'b0}};
    for (probe = ENTRIES - 1; probe >= 0; probe = probe - 1) begin
      if (pss_hold[probe] && pss_track[probe] == pss_winner[pss_place]) begin
        keep_found = 1'b1;
        keep_slot  = probe[ENTRY_IW-1:0];
      end
      if (!pss_hold[probe]) begin
        free_slot = probe[ENTRY_IW-1:0];
      end
    end
  end
  wire [ENTRY_IW-1:0] place_slot = keep_found ? keep_slot : free_slot;
  wire assign_step = pss_state == SELECT_ASSIGN && pss_won[pss_place];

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

  // A slot placed in this merge takes a CFO, a kept one follows its entry
  wire cfo_linked = pss_state == SELECT_CFO && pss_valid[pss_cfo_item] && pss_linked[pss_cfo_item];
  wire cordic_start = cfo_linked && pss_new[pss_cfo_item];
  wire follow_load = cfo_linked && !pss_new[pss_cfo_item];
  wire cordic_done;
  wire [CFO_W-1:0] cordic_cfo;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_state       <= SELECT_IDLE;
      pss_item        <= {(TRACK_IW + 1) {1'b0}};
      pss_chal_clear  <= 1'b0;
      pss_round       <= {ENTRY_IW{1'b0}};
      pss_won         <= {ENTRIES{1'b0}};
      pss_round_found <= 1'b0;
      pss_place       <= {ENTRY_IW{1'b0}};
      pss_cfo_item    <= {ENTRY_IW{1'b0}};
      pss_hold        <= {ENTRIES{1'b0}};
      pss_new         <= {ENTRIES{1'b0}};
    end else if (pss_table_clear) begin
      pss_state       <= SELECT_IDLE;
      pss_item        <= {(TRACK_IW + 1) {1'b0}};
      pss_chal_clear  <= 1'b0;
      pss_round       <= {ENTRY_IW{1'b0}};
      pss_won         <= {ENTRIES{1'b0}};
      pss_round_found <= 1'b0;
      pss_place       <= {ENTRY_IW{1'b0}};
      pss_cfo_item    <= {ENTRY_IW{1'b0}};
      pss_hold        <= {ENTRIES{1'b0}};
      pss_new         <= {ENTRIES{1'b0}};
    end else begin
      pss_chal_clear <= 1'b0;
      case (pss_state)
        SELECT_IDLE: begin
          if (pss_start) begin
            pss_state <= SELECT_SCAN;
            pss_item  <= {(TRACK_IW + 1) {1'b0}};
          end
        end
        SELECT_SCAN: begin
          if (pss_fill == 0) begin
            pss_state <= SELECT_BEST;
          end else if (select_last) begin
            pss_item        <= {(TRACK_IW + 1) {1'b0}};
            pss_round_found <= 1'b0;
            pss_round       <= pss_round + 1'b1;
            if (pss_round_found || select_take) begin
              pss_won[pss_round] <= 1'b1;
            end
            if (pss_round == LAST_ENTRY) begin
              pss_state <= SELECT_BEST;
            end
          end else begin
            pss_item <= pss_item + 1'b1;
            if (select_take) begin
              pss_round_found <= 1'b1;
            end
          end
        end
        SELECT_BEST: begin
          pss_state <= SELECT_ASSIGN;
          pss_place <= {ENTRY_IW{1'b0}};
          pss_hold  <= keep_start;
          pss_new   <= {ENTRIES{1'b0}};
        end
        SELECT_ASSIGN: begin
          if (assign_step) begin
            pss_hold[place_slot] <= 1'b1;
            if (!keep_found) begin
              pss_new[place_slot] <= 1'b1;
            end
          end
          pss_place <= pss_place + 1'b1;
          if (pss_place == LAST_ENTRY) begin
            pss_state    <= SELECT_CFO;
            pss_cfo_item <= {ENTRY_IW{1'b0}};
          end
        end
        SELECT_CFO: begin
          if (cordic_start) begin
            pss_state <= SELECT_WAIT;
          end else if (pss_cfo_item == LAST_ENTRY) begin
            pss_state <= SELECT_DONE;
          end else begin
            pss_cfo_item <= pss_cfo_item + 1'b1;
          end
        end
        SELECT_WAIT: begin
          if (cordic_done) begin
            if (pss_cfo_item == LAST_ENTRY) begin
              pss_state <= SELECT_DONE;
            end else begin
              pss_state    <= SELECT_CFO;
              pss_cfo_item <= pss_cfo_item + 1'b1;
            end
          end
        end
        default: begin
          pss_state      <= SELECT_IDLE;
          pss_chal_clear <= 1'b1;
          pss_round      <= {ENTRY_IW{1'b0}};
          pss_won        <= {ENTRIES{1'b0}};
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (select_take) begin
      pss_round_key  <= a_key;
      pss_round_slot <= pss_item[TRACK_IW-1:0];
    end
    if (pss_state == SELECT_SCAN && select_last) begin
      pss_winner[pss_round] <= select_take ? pss_item[TRACK_IW-1:0] : pss_round_slot;
    end
  end

  // Candidate slots: unlink a replaced or joined entry, place the winners
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_valid      <= {ENTRIES{1'b0}};
      pss_linked     <= {ENTRIES{1'b0}};
      pss_best_entry <= {ENTRY_IW{1'b0}};
      for (clear_slot = 0; clear_slot < ENTRIES; clear_slot = clear_slot + 1) begin
        pss_gen[clear_slot] <= {GEN_W{1'b0}};
      end
    end else if (pss_table_clear) begin
      pss_valid      <= {ENTRIES{1'b0}};
      pss_linked     <= {ENTRIES{1'b0}};
      pss_best_entry <= {ENTRY_IW{1'b0}};
      for (clear_slot = 0; clear_slot < ENTRIES; clear_slot = clear_slot + 1) begin
        pss_gen[clear_slot] <= {GEN_W{1'b0}};
      end
    end else begin
      if (pss_unlink_valid) begin
        for (clear_slot = 0; clear_slot < ENTRIES; clear_slot = clear_slot + 1) begin
          if (pss_track[clear_slot] == pss_unlink_slot) begin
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
        if (pss_place == 0) begin
          pss_best_entry <= place_slot;
        end
      end
    end
  end

  // Frozen CFO, root and hypothesis of a new slot, position and metric of every linked slot
  always @(posedge clk) begin
    if (assign_step && !keep_found) begin
      pss_track[place_slot] <= pss_winner[pss_place];
    end
    if (pss_state == SELECT_WAIT && cordic_done) begin
      pss_cfo[pss_cfo_item]  <= cordic_cfo;
      pss_root[pss_cfo_item] <= pss_port_b[SNP_PSS_F_ROOT+:ROOT_W];
      pss_hyp[pss_cfo_item]  <= pss_port_b[SNP_PSS_F_HYP+:HYP_W];
    end
    if (pss_state == SELECT_WAIT && cordic_done || follow_load) begin
      pss_pos[pss_cfo_item]    <= pss_port_b[SNP_PSS_F_POS+:INDEX_W];
      pss_metric[pss_cfo_item] <= pss_port_b[SNP_PSS_F_METRIC+:METRIC_W];
    end
  end

  snp_pss_cordic u_cordic (
      .clk             (clk),
      .rst_n           (rst_n),
      .pss_cordic_start(cordic_start),
      .pss_cordic_re   (pss_port_b[SNP_PSS_F_DRE+:DACC_W]),
      .pss_cordic_im   (pss_port_b[SNP_PSS_F_DIM+:DACC_W]),
      .pss_cordic_root (pss_port_b[SNP_PSS_F_ROOT+:ROOT_W]),
      .pss_cordic_hyp  (pss_port_b[SNP_PSS_F_HYP+:HYP_W]),
      .pss_cordic_done (cordic_done),
      .pss_cordic_cfo  (cordic_cfo)
  );

  // Publish the table
  wire [SNP_PSS_CAND_POS_W-1:0] pss_pos_flat;
  wire [SNP_PSS_CAND_ROOT_W-1:0] pss_root_flat;
  wire [SNP_PSS_CAND_CFO_W-1:0] pss_cfo_flat;
  wire [SNP_PSS_CAND_METRIC_W-1:0] pss_metric_flat;
  wire [SNP_PSS_CAND_GEN_W-1:0] pss_gen_flat;

  genvar flat;
  generate
    for (flat = 0; flat < ENTRIES; flat = flat + 1) begin : g_flat
      assign pss_pos_flat[flat*INDEX_W+:INDEX_W] = pss_pos[flat];
      assign pss_root_flat[flat*ROOT_W+:ROOT_W] = pss_root[flat];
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
      .pss_merging     (pss_merging),
      .pss_merge_done  (pss_state == SELECT_DONE),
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
      .pss_publish_idle(pss_publish_idle)
  );

endmodule

// PSS track list, period merge and candidate table

module snp_pss_table (
    clk,
    rst_n,
    test_en,
    pss_clear,
    pss_table_clear,
    pss_event,
    pss_newest,
    pss_window_power,
    pss_window_hyp,
    pss_window_prod,
    pss_window_energy,
    pss_period_end,
    pss_chal_valid,
    pss_chal_root,
    pss_chal_hyp,
    pss_chal_pos,
    pss_chal_power,
    pss_chal_energy,
    pss_chal_prod,
    pss_chal_metric,
    seq_cand_lock,
    pss_walk_done,
    pss_last_valid,
    pss_last_pos,
    pss_chal_clear,
    pss_merging,
    pss_cand_valid,
    pss_cand_timing,
    pss_cand_root,
    pss_cand_cfo,
    pss_cand_metric,
    pss_cand_gen,
    pss_cand_fresh,
    pss_best,
    pss_period_done,
    pss_table_idle
);

  `include "snp_pss_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire pss_clear;
  input wire pss_table_clear;
  input wire pss_event;
  input wire [SNP_PSS_INDEX_W-1:0] pss_newest;
  input wire [SNP_PSS_WINDOW_POWER_W-1:0] pss_window_power;
  input wire [SNP_PSS_WINDOW_HYP_W-1:0] pss_window_hyp;
  input wire [SNP_PSS_WINDOW_PROD_W-1:0] pss_window_prod;
  input wire [SNP_PSS_WINDOW_ENERGY_W-1:0] pss_window_energy;
  input wire pss_period_end;
  input wire [SNP_PSS_CHALLENGERS-1:0] pss_chal_valid;
  input wire [SNP_PSS_CHAL_ROOT_W-1:0] pss_chal_root;
  input wire [SNP_PSS_CHAL_HYP_W-1:0] pss_chal_hyp;
  input wire [SNP_PSS_CHAL_POS_W-1:0] pss_chal_pos;
  input wire [SNP_PSS_CHAL_POWER_W-1:0] pss_chal_power;
  input wire [SNP_PSS_CHAL_ENERGY_W-1:0] pss_chal_energy;
  input wire [SNP_PSS_CHAL_PROD_W-1:0] pss_chal_prod;
  input wire [SNP_PSS_CHAL_METRIC_W-1:0] pss_chal_metric;
  input wire [SNP_PSS_CANDIDATES-1:0] seq_cand_lock;
  output wire pss_walk_done;
  output wire [SNP_PSS_ROOTS-1:0] pss_last_valid;
  output wire [SNP_PSS_LAST_POS_W-1:0] pss_last_pos;
  output wire pss_chal_clear;
  output wire pss_merging;
  output wire [SNP_PSS_CANDIDATES-1:0] pss_cand_valid;
  output wire [SNP_PSS_CAND_TIMING_W-1:0] pss_cand_timing;
  output wire [SNP_PSS_CAND_ROOT_W-1:0] pss_cand_root;
  output wire [SNP_PSS_CAND_CFO_W-1:0] pss_cand_cfo;
  output wire [SNP_PSS_CAND_METRIC_W-1:0] pss_cand_metric;
  output wire [SNP_PSS_CAND_GEN_W-1:0] pss_cand_gen;
  output wire [SNP_PSS_CANDIDATES-1:0] pss_cand_fresh;
  output wire [SNP_PSS_CAND_IW-1:0] pss_best;
  output wire pss_period_done;
  output wire pss_table_idle;

  localparam integer TRACK_IW = SNP_PSS_TRACK_IW;
  localparam integer TRACK_W = SNP_PSS_TRACK_W;

  wire merge_busy;
  wire select_busy;
  wire select_start;
  wire merging = merge_busy || select_start || select_busy;

  // Track list and order list
  wire [SNP_PSS_TRACKS-1:0] track_load;
  wire [TRACK_W-1:0] track_write;
  wire [SNP_PSS_ORDER_W-1:0] order_words;
  wire [SNP_PSS_TRACKS-1:0] order_load;
  wire [SNP_PSS_ORDER_W-1:0] order_write;
  wire [TRACK_IW-1:0] port_a_slot;
  wire [TRACK_IW-1:0] port_b_slot;
  wire [TRACK_W-1:0] port_a;
  wire [TRACK_W-1:0] port_b;

  snp_pss_list u_list (
      .clk            (clk),
      .test_en        (test_en),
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

  // Walk the list with the positions and measure each entry over its window
  wire [SNP_PSS_TRACK_IW:0] pss_fill;
  wire [SNP_PSS_TRACKS-1:0] pss_free;
  wire pss_walking;
  wire [TRACK_IW-1:0] walk_slot;
  wire pss_u1_valid;
  wire pss_u2_valid;
  wire [TRACK_IW-1:0] pss_u2_slot;
  wire [SNP_PSS_POWER_W-1:0] pss_u2_power;
  wire [SNP_PSS_ENERGY_W-1:0] pss_u2_energy;
  wire [SNP_PSS_PART_W-1:0] pss_u2_re;
  wire [SNP_PSS_PART_W-1:0] pss_u2_im;
  wire [SNP_PSS_OFFSET_W-1:0] pss_u2_offset;

  snp_pss_measure u_measure (
      .clk              (clk),
      .rst_n            (rst_n),
      .test_en          (test_en),
      .pss_clear        (pss_clear),
      .pss_period_end   (pss_period_end),
      .pss_event        (pss_event),
      .pss_merging      (merging),
      .pss_fill         (pss_fill),
      .pss_free         (pss_free),
      .pss_order_words  (order_words),
      .pss_entry_pos    (port_a[SNP_PSS_F_POS+:SNP_PSS_INDEX_W]),
      .pss_entry_root   (port_a[SNP_PSS_F_ROOT+:SNP_PSS_ROOT_W]),
      .pss_entry_odd    (port_a[SNP_PSS_F_HYP]),
      .pss_entry_reach  (port_a[SNP_PSS_F_REACH+:SNP_PSS_REACH_W]),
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

  // Fold, new peaks, sort, join and reach, which finish even when the search stops under them
  wire [TRACK_IW-1:0] merge_a_slot;
  wire [TRACK_IW-1:0] merge_b_slot;
  wire unlink_valid;
  wire [TRACK_IW-1:0] unlink_slot;
  wire pss_replace;

  snp_pss_merge u_merge (
      .clk             (clk),
      .rst_n           (rst_n),
      .test_en         (test_en),
      .pss_table_clear (pss_table_clear),
      .pss_period_end  (pss_period_end),
      .pss_chal_valid  (pss_chal_valid),
      .pss_chal_root   (pss_chal_root),
      .pss_chal_hyp    (pss_chal_hyp),
      .pss_chal_pos    (pss_chal_pos),
      .pss_chal_power  (pss_chal_power),
      .pss_chal_energy (pss_chal_energy),
      .pss_chal_prod   (pss_chal_prod),
      .pss_chal_metric (pss_chal_metric),
      .pss_order_words (order_words),
      .pss_port_a      (port_a),
      .pss_port_b      (port_b),
      .pss_u2_valid    (pss_u2_valid),
      .pss_u2_slot     (pss_u2_slot),
      .pss_u2_power    (pss_u2_power),
      .pss_u2_energy   (pss_u2_energy),
      .pss_u2_re       (pss_u2_re),
      .pss_u2_im       (pss_u2_im),
      .pss_u2_offset   (pss_u2_offset),
      .pss_busy        (merge_busy),
      .pss_select_start(select_start),
      .pss_fill        (pss_fill),
      .pss_free        (pss_free),
      .pss_port_a_slot (merge_a_slot),
      .pss_port_b_slot (merge_b_slot),
      .pss_track_load  (track_load),
      .pss_track_write (track_write),
      .pss_order_load  (order_load),
      .pss_order_write (order_write),
      .pss_unlink_valid(unlink_valid),
      .pss_unlink_slot (unlink_slot),
      .pss_replace     (pss_replace)
  );

  // Candidates chosen from the list
  wire [TRACK_IW-1:0] select_a_slot;
  wire [TRACK_IW-1:0] select_b_slot;
  wire publish_idle;

  snp_pss_select u_select (
      .clk             (clk),
      .rst_n           (rst_n),
      .pss_clear       (pss_clear),
      .pss_table_clear (pss_table_clear),
      .pss_start       (select_start),
      .pss_merging     (merging),
      .pss_fill        (pss_fill),
      .pss_free        (pss_free),
      .pss_port_a      (port_a),
      .pss_port_b      (port_b),
      .pss_unlink_valid(unlink_valid),
      .pss_unlink_slot (unlink_slot),
      .seq_cand_lock   (seq_cand_lock),
      .pss_busy        (select_busy),
      .pss_port_a_slot (select_a_slot),
      .pss_port_b_slot (select_b_slot),
      .pss_chal_clear  (pss_chal_clear),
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

  // Read ports: merge, selection, then the walk and the measurement
  assign port_a_slot = merge_busy ? merge_a_slot : select_busy ? select_a_slot : walk_slot;
  assign port_b_slot = select_busy ? select_b_slot : merge_b_slot;

  assign pss_merging = merging;
  assign pss_table_idle = !merging && !pss_walking && !pss_u1_valid && !pss_u2_valid && publish_idle;

endmodule

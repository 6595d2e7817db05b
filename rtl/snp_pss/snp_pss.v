// PSS correlator and candidate tracker

module snp_pss (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        seq_srst,
    input  wire        seq_smp_valid,
    input  wire        fe_pss_valid,
    input  wire [63:0] fe_pss_data,
    input  wire        seq_search_run,
    input  wire        seq_search_burst,
    input  wire [ 3:0] seq_search_burst_num,
    input  wire        seq_search_end,
    input  wire [ 3:0] seq_cand_lock,
    input  wire [ 7:0] cfg_search_threshold,
    output wire [ 3:0] pss_cand_valid,
    output wire [83:0] pss_cand_timing,
    output wire [ 7:0] pss_cand_root,
    output wire [63:0] pss_cand_cfo,
    output wire [63:0] pss_cand_metric,
    output wire [15:0] pss_cand_gen,
    output wire [ 3:0] pss_cand_fresh,
    output wire [ 1:0] pss_best,
    output wire        pss_period_done,
    output reg         pss_idle
);

  `include "snp_defs.vh"

  localparam integer TAP_LATENCY = 10;

  // Search start and stop
  reg  pss_run_q;
  reg  pss_stopped;
  wire search_start = seq_search_run && !pss_run_q;
  wire pss_clear = seq_srst || !seq_search_run || seq_search_end || pss_stopped || search_start;
  wire pss_table_clear = seq_srst || search_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_run_q   <= 1'b0;
      pss_stopped <= 1'b0;
    end else if (seq_srst) begin
      pss_run_q   <= 1'b0;
      pss_stopped <= 1'b0;
    end else begin
      pss_run_q <= seq_search_run;
      if (!seq_search_run) begin
        pss_stopped <= 1'b0;
      end else if (seq_search_end) begin
        pss_stopped <= 1'b1;
      end
    end
  end

  // Delay the burst mark to the tap of its sample. snp_fe taps every sample
  // exactly TAP_LATENCY cycles after its seq_smp_valid, and the checker asserts it.
  reg  [TAP_LATENCY-1:0] pss_mark_line;
  reg  [TAP_LATENCY-1:0] pss_first_line;
  wire                   tap_valid = fe_pss_valid && !pss_clear;
  wire                   tap_mark = tap_valid && pss_mark_line[TAP_LATENCY-1];
  wire                   tap_first = pss_first_line[TAP_LATENCY-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_mark_line  <= {TAP_LATENCY{1'b0}};
      pss_first_line <= {TAP_LATENCY{1'b0}};
    end else if (seq_srst || !seq_search_run) begin
      pss_mark_line  <= {TAP_LATENCY{1'b0}};
      pss_first_line <= {TAP_LATENCY{1'b0}};
    end else begin
      pss_mark_line  <= {pss_mark_line[TAP_LATENCY-2:0], seq_search_burst && seq_smp_valid};
      pss_first_line <= {pss_first_line[TAP_LATENCY-2:0], seq_search_burst_num == 4'd0};
    end
  end

  // Filter, decimate and quantize
  wire        dec_valid;
  wire [12:0] dec_data;
  wire        dec_pop;
  wire [ 2:0] dec_count;
  wire        tap_drop;
  wire        dec_drop;
  wire        decim_idle;

  snp_pss_decim u_decim (
      .clk           (clk),
      .rst_n         (rst_n),
      .test_en       (test_en),
      .pss_clear     (pss_clear),
      .pss_tap_valid (tap_valid),
      .pss_tap_data  (fe_pss_data),
      .pss_tap_mark  (tap_mark),
      .pss_tap_first (tap_first),
      .pss_dec_pop   (dec_pop),
      .pss_dec_valid (dec_valid),
      .pss_dec_data  (dec_data),
      .pss_dec_count (dec_count),
      .pss_tap_drop  (tap_drop),
      .pss_dec_drop  (dec_drop),
      .pss_decim_idle(decim_idle)
  );

  // Correlate
  wire [779:0] hold0;
  wire [779:0] hold1;
  wire         hold_valid;
  wire [ 18:0] pos_index;
  wire         pos_first;
  wire [ 14:0] pos_energy;
  wire         corr_idle;

  snp_pss_corr u_corr (
      .clk           (clk),
      .rst_n         (rst_n),
      .test_en       (test_en),
      .pss_clear     (pss_clear),
      .pss_dec_valid (dec_valid),
      .pss_dec_data  (dec_data),
      .pss_dec_pop   (dec_pop),
      .pss_hold0     (hold0),
      .pss_hold1     (hold1),
      .pss_hold_valid(hold_valid),
      .pss_pos_index (pos_index),
      .pss_pos_first (pos_first),
      .pss_pos_energy(pos_energy),
      .pss_corr_idle (corr_idle)
  );

  // Power per root and hypothesis
  wire        power_valid;
  wire [ 1:0] power_root;
  wire [ 2:0] power_hyp;
  wire [26:0] power_value;
  wire [26:0] power_plain;
  wire [47:0] power_prod;
  wire        power_last;
  wire        power_busy;
  wire        power_idle;

  snp_pss_power u_power (
      .clk            (clk),
      .rst_n          (rst_n),
      .test_en        (test_en),
      .pss_clear      (pss_clear),
      .pss_hold0      (hold0),
      .pss_hold1      (hold1),
      .pss_hold_valid (hold_valid),
      .pss_power_valid(power_valid),
      .pss_power_root (power_root),
      .pss_power_hyp  (power_hyp),
      .pss_power_value(power_value),
      .pss_power_plain(power_plain),
      .pss_power_prod (power_prod),
      .pss_power_last (power_last),
      .pss_power_busy (power_busy),
      .pss_power_idle (power_idle)
  );

  // Peaks and challengers
  wire         period_end;
  wire         hist_event;
  wire [ 18:0] newest;
  wire [404:0] window_power;
  wire [ 44:0] window_hyp;
  wire [719:0] window_prod;
  wire [ 74:0] window_energy;
  wire         walk_done;
  wire [  2:0] last_valid;
  wire [ 56:0] last_pos;
  wire [  7:0] chal_valid;
  wire [ 15:0] chal_root;
  wire [ 23:0] chal_hyp;
  wire [151:0] chal_pos;
  wire [215:0] chal_power;
  wire [119:0] chal_energy;
  wire [383:0] chal_prod;
  wire [127:0] chal_metric;
  wire         chal_clear;
  wire         merging;
  wire         peak_idle;

  snp_pss_peak u_peak (
      .clk                 (clk),
      .rst_n               (rst_n),
      .test_en             (test_en),
      .pss_clear           (pss_clear),
      .pss_power_valid     (power_valid),
      .pss_power_root      (power_root),
      .pss_power_hyp       (power_hyp),
      .pss_power_value     (power_value),
      .pss_power_plain     (power_plain),
      .pss_power_prod      (power_prod),
      .pss_power_last      (power_last),
      .pss_pos_index       (pos_index),
      .pss_pos_first       (pos_first),
      .pss_pos_energy      (pos_energy),
      .cfg_search_threshold(cfg_search_threshold),
      .pss_walk_done       (walk_done),
      .pss_last_valid      (last_valid),
      .pss_last_pos        (last_pos),
      .pss_chal_clear      (chal_clear),
      .pss_merging         (merging),
      .pss_event           (hist_event),
      .pss_newest          (newest),
      .pss_window_power    (window_power),
      .pss_window_hyp      (window_hyp),
      .pss_window_prod     (window_prod),
      .pss_window_energy   (window_energy),
      .pss_period_end      (period_end),
      .pss_chal_valid      (chal_valid),
      .pss_chal_root       (chal_root),
      .pss_chal_hyp        (chal_hyp),
      .pss_chal_pos        (chal_pos),
      .pss_chal_power      (chal_power),
      .pss_chal_energy     (chal_energy),
      .pss_chal_prod       (chal_prod),
      .pss_chal_metric     (chal_metric),
      .pss_peak_idle       (peak_idle)
  );

  // Track list and candidate table
  wire table_idle;

  snp_pss_table u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .test_en          (test_en),
      .pss_clear        (pss_clear),
      .pss_table_clear  (pss_table_clear),
      .pss_event        (hist_event),
      .pss_newest       (newest),
      .pss_window_power (window_power),
      .pss_window_hyp   (window_hyp),
      .pss_window_prod  (window_prod),
      .pss_window_energy(window_energy),
      .pss_period_end   (period_end),
      .pss_chal_valid   (chal_valid),
      .pss_chal_root    (chal_root),
      .pss_chal_hyp     (chal_hyp),
      .pss_chal_pos     (chal_pos),
      .pss_chal_power   (chal_power),
      .pss_chal_energy  (chal_energy),
      .pss_chal_prod    (chal_prod),
      .pss_chal_metric  (chal_metric),
      .seq_cand_lock    (seq_cand_lock),
      .pss_walk_done    (walk_done),
      .pss_last_valid   (last_valid),
      .pss_last_pos     (last_pos),
      .pss_chal_clear   (chal_clear),
      .pss_merging      (merging),
      .pss_cand_valid   (pss_cand_valid),
      .pss_cand_timing  (pss_cand_timing),
      .pss_cand_root    (pss_cand_root),
      .pss_cand_cfo     (pss_cand_cfo),
      .pss_cand_metric  (pss_cand_metric),
      .pss_cand_gen     (pss_cand_gen),
      .pss_cand_fresh   (pss_cand_fresh),
      .pss_best         (pss_best),
      .pss_period_done  (pss_period_done),
      .pss_table_idle   (table_idle)
  );

  // Idle once the search is over and every stage is empty
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_idle <= 1'b1;
    end else begin
      pss_idle <= !seq_search_run && !seq_srst && decim_idle && corr_idle && power_idle && peak_idle && table_idle;
    end
  end

endmodule

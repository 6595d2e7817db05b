// PSS peak test and challenger list

module snp_pss_peak (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire         pss_clear,
    input  wire         pss_power_valid,
    input  wire [  1:0] pss_power_root,
    input  wire [  2:0] pss_power_hyp,
    input  wire [ 26:0] pss_power_value,
    input  wire [ 26:0] pss_power_plain,
    input  wire [ 47:0] pss_power_prod,
    input  wire         pss_power_last,
    input  wire [ 18:0] pss_pos_index,
    input  wire         pss_pos_first,
    input  wire [ 14:0] pss_pos_energy,
    input  wire [  7:0] cfg_search_threshold,
    input  wire         pss_walk_done,
    input  wire [  2:0] pss_last_valid,
    input  wire [ 56:0] pss_last_pos,
    input  wire         pss_chal_clear,
    input  wire         pss_merging,
    output reg          pss_event,
    output reg  [ 18:0] pss_newest,
    output wire [404:0] pss_window_power,
    output wire [ 44:0] pss_window_hyp,
    output wire [719:0] pss_window_prod,
    output wire [ 74:0] pss_window_energy,
    output reg          pss_period_end,
    output reg  [  7:0] pss_chal_valid,
    output wire [ 15:0] pss_chal_root,
    output wire [ 23:0] pss_chal_hyp,
    output wire [151:0] pss_chal_pos,
    output wire [215:0] pss_chal_power,
    output wire [119:0] pss_chal_energy,
    output wire [383:0] pss_chal_prod,
    output wire [127:0] pss_chal_metric,
    output wire         pss_peak_idle
);

  localparam integer ROOTS = 3;
  localparam integer DEPTH = 7;
  localparam integer WINDOW = 5;
  localparam integer CENTER = 4;
  localparam integer POWER_W = 27;
  localparam integer ENERGY_W = 15;
  localparam integer PROD_W = 48;
  localparam integer INDEX_W = 19;
  localparam integer METRIC_W = 16;
  localparam integer CHALLENGERS = 8;
  localparam [INDEX_W-1:0] FIRST_TESTED = 19'd136;
  localparam [INDEX_W-1:0] CENTER_BACK = 19'd4;
  localparam [INDEX_W-1:0] REACH = 19'd2;

  // Best hypothesis of each root over the stream, chosen on the plain power
  reg [POWER_W-1:0] pss_best_power[0:ROOTS-1];
  reg [POWER_W-1:0] pss_best_plain[0:ROOTS-1];
  reg [2:0] pss_best_hyp[0:ROOTS-1];
  reg [PROD_W-1:0] pss_best_prod[0:ROOTS-1];

  // Best hypothesis gate
  wire pss_best_load = pss_power_valid;
  wire pss_best_clk;

  snp_clk_gate u_gate_best (
      .clk    (clk),
      .en     (pss_best_load),
      .test_en(test_en),
      .gclk   (pss_best_clk)
  );

  always @(posedge pss_best_clk) begin
    if (pss_power_valid) begin
      if (pss_power_hyp == 3'd0 || pss_power_plain > pss_best_plain[pss_power_root]) begin
        pss_best_power[pss_power_root] <= pss_power_value;
        pss_best_plain[pss_power_root] <= pss_power_plain;
        pss_best_hyp[pss_power_root]   <= pss_power_hyp;
        pss_best_prod[pss_power_root]  <= pss_power_prod;
      end
    end
  end

  // Position event one cycle after the last pair
  reg pss_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_event      <= 1'b0;
      pss_active     <= 1'b0;
      pss_period_end <= 1'b0;
    end else if (pss_clear) begin
      pss_event      <= 1'b0;
      pss_active     <= 1'b0;
      pss_period_end <= 1'b0;
    end else begin
      pss_event      <= pss_power_valid && pss_power_last;
      pss_period_end <= pss_event && pss_pos_first && pss_active;
      if (pss_event && pss_pos_first) begin
        pss_active <= 1'b1;
      end
    end
  end

  // Threshold times energy, two stages
  wire signed [ENERGY_W+9:0] bound_s3;
  reg pss_bound_valid_s1;
  reg pss_bound_valid_s2;
  reg pss_bound_valid_s3;

  // Suppression history, newest in slot 0
  reg [POWER_W-1:0] pss_hist_power[0:ROOTS-1][0:DEPTH-1];
  reg [2:0] pss_hist_hyp[0:ROOTS-1][0:DEPTH-1];
  reg [PROD_W-1:0] pss_hist_prod[0:ROOTS-1][0:DEPTH-1];
  reg [ENERGY_W-1:0] pss_hist_energy[0:DEPTH-1];
  reg [ENERGY_W+8:0] pss_hist_bound[0:DEPTH-1];

  // History and threshold gates
  wire pss_hist_load = pss_event || pss_bound_valid_s3;
  wire pss_bound_load = pss_bound_valid_s1 || pss_bound_valid_s2;
  wire pss_hist_clk;
  wire pss_bound_clk;

  snp_clk_gate u_gate_hist (
      .clk    (clk),
      .en     (pss_hist_load),
      .test_en(test_en),
      .gclk   (pss_hist_clk)
  );

  snp_clk_gate u_gate_bound (
      .clk    (clk),
      .en     (pss_bound_load),
      .test_en(test_en),
      .gclk   (pss_bound_clk)
  );

  integer root;
  integer slot;
  always @(posedge pss_hist_clk) begin
    if (pss_event) begin
      for (root = 0; root < ROOTS; root = root + 1) begin
        pss_hist_power[root][0] <= pss_best_power[root];
        pss_hist_hyp[root][0]   <= pss_best_hyp[root];
        pss_hist_prod[root][0]  <= pss_best_prod[root];
        for (slot = 1; slot < DEPTH; slot = slot + 1) begin
          pss_hist_power[root][slot] <= pss_hist_power[root][slot-1];
          pss_hist_hyp[root][slot]   <= pss_hist_hyp[root][slot-1];
          pss_hist_prod[root][slot]  <= pss_hist_prod[root][slot-1];
        end
      end
      pss_hist_energy[0] <= pss_pos_energy;
      for (slot = 1; slot < DEPTH; slot = slot + 1) begin
        pss_hist_energy[slot] <= pss_hist_energy[slot-1];
        pss_hist_bound[slot]  <= pss_hist_bound[slot-1];
      end
      pss_newest <= pss_pos_index;
    end
    if (pss_bound_valid_s3) begin
      pss_hist_bound[0] <= bound_s3[ENERGY_W+8:0];
    end
  end

  snp_mul #(
      .A_WIDTH(ENERGY_W + 1),
      .B_WIDTH(9)
  ) u_bound (
      .clk(pss_bound_clk),
      .a  ({1'b0, pss_hist_energy[0]}),
      .b  ({1'b0, cfg_search_threshold}),
      .p  (bound_s3)
  );

  // Expose the newest five positions to the track list
  genvar window_root;
  genvar window_slot;
  generate
    for (window_root = 0; window_root < ROOTS; window_root = window_root + 1) begin : g_window_root
      for (
          window_slot = 0; window_slot < WINDOW; window_slot = window_slot + 1
      ) begin : g_window_slot
        assign pss_window_power[(window_root*WINDOW+window_slot)*POWER_W+:POWER_W] = pss_hist_power[window_root][window_slot];
        assign pss_window_hyp[(window_root*WINDOW+window_slot)*3+:3] = pss_hist_hyp[window_root][window_slot];
        assign pss_window_prod[(window_root*WINDOW+window_slot)*PROD_W+:PROD_W] = pss_hist_prod[window_root][window_slot];
      end
    end
    for (
        window_slot = 0; window_slot < WINDOW; window_slot = window_slot + 1
    ) begin : g_window_energy
      assign pss_window_energy[window_slot*ENERGY_W+:ENERGY_W] = pss_hist_energy[window_slot];
    end
  endgenerate

  // Test the three roots one after the other, once the track list has
  // taken the position, so that a peak sees every entry up to two past it
  reg pss_test;
  reg pss_wait_walk;
  reg [1:0] pss_test_root;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_bound_valid_s1 <= 1'b0;
      pss_bound_valid_s2 <= 1'b0;
      pss_bound_valid_s3 <= 1'b0;
      pss_test           <= 1'b0;
      pss_wait_walk      <= 1'b0;
      pss_test_root      <= 2'd0;
    end else if (pss_clear) begin
      pss_bound_valid_s1 <= 1'b0;
      pss_bound_valid_s2 <= 1'b0;
      pss_bound_valid_s3 <= 1'b0;
      pss_test           <= 1'b0;
      pss_wait_walk      <= 1'b0;
      pss_test_root      <= 2'd0;
    end else begin
      pss_bound_valid_s1 <= pss_event;
      pss_bound_valid_s2 <= pss_bound_valid_s1;
      pss_bound_valid_s3 <= pss_bound_valid_s2;
      if (pss_event) begin
        pss_wait_walk <= 1'b1;
      end else if (pss_walk_done) begin
        pss_wait_walk <= 1'b0;
      end
      if (pss_wait_walk && pss_walk_done) begin
        pss_test      <= pss_newest >= FIRST_TESTED;
        pss_test_root <= 2'd0;
      end else if (pss_test) begin
        pss_test      <= pss_test_root != 2'd2;
        pss_test_root <= pss_test_root + 2'd1;
      end
    end
  end

  wire [POWER_W-1:0] center_power = pss_hist_power[pss_test_root][CENTER];
  wire [INDEX_W-1:0] center_index = pss_newest - CENTER_BACK;
  wire local_max = center_power > pss_hist_power[pss_test_root][CENTER+1] &&
      center_power > pss_hist_power[pss_test_root][CENTER+2] &&
      center_power >= pss_hist_power[pss_test_root][CENTER-1] &&
      center_power >= pss_hist_power[pss_test_root][CENTER-2];
  wire above = {center_power, 2'b00} >= {5'd0, pss_hist_bound[CENTER]};

  // Drop a peak near a listed entry of its root, which takes that power itself
  wire [INDEX_W-1:0] last_pos = pss_last_pos[pss_test_root*INDEX_W+:INDEX_W];
  wire near_candidate = pss_last_valid[pss_test_root] && last_pos + REACH >= center_index;

  // Register the peak
  reg pss_peak;
  reg [1:0] pss_peak_root;
  reg [2:0] pss_peak_hyp;
  reg [INDEX_W-1:0] pss_peak_pos;
  reg [POWER_W-1:0] pss_peak_power;
  reg [ENERGY_W-1:0] pss_peak_energy;
  reg [PROD_W-1:0] pss_peak_prod;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_peak <= 1'b0;
    end else begin
      pss_peak <= pss_test && !pss_clear && local_max && above && !near_candidate;
    end
  end

  // Peak and found gates
  wire pss_test_load = pss_test;
  wire pss_found_load = pss_peak;
  wire pss_test_clk;
  wire pss_found_clk;

  snp_clk_gate u_gate_test (
      .clk    (clk),
      .en     (pss_test_load),
      .test_en(test_en),
      .gclk   (pss_test_clk)
  );

  snp_clk_gate u_gate_found (
      .clk    (clk),
      .en     (pss_found_load),
      .test_en(test_en),
      .gclk   (pss_found_clk)
  );

  always @(posedge pss_test_clk) begin
    if (pss_test) begin
      pss_peak_root   <= pss_test_root;
      pss_peak_hyp    <= pss_hist_hyp[pss_test_root][CENTER];
      pss_peak_pos    <= center_index;
      pss_peak_power  <= center_power;
      pss_peak_energy <= pss_hist_energy[CENTER];
      pss_peak_prod   <= pss_hist_prod[pss_test_root][CENTER];
    end
  end

  // Take the metric of the registered peak
  wire [13:0] power_log;
  wire [13:0] energy_log;

  snp_pss_log u_power_log (
      .value({5'd0, pss_peak_power}),
      .log  (power_log)
  );

  snp_pss_log u_energy_log (
      .value({17'd0, pss_peak_energy}),
      .log  (energy_log)
  );

  wire [METRIC_W-1:0] peak_metric = power_log > energy_log ? {2'd0, power_log - energy_log} : {METRIC_W{1'b0}};
  reg pss_found;
  reg [1:0] pss_found_root;
  reg [2:0] pss_found_hyp;
  reg [INDEX_W-1:0] pss_found_pos;
  reg [POWER_W-1:0] pss_found_power;
  reg [ENERGY_W-1:0] pss_found_energy;
  reg [PROD_W-1:0] pss_found_prod;
  reg [METRIC_W-1:0] pss_found_metric;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_found <= 1'b0;
    end else begin
      pss_found <= pss_peak && !pss_clear;
    end
  end

  always @(posedge pss_found_clk) begin
    if (pss_peak) begin
      pss_found_root   <= pss_peak_root;
      pss_found_hyp    <= pss_peak_hyp;
      pss_found_pos    <= pss_peak_pos;
      pss_found_power  <= pss_peak_power;
      pss_found_energy <= pss_peak_energy;
      pss_found_prod   <= pss_peak_prod;
      pss_found_metric <= peak_metric;
    end
  end

  // Lowest free slot, or the weakest slot (highest slot of equal metrics)
  reg have_free;
  reg [2:0] free_slot;
  reg [2:0] weak_slot;
  reg [METRIC_W-1:0] weak_metric;
  integer entry;
  always @(*) begin
    have_free   = 1'b0;
    free_slot   = 3'd0;
    weak_slot   = 3'd0;
    weak_metric = pss_chal_metric[METRIC_W-1:0];
    for (entry = CHALLENGERS - 1; entry >= 0; entry = entry - 1) begin
      if (!pss_chal_valid[entry]) begin
        have_free = 1'b1;
        free_slot = entry[2:0];
      end
    end
    for (entry = 1; entry < CHALLENGERS; entry = entry + 1) begin
      if (pss_chal_metric[entry*METRIC_W+:METRIC_W] <= weak_metric) begin
        weak_slot   = entry[2:0];
        weak_metric = pss_chal_metric[entry*METRIC_W+:METRIC_W];
      end
    end
  end

  wire insert = pss_found && (have_free || pss_found_metric > weak_metric);
  wire [2:0] insert_slot = have_free ? free_slot : weak_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_chal_valid <= {CHALLENGERS{1'b0}};
    end else if ((pss_clear && !pss_merging) || pss_chal_clear) begin
      pss_chal_valid <= {CHALLENGERS{1'b0}};
    end else if (insert) begin
      pss_chal_valid[insert_slot] <= 1'b1;
    end
  end

  // Challenger words, one gate each
  genvar word;
  generate
    for (word = 0; word < CHALLENGERS; word = word + 1) begin : g_chal
      wire pss_chal_load = insert && insert_slot == word;
      wire pss_chal_clk;
      reg [1:0] chal_root;
      reg [2:0] chal_hyp;
      reg [INDEX_W-1:0] chal_pos;
      reg [POWER_W-1:0] chal_power;
      reg [ENERGY_W-1:0] chal_energy;
      reg [PROD_W-1:0] chal_prod;
      reg [METRIC_W-1:0] chal_metric;

      snp_clk_gate u_gate_chal (
          .clk    (clk),
          .en     (pss_chal_load),
          .test_en(test_en),
          .gclk   (pss_chal_clk)
      );

      always @(posedge pss_chal_clk) begin
        if (pss_chal_load) begin
          chal_root   <= pss_found_root;
          chal_hyp    <= pss_found_hyp;
          chal_pos    <= pss_found_pos;
          chal_power  <= pss_found_power;
          chal_energy <= pss_found_energy;
          chal_prod   <= pss_found_prod;
          chal_metric <= pss_found_metric;
        end
      end

      assign pss_chal_root[word*2+:2]                 = chal_root;
      assign pss_chal_hyp[word*3+:3]                  = chal_hyp;
      assign pss_chal_pos[word*INDEX_W+:INDEX_W]      = chal_pos;
      assign pss_chal_power[word*POWER_W+:POWER_W]    = chal_power;
      assign pss_chal_energy[word*ENERGY_W+:ENERGY_W] = chal_energy;
      assign pss_chal_prod[word*PROD_W+:PROD_W]       = chal_prod;
      assign pss_chal_metric[word*METRIC_W+:METRIC_W] = chal_metric;
    end
  endgenerate

  assign pss_peak_idle = !pss_event && !pss_wait_walk && !pss_test && !pss_peak && !pss_found && !pss_bound_valid_s1 && !pss_bound_valid_s2 && !pss_bound_valid_s3 && !pss_period_end;

endmodule

// snp_pss unit testbench

module tb_pss;

  localparam int FE_LATENCY = 10;
  localparam int RUN_AHEAD = 32;
  localparam int DONE_LIMIT = 2000;
  localparam int LOCK_BURST = 3;
  localparam int TRACK_W = 170;
  localparam int COUNT_AT = 28;
  localparam int TIMING_TOLERANCE = 4;
  localparam int CFO_TOLERANCE = 410;
  localparam int LOCK_BEFORE = 300;
  localparam int LOCK_AFTER = 2000;

  // Reference model of snp_pss
  import "DPI-C" function int snp_model_pss_start(input int threshold);
  import "DPI-C" function int snp_model_pss_stop();
  import "DPI-C" function int snp_model_pss_clear();
  import "DPI-C" function int snp_model_pss_burst();
  import "DPI-C" function int snp_model_pss_tap(input int x[4]);
  import "DPI-C" function int snp_model_pss_candidate(
    input  int c,
    output int fields[8]
  );
  import "DPI-C" function int snp_model_pss_best();

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  logic        seq_srst = 1'b0;
  logic        seq_smp_valid = 1'b0;
  logic        fe_pss_valid;
  logic [63:0] fe_pss_data;
  logic        seq_search_run = 1'b0;
  logic        seq_search_burst = 1'b0;
  logic [ 3:0] seq_search_burst_num = 4'd0;
  logic        seq_search_end = 1'b0;
  logic [ 3:0] seq_cand_lock = 4'd0;
  logic [ 7:0] cfg_search_threshold = 8'd48;
  logic [ 3:0] pss_cand_valid;
  logic [83:0] pss_cand_timing;
  logic [ 7:0] pss_cand_root;
  logic [63:0] pss_cand_cfo;
  logic [63:0] pss_cand_metric;
  logic [15:0] pss_cand_gen;
  logic [ 1:0] pss_best;
  logic        pss_period_done;
  logic        pss_idle;

  always #5 clk = !clk;

  // Give the asynchronous reset an edge before the first clock
  initial #1 rst_n = 1'b0;

  snp_pss dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .test_en             (1'b0),
      .seq_srst            (seq_srst),
      .seq_smp_valid       (seq_smp_valid),
      .fe_pss_valid        (fe_pss_valid),
      .fe_pss_data         (fe_pss_data),
      .seq_search_run      (seq_search_run),
      .seq_search_burst    (seq_search_burst),
      .seq_search_burst_num(seq_search_burst_num),
      .seq_search_end      (seq_search_end),
      .seq_cand_lock       (seq_cand_lock),
      .cfg_search_threshold(cfg_search_threshold),
      .pss_cand_valid      (pss_cand_valid),
      .pss_cand_timing     (pss_cand_timing),
      .pss_cand_root       (pss_cand_root),
      .pss_cand_cfo        (pss_cand_cfo),
      .pss_cand_metric     (pss_cand_metric),
      .pss_cand_gen        (pss_cand_gen),
      .pss_best            (pss_best),
      .pss_period_done     (pss_period_done),
      .pss_idle            (pss_idle)
  );

  // Front-end tap, a fixed delay after the accepted sample
  logic [FE_LATENCY-1:0] tap_valid_line = '0;
  logic [63:0] tap_data_line[FE_LATENCY];
  logic [63:0] sample_word = '0;

  always @(posedge clk) begin
    tap_valid_line   <= {tap_valid_line[FE_LATENCY-2:0], seq_smp_valid};
    tap_data_line[0] <= sample_word;
    for (int stage = 1; stage < FE_LATENCY; stage++) tap_data_line[stage] <= tap_data_line[stage-1];
  end

  assign fe_pss_valid = tap_valid_line[FE_LATENCY-1];
  assign fe_pss_data  = tap_data_line[FE_LATENCY-1];

  // Case contents
  string test;
  string case_name;
  string root;
  int samples;
  int lead;
  int period;
  int periods;
  int threshold;
  int gap;
  int with_lock;
  int with_restart;
  logic [63:0] taps[0:65535];
  int expect_root[$];
  int expect_timing[$];
  int expect_cfo[$];
  int expect_low[$];
  int expect_high[$];
  int expect_kept[$];

  `include "tb_watchdog.svh"

  // Field access
  function automatic int cand_timing(int entry);
    return int'(pss_cand_timing[entry*21+:21]);
  endfunction

  function automatic int cand_root(int entry);
    return int'(pss_cand_root[entry*2+:2]);
  endfunction

  function automatic int cand_cfo(int entry);
    return int'($signed(pss_cand_cfo[entry*16+:16]));
  endfunction

  function automatic int cand_metric(int entry);
    return int'(pss_cand_metric[entry*16+:16]);
  endfunction

  function automatic int cand_gen(int entry);
    return int'(pss_cand_gen[entry*4+:4]);
  endfunction

  // Rank of a candidate: seen in two periods first, then the metric
  function automatic int cand_key(int entry);
    int track = int'(dut.u_table.u_select.pss_track[entry]);
    int count = int'(dut.u_table.u_list.track_words[track*TRACK_W+COUNT_AT+:4]);
    return (count >= 2 ? 65536 : 0) + cand_metric(entry);
  endfunction

  // Integer hypothesis of an entry, from inside the table
  function automatic int entry_hyp(int entry);
    logic [2:0] hyp;
    case (entry)
      0: hyp = dut.u_table.u_select.pss_hyp[0];
      1: hyp = dut.u_table.u_select.pss_hyp[1];
      2: hyp = dut.u_table.u_select.pss_hyp[2];
      default: hyp = dut.u_table.u_select.pss_hyp[3];
    endcase
    return int'($signed(hyp));
  endfunction

  task automatic show_table(string label);
    $display("[%0d] tb_pss: %s, best %0d", cycle, label, pss_best);
    for (int entry = 0; entry < 4; entry++) begin
      if (pss_cand_valid[entry])
        $display(
            "  entry %0d: root %0d timing %0d cfo %0d metric %0d gen %0d",
            entry,
            cand_root(
                entry
            ),
            cand_timing(
                entry
            ),
            cand_cfo(
                entry
            ),
            cand_metric(
                entry
            ),
            cand_gen(
                entry
            )
        );
    end
  endtask

  // Load the case made by pss_cases.py
  task automatic load_case(string folder);
    int file;
    int count;
    int fields[6];
    string command;
    command = $sformatf("python3 %s/dv/tb/pss/pss_cases.py %s %s", root, case_name, folder);
    if ($system(command) != 0) begin
      $display("TEST FAILED: %s, case script failed", test);
      $finish;
    end
    file = $fopen({folder, "/case.txt"}, "r");
    if (file == 0 || $fscanf(
            file,
            "%d %d %d %d %d %d %d %d",
            samples,
            lead,
            period,
            periods,
            threshold,
            gap,
            with_lock,
            with_restart
        ) != 8) begin
      $display("TEST FAILED: %s, no case file", test);
      $finish;
    end
    $fclose(file);
    $readmemh({folder, "/taps.hex"}, taps);
    file = $fopen({folder, "/expect.txt"}, "r");
    if (file == 0 || $fscanf(file, "%d", count) != 1) begin
      $display("TEST FAILED: %s, no expectation file", test);
      $finish;
    end
    for (int item = 0; item < count; item++) begin
      if ($fscanf(
              file,
              "%d %d %d %d %d %d",
              fields[0],
              fields[1],
              fields[2],
              fields[3],
              fields[4],
              fields[5]
          ) != 6) begin
        $display("TEST FAILED: %s, short expectation file", test);
        $finish;
      end
      expect_root.push_back(fields[0]);
      expect_timing.push_back(fields[1]);
      expect_cfo.push_back(fields[2]);
      expect_low.push_back(fields[3]);
      expect_high.push_back(fields[4]);
      expect_kept.push_back(fields[5]);
    end
    $fclose(file);
    $display(
        "tb_pss: %s, %0d samples, %0d periods of %0d, threshold %0d, strobe gap %0d, %0d cells",
        test, samples, periods, period, threshold, gap, count);
  endtask

  // Drive the samples, the bursts and the run
  longint last_burst_cycle = 0;
  int done_count = 0;
  int done_latency_max = 0;
  int fifo_high = 0;
  longint corr_cycles = 0;
  longint corr_samples = 0;
  longint search_cycles = 0;
  int queue_high = 0;
  logic drive_done = 1'b0;

  task automatic drive();
    int burst = 0;
    int restart = lead + period + period / 2;
    int x[4];
    for (int index = 0; index < samples; index++) begin
      if (index == lead - RUN_AHEAD) begin
        seq_search_run <= 1'b1;
        void'(snp_model_pss_start(threshold));
      end
      sample_word   <= taps[index];
      seq_smp_valid <= 1'b1;
      if (with_restart != 0 && index == restart) begin
        void'(snp_model_pss_clear());
        void'(snp_model_pss_start(threshold));
        fork
          restart_search();
        join_none
      end
      if (burst < periods && index == lead + burst * period) begin
        seq_search_burst <= 1'b1;
        seq_search_burst_num <= 4'(with_restart != 0 && burst >= 2 ? burst - 2 : burst);
        last_burst_cycle = cycle;
        void'(snp_model_pss_burst());
        burst++;
      end
      for (int part = 0; part < 4; part++) x[part] = int'($signed(taps[index][16*part+:16]));
      if (index >= lead - RUN_AHEAD) void'(snp_model_pss_tap(x));
      if (with_lock != 0 && index == lead + LOCK_BURST * period - LOCK_BEFORE) lock_on();
      if (with_lock != 0 && index == lead + LOCK_BURST * period + LOCK_AFTER) lock_off();
      @(posedge clk);
      seq_smp_valid <= 1'b0;
      seq_search_burst <= 1'b0;
      repeat (gap - 1) @(posedge clk);
    end
    drive_done = 1'b1;
  endtask

  // Reset in mid-search and start again in the first cycle after the reset
  task automatic restart_search();
    if (case_name == "reset") begin
      $display("[%0d] tb_pss: hardware reset in mid-search", cycle);
      seq_search_run <= 1'b0;
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      rst_n = 1'b1;
    end else begin
      $display("[%0d] tb_pss: soft reset in mid-search", cycle);
      seq_srst <= 1'b1;
      seq_search_run <= 1'b0;
      repeat (2) @(posedge clk);
      seq_srst <= 1'b0;
    end
    if (pss_cand_valid != 4'd0 || pss_period_done) fail("table not cleared by the reset");
    seq_search_run <= 1'b1;
    @(posedge clk);
    if (pss_cand_valid != 4'd0) fail("table not empty after the reset");
  endtask

  // Compare the published table with the model's, field by field
  int model_checks = 0;
  bit check_all = 1'b0;

  task automatic compare_model(string label);
    int fields[8];
    int got[8];
    logic [18:0] position;
    string names[8] = '{
        "valid",
        "timing",
        "root",
        "CFO",
        "metric",
        "generation",
        "position",
        "hypothesis"
    };
    for (int entry = 0; entry < 4; entry++) begin
      void'(snp_model_pss_candidate(entry, fields));
      case (entry)
        0: position = dut.u_table.u_select.pss_pos[0];
        1: position = dut.u_table.u_select.pss_pos[1];
        2: position = dut.u_table.u_select.pss_pos[2];
        default: position = dut.u_table.u_select.pss_pos[3];
      endcase
      got[0] = int'(pss_cand_valid[entry]);
      got[1] = cand_timing(entry);
      got[2] = cand_root(entry);
      got[3] = cand_cfo(entry);
      got[4] = cand_metric(entry);
      got[5] = cand_gen(entry);
      got[6] = int'(position);
      got[7] = entry_hyp(entry);
      for (int field = 0; field < 8; field++) begin
        if (field > 0 && fields[0] == 0) break;
        if (!check_all && (field == 3 || field == 4)) continue;
        if (got[field] != fields[field])
          fail($sformatf(
               "%s: entry %0d %s %0d, model %0d",
               label,
               entry,
               names[field],
               got[field],
               fields[field]
               ));
      end
    end
    if (pss_cand_valid != 4'd0 && int'(pss_best) != snp_model_pss_best())
      fail($sformatf("%s: best %0d, model %0d", label, pss_best, snp_model_pss_best()));
    model_checks++;
  endtask

  // Count merges and their latency after the burst
  always @(posedge clk) begin
    if (pss_period_done) begin
      int latency;
      done_count <= done_count + 1;
      latency = int'(cycle - last_burst_cycle);
      if (latency > done_latency_max) done_latency_max <= latency;
      if (seq_cand_lock == 4'd0) compare_model($sformatf("period %0d", done_count));
      show_table($sformatf(
                 "table after period %0d (%0d cycles after the burst)", done_count, latency));
      if (done_count == 0) check_first_merge();
      if (full_before) begin
        full_merges <= full_merges + 1;
        if (merge_replacements > 0) replaced_merges <= replaced_merges + 1;
      end
      full_before <= dut.u_table.pss_fill == 6'd32;
      $display("tb_pss: %0d entries listed, %0d replaced in this merge", dut.u_table.pss_fill,
               merge_replacements);
      merge_replacements <= 0;
    end else if (dut.u_table.pss_replace) begin
      merge_replacements <= merge_replacements + 1;
    end
    if (dut.u_corr.pss_run) corr_cycles <= corr_cycles + 1;
    if (dut.u_corr.pss_dec_pop) corr_samples <= corr_samples + 1;
    if (seq_search_run) search_cycles <= search_cycles + 1;
    if (int'(dut.u_decim.pss_dec_count) > fifo_high) fifo_high <= int'(dut.u_decim.pss_dec_count);
    if (int'(dut.u_decim.queue_count) > queue_high) queue_high <= int'(dut.u_decim.queue_count);
    if (dut.tap_drop || dut.dec_drop) fail("tap queue or decimated-sample FIFO overflow");
  end

  // Merges that find the track list full, and those of them with a replacement
  int full_merges = 0;
  int replaced_merges = 0;
  int merge_replacements = 0;
  bit full_before = 1'b0;
  bit check_full = 1'b0;

  // A cell marked 2 must stay out of the first table
  task automatic check_first_merge();
    for (int item = 0; item < expect_root.size(); item++) begin
      if (expect_kept[item] != 2) continue;
      for (int entry = 0; entry < 4; entry++)
      if (pss_cand_valid[entry] && cand_root(
              entry
          ) == expect_root[item] && cand_timing(
              entry
          ) >= expect_timing[item] - TIMING_TOLERANCE && cand_timing(
              entry
          ) <= expect_timing[item] + TIMING_TOLERANCE)
        fail($sformatf("cell %0d already a candidate after the first period", item));
    end
  endtask

  // Hold every lock across the end of a period and check nothing moves
  logic [83:0] locked_timing;
  logic [63:0] locked_cfo;
  logic [15:0] locked_gen;
  logic [ 3:0] locked_valid;
  logic        locked = 1'b0;

  task automatic lock_on();
    seq_cand_lock <= 4'hF;
    locked_timing = pss_cand_timing;
    locked_cfo = pss_cand_cfo;
    locked_gen = pss_cand_gen;
    locked_valid = pss_cand_valid;
    locked = 1'b1;
    show_table("locks raised");
  endtask

  int replaced = -1;

  task automatic lock_off();
    if (pss_cand_timing !== locked_timing || pss_cand_cfo !== locked_cfo ||
        pss_cand_gen !== locked_gen || pss_cand_valid !== locked_valid)
      fail("table changed under the locks");
    if (done_count < LOCK_BURST) fail("merge has not happened while locked");
    locked = 1'b0;
    seq_cand_lock <= 4'h0;
    fork
      check_release();
    join_none
  endtask

  // Look at the table two cycles after the locks fell, away from the sample driver
  task automatic check_release();
    repeat (2) @(posedge clk);
    show_table("locks released");
    for (int entry = 0; entry < 4; entry++) begin
      if (cand_gen(entry) != int'(locked_gen[entry*4+:4])) begin
        if (replaced >= 0) fail("more than one generation moved");
        replaced = entry;
        if (cand_gen(entry) != int'(locked_gen[entry*4+:4]) + 1)
          fail("generation moved by more than one");
      end
    end
    if (replaced < 0) fail("no replacement after the locks fell");
    else $display("tb_pss: entry %0d replaced after the locks fell", replaced);
  endtask

  always @(posedge clk) begin
    if (locked && (pss_cand_timing !== locked_timing || pss_cand_gen !== locked_gen))
      fail("locked entry changed");
  end

  // Compare the final table with the cells of the stimulus
  task automatic check_table();
    int valid_count = 0;
    for (int entry = 0; entry < 4; entry++) valid_count += pss_cand_valid[entry];
    if (expect_root.size() == 0 && valid_count != 0)
      fail("candidates without a cell above the threshold");

    // Best entry and timing grid
    for (int entry = 0; entry < 4; entry++) begin
      if (!pss_cand_valid[entry]) continue;
      if (cand_timing(entry) % 4 != 3)
        fail($sformatf("entry %0d timing off the 4-sample grid", entry));
      if (cand_key(entry) > cand_key(pss_best) || !pss_cand_valid[pss_best])
        fail($sformatf("best entry %0d, but entry %0d is stronger", pss_best, entry));
    end
    for (int item = 0; item < expect_root.size(); item++) begin
      int found = -1;
      for (int entry = 0; entry < 4; entry++) begin
        if (pss_cand_valid[entry] && cand_root(
                entry
            ) == expect_root[item] && cand_timing(
                entry
            ) >= expect_timing[item] - TIMING_TOLERANCE && cand_timing(
                entry
            ) <= expect_timing[item] + TIMING_TOLERANCE)
          found = entry;
      end
      if (expect_kept[item] == 3) continue;
      if (expect_kept[item] == 0) begin
        if (found >= 0) fail($sformatf("cell %0d should have been replaced", item));
        continue;
      end
      if (found < 0) begin
        fail($sformatf(
             "cell %0d (root %0d, timing %0d) not in the table",
             item,
             expect_root[item],
             expect_timing[item]
             ));
        continue;
      end
      if (entry_hyp(found) < expect_low[item] || entry_hyp(found) > expect_high[item])
        fail($sformatf(
             "cell %0d under hypothesis %0d, expected %0d to %0d",
             item,
             entry_hyp(
                 found
             ),
             expect_low[item],
             expect_high[item]
             ));
      if (cand_cfo(
              found
          ) < expect_cfo[item] - CFO_TOLERANCE || cand_cfo(
              found
          ) > expect_cfo[item] + CFO_TOLERANCE)
        fail($sformatf("cell %0d CFO %0d, expected %0d", item, cand_cfo(found), expect_cfo[item]));
      else
        $display(
            "tb_pss: cell %0d found in entry %0d, timing %0d (%0d), CFO %0d (%0d)",
            item,
            found,
            cand_timing(
                found
            ),
            expect_timing[item],
            cand_cfo(
                found
            ),
            expect_cfo[item]
        );
    end
  endtask

  initial begin
    string folder;
    if (!$value$plusargs("test=%s", test)) test = "hyp_0";
    if (!$value$plusargs("case=%s", case_name)) case_name = test;
    if (!$value$plusargs("root=%s", root)) root = "../../..";
    void'($value$plusargs("max_cycles=%d", max_cycles));
    check_all = $test$plusargs("model_all");
    check_full = $test$plusargs("full");
    folder = $sformatf("case_%s", case_name);
    load_case(folder);
    cfg_search_threshold = 8'(threshold);
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    drive();
    wait (drive_done);
    repeat (DONE_LIMIT) @(posedge clk);
    repeat (20) @(posedge clk);
    show_table("final table");
    check_table();
    compare_model("final table");
    if (done_count != periods - 1 - with_restart)
      fail($sformatf("%0d merges, expected %0d", done_count, periods - 1 - with_restart));
    if (done_latency_max > DONE_LIMIT) fail("period done later than its limit");
    if (check_full) begin
      $display("tb_pss: track list full in %0d merges, with replacements in %0d", full_merges,
               replaced_merges);
      if (full_merges < 2 || replaced_merges != full_merges)
        fail("track list not full with a replacement in every merge");
    end

    seq_search_end <= 1'b1;
    @(posedge clk);
    seq_search_end <= 1'b0;
    seq_search_run <= 1'b0;
    repeat (100) @(posedge clk);
    if (!pss_idle) fail("not idle after the search");

    $display(
        "tb_pss: decimated FIFO high-water %0d, tap queue high-water %0d, period done at most %0d cycles after the burst",
        fifo_high, queue_high, done_latency_max);
    if (corr_samples > 0) begin
      $display(
          "tb_pss: correlator %.2f cycles per decimated sample, %.1f MACs and rotations per busy cycle, busy %.1f %% of the search",
          real'(corr_cycles) / real'(corr_samples), real'(1248 * corr_samples) / real'(corr_cycles),
          100.0 * real'(corr_cycles) / real'(search_cycles));
      // A reset in mid-search cuts one position short
      if (corr_cycles > 32 * corr_samples || corr_cycles < 32 * (corr_samples - with_restart))
        fail("correlator not at 32 cycles per decimated sample");
    end
    $display("tb_pss: %0d tables compared with the model, metric and CFO %s", model_checks,
             check_all ? "included" : "left out");
    if (errors == 0) $display("TEST PASSED: %s", test);
    else $display("TEST FAILED: %s, %0d errors", test, errors);
    $finish;
  end

endmodule

// snp_rs unit testbench

`timescale 1ns / 1ps

module tb_rs;

  localparam int DMRS_LATENCY = 18;
  localparam int DATA_LATENCY = 2;
  localparam int STREAM_TIMEOUT = 2000;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         seq_srst = 1'b0;
  logic [  9:0] cfg_cell_id = '0;
  logic [  8:0] cfg_crb_offset = '0;
  logic         chest_rs_start = 1'b0;
  logic [191:0] chest_rs_desc = '0;
  logic [  3:0] chest_rs_sym = '0;
  logic         chest_rs_second = 1'b0;
  logic         rs_dmrs_valid;
  logic         chest_rs_ready = 1'b0;
  logic [  8:0] rs_dmrs_sc;
  logic [  1:0] rs_dmrs_ref;
  logic         rs_dmrs_kprime;
  logic         rs_dmrs_last;
  logic         eq_rs_start = 1'b0;
  logic [191:0] eq_rs_desc = '0;
  logic [  3:0] eq_rs_sym = '0;
  logic         rs_data_valid;
  logic         eq_rs_ready = 1'b0;
  logic [  8:0] rs_data_sc;
  logic         rs_data_last;
  logic         rs_data_empty;
  logic         rs_idle;

  // 76.8 MHz
  always #6.510 clk = ~clk;

  snp_rs u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .test_en        (1'b0),
      .seq_srst       (seq_srst),
      .cfg_cell_id    (cfg_cell_id),
      .cfg_crb_offset (cfg_crb_offset),
      .chest_rs_start (chest_rs_start),
      .chest_rs_desc  (chest_rs_desc),
      .chest_rs_sym   (chest_rs_sym),
      .chest_rs_second(chest_rs_second),
      .rs_dmrs_valid  (rs_dmrs_valid),
      .chest_rs_ready (chest_rs_ready),
      .rs_dmrs_sc     (rs_dmrs_sc),
      .rs_dmrs_ref    (rs_dmrs_ref),
      .rs_dmrs_kprime (rs_dmrs_kprime),
      .rs_dmrs_last   (rs_dmrs_last),
      .eq_rs_start    (eq_rs_start),
      .eq_rs_desc     (eq_rs_desc),
      .eq_rs_sym      (eq_rs_sym),
      .rs_data_valid  (rs_data_valid),
      .eq_rs_ready    (eq_rs_ready),
      .rs_data_sc     (rs_data_sc),
      .rs_data_last   (rs_data_last),
      .rs_data_empty  (rs_data_empty),
      .rs_idle        (rs_idle)
  );

  // One request and its expected REs
  class rs_request;
    bit [191:0] desc;
    int         sym;
    bit         second;
    int         count;
    int         sc      [$];
    int         ref_bits[$];
    int         kprime  [$];
  endclass

  class rs_batch;
    int        cell_id;
    int        crb_offset;
    rs_request dmrs       [$];
    rs_request data       [$];
  endclass

  rs_batch batches            [$];

  int      seed = 1;
  int      ready_percent = 70;
  string   test = "mixed";
  string   root = ".";

  `include "tb_watchdog.svh"

  // Read the case file
  task automatic load_cases(string path);
    int    file;
    string kind;
    int    words[6];
    rs_batch batch;
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("tb_rs: cannot open %s", path);
      $display("TEST FAILED: %s, no case file", test);
      $finish;
    end
    while ($fscanf(
        file, "%s", kind
    ) == 1) begin
      if (kind == "end") break;
      if (kind == "batch") begin
        batch = new();
        void'($fscanf(file, "%d %d", batch.cell_id, batch.crb_offset));
        batches.push_back(batch);
      end else begin
        rs_request request = new();
        for (int index = 0; index < 6; index++) void'($fscanf(file, "%d", words[index]));
        for (int index = 0; index < 6; index++) request.desc[32*index+:32] = words[index];
        if (kind == "dmrs") begin
          int second;
          void'($fscanf(file, "%d %d %d", request.sym, second, request.count));
          request.second = second[0];
          for (int index = 0; index < request.count; index++) begin
            int sc, bits, kprime;
            void'($fscanf(file, "%d %d %d", sc, bits, kprime));
            request.sc.push_back(sc);
            request.ref_bits.push_back(bits);
            request.kprime.push_back(kprime);
          end
          batch.dmrs.push_back(request);
        end else begin
          void'($fscanf(file, "%d %d", request.sym, request.count));
          for (int index = 0; index < request.count; index++) begin
            int sc;
            void'($fscanf(file, "%d", sc));
            request.sc.push_back(sc);
          end
          batch.data.push_back(request);
        end
      end
    end
    $fclose(file);
  endtask

  // Random back-pressure, changed at the falling edge
  bit stall_dmrs = 1'b0;
  bit stall_data = 1'b0;
  always @(negedge clk) begin
    if ($urandom_range(0, 199) == 0) stall_dmrs = !stall_dmrs;
    if ($urandom_range(0, 199) == 0) stall_data = !stall_data;
    chest_rs_ready <= !stall_dmrs && $urandom_range(0, 99) < ready_percent;
    eq_rs_ready <= !stall_data && $urandom_range(0, 99) < ready_percent;
  end

  // Step to just after the next falling edge, where ready holds the value the next rising edge samples
  task automatic next_cycle();
    @(negedge clk);
    #1;
  endtask

  // Count the resets, so that a channel can drop its request
  int reset_epoch = 0;

  // Check the delay from the start to the first RE of a stream
  function automatic void check_first(string what, bit valid, bit seen, longint start_cycle,
                                      int latency);
    if (valid && !seen && cycle - start_cycle != latency) begin
      fail($sformatf("%s after %0d cycles, expected %0d", what, cycle - start_cycle, latency));
    end
  endfunction

  // Count the cycles without an accepted RE and report a stream that stops
  function automatic bit stream_stopped(string what, int index, int count, ref int waited);
    if (++waited <= STREAM_TIMEOUT) return 1'b0;
    fail($sformatf("%s stream stopped after %0d of %0d REs", what, index, count));
    return 1'b1;
  endfunction

  // Stream one DMRS request and check every RE
  task automatic run_dmrs(rs_request request, string label, bit immediate = 1'b0);
    int     epoch;
    int     index = 0;
    longint start_cycle;
    int     waited = 0;
    bit     seen = 1'b0;
    epoch = reset_epoch;
    if (!immediate) next_cycle();
    chest_rs_start  <= 1'b1;
    chest_rs_desc   <= request.desc;
    chest_rs_sym    <= request.sym[3:0];
    chest_rs_second <= request.second;
    start_cycle = cycle;
    next_cycle();
    chest_rs_start <= 1'b0;
    while (index < request.count) begin
      if (epoch != reset_epoch) return;
      check_first({label, ": first DMRS RE"}, rs_dmrs_valid, seen, start_cycle, DMRS_LATENCY);
      seen = seen || rs_dmrs_valid;
      if (rs_dmrs_valid && chest_rs_ready) begin
        bit last_expected = index == request.count - 1;
        if (rs_dmrs_sc != request.sc[index] || rs_dmrs_ref != request.ref_bits[index] ||
            rs_dmrs_kprime != request.kprime[index][0] || rs_dmrs_last != last_expected) begin
          fail($sformatf(
               "%s: DMRS RE %0d got sc %0d ref %0d k' %0d last %0d, expected %0d %0d %0d %0d",
               label,
               index,
               rs_dmrs_sc,
               rs_dmrs_ref,
               rs_dmrs_kprime,
               rs_dmrs_last,
               request.sc[index],
               request.ref_bits[index],
               request.kprime[index],
               last_expected
               ));
        end
        index++;
        waited = 0;
      end
      if (stream_stopped({label, ": DMRS"}, index, request.count, waited)) return;
      next_cycle();
    end
    if (rs_dmrs_valid) fail($sformatf("%s: DMRS valid after the last RE", label));
  endtask

  // Stream one data request, or expect the empty pulse
  task automatic run_data(rs_request request, string label, bit immediate = 1'b0);
    int     epoch;
    int     index = 0;
    longint start_cycle;
    int     waited = 0;
    bit     seen = 1'b0;
    epoch = reset_epoch;
    if (!immediate) next_cycle();
    eq_rs_start <= 1'b1;
    eq_rs_desc  <= request.desc;
    eq_rs_sym   <= request.sym[3:0];
    start_cycle = cycle;
    next_cycle();
    eq_rs_start <= 1'b0;
    if (request.count == 0) begin
      while (!rs_data_empty) begin
        if (epoch != reset_epoch) return;
        if (rs_data_valid) fail($sformatf("%s: data RE on an empty symbol", label));
        if (++waited > STREAM_TIMEOUT) begin
          fail($sformatf("%s: no empty pulse", label));
          return;
        end
        next_cycle();
      end
      if (cycle - start_cycle != DATA_LATENCY) begin
        fail($sformatf(
             "%s: empty pulse after %0d cycles, expected %0d",
             label,
             cycle - start_cycle,
             DATA_LATENCY
             ));
      end
      next_cycle();
      if (rs_data_empty || rs_data_valid) fail($sformatf("%s: empty pulse too long", label));
      return;
    end
    while (index < request.count) begin
      if (epoch != reset_epoch) return;
      if (rs_data_empty) fail($sformatf("%s: empty pulse on a symbol with data", label));
      check_first({label, ": first data RE"}, rs_data_valid, seen, start_cycle, DATA_LATENCY);
      seen = seen || rs_data_valid;
      if (rs_data_valid && eq_rs_ready) begin
        bit last_expected = index == request.count - 1;
        if (rs_data_sc != request.sc[index] || rs_data_last != last_expected) begin
          fail($sformatf(
               "%s: data RE %0d got sc %0d last %0d, expected %0d %0d",
               label,
               index,
               rs_data_sc,
               rs_data_last,
               request.sc[index],
               last_expected
               ));
        end
        index++;
        waited = 0;
      end
      if (stream_stopped({label, ": data"}, index, request.count, waited)) return;
      next_cycle();
    end
    if (rs_data_valid) fail($sformatf("%s: data valid after the last RE", label));
  endtask

  // Traffic on both channels at once
  int dmrs_done = 0;
  int data_done = 0;

  task automatic run_batch(rs_batch batch, int number);
    cfg_cell_id    = batch.cell_id[9:0];
    cfg_crb_offset = batch.crb_offset[8:0];
    fork
      foreach (batch.dmrs[index]) begin
        repeat ($urandom_range(0, 3)) next_cycle();
        run_dmrs(batch.dmrs[index], $sformatf("batch %0d dmrs %0d", number, index));
        dmrs_done++;
      end
      foreach (batch.data[index]) begin
        repeat ($urandom_range(0, 3)) next_cycle();
        run_data(batch.data[index], $sformatf("batch %0d data %0d", number, index));
        data_done++;
      end
    join
  endtask

  // Start both channels, reset in mid-stream, then start again in the first cycle after
  task automatic run_reset_batch(rs_batch batch, int number);
    cfg_cell_id    = batch.cell_id[9:0];
    cfg_crb_offset = batch.crb_offset[8:0];
    for (
        int pair = 0; pair + 1 < batch.dmrs.size() && pair + 1 < batch.data.size(); pair += 2
    ) begin
      bit hardware = pair % 4 == 2;
      int delay = $urandom_range(DMRS_LATENCY + 2, DMRS_LATENCY + 40);
      fork
        run_dmrs(batch.dmrs[pair], $sformatf("batch %0d dmrs %0d (reset)", number, pair));
        run_data(batch.data[pair], $sformatf("batch %0d data %0d (reset)", number, pair));
        begin
          repeat (delay) next_cycle();
          reset_epoch++;
          if (hardware) rst_n <= 1'b0;
          else seq_srst <= 1'b1;
          repeat (2) begin
            next_cycle();
            if (rs_dmrs_valid || rs_data_valid || rs_data_empty) fail("output during reset");
          end
          rst_n <= 1'b1;
          seq_srst <= 1'b0;
        end
      join
      $display("[%0d] tb_rs: batch %0d, %s reset in mid-stream", cycle, number,
               hardware ? "hardware" : "soft");
      if (rs_dmrs_valid || rs_data_valid) fail("output after reset");
      if (!rs_idle) fail("not idle after reset");

      // Both starts land in the first cycle after the reset
      fork
        run_dmrs(batch.dmrs[pair+1], $sformatf("batch %0d dmrs %0d (after reset)", number, pair + 1
                 ), 1'b1);
        run_data(batch.data[pair+1], $sformatf("batch %0d data %0d (after reset)", number, pair + 1
                 ), 1'b1);
      join
      dmrs_done++;
      data_done++;
    end
  endtask

  // Main sequence
  initial begin
    string case_path;
    string command;
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("root=%s", root));
    void'($value$plusargs("ready=%d", ready_percent));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    case_path = $sformatf("rs_%s.txt", test);
    command =
        $sformatf("python3 %s/dv/tb/rs/rs_cases.py %s %s --seed %0d", root, test, case_path, seed);
    $display("tb_rs: %s", command);
    if ($system(command) != 0) begin
      $display("tb_rs: case generation failed");
      $display("TEST FAILED: %s, no cases", test);
      $finish;
    end
    load_cases(case_path);
    $display("tb_rs: test %s, %0d batches, ready %0d %%", test, batches.size(), ready_percent);

    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    repeat (2) @(negedge clk);
    if (!rs_idle) fail("not idle after reset");

    foreach (batches[number]) begin
      if (test == "reset") run_reset_batch(batches[number], number);
      else run_batch(batches[number], number);
      $display(
          "[%0d] tb_rs: batch %0d done, cell %0d, offset %0d RB, %0d DMRS and %0d data requests so far, %0d errors",
          cycle, number, batches[number].cell_id, batches[number].crb_offset, dmrs_done, data_done,
          errors);
    end

    repeat (4) @(negedge clk);
    if (!rs_idle) fail("not idle at the end");
    if (dmrs_done == 0 || (data_done == 0 && test != "gold")) fail("no traffic ran");
    if (errors == 0)
      $display("TEST PASSED: %s, %0d DMRS and %0d data requests", test, dmrs_done, data_done);
    else $display("TEST FAILED: %s, %0d errors", test, errors);
    $finish;
  end

endmodule

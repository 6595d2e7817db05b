// Top-level testbench

`timescale 1ns / 1ps

module tb_top;

  import tb_top_pkg::*;

  `include "snp_defs.vh"
  `include "snp_regs.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic irq;

  longint max_cycles = 0;
  int seed = 1;
  string test;
  string root;
  string stim_prefix;
  string stim_path;
  bit in_reset = 1'b1;
  longint reset_edge = 0;
  bit setup_applied = 1'b0;

  // 76.8 MHz
  always #6.510 clk = ~clk;

  tb_trx_if trx_bus (.clk(clk));
  tb_apb_if apb_bus (.clk(clk));
  tb_axis_if axis_bus (.clk(clk));

  snp_top u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_en    (1'b0),
      .trx_strobe (trx_bus.strobe),
      .trx_a0_i   (trx_bus.a0_i),
      .trx_a0_q   (trx_bus.a0_q),
      .trx_a1_i   (trx_bus.a1_i),
      .trx_a1_q   (trx_bus.a1_q),
      .trx_gain   (trx_bus.gain),
      .apb_psel   (apb_bus.psel),
      .apb_penable(apb_bus.penable),
      .apb_pwrite (apb_bus.pwrite),
      .apb_paddr  (apb_bus.paddr),
      .apb_pwdata (apb_bus.pwdata),
      .apb_pstrb  (apb_bus.pstrb),
      .apb_pprot  (apb_bus.pprot),
      .apb_prdata (apb_bus.prdata),
      .apb_pready (apb_bus.pready),
      .apb_pslverr(apb_bus.pslverr),
      .axis_tvalid(axis_bus.tvalid),
      .axis_tready(axis_bus.tready),
      .axis_tdata (axis_bus.tdata),
      .axis_tkeep (axis_bus.tkeep),
      .axis_tid   (axis_bus.tid),
      .axis_tuser (axis_bus.tuser),
      .axis_tlast (axis_bus.tlast),
      .irq        (irq)
  );

  trx_bfm           trx;
  apb_driver        apb;
  axis_sink         sink;
  scoreboard        board;

  // Job list of the current case
  bit        [31:0] job_words          [$][6];
  int               rejections = 0;
  int               late_pushes = 0;
  int               sinr_wanted        [$][3];
  longint           origin = 0;
  bit               track_done = 1;
  int               early_done = 0;
  int               early_rejected = 0;
  int               track_slots;
  string            track_log;
  int               timing = 0;

  // Tracking records and the drift-rate limit
  bit               track_records = 0;
  int               track_record_count = 0;
  int               sco_target = 0;
  int               sco_limit = -1;
  int               sco_limit_from = 0;
  int               sco_checked = 0;
  longint           sco_worst = 0;
  int               sco_worst_slot = -1;
  int               sco_resume = -1;
  int               sco_resume_wanted = 0;
  int               sco_resume_updates = 0;

  `include "tb_top_window.svh"

  // Cycle count, progress and watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle % 100000 == 0)
      note($sformatf(
           "progress: %0d samples, %0d beats accepted, %0d matched the model",
           trx.captured,
           sink.accepted,
           board.model_matched
           ));
    if (max_cycles > 0 && cycle >= max_cycles) begin
      $display("[%0d] ERROR: watchdog, %0d cycles without finishing", cycle, cycle);
      $display("TEST FAILED: %s, watchdog", test);
      $finish;
    end
  end

  // Register writes and reads of a power schedule, as address=value items in hex
  task automatic power_writes(string list);
    string        item;
    bit    [11:0] address;
    bit    [31:0] value;
    bit           error;
    item = "";
    for (int index = 0; index <= list.len(); index++) begin
      if (index < list.len() && list[index] != ",") begin
        item = {item, list.substr(index, index)};
        continue;
      end
      if ($sscanf(item, "%h=%h", address, value) != 2) begin
        fail($sformatf("power: bad +power_writes item '%s'", item));
        $display("TEST FAILED: %s, power schedule", test);
        $finish;
      end
      item = "";
      apb.write(address, value, error);
      // Stop at once, because the schedule means nothing without this register
      if (error) begin
        fail($sformatf("power: write %03h = %08h returned pslverr", address, value));
        $display("TEST FAILED: %s, power schedule", test);
        $finish;
      end
      note($sformatf("power: write %03h = %08h", address, value));
    end
  endtask

  task automatic power_reads(string list, string when);
    string        item;
    bit    [11:0] address;
    bit    [31:0] value;
    bit           error;
    item = "";
    for (int index = 0; index <= list.len(); index++) begin
      if (index < list.len() && list[index] != ",") begin
        item = {item, list.substr(index, index)};
        continue;
      end
      void'($sscanf(item, "%h", address));
      item = "";
      apb.read(address, value, error);
      if (error) begin
        fail($sformatf("power: read %03h returned pslverr", address));
        $display("TEST FAILED: %s, power schedule", test);
        $finish;
      end
      note($sformatf("power: read %03h = %0d %s the window", address, value, when));
    end
  endtask

  // Activity dump window for power analysis
  initial begin : power_window
    string   dump_path;
    string   writes;
    string   reads;
    longint  dump_start;
    longint  dump_cycles;
    realtime dump_begin;
    // Apply the writes of the schedule also without a dump, for its test
    if ($value$plusargs("power_writes=%s", writes)) begin
      wait (setup_applied);
      power_writes(writes);
    end
    if ($value$plusargs("power_dump=%s", dump_path)) begin
      if (!$value$plusargs("power_start=%d", dump_start)) dump_start = 0;
      if (!$value$plusargs("power_cycles=%d", dump_cycles)) dump_cycles = 76800;
      if (!$value$plusargs("power_reads=%s", reads)) reads = "";

      // Read the counters well ahead of the window, so that the access has settled
      if (reads != "") begin
        do @(posedge clk); while (trx == null || trx.captured < dump_start - 200);
        power_reads(reads, "before");
      end
      do @(posedge clk); while (trx == null || trx.captured < dump_start);
      dump_begin = $realtime;
      $dumpfile(dump_path);
      $dumpvars(0, u_dut);
      note($sformatf(
           "power: window opens at sample %0d, %0.3f ns, %0d beats accepted",
           trx.captured,
           dump_begin,
           sink.accepted
           ));
      repeat (dump_cycles) @(posedge clk);
      note($sformatf(
           "power: window closes after %0d cycles, %0.3f ns to %0.3f ns, sample %0d, %0d beats accepted, %0d errors",
           dump_cycles,
           dump_begin,
           $realtime,
           trx.captured,
           sink.accepted,
           errors
           ));

      // Read the counters and end the run, because the SAIF writer closes its file only at the end
      if (reads != "") begin
        power_reads(reads, "after");
        note($sformatf("power: run ends at %0.3f ns", $realtime));
      end
      $finish;
    end
  end

  // Outputs idle while the block is in reset
  always @(posedge clk) begin
    if (in_reset) begin
      if (axis_bus.tvalid !== 1'b0 || apb_bus.pready !== 1'b0 || apb_bus.pslverr !== 1'b0
          || irq !== 1'b0
          || trx_bus.gain !== 5'd0)
        fail($sformatf(
             "output not idle in reset: tvalid %b pready %b pslverr %b irq %b gain %0d",
             axis_bus.tvalid,
             apb_bus.pready,
             apb_bus.pslverr,
             irq,
             trx_bus.gain
             ));
    end
  end

  // Hardware reset, released on an edge; the block runs from the second edge after
  task automatic hardware_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    in_reset = 1'b1;
    if (trx != null && trx.use_model) model_ok(snp_model_top_reset(), "top_reset");
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    reset_edge = cycle;
    @(posedge clk);
    @(posedge clk);
    in_reset = 1'b0;
  endtask

  // Generate a stimulus case into the run folder; +stim_set takes overrides separated by ';'
  function automatic bit generate_case(string case_path, string settings, string prefix = "");
    string command;
    string setting;
    int    status;
    if (prefix == "") prefix = stim_prefix;
    command = $sformatf("PYTHONPATH=%s python3 -m dv.stim.gen %s/%s --out %s", root, root,
                        case_path, prefix);
    if ($value$plusargs("stim_seed=%d", status))
      command = $sformatf("%s --seed %0d", command, status);
    setting = "";
    for (int index = 0; index <= settings.len(); index++) begin
      if (index == settings.len() || settings[index] == ";") begin
        if (setting.len() > 0) command = $sformatf("%s --set '%s'", command, setting);
        setting = "";
      end else begin
        setting = {setting, settings.substr(index, index)};
      end
    end
    note($sformatf("stim: %s", command));
    status = $system(command);
    if (status != 0) begin
      fail($sformatf("stimulus generator exited with %0d", status));
      return 0;
    end
    return 1;
  endfunction

  // Push a job once the sample counter reaches a count
  task automatic push_later(longint count, bit [31:0] words[6]);
    bit error;
    while (trx.captured < count) @(posedge clk);
    note($sformatf("setup: late push of job %0d at sample %0d", words[0][7:4], trx.captured));
    apb.push(words, error);
    if (error) fail($sformatf("late push of job %0d returned pslverr", words[0][7:4]));
    late_pushes--;
  endtask

  // Write a register once the sample counter reaches a count
  task automatic write_later(longint count, bit [11:0] address, bit [31:0] value);
    while (trx.captured < count) @(posedge clk);
    note($sformatf("setup: timed write %03h = %08h at sample %0d", address, value, trx.captured));
    apb.write_ok(address, value);
    late_pushes--;
  endtask

  function automatic realtime abs_time(realtime value);
    return value < 0 ? -value : value;
  endfunction

  // Write that completes a number of edges after the strobe of one sample, at nominal strobes
  task automatic write_at_edge(longint count, bit [11:0] address, bit [31:0] value, int edges);
    realtime setup_time;
    realtime target;
    bit      error;
    while (trx.captured < count) @(posedge clk);
    #1;
    target = trx.capture_time[count-1] + (10 + edges) * clock_period;
    setup_time = target - 3 * clock_period;
    while ($realtime < setup_time - 1.0) @(posedge clk);
    apb.write(address, value, error, 4'hF, 1'b1);
    if (error)
      fail($sformatf("write %03h at the commit of sample %0d returned pslverr", address, count));
    if (abs_time(
            trx.capture_time[count] - (target - edges * clock_period)
        ) > 1.0 || abs_time(
            apb.last_end - target
        ) > 1.0)
      fail($sformatf(
           "write %03h missed its edge: strobe at %0t, write ended at %0t",
           address,
           trx.capture_time[count],
           apb.last_end
           ));
    else
      note($sformatf(
           "setup: write %03h = %08h ended %0d edges after the strobe of sample %0d",
           address,
           value,
           edges,
           count
           ));
    late_pushes--;
  endtask

  // Register writes and pushes from the .setup file
  task automatic apply_setup(string path, bit push_jobs = 1, bit [15:0] tag_mask = 16'hFFFF);
    int           handle;
    int           read;
    string        kind;
    bit    [31:0] address;
    bit    [31:0] value;
    bit    [31:0] words   [6];
    bit    [63:0] count;
    int           edges;
    bit           error;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      fail($sformatf("cannot open setup file %s", path));
      return;
    end
    job_words.delete();
    sinr_wanted.delete();
    rejections = 0;
    rejected_tag = '{default: 1'b0};
    while (!$feof(
        handle
    )) begin
      read = $fscanf(handle, "%s", kind);
      if (read != 1) break;
      if (kind == "W") begin
        read = $fscanf(handle, "%h %h\n", address, value);
        if (address[11:0] == SNP_REG_ORIGIN_LO) origin[31:0] = value;
        if (address[11:0] == SNP_REG_ORIGIN_HI) origin[63:32] = value;
        if (address[11:0] == SNP_REG_TIMING) timing = int'(signed'(value[15:0]));
        if (address[11:0] == SNP_REG_AGC_LIMITS)
          trx.latency = int'(value[SNP_AGC_LATENCY_LSB+:SNP_AGC_LATENCY_W]);
        if (push_jobs) apb.write_ok(address[11:0], value);
      end else if (kind == "T") begin
        read = $fscanf(handle, "%h %h %h\n", count, address, value);
        if (push_jobs) begin
          late_pushes++;
          fork
            automatic longint    at = longint'(count);
            automatic bit [11:0] where = address[11:0];
            automatic bit [31:0] data = value;
            write_later(at, where, data);
          join_none
        end
      end else if (kind == "C") begin
        read = $fscanf(handle, "%h %h %h %h\n", count, address, value, edges);
        if (push_jobs) begin
          late_pushes++;
          fork
            automatic longint        at = longint'(count);
            automatic bit     [11:0] where = address[11:0];
            automatic bit     [31:0] data = value;
            automatic int            offset = edges;
            write_at_edge(at, where, data, offset);
          join_none
        end
      end else if (kind == "X") begin
        read = $fscanf(handle, "%h %h\n", address, value);
        if (tag_mask[address[3:0]]) begin
          rejections++;
          rejected_tag[address[3:0]] = 1'b1;
        end
      end else if (kind == "S") begin
        read = $fscanf(handle, "%h %h %d\n", address, value, edges);
        sinr_wanted.push_back('{int'(address), int'(value), edges});
      end else if (kind == "M") begin
        read = $fscanf(
            handle,
            "%h %h %h %h %h %h\n",
            words[0],
            words[1],
            words[2],
            words[3],
            words[4],
            words[5]
        );
        if (!push_jobs || !tag_mask[words[0][SNP_D0_TAG_LSB+:SNP_D0_TAG_W]]) continue;

        // Push a descriptor that the checks must refuse
        apb.push(words, error);
        apb.read_ok(SNP_REG_STATUS, value);
        note($sformatf(
             "setup: malformed push of job %0d, pslverr %0d STATUS %08h",
             words[0][SNP_D0_TAG_LSB+:SNP_D0_TAG_W],
             error,
             value
             ));
        if (!error || !value[SNP_ST_PUSH_MALFORMED_BIT])
          fail($sformatf(
               "push of job %0d was not refused as malformed", words[0][SNP_D0_TAG_LSB+:SNP_D0_TAG_W]
               ));
      end else if (kind == "P" || kind == "L") begin
        count = 0;
        if (kind == "L") read = $fscanf(handle, "%h", count);
        read = $fscanf(
            handle,
            "%h %h %h %h %h %h\n",
            words[0],
            words[1],
            words[2],
            words[3],
            words[4],
            words[5]
        );
        if (!tag_mask[words[0][SNP_D0_TAG_LSB+:SNP_D0_TAG_W]]) continue;
        job_words.push_back(words);
        board.take_job(words[0], words[4]);
        if (push_jobs && kind == "P") begin
          apb.push(words, error);
          if (error) fail($sformatf("push of job %0d returned pslverr", words[0][7:4]));
        end else if (push_jobs) begin
          late_pushes++;
          fork
            automatic longint    at = longint'(count);
            automatic bit [31:0] job[6] = words;
            push_later(at, job);
          join_none
        end
      end
    end
    $fclose(handle);
    note($sformatf("setup: %0d jobs from %s, %0d to be rejected", job_words.size(), path, rejections
         ));
    setup_applied = 1'b1;
  endtask

  // Read event records until the FIFO is empty and compare them with the model
  task automatic drain_events(output int done, output int rejected);
    bit [31:0] record;
    int        expected;
    int        code;
    done = 0;
    rejected = 0;
    for (int reads = 0; reads <= SNP_EVENT_DEPTH; reads++) begin
      apb.read_ok(SNP_REG_EVENT, record);
      if (!record[SNP_EV_VALID_BIT]) break;
      if (reads == SNP_EVENT_DEPTH) fail("EVENT still valid after draining the FIFO depth");
      note($sformatf("event: tag %0d code %0d", record[3:0], record[27:24]));
      event_codes_seen[record[27:24]] = 1'b1;
      if (record[27:24] <= SNP_EV_DONE_FLAGGED) done++;
      else rejected++;
      if (trx.use_model) begin
        code = snp_model_top_next_event(expected);
        if (code != SNP_MODEL_OK)
          fail($sformatf("model has no event for record %08h (%0d)", record, code));
        else if (record != 32'(expected))
          fail($sformatf("event %08h, model %08h", record, expected));
      end
    end
    if (trx.use_model && snp_model_top_next_event(expected) == SNP_MODEL_OK)
      fail($sformatf("model holds event %08h that the block never wrote", expected));
  endtask

  // Configure the sink and the strobe from plusargs
  function automatic void apply_modes();
    string text;
    int    value;
    int    low;
    int    high;
    if ($value$plusargs("strobe=%s", text)) begin
      if (text == "jitter") trx.mode = trx_bfm::JITTER;
      else if (text == "violate") trx.mode = trx_bfm::VIOLATE;
      else if (text == "fixed") trx.mode = trx_bfm::FIXED;
    end
    if ($value$plusargs("strobe_gap=%d", value)) trx.fixed_gap = value;
    if ($value$plusargs("strobe_range=%s", text)) begin
      if ($sscanf(text, "%d,%d", low, high) != 2 || low < 1 || high < low)
        fail($sformatf("strobe: +strobe_range=%s is not two gaps in order", text));
      else if (trx.mode != trx_bfm::JITTER) fail("strobe: +strobe_range needs +strobe=jitter");
      else begin
        trx.jitter_min = low;
        trx.jitter_max = high;
        note($sformatf("strobe: gaps of %0d to %0d cycles at random", low, high));
      end
    end
    if ($value$plusargs("ready=%s", text)) begin
      if (text == "random") sink.mode = axis_sink::RANDOM;
      else if (text == "quarter") sink.mode = axis_sink::ONE_IN_FOUR;
      else if (text == "hold") sink.mode = axis_sink::LONG_HOLD;
    end
    if ($value$plusargs("ready_percent=%d", value)) begin
      if (sink.mode != axis_sink::RANDOM || value < 1 || value > 100)
        fail($sformatf("sink: +ready_percent=%0d needs +ready=random and 1 to 100", value));
      else begin
        sink.ready_percent = value;
        note($sformatf("sink: TREADY high in %0d %% of cycles at random", value));
      end
    end
    if ($value$plusargs("latency_check=%d", value)) board.check_latency = value != 0;
    if ($value$plusargs("latency_from_dmrs=%d", value)) board.latency_from_dmrs = value != 0;
    if ($value$plusargs("latency_tags=%h", value))
      for (int tag = 0; tag < 16; tag++) board.latency_tags[tag] = value[tag];
    if ($value$plusargs("model_only=%d", value)) board.model_only = value != 0;
    if ($value$plusargs("check_order=%d", value)) board.check_order = value != 0;
    if ($value$plusargs("gain_latency=%d", value)) trx.latency = value;
  endfunction

  // Hold TREADY low until the counter reaches a sample, then use the chosen mode
  task automatic hold_sink(longint release_at);
    int mode;
    mode = sink.mode;
    sink.mode = axis_sink::HOLD;
    note($sformatf("sink: TREADY held low until sample %0d", release_at));
    while (trx.captured < release_at) @(posedge clk);
    sink.mode = mode;
    note("sink: hold released");
  endtask

  // Start the bus models on a fresh reset
  task automatic start_models();
    fork
      trx.run();
      sink.run();
      forever begin
        @(posedge clk);
        board.poll();
      end
    join_none
  endtask

  // Wait until every expected beat has arrived and matched, or the limit passes
  task automatic wait_beats(longint limit);
    longint start;
    start = cycle;
    while (cycle - start < limit) begin
      @(posedge clk);
      if (board.expected_left() == 0 && board.waiting_left() == 0 && !axis_bus.tvalid
          && late_pushes == 0)
        break;
    end
    repeat (200) @(posedge clk);
    board.poll();
  endtask

  // Every gain change must land on the first sample of a symbol
  function automatic void check_landings();
    longint position;
    longint slot;
    bit     found;
    string  window;
    int     wanted_slot;
    int     first_symbol;
    int     last_symbol;
    int     within_window;
    if (!$value$plusargs(
            "landing_window=%s", window
        ) || $sscanf(
            window, "%d,%d,%d", wanted_slot, first_symbol, last_symbol
        ) != 3)
      wanted_slot = -1;
    within_window = 0;
    foreach (trx.landings[index]) begin
      position = longint'(trx.landings[index]) - origin - longint'(timing);
      slot = position / longint'(SNP_SLOT_SAMPLES);
      position = position % longint'(SNP_SLOT_SAMPLES);
      if (position < 0) begin
        position += longint'(SNP_SLOT_SAMPLES);
        slot--;
      end
      found = 0;
      for (int symbol = 0; symbol < SNP_SYMBOLS; symbol++) begin
        if (position != longint'(symbol_offset(symbol))) continue;
        found = 1;
        note($sformatf(
             "trx: gain %0d lands on sample %0d, slot %0d symbol %0d",
             trx.sampled_gain[trx.landings[index]-trx.latency],
             trx.landings[index],
             slot,
             symbol
             ));
        if (slot == longint'(wanted_slot) && symbol >= first_symbol && symbol <= last_symbol)
          within_window++;
      end
      if (!found)
        fail($sformatf(
             "gain change lands on sample %0d, %0d into the slot", trx.landings[index], position));
    end
    if (wanted_slot >= 0 && within_window == 0)
      fail($sformatf(
           "no gain change lands in slot %0d between symbols %0d and %0d",
           wanted_slot,
           first_symbol,
           last_symbol
           ));
    note($sformatf(
         "trx: %0d gain changes, %0d gain words checked against the model",
         trx.landings.size(),
         trx.gain_checks
         ));
  endfunction

  // Boundaries and window advances that the model applied, from +expect_slots=b:A,b:A,...
  function automatic void check_slots();
    string  list;
    string  item;
    int     relative;
    int     advance;
    longint window;
    int     code;
    if (!$value$plusargs("expect_slots=%s", list)) return;
    item = "";
    for (int index = 0; index <= list.len(); index++) begin
      if (index < list.len() && list[index] != ",") begin
        item = {item, list.substr(index, index)};
        continue;
      end
      if ($sscanf(item, "%d:%d", relative, advance) != 2) begin
        fail($sformatf("bad +expect_slots item '%s'", item));
        return;
      end
      item = "";
      code = snp_model_top_window(origin + longint'(relative), 0, window);
      if (code != SNP_MODEL_OK)
        fail($sformatf("model has no boundary at %0d after the origin (%0d)", relative, code));
      else if (window != origin + longint'(relative + symbol_cp(0) - advance))
        fail($sformatf(
             "model window of symbol 0 at %0d after the origin, expected A %0d from the boundary at %0d",
             window - origin,
             advance,
             relative
             ));
      else note($sformatf("slot: boundary %0d after the origin, A %0d", relative, advance));
    end
  endfunction

  // Gate activity against the minimum counts the test asks for
  function automatic void check_gating();
    int wakes;
    int sleeps;
    int alone;
    int rises;
    for (int unit = 0; unit < 8; unit++)
    note($sformatf(
         "gate: %-5s closed %0d cycles, woken %0d times",
         gate_names[unit],
         gate_closed[unit],
         gate_wakes[unit]
         ));
    note($sformatf(
         "gate: buffer slept %0d times, FFT held a request %0d cycles, %0d of them alone and %0d with fft_idle high, gating set %0d times with a request in the FFT, cleared %0d times with one",
         buf_sleeps,
         fft_held_cycles,
         fft_alone_cycles,
         fft_idle_held_cycles,
         gating_rises_busy,
         gating_falls_busy
         ));
    note($sformatf("gate: snp_rs idle with a stream open for %0d cycles", rs_idle_open_cycles));

    // The datapath units must have been closed and woken again
    if ($value$plusargs("gate_wakes=%d", wakes))
      for (int unit = 1; unit < 7; unit++)
      if (gate_closed[unit] == 0 || gate_wakes[unit] < longint'(wakes))
        fail($sformatf(
             "gate %s closed %0d cycles and woken %0d times, expected at least %0d wakes",
             gate_names[unit],
             gate_closed[unit],
             gate_wakes[unit],
             wakes
             ));
    if ($value$plusargs("buf_sleeps=%d", sleeps) && buf_sleeps < longint'(sleeps))
      fail($sformatf("input buffer slept %0d times, expected at least %0d", buf_sleeps, sleeps));
    if ($value$plusargs("gate_alone=%d", alone) && fft_alone_cycles < longint'(alone))
      fail($sformatf(
           "FFT alone with a request for %0d cycles, expected at least %0d", fft_alone_cycles, alone
           ));
    if ($value$plusargs("gate_rise_busy=%d", rises) && gating_rises_busy < longint'(rises))
      fail($sformatf(
           "gating set %0d times with a request in the FFT, expected at least %0d",
           gating_rises_busy,
           rises
           ));
    if ($value$plusargs("gate_fall_busy=%d", rises) && gating_falls_busy < longint'(rises))
      fail($sformatf(
           "gating cleared %0d times with a request in the FFT, expected at least %0d",
           gating_falls_busy,
           rises
           ));
  endfunction

  // Beats, model leftovers and events at the end of a data case
  task automatic finish_case(int expect_status);
    int        done;
    int        rejected;
    int        wanted;
    bit [31:0] status;
    board.report();

    // Report the backpressure behind the latency figures
    if (board.check_latency && sink.accepted > 0)
      note($sformatf(
           "sink: %0d beats accepted, %0d cycles stalled with TVALID high (%0.1f %%)",
           sink.accepted,
           sink.stalled_cycles,
           100.0 * real'(sink.stalled_cycles) / real'(sink.accepted + sink.stalled_cycles)
           ));
    if (board.expected_left() != 0)
      fail($sformatf("%0d expected beats never arrived", board.expected_left()));
    for (int tag = 0; tag < 16; tag++)
      if (board.expected[tag].size() > 0)
        note($sformatf(
             "job %0d: %0d beats missing from %s on",
             tag,
             board.expected[tag].size(),
             tuser_text(
                 board.expected[tag][0].tuser
             )
             ));
    if (board.waiting_left() != 0)
      fail($sformatf("%0d beats never matched a model beat", board.waiting_left()));
    for (int tag = 0; tag < 16; tag++) begin
      if (trx.use_model && snp_model_top_beats_ready(tag) > 0)
        fail($sformatf(
             "model holds %0d beats of job %0d that never came out",
             snp_model_top_beats_ready(
                 tag
             ),
             tag
             ));
    end
    // Samples that snp_fe did not take, none of them read by a window or a search
    if (fe_untaken > 0)
      note($sformatf(
           "fe: %0d samples not taken (%0d in drains, longest run %0d, %0d asleep, %0d waking), %0d of them offered with seq_smp_valid and the snp_fe gate closed",
           fe_untaken,
           fe_untaken_drain,
           fe_drain_run_max,
           fe_untaken_asleep,
           fe_untaken_waking,
           fe_valid_gated
           ));
    if (fe_valid_gated > 0)
      fail($sformatf(
           "fe: seq_smp_valid offered %0d samples with the snp_fe gate closed", fe_valid_gated));
    if (fe_pending_drains > 0)
      note($sformatf("fe: %0d drains began with a gain change pending", fe_pending_drains));
    if ($value$plusargs("fe_pending_drains=%d", wanted) && fe_pending_drains < wanted)
      fail($sformatf(
           "fe: %0d drains began with a gain change pending, the scene must give at least %0d",
           fe_pending_drains,
           wanted
           ));
    if ($value$plusargs("fe_waking_samples=%d", wanted) && fe_untaken_waking < wanted)
      fail($sformatf(
           "fe: %0d samples untaken while waking, the scene must give at least %0d",
           fe_untaken_waking,
           wanted
           ));
    if (trx.use_model && snp_model_top_untaken_reads() != 0)
      fail($sformatf(
           "fe: windows and search taps read %0d samples that snp_fe did not take",
           snp_model_top_untaken_reads()
           ));
    drain_events(done, rejected);
    done += early_done;
    rejected += early_rejected;
    if (done != job_words.size() - rejections || rejected != rejections)
      fail($sformatf(
           "%0d jobs finished and %0d rejected, expected %0d and %0d",
           done,
           rejected,
           job_words.size() - rejections,
           rejections
           ));
    apb.read_ok(SNP_REG_STATUS, status);
    if (status != 32'(expect_status))
      fail($sformatf("STATUS %08h, expected %08h", status, expect_status));
    // The model sees accepted strobes only, so it never sets STROBE_GAP
    if (trx.use_model && 32'(snp_model_top_status()) != (status & ~(32'd1 << SNP_ST_STROBE_GAP_BIT)))
      fail($sformatf("STATUS %08h, model %08h", status, snp_model_top_status()));
  endtask

  // Mean SINR field of each layer against the closed-form MMSE value of the stimulus. Each
  // job is reported, and the limit applies to every layer over all jobs of the case, because
  // the noise estimate of a small allocation varies from slot to slot.
  task automatic check_sinr(int tolerance);
    real    want    [16][2];
    real    ratio   [2];
    longint beats   [2];
    real    mean_db;
    if (sinr_wanted.size() == 0) fail("sinr: the stimulus gives no closed-form value");
    foreach (sinr_wanted[index])
      want[sinr_wanted[index][0]][sinr_wanted[index][1]] = 10.0 ** (sinr_wanted[index][2] / 1000.0);
    ratio = '{0.0, 0.0};
    beats = '{0, 0};
    for (int tag = 0; tag < 16; tag++) begin
      for (int layer = 0; layer < 2; layer++) begin
        if (want[tag][layer] == 0.0) continue;
        if (board.sinr_count[tag][layer] == 0) begin
          fail($sformatf("sinr: job %0d layer %0d has no equalized symbol", tag, layer));
          continue;
        end
        ratio[layer] += want[tag][layer] * board.sinr_inverse_sum[tag][layer];
        beats[layer] += board.sinr_count[tag][layer];
        note($sformatf(
             "sinr: job %0d layer %0d field %0.2f dB (harmonic mean of %0d beats), closed form %0.2f dB",
             tag,
             layer,
             -10.0 * $log10(board.sinr_inverse_sum[tag][layer] / board.sinr_count[tag][layer]),
             board.sinr_count[tag][layer],
             10.0 * $log10(want[tag][layer])
             ));
      end
    end

    // Check each layer over all jobs
    for (int layer = 0; layer < 2; layer++) begin
      if (beats[layer] == 0) continue;
      mean_db = 10.0 * $log10(ratio[layer] / beats[layer]);
      note($sformatf("sinr: layer %0d closed form over the field %0.2f dB over %0d beats, limit %0.2f dB",
                     layer, mean_db, beats[layer], tolerance / 100.0));
      if (100.0 * (mean_db < 0.0 ? -mean_db : mean_db) > $itor(tolerance))
        fail($sformatf("sinr: layer %0d differs from the closed form by more than the limit", layer));
    end
  endtask

  // Options of the tracking checks
  function automatic void track_setup();
    string text;
    track_records = $test$plusargs("track_records");
    if (!$value$plusargs("sco_limit=%d", sco_limit)) sco_limit = -1;
    if (!$value$plusargs("sco_limit_from=%d", sco_limit_from)) sco_limit_from = 0;
    if (sco_limit >= 0 && !$value$plusargs("expect_sco=%d", sco_target))
      fail("track: +sco_limit needs +expect_sco");
    if ($value$plusargs("sco_resume=%s", text)
        && $sscanf(text, "%d:%d", sco_resume, sco_resume_wanted) != 2) begin
      fail($sformatf("track: +sco_resume=%s is not <slot>:<updates>", text));
      sco_resume = -1;
    end
  endfunction

  // Drift rate against the injected offset from a slot on, independent of the model
  function automatic void check_sco_limit(int slot, bit [31:0] value, string source);
    longint deviation;
    if (sco_limit < 0 || slot < sco_limit_from) return;
    deviation = longint'(int'(value)) - longint'(sco_target);
    if (deviation < 0) deviation = -deviation;
    sco_checked++;
    if (deviation > sco_worst) begin
      sco_worst = deviation;
      sco_worst_slot = slot;
    end
    if (deviation > longint'(sco_limit))
      fail($sformatf(
           "track: slot %0d %s drift rate %0d lies %0d from the offset %0d, limit %0d",
           slot,
           source,
           int'(value),
           deviation,
           sco_target,
           sco_limit
           ));
  endfunction

  // Tracking records in FIFO order, each equal to the model's
  task automatic drain_track_records(int slot);
    bit [31:0] record   [4];
    int        expected [4];
    for (int number = 0; number <= SNP_MEAS_DEPTH; number++) begin
      read_meas(record);
      if (!record[0][SNP_MEAS_VALID_BIT]) break;
      if (number == SNP_MEAS_DEPTH) begin
        fail("track: MEAS0 still valid after draining the FIFO depth");
        break;
      end
      track_record_count++;
      if (record[0][SNP_MEAS_TYPE_LSB+:SNP_MEAS_TYPE_W] != SNP_MEAS_TRACK)
        fail($sformatf("track: %s is not a tracking record", record_text(record)));
      if (snp_model_top_next_meas(expected) != SNP_MODEL_OK)
        fail($sformatf("track: %s read in slot %0d, model has no record", record_text(record), slot));
      else if (record[0] != 32'(expected[0]) || record[1] != 32'(expected[1])
               || record[2] != 32'(expected[2]) || record[3] != 32'(expected[3]))
        fail($sformatf(
             "track: record read in slot %0d, expected %s, seen %s",
             slot,
             record_text(
                 '{32'(expected[0]), 32'(expected[1]), 32'(expected[2]), 32'(expected[3])}
             ),
             record_text(
                 record
             )
             ));
      note($sformatf(
           "track: record of slot count %0d read in slot %0d, present %03b (timing, sample clock, frequency), sco %0d",
           record[0][SNP_MR_SLOT_LSB+:SNP_MR_SLOT_W],
           slot,
           record[0][SNP_MR_PRESENT_LSB+:3],
           int'(record[2])
           ));
      check_sco_limit(slot, record[2], "record");
      if (sco_resume >= 0 && slot > sco_resume && record[0][SNP_MR_PRESENT_LSB+1])
        sco_resume_updates++;
    end
  endtask

  // Records left at the end, and the summary of the drift-rate limit
  task automatic finish_track_records();
    int expected[4];
    if (track_records) begin
      drain_track_records(track_slots);
      if (snp_model_top_next_meas(expected) == SNP_MODEL_OK)
        fail($sformatf("track: model holds record %08h %08h %08h %08h that the block never wrote",
                       expected[0], expected[1], expected[2], expected[3]));
      note($sformatf("track: %0d tracking records read", track_record_count));
      if (track_record_count == 0) fail("track: +track_records given and no tracking record read");
    end
    if (sco_limit >= 0) begin
      note($sformatf(
           "track: %0d drift rates from slot %0d on, largest distance %0d from the offset %0d in slot %0d, limit %0d",
           sco_checked,
           sco_limit_from,
           sco_worst,
           sco_target,
           sco_worst_slot,
           sco_limit
           ));
      if (sco_checked == 0) fail("track: no drift rate read within the limit window");
    end
    if (sco_resume >= 0) begin
      note($sformatf(
           "track: %0d drift-rate updates read after slot %0d, at least %0d wanted",
           sco_resume_updates,
           sco_resume,
           sco_resume_wanted
           ));
      if (!track_records) fail("track: +sco_resume needs +track_records");
      if (sco_resume_updates < sco_resume_wanted)
        fail("track: too few drift-rate updates after the restart");
    end
  endtask

  // Loop outputs in the middle of every slot, against the model, optionally logged
  task automatic track_history(int slots, string path);
    int        handle;
    bit [31:0] value;
    int        expected;
    bit [31:0] freq;
    bit [31:0] sco;
    bit [31:0] timing_word;
    int        done;
    int        rejected;
    handle = 0;
    if (path.len() > 0) begin
      handle = $fopen(path, "w");
      if (handle == 0) fail($sformatf("track: cannot open %s", path));
    end
    for (int slot = 0; slot < slots; slot++) begin
      while (trx.captured < origin + 7680 * slot + 3840) @(posedge clk);
      apb.read_ok(SNP_REG_TRK_FREQ, freq);
      void'(snp_model_top_reg_read(int'(SNP_REG_TRK_FREQ), expected));
      if (freq != 32'(expected))
        fail($sformatf("track: slot %0d TRK_FREQ %08h, model %08h", slot, freq, expected));
      apb.read_ok(SNP_REG_TRK_SCO, sco);
      void'(snp_model_top_reg_read(int'(SNP_REG_TRK_SCO), expected));
      if (sco != 32'(expected))
        fail($sformatf("track: slot %0d TRK_SCO %08h, model %08h", slot, sco, expected));
      check_sco_limit(slot, sco, "TRK_SCO");
      apb.read_ok(SNP_REG_TRK_TIMING, timing_word);
      void'(snp_model_top_reg_read(int'(SNP_REG_TRK_TIMING), expected));
      if (timing_word[15:0] != 16'(expected))
        fail($sformatf(
             "track: slot %0d TRK_TIMING G %04h, model %04h", slot, timing_word[15:0], 16'(expected)
             ));
      note($sformatf(
           "track: slot %0d F %0d sco %0d G %0d timing word %0d, model %0d, gain %0d",
           slot,
           int'(freq),
           int'(sco),
           int'(signed'(timing_word[15:0])),
           int'(signed'(timing_word[31:16])),
           expected >>> 16,
           trx_bus.gain
           ));
      if (handle != 0)
        $fdisplay(
            handle, "%0d %08h %08h %04h %02h", slot, freq, sco, timing_word[15:0], trx_bus.gain
        );

      // Drain the event FIFO each slot, because a long scene has more jobs than its depth
      drain_events(done, rejected);
      early_done += done;
      early_rejected += rejected;
      if (track_records) drain_track_records(slot);
    end
    if (handle != 0) $fclose(handle);
    track_done = 1;
  endtask

  // Drift rate and G of the last slot read against the injected offset
  task automatic check_track_targets();
    bit [31:0] sco;
    bit [31:0] timing_word;
    int        expect_value;
    int        tolerance;
    apb.read_ok(SNP_REG_TRK_SCO, sco);
    apb.read_ok(SNP_REG_TRK_TIMING, timing_word);
    if ($value$plusargs("expect_sco=%d", expect_value)) begin
      if (!$value$plusargs("sco_tolerance=%d", tolerance)) tolerance = 2147;
      note($sformatf(
           "track: drift rate %0d against %0d, limit %0d", int'(sco), expect_value, tolerance));
      if (int'(sco) - expect_value > tolerance || expect_value - int'(sco) > tolerance)
        fail("track: drift rate outside the limit");
    end
    if ($value$plusargs("expect_g=%d", expect_value)) begin
      if (!$value$plusargs("g_tolerance=%d", tolerance)) tolerance = 0;
      note($sformatf(
           "track: G %0d against %0d, limit %0d",
           int'(signed'(timing_word[15:0])),
           expect_value,
           tolerance
           ));
      if (int'(signed'(timing_word[15:0])) - expect_value > tolerance
          || expect_value - int'(signed'(timing_word[15:0])) > tolerance)
        fail("track: G outside the limit");
    end
  endtask

  // Forced fault: stall the FFT requests past the overrun limit while symbol sym of slot 0 waits
  task automatic stall_fft(int sym, int length);
    longint start;
    int     code;
    start = origin + longint'(timing) + longint'(symbol_offset(sym) + symbol_cp(sym));
    while (trx.captured < start + 200) @(posedge clk);
    note($sformatf("fft: requests stalled from sample %0d for %0d samples", trx.captured, length));
    fft_stall = 1'b1;
    while (!fft_stall_active) @(posedge clk);
    code = snp_model_top_overrun(snp_model_top_bank_of(origin), sym);
    if (code != SNP_MODEL_OK) fail($sformatf("model top_overrun returned %0d", code));
    while (trx.captured < start + 200 + longint'(length)) @(posedge clk);
    fft_stall = 1'b0;
    note($sformatf("fft: stall released at sample %0d", trx.captured));
  endtask

  // Residual CFO after the NCO and the frequency loop, in Hz
  task automatic check_residual_cfo();
    bit     [31:0] freq;
    bit     [31:0] nco;
    int            expect_hz;
    int            tolerance_hz;
    real           applied_hz;
    longint        sum;
    if (!$value$plusargs("expect_cfo_hz=%d", expect_hz)) return;
    if (!$value$plusargs("cfo_tolerance_hz=%d", tolerance_hz)) tolerance_hz = 20;
    apb.read_ok(SNP_REG_TRK_FREQ, freq);
    apb.read_ok(SNP_REG_NCO_INC, nco);
    sum = longint'(int'(nco)) + longint'(int'(freq));
    applied_hz = $itor(sum) * 7.68e6 / 4294967296.0;
    note($sformatf(
         "track: NCO %0.1f Hz against %0d Hz, residual %0.1f Hz, limit %0d Hz",
         applied_hz,
         expect_hz,
         $itor(
             expect_hz
         ) - applied_hz,
         tolerance_hz
         ));
    if (abs_time($itor(expect_hz) - applied_hz) > $itor(tolerance_hz))
      fail("track: residual CFO above the limit");
  endtask

  // Data case: stimulus, setup, every beat against the model and the stimulus
  task automatic test_case();
    string         case_path;
    string         extra;
    longint        limit;
    longint        hold_until;
    int            max_ber_ppm;
    int            max_evm_centi_db;
    int            accuracy_centi_db;
    int            expect_status;
    int            value;
    real           difference;
    int            linear_margin;
    int            saturated_max;
    int            stall_sym;
    int            stall_len;
    bit     [31:0] irq_word;
    int            expect_irq;
    int            expect_code;
    if (!$value$plusargs("case=%s", case_path)) begin
      fail("no +case= given");
      return;
    end
    if (!$value$plusargs("stim_set=%s", extra)) extra = "";
    if (!$value$plusargs("max_ber_ppm=%d", max_ber_ppm)) max_ber_ppm = 0;
    if (!$value$plusargs("expect_status=%h", expect_status)) expect_status = 0;
    if (!$value$plusargs("max_evm_centi_db=%d", max_evm_centi_db)) max_evm_centi_db = 0;
    if (!$value$plusargs("accuracy_centi_db=%d", accuracy_centi_db)) accuracy_centi_db = -1;
    if (!$value$plusargs("linear_margin_centi_db=%d", linear_margin)) linear_margin = -1;
    board.track_float = accuracy_centi_db >= 0 || linear_margin >= 0;

    // The double-precision path takes the linear set, for the comparison with the class set
    if (linear_margin >= 0) void'(snp_model_chest_linear(2));
    if (!generate_case(case_path, extra)) return;
    if (!trx.load({stim_path, ".pre"})) return;
    if (!board.load({stim_path, ".beats"})) return;
    apply_modes();

    hardware_reset(8);
    start_models();
    if ($value$plusargs("hold_until=%d", hold_until))
      fork
        hold_sink(hold_until);
      join_none
    apply_setup({stim_path, ".setup"});
    track_done = 1;
    if ($value$plusargs("track_slots=%d", track_slots)) begin
      if (!$value$plusargs("track_log=%s", track_log)) track_log = "";
      track_setup();
      track_done = 0;
      fork
        track_history(track_slots, track_log);
      join_none
    end
    if ($value$plusargs("fft_stall_sym=%d", stall_sym)) begin
      if (!$value$plusargs("fft_stall_len=%d", stall_len)) stall_len = 1800;
      fork
        stall_fft(stall_sym, stall_len);
      join_none
    end
    limit = longint'(trx.count) * 12 + 200000;

    // Send every sample first when the jobs of a scene have no beats to wait for
    if ($value$plusargs("all_samples=%d", value) && value != 0) begin
      note($sformatf("case: sending all %0d samples before the beat check", trx.count));
      while (trx.captured < longint'(trx.count)) @(posedge clk);
      note($sformatf("case: last sample sent at cycle %0d", cycle));
    end
    wait_beats(limit);
    while (!track_done) @(posedge clk);
    finish_track_records();

    if (board.model_only) begin
      board.report();
      if (board.expected_left() != 0)
        fail($sformatf("model: %0d expected beats never produced", board.expected_left()));
      return;
    end
    finish_case(expect_status);
    if (board.bits_checked > 0
        && board.bit_errors * 1000000 > longint'(max_ber_ppm) * board.bits_checked)
      fail($sformatf(
           "%0d bit errors in %0d, limit %0d ppm", board.bit_errors, board.bits_checked, max_ber_ppm
           ));
    if (board.symbols_checked > 0 && max_evm_centi_db != 0 && 100.0 * board.evm_db() > $itor(
            max_evm_centi_db
        ))
      fail($sformatf("EVM above %0.2f dB", max_evm_centi_db / 100.0));
    if ($value$plusargs("symbol_evm_spread_centi_db=%d", value)) begin
      if (board.symbols_checked == 0) fail("scoreboard: no equalized symbol for the per-symbol EVM");
      else if (board.symbol_evm_spread(value / 100.0) > 0)
        fail($sformatf("scoreboard: a symbol EVM lies more than %0.2f dB above the EVM of the job set",
                       value / 100.0));
    end

    // Compare with the double-precision run
    if (accuracy_centi_db >= 0) begin
      if (board.symbols_checked == 0 || board.float_checked != board.symbols_checked) begin
        fail($sformatf(
             "accuracy: %0d equalized symbols, %0d double-precision symbols",
             board.symbols_checked,
             board.float_checked
             ));
      end else begin
        difference = board.evm_db() - board.float_evm_db();
        note($sformatf(
             "accuracy: EVM %0.2f dB, double precision %0.2f dB, difference %0.2f dB, limit %0.2f dB",
             board.evm_db(),
             board.float_evm_db(),
             difference,
             accuracy_centi_db / 100.0
             ));
        if (100.0 * (difference < 0 ? -difference : difference) > $itor(accuracy_centi_db))
          fail("accuracy: EVM differs from the double-precision run by more than the limit");
      end
    end
    if ($value$plusargs("sinr_tolerance_centi_db=%d", value)) check_sinr(value);
    if (trx.mode == trx_bfm::VIOLATE) note($sformatf("trx: %0d extra strobes", trx.extra_strobes));
    if ($value$plusargs("check_landing=%d", value) && value != 0) check_landings();
    if ($value$plusargs("gain_windows=%d", value) && value != 0) check_gain_windows();
    check_slots();
    check_gating();
    check_residual_cfo();
    check_track_targets();

    // Interrupt status and event codes of an error case
    if ($value$plusargs("expect_irq=%h", expect_irq)) begin
      apb.read_ok(SNP_REG_IRQ_STATUS, irq_word);
      note($sformatf(
           "irq: IRQ_STATUS %08h, model %08h, pin %0b", irq_word, snp_model_top_irq_status(), irq));
      if ((irq_word & 32'(expect_irq)) != 32'(expect_irq))
        fail($sformatf("irq: IRQ_STATUS %08h lacks %08h", irq_word, expect_irq));
      if (irq_word != 32'(snp_model_top_irq_status()))
        fail($sformatf("irq: IRQ_STATUS %08h, model %08h", irq_word, snp_model_top_irq_status()));
      if (irq !== 1'b1) fail("irq: pin low with a masked-in bit set");
    end
    if ($value$plusargs("expect_event_code=%d", expect_code) && !event_codes_seen[expect_code])
      fail($sformatf("event: no record with code %0d", expect_code));
    if ($test$plusargs("meas_overflow")) check_meas_overflow();

    // A forced overrun must reach the output as error-flagged beats
    if ($test$plusargs("fft_stall_sym=")) begin
      note($sformatf("fft: %0d error-flagged beats", board.flagged));
      if (board.flagged == 0) fail("fft: forced overrun left no error-flagged beat");
    end

    // Class set against the linear set, both on the same received samples
    if (linear_margin >= 0) begin
      void'(snp_model_chest_linear(0));
      if (board.symbols_checked == 0 || board.float_checked != board.symbols_checked) begin
        fail($sformatf(
             "wiener: %0d equalized symbols, %0d double-precision symbols",
             board.symbols_checked,
             board.float_checked
             ));
      end else begin
        note($sformatf(
             "wiener: EVM %0.2f dB with classes %02h, linear set in double precision %0.2f dB, margin %0.2f dB",
             board.evm_db(),
             snp_model_chest_classes(),
             board.float_evm_db(),
             linear_margin / 100.0
             ));
        if (100.0 * (board.float_evm_db() - board.evm_db()) < $itor(linear_margin))
          fail("wiener: the class set does not beat the linear set by the margin");
      end
    end

    // Stored grid REs at the 16-bit limit, from the model whose beats matched the block
    if ($value$plusargs("grid_saturated_max=%d", saturated_max)) begin
      note($sformatf("grid: %0d stored REs at the 16-bit limit", snp_model_top_grid_saturated()));
      if (snp_model_top_grid_saturated() > saturated_max)
        fail($sformatf("grid: more than %0d saturated REs", saturated_max));
      if (board.model_matched == 0) fail("grid: no beat matched the model");
    end
  endtask

  // Sample counter against the strobes sent around a read
  task automatic check_count(string where);
    bit [31:0] count_low;
    longint    low;
    longint    high;
    apb.read_ok(SNP_REG_COUNT_LO, count_low);
    #1;
    low  = trx.count_before(apb.last_end - 3 * clock_period);
    high = trx.count_before(apb.last_end + 1.0);
    if (longint'(count_low) < low || longint'(count_low) > high)
      fail($sformatf("COUNT_LO %0d %s, %0d to %0d strobes sent", count_low, where, low, high));
    else note($sformatf("COUNT_LO %0d %s, %0d strobes sent", count_low, where, high));
  endtask

  // Drive a strobe, a write and then a read in the cycle after the current edge
  task automatic first_cycle_accesses(string where, bit [11:0] address, bit [31:0] value);
    bit [31:0] data;
    bit        error;
    apb.write(address, value, error, 4'hF, 1'b1);
    if (error)
      fail($sformatf("write %03h in the first cycle after %s returned pslverr", address, where));
    apb.read(address, data, error, 1'b1);
    if (error || data != value)
      fail($sformatf(
           "read %03h after %s: %08h error %0d, wrote %08h", address, where, data, error, value));
    check_count($sformatf("after a strobe in the first cycle after %s", where));
  endtask

  // Register map, strobes and error responses
  task automatic test_registers();
    bit [31:0] data;
    bit        error;
    bit [31:0] count_low;
    bit [31:0] count_high;
    int        unmapped   [4] = '{32'h03C, 32'h0D0, 32'h100, 32'hFFC};

    // Access in the first cycle after reset
    note("ID read in the first cycle after reset");
    hardware_reset(8);
    apb.access(1'b0, SNP_REG_ID, 32'd0, 4'd0, data, error, 1'b1);
    if (error || data != SNP_ID_VALUE)
      fail($sformatf("ID %08h error %0d in the first cycle after reset", data, error));
    start_models();

    apb.read_ok(SNP_REG_VERSION, data);
    if (data != SNP_VERSION_VALUE) fail($sformatf("VERSION %08h", data));
    apb.read_ok(SNP_REG_AGC_LIMITS, data);
    if (data != 32'h0000_1F00) fail($sformatf("AGC_LIMITS reset %08h, expected 00001f00", data));
    apb.read_ok(SNP_REG_QUEUE_STATUS, data);
    if (data[3:0] != 0 || !data[SNP_QS_EMPTY_BIT] || data[SNP_QS_FULL_BIT])
      fail($sformatf("QUEUE_STATUS after reset %08h", data));

    // Read-write, byte strobes, read-only and unmapped addresses
    note("read-write, strobed, read-only and unmapped accesses");
    apb.write_ok(SNP_REG_IRQ_MASK, 32'h0000_000F);
    apb.read_ok(SNP_REG_IRQ_MASK, data);
    if (data != 32'h0000_000F) fail($sformatf("IRQ_MASK %08h", data));
    apb.write_ok(SNP_REG_DESC3, 32'h1122_3344);
    apb.write(SNP_REG_DESC3, 32'hAABB_CCDD, error, 4'b0101);
    apb.read_ok(SNP_REG_DESC3, data);
    if (error || data != 32'h11BB_33DD)
      fail($sformatf("DESC3 after strobed write %08h, expected 11bb33dd", data));
    apb.write(SNP_REG_ID, 32'h0, error);
    apb.read_ok(SNP_REG_ID, data);
    if (error || data != SNP_ID_VALUE)
      fail($sformatf("ID write changed it to %08h or errored (%0d)", data, error));
    foreach (unmapped[index]) begin
      apb.read(unmapped[index][11:0], data, error);
      if (!error || data != 0)
        fail($sformatf("read of unmapped %03h: pslverr %0d data %08h", unmapped[index], error, data
             ));
      apb.access(1'b1, unmapped[index][11:0], 32'hFFFF_FFFF, 4'hF, data, error);
      if (!error) fail($sformatf("write of unmapped %03h without pslverr", unmapped[index]));
    end

    // Window advance is clamped at 36
    note("WINDOW clamp, counter, ORIGIN while enabled, W1C");
    apb.write_ok(SNP_REG_WINDOW, 32'd50);
    apb.read_ok(SNP_REG_WINDOW, data);
    if (data != 32'd36) fail($sformatf("WINDOW after writing 50 reads %0d", data));

    // Counter runs, and COUNT_HI is a copy taken by COUNT_LO
    apb.read_ok(SNP_REG_COUNT_LO, count_low);
    apb.read_ok(SNP_REG_COUNT_HI, count_high);
    if (count_high != 0 || count_low == 0 || longint'(count_low) > trx.captured)
      fail($sformatf("COUNT %08h_%08h with %0d strobes sent", count_high, count_low, trx.captured));

    // ORIGIN holds while enabled
    apb.write_ok(SNP_REG_ORIGIN_LO, 32'd100000);
    apb.write_ok(SNP_REG_CTRL, 32'd1);
    apb.write_ok(SNP_REG_ORIGIN_LO, 32'd5);
    apb.read_ok(SNP_REG_ORIGIN_LO, data);
    if (data != 32'd100000) fail($sformatf("ORIGIN_LO changed to %0d while enabled", data));

    // W1C on STATUS and IRQ_STATUS with nothing set
    apb.write_ok(SNP_REG_STATUS, 32'hFFFF_FFFF);
    apb.read_ok(SNP_REG_STATUS, data);
    if (data != 0) fail($sformatf("STATUS %08h after clearing", data));
    apb.read_ok(SNP_REG_CTRL, data);
    if (data != 32'd1) fail($sformatf("CTRL %08h, expected only ENABLE", data));
  endtask

  // PUSH errors, in the order the checks are made
  task automatic test_push_errors();
    bit     [31:0] base  [6];
    bit     [31:0] words [6];
    bit     [31:0] data;
    bit            error;
    longint        start;

    hardware_reset(8);
    start_models();
    apb.write_ok(SNP_REG_CELL, 32'd17);
    apb.write_ok(SNP_REG_ORIGIN_LO, 32'd100000);
    apb.write_ok(SNP_REG_CTRL, 32'd1);

    // A valid PDSCH far in the future: QPSK, 1 layer, symbols 0 to 13, 25 RB, DMRS in symbol 2
    start   = 100000 + 10 * SNP_SLOT_SAMPLES;
    base[0] = (32'd3 << SNP_D0_TYPE_LSB) | (32'd14 << SNP_D0_NUM_SYM_LSB);
    base[1] = start[31:0];
    base[2] = start[63:32];
    base[3] = (32'd25 << SNP_D3_RB_NUM_LSB) | (32'd2 << SNP_D3_CDM_NODATA_LSB);
    base[4] = (32'd17 << SNP_D4_NID_LSB) | (32'd1 << (SNP_D4_DMRS_POS_LSB + 2));
    base[5] = 32'd0;

    // Malformed descriptors
    note("twenty-one malformed descriptors");
    for (int variant = 0; variant < 21; variant++) begin
      words = base;
      case (variant)
        0:  words[0][SNP_D0_NUM_SYM_LSB+:4] = 4'd0;
        1:  words[0][SNP_D0_START_SYM_LSB+:4] = 4'd3;
        2:  words[3][SNP_D3_RB_START_LSB+:5] = 5'd1;
        3:  words[3][SNP_D3_SLOT_LSB+:4] = 4'd10;
        4:  words[0][SNP_D0_TYPE_LSB+:2] = SNP_JOB_SSB;
        5: begin
          words[0][SNP_D0_TYPE_LSB+:2] = SNP_JOB_PDCCH;
          words[0][SNP_D0_MOD_LSB+:2]  = SNP_MOD_16QAM;
        end
        6: begin
          words[0][SNP_D0_LAYERS_BIT]  = 1'b1;
          words[3][SNP_D3_PORT_LSB+:4] = 4'd1;
        end
        7:  words[4][SNP_D4_DMRS_POS_LSB+:14] = 14'd0;
        8:  words[3][SNP_D3_CDM_NODATA_LSB+:2] = 2'd3;
        9:  words[5][SNP_D5_CAPTURE_LSB+:14] = 14'h0004;
        10: words[3][SNP_D3_RB_NUM_LSB+:5] = 5'd0;
        11: begin
          words[0][SNP_D0_TYPE_LSB+:2] = SNP_JOB_SSB;
          words[0][SNP_D0_START_SYM_LSB+:4] = 4'd2;
          words[0][SNP_D0_NUM_SYM_LSB+:4] = 4'd4;
          words[0][SNP_D0_LAYERS_BIT] = 1'b1;
        end
        12: begin
          words[0][SNP_D0_TYPE_LSB+:2] = SNP_JOB_PDCCH;
          words[0][SNP_D0_LAYERS_BIT]  = 1'b1;
        end
        13: words[3][SNP_D3_PORT_LSB+:4] = 4'd4;
        14: begin
          words[3][SNP_D3_DMRS_TYPE_BIT] = 1'b1;
          words[3][SNP_D3_PORT_LSB+:4]   = 4'd6;
        end
        15: words[3][SNP_D3_CDM_NODATA_LSB+:2] = 2'd0;
        16: begin
          words[3][SNP_D3_PORT_LSB+:4] = 4'd2;
          words[3][SNP_D3_CDM_NODATA_LSB+:2] = 2'd1;
        end
        17: begin
          words[3][SNP_D3_DOUBLE_BIT] = 1'b1;
          words[4][SNP_D4_DMRS_POS_LSB+:14] = 14'h2000;
        end
        18: begin
          words[0][SNP_D0_START_SYM_LSB+:4] = 4'd3;
          words[0][SNP_D0_NUM_SYM_LSB+:4]   = 4'd11;
        end
        19: begin
          words[3][SNP_D3_DMRS_TYPE_BIT] = 1'b1;
          words[3][SNP_D3_PORT_LSB+:4]   = 4'd4;
        end
        default: begin
          words[3][SNP_D3_DOUBLE_BIT] = 1'b1;
          words[4][SNP_D4_DMRS_POS_LSB+:14] = 14'h000C;
        end
      endcase
      apb.push(words, error);
      apb.read_ok(SNP_REG_STATUS, data);
      if (!error || !data[SNP_ST_PUSH_MALFORMED_BIT])
        fail($sformatf("malformed variant %0d: pslverr %0d STATUS %08h", variant, error, data));
      apb.read_ok(SNP_REG_DESC0, data);
      if (data != words[0])
        fail($sformatf("staging DESC0 %08h after a failed push, wrote %08h", data, words[0]));

      // Empty the queue again after a wrongly accepted push, so later checks stay independent
      if (!error) begin
        apb.write_ok(SNP_REG_CTRL, 32'd3);
        do apb.read_ok(SNP_REG_CTRL, data); while (data[SNP_CTRL_SOFT_RESET_BIT]);
      end
      apb.write_ok(SNP_REG_STATUS, 32'd1 << SNP_ST_PUSH_MALFORMED_BIT);
    end

    // Duplicate type and shared symbols at one T
    note("second PDSCH and overlapping PDCCH at one T");
    apb.push(base, error);
    if (error) fail("push of a valid PDSCH returned pslverr");
    apb.push(base, error);
    apb.read_ok(SNP_REG_STATUS, data);
    if (!error || !data[SNP_ST_PUSH_MALFORMED_BIT])
      fail($sformatf("second PDSCH with the same T: pslverr %0d STATUS %08h", error, data));
    words = base;
    words[0][SNP_D0_TYPE_LSB+:2] = SNP_JOB_PDCCH;
    words[0][SNP_D0_NUM_SYM_LSB+:4] = 4'd1;
    words[3][SNP_D3_RB_NUM_LSB+:5] = 5'd24;
    apb.push(words, error);
    apb.read_ok(SNP_REG_STATUS, data);
    if (!error || !data[SNP_ST_PUSH_MALFORMED_BIT])
      fail($sformatf("PDCCH sharing symbol 0 with a PDSCH: pslverr %0d STATUS %08h", error, data));
    words = '{default: 32'd0};
    words[0][SNP_D0_TYPE_LSB+:2] = SNP_JOB_SEARCH;
    words[1] = base[1];
    words[2] = base[2];
    apb.push(words, error);
    apb.read_ok(SNP_REG_STATUS, data);
    if (!error || !data[SNP_ST_PUSH_MALFORMED_BIT])
      fail($sformatf("SEARCH with the T of a PDSCH: pslverr %0d STATUS %08h", error, data));
    apb.write_ok(SNP_REG_STATUS, 32'd1 << SNP_ST_PUSH_MALFORMED_BIT);
    apb.write_ok(SNP_REG_CTRL, 32'd3);
    do apb.read_ok(SNP_REG_CTRL, data); while (data[SNP_CTRL_SOFT_RESET_BIT]);

    // Eight pushes fill the queue, the ninth fails
    note("nine pushes to a queue of eight");
    for (int index = 0; index < 9; index++) begin
      words = base;
      start = 100000 + (longint'(index) + 10) * longint'(SNP_SLOT_SAMPLES);
      words[1] = start[31:0];
      words[0][SNP_D0_TAG_LSB+:4] = 4'(index);
      apb.push(words, error);
      if (error != (index == 8))
        fail($sformatf("push %0d of a full-queue run: pslverr %0d", index, error));
    end
    apb.read_ok(SNP_REG_QUEUE_STATUS, data);
    if (data[3:0] != 4'd8 || !data[SNP_QS_FULL_BIT])
      fail($sformatf("QUEUE_STATUS %08h with eight jobs", data));
    apb.read_ok(SNP_REG_STATUS, data);
    if (data != (32'd1 << SNP_ST_PUSH_FULL_BIT))
      fail($sformatf("STATUS %08h after a full push", data));
    apb.write_ok(SNP_REG_STATUS, data);

    // Soft reset empties the queue and the staging registers
    note("soft reset of a full queue");
    apb.write_ok(SNP_REG_CTRL, 32'd3);
    do apb.read_ok(SNP_REG_CTRL, data); while (data[SNP_CTRL_SOFT_RESET_BIT]);
    apb.read_ok(SNP_REG_QUEUE_STATUS, data);
    if (data[3:0] != 0 || !data[SNP_QS_EMPTY_BIT])
      fail($sformatf("QUEUE_STATUS %08h after soft reset", data));
    apb.read_ok(SNP_REG_DESC4, data);
    if (data != 0) fail($sformatf("DESC4 %08h after soft reset", data));

    // T below the previous job's
    note("push with T below the previous job's");
    words = base;
    apb.push(words, error);
    if (error) fail("push after soft reset failed");
    start = 100000 + 9 * SNP_SLOT_SAMPLES;
    words[1] = start[31:0];
    words[0][SNP_D0_TAG_LSB+:4] = 4'd1;
    apb.push(words, error);
    apb.read_ok(SNP_REG_STATUS, data);
    if (!error || data != (32'd1 << SNP_ST_PUSH_ORDER_BIT))
      fail($sformatf("out-of-order push: pslverr %0d STATUS %08h", error, data));
  endtask

  // A job whose dispatch time has passed is rejected with an event and an interrupt
  task automatic test_late_job();
    bit     [31:0] words    [6];
    bit     [31:0] data;
    bit            error;
    int            done;
    int            rejected;
    longint        start;

    hardware_reset(8);
    start_models();
    apb.write_ok(SNP_REG_CELL, 32'd17);
    apb.write_ok(SNP_REG_WAKE_LEAD, 32'd256);
    apb.write_ok(SNP_REG_IRQ_MASK, 32'd1 << SNP_IRQ_JOB_REJECT_BIT);
    apb.write_ok(SNP_REG_CTRL, 32'd1);
    repeat (3000) @(posedge clk);

    // Slot start 200 samples ago, behind the 256-sample lead
    note("push of a job whose dispatch time has passed");
    apb.read_ok(SNP_REG_COUNT_LO, data);
    start = longint'(data) - 200;
    words[0] = (32'd3 << SNP_D0_TYPE_LSB) | (32'd5 << SNP_D0_TAG_LSB)
        | (32'd14 << SNP_D0_NUM_SYM_LSB);
    words[1] = start[31:0];
    words[2] = 32'd0;
    words[3] = (32'd25 << SNP_D3_RB_NUM_LSB) | (32'd2 << SNP_D3_CDM_NODATA_LSB);
    words[4] = (32'd17 << SNP_D4_NID_LSB) | (32'd1 << (SNP_D4_DMRS_POS_LSB + 2));
    words[5] = 32'd0;
    apb.push(words, error);
    if (error) fail("late job push returned pslverr");
    repeat (200) @(posedge clk);

    apb.read_ok(SNP_REG_STATUS, data);
    if (data != (32'd1 << SNP_ST_JOB_LATE_BIT))
      fail($sformatf("STATUS %08h after a late job", data));
    apb.read_ok(SNP_REG_IRQ_STATUS, data);
    if (!data[SNP_IRQ_JOB_REJECT_BIT]) fail($sformatf("IRQ_STATUS %08h after a late job", data));
    if (irq !== 1'b1) fail("irq low with JOB_REJECT set and unmasked");
    drain_events(done, rejected);
    if (done != 0 || rejected != 1)
      fail($sformatf("%0d done and %0d rejected events, expected one rejection", done, rejected));
    apb.write_ok(SNP_REG_IRQ_STATUS, 32'd1 << SNP_IRQ_JOB_REJECT_BIT);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail("irq still high after clearing IRQ_STATUS");
    if (sink.accepted != 0) fail($sformatf("%0d beats from a rejected job", sink.accepted));
  endtask

  // Soft reset with nothing running
  task automatic soft_reset_idle();
    bit [31:0] data;
    bit        error;
    trx.paused = 1;
    repeat (10) @(posedge clk);
    // A write set up at this edge completes three edges later, with one wait state
    trx.force_at = $realtime + 3 * clock_period;
    apb.write(SNP_REG_CTRL, 32'd3, error, 4'hF, 1'b1);
    if (error) fail("CTRL soft reset write returned pslverr");
    do apb.read(SNP_REG_CTRL, data, error, 1'b1); while (data[SNP_CTRL_SOFT_RESET_BIT] && !error);
    if (error || data != 32'd1)
      fail($sformatf("CTRL %08h error %0d after an idle soft reset", data, error));
    first_cycle_accesses("an idle soft reset", SNP_REG_DESC0, 32'h00C4_0003);
    apb.read_ok(SNP_REG_IRQ_MASK, data);
    if (data != 32'd5) fail($sformatf("IRQ_MASK %08h after a soft reset, expected 5", data));
    apb.read_ok(SNP_REG_WAKE_LEAD, data);
    if (data != 32'd300) fail($sformatf("WAKE_LEAD %0d after a soft reset, expected 300", data));
    apb.read_ok(SNP_REG_DESC2, data);
    if (data != 32'd0) fail($sformatf("DESC2 %08h after a soft reset, expected 0", data));
  endtask

  // Stop the strobes and assert the hardware reset at the current edge
  task automatic reset_assert();
    beat_t beat;
    trx.stop = 1;
    board.paused = 1;
    while (trx.running) @(posedge clk);
    rst_n <= 1'b0;
    in_reset = 1'b1;
    if (trx.use_model) model_ok(snp_model_top_reset(), "top_reset");
  endtask

  // Release the reset with a strobe in the first cycle after the block leaves it
  task automatic reset_release();
    beat_t beat;
    while (sink.beats.try_get(beat) != 0);
    trx.reset_state();
    trx.stop = 0;
    trx.paused = 1;
    board = new(sink.beats, trx);
    rst_n <= 1'b1;
    reset_edge   = cycle;
    trx.force_at = $realtime + 2 * clock_period;
    fork
      trx.run();
    join_none
    @(posedge clk);
    @(posedge clk);
    in_reset = 1'b0;
  endtask

  // Resets with nothing running, each followed by accesses in its first cycle
  task automatic test_reset_idle();
    bit [31:0] data;
    bit        error;

    hardware_reset(8);
    start_models();
    apb.write_ok(SNP_REG_IRQ_MASK, 32'd5);
    apb.write_ok(SNP_REG_WAKE_LEAD, 32'd300);
    apb.write_ok(SNP_REG_DESC2, 32'h0000_1234);
    apb.write_ok(SNP_REG_CTRL, 32'd1);
    repeat (500) @(posedge clk);

    note("soft reset with no traffic");
    soft_reset_idle();

    note("hardware reset with no traffic");
    reset_assert();
    repeat (12) @(posedge clk);
    reset_release();
    first_cycle_accesses("an idle hardware reset", SNP_REG_IRQ_MASK, 32'd10);
    apb.read_ok(SNP_REG_WAKE_LEAD, data);
    if (data != 32'd0) fail($sformatf("WAKE_LEAD %0d after a hardware reset", data));
    apb.read_ok(SNP_REG_CTRL, data);
    if (data != 32'd0) fail($sformatf("CTRL %08h after a hardware reset", data));
    apb.read_ok(SNP_REG_AGC_LIMITS, data);
    if (data != 32'h0000_1F00) fail($sformatf("AGC_LIMITS %08h after a hardware reset", data));
    repeat (300) @(posedge clk);
    check_count("300 cycles after the hardware reset");
  endtask

  // Soft reset under backpressure, then new jobs
  // Generate the case, load it and set it up after a hardware reset
  task automatic start_case(output bit started);
    string case_path;
    string extra;
    started = 1'b0;
    if (!$value$plusargs("case=%s", case_path)) begin
      fail("no +case= given");
      return;
    end
    if (!$value$plusargs("stim_set=%s", extra)) extra = "";
    if (!generate_case(case_path, extra)) return;
    if (!trx.load({stim_path, ".pre"})) return;
    if (!board.load({stim_path, ".beats"})) return;
    apply_modes();
    hardware_reset(8);
    start_models();
    apply_setup({stim_path, ".setup"});
    started = 1'b1;
  endtask

  // Push again the jobs whose time is still ahead, on a new scoreboard for their tags
  task automatic push_jobs_ahead(string label, bit need_one, output bit pushed);
    bit [31:0] later [$][6];
    bit [15:0] mask;
    bit [63:0] start;
    bit        error;
    pushed = 1'b0;
    mask   = 0;
    foreach (job_words[index]) begin
      start = {job_words[index][2], job_words[index][1]};
      if (longint'(start) > trx.captured + 1000) begin
        later.push_back(job_words[index]);
        mask[job_words[index][0][SNP_D0_TAG_LSB+:SNP_D0_TAG_W]] = 1'b1;
      end
    end
    if (need_one && later.size() == 0) begin
      fail("no job of the case is still ahead after the soft reset");
      return;
    end
    board = new(sink.beats, trx);
    if (!board.load({stim_path, ".beats"}, mask)) return;
    job_words.delete();
    rejections = 0;
    foreach (later[index]) begin
      job_words.push_back(later[index]);
      board.take_job(later[index][0], later[index][4]);
      apb.push(later[index], error);
      if (error)
        fail($sformatf("push of job %0d after the soft reset failed", later[index][0][7:4]));
    end
    note($sformatf("%s%0d jobs pushed again after the soft reset", label, later.size()));
    pushed = 1'b1;
  endtask

  task automatic test_soft_reset();
    bit    [31:0] data;
    bit           error;
    beat_t        beat;
    beat_t        held;
    bit           presented;
    bit           open_before[16];
    int           closing;
    int           done;
    int           rejected;
    bit           pushed;
    bit           started;
    int           hold_beats;
    int           hold_cycles;
    longint       hold_at;
    bit           at_sample;
    int           first;
    bit     [7:0] gates_before;
    longint       reset_at;

    start_case(started);
    if (!started) return;
    if (job_words.size() < 2) begin
      fail("soft reset case needs two jobs");
      return;
    end
    if (!$value$plusargs("srst_beats=%d", hold_beats)) hold_beats = 500;
    if (!$value$plusargs("srst_hold=%d", hold_cycles)) hold_cycles = 4000;
    at_sample = $value$plusargs("srst_at=%d", hold_at);

    // Stall the sink once some beats have passed, or from a sample after the origin
    if (at_sample) begin
      while (trx.captured < origin + hold_at) @(posedge clk);
      note($sformatf("sink: TREADY held low from sample %0d after the origin", hold_at));
    end else begin
      while (sink.accepted < hold_beats) @(posedge clk);
    end
    sink.mode = axis_sink::HOLD;
    repeat (hold_cycles) @(posedge clk);
    presented = axis_bus.tvalid === 1'b1;

    // A reset timed by sample may meet a unit that waits for a symbol, with no beat presented
    if (!presented && !at_sample) fail("no beat presented under a long hold");
    held = new();
    held.tdata = axis_bus.tdata;
    held.tkeep = axis_bus.tkeep;
    held.tid = axis_bus.tid;
    held.tuser = axis_bus.tuser;
    held.tlast = axis_bus.tlast;
    board.poll();
    while (board.waiting_left() != 0) begin
      @(posedge clk);
      board.poll();
    end
    open_before = board.open_packet;
    if (presented) open_before[held.tid] = !held.tlast;

    // Drain events of jobs already finished
    drain_events(done, rejected);

    // Soft reset, checked busy and refusing PUSH while the beat is held
    board.paused = 1;
    note($sformatf(
         "soft reset with %0d beats accepted and job %0d presented", sink.accepted, held.tid));
    gates_before = gate_state;
    reset_at = longint'(trx.captured) - origin;
    apb.write_ok(SNP_REG_CTRL, 32'd3);
    if (trx.use_model)
      model_ok(snp_model_top_soft_reset_held(presented ? int'(held.tid) : -1),
               "top_soft_reset_held");
    closing = 0;
    for (int tag = 0; tag < 16; tag++) if (open_before[tag]) closing++;
    first = presented ? 0 : 1;
    note($sformatf(
         "soft reset at sample %0d after the origin, %0d packets open, beat presented %0d, gates %08b (csr eq chest rs grid buf fft fe)",
         reset_at,
         closing,
         presented,
         gates_before
         ));

    // Skip the busy checks when no beat is left to pass, because the soft reset then ends at once
    if (first <= closing) begin
      repeat (100) @(posedge clk);
      apb.read_ok(SNP_REG_CTRL, data);
      if (!data[SNP_CTRL_SOFT_RESET_BIT] || !data[SNP_CTRL_BUSY_BIT])
        fail($sformatf("CTRL %08h while a beat is held", data));
      apb.push(job_words[1], error);
      if (!error) fail("PUSH accepted during a soft reset");
    end

    // Release the held and closing beats one by one
    sink.mode = axis_sink::MANUAL;
    axis_bus.tready <= 1'b0;

    // Wait for the end of a soft reset that has no beat to pass
    if (first > closing) begin
      trx.paused = 1;
      do apb.read(SNP_REG_CTRL, data, error, 1'b1);
      while (data[SNP_CTRL_SOFT_RESET_BIT] && !error);
      trx.force_at = $realtime + clock_period;
    end
    for (int index = first; index <= closing; index++) begin
      do @(posedge clk); while (axis_bus.tvalid !== 1'b1);
      if (index == closing) begin
        trx.paused = 1;
        repeat (10) @(posedge clk);
        trx.force_at = $realtime + clock_period;
      end
      axis_bus.tready <= 1'b1;
      @(posedge clk);
      axis_bus.tready <= 1'b0;
    end

    // Access in the first cycle after the soft reset
    first_cycle_accesses("the soft reset", SNP_REG_DESC0, job_words[0][0]);
    apb.read_ok(SNP_REG_CTRL, data);
    if (data != 32'd1) fail($sformatf("CTRL %08h after the soft reset, expected 1", data));

    // Check the held beat, then the closing beats
    for (int index = first; index <= closing; index++) begin
      if (board.beats.try_get(beat) == 0) begin
        fail($sformatf("%0d beats after the soft reset, expected %0d", index - first,
                       closing + 1 - first));
        break;
      end
      if (trx.use_model && !board.match_model(beat))
        fail($sformatf("model has no beat for %s", beat.text()));
      if (index == 0) begin
        if (beat.tdata != held.tdata || beat.tkeep != held.tkeep || beat.tid != held.tid
            || beat.tuser != held.tuser || beat.tlast != held.tlast)
          fail($sformatf("held beat changed: presented %s, accepted %s", held.text(), beat.text()));
        continue;
      end
      if (beat.tid != 4'(closing_tag(
              open_before, index
          )) || beat.tkeep != 0 || !beat.tlast || beat.tdata != 0 || beat.tuser != 16'h0001)
        fail($sformatf("closing beat %0d is %s", index, beat.text()));
    end
    note($sformatf("soft reset closed %0d packets", closing));

    // Push again the jobs still ahead
    push_jobs_ahead("", 1'b1, pushed);
    if (!pushed) return;
    sink.mode = axis_sink::READY;
    wait_beats(longint'(trx.count) * 12 + 200000);
    finish_case(0);
  endtask

  // Find the tag of a closing beat
  function automatic int closing_tag(bit open[16], int position);
    int seen;
    seen = 0;
    for (int tag = 0; tag < 16; tag++) begin
      if (!open[tag]) continue;
      seen++;
      if (seen == position) return tag;
    end
    return 0;
  endfunction

  // Hardware reset in mid-traffic, with an APB access that starts during reset
  task automatic test_hardware_reset();
    bit     [31:0] data;
    bit            error;
    longint        accesses_before;
    bit            started;

    start_case(started);
    if (!started) return;
    while (sink.accepted < 300) @(posedge clk);

    // Reset with traffic running, strobes the block must ignore and an APB read waiting on it
    note($sformatf("hardware reset with %0d beats accepted", sink.accepted));
    reset_assert();
    accesses_before = apb.accesses;
    fork
      apb.read(SNP_REG_ID, data, error);
    join_none
    for (int step = 0; step < 20; step++) begin
      @(posedge clk);
      trx_bus.strobe <= (step == 5 || step == 15);
    end
    if (apb.accesses != accesses_before) fail("APB access completed during reset");
    @(posedge clk);
    trx_bus.strobe <= 1'b0;
    reset_release();
    while (apb.accesses == accesses_before) @(posedge clk);
    if (error || data != SNP_ID_VALUE)
      fail($sformatf("ID %08h error %0d for an access started in reset", data, error));
    check_count("after the hardware reset");

    // The same case again from the new counter origin, checked in full
    if (!board.load({stim_path, ".beats"})) return;
    apply_setup({stim_path, ".setup"});
    wait_beats(longint'(trx.count) * 12 + 200000);
    finish_case(0);
  endtask

  // Cell search and SSB jobs

  ssb_truth search_truth       [$];
  int       search_records = 0;
  int       search_correct = 0;
  int       search_cells       [$];

  // Read the oldest measurement record, MEAS3 last because its read removes it
  task automatic read_meas(output bit [31:0] record[4]);
    for (int word = 0; word < 4; word++) apb.read_ok(SNP_REG_MEAS0 + 12'(4 * word), record[word]);
  endtask

  // Wait until the stimulus has been sent and no job is queued or in flight
  task automatic wait_idle(longint limit, string where);
    bit [31:0] control;
    bit [31:0] search_status;
    longint    start;
    start = cycle;
    forever begin
      repeat (2000) @(posedge clk);
      if (trx.captured < longint'(trx.count)) continue;
      apb.read_ok(SNP_REG_CTRL, control);
      apb.read_ok(SNP_REG_SEARCH_STATUS, search_status);
      if (!control[SNP_CTRL_BUSY_BIT] && !search_status[SNP_SS_RUNNING_BIT]) break;
      if (cycle - start > limit) begin
        fail($sformatf(
             "%s: block still busy %0d samples after the stimulus ended, CTRL %08h SEARCH_STATUS %08h",
             where,
             trx.captured - longint'(trx.count),
             control,
             search_status
             ));
        break;
      end
    end
    note($sformatf("%s: idle at sample %0d, SEARCH_STATUS %08h", where, trx.captured, search_status
         ));
  endtask

  // A record that disagrees with the stimulus fails, or is only reported when records may name other cells
  function automatic void truth_miss(bit strict, string message);
    if (strict) fail(message);
    else note($sformatf("search: not counted, %s", message));
  endfunction

  // Check one record against the transmitted SSBs
  function automatic void check_truth(bit [31:0] record[4], int number, string case_path,
                                      int cfo_tolerance, int timing_tolerance, bit strict);
    int     cell_seen;
    int     cfo;
    int     nco;
    int     residual;
    longint sample;
    longint distance;
    bit     seen;
    cell_seen = int'(record[0][9:0]);
    cfo = int'($signed(record[2][15:0]));

    // SSB records: the serving cell at the job's T with the CFO left after the NCO
    if (record[0][29:28] == SNP_MEAS_SSB) begin
      void'(snp_model_top_reg_read(int'(SNP_REG_NCO_INC), nco));
      residual = search_truth[0].cfo_units - int'($floor($itor(nco) / 2048.0 + 0.5));
      if (cell_seen != search_truth[0].cell_id || !record[0][SNP_MR_FOUND_BIT]
          || cfo > residual + cfo_tolerance
          || cfo < residual - cfo_tolerance)
        fail($sformatf(
             "SSB record %0d: stimulus %s sent cell %0d with CFO %0d after the NCO, expected that cell, found set and CFO within %0d, seen %s",
             number,
             case_path,
             search_truth[0].cell_id,
             residual,
             cfo_tolerance,
             record_text(
                 record
             )
             ));
      else search_correct++;
      return;
    end
    if (!record[0][SNP_MR_FOUND_BIT]) return;

    // Search records: an SSB of that cell within the timing tolerance of word 1
    seen = 0;
    foreach (search_truth[index]) begin
      sample   = search_truth[index].pss_sample & 64'hFFFF_FFFF;
      distance = sample - longint'(record[1]);
      if (distance < 0) distance = -distance;
      if (search_truth[index].cell_id != cell_seen || distance > longint'(timing_tolerance))
        continue;
      seen = 1;
      if (search_truth[index].ssb_index != int'(record[0][12:10])
          || search_truth[index].half_frame != int'(record[0][13])
          || cfo > search_truth[index].cfo_units + cfo_tolerance
          || cfo < search_truth[index].cfo_units - cfo_tolerance)
        truth_miss(strict, $sformatf(
                   "search record %0d: stimulus %s sent cell %0d SSB %0d half-frame %0d at sample %0d with CFO %0d, seen %s",
                   number,
                   case_path,
                   cell_seen,
                   search_truth[index].ssb_index,
                   search_truth[index].half_frame,
                   search_truth[index].pss_sample,
                   search_truth[index].cfo_units,
                   record_text(
                       record
                   )
                   ));
      else begin
        search_correct++;
        if (!(cell_seen inside {search_cells})) search_cells.push_back(cell_seen);
      end
      break;
    end
    if (!seen)
      truth_miss(strict, $sformatf(
                 "search record %0d: stimulus %s sent no SSB of cell %0d within %0d samples of sample %0d, seen %s",
                 number,
                 case_path,
                 cell_seen,
                 timing_tolerance,
                 record[1],
                 record_text(
                     record
                 )
                 ));
  endfunction

  // Drain the measurement FIFO, every record against the model and the stimulus
  task automatic check_meas(string case_path, bit truth_check);
    bit [31:0] record           [4];
    int        expected         [4];
    bit [31:0] status;
    int        code;
    int        cfo_tolerance;
    int        timing_tolerance;
    int        strict;
    int        sinr_spread;
    int        sinr_first;
    int        sinr;
    bit        sinr_seen;
    if (!$value$plusargs("cfo_tolerance=%d", cfo_tolerance)) cfo_tolerance = 205;
    // SSB records whose SINR must lie within this many 1/16 steps of the first one's
    if (!$value$plusargs("sinr_spread=%d", sinr_spread)) sinr_spread = -1;
    sinr_seen = 0;
    sinr_first = 0;
    if (!$value$plusargs("timing_tolerance=%d", timing_tolerance)) timing_tolerance = 16;
    if (!$value$plusargs("truth_strict=%d", strict)) strict = 1;
    if (trx.use_model && snp_model_top_search_missing())
      fail("model: an SSB job is held at the queue head, so no record can be compared bit-exact");
    apb.read_ok(SNP_REG_MEAS_STATUS, status);
    note($sformatf("search: MEAS_STATUS %08h", status));
    for (int number = 0; number <= SNP_MEAS_DEPTH; number++) begin
      read_meas(record);
      if (!record[0][SNP_MEAS_VALID_BIT]) break;
      if (number == SNP_MEAS_DEPTH) fail("MEAS0 still valid after draining the FIFO depth");
      search_records++;
      note($sformatf("search: record %0d %s", number, record_text(record)));
      search_note_record(record);
      if (trx.use_model && !snp_model_top_search_missing()) begin
        code = snp_model_top_next_meas(expected);
        if (code != SNP_MODEL_OK)
          fail($sformatf(
               "stimulus %s: record %0d %s, model has no record",
               case_path,
               number,
               record_text(
                   record
               )
               ));
        else if (record[0] != 32'(expected[0]) || record[1] != 32'(expected[1])
                 || record[2] != 32'(expected[2]) || record[3] != 32'(expected[3]))
          fail($sformatf(
               "stimulus %s: record %0d expected %s, seen %s",
               case_path,
               number,
               record_text(
                   '{32'(expected[0]), 32'(expected[1]), 32'(expected[2]), 32'(expected[3])}
               ),
               record_text(
                   record
               )
               ));
      end
      if (truth_check)
        check_truth(record, number, case_path, cfo_tolerance, timing_tolerance, strict != 0);
      if (sinr_spread >= 0 && record[0][29:28] == SNP_MEAS_SSB) begin
        sinr = int'($signed(record[3][15:0]));
        if (!sinr_seen) begin
          sinr_first = sinr;
          sinr_seen  = 1;
        end else if (sinr > sinr_first + sinr_spread || sinr < sinr_first - sinr_spread)
          fail($sformatf(
               "SSB record %0d: SINR %0d, expected within %0d of the first SSB record's %0d",
               number,
               sinr,
               sinr_spread,
               sinr_first
               ));
      end
    end
    if (sinr_spread >= 0 && !sinr_seen) fail("+sinr_spread given, but no SSB record was read");
    if (trx.use_model && !snp_model_top_search_missing() && snp_model_top_next_meas(
            expected
        ) == SNP_MODEL_OK)
      fail($sformatf(
           "stimulus %s: model holds record %s that the block never wrote",
           case_path,
           record_text(
               '{32'(expected[0]), 32'(expected[1]), 32'(expected[2]), 32'(expected[3])}
           )
           ));
    apb.read_ok(SNP_REG_MEAS_STATUS, status);
    if (status[SNP_MS_COUNT_LSB+:SNP_MS_COUNT_W] != 0)
      fail($sformatf("MEAS_STATUS %08h after draining the FIFO", status));
  endtask

  // Measurement FIFO left unread until it overflows, then drained against the model
  task automatic check_meas_overflow();
    bit [31:0] record     [4];
    int        expected   [4];
    bit [31:0] word;
    int        model_word;
    int        dropped;
    int        last_slot;
    int        slot;

    // Full FIFO, dropped count and flags
    apb.read_ok(SNP_REG_MEAS_STATUS, word);
    void'(snp_model_top_reg_read(int'(SNP_REG_MEAS_STATUS), model_word));
    dropped = int'(word[SNP_MS_DROPPED_LSB+:SNP_MS_DROPPED_W]);
    note($sformatf("meas: MEAS_STATUS %08h, model %08h, %0d dropped", word, model_word, dropped));
    if (word != 32'(model_word))
      fail($sformatf("meas: MEAS_STATUS %08h, model %08h", word, model_word));
    if (word[SNP_MS_COUNT_LSB+:SNP_MS_COUNT_W] != SNP_MS_COUNT_W'(SNP_MEAS_DEPTH))
      fail($sformatf(
           "meas: %0d records held, expected a full FIFO of %0d",
           word[SNP_MS_COUNT_LSB+:SNP_MS_COUNT_W],
           SNP_MEAS_DEPTH
           ));
    if (dropped == 0) fail("meas: no record dropped");
    apb.read_ok(SNP_REG_STATUS, word);
    if (!word[SNP_ST_MEAS_OVERFLOW_BIT])
      fail($sformatf("meas: STATUS %08h without MEAS_OVERFLOW", word));
    apb.read_ok(SNP_REG_IRQ_STATUS, word);
    if (!word[SNP_IRQ_MEAS_BIT]) fail($sformatf("meas: IRQ_STATUS %08h without MEAS", word));
    if (irq !== 1'b1) fail("meas: irq pin low with IRQ_STATUS.MEAS set and unmasked");

    // Kept records in slot order, each equal to the model's
    last_slot = -1;
    for (int number = 0; number < SNP_MEAS_DEPTH; number++) begin
      read_meas(record);
      if (!record[0][SNP_MEAS_VALID_BIT]) begin
        fail($sformatf("meas: MEAS0 empty after %0d records", number));
        break;
      end
      if (record[0][SNP_MEAS_TYPE_LSB+:SNP_MEAS_TYPE_W] != SNP_MEAS_TRACK)
        fail($sformatf("meas: record %0d %s is not a tracking record", number, record_text(record)
             ));
      slot = int'(record[0][13:0]);
      if (slot <= last_slot)
        fail($sformatf("meas: record %0d of slot %0d after slot %0d", number, slot, last_slot));
      last_slot = slot;
      if (snp_model_top_next_meas(expected) != SNP_MODEL_OK)
        fail($sformatf("meas: record %0d %s, model has no record", number, record_text(record)));
      else if (record[0] != 32'(expected[0]) || record[1] != 32'(expected[1])
               || record[2] != 32'(expected[2]) || record[3] != 32'(expected[3]))
        fail($sformatf(
             "meas: record %0d expected %s, seen %s",
             number,
             record_text(
                 '{32'(expected[0]), 32'(expected[1]), 32'(expected[2]), 32'(expected[3])}
             ),
             record_text(
                 record
             )
             ));
    end
    note($sformatf("meas: %0d records drained, last of slot %0d", SNP_MEAS_DEPTH, last_slot));

    // Nothing left on either side
    read_meas(record);
    if (record[0][SNP_MEAS_VALID_BIT]) fail("meas: a record beyond the FIFO depth");
    if (snp_model_top_next_meas(expected) == SNP_MODEL_OK)
      fail("meas: the model holds a record beyond the FIFO depth");
  endtask

  // Soft reset in mid-search, then the jobs still ahead pushed again
  task automatic search_soft_reset(longint at, string where);
    bit [31:0] data;
    bit        error;
    bit        pushed;
    while (trx.captured < at) @(posedge clk);
    apb.read_ok(SNP_REG_SEARCH_STATUS, data);
    note($sformatf("%s: soft reset at sample %0d, SEARCH_STATUS %08h", where, trx.captured, data));
    if (!data[SNP_SS_RUNNING_BIT])
      fail($sformatf("%s: no search running at the soft reset", where));
    apb.write(SNP_REG_CTRL, 32'd3, error);
    if (error) fail("CTRL soft reset write returned pslverr");
    do apb.read(SNP_REG_CTRL, data, error, 1'b1); while (data[SNP_CTRL_SOFT_RESET_BIT] && !error);

    // Access in the first cycle after the soft reset, then the block idle
    first_cycle_accesses($sformatf("a soft reset in %s", where), SNP_REG_DESC0, 32'h0000_0010);
    apb.read_ok(SNP_REG_CTRL, data);
    if (data != 32'd1)
      fail($sformatf("CTRL %08h after a soft reset in mid-search, expected 1", data));
    apb.read_ok(SNP_REG_SEARCH_STATUS, data);
    if (data[SNP_SS_RUNNING_BIT])
      fail($sformatf("SEARCH_STATUS %08h after a soft reset in mid-search", data));
    apb.read_ok(SNP_REG_QUEUE_STATUS, data);
    if (data[3:0] != 0 || !data[SNP_QS_EMPTY_BIT] || data[21:16] != 0)
      fail($sformatf("QUEUE_STATUS %08h after a soft reset in mid-search", data));

    // Push again the jobs whose time is still ahead
    push_jobs_ahead({where, ": "}, 1'b0, pushed);
  endtask

  // Search and SSB case: records bit-exact against the model and checked against the stimulus
  task automatic test_search();
    string         case_path;
    string         extra;
    string         action;
    bit     [31:0] data;
    bit            error;
    bit            truth_check;
    longint        action_at;
    int            expect_status;
    int            expect_correct;
    int            expect_cells;
    int            value;
    if (!$value$plusargs("case=%s", case_path)) begin
      fail("no +case= given");
      return;
    end
    if (!$value$plusargs("stim_set=%s", extra)) extra = "";
    if (!$value$plusargs("expect_status=%h", expect_status)) expect_status = 0;
    if (!$value$plusargs("search_action=%s", action)) action = "";
    if (!$value$plusargs("action_at=%d", action_at)) action_at = 0;
    if (!$value$plusargs("expect_correct=%d", expect_correct)) expect_correct = 0;
    if (!$value$plusargs("expect_cells=%d", expect_cells)) expect_cells = 0;
    truth_check = 1;
    if ($value$plusargs("truth_check=%d", value)) truth_check = value != 0;
    if (!generate_case(case_path, extra)) return;
    if (!trx.load({stim_path, ".pre"})) return;
    if (!board.load({stim_path, ".beats"})) return;
    if (!load_truth({stim_path, ".ssb"}, search_truth)) return;
    apply_modes();

    // Access in the first cycle after the hardware reset
    hardware_reset(8);
    apb.access(1'b0, SNP_REG_SEARCH_CFG, 32'd0, 4'd0, data, error, 1'b1);
    if (error || data != SNP_SEARCH_CFG_RESET)
      fail($sformatf(
           "SEARCH_CFG %08h error %0d in the first cycle after reset, expected %08h",
           data,
           error,
           SNP_SEARCH_CFG_RESET
           ));
    apb.read_ok(SNP_REG_SEARCH_PERIOD, data);
    if (data != 32'(SNP_SEARCH_PERIOD_RESET))
      fail($sformatf("SEARCH_PERIOD %0d after reset, expected %0d", data, SNP_SEARCH_PERIOD_RESET));
    start_models();
    search_watch_start();
    apply_setup({stim_path, ".setup"});

    // Mid-search actions
    if (action == "soft_reset") begin
      search_soft_reset(origin + action_at, "search");
    end else if (action != "") begin
      fail($sformatf("unknown +search_action=%s", action));
      return;
    end

    wait_idle(longint'(trx.count) * 12 + 400000, "search");
    wait_beats(longint'(trx.count) * 12 + 200000);
    check_meas(case_path, truth_check);
    finish_case(expect_status);
    if ($value$plusargs(
            "max_ber_ppm=%d", value
        ) && board.bits_checked > 0 &&
            board.bit_errors * 1000000 > longint'(value) * board.bits_checked)
      fail($sformatf(
           "%0d bit errors in %0d, limit %0d ppm", board.bit_errors, board.bits_checked, value));
    apb.read_ok(SNP_REG_SEARCH_STATUS, data);
    if (data[SNP_SS_RUNNING_BIT]) fail($sformatf("SEARCH_STATUS %08h at the end", data));
    note($sformatf(
         "search: %0d records, %0d agree with the stimulus, %0d distinct cells",
         search_records,
         search_correct,
         search_cells.size()
         ));
    if (search_correct < expect_correct)
      fail($sformatf(
           "stimulus %s: %0d records agree with the transmitted SSBs, expected at least %0d",
           case_path,
           search_correct,
           expect_correct
           ));
    if (search_cells.size() < expect_cells)
      fail($sformatf(
           "stimulus %s: %0d distinct cells found, expected %0d",
           case_path,
           search_cells.size(),
           expect_cells
           ));
    if ($value$plusargs("gain_windows=%d", value) && value != 0) check_gain_windows();
    check_gating();
    search_checks();
  endtask

  `include "tb_top_drx.svh"
  `include "tb_top_search.svh"
  `include "tb_top_equiv.svh"
  `include "tb_top_repeat.svh"

  initial begin
    // Assert the reset after time zero, so that every asynchronous reset sees an edge
    #1 rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("root=%s", root)) root = ".";
    if (!$value$plusargs("stim_out=%s", stim_prefix)) stim_prefix = "stim";
    stim_path = stim_prefix;
    $display("tb_top: test %s, seed %0d, cycle limit %0d", test, seed, max_cycles);

    trx   = new(trx_bus);
    apb   = new(apb_bus, trx);
    sink  = new(axis_bus);
    board = new(sink.beats, trx);
    apb.idle();
    trx_bus.strobe  = 1'b0;
    axis_bus.tready = 1'b0;
    equiv_start();

    case (test)
      "case": test_case();
      "registers": test_registers();
      "push_errors": test_push_errors();
      "late_job": test_late_job();
      "reset_idle": test_reset_idle();
      "soft_reset": test_soft_reset();
      "hardware_reset": test_hardware_reset();
      "search": test_search();
      "search_repeat": test_search_repeat();
      "drx": test_drx();
      default: fail($sformatf("unknown test '%s'", test));
    endcase

    repeat (20) @(posedge clk);
    equiv_finish();
    if (errors == 0) $display("TEST PASSED: %s after %0d cycles", test, cycle);
    else $display("TEST FAILED: %s, %0d errors", test, errors);
    $finish;
  end

endmodule

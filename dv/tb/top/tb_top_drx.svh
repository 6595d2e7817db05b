// DRX sleep tests

  bit     drx_watch_on = 0;
  int     drx_epoch = 0;
  int     drx_fall_slack = 4;
  longint drx_slept_seen = 0;
  int     drx_sleeps_checked = 0;
  int     drx_queued_falls = 0;
  int     drx_merged_wakes = 0;
  int     drx_sleep_accesses = 0;
  int     drx_sleep_extra_max = 0;
  bit     drx_refused             [int];
  longint drx_longest = 0;
  longint drx_falls               [$];
  longint drx_wakes               [$];
  int     drx_wake_causes         [$];
  int     drx_longest_g_rtl = 0;
  int     drx_longest_g_model = 0;
  int     drx_longest_slots = 0;

  bit     drx_loopback = 0;
  longint drx_gate_first          [2];
  bit     drx_gate_armed = 0;

  // First sample of a sleep at which the snp_fe and snp_fft gates are open
  always @(posedge clk) begin
    if (drx_gate_armed)
      for (int unit = 0; unit < 2; unit++)
      if (gate_state[unit] && drx_gate_first[unit] < 0) drx_gate_first[unit] = trx.captured;
  end

  function automatic int drx_lead(int unit);
    int value;
    void'(snp_model_top_reg_read(int'(unit < 2 ? SNP_REG_DRX_LEAD0 : SNP_REG_DRX_LEAD1), value));
    return unit % 2 == 0 ? value & 32'hFFFF : (value >> 16) & 32'hFFFF;
  endfunction

  function automatic int drx_max_lead();
    int largest = 0;
    for (int unit = 0; unit < 4; unit++) if (drx_lead(unit) > largest) largest = drx_lead(unit);
    return largest;
  endfunction

  // Gates of snp_fe and snp_fft open their own lead ahead of the dispatch, not before
  task automatic drx_check_leads(int sleep, longint dispatch);
    string names[2] = '{"snp_fe", "snp_fft"};
    longint expected;
    while (drx_now() < dispatch + 2) @(posedge clk);
    drx_gate_armed = 0;
    for (int unit = 0; unit < 2; unit++) begin
      if (drx_lead(unit) == 0) continue;
      expected = dispatch - longint'(drx_lead(unit));
      if (drx_gate_first[unit] < expected - 1 || drx_gate_first[unit] > expected + 1)
        fail($sformatf(
             "drx: sleep %0d: %s gate first open at sample %0d, expected its lead %0d before the dispatch at %0d, that is %0d",
             sleep,
             names[unit],
             drx_gate_first[unit],
             drx_lead(
                 unit
             ),
             dispatch,
             expected
             ));
      else
        note($sformatf(
             "drx: sleep %0d: %s gate opens at sample %0d, %0d before the dispatch",
             sleep,
             names[unit],
             drx_gate_first[unit],
             dispatch - drx_gate_first[unit]
             ));
    end
  endtask

  // Time of an access in samples: strobes accepted before its completing edge
  function automatic longint drx_now();
    return trx.captured;
  endfunction

  // One read or write, with the cycles it took beyond the one wait state of an awake block
  task automatic drx_access(bit write, bit [11:0] address, bit [31:0] wdata,
                            output bit [31:0] rdata, output int extra, input string where);
    longint started;
    bit     error;
    string  kind;
    int     served;
    kind = "read";
    if (write) kind = "write";
    apb.lock.get(1);
    started = cycle;

    // Keep the sleep polls out of the port trace, because a block without gating never sleeps
    trace_quiet = 1;
    apb.access(write, address, wdata, 4'hF, rdata, error, 1'b1);
    trace_quiet = 0;
    extra = int'(cycle - started) - 3;
    if (write) begin
      rdata = wdata;
      #1;
      apb.model_write(address, wdata, 4'hF, error);
    end
    apb.lock.put(1);

    // The loopback serves the DRX registers from the model, to check the testbench alone
    if (drx_loopback && address >= SNP_REG_DRX_CFG && address <= SNP_REG_DRX_SLEPT) begin
      error = 0;
      if (!write) void'(snp_model_top_reg_read(int'(address), served));
      if (!write) rdata = served;
    end

    // Report each refused address once, because the polls repeat it
    if (error && !drx_refused.exists({write, address})) begin
      drx_refused[{write, address}] = 1;
      fail($sformatf(
           "drx: %s %03h %s returned pslverr at sample %0d", kind, address, where, drx_now()));
    end
    if (extra > 64)
      fail($sformatf("drx: access to %03h %s took %0d cycles", address, where, extra + 3));
    if (extra > 0 && $test$plusargs("drx_single_wait"))
      fail($sformatf(
           "drx: %s %03h %s at sample %0d took %0d cycles beyond the single wait state",
           kind,
           address,
           where,
           drx_now(),
           extra
           ));
  endtask

  task automatic drx_read(bit [11:0] address, output bit [31:0] data, input string where);
    int extra;
    drx_access(1'b0, address, 32'd0, data, extra, where);
  endtask

  function automatic int drx_model_g();
    int value;
    void'(snp_model_top_reg_read(int'(SNP_REG_TRK_TIMING), value));
    return int'(shortint'(value[15:0]));
  endfunction

  task automatic drx_read_g(output int g);
    bit [31:0] word;
    drx_read(SNP_REG_TRK_TIMING, word, "TRK_TIMING");
    g = int'(shortint'(word[15:0]));
  endtask

  // Poll DRX_STATUS back to back until it reads the wanted value or the sample limit passes
  task automatic drx_poll(bit wanted, longint limit, output bit found, output longint at,
                          input string where);
    bit [31:0] status;
    int        extra;
    found = 0;
    at = -1;
    while (drx_now() <= limit) begin
      drx_access(1'b0, SNP_REG_DRX_STATUS, 32'd0, status, extra, where);
      if (status[SNP_DRX_ASLEEP_BIT]) begin
        drx_sleep_accesses++;
        if (extra > drx_sleep_extra_max) drx_sleep_extra_max = extra;
      end
      if (status[SNP_DRX_ASLEEP_BIT] == wanted) begin
        found = 1;
        at = drx_now();
        return;
      end
    end
  endtask

  // Follow one sleep of the model, merging wakes that fall asleep again at the same count
  task automatic drx_follow(inout int seen);
    longint        fall;
    longint        wake;
    longint        due;
    longint        rtl_fall;
    longint        rtl_wake;
    longint        next_probe;
    longint        expected;
    longint        slack;
    longint        next_fall;
    longint        next_wake;
    longint        first_fall;
    bit     [31:0] slept;
    bit     [31:0] status;
    bit            found;
    int            cause;
    int            next_cause;
    int            merged;
    int            epoch;
    int            g_rtl_fall;
    int            g_model_fall;
    int            g_rtl_wake;
    int            g_model_wake;
    epoch = drx_epoch;
    void'(snp_model_top_drx_interval(seen, fall, wake, cause));

    // A wake in the count of the fall leaves nothing to see
    if (wake == fall) begin
      seen++;
      return;
    end

    // Fall within the slack, placed exactly by DRX_SLEPT
    drx_poll(1'b1, fall + longint'(drx_fall_slack), found, rtl_fall, "at the fall");
    if (epoch != drx_epoch) return;
    if (!found) begin
      fail($sformatf(
           "drx: sleep %0d: model asleep from sample %0d, DRX_STATUS.ASLEEP still 0 at sample %0d (limit %0d samples)",
           seen,
           fall,
           drx_now(),
           drx_fall_slack
           ));
      seen++;
      return;
    end
    drx_read(SNP_REG_DRX_SLEPT, slept, "at the fall");
    rtl_fall = drx_now() - (longint'(slept) - drx_slept_seen);
    if (rtl_fall < fall - 1 || rtl_fall > fall + longint'(drx_fall_slack))
      fail($sformatf(
           "drx: sleep %0d: block asleep from sample %0d by DRX_SLEPT %0d (was %0d), model from sample %0d, allowed %0d to %0d",
           seen,
           rtl_fall,
           slept,
           drx_slept_seen,
           fall,
           fall - 1,
           fall + drx_fall_slack
           ));
    drx_falls.push_back(rtl_fall);
    drx_gate_first = '{-1, -1};
    drx_gate_armed = 1;
    drx_read_g(g_rtl_fall);
    g_model_fall = drx_model_g();
    note($sformatf(
         "drx: sleep %0d from sample %0d (model %0d), G %0d (model %0d), wake due at sample %0d",
         seen,
         rtl_fall,
         fall,
         g_rtl_fall,
         g_model_fall,
         snp_model_top_drx_wake_due()
         ));
    if (snp_model_top_drx_wake_due() >= 0) drx_queued_falls++;

    // Probe the sleep every 2,048 samples, then poll from two samples before the wake
    merged = 0;
    first_fall = fall;
    rtl_wake = -1;
    next_probe = drx_now() + 2048;
    forever begin
      @(posedge clk);
      if (epoch != drx_epoch || !drx_watch_on) return;
      void'(snp_model_top_drx_interval(seen, fall, wake, cause));
      if (wake >= 0) begin
        if (snp_model_top_drx_sleeps() > seen + 1) begin
          void'(snp_model_top_drx_interval(seen + 1, next_fall, next_wake, next_cause));
          if (next_fall == wake) begin
            merged++;
            drx_merged_wakes++;
            seen++;
            continue;
          end
        end
        break;
      end
      due = snp_model_top_drx_wake_due();
      if (due >= 0 && drx_now() + 2 >= due && rtl_wake < 0) begin
        drx_poll(1'b0, due + 2, found, rtl_wake, "before the wake");
        continue;
      end
      if (drx_now() >= next_probe) begin
        next_probe = drx_now() + 2048;
        drx_read(SNP_REG_DRX_STATUS, status, "in sleep");
        drx_read(SNP_REG_DRX_SLEPT, slept, "in sleep");
        expected = drx_slept_seen + drx_now() - rtl_fall;
        if (!status[SNP_DRX_ASLEEP_BIT] && snp_model_top_drx_asleep() && rtl_wake < 0)
          fail($sformatf(
               "drx: sleep %0d: DRX_STATUS %08h at sample %0d, model asleep since sample %0d",
               seen,
               status,
               drx_now(),
               fall
               ));
        slack = 1 + merged;
        if (snp_model_top_drx_asleep() && rtl_wake < 0 && (longint'(slept) > expected + slack
            || longint'(slept) < expected - slack))
          fail($sformatf(
               "drx: sleep %0d: DRX_SLEPT %0d at sample %0d, expected %0d (asleep from %0d, %0d before)",
               seen,
               slept,
               drx_now(),
               expected,
               rtl_fall,
               drx_slept_seen
               ));
      end
    end

    // Wake within a sample of the model, then the count of the whole sleep
    found = rtl_wake >= 0;
    if (!found) drx_poll(1'b0, wake + 2, found, rtl_wake, "at the wake");
    if (epoch != drx_epoch) return;
    if (!found) begin
      fail($sformatf(
           "drx: sleep %0d: model awake from sample %0d (cause %0d), DRX_STATUS.ASLEEP still 1 at sample %0d",
           seen,
           wake,
           cause,
           drx_now()
           ));
      seen++;
      return;
    end
    if (rtl_wake < wake - 1 || rtl_wake > wake + 1)
      fail($sformatf(
           "drx: sleep %0d: block awake at sample %0d, model wakes at sample %0d (cause %0d)",
           seen,
           rtl_wake,
           wake,
           cause
           ));
    drx_read(SNP_REG_DRX_SLEPT, slept, "after the wake");
    expected = drx_slept_seen + wake - rtl_fall;
    slack = 1 + merged;
    if (longint'(slept) > expected + slack || longint'(slept) < expected - slack)
      fail($sformatf(
           "drx: sleep %0d: DRX_SLEPT %0d after the wake, expected %0d (%0d before, asleep from sample %0d to the model wake at %0d, %0d wakes merged)",
           seen,
           slept,
           expected,
           drx_slept_seen,
           rtl_fall,
           wake,
           merged
           ));
    drx_read_g(g_rtl_wake);
    g_model_wake = drx_model_g();
    if (g_rtl_wake != g_model_wake || g_rtl_fall != g_model_fall)
      fail($sformatf(
           "drx: sleep %0d: G %0d at the fall and %0d after the wake, model %0d and %0d",
           seen,
           g_rtl_fall,
           g_rtl_wake,
           g_model_fall,
           g_model_wake
           ));
    note($sformatf(
         "drx: sleep %0d woke at sample %0d (model %0d, cause %0d), DRX_SLEPT %0d, G %0d to %0d",
         seen,
         rtl_wake,
         wake,
         cause,
         slept,
         g_rtl_fall,
         g_rtl_wake
         ));
    if (wake - first_fall > drx_longest) begin
      drx_longest = wake - first_fall;
      drx_longest_g_rtl = g_rtl_wake - g_rtl_fall;
      drx_longest_g_model = g_model_wake - g_model_fall;
      drx_longest_slots = drx_boundaries(first_fall, wake);
    end
    drx_slept_seen = longint'(slept);
    drx_wakes.push_back(rtl_wake);
    drx_wake_causes.push_back(cause);
    drx_sleeps_checked++;
    seen++;
    if (cause == 1 && !drx_loopback) drx_check_leads(seen - 1, wake + longint'(drx_max_lead()));
    drx_gate_armed = 0;
  endtask

  // Every sleep of the model checked on the block, started over by each hardware reset
  task automatic drx_watch();
    int seen;
    int epoch;
    seen  = 0;
    epoch = drx_epoch;
    while (drx_watch_on) begin
      @(posedge clk);
      if (in_reset || epoch != drx_epoch) begin
        seen = 0;
        epoch = drx_epoch;
        drx_slept_seen = 0;
        continue;
      end
      if (snp_model_top_drx_sleeps() > seen) drx_follow(seen);
    end
  endtask

  // Accesses back to back across a fall or a wake: a write, its read back and DRX_STATUS
  task automatic drx_apb_train(longint from, longint samples, string label, bit drx_off);
    bit [31:0] data;
    bit [31:0] value;
    bit        last_state;
    bit        first;
    int        extra;
    int        falls;
    int        wakes;
    int        accesses;
    int        longest;
    int        step;
    while (drx_now() < from) @(posedge clk);
    note($sformatf("drx: %s from sample %0d for %0d samples", label, from, samples));
    falls = 0;
    wakes = 0;
    accesses = 0;
    longest = 0;
    first = 1;
    last_state = 0;
    step = 0;
    while (drx_now() < from + samples) begin
      value = 32'(step % 16);
      step++;
      drx_access(1'b1, SNP_REG_IRQ_MASK, value, data, extra, label);
      if (extra > longest) longest = extra;
      drx_access(1'b0, SNP_REG_IRQ_MASK, 32'd0, data, extra, label);
      if (extra > longest) longest = extra;
      if (data != value)
        fail($sformatf(
             "drx: %s: IRQ_MASK reads %08h at sample %0d, written %08h in the access before",
             label,
             data,
             drx_now(),
             value
             ));
      accesses += 2;
      if (drx_off) continue;
      drx_access(1'b0, SNP_REG_DRX_STATUS, 32'd0, data, extra, label);
      if (extra > longest) longest = extra;
      accesses++;
      if (!first && data[SNP_DRX_ASLEEP_BIT] != last_state) begin
        if (data[SNP_DRX_ASLEEP_BIT]) falls++;
        else wakes++;
        note($sformatf(
             "drx: %s: DRX_STATUS.ASLEEP %0d from sample %0d, cycle %0d",
             label,
             data[SNP_DRX_ASLEEP_BIT],
             drx_now(),
             cycle
             ));
      end
      first = 0;
      last_state = data[SNP_DRX_ASLEEP_BIT];
    end
    apb.write_ok(SNP_REG_IRQ_MASK, 32'd0);
    note($sformatf(
         "drx: %s: %0d accesses, %0d falls and %0d wakes inside, longest access %0d cycles beyond one wait state",
         label,
         accesses,
         falls,
         wakes,
         longest
         ));
    if (falls + wakes == 0 && !drx_off)
      fail($sformatf(
           "drx: %s: no fall or wake between samples %0d and %0d, so no access met one",
           label,
           from,
           from + samples
           ));
  endtask

  // Two reads back to back in sleep, the second ending a number of cycles after the
  // edge that samples the strobe of a boundary sample (before it when negative)
  task automatic drx_edge_reads(longint sample, int offset);
    realtime   target;
    realtime   edge_time;
    bit [31:0] status;
    bit [31:0] slept;
    bit        error_status;
    bit        error_slept;
    int        done;
    int        rejected;
    while (trx.captured < sample - 2) @(posedge clk);
    #1;
    edge_time = trx.capture_time[sample-3] + 30 * clock_period;
    target = edge_time + offset * clock_period;

    // Hold the bus from here, so that no sleep poll moves the pair off its edge
    apb.lock.get(1);
    while ($realtime < target - 6 * clock_period - 1.0) @(posedge clk);
    trace_quiet = 1;
    apb.access(1'b0, SNP_REG_DRX_STATUS, 32'd0, 4'd0, status, error_status, 1'b1);
    apb.access(1'b0, SNP_REG_DRX_SLEPT, 32'd0, 4'd0, slept, error_slept, 1'b1);
    trace_quiet = 0;

    // Keep every other access away until the boundary has long settled
    while (trx.captured < sample + 20) @(posedge clk);
    apb.lock.put(1);
    if (error_status || error_slept)
      fail($sformatf("drx: reads at the boundary sample %0d returned pslverr", sample));
    if (abs_time(trx.capture_time[sample] - edge_time) > 1.0 || abs_time(apb.last_end - target) > 1.0)
      fail($sformatf(
           "drx: reads at the boundary sample %0d missed their edge: strobe at %0t, reads ended at %0t, wanted %0t",
           sample,
           trx.capture_time[sample],
           apb.last_end,
           target
           ));
    else if (!status[SNP_DRX_ASLEEP_BIT])
      fail($sformatf("drx: block awake at the boundary sample %0d, so the reads test no sleep", sample));
    else
      note($sformatf(
           "drx: reads in sleep ended %0d cycles from the strobe edge of the boundary sample %0d, DRX_SLEPT %0d",
           offset,
           sample,
           slept
           ));

    // Take the event of the job before, because the scene has more jobs than the FIFO depth
    drain_events(done, rejected);
    early_done += done;
    early_rejected += rejected;
  endtask

  // Read pairs at every other boundary, each at the next offset of a range of cycles
  task automatic drx_edge_sweep(string spec);
    int     first_slot;
    int     step;
    int     first_offset;
    int     last_offset;
    longint sample;
    if ($sscanf(spec, "%d:%d:%d:%d", first_slot, step, first_offset, last_offset) != 4) begin
      fail($sformatf("bad +drx_edge_reads '%s'", spec));
      return;
    end
    note($sformatf(
         "drx: read pairs from the boundary of slot %0d every %0d slots, %0d to %0d cycles from the strobe edge",
         first_slot,
         step,
         first_offset,
         last_offset
         ));
    for (int offset = first_offset; offset <= last_offset; offset++) begin
      sample = origin + longint'(timing) +
          longint'(first_slot + step * (offset - first_offset)) * longint'(SNP_SLOT_SAMPLES);
      drx_edge_reads(sample, offset);
    end
  endtask

  // DRX writes of a setup file given to the model alone, for the loopback
  function automatic void drx_model_setup(string path);
    int           source;
    string        line;
    string        kind;
    bit    [31:0] count;
    bit    [31:0] address;
    bit    [31:0] value;
    source = $fopen(path, "r");
    if (source == 0) begin
      fail($sformatf("drx: cannot read %s", path));
      return;
    end
    while ($fgets(
        line, source
    ) > 0) begin
      if ($sscanf(line, "%s", kind) != 1) continue;
      if (kind == "W" && $sscanf(
              line, "%s %h %h", kind, address, value
          ) == 3 && address[11:0] >= SNP_REG_DRX_CFG && address[11:0] <= SNP_REG_DRX_SLEPT)
        model_ok(snp_model_top_reg_write(int'(address), int'(value)), "top_reg_write");
      if (kind == "T" && $sscanf(
              line, "%s %h %h %h", kind, count, address, value
          ) == 4 && address[11:0] >= SNP_REG_DRX_CFG && address[11:0] <= SNP_REG_DRX_SLEPT)
        model_ok(snp_model_top_reg_write_at(longint'(count), int'(address), int'(value)),
                 "top_reg_write_at");
    end
    $fclose(source);
  endfunction

  // Copy of a setup file without the DRX registers, for runs of the same scene with DRX off
  function automatic string drx_strip_setup(string path);
    int    source;
    int    target;
    string line;
    string kind;
    string stripped;
    bit [31:0] word;
    bit [31:0] address;
    stripped = {path, ".nodrx"};
    source   = $fopen(path, "r");
    target   = $fopen(stripped, "w");
    if (source == 0 || target == 0) begin
      fail($sformatf("drx: cannot copy %s", path));
      return path;
    end
    while ($fgets(
        line, source
    ) > 0) begin
      address = 0;
      if ($sscanf(line, "%s", kind) != 1) continue;
      if (kind == "W") void'($sscanf(line, "%s %h", kind, address));
      else if (kind == "T" || kind == "C") void'($sscanf(line, "%s %h %h", kind, word, address));
      if (address[11:0] >= SNP_REG_DRX_CFG && address[11:0] <= SNP_REG_DRX_SLEPT) continue;
      $fwrite(target, "%s", line);
    end
    $fclose(source);
    $fclose(target);
    return stripped;
  endfunction

  // Soft reset while asleep, an access in its first cycle, then the jobs still ahead pushed again
  task automatic drx_soft_reset(longint at, bit drx_off);
    int        done;
    int        rejected;
    bit [31:0] data;
    bit        error;
    bit [31:0] later    [$][6];
    bit [15:0] mask;
    bit [63:0] start;
    while (drx_now() < at) @(posedge clk);

    // Events of the jobs already finished, which the soft reset keeps
    drain_events(done, rejected);
    data = 0;
    if (!drx_off) drx_read(SNP_REG_DRX_STATUS, data, "before the reset");
    note($sformatf("drx: soft reset at sample %0d, DRX_STATUS %08h", drx_now(), data));
    if (!data[SNP_DRX_ASLEEP_BIT] && !drx_off)
      fail($sformatf("drx: block awake at sample %0d, where the soft reset must meet a sleep", at));
    apb.write(SNP_REG_CTRL, 32'd3, error);
    if (error) fail("drx: CTRL soft reset write in sleep returned pslverr");
    do apb.read(SNP_REG_CTRL, data, error, 1'b1); while (data[SNP_CTRL_SOFT_RESET_BIT] && !error);
    if (error || data != 32'd1)
      fail($sformatf("drx: CTRL %08h error %0d after a soft reset in sleep", data, error));
    if (!drx_off && !drx_loopback) begin
      first_cycle_accesses("a soft reset in DRX sleep", SNP_REG_DRX_LEAD1, 32'h012C_0000);
      apb.read_ok(SNP_REG_DRX_CFG, data);
      if (data != 32'd1) fail($sformatf("drx: DRX_CFG %08h after a soft reset, expected 1", data));
    end else begin
      first_cycle_accesses("a soft reset", SNP_REG_DESC0, 32'h00C4_0003);
    end
    apb.read_ok(SNP_REG_QUEUE_STATUS, data);
    if (data[3:0] != 0 || !data[SNP_QS_EMPTY_BIT])
      fail($sformatf("drx: QUEUE_STATUS %08h after a soft reset in sleep", data));

    // Push again the jobs whose time is still ahead
    mask = 0;
    foreach (job_words[index]) begin
      start = {job_words[index][2], job_words[index][1]};
      if (longint'(start) > drx_now() + 1000) begin
        later.push_back(job_words[index]);
        mask[job_words[index][0][SNP_D0_TAG_LSB+:SNP_D0_TAG_W]] = 1'b1;
      end
    end
    if (later.size() == 0) fail("drx: no job is still ahead after the soft reset");
    board = new(sink.beats, trx);
    if (!board.load({stim_path, ".beats"}, mask)) return;
    job_words.delete();
    rejections = 0;
    foreach (later[index]) begin
      job_words.push_back(later[index]);
      board.format_symbols[later[index][0][7:4]] = later[index][0][SNP_D0_FORMAT_BIT];
      apb.push(later[index], error);
      if (error)
        fail($sformatf("drx: push of job %0d after the soft reset failed", later[index][0][7:4]));
    end
    note($sformatf("drx: %0d jobs pushed again after the soft reset", later.size()));

    // Count gate openings from the fall that follows, because a soft reset runs every unit clock
    if (!drx_off) begin
      do drx_read(SNP_REG_DRX_STATUS, data, "after the soft reset");
      while (!data[SNP_DRX_ASLEEP_BIT] && drx_now() < at + 100);
      if (!data[SNP_DRX_ASLEEP_BIT]) fail("drx: block still awake 100 samples after the soft reset");
      drx_gate_first = '{-1, -1};
    end
  endtask

  // Hardware reset while asleep, then the whole scene again from the new counter origin
  task automatic drx_hardware_reset(longint at, string setup_path, bit drx_off);
    bit [31:0] data;
    bit        error;
    while (drx_now() < at) @(posedge clk);
    data = 0;
    if (!drx_off) drx_read(SNP_REG_DRX_STATUS, data, "before the reset");
    note($sformatf("drx: hardware reset at sample %0d, DRX_STATUS %08h", drx_now(), data));
    if (!data[SNP_DRX_ASLEEP_BIT] && !drx_off)
      fail($sformatf(
           "drx: block awake at sample %0d, where the hardware reset must meet a sleep", at));
    drx_epoch++;
    reset_assert();
    repeat (12) @(posedge clk);
    reset_release();
    drx_epoch++;
    if (!drx_off && !drx_loopback) begin
      first_cycle_accesses("a hardware reset in DRX sleep", SNP_REG_DRX_SLEEP, 32'd4096);
      apb.read_ok(SNP_REG_DRX_CFG, data);
      if (data != 0) fail($sformatf("drx: DRX_CFG %08h after a hardware reset", data));
      apb.read_ok(SNP_REG_DRX_STATUS, data);
      if (data != 0) fail($sformatf("drx: DRX_STATUS %08h after a hardware reset", data));
      apb.read_ok(SNP_REG_DRX_SLEPT, data);
      if (data != 0) fail($sformatf("drx: DRX_SLEPT %0d after a hardware reset", data));
    end else begin
      first_cycle_accesses("a hardware reset", SNP_REG_IRQ_MASK, 32'd10);
    end
    if (!board.load({stim_path, ".beats"})) return;
    apply_setup(setup_path);
    if (drx_loopback) drx_model_setup({stim_path, ".setup"});
  endtask

  // Boundaries of the model after one sample and up to another
  function automatic int drx_boundaries(longint after, longint upto);
    longint sample;
    int     count;
    count = 0;
    for (int index = 0; snp_model_top_boundary(index, sample) == SNP_MODEL_OK; index++)
    if (sample > after && sample <= upto) count++;
    return count;
  endfunction

  // Drift of D across the longest sleep, against the injected offset over the slots it spans
  task automatic drx_check_drift();
    int  ppm;
    int  tolerance;
    real injected;
    if (!$value$plusargs("drx_drift_ppm=%d", ppm)) return;
    if (!$value$plusargs("drx_drift_tolerance=%d", tolerance)) tolerance = 3;

    // G moves only at boundaries, so the drift counts whole slots
    injected = -$itor(ppm) * 1.0e-6 * $itor(drx_longest_slots) * $itor(SNP_SLOT_SAMPLES);
    note($sformatf(
         "drx: longest sleep %0d samples over %0d boundaries, G moved %0d (model %0d), %0.1f samples at %0d ppm, limit %0d",
         drx_longest,
         drx_longest_slots,
         drx_longest_g_rtl,
         drx_longest_g_model,
         injected,
         ppm,
         tolerance
         ));
    if (drx_longest == 0) fail("drx: no sleep to measure the drift across");
    else if ($itor(
            drx_longest_g_rtl
        ) > injected + $itor(
            tolerance
        ) || $itor(
            drx_longest_g_rtl
        ) < injected - $itor(
            tolerance
        ))
      fail($sformatf(
           "drx: D moved %0d samples across a sleep of %0d samples and %0d boundaries, the offset of %0d ppm moves it %0.1f",
           drx_longest_g_rtl,
           drx_longest,
           drx_longest_slots,
           ppm,
           injected
           ));
  endtask

  // Awake time of each occasion, from a wake by the head job to the next fall
  task automatic drx_check_awake();
    int     limit;
    int     wanted;
    int     measured;
    longint awake;
    longint longest;
    if (!$value$plusargs("drx_awake_max=%d", limit)) return;
    if (!$value$plusargs("drx_awake_occasions=%d", wanted)) wanted = 1;
    measured = 0;
    longest  = 0;
    for (int index = 0; index < drx_wakes.size() && index + 1 < drx_falls.size(); index++) begin
      if (drx_wake_causes[index] != 1) continue;
      awake = drx_falls[index+1] - drx_wakes[index];
      measured++;
      if (awake > longest) longest = awake;
      note($sformatf(
           "drx: occasion %0d awake from sample %0d to %0d, %0d samples (%0.3f ms), limit %0d",
           measured,
           drx_wakes[index],
           drx_falls[index+1],
           awake,
           real'(awake) / real'(SNP_SLOT_SAMPLES),
           limit
           ));
      if (awake > longint'(limit))
        fail($sformatf(
             "drx: occasion %0d: awake for %0d samples from the wake at %0d to the fall at %0d, limit %0d",
             measured,
             awake,
             drx_wakes[index],
             drx_falls[index+1],
             limit
             ));
    end
    note($sformatf("drx: %0d occasions measured, longest awake %0d samples", measured, longest));
    if (measured < wanted)
      fail($sformatf(
           "drx: %0d occasions measured from a wake to a fall, expected %0d", measured, wanted));
  endtask

  // DRX scene: the data case or SSB checks, with every sleep followed against the model
  task automatic test_drx();
    string         case_path;
    string         extra;
    string         action;
    string         trains;
    string         setup_path;
    bit     [31:0] data;
    longint        action_at;
    longint        from;
    longint        samples;
    int            expect_status;
    int            min_sleeps;
    int            value;
    int            drx_off;
    bit            ssb_scene;
    string         item;
    if (!$value$plusargs("case=%s", case_path)) begin
      fail("no +case= given");
      return;
    end
    if (!$value$plusargs("stim_set=%s", extra)) extra = "";
    if (!$value$plusargs("expect_status=%h", expect_status)) expect_status = 0;
    if (!$value$plusargs("drx_action=%s", action)) action = "";
    if (!$value$plusargs("action_at=%d", action_at)) action_at = 0;
    if (!$value$plusargs("drx_min_sleeps=%d", min_sleeps)) min_sleeps = 1;
    if (!$value$plusargs("drx_fall_slack=%d", drx_fall_slack)) drx_fall_slack = 4;
    if (!$value$plusargs("drx_off=%d", drx_off)) drx_off = 0;
    if ($value$plusargs("drx_loopback=%d", value)) drx_loopback = value != 0;
    if (!$value$plusargs("drx_train=%s", trains)) trains = "";
    if (!generate_case(case_path, extra)) return;
    if (!trx.load({stim_path, ".pre"})) return;
    if (!board.load({stim_path, ".beats"})) return;
    ssb_scene = 0;
    value = $fopen({stim_path, ".ssb"}, "r");
    if (value != 0) begin
      ssb_scene = $fgets(item, value) > 0;
      $fclose(value);
    end
    if (ssb_scene && !load_truth({stim_path, ".ssb"}, search_truth)) return;
    apply_modes();
    hardware_reset(8);
    start_models();

    // The same scene with DRX left off checks everything else on a block without it
    setup_path = {stim_path, ".setup"};
    if (drx_off != 0 || drx_loopback) begin
      setup_path = drx_strip_setup(setup_path);
      if (drx_off != 0) min_sleeps = 0;
      note("drx: DRX registers left out of the setup");
    end
    search_watch_start();
    apply_setup(setup_path);
    if (drx_loopback) begin
      drx_model_setup({stim_path, ".setup"});
      note("drx: loopback, DRX registers served by the model");
    end
    if (drx_off == 0) begin
      drx_watch_on = 1;
      fork
        drx_watch();
      join_none
    end
    track_done = 1;
    if ($value$plusargs("track_slots=%d", track_slots)) begin
      track_done = 0;
      fork
        track_history(track_slots, "");
      join_none
    end

    // Access trains, given as start:samples after the origin, separated by commas
    item = "";
    for (int index = 0; index <= trains.len(); index++) begin
      if (index < trains.len() && trains[index] != ",") begin
        item = {item, trains.substr(index, index)};
        continue;
      end
      if (item.len() == 0) continue;
      if ($sscanf(item, "%d:%d", from, samples) != 2) begin
        fail($sformatf("bad +drx_train item '%s'", item));
        break;
      end
      drx_apb_train(origin + from, samples, $sformatf("train at %0d", from), drx_off != 0);
      item = "";
    end

    if ($value$plusargs("drx_edge_reads=%s", item)) drx_edge_sweep(item);

    // Resets in sleep
    if (action == "soft_reset") drx_soft_reset(origin + action_at, drx_off != 0);
    else if (action == "hardware_reset")
      drx_hardware_reset(origin + action_at, setup_path, drx_off != 0);
    else if (action != "") fail($sformatf("unknown +drx_action=%s", action));

    wait_idle(longint'(trx.count) * 12 + 400000, "drx");
    wait_beats(longint'(trx.count) * 12 + 200000);
    while (!track_done) @(posedge clk);
    drx_watch_on = 0;
    if (ssb_scene) check_meas(case_path, 1);
    finish_case(expect_status);
    if ($value$plusargs(
            "max_ber_ppm=%d", value
        ) && board.bits_checked > 0 &&
            board.bit_errors * 1000000 > longint'(value) * board.bits_checked)
      fail($sformatf(
           "%0d bit errors in %0d, limit %0d ppm", board.bit_errors, board.bits_checked, value));
    check_gating();
    check_track_targets();

    // Sleeps seen against the model and the minimum the test asks for
    if (drx_off == 0) begin
      drx_read(SNP_REG_DRX_SLEPT, data, "at the end");
      note($sformatf(
           "drx: %0d sleeps checked, %0d model sleeps, %0d wakes merged, DRX_SLEPT %0d, model %0d, %0d reads in sleep, longest %0d cycles beyond one wait state",
           drx_sleeps_checked,
           snp_model_top_drx_sleeps(),
           drx_merged_wakes,
           data,
           snp_model_top_drx_slept(),
           drx_sleep_accesses,
           drx_sleep_extra_max
           ));
      if (drx_sleeps_checked < min_sleeps)
        fail($sformatf(
             "drx: %0d sleeps checked, expected at least %0d", drx_sleeps_checked, min_sleeps));
      // The lead forbids a sleep before a queued job, and the queue may still
      // empty and sleep after the last job
      if (min_sleeps == 0 && drx_queued_falls != 0)
        fail($sformatf(
             "drx: %0d falls with a job queued, DRX_SLEPT %0d, where DRX_SLEEP.LEAD allows none",
             drx_queued_falls,
             data
             ));
      drx_check_drift();
      drx_check_awake();
    end
    search_checks();
  endtask

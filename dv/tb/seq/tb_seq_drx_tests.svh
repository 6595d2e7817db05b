// DRX sleep tests

bit     drx_asleep_q = 1'b0;
bit     psel_q = 1'b0;
longint drx_rise_cycle = -1;
longint drx_fall_cycle = -1;
longint drx_fall_count = -1;
longint psel_rise_cycle = -1;
longint drx_samples_asleep = 0;
longint fft_open_count = -1;
longint fe_first_index = -1;
longint pss_open_count = -1;
longint trk_open_count = -1;
longint job_count = -1;
bit     drx_watch_open = 1'b0;
int     drx_gate_faults = 0;
longint last_access_cycle = -100;

// Stand-in for the snp_fe search tap: one tap per sample that snp_fe is clocked for
always @(negedge clk) fe_pss_valid <= seq_smp_valid && seq_gate_fe;

// Stand-in for the snp_fe pipeline: busy for 14 cycles after each sample it is clocked for
bit fe_pipeline_on = 1'b0;
bit fe_pipeline_stuck = 1'b0;
int fe_pipeline_left = 0;
int drx_drain_feeds = 0;
longint drx_drain_cycle = -1;

always @(negedge clk) begin
  if (fe_pipeline_on) begin
    if (seq_smp_valid && seq_gate_fe) fe_pipeline_left = 14;
    else if (fe_pipeline_left > 0) fe_pipeline_left--;
    fe_idle = fe_pipeline_left == 0 && !fe_pipeline_stuck;
  end
end

always @(posedge clk) begin
  if (checking && u_seq.seq_drx_drain) begin
    if (drx_drain_cycle < 0) drx_drain_cycle = cycle;
    if (seq_smp_valid) drx_drain_feeds++;
  end
end

// Follow the sleep edges, the first gate openings and the samples asleep
always @(posedge clk) begin
  if (checking) begin
    if (seq_asleep && !drx_asleep_q) drx_rise_cycle = cycle;
    if (!seq_asleep && drx_asleep_q) begin
      drx_fall_cycle = cycle;
      drx_fall_count = seq_count;
    end
    if (apb_psel && !psel_q) psel_rise_cycle = cycle;
    if (seq_asleep && u_seq.seq_smp_accept) drx_samples_asleep++;
    if (seq_asleep && cfg_gating && !u_seq.seq_srst_busy && (seq_gate_fe || seq_gate_fft || seq_gate_buf || seq_gate_grid ||
                       seq_gate_rs || seq_gate_chest || seq_gate_eq || seq_gate_pss ||
                       seq_gate_sss || seq_gate_trk)) begin
      drx_gate_faults++;
      if (drx_gate_faults < 4) fail("a unit gate opened while the block sleeps");
    end
    if (apb_psel) last_access_cycle = cycle;
    if (seq_asleep && seq_gate_core && cycle > last_access_cycle + 4 &&
        cycle > drx_rise_cycle + 4) begin
      drx_gate_faults++;
      if (drx_gate_faults < 4) fail("sequencer core clocked in sleep without an access");
    end
    if (drx_watch_open) begin
      if (fft_open_count < 0 && seq_gate_fft) fft_open_count = seq_count;
      if (fe_first_index < 0 && seq_gate_fe && seq_smp_valid) fe_first_index = seq_smp_index;
      if (pss_open_count < 0 && seq_gate_pss) pss_open_count = seq_count;
      if (trk_open_count < 0 && seq_gate_trk) trk_open_count = seq_count;
      if (job_count < 0 && seq_job_valid) job_count = seq_count;
    end
  end
  drx_asleep_q = seq_asleep;
  psel_q = apb_psel;
end

// Configure DRX and gating
task automatic drx_setup(int sleep_lead, int lead_fe, int lead_fft, int lead_pss, int lead_trk);
  wr(GATE_CFG, 32'h1);
  wr(DRX_SLEEP, 32'(sleep_lead));
  wr(DRX_LEAD0, {16'(lead_fft), 16'(lead_fe)});
  wr(DRX_LEAD1, {16'(lead_trk), 16'(lead_pss)});
  wr(DRX_CFG, 32'h1);
endtask

// Wait for a sleep state, failing after a number of cycles
task automatic drx_wait(bit asleep, int limit, string what);
  int waited = 0;
  while (seq_asleep !== asleep && waited < limit) begin
    @(negedge clk);
    waited++;
  end
  if (seq_asleep !== asleep) fail($sformatf("%s: ASLEEP still %b after %0d cycles", what, !asleep, limit));
endtask

// Check that the block stays awake for a number of cycles
task automatic drx_stays_awake(int cycles, string what);
  repeat (cycles) begin
    @(posedge clk);
    if (seq_asleep) begin
      fail($sformatf("%s: fell asleep", what));
      return;
    end
  end
endtask

// Stage a descriptor and push it later with push_staged
task automatic stage(logic [191:0] desc);
  for (int w = 0; w < 6; w++) wr(DESC0 + 12'(4 * w), desc[32*w+:32]);
endtask

task automatic push_staged(logic [191:0] desc, string what);
  int expected;
  int join_bank;
  logic [31:0] rdata;
  bit err;
  expected = push_outcome(desc, join_bank);
  apb(1, PUSH, 32'h0, 4'hF, rdata, err);
  model_push(desc, expected, join_bank);
  if (err !== (expected != OUT_QUEUED && expected != OUT_JOIN))
    fail($sformatf("push %s: PSLVERR %b, expected outcome %0d", what, err, expected));
  $display("  cycle %0d: push %s outcome %0d", cycle, what, expected);
endtask

// ---------------------------------------------------------------------------
task automatic test_drx_entry();
  longint unsigned origin = 20000;
  longint unsigned t;
  logic [31:0] data;
  string names[9] = '{"fe", "fft", "grid", "rs", "chest", "eq", "pss", "sss", "trk"};

  $display("drx_entry: sleep with an empty queue, DRX_STATUS.ASLEEP");
  strobe_run = 1;
  start_timing(origin, 5, 300, 16383);
  drx_setup(2000, 0, 0, 0, 0);
  drx_wait(1, 200, "empty queue");
  check_rd(DRX_STATUS, 32'h1, "DRX_STATUS asleep");

  $display("drx_entry: DRX_CFG.ENABLE and GATE_CFG.GATING are both needed");
  wr(DRX_CFG, 32'h0);
  drx_wait(0, 4, "ENABLE clear");
  check_rd(DRX_STATUS, 32'h0, "DRX_STATUS awake");
  drx_stays_awake(200, "ENABLE clear");
  wr(GATE_CFG, 32'h0);
  wr(DRX_CFG, 32'h1);
  drx_stays_awake(200, "GATING clear");
  wr(GATE_CFG, 32'h1);
  drx_wait(1, 200, "GATING set");

  $display("drx_entry: every unit must be idle");
  for (int unit = 0; unit < 9; unit++) begin
    wr(DRX_CFG, 32'h0);
    drx_wait(0, 4, "ENABLE clear");
    @(negedge clk);
    case (unit)
      0: fe_idle = 1'b0;
      1: fft_idle = 1'b0;
      2: grid_idle = 1'b0;
      3: rs_idle = 1'b0;
      4: chest_idle = 1'b0;
      5: eq_idle = 1'b0;
      6: pss_idle = 1'b0;
      7: sss_idle = 1'b0;
      default: trk_idle = 1'b0;
    endcase
    wr(DRX_CFG, 32'h1);
    drx_stays_awake(300, {names[unit], " busy"});
    @(negedge clk);
    {fe_idle, fft_idle, grid_idle, rs_idle, chest_idle, eq_idle, pss_idle, sss_idle, trk_idle} =
        '1;
    drx_wait(1, 50, {names[unit], " idle again"});
  end

  $display("drx_entry: the head job must be more than DRX_SLEEP.LEAD away");
  wr(DRX_CFG, 32'h0);
  t = model_s_next + 2 * SLOT;
  push_expect(make_desc(PDSCH, 1, t, 0, 14), OUT_QUEUED, "PDSCH two slots ahead");
  wait_count(t + 5 - 300 - 2000 - 100);
  wr(DRX_CFG, 32'h1);
  drx_wait(1, 200, "head 2,100 samples away");
  wr(DRX_CFG, 32'h0);
  wait_count(t + 5 - 300 - 2000 + 20);
  wr(DRX_CFG, 32'h1);
  drx_stays_awake(400, "head 1,980 samples away");

  $display("drx_entry: no sleep with a slot in flight");
  while (!seq_job_valid) @(posedge clk);
  while (seq_slots == 0) @(posedge clk);
  drx_stays_awake(100, "slot in flight");
  drain(3 * SLOT);
  drx_wait(1, 2 * SLOT * 10, "after the slot");
  if (drx_gate_faults != 0) fail("unit gates opened in sleep");
endtask

// ---------------------------------------------------------------------------
// One sleep that ends on the timer, with the given unit leads
task automatic drx_timer_case(int lead_fe, int lead_fft, int lead_pss, int lead_trk, int tag);
  longint unsigned t;
  longint head_time;
  longint wake;
  int max_lead;

  max_lead = lead_fe;
  if (lead_fft > max_lead) max_lead = lead_fft;
  if (lead_pss > max_lead) max_lead = lead_pss;
  if (lead_trk > max_lead) max_lead = lead_trk;
  $display("drx_wake: leads fe %0d fft %0d pss %0d trk %0d", lead_fe, lead_fft, lead_pss,
           lead_trk);
  wr(DRX_LEAD0, {16'(lead_fft), 16'(lead_fe)});
  wr(DRX_LEAD1, {16'(lead_trk), 16'(lead_pss)});
  t = model_s_next + 3 * SLOT;
  push_expect(make_desc(PDSCH, tag, t, 0, 14), OUT_QUEUED, "PDSCH three slots ahead");
  head_time = longint'(t) + model_d_total() - model_lead;
  wake = head_time - max_lead;
  // The last job slot keeps the block awake up to the boundary two slots on
  drx_wait(1, 2 * SLOT * 10, "after the push");
  fft_open_count = -1;
  fe_first_index = -1;
  pss_open_count = -1;
  trk_open_count = -1;
  job_count = -1;
  drx_watch_open = 1;
  while (seq_asleep) @(posedge clk);
  @(negedge clk);
  if (drx_fall_count != wake)
    fail($sformatf("woke at count %0d, expected %0d", drx_fall_count, wake));
  while (job_count < 0) @(posedge clk);
  repeat (20) @(posedge clk);
  drx_watch_open = 0;
  if (job_count != head_time) fail($sformatf("dispatch at %0d, expected %0d", job_count, head_time));
  if (lead_fft != 0 && fft_open_count != head_time - lead_fft)
    fail($sformatf("snp_fft opened at %0d, expected %0d", fft_open_count, head_time - lead_fft));
  if (lead_fft == 0 && fft_open_count >= 0 && fft_open_count < head_time)
    fail($sformatf("snp_fft with a zero lead opened at %0d before the dispatch", fft_open_count));
  if (lead_fe != 0 && fe_first_index != head_time - lead_fe)
    fail($sformatf("first snp_fe sample %0d, expected %0d", fe_first_index, head_time - lead_fe));
  if (lead_fe == 0 && fe_first_index < head_time)
    fail($sformatf("snp_fe with a zero lead took sample %0d before the dispatch", fe_first_index));
  if (pss_open_count >= 0 && pss_open_count < head_time - lead_pss && pss_open_count < head_time)
    fail($sformatf("snp_pss opened at %0d before its lead", pss_open_count));
  if (trk_open_count >= 0 && trk_open_count < head_time - lead_trk && trk_open_count < head_time)
    fail($sformatf("snp_trk opened at %0d before its lead", trk_open_count));
  drain(3 * SLOT);
endtask

task automatic test_drx_wake();
  longint unsigned origin = 20000;

  strobe_run = 1;
  start_timing(origin, 5, 300, 2000);
  drx_setup(2000, 0, 0, 0, 0);
  drx_timer_case(600, 200, 0, 0, 1);
  drx_timer_case(0, 1000, 300, 50, 2);
  drx_timer_case(0, 0, 0, 0, 3);
  drx_timer_case(150, 150, 4000, 7000, 4);
  if (drx_gate_faults != 0) fail("unit gates opened in sleep");
endtask

// ---------------------------------------------------------------------------
task automatic test_drx_push_enable();
  longint unsigned origin = 20000;
  longint unsigned t;
  longint pushed;

  $display("drx_push_enable: a push wakes the block, which sleeps again");
  strobe_run = 1;
  start_timing(origin, 0, 300, 2000);
  drx_setup(1000, 100, 100, 0, 0);
  drx_wait(1, 200, "empty queue");

  $display("drx_push_enable: a soft reset wakes the block");
  wr(CTRL, 32'h3);
  model_srst_busy = 1;
  repeat (4) @(negedge clk);
  if (seq_asleep) fail("asleep four cycles after the soft reset was written");
  while (seq_srst) @(posedge clk);
  model_last_valid = 0;
  model_srst_busy = 0;
  drx_wait(1, 200, "after the soft reset");

  t = model_s_next + 4 * SLOT;
  stage(make_desc(PDSCH, 1, t, 0, 14));
  if (!seq_asleep) fail("awake before the push");
  push_staged(make_desc(PDSCH, 1, t, 0, 14), "PDSCH while asleep");
  pushed = cycle;
  if (!(drx_fall_cycle > drx_rise_cycle && drx_fall_cycle <= pushed))
    fail("the push did not wake the block");
  drx_wait(1, 100, "after the push");

  $display("drx_push_enable: a push behind the head wakes the block too");
  stage(make_desc(PDSCH, 2, t + SLOT, 0, 14));
  push_staged(make_desc(PDSCH, 2, t + SLOT, 0, 14), "second PDSCH while asleep");
  if (!(drx_fall_cycle > drx_rise_cycle)) fail("the second push did not wake the block");
  drx_wait(1, 100, "after the second push");

  $display("drx_push_enable: clearing DRX_CFG.ENABLE wakes the block");
  wr(DRX_CFG, 32'h0);
  @(posedge clk);
  @(negedge clk);
  if (seq_asleep) fail("asleep a cycle after the ENABLE clear completed");
  drx_stays_awake(300, "ENABLE clear");
  wr(DRX_CFG, 32'h1);
  drx_wait(1, 100, "ENABLE set again");

  $display("drx_push_enable: clearing GATE_CFG.GATING wakes the block");
  wr(GATE_CFG, 32'h0);
  @(posedge clk);
  @(negedge clk);
  if (seq_asleep) fail("asleep a cycle after the GATING clear completed");
  wr(GATE_CFG, 32'h1);
  drain(12 * SLOT);
  if (drx_gate_faults != 0) fail("unit gates opened in sleep");
endtask

// ---------------------------------------------------------------------------
// Release the one busy unit at a known edge and start an access at an offset
// from the cycle the block falls asleep, then check the access and the sleep.
task automatic drx_access_case(int offset, bit do_push, longint unsigned t, int calibration,
                               string what);
  logic [31:0] data;
  bit err;
  longint release_cycle;
  longint base;
  wr(DRX_CFG, 32'h0);
  drx_wait(0, 4, "ENABLE clear");
  @(negedge clk);
  trk_idle = 1'b0;
  wr(DRX_CFG, 32'h1);
  if (do_push) stage(make_desc(PDSCH, 9, t, 0, 14));
  repeat (20) @(negedge clk);
  base = cycle;
  release_cycle = base + 3;
  fork
    begin
      while (cycle < release_cycle) @(negedge clk);
      trk_idle = 1'b1;
    end
    begin
      while (cycle < release_cycle + calibration + offset - 1) @(negedge clk);
      if (do_push) begin
        push_staged(make_desc(PDSCH, 9, t, 0, 14), what);
      end else begin
        apb(0, DRX_STATUS, 0, 0, data, err);
        if (err) fail($sformatf("%s: PSLVERR", what));
      end
    end
  join
  if (drx_rise_cycle != release_cycle + calibration)
    fail($sformatf("%s: asleep at %0d, expected %0d", what, drx_rise_cycle,
                   release_cycle + calibration));
  if (psel_rise_cycle != drx_rise_cycle + offset)
    fail($sformatf("%s: PSEL at %0d, sleep at %0d, offset %0d wanted", what, psel_rise_cycle,
                   drx_rise_cycle, offset));
  $display("  cycle %0d: %s, PSEL %0d cycles from sleep entry", cycle, what,
           psel_rise_cycle - drx_rise_cycle);
endtask

task automatic test_drx_apb();
  longint unsigned origin = 20000;
  longint unsigned t;
  longint release_cycle;
  int calibration;
  logic [31:0] data;

  strobe_run = 1;
  start_timing(origin, 0, 300, 2000);
  drx_setup(1000, 0, 0, 0, 0);
  drx_wait(1, 200, "empty queue");

  $display("drx_apb: reads and writes during sleep take one wait state");
  check_rd(DRX_STATUS, 32'h1, "DRX_STATUS in sleep");
  wr(IRQ_MASK, 32'h5);
  check_rd(IRQ_MASK, 32'h5, "IRQ_MASK written in sleep");
  wr(TIMING, 32'h3);
  check_rd(TIMING, 32'h3, "TIMING written in sleep");
  if (!seq_asleep) fail("an access woke the block");

  $display("drx_apb: entry delay from the last busy unit");
  wr(DRX_CFG, 32'h0);
  drx_wait(0, 4, "ENABLE clear");
  @(negedge clk);
  trk_idle = 1'b0;
  wr(DRX_CFG, 32'h1);
  repeat (20) @(negedge clk);
  trk_idle = 1'b1;
  release_cycle = cycle;
  drx_wait(1, 50, "calibration");
  @(negedge clk);
  calibration = int'(drx_rise_cycle - release_cycle);
  $display("  sleep %0d cycles after the unit goes idle", calibration);

  drx_access_case(-1, 0, 0, calibration, "read starting the cycle before sleep");
  drx_access_case(0, 0, 0, calibration, "read starting in the first cycle of sleep");
  drx_access_case(1, 0, 0, calibration, "read starting in the second cycle of sleep");
  t = model_s_next + 4 * SLOT;
  drx_access_case(-1, 1, t, calibration, "push starting the cycle before sleep");
  drx_wait(1, 100, "after the push");
  check_rd(QUEUE_STATUS, 32'h1, "queue after a push at sleep entry");
  drx_access_case(0, 1, t + SLOT, calibration, "push starting in the first cycle of sleep");
  drx_wait(1, 100, "after the second push");
  check_rd(QUEUE_STATUS, 32'h2, "queue after a push in sleep");

  $display("drx_apb: accesses while the block wakes");
  wr(DRX_LEAD0, 32'd800);
  while (seq_asleep) @(posedge clk);
  @(negedge clk);
  check_rd(QUEUE_STATUS, 32'h2, "QUEUE_STATUS while waking");
  rd(COUNT_LO, data);
  if (data < 32'(t) - 300 - 800) fail("woke early");
  drain(8 * SLOT);
  if (drx_gate_faults != 0) fail("unit gates opened in sleep");
endtask

// ---------------------------------------------------------------------------
task automatic test_drx_slept();
  longint unsigned origin = 20000;
  logic [31:0] data;
  longint slept_before;

  $display("drx_slept: DRX_SLEPT counts samples asleep");
  strobe_run = 1;
  start_timing(origin, 0, 300, 2000);
  drx_samples_asleep = 0;
  drx_setup(1000, 0, 0, 0, 0);
  drx_wait(1, 200, "empty queue");
  wait_samples(500);
  wr(DRX_CFG, 32'h0);
  repeat (3) @(posedge clk);
  rd(DRX_SLEPT, data);
  if (longint'(data) != drx_samples_asleep)
    fail($sformatf("DRX_SLEPT %0d, counted %0d", data, drx_samples_asleep));
  slept_before = drx_samples_asleep;
  wait_samples(200);
  check_rd(DRX_SLEPT, 32'(slept_before), "DRX_SLEPT holds while awake");
  wr(DRX_CFG, 32'h1);
  drx_wait(1, 200, "second sleep");
  wait_samples(300);
  wr(DRX_CFG, 32'h0);
  repeat (3) @(posedge clk);
  rd(DRX_SLEPT, data);
  if (longint'(data) != drx_samples_asleep)
    fail($sformatf("DRX_SLEPT %0d over two sleeps, counted %0d", data, drx_samples_asleep));

  $display("drx_slept: saturation at 2^32 - 1 from a preset count");
  $assertoff(0, u_seq.u_drx.u_snp_seq_drx_sva);
  @(negedge clk);
  force u_seq.u_drx.seq_drx_slept = 32'hFFFF_FFF0;
  @(negedge clk);
  release u_seq.u_drx.seq_drx_slept;
  @(negedge clk);
  $asserton(0, u_seq.u_drx.u_snp_seq_drx_sva);
  check_rd(DRX_SLEPT, 32'hFFFF_FFF0, "preset DRX_SLEPT");
  wr(DRX_CFG, 32'h1);
  drx_wait(1, 200, "third sleep");
  wait_samples(40);
  check_rd(DRX_SLEPT, 32'hFFFF_FFFF, "DRX_SLEPT saturated");
  wait_samples(20);
  check_rd(DRX_SLEPT, 32'hFFFF_FFFF, "DRX_SLEPT stays saturated");
endtask

// ---------------------------------------------------------------------------
task automatic test_drx_ram_sleep();
  longint unsigned origin = 20000;
  longint unsigned t;
  int low_seen[7];
  int high_in_job[7];

  $display("drx_ram_sleep: every group awake with gating off");
  strobe_run = 1;
  start_timing(origin, 0, 300, 2000);
  repeat (20) @(posedge clk);
  if (seq_ram_sleep !== 7'd0) fail($sformatf("RAM sleep %b with gating off", seq_ram_sleep));

  $display("drx_ram_sleep: every group asleep with gating on and no work");
  wr(GATE_CFG, 32'h1);
  repeat (5) @(posedge clk);
  if (seq_ram_sleep !== 7'h7F) fail($sformatf("RAM sleep %b idle with gating on", seq_ram_sleep));

  $display("drx_ram_sleep: a job wakes its groups from the dispatch to its release");
  t = model_s_next + 2 * SLOT;
  push_expect(make_desc(PDSCH, 1, t, 0, 14), OUT_QUEUED, "PDSCH");
  while (!seq_job_valid) @(posedge clk);
  foreach (low_seen[g]) begin
    low_seen[g] = 0;
    high_in_job[g] = 0;
  end
  repeat (3) @(posedge clk);
  while (seq_slots != 0) begin
    for (int g = 0; g < 7; g++) begin
      if (!seq_ram_sleep[g]) low_seen[g]++;
      if (seq_ram_sleep[g] && g != 4) high_in_job[g]++;
    end
    @(posedge clk);
  end
  for (int g = 0; g < 7; g++) begin
    if (g != 4 && low_seen[g] == 0) fail($sformatf("RAM group %0d never woke for the job", g));
    if (high_in_job[g] != 0)
      fail($sformatf("RAM group %0d asleep for %0d cycles of the job", g, high_in_job[g]));
  end
  if (!seq_ram_sleep[4]) fail("pss RAM woken by a PDSCH job");
  drain(2 * SLOT);
  repeat (5) @(posedge clk);
  if (seq_ram_sleep !== 7'h7F) fail($sformatf("RAM sleep %b after the job", seq_ram_sleep));

  $display("drx_ram_sleep: every group asleep during DRX sleep");
  drx_setup(1000, 0, 0, 0, 0);
  drx_wait(1, 2 * SLOT * 10, "DRX sleep");
  repeat (100) begin
    @(posedge clk);
    if (seq_ram_sleep !== 7'h7F) fail($sformatf("RAM sleep %b in DRX sleep", seq_ram_sleep));
  end
endtask

// ---------------------------------------------------------------------------
task automatic test_drx_drift();
  longint unsigned origin = 20000;
  longint unsigned t;
  int g_before;
  logic [31:0] data;

  $display("drx_drift: sample-clock rate 1/1000 moves D through a sleep of six slots");
  strobe_run = 1;
  start_timing(origin, -4, 300, 2000, 2);
  wr(TRK_CFG, 32'h2);
  track_checks = 1;
  next_slot();
  next_slot();
  drive_meas(cur_slot - 1, 0, 1, 0, 0, 32'sd4294967, 0, 0);
  repeat (3) next_slot(200);
  rd(TRK_TIMING, data);
  g_before = $signed(data[15:0]);
  t = model_s_next + 7 * SLOT;
  push_expect(make_desc(PDSCH, 1, t, 0, 14), OUT_QUEUED, "PDSCH after the sleep");
  drx_setup(2000, 500, 500, 0, 0);
  drx_wait(1, 400, "sleep");
  while (seq_asleep) @(posedge clk);
  @(negedge clk);
  rd(TRK_TIMING, data);
  if ($signed(data[15:0]) - g_before < 40)
    fail($sformatf("G moved by %0d over the sleep", $signed(data[15:0]) - g_before));
  if (drx_fall_count != longint'(t) + model_d_total() - 300 - 500)
    fail($sformatf("woke at %0d, expected %0d with the drifted D", drx_fall_count,
                   longint'(t) + model_d_total() - 300 - 500));
  drain(3 * SLOT);
  if (missing_pulses != 0) fail("MEAS_MISSING through the sleep");
endtask

// ---------------------------------------------------------------------------
task automatic test_drx_loop_held();
  longint unsigned origin = 20000;
  longint unsigned t;
  int first;
  int slept_in;

  $display("drx_loop_held: the drain starts after the report, before the boundary that applies it");
  strobe_run = 1;
  start_timing(origin, 0, 300, 2000);
  wr(TRK_CFG, 32'h1);
  track_checks = 1;
  t = model_s_next + SLOT;
  push_expect(make_desc(PDSCH, 1, t, 0, 14), OUT_QUEUED, "PDSCH");

  // Stand in for snp_trk, busy from the slot until its report
  @(negedge clk);
  trk_idle = 1'b0;
  drx_setup(2000, 0, 0, 0, 0);
  next_slot();
  while (!model_slot[0].started && !model_slot[1].started) next_slot();
  first = cur_slot;
  next_slot(4096);
  if (seq_asleep) fail("asleep with snp_trk busy");
  drive_meas(first, 1, 0, 0, 32'sh0000_4000, 0, 0, 0);
  @(negedge clk);
  trk_idle = 1'b1;

  // Sleep within the slot of the report
  drx_wait(1, 400, "report written");
  slept_in = cur_slot;
  $display("  cycle %0d: asleep in slot %0d, measured slot %0d", cycle, slept_in, first);
  if (slept_in != first + 1) fail($sformatf("asleep in slot %0d, expected %0d", slept_in, first + 1));
  if (seq_trk_freq !== 32'd0) fail("frequency applied before its boundary");

  // Apply the held update at the boundary in sleep
  next_slot(100);
  if (!seq_asleep) fail("woke at the boundary that applies the update");
  if (cur_slot != first + 2) fail($sformatf("in slot %0d, expected %0d", cur_slot, first + 2));
  check_rd(TRK_FREQ, 32'h0000_4000, "TRK_FREQ applied in sleep at slot n + 2");
  if (seq_nco_inc !== cfg_nco_inc + 32'h0000_4000) fail("seq_nco_inc not updated in sleep");
  if (!seq_asleep) fail("the read woke the block");
  next_slot(100);
  if (missing_pulses != 0) fail("MEAS_MISSING through the sleep");
  if (drx_gate_faults != 0) fail("unit gates opened in sleep");
endtask

// ---------------------------------------------------------------------------
task automatic test_drx_drain();
  longint unsigned origin = 20000;
  longint drained;

  $display("drx_drain: a front end that is never idle while samples flow");
  strobe_run = 1;
  start_timing(origin, 0, 300, 2000);
  fe_pipeline_on = 1'b1;
  repeat (100) @(negedge clk);
  if (fe_idle && fe_pipeline_left == 0) fail("stand-in front end idle while samples flow");
  drx_setup(1000, 0, 0, 0, 0);
  drx_wait(1, 200, "front end drained");
  if (drx_drain_cycle < 0) fail("fell asleep without draining the front end");
  drained = cycle - drx_drain_cycle;
  $display("  drained in %0d cycles", drained);
  if (drained > 20) fail($sformatf("drain took %0d cycles, at most 20 expected", drained));
  if (drx_drain_feeds != 0) fail($sformatf("%0d samples reached snp_fe while draining", drx_drain_feeds));

  $display("drx_drain: a clear of DRX_CFG.ENABLE ends the drain");
  wr(DRX_CFG, 32'h0);
  drx_wait(0, 4, "ENABLE clear");
  repeat (100) @(negedge clk);
  @(negedge clk);
  fe_pipeline_stuck = 1'b1;
  drx_drain_cycle = -1;
  wr(DRX_CFG, 32'h1);
  while (!u_seq.seq_drx_drain) @(negedge clk);
  repeat (50) @(negedge clk);
  if (seq_asleep) fail("asleep with the front end busy");
  wr(DRX_CFG, 32'h0);
  repeat (3) @(negedge clk);
  if (u_seq.seq_drx_drain) fail("still draining after the ENABLE clear");
  drx_stays_awake(100, "ENABLE clear while draining");
  if (fe_pipeline_left == 0) fail("samples did not reach snp_fe after the drain ended");

  $display("drx_drain: a push of a far job keeps the feed stopped");
  wr(DRX_CFG, 32'h1);
  while (!u_seq.seq_drx_drain) @(negedge clk);
  push_expect(make_desc(PDSCH, 1, model_s_next + 4 * SLOT, 0, 14), OUT_QUEUED, "PDSCH while draining");
  repeat (20) @(negedge clk);
  if (seq_asleep) fail("asleep with the front end busy after the push");
  if (!u_seq.seq_drx_drain) fail("the push ended the drain for a far head");
  @(negedge clk);
  fe_pipeline_stuck = 1'b0;
  drx_wait(1, 200, "front end released");
  if (drx_drain_feeds != 0) fail($sformatf("%0d samples reached snp_fe while draining", drx_drain_feeds));
  drain(10 * SLOT);
  if (drx_gate_faults != 0) fail("unit gates opened in sleep");
  fe_pipeline_on = 1'b0;
  fe_idle = 1'b1;
endtask

// ---------------------------------------------------------------------------
// The count and increment sum of the samples snp_fe does not take, followed
// from NCO_INC writes and the commits at the model's boundaries. Tracking is
// off, so the active increment is NCO_INC.
bit          nco_watch = 1'b0;
logic [31:0] nco_pending = '0;
logic [31:0] nco_active = '0;
int          nco_untaken = 0;
logic [31:0] nco_sum = '0;
int          nco_deliveries = 0;
int          nco_largest = 0;
int          nco_saturated = 0;
longint      nco_untaken_total = 0;

always @(negedge clk) begin
  if (checking && nco_watch) begin
    if (expect_valid) begin
      if (expect_boundary) nco_active = nco_pending;
      if (seq_smp_valid) begin
        if (seq_smp_skip !== 10'(nco_untaken > 1023 ? 1023 : nco_untaken) ||
            seq_smp_skip_phase !== nco_sum)
          fail($sformatf(
               "sample %0d passed with %0d untaken and sum %08h, expected %0d and %08h",
               seq_smp_index,
               seq_smp_skip,
               seq_smp_skip_phase,
               nco_untaken,
               nco_sum
               ));
        if (nco_untaken != 0) begin
          nco_deliveries++;
          if (nco_untaken > nco_largest) nco_largest = nco_untaken;
          if (nco_untaken > 1023) nco_saturated++;
          $display("  cycle %0d: sample %0d takes %0d untaken samples, sum %08h", cycle,
                   seq_smp_index, nco_untaken, nco_sum);
        end
        nco_untaken = 0;
        nco_sum = '0;
      end else begin
        nco_untaken++;
        nco_untaken_total++;
        nco_sum = nco_sum + nco_active;
      end
    end
    if (apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr && apb_paddr == NCO_INC)
      for (int b = 0; b < 4; b++) if (apb_pstrb[b]) nco_pending[8*b+:8] = apb_pwdata[8*b+:8];
  end
end

// Write NCO_INC in the middle of the slot after the next boundary
task automatic nco_write_mid_slot(logic [31:0] value);
  wait_count(longint'(model_s_next) + model_d_total() + SLOT / 2);
  wr(NCO_INC, value);
  $display("  cycle %0d: NCO_INC %08h written at count %0d", cycle, value, seq_count);
endtask

task automatic test_drx_nco();
  longint unsigned origin = 20000;
  longint unsigned t;
  longint sleep_drain;

  $display("drx_nco: increments of the samples snp_fe does not take");
  strobe_run = 1;
  start_timing(origin, 0, 300, 2000);
  nco_watch = 1'b1;
  fe_pipeline_on = 1'b1;
  nco_write_mid_slot(32'h0290_0000);
  nco_write_mid_slot(32'hF910_FEDD);

  $display("drx_nco: a drain, then a sleep over two boundaries with new increments");
  drx_setup(1000, 150, 150, 0, 0);
  drx_wait(1, 200, "front end drained");
  sleep_drain = nco_untaken;
  if (sleep_drain == 0) fail("fell asleep without a sample left out");
  nco_write_mid_slot(32'h1234_5678);
  nco_write_mid_slot(32'h0000_7001);
  if (!seq_asleep) fail("awake before the push");

  $display("drx_nco: a push wakes the block, which sleeps again without taking a sample");
  t = model_s_next + 6 * SLOT;
  stage(make_desc(PDSCH, 1, t, 0, 14));
  push_staged(make_desc(PDSCH, 1, t, 0, 14), "PDSCH while asleep");
  drx_wait(1, 100, "after the push");
  if (nco_deliveries != 0) fail("snp_fe took a sample around the push");

  $display("drx_nco: a soft reset in the middle of the sleep");
  wr(CTRL, 32'h3);
  model_srst_busy = 1;
  repeat (4) @(negedge clk);
  while (seq_srst) @(posedge clk);
  model_srst_busy = 0;
  model_last_valid = 0;
  model_queue.delete();
  repeat (40) @(negedge clk);
  if (nco_deliveries != 1 || nco_saturated != 1)
    fail($sformatf("%0d deliveries, %0d of a saturated count, after the soft reset, expected 1",
                   nco_deliveries, nco_saturated));
  drx_wait(1, 200, "after the soft reset");
  nco_write_mid_slot(32'hFFFF_FEFF);

  $display("drx_nco: a wake at the snp_fe lead");
  t = model_s_next + 3 * SLOT;
  push_expect(make_desc(PDSCH, 2, t, 0, 14), OUT_QUEUED, "PDSCH three slots ahead");
  drx_wait(1, 100, "after the push");
  while (seq_asleep) @(posedge clk);
  while (nco_saturated < 2) @(posedge clk);
  drain(4 * SLOT);
  $display("drx_nco: %0d deliveries, %0d samples not taken, largest run %0d, %0d saturated",
           nco_deliveries, nco_untaken_total, nco_largest, nco_saturated);
  if (nco_saturated < 2) fail("no sleep long enough to saturate the count twice");
  if (drx_gate_faults != 0) fail("unit gates opened in sleep");
  fe_pipeline_on = 1'b0;
  fe_idle = 1'b1;
  nco_watch = 1'b0;
endtask

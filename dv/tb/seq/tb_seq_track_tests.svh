// Tracking loop and drift tests

int cur_slot = -1;
int missing_pulses = 0;
bit track_checks = 1'b0;
bit boundary_q = 1'b0;
int boundary_age = 0;

// Compare the loop outputs with the model after each boundary
always @(posedge clk) begin
  if (checking && seq_smp_boundary) begin
    cur_slot = seq_slot_count;
    if (seq_slot_count !== 14'(model_slot_next - 1))
      fail($sformatf("slot count %0d, expected %0d", seq_slot_count, model_slot_next - 1));
  end
  if (checking && seq_status_set[ST_MEAS_MISSING]) missing_pulses++;
  if (checking && track_checks && boundary_age == 3) begin
    if (seq_trk_freq !== 32'(model_f) || seq_trk_sco !== 32'(model_rate) ||
        seq_trk_g !== 16'(model_g))
      fail($sformatf(
           "loops F %0d rate %0d G %0d, expected %0d %0d %0d",
           $signed(seq_trk_freq),
           $signed(seq_trk_sco),
           $signed(seq_trk_g),
           model_f,
           model_rate,
           model_g
           ));
    if (seq_nco_inc !== cfg_nco_inc + 32'(model_f)) fail("seq_nco_inc is not NCO_INC + F");
    if (seq_timing_d !== cfg_timing_d + 16'(model_g)) fail("seq_timing_d is not TIMING + G");
  end
  boundary_age = seq_smp_boundary ? 1 : (boundary_age == 0 ? 0 : boundary_age + 1);
end

// Drive one measurement of a slot and give it to the model
task automatic drive_meas(int slot, bit freq, bit sco, bit timing, longint f, longint rate,
                          int step, int ds);
  meas_t meas;
  meas.freq = freq;
  meas.sco = sco;
  meas.timing = timing;
  meas.freq_value = f;
  meas.rate_value = rate;
  meas.step = step;
  meas.ds = ds;
  meas_by_slot[slot&16'h3FFF] = meas;
  @(negedge clk);
  trk_meas_valid  <= 1'b1;
  trk_meas_slot   <= 14'(slot);
  trk_meas_freq   <= freq;
  trk_meas_sco    <= sco;
  trk_meas_timing <= timing;
  trk_freq        <= 32'(f);
  trk_sco         <= 32'(rate);
  trk_timing_step <= 8'(step);
  trk_ds_class    <= 2'(ds);
  @(negedge clk);
  trk_meas_valid <= 1'b0;
  $display("  cycle %0d: measurement of slot %0d in slot %0d", cycle, slot, cur_slot);
endtask

// Wait for the next boundary and a little into the slot
task automatic next_slot(int samples_in = 1000);
  int seen = boundaries_seen;
  while (boundaries_seen == seen) @(posedge clk);
  wait_samples(samples_in);
endtask

// ---------------------------------------------------------------------------
task automatic test_track_apply();
  longint unsigned origin = 20000;
  logic [31:0] data;
  int first;

  $display("track_apply: all loops, one PDSCH per slot, measurements one slot late");
  strobe_run = 1;
  wr(NCO_INC, 32'h0100_0000);
  wr(CHEST_CFG, 32'h1);
  start_timing(origin, 5, 200, 0, 4);
  wr(TRK_CFG, 32'h0000_AB0F);
  track_checks = 1;
  for (int n = 1; n <= 6; n++)
    push_expect(make_desc(PDSCH, n, origin + n * 7680, 0, 14), OUT_QUEUED, "PDSCH");
  next_slot();
  while (!model_slot[0].started && !model_slot[1].started) next_slot();
  first = cur_slot;
  if (seq_ds_class !== 2'd1) fail("delay-spread class not the CHEST_CFG default");

  // Slot first is measured during slot first + 1 and applied at first + 2
  next_slot();
  drive_meas(first, 1, 1, 1, 32'sh0000_4000, 32'sd8590, 3, 2);
  if (seq_trk_freq !== 0) fail("frequency applied before its boundary");
  next_slot(100);
  check_rd(TRK_FREQ, 32'h0000_4000, "TRK_FREQ at slot n + 2");
  check_rd(TRK_SCO, 32'd8590, "TRK_SCO at slot n + 2");
  rd(TRK_TIMING, data);
  if (data[15:0] !== 16'(model_g) || model_g < 3) fail($sformatf("TRK_TIMING %h", data));
  if (seq_ds_class !== 2'd2) fail("delay-spread class not taken from the measurement");
  drive_meas(first + 1, 1, 1, 1, -32'sd5000, -32'sd4000, -2, 3);
  next_slot();
  drive_meas(first + 2, 1, 0, 1, 32'sd77, 0, 1, 0);
  next_slot();
  drive_meas(first + 3, 1, 1, 1, 32'sd78, 32'sd100, 0, 0);
  drain(6 * 7680);
  if (model_applied != 4) fail($sformatf("%0d measurements applied, expected 4", model_applied));
  rd(STATUS, data);
  if (data[ST_MEAS_MISSING] !== (model_missing != 0))
    fail($sformatf("MEAS_MISSING %b with %0d missing", data[ST_MEAS_MISSING], model_missing));
  if (missing_pulses != model_missing)
    fail($sformatf("%0d missing pulses, the model counts %0d", missing_pulses, model_missing));
  $display("track_apply: %0d applied, %0d missing", model_applied, model_missing);
endtask

// ---------------------------------------------------------------------------
task automatic test_track_missing();
  longint unsigned origin = 20000;
  logic [31:0] data;
  int first;

  $display("track_missing: frequency loop, a transformed slot without a measurement");
  strobe_run = 1;
  start_timing(origin, 0, 200, 0, 0);
  wr(TRK_CFG, 32'h1);
  track_checks = 1;
  for (int n = 1; n <= 3; n++)
    push_expect(make_desc(PDCCH, n, origin + n * 7680, 0, 2), OUT_QUEUED, "PDCCH");
  next_slot();
  while (!model_slot[0].started && !model_slot[1].started) next_slot();
  first = cur_slot;
  next_slot();
  drive_meas(first, 1, 0, 0, 32'sd1234, 0, 0, 0);
  next_slot();
  if (missing_pulses != 0) fail("MEAS_MISSING with the measurement present");  next_slot();
  next_slot();
  if (missing_pulses != 2) fail($sformatf("%0d missing pulses, expected 2", missing_pulses));
  check_rd(TRK_FREQ, 32'd1234, "F held over the missing measurement");
  rd(STATUS, data);
  if (!data[ST_MEAS_MISSING]) fail("STATUS.MEAS_MISSING not set");
  wr(STATUS, 32'(1) << ST_MEAS_MISSING);

  $display("track_missing: idle slots with every loop enabled do not flag");
  wr(TRK_CFG, 32'hF);
  repeat (6) next_slot();
  rd(STATUS, data);
  if (data[ST_MEAS_MISSING]) fail("MEAS_MISSING set by idle slots");
  if (missing_pulses != model_missing)
    fail($sformatf("%0d missing pulses, the model counts %0d", missing_pulses, model_missing));
endtask

// ---------------------------------------------------------------------------
task automatic test_track_drift();
  longint unsigned origin = 20000;
  logic [31:0] data;

  $display("track_drift: sample-clock rate of 1/500 moves D at every boundary");
  strobe_run = 1;
  start_timing(origin, -4, 100, 0, 2);
  wr(TRK_CFG, 32'h2);
  track_checks = 1;
  next_slot();
  next_slot();
  drive_meas(cur_slot - 1, 0, 1, 0, 0, 32'sd8589935, 0, 0);
  repeat (6) next_slot(3000);
  rd(TRK_TIMING, data);
  if ($signed(data[15:0]) < 60) fail($sformatf("G %0d after six slots of drift", $signed(data[15:0])));

  $display("track_drift: negative rate");
  drive_meas(cur_slot - 1, 0, 1, 0, 0, -32'sd3000000, 0, 0);
  repeat (4) next_slot(3000);

  $display("track_drift: CLEAR zeroes the loops at the next boundary");
  wr(TRK_CFG, 32'h22);
  rd(TRK_TIMING, data);
  if (data[15:0] == 0) fail("G cleared before the boundary");
  next_slot(100);
  check_rd(TRK_TIMING, 0, "TRK_TIMING after CLEAR");
  check_rd(TRK_SCO, 0, "TRK_SCO after CLEAR");
  repeat (2) next_slot();

  $display("track_drift: CLEAR with ENABLE low acts at once");
  drive_meas(cur_slot - 1, 0, 1, 0, 0, 32'sd4294967, 0, 0);
  repeat (3) next_slot();
  wr(CTRL, 32'h0);
  wr(TRK_CFG, 32'h22);
  repeat (4) @(posedge clk);
  check_rd(TRK_SCO, 0, "TRK_SCO after CLEAR while disabled");
  check_rd(TRK_TIMING, 0, "TRK_TIMING after CLEAR while disabled");
  if (missing_pulses != 0) fail("MEAS_MISSING without jobs");
endtask

// Sequencer and register file tests

// Drive strobes on a fixed ten-cycle grid, one edge in ten
task automatic grid_strobes(int samples);
  for (int n = 0; n < samples; n++) begin
    while (cycle % 10 != 9) @(negedge clk);
    trx_strobe <= 1'b1;
    trx_a0_i   <= 12'($urandom);
    trx_a1_q   <= 12'($urandom);
    @(negedge clk);
    trx_strobe <= 1'b0;
  end
endtask

// Start a write so that it completes exactly at the given edge
task automatic wr_at(longint edge_number, logic [11:0] addr, logic [31:0] data);
  while (cycle != edge_number - 3) @(negedge clk);
  wr(addr, data);
endtask

// Start a read so that it completes exactly at the given edge
task automatic rd_at(longint edge_number, logic [11:0] addr, output logic [31:0] data);
  while (cycle != edge_number - 3) @(negedge clk);
  rd(addr, data);
endtask

// Push and compare the outcome with the one the test states
task automatic push_expect(logic [191:0] desc, int want, string what);
  int join_bank;
  int model = push_outcome(desc, join_bank);
  if (model != want)
    fail($sformatf("push %s: reference outcome %0d, test expects %0d", what, model, want));
  push(desc, what);
endtask

// ---------------------------------------------------------------------------
task automatic test_registers();
  logic [31:0] data;
  bit err;
  bit ready_in_reset = 0;

  $display("registers: access started in hardware reset");
  rst_n = 1'b0;
  skip_wait_check = 1;
  repeat (2) @(posedge clk);
  fork
    begin
      apb(0, ID, 0, 0, data, err);
    end
    begin
      repeat (8) begin
        @(negedge clk);
        if (apb_pready) ready_in_reset = 1;
      end
      rst_n = 1'b1;
    end
  join
  skip_wait_check = 0;
  if (ready_in_reset) fail("PREADY high during reset");
  if (data !== 32'h534E5052 || err) fail($sformatf("ID read across reset gave %h", data));
  reset_block();

  $display("registers: reset values");
  check_rd(ID, 32'h534E5052, "ID");
  check_rd(VERSION, 32'h00010000, "VERSION");
  check_rd(CTRL, 0, "CTRL");
  check_rd(STATUS, 0, "STATUS");
  check_rd(IRQ_STATUS, 0, "IRQ_STATUS");
  check_rd(IRQ_MASK, 0, "IRQ_MASK");
  check_rd(QUEUE_STATUS, 32'h200, "QUEUE_STATUS");
  check_rd(EVENT, 0, "EVENT");
  for (int w = 0; w < 6; w++) check_rd(DESC0 + 12'(4 * w), 0, "DESC");
  check_rd(PUSH, 0, "PUSH");
  check_rd(COUNT_LO, 0, "COUNT_LO");
  check_rd(COUNT_HI, 0, "COUNT_HI");
  check_rd(ORIGIN_LO, 0, "ORIGIN_LO");
  check_rd(ORIGIN_HI, 0, "ORIGIN_HI");
  check_rd(TIMING, 0, "TIMING");
  check_rd(WINDOW, 0, "WINDOW");
  check_rd(NCO_INC, 0, "NCO_INC");
  check_rd(CARRIER_INC, 0, "CARRIER_INC");
  check_rd(CELL, 0, "CELL");
  check_rd(FE_CFG, 0, "FE_CFG");
  check_rd(AGC_CFG, 0, "AGC_CFG");
  check_rd(AGC_LIMITS, 32'h1F00, "AGC_LIMITS");
  check_rd(AGC_STATUS, 0, "AGC_STATUS");
  check_rd(WAKE_LEAD, 0, "WAKE_LEAD");
  check_rd(DEADLINE, 0, "DEADLINE");
  check_rd(CHEST_CFG, 0, "CHEST_CFG");
  check_rd(EQ_CFG, 0, "EQ_CFG");
  check_rd(GATE_CFG, 0, "GATE_CFG");
  if (cfg_agc_max !== 5'd31) fail("active AGC maximum not 31 after reset");

  $display("registers: unmapped addresses");
  rd(12'h03C, data, 1);
  if (data !== 0) fail("unmapped read not zero");
  rd(12'h0D0, data, 1);
  rd(12'hFFC, data, 1);
  wr(12'h03C, 32'hFFFF_FFFF, 1);
  wr(12'h100, 32'hFFFF_FFFF, 1);
  check_rd(12'h002, 32'h534E5052, "ID with address bits 1:0 set");

  $display("registers: read-only writes ignored");
  wr(ID, 32'h0);
  check_rd(ID, 32'h534E5052, "ID after write");
  wr(QUEUE_STATUS, 32'hFFFF_FFFF);
  check_rd(QUEUE_STATUS, 32'h200, "QUEUE_STATUS after write");
  wr(COUNT_HI, 32'h1234);
  check_rd(COUNT_HI, 0, "COUNT_HI after write");

  $display("registers: field masks and clamping");
  wr(CELL, 32'hFFFF_FFFF);
  check_rd(CELL, 32'h01FF_03FF, "CELL");
  if (cfg_cell_id !== 10'h3FF || cfg_crb_offset !== 9'h1FF) fail("CELL not active while disabled");
  wr(FE_CFG, 32'hFFFF_FFFF);
  check_rd(FE_CFG, 32'h7FF, "FE_CFG");
  wr(AGC_CFG, 32'hFFFF_FFFF);
  check_rd(AGC_CFG, 32'h0F3F_1F01, "AGC_CFG");
  wr(AGC_LIMITS, 32'hFFFF_FFFF);
  check_rd(AGC_LIMITS, 32'h00FF_1F1F, "AGC_LIMITS");
  wr(CHEST_CFG, 32'hFFFF_FFFF);
  check_rd(CHEST_CFG, 32'h33, "CHEST_CFG");
  wr(EQ_CFG, 32'hFFFF_FFFF);
  check_rd(EQ_CFG, 32'hFF, "EQ_CFG");
  wr(WAKE_LEAD, 32'hFFFF_FFFF);
  check_rd(WAKE_LEAD, 32'hFFF, "WAKE_LEAD");
  wr(DEADLINE, 32'hFFFF_FFFF);
  check_rd(DEADLINE, 32'h3FFF, "DEADLINE");
  wr(GATE_CFG, 32'hFFFF_FFFF);
  check_rd(GATE_CFG, 32'h1, "GATE_CFG");
  wr(GATE_CFG, 0);
  wr(IRQ_MASK, 32'hFFFF_FFFF);
  check_rd(IRQ_MASK, 32'hF, "IRQ_MASK");
  wr(IRQ_MASK, 0);
  wr(TIMING, 32'hFFFF_FFFF);
  check_rd(TIMING, 32'hFFFF, "TIMING");
  wr(WINDOW, 37);
  check_rd(WINDOW, 36, "WINDOW above 36");
  wr(WINDOW, 32'hFF);
  check_rd(WINDOW, 36, "WINDOW 63 in bits 5:0");
  wr(WINDOW, 36);
  check_rd(WINDOW, 36, "WINDOW 36");
  wr(WINDOW, 5);
  check_rd(WINDOW, 5, "WINDOW 5");
  wr(NCO_INC, 32'h89AB_CDEF);
  check_rd(NCO_INC, 32'h89AB_CDEF, "NCO_INC");
  if (cfg_nco_inc !== 32'h89AB_CDEF) fail("NCO_INC not active while disabled");
  wr(CARRIER_INC, 32'h1357_9BDF);
  check_rd(CARRIER_INC, 32'h1357_9BDF, "CARRIER_INC");

  $display("registers: byte strobes");
  wr(TIMING, 0);
  apb(1, TIMING, 32'h1234, 4'b0001, data, err);
  check_rd(TIMING, 32'h34, "TIMING low byte");
  apb(1, TIMING, 32'hAB00, 4'b0010, data, err);
  check_rd(TIMING, 32'hAB34, "TIMING high byte");
  apb(1, CARRIER_INC, 32'hFFFF_FFFF, 4'b1000, data, err);
  check_rd(CARRIER_INC, 32'hFF57_9BDF, "CARRIER_INC top byte");
  apb(1, DESC0 + 4, 32'hA5A5_A5A5, 4'b0101, data, err);
  check_rd(DESC0 + 4, 32'h00A5_00A5, "DESC1 bytes 0 and 2");
  apb(1, GATE_CFG, 32'h1, 4'b0010, data, err);
  check_rd(GATE_CFG, 0, "GATE_CFG without its byte strobe");
  wr(TIMING, 0);

  $display("registers: counter and snapshot");
  strobe_run = 1;
  wait_samples(20);
  rd(COUNT_LO, data);
  if (data < 20 || data > model_count)
    fail($sformatf("COUNT_LO %0d, counter %0d", data, model_count));
  check_rd(COUNT_HI, 0, "COUNT_HI snapshot");

  $display("registers: ORIGIN locked while enabled");
  wr(ORIGIN_LO, 32'h0100_0000);
  wr(ORIGIN_HI, 32'h2);
  wr(CTRL, 1);
  check_rd(CTRL, 1, "CTRL with ENABLE");
  wr(ORIGIN_LO, 32'h5);
  wr(ORIGIN_HI, 32'h7);
  check_rd(ORIGIN_LO, 32'h0100_0000, "ORIGIN_LO while enabled");
  check_rd(ORIGIN_HI, 32'h2, "ORIGIN_HI while enabled");
  if (cfg_origin !== 64'h2_0100_0000) fail("cfg_origin changed while enabled");
  wr(CTRL, 0);
  wr(ORIGIN_LO, 32'h5);
  check_rd(ORIGIN_LO, 32'h5, "ORIGIN_LO after disable");
endtask

// ---------------------------------------------------------------------------
task automatic test_push_checks();
  logic [191:0] base = make_desc(PDSCH, 1, 64'd100000, 0, 14);
  logic [191:0] desc;
  logic [ 31:0] data;

  $display("push_checks: descriptor fields one by one");
  desc = base;
  desc[21:18] = 10;
  desc[25:22] = 5;
  push_expect(desc, OUT_MALFORMED, "START+NUM 15");
  desc = base;
  desc[25:22] = 0;
  push_expect(desc, OUT_MALFORMED, "NUM_SYM 0");
  desc = base;
  desc[119:115] = 0;
  push_expect(desc, OUT_MALFORMED, "RB_NUM 0");
  desc = base;
  desc[114:110] = 20;
  desc[119:115] = 6;
  push_expect(desc, OUT_MALFORMED, "RB_START+RB_NUM 26");
  desc = base;
  desc[109:106] = 10;
  push_expect(desc, OUT_MALFORMED, "SLOT 10");
  desc = base;
  desc[1:0] = SSB;
  desc[25:22] = 5;
  push_expect(desc, OUT_MALFORMED, "SSB with five symbols");
  desc = make_desc(PDCCH, 1, 64'd100000, 0, 2, 0);
  desc[9:8] = 1;
  push_expect(desc, OUT_MALFORMED, "PDCCH 16QAM");
  desc = make_desc(PDCCH, 1, 64'd100000, 0, 2, 0);
  desc[10] = 1;
  push_expect(desc, OUT_MALFORMED, "PDCCH two layers");
  desc = base;
  desc[10] = 1;
  desc[127:124] = 1;
  push_expect(desc, OUT_MALFORMED, "two layers odd port");
  desc = base;
  desc[127:124] = 4;
  push_expect(desc, OUT_MALFORMED, "type 1 single port 4");
  desc = base;
  desc[121] = 1;
  desc[158:145] = 14'h0004;
  desc[127:124] = 8;
  push_expect(desc, OUT_MALFORMED, "type 1 double port 8");
  desc = base;
  desc[120] = 1;
  desc[127:124] = 6;
  desc[123:122] = 3;
  push_expect(desc, OUT_MALFORMED, "type 2 single port 6");
  desc = base;
  desc[120] = 1;
  desc[121] = 1;
  desc[127:124] = 12;
  desc[123:122] = 3;
  push_expect(desc, OUT_MALFORMED, "type 2 double port 12");
  desc = base;
  desc[123:122] = 0;
  push_expect(desc, OUT_MALFORMED, "CDM_NODATA 0");
  desc = base;
  desc[127:124] = 2;
  desc[123:122] = 1;
  push_expect(desc, OUT_MALFORMED, "type 1 port 2 with one CDM group");
  desc = base;
  desc[120] = 1;
  desc[127:124] = 4;
  desc[123:122] = 2;
  push_expect(desc, OUT_MALFORMED, "type 2 port 4 with two CDM groups");
  desc = base;
  desc[21:18] = 3;
  desc[25:22] = 4;
  push_expect(desc, OUT_MALFORMED, "PDSCH without DMRS inside");
  desc = base;
  desc[25:22] = 3;
  desc[121] = 1;
  push_expect(desc, OUT_MALFORMED, "double pair leaving the symbols");
  desc = base;
  desc[121] = 1;
  desc[158:145] = 14'h2000;
  push_expect(desc, OUT_MALFORMED, "double pair at symbol 13");
  desc = base;
  desc[173:160] = 14'h0100;
  push_expect(desc, OUT_MALFORMED, "CAPTURE on a PDSCH");

  $display("push_checks: valid corner descriptors");
  desc = base;
  desc[120] = 1;
  desc[121] = 1;
  desc[127:124] = 10;
  desc[123:122] = 3;
  desc[10] = 1;
  desc[8] = 1;
  desc[21:18] = 2;
  desc[25:22] = 12;
  push_expect(desc, OUT_QUEUED, "type 2 double ports 10 and 11");
  desc = make_desc(PDCCH, 2, 64'd100000, 0, 2, 0);
  desc[173:160] = 14'h3FFC;
  push_expect(desc, OUT_QUEUED, "PDCCH at the same T as the PDSCH with a capture");
  push_expect(make_desc(PDCCH, 3, 64'd100000, 0, 1, 0), OUT_MALFORMED,
              "second PDCCH at the same T");

  $display("push_checks: same T and symbol sharing");
  push_expect(make_desc(PDSCH, 4, 64'd107680, 2, 5), OUT_QUEUED, "PDSCH in the next slot");
  push_expect(make_desc(PDCCH, 5, 64'd107680, 0, 3), OUT_MALFORMED, "PDCCH sharing symbol 2");
  push_expect(make_desc(PDCCH, 5, 64'd107680, 0, 2), OUT_QUEUED, "PDCCH beside it");
  push_expect(make_desc(PDSCH, 6, 64'd107680, 7, 5, 14'h0080), OUT_MALFORMED,
              "second PDSCH at the same T");

  $display("push_checks: order");
  push_expect(make_desc(PDSCH, 7, 64'd100000, 0, 14), OUT_ORDER, "T below the previous job");
  push_expect(make_desc(PDSCH, 7, 64'd107679, 0, 14), OUT_ORDER, "T one below the previous job");

  $display("push_checks: staging kept after an error");
  for (int w = 0; w < 6; w++) begin
    desc = make_desc(PDSCH, 7, 64'd107679, 0, 14);
    check_rd(DESC0 + 12'(4 * w), desc[32*w+:32], "staging after PUSH_ORDER");
  end

  $display("push_checks: full queue");
  for (int n = 0; n < 4; n++)
    push_expect(make_desc(PDSCH, 8 + n, 64'd200000 + 7680 * n, 0, 14), OUT_QUEUED, "fill");
  check_rd(QUEUE_STATUS, 32'h108, "QUEUE_STATUS full");
  push_expect(make_desc(PDSCH, 12, 64'd300000, 0, 14), OUT_FULL, "ninth job");
  desc = base;
  desc[25:22] = 0;
  push_expect(desc, OUT_FULL, "malformed job to a full queue");
  push_expect(make_desc(PDSCH, 12, 64'd0, 0, 14), OUT_FULL, "out-of-order job to a full queue");
  if (seq_queue_count !== 8) fail("queue count not 8");
endtask

// ---------------------------------------------------------------------------
task automatic test_dispatch();
  longint unsigned origin = 30000;
  logic [31:0] data;
  int done_events = 0;

  $display("dispatch: timing with D 5, lead 300, deadline 16383, A 10");
  strobe_run = 1;
  start_timing(origin, 5, 300, 16383, 10);
  wr(IRQ_MASK, 32'hF);

  // Two jobs of slot 1, one of slot 2, a misaligned T, and slot 4
  push_expect(make_desc(PDCCH, 1, origin + 7680, 0, 2, 0), OUT_QUEUED, "PDCCH slot 1");
  push_expect(make_desc(PDSCH, 2, origin + 7680, 2, 12) | (192'd1 << 2), OUT_QUEUED,
              "PDSCH slot 1 with IRQ");
  push_expect(make_desc(PDSCH, 3, origin + 2 * 7680, 0, 14), OUT_QUEUED, "PDSCH slot 2");
  push_expect(make_desc(PDSCH, 4, origin + 3 * 7680, 0, 14), OUT_QUEUED, "PDSCH slot 3, no bank");
  push_expect(make_desc(PDSCH, 5, origin + 3 * 7680 + 100, 0, 14), OUT_QUEUED,
              "misaligned T, late");
  push_expect(make_desc(PDSCH, 6, origin + 5 * 7680, 0, 14), OUT_QUEUED, "PDSCH slot 5");
  drain(12 * 7680);

  $display("dispatch: job pushed after its dispatch time");
  wait_count(model_b_next - model_lead + 1);
  push_expect(make_desc(PDSCH, 7, model_s_next, 0, 14), OUT_QUEUED, "PDSCH after its lead");
  if (model_count <= model_b_next - model_lead) fail("test setup: job pushed too early");
  push_expect(make_desc(PDSCH, 8, model_s_next + 7680, 0, 14), OUT_QUEUED, "PDSCH in time");
  drain(5 * 7680);

  $display("dispatch: events");
  for (int n = 0; n < 8; n++) begin
    rd(EVENT, data);
    if (data[31] && data[27:24] == 0) done_events++;
  end
  if (done_events == 0) fail("no job-done events recorded");
  rd(IRQ_STATUS, data);
  if (!data[0]) fail("JOB_DONE interrupt missing for the job with IRQ set");
  if (!data[1]) fail("JOB_REJECT interrupt missing");
  if (!irq) fail("irq low with enabled status");
  if (dispatched != 5 || rejected_late != 2 || rejected_no_bank != 1)
    fail($sformatf(
         "%0d dispatched, %0d late, %0d no bank; expected 5, 2, 1",
         dispatched,
         rejected_late,
         rejected_no_bank
         ));
endtask

// ---------------------------------------------------------------------------
task automatic test_late_pdsch();
  longint unsigned origin = 20000;
  longint unsigned t;

  $display("late_pdsch: PDCCH with capture, deadline 2000");
  strobe_run = 1;
  start_timing(origin, -3, 200, 2000, 4);
  t = origin + 7680;
  push_expect(make_desc(PDCCH, 1, t, 0, 2, 0, 14'h3FFC), OUT_QUEUED, "PDCCH with capture");
  wait_count(t - 3 + 600);
  push_expect(make_desc(PDSCH, 2, t, 3, 9, 14'h0008), OUT_JOIN, "late PDSCH inside the capture");
  push_expect(make_desc(PDSCH, 3, t, 3, 9, 14'h0008), OUT_MALFORMED, "second late PDSCH");
  drain(3 * 7680);

  $display("late_pdsch: PDSCH outside the capture is an ordinary push");
  t = model_s_next + 7680;
  push_expect(make_desc(PDCCH, 4, t, 0, 2, 0, 14'h00FC), OUT_QUEUED, "PDCCH capturing 2 to 7");
  wait_count(t - 3 + 300);
  push_expect(make_desc(PDSCH, 5, t, 2, 9, 14'h0008), OUT_QUEUED,
              "PDSCH beyond the capture, rejected late");

  $display("late_pdsch: push after the deadline");
  t = t + 7680;
  push_expect(make_desc(PDCCH, 6, t, 0, 2, 0, 14'h3FFC), OUT_QUEUED, "PDCCH with capture");
  wait_count(t - 3 + 2001);
  push_expect(make_desc(PDSCH, 7, t, 3, 9, 14'h0008), OUT_QUEUED,
              "PDSCH after the deadline, rejected late");
  drain(3 * 7680);
  if (dispatched != 4 || rejected_late != 2)
    fail($sformatf("%0d dispatched, %0d late; expected 4, 2", dispatched, rejected_late));
endtask

// ---------------------------------------------------------------------------
task automatic test_boundaries();
  int steps[6] = '{7, -3, 20, -30, 36, 0};
  logic [31:0] data;

  $display("boundaries: D stepping up and down");
  strobe_run = 1;
  start_timing(5000, 0, 100, 10, 3);
  foreach (steps[n]) begin
    wait_count(model_b_next + 50);
    wr(TIMING, 32'(steps[n]) & 32'hFFFF);
    wr(WINDOW, 32'(n * 7));
    rd(TIMING, data);
    if (data !== (32'(steps[n]) & 32'hFFFF)) fail("TIMING does not read back the pending value");
  end
  wait_count(model_b_next + 50);
  wait_count(model_b_next + 50);

  $display("boundaries: catch-up at enable with ORIGIN in the past");
  wr(CTRL, 0);
  strobe_run = 0;
  repeat (20) @(posedge clk);
  wr(ORIGIN_LO, 32'd3);
  wr(ORIGIN_HI, 0);
  wr(TIMING, 32'd5);
  wr(CTRL, 1);
  repeat (200) @(posedge clk);
  strobe_run = 1;
  wait_count(model_b_next + 10);
  wait_count(model_b_next + 10);

  $display("boundaries: ORIGIN + D exactly on the next sample");
  wr(CTRL, 0);
  strobe_run = 0;
  repeat (20) @(posedge clk);
  wr(ORIGIN_LO, 32'(model_count - 5));
  wr(CTRL, 1);
  repeat (50) @(posedge clk);
  strobe_run = 1;
  wait_count(model_b_next + 10);
  if (boundaries_seen < 10) fail($sformatf("only %0d boundaries", boundaries_seen));
  if (restarts_seen != 3) fail($sformatf("%0d restart marks after three enables", restarts_seen));
endtask

// ---------------------------------------------------------------------------
task automatic test_shadow();
  longint boundary;
  longint commit_edge;

  $display("shadow: writes around the commit cycle");
  manual_strobe = 1;
  start_timing(200, 0, 50, 10);
  fork
    grid_strobes(3 * 7680 + 300);
  join_none
  for (int k = -1; k <= 1; k++) begin
    wait_count(model_b_next);
    boundary = model_b_next;
    commit_edge = last_accept + 10 + 1;
    $display("  boundary %0d, write completing %0d cycles from the commit", boundary, k);
    wr_at(commit_edge + k, TIMING, 32'(10 * (k + 2)));
    @(posedge clk);
    if (k == 0 && cfg_timing_d !== 16'(10 * (k + 1)))
      fail("a write in the commit cycle was committed");
  end
  wait_count(model_b_next + 10);
  wait fork;
  manual_strobe = 0;
endtask

// ---------------------------------------------------------------------------
task automatic test_soft_reset();
  logic [31:0] data;
  longint count_before;

  $display("soft_reset: queue, staging and slots");
  strobe_run = 1;
  start_timing(10000, 0, 4000, 16383, 0);
  wr(STATUS, 32'h3FF);
  push_expect(make_desc(PDSCH, 1, 10000 + 7680, 0, 14), OUT_QUEUED, "slot 1");
  push_expect(make_desc(PDSCH, 2, 10000 + 2 * 7680, 0, 14), OUT_QUEUED, "slot 2");
  push_expect(make_desc(PDSCH, 3, 10000 + 3 * 7680, 0, 14), OUT_QUEUED, "slot 3");
  wait_count(10000 + 7680 + 500);
  if (!model_slot[0].valid) fail("test setup: slot 1 not in flight");
  auto_done = 0;
  wr(DESC0 + 8, 32'hDEAD_BEEF);
  push_expect(make_desc(PDSCH, 9, 10000 - 7680, 0, 14), OUT_ORDER, "order error before the reset");
  wr(CARRIER_INC, 32'h1234);
  count_before = model_count;

  // Hold the closing beats pending for a while
  fork
    begin
      @(posedge seq_srst);
      eq_closing <= 1'b1;
      repeat (80) @(posedge clk);
      eq_closing <= 1'b0;
    end
  join_none
  wr(CTRL, 32'h3);
  model_srst_busy = 1;
  check_rd(CTRL, 32'h7, "CTRL during the soft reset");
  begin
    logic [31:0] rdata;
    bit err;
    logic [31:0] status_before;
    rd(STATUS, status_before);
    apb(1, PUSH, 0, 4'hF, rdata, err);
    if (!err) fail("PUSH during the soft reset accepted");
    rd(STATUS, rdata);
    if (rdata != status_before) fail("PUSH during the soft reset changed STATUS");
  end
  model_queue.delete();
  expected_actions.delete();
  model_slot[0] = '{default: 0};
  model_slot[1] = '{default: 0};
  model_last_valid = 0;
  model_no_bank_valid = 0;
  foreach (ctx_busy[c]) ctx_busy[c] = 0;
  while (eq_closing) @(posedge clk);
  model_srst_busy = 0;

  // First access right after the closing beats
  check_rd(CTRL, 32'h1, "CTRL after the soft reset");
  check_rd(QUEUE_STATUS, 32'h200, "QUEUE_STATUS after the soft reset");
  for (int w = 0; w < 6; w++) check_rd(DESC0 + 12'(4 * w), 0, "staging after the soft reset");
  rd(STATUS, data);
  if (!data[ST_PUSH_ORDER]) fail("STATUS lost in the soft reset");
  check_rd(CARRIER_INC, 32'h1234, "configuration after the soft reset");
  if (model_count <= count_before) fail("counter stopped");
  auto_done = 1;

  $display("soft_reset: queue works again, order reference cleared");
  push_expect(make_desc(PDSCH, 5, model_s_next + 7680, 0, 14), OUT_QUEUED, "after the soft reset");
  drain(6 * 7680);
endtask

// ---------------------------------------------------------------------------
task automatic test_status();
  logic [31:0] data;
  longint set_edge;
  int dropped;

  $display("status: strobe gap and W1C in the set cycle");
  manual_strobe = 1;
  for (int gap = 6; gap <= 9; gap++) begin
    while (cycle % 20 != 0) @(negedge clk);
    trx_strobe <= 1'b1;
    @(negedge clk);
    trx_strobe <= 1'b0;
    repeat (gap - 1) @(negedge clk);
    trx_strobe <= 1'b1;
    @(negedge clk);
    trx_strobe <= 1'b0;
  end
  rd(STATUS, data);
  if (!data[ST_STROBE_GAP]) fail("STROBE_GAP not set");
  wr(STATUS, 32'h40);
  check_rd(STATUS, 0, "STATUS after W1C");

  // A strobe 4 cycles after an accepted one is ignored at its edge, the set lands one edge later
  for (int k = 0; k < 3; k++) begin
    while (cycle % 40 != 0) @(negedge clk);
    set_edge = cycle + 5 + 1 + 40;
    fork
      begin
        while (cycle != set_edge - 5) @(negedge clk);
        trx_strobe <= 1'b1;
        @(negedge clk);
        trx_strobe <= 1'b0;
        repeat (3) @(negedge clk);
        trx_strobe <= 1'b1;
        @(negedge clk);
        trx_strobe <= 1'b0;
      end
      begin
        if (k == 0) wr_at(set_edge, STATUS, 32'h40);
        if (k == 1) rd_at(set_edge, STATUS, data);
        if (k == 2) rd_at(set_edge + 2, STATUS, data);
      end
    join
    if (k == 0) check_rd(STATUS, 32'h40, "STATUS bit cleared in its set cycle");
    if (k == 1 && data !== 0) fail("read in the set cycle returned the new value");
    if (k == 2 && data !== 32'h40) fail("read after the set returned the old value");
    wr(STATUS, 32'h40);
  end
  manual_strobe = 0;

  $display("status: event FIFO overflow and order");
  strobe_run = 1;
  start_timing(100000, 0, 10, 10);
  for (int n = 0; n < 9; n++)
    push_expect(make_desc(PDSCH, n, 64'd0 + n, 0, 14), OUT_QUEUED, "late job");
  repeat (20) @(posedge clk);
  rd(STATUS, data);
  if (!data[ST_JOB_LATE] || !data[ST_EVENT_OVERFLOW])
    fail($sformatf("STATUS %h after nine rejections", data));
  check_rd(QUEUE_STATUS, 32'h200, "queue after rejections");
  for (int n = 0; n < 8; n++) check_rd(EVENT, 32'h8200_0000 | n, "event record");
  check_rd(EVENT, 0, "EVENT when empty");

  $display("status: irq one cycle after mask");
  rd(IRQ_STATUS, data);
  if (data !== 32'h2) fail($sformatf("IRQ_STATUS %h, expected JOB_REJECT only", data));
  if (irq) fail("irq with mask zero");
  fork
    wr(IRQ_MASK, 32'h2);
    begin
      while (!(apb_psel && apb_penable && apb_pready)) @(negedge clk);
      @(negedge clk);
      if (irq) fail("irq in the cycle the mask is written");
      @(negedge clk);
      if (!irq) fail("irq not high one cycle after the mask");
    end
  join
  wr(IRQ_STATUS, 32'h2);
  @(negedge clk);
  @(negedge clk);
  if (irq) fail("irq high after W1C");

  $display("status: EVENT read meeting a new record");
  wr(STATUS, 32'h3FF);
  for (int delay = 0; delay < 6; delay++) begin
    longint record_cycle = -1;
    longint read_cycle;
    logic [191:0] desc;
    logic [31:0] rdata;
    bit err;
    for (int n = 0; n < 8; n++)
    push_expect(make_desc(PDSCH, 8, 64'd100 + 20 * delay + n, 0, 14), OUT_QUEUED, "fill");
    repeat (20) @(posedge clk);
    wr(STATUS, 32'h3FF);
    desc = make_desc(PDSCH, 9, 64'd110 + 20 * delay, 0, 14);
    for (int w = 0; w < 6; w++) wr(DESC0 + 12'(4 * w), desc[32*w+:32]);
    apb(1, PUSH, 0, 4'hF, rdata, err);
    model_push(desc, OUT_QUEUED, -1);
    fork
      begin
        repeat (delay) @(negedge clk);
        rd(EVENT, data);
      end
      begin
        for (int w = 0; w < 16; w++) begin
          @(posedge clk);
          if (seq_event_valid && record_cycle < 0) record_cycle = cycle;
          if (apb_psel && apb_penable && !apb_pready && !apb_pwrite) read_cycle = cycle;
        end
      end
    join
    rd(STATUS, data);
    dropped = data[ST_EVENT_OVERFLOW];
    if (record_cycle < 0) fail("no record seen");
    if (record_cycle < read_cycle && !dropped)
      fail("record before the read was kept in a full FIFO");
    if (record_cycle >= read_cycle && dropped)
      fail($sformatf("record in or after the read cycle dropped (delay %0d)", delay));
    if (record_cycle == read_cycle) $display("  delay %0d: record in the read cycle kept", delay);
    for (int n = 0; n < 8; n++) rd(EVENT, data);
    check_rd(EVENT, 0, "EVENT when empty");
  end
endtask

// ---------------------------------------------------------------------------
task automatic test_strobes();
  $display("strobes: gap rule on a random stream");
  manual_strobe = 1;
  for (int n = 0; n < 3000; n++) begin
    @(negedge clk);
    trx_strobe <= ($urandom % 6) == 0;
    trx_a0_i   <= 12'($urandom);
    trx_a1_i   <= 12'($urandom);
  end
  @(negedge clk);
  trx_strobe <= 1'b0;
  manual_strobe = 0;

  $display("strobes: strobe in the first cycle after reset");
  rst_n = 1'b0;
  repeat (3) @(posedge clk);
  rst_n = 1'b1;
  manual_strobe = 1;
  @(posedge rst_n_sync);
  trx_strobe <= 1'b1;
  @(posedge clk);
  @(negedge clk);
  trx_strobe <= 1'b0;
  repeat (3) @(posedge clk);
  if (seq_count !== 1)
    fail($sformatf("strobe in the first cycle after reset not accepted, counter %0d", seq_count));
  manual_strobe = 0;
endtask

// ---------------------------------------------------------------------------
task automatic test_no_bank_record();
  longint unsigned origin = 30000;
  longint unsigned t3 = origin + 3 * SLOT;
  longint due;
  logic [31:0] data;
  int ctx = -1;

  $display("no_bank_record: both banks held open past their deadlines");
  strobe_run = 1;
  start_timing(origin, 0, 300, 50);
  auto_done = 0;
  push_expect(make_desc(PDSCH, 1, origin + SLOT, 0, 14), OUT_QUEUED, "PDSCH slot 1");
  push_expect(make_desc(PDSCH, 2, origin + 2 * SLOT, 0, 14), OUT_QUEUED, "PDSCH slot 2");
  push_expect(make_desc(PDSCH, 3, t3, 2, 12), OUT_QUEUED, "PDSCH slot 3");

  // Hold the counter at the dispatch time of slot 3
  due = longint'(t3) - 300;
  wait_count(due);
  @(negedge clk);
  manual_strobe = 1;
  trx_strobe <= 1'b0;
  while (rejected_no_bank < 1 && model_count == due) @(posedge clk);
  if (rejected_no_bank != 1) fail("slot 3 PDSCH not rejected for no bank");

  $display("no_bank_record: free bank 0, then push a PDCCH at the rejected T");
  foreach (ctx_busy[c]) if (ctx_busy[c] && ctx_desc[c][7:4] == 1) ctx = c;
  if (ctx < 0) fail("test setup: slot 1 job not in flight");
  else finish_job(ctx, 0);
  while (model_slot[0].valid) @(posedge clk);
  push_expect(make_desc(PDCCH, 4, t3, 0, 2, 0), OUT_QUEUED, "PDCCH at the rejected T");
  repeat (20) @(posedge clk);
  if (model_count != due) fail("test setup: counter moved");
  if (rejected_no_bank != 2 || dispatched != 2)
    fail($sformatf("%0d dispatched, %0d no bank; expected 2, 2", dispatched, rejected_no_bank));

  $display("no_bank_record: STATUS and events");
  rd(STATUS, data);
  if (!data[ST_JOB_NO_BANK] || data[ST_JOB_LATE])
    fail($sformatf("STATUS %h after two no-bank rejections", data));
  wr(STATUS, 32'h1 << ST_JOB_NO_BANK);
  rd(STATUS, data);
  if (data[ST_JOB_NO_BANK]) fail("JOB_NO_BANK not cleared");

  // Let the rest finish
  manual_strobe = 0;
  auto_done = 1;
  drain(6 * SLOT);
endtask

task automatic run_test(string name);
  reset_block();
  case (name)
    "registers": test_registers();
    "push_checks": test_push_checks();
    "dispatch": test_dispatch();
    "late_pdsch": test_late_pdsch();
    "boundaries": test_boundaries();
    "shadow": test_shadow();
    "soft_reset": test_soft_reset();
    "status": test_status();
    "strobes": test_strobes();
    "no_bank_record": test_no_bank_record();
    "meas_registers": test_meas_registers();
    "meas_fifo": test_meas_fifo();
    "search_push": test_search_push();
    "ssb_job": test_ssb_job();
    "search": test_search();
    "search_no_candidate": test_search_no_candidate();
    "search_early_end": test_search_early_end();
    "search_soft_reset": test_search_soft_reset();
    "search_sss_cfo": test_search_sss_cfo();
    "search_held": test_search_held();
    "search_nco_commit": test_search_nco_commit();
    "search_commit_period": test_search_commit_period();
    "search_gating": test_search_gating();
    "search_late": test_search_late();
    "search_held_past": test_search_held_past();
    "search_held_inside": test_search_held_inside();
    "search_record_gap": test_search_record_gap();
    "search_no_bank": test_search_no_bank();
    "track_apply": test_track_apply();
    "track_missing": test_track_missing();
    "track_drift": test_track_drift();
    "drx_entry": test_drx_entry();
    "drx_wake": test_drx_wake();
    "drx_push_enable": test_drx_push_enable();
    "drx_apb": test_drx_apb();
    "drx_slept": test_drx_slept();
    "drx_ram_sleep": test_drx_ram_sleep();
    "drx_drift": test_drx_drift();
    "drx_loop_held": test_drx_loop_held();
    "drx_drain": test_drx_drain();
    "drx_nco": test_drx_nco();
    default: begin
      $display("TEST FAILED: unknown test %s", name);
      $fatal(1, "unknown test");
    end
  endcase
endtask

// Cell search and SSB job tests

localparam int SSB_STEP = 548;
int search_period = 6000;

// Candidate table of the snp_pss stand-in
int cand_timing[4];
int cand_cfo[4];
int cand_root[4];
int cand_gen[4];
bit [3:0] cand_valid;
int cand_best;

task automatic set_table();
  for (int c = 0; c < 4; c++) begin
    pss_cand_timing[21*c+:21] = 21'(cand_timing[c]);
    pss_cand_cfo[16*c+:16] = 16'(cand_cfo[c]);
    pss_cand_root[2*c+:2] = 2'(cand_root[c]);
    pss_cand_gen[4*c+:4] = 4'(cand_gen[c]);
  end
  pss_cand_valid = cand_valid;
  pss_best = 2'(cand_best);
endtask

// Symbol records with the samples they cover, logged from the sample marks
typedef struct {
  longint first;
  longint last;
  int shift0;
  int shift1;
  int gain;
  longint at;
} record_t;
record_t record_log[$];
longint sym_start_last = -1;
longint sym_start_prev = -1;

always @(posedge clk) begin
  if (checking && fe_sym_valid && sym_start_prev >= 0) begin
    record_t record;
    record.first  = sym_start_prev;
    record.last   = sym_start_last - 1;
    record.shift0 = fe_sym_shift0;
    record.shift1 = fe_sym_shift1;
    record.gain   = fe_sym_gain;
    record.at     = cycle;
    record_log.push_back(record);
    if (record_log.size() > 256) void'(record_log.pop_front());
  end
  if (checking && seq_smp_sym_start) begin
    sym_start_prev = sym_start_last;
    sym_start_last = seq_smp_index;
  end
end

// Search monitor: markers, takes, requests, snp_sss starts and releases
longint burst_start[16];
int bursts_seen = 0;
int search_requests = 0;
int sss_starts = 0;
int search_releases[$];
int search_allocs[$];
int ends_seen = 0;
int search_adv = 0;
int search_bank = 0;
bit [3:0] taken_in_burst[16];
int requests_of_cand[4];
bit search_checks = 1'b0;
bit sss_auto = 1'b1;
int sss_delay = 200;
int sss_delay_of[4] = '{-1, -1, -1, -1};
bit sss_grid_reads = 1'b0;
bit [3:0] sss_reading = '0;
int request_burst[4];
int first_request_burst = -1;
int grid_gate_misses = 0;

// Reads of the marker-1 burst held until the marker-2 window 0 reaches an age
localparam int SERVE_LIMIT = 1536;
int hold_to_age[4] = '{-1, -1, -1, -1};
longint window0_age[4];
int window0_late[4];
int late_requests = 0;

// Cycles in which snp_seq loads a take and in which snp_sss last started
// each candidate, and the windows that no record could cover from their load
longint take_cycle[16];
longint sss_start_cycle[4];
int missed_requests = 0;
int missed_young = 0;

// Counter at the last search request that snp_seq pushed for each slot
longint push_count[16];

always @(negedge clk) begin
  if (checking && u_seq.u_search.seq_search_req_push)
    push_count[u_seq.u_search.seq_search_req_sym] = model_count;
end

// Table of the snp_pss stand-in at each marker, and the increment at its take
bit auto_table = 1'b1;
int table_delay = 60;
int last_marker = 1;
bit [3:0] take_valid[16];
int take_timing[16][4];
int take_cfo[16][4];
int take_root[16][4];
int take_gen[16][4];
logic [31:0] take_nco[16];
int takes_seen = 0;

// Increment changes seen at boundaries
longint nco_change_at[$];

// Gain hold and search run at every sample passed to snp_fe
localparam int GAIN_HOLD_LEAD = 64 + 256;
bit gain_hold_log[longint];
bit gain_run_log[longint];

always @(posedge clk) begin
  if (checking && search_checks && seq_smp_valid) begin
    gain_hold_log[seq_smp_index] = seq_gain_hold;
    gain_run_log[seq_smp_index]  = seq_search_run;
  end
end

always @(posedge clk) begin
  if (checking && search_checks) begin
    if (seq_search_burst) begin
      if (!seq_smp_valid) fail("burst mark without a sample");
      if (seq_smp_index != model_search_start + longint'(bursts_seen) * search_period)
        fail($sformatf(
             "burst %0d at sample %0d, expected %0d",
             bursts_seen,
             seq_smp_index,
             model_search_start + longint'(bursts_seen) * search_period
             ));
      if (seq_search_burst_num !== 4'(bursts_seen))
        fail($sformatf("burst number %0d, expected %0d", seq_search_burst_num, bursts_seen));
      if (!seq_search_run) fail("burst mark while the search is not running");
      burst_start[bursts_seen] = seq_smp_index;
      $display("  cycle %0d: marker %0d at sample %0d", cycle, bursts_seen, seq_smp_index);
      if (auto_table && bursts_seen >= 1) begin
        automatic int marker = bursts_seen;
        fork
          deliver_table(marker);
        join_none
      end
      bursts_seen++;
    end
    if (sss_grid_req && !seq_gate_grid) grid_gate_misses++;
    if (seq_bank_alloc) search_allocs.push_back(seq_bank_alloc_id);
    if (seq_bank_release) search_releases.push_back(seq_bank_release_id);
    if (seq_search_end) begin
      ends_seen++;
      if (seq_search_run) fail("search still running at its end mark");
    end
    if (seq_fft_req_valid && fft_req_ready && seq_fft_req_search) check_search_request();
    if (seq_sss_start) check_sss_start();
  end
end

// Table after a marker, remembered for the requests when the marker takes
task automatic deliver_table(int k);
  repeat (table_delay) @(posedge clk);
  set_table();
  if (k >= 1 && k <= last_marker && cand_valid != 0) begin
    take_valid[k] = cand_valid;
    for (int c = 0; c < 4; c++) begin
      take_timing[k][c] = cand_timing[c];
      take_cfo[k][c] = cand_cfo[c];
      take_root[k][c] = cand_root[c];
      take_gen[k][c] = cand_gen[c];
    end
    take_nco[k] = seq_nco_inc;
    takes_seen++;
  end
  @(negedge clk);
  pss_period_done <= 1'b1;
  if (k < 16) take_cycle[k] = cycle + 1;
  @(negedge clk);
  pss_period_done <= 1'b0;
endtask

// Derotation increment of a candidate taken at marker k
function automatic logic [31:0] expected_rot(int k, int c);
  return 32'(take_cfo[k][c] * 2048) - take_nco[k];
endfunction

// Scan the records that snp_seq compares a window with, the last one at its
// load and every later one. The window is missed when it starts before the
// last record at its load, or when the first of them that reaches its last
// sample starts after that sample.
function automatic bit window_missed(longint first, longint load, output int shift0,
                                     output int shift1, output int gain);
  longint last = first + 511;
  int from = -1;
  shift0 = 15;
  shift1 = 15;
  gain   = 0;
  foreach (record_log[r]) if (record_log[r].at + 2 <= load) from = r;
  if (from >= 0 && record_log[from].first > first) begin
    if (record_log[from].last >= first && record_log[from].first <= last) begin
      shift0 = record_log[from].shift0;
      shift1 = record_log[from].shift1;
      gain   = record_log[from].gain;
    end
    return 1'b1;
  end
  if (from < 0) from = 0;
  for (int r = from; r < record_log.size(); r++) begin
    if (record_log[r].last >= first && record_log[r].first <= last) begin
      if (record_log[r].shift0 < shift0) shift0 = record_log[r].shift0;
      if (record_log[r].shift1 < shift1) shift1 = record_log[r].shift1;
      gain = record_log[r].gain;
    end
    if (record_log[r].last >= last) return record_log[r].first > last;
  end
  return 1'b0;
endfunction

// A search request must name the window of one candidate's SSB symbol
task automatic check_search_request();
  int c = seq_fft_req_sym / 4;
  int i = seq_fft_req_sym % 4;
  int k = -1;
  longint first;
  longint age;
  int shift0 = 15;
  int shift1 = 15;
  int gain = 0;
  longint load;
  bit missed;
  int seen_shift0;
  int seen_shift1;
  int seen_gain;

  // Find the take whose window this is, the latest first
  for (int n = bursts_seen - 1; n >= 1 && k < 0; n--)
    if (take_valid[n][c] &&
        seq_fft_req_start == 16'(burst_start[n] + take_timing[n][c] + SSB_STEP * i - search_adv))
      k = n;
  if (k < 1) begin
    fail($sformatf("search request for slot %0d start %h matches no take", seq_fft_req_sym,
                   seq_fft_req_start));
    return;
  end
  first = burst_start[k] + take_timing[k][c] + SSB_STEP * i - search_adv;
  if (seq_fft_req_bank !== 1'(search_bank))
    fail($sformatf("search request to bank %0d, the search holds %0d", seq_fft_req_bank,
                   search_bank));
  if (sss_reading[c])
    fail($sformatf("candidate %0d requested while snp_sss still reads its last burst", c));
  if (first_request_burst < 0) first_request_burst = k;
  request_burst[c] = k;
  foreach (record_log[r]) begin
    if (record_log[r].last >= first && record_log[r].first <= first + 511) begin
      if (record_log[r].shift0 < shift0) shift0 = record_log[r].shift0;
      if (record_log[r].shift1 < shift1) shift1 = record_log[r].shift1;
      gain = record_log[r].gain;
    end
  end

  // Load a held take with the snp_sss start of the burst before
  load = take_cycle[k];
  if (sss_start_cycle[c] - 1 > load) load = sss_start_cycle[c] - 1;
  missed = window_missed(first, load, seen_shift0, seen_shift1, seen_gain);
  if (missed) begin
    shift0 = seen_shift0;
    shift1 = seen_shift1;
    gain   = seen_gain;
  end

  if (model_count <= first + 511) fail("search request before its window is complete");
  age = push_count[seq_fft_req_sym] - first;
  if (seq_fft_req_late !== (age > SERVE_LIMIT || missed))
    fail($sformatf("candidate %0d symbol %0d requested at age %0d, missed %0d, with late flag %b",
                   c, i, age, missed, seq_fft_req_late));
  if (seq_fft_req_late === 1'b1) late_requests++;
  if (missed) begin
    missed_requests++;
    if (age <= SERVE_LIMIT) missed_young++;
    $display("  cycle %0d: candidate %0d symbol %0d of marker %0d missed, age %0d", cycle, c, i,
             k, age);
  end
  if (k == 2 && i == 0) begin
    window0_age[c]  = age;
    window0_late[c] = seq_fft_req_late;
  end
  if (seq_fft_req_shift0 !== 4'(shift0) || seq_fft_req_shift1 !== 4'(shift1) ||
      seq_fft_req_gain !== 5'(gain))
    fail($sformatf(
         "candidate %0d symbol %0d shifts %0d %0d gain %0d, expected %0d %0d %0d",
         c,
         i,
         seq_fft_req_shift0,
         seq_fft_req_shift1,
         seq_fft_req_gain,
         shift0,
         shift1,
         gain
         ));
  if (seq_fft_req_rot_inc !== expected_rot(k, c))
    fail($sformatf("candidate %0d symbol %0d derotation %h, expected %h", c, i,
                   seq_fft_req_rot_inc, expected_rot(k, c)));
  if (seq_fft_req_rot_offset !== 12'(SSB_STEP * i))
    fail($sformatf("candidate %0d symbol %0d phase offset %0d, expected %0d", c, i,
                   seq_fft_req_rot_offset, SSB_STEP * i));
  if (!seq_cand_lock[c]) fail($sformatf("candidate %0d not locked at its request", c));
  if (verbose)
    $display("  cycle %0d: search request candidate %0d symbol %0d start %h", cycle, c, i,
             seq_fft_req_start);
  taken_in_burst[k][c] = 1;
  requests_of_cand[c]++;
  search_requests++;
endtask

// A snp_sss start must follow the four written slots of its candidate
task automatic check_sss_start();
  int c = seq_sss_cand;
  int k = request_burst[c];
  int delay = sss_delay_of[c] >= 0 ? sss_delay_of[c] : sss_delay;
  sss_starts++;
  sss_start_cycle[c] = cycle;
  if (sss_reading[c]) fail($sformatf("candidate %0d started again before its read ended", c));
  sss_reading[c] = 1'b1;
  if (grid_search_written[16*search_bank+4*c+:4] !== 4'hF)
    fail("snp_sss started before its slots are written");
  if (seq_sss_bank !== 1'(search_bank) || seq_sss_slot !== 4'(4 * c))
    fail($sformatf("snp_sss start of candidate %0d in bank %0d slot %0d", c, seq_sss_bank,
                   seq_sss_slot));
  if (seq_sss_gen !== 4'(take_gen[k][c]) || seq_sss_root !== 2'(take_root[k][c]))
    fail($sformatf("snp_sss start of candidate %0d carries other table fields", c));
  if (seq_sss_cfo !== 16'(take_cfo[k][c]))
    fail($sformatf("snp_sss CFO %0d for candidate %0d, expected its frozen %0d",
                   $signed(seq_sss_cfo), c, take_cfo[k][c]));
  if (seq_sss_timing !== 32'(burst_start[k] + take_timing[k][c]))
    fail($sformatf("snp_sss timing %h, expected %h", seq_sss_timing,
                   32'(burst_start[k] + take_timing[k][c])));
  if (!seq_cand_lock[c]) fail($sformatf("candidate %0d not locked at its snp_sss start", c));
  $display("  cycle %0d: snp_sss start candidate %0d of marker %0d", cycle, c, k);
  if (sss_auto) begin
    fork
      sss_answer(c, delay);
    join_none
  end
endtask

// Stand-in read of one candidate: grid reads with gaps, then the done pulse
task automatic sss_answer(int c, int delay);
  int spent = 0;

  // Hold the read of the marker-1 burst until window 0 of the marker-2 burst
  // is the chosen age, then answer right after that sample
  if (hold_to_age[c] >= 0 && request_burst[c] == 1) begin
    longint target;
    while (!take_valid[2][c]) @(negedge clk);
    target = burst_start[2] + take_timing[2][c] - search_adv + hold_to_age[c];
    $display("  cycle %0d: snp_sss holds candidate %0d until sample %0d", cycle, c, target);
    while (model_count < target) @(negedge clk);
    delay = 0;
  end

  while (spent < delay) begin
    @(negedge clk);
    spent++;
    if (sss_grid_reads && spent % 50 == 10) sss_grid_req <= 1'b1;
    if (sss_grid_reads && spent % 50 == 14) sss_grid_req <= 1'b0;
  end
  sss_grid_req <= 1'b0;
  while (sss_cand_done) @(negedge clk);
  sss_reading[c]     = 1'b0;
  sss_cand_done      <= 1'b1;
  sss_cand_done_cand <= 2'(c);
  @(negedge clk);
  sss_cand_done <= 1'b0;
endtask

// Increment steps seen by snp_fe
logic [31:0] nco_seen = '0;
always @(posedge clk) begin
  if (checking && seq_nco_inc !== nco_seen) begin
    nco_change_at.push_back(model_count);
    if (verbose) $display("  cycle %0d: NCO increment %h at count %0d", cycle, seq_nco_inc,
                          model_count);
  end
  nco_seen = seq_nco_inc;
end

task automatic clear_search_log();
  bursts_seen = 0;
  search_requests = 0;
  sss_starts = 0;
  ends_seen = 0;
  takes_seen = 0;
  search_releases.delete();
  search_allocs.delete();
  nco_change_at.delete();
  gain_hold_log.delete();
  gain_run_log.delete();
  foreach (taken_in_burst[k]) taken_in_burst[k] = 0;
  foreach (take_valid[k]) take_valid[k] = 0;
  foreach (requests_of_cand[c]) requests_of_cand[c] = 0;
  foreach (request_burst[c]) request_burst[c] = 0;
  foreach (window0_age[c]) window0_age[c] = -1;
  foreach (take_cycle[k]) take_cycle[k] = -1;
  foreach (sss_start_cycle[c]) sss_start_cycle[c] = -1;
  late_requests = 0;
  missed_requests = 0;
  missed_young = 0;
  sss_reading = '0;
  first_request_burst = -1;
  grid_gate_misses = 0;
endtask

// Start timing unless it runs, configure the search and push one SEARCH job
task automatic start_search(int bursts, int adv, int tag, bit irq_flag, output longint t,
                            output int ctx, input bit timing = 1'b1, input int bank = 0);
  logic [191:0] desc;
  clear_search_log();
  search_adv = adv;
  search_bank = bank;
  last_marker = bursts > 2 ? bursts - 1 : 1;
  strobe_run = 1;
  if (timing) start_timing(40000, 3, 100, 0, adv);
  wr(SEARCH_PERIOD, search_period);
  wr(SEARCH_CFG, 32'h30 | (32'(bursts) << 16));
  wr(IRQ_MASK, 32'hF);
  t = model_s_next + 7680;
  desc = '0;
  desc[1:0] = 2'(SEARCH);
  desc[2] = irq_flag;
  desc[7:4] = 4'(tag);
  desc[95:32] = t;
  search_checks = 1;
  push_expect(desc, OUT_QUEUED, "SEARCH");
  while (!(seq_job_valid && seq_job_desc[1:0] == SEARCH)) @(posedge clk);
  ctx = seq_job_ctx;
  if (seq_job_bank !== 1'(bank)) fail($sformatf("search dispatched on bank %0d", seq_job_bank));
  repeat (3) @(posedge clk);
  if (search_allocs.size() == 0 || search_allocs[search_allocs.size()-1] != bank)
    fail("search took no bank or another bank");
  if (!seq_search_run) fail("search not running after its dispatch");
endtask

// Wait for the end mark, answer it and check the release and the event
task automatic finish_search(int ctx, int tag, bit irq_flag);
  logic [31:0] data;
  int releases;
  longint stop = model_count + 8 * search_period;
  while (ends_seen == 0 && model_count < stop) @(posedge clk);
  if (ends_seen != 1) begin
    fail("search did not end");
    return;
  end
  $display("  cycle %0d: search end, %0d requests, %0d snp_sss starts", cycle, search_requests,
           sss_starts);
  rd(SEARCH_STATUS, data);
  if (!data[0]) fail("SEARCH_STATUS.RUNNING low before the search finished");
  repeat (40) @(posedge clk);
  releases = 0;
  foreach (search_releases[r]) if (search_releases[r] == search_bank) releases++;
  if (releases != 0) fail("search bank released before snp_sss finished");
  search_releases.delete();
  @(negedge clk);
  sss_job_done     <= 1'b1;
  sss_job_done_ctx <= 3'(ctx);
  @(negedge clk);
  sss_job_done <= 1'b0;
  repeat (10) @(posedge clk);
  if (search_releases.size() != 1 || search_releases[0] != search_bank)
    fail($sformatf("search released %0d banks", search_releases.size()));
  ctx_busy[ctx] = 0;
  if (model_search_active) fail("no done event for the search");
  rd(SEARCH_STATUS, data);
  if (data[0]) fail("SEARCH_STATUS.RUNNING still set");
  rd(IRQ_STATUS, data);
  if (data[0] !== irq_flag) fail("JOB_DONE interrupt does not follow the search's IRQ bit");
  wr(IRQ_STATUS, 32'hF);
  for (int n = 0; n < 8; n++) begin
    rd(EVENT, data);
    if (data[31] && data[27:24] == 0 && data[3:0] == 4'(tag)) break;
    if (!data[31]) begin
      fail("no event record for the search");
      break;
    end
  end
endtask

// The gain hold must cover every sample from GAIN_HOLD_LEAD before a taking
// marker to the last window of the latest burst taken there, and no other
// sample. The samples between a marker whose table is empty and its table
// are not checked.
task automatic check_gain_hold();
  longint marker[16];
  longint burst_end[16];
  int held = 0;
  int checked = 0;
  int wrong = 0;
  for (int k = 1; k <= last_marker; k++) begin
    marker[k] = model_search_start + longint'(k) * search_period;
    burst_end[k] = -1;
    for (int c = 0; c < 4; c++) begin
      longint last = marker[k] + take_timing[k][c] - search_adv + 3 * SSB_STEP + 511;
      if (take_valid[k][c] && last > burst_end[k]) burst_end[k] = last;
    end
  end
  foreach (gain_hold_log[n]) begin
    bit expect_high = 1'b0;
    bit free = 1'b0;
    for (int k = 1; k <= last_marker; k++) begin
      if (gain_run_log[n] && n >= marker[k] - GAIN_HOLD_LEAD && n <= marker[k]) expect_high = 1'b1;
      if (n >= marker[k] && n <= burst_end[k]) expect_high = 1'b1;
      if (take_valid[k] == 0 && n > marker[k] && n <= marker[k] + 16) free = 1'b1;
    end
    if (!free && gain_hold_log[n] != expect_high) begin
      if (wrong < 10)
        fail($sformatf("gain hold %0d at sample %0d, expected %0d", gain_hold_log[n], n,
                       expect_high));
      wrong++;
    end
    held += gain_hold_log[n];
    checked++;
  end
  if (wrong > 0) fail($sformatf("gain hold wrong at %0d samples", wrong));
  $display("  gain hold checked at %0d samples, high at %0d", checked, held);
endtask

// Every candidate taken must have four requests and one snp_sss start per take
task automatic check_every_take();
  int starts = 0;
  check_gain_hold();
  for (int c = 0; c < 4; c++) begin
    int takes = 0;
    for (int k = 1; k < 16; k++) takes += take_valid[k][c];
    starts += takes;
    if (requests_of_cand[c] != 4 * takes)
      fail($sformatf("candidate %0d had %0d requests, expected %0d", c, requests_of_cand[c],
                     4 * takes));
  end
  if (sss_starts != starts) fail($sformatf("%0d snp_sss starts, expected %0d", sss_starts, starts));
  if (grid_gate_misses != 0)
    fail($sformatf("grid gate closed in %0d cycles of an snp_sss read", grid_gate_misses));
endtask

// ---------------------------------------------------------------------------
task automatic test_search_push();
  logic [191:0] desc;
  logic [191:0] ssb;
  longint unsigned t = 200000;

  $display("search_push: SEARCH uses only type, flag, tag and T");
  desc = '0;
  desc[1:0] = 2'(SEARCH);
  desc[95:32] = t;
  push_expect(desc, OUT_QUEUED, "SEARCH with zero fields");
  push_expect(make_desc(PDSCH, 2, t, 0, 14), OUT_MALFORMED, "PDSCH with the SEARCH's T");
  push_expect(make_desc(SSB, 3, t, 2, 4), OUT_MALFORMED, "SSB with the SEARCH's T");
  desc[7:4] = 4;
  push_expect(desc, OUT_MALFORMED, "second SEARCH with the same T");
  push_expect(make_desc(PDSCH, 5, t + 7680, 0, 14), OUT_QUEUED, "PDSCH in a later slot");
  desc[95:32] = t + 7680;
  push_expect(desc, OUT_MALFORMED, "SEARCH with the T of a queued PDSCH");
  desc[95:32] = t + 2 * 7680;
  desc[25:22] = 0;
  desc[119:115] = 0;
  desc[109:106] = 15;
  push_expect(desc, OUT_QUEUED, "SEARCH with fields that other jobs refuse");
  desc[95:32] = t;
  push_expect(desc, OUT_ORDER, "SEARCH out of order");

  $display("search_push: SSB checks");
  ssb = make_desc(SSB, 6, t + 3 * 7680, 2, 4);
  ssb[114:110] = 4;
  ssb[119:115] = 20;
  ssb[181:178] = 12;
  push_expect(ssb, OUT_QUEUED, "SSB at 12 RB_START + K_SSB = 60");
  push_expect(make_desc(PDSCH, 7, t + 3 * 7680, 0, 14), OUT_QUEUED, "PDSCH in the SSB's slot");
  push_expect(make_desc(PDCCH, 8, t + 3 * 7680, 0, 2), OUT_MALFORMED, "PDCCH sharing symbols");
  push_expect(ssb, OUT_MALFORMED, "second SSB of one slot");
  ssb[95:32] = t + 4 * 7680;
  ssb[181:178] = 13;
  push_expect(ssb, OUT_MALFORMED, "SSB at 61");
  ssb[181:178] = 0;
  ssb[114:110] = 6;
  ssb[119:115] = 1;
  push_expect(ssb, OUT_MALFORMED, "SSB at 72");
  ssb = make_desc(SSB, 9, t + 4 * 7680, 2, 3);
  push_expect(ssb, OUT_MALFORMED, "SSB of three symbols");
  ssb = make_desc(SSB, 9, t + 4 * 7680, 2, 5);
  push_expect(ssb, OUT_MALFORMED, "SSB of five symbols");
  ssb = make_desc(SSB, 9, t + 4 * 7680, 2, 4);
  ssb[10] = 1;
  push_expect(ssb, OUT_MALFORMED, "SSB with two layers");
  ssb = make_desc(SSB, 9, t + 4 * 7680, 2, 4, 14'h0, 14'h0010);
  push_expect(ssb, OUT_MALFORMED, "SSB with a capture");
  ssb = make_desc(SSB, 9, t + 4 * 7680, 11, 4);
  push_expect(ssb, OUT_MALFORMED, "SSB past symbol 13");
  ssb = make_desc(SSB, 9, t + 4 * 7680, 10, 4);
  ssb[10:8] = 3'b011;
  push_expect(ssb, OUT_QUEUED, "SSB in symbols 10 to 13, MOD ignored");
endtask

// ---------------------------------------------------------------------------
task automatic test_ssb_job();
  longint unsigned origin = 30000;
  logic [191:0] ssb;
  logic [31:0] data;
  int done_events = 0;

  $display("ssb_job: SSB and PDSCH in one slot, SSB alone in the next");
  strobe_run = 1;
  start_timing(origin, -2, 400, 0, 6);
  ssb = make_desc(SSB, 1, origin + 7680, 2, 4) | (192'd1 << 2);
  push_expect(ssb, OUT_QUEUED, "SSB slot 1");
  push_expect(make_desc(PDSCH, 2, origin + 7680, 6, 8, 14'h0100), OUT_QUEUED, "PDSCH slot 1");
  push_expect(make_desc(SSB, 3, origin + 2 * 7680, 8, 4), OUT_QUEUED, "SSB slot 2");
  drain(12 * 7680);
  if (dispatched != 3) fail($sformatf("%0d jobs dispatched, expected 3", dispatched));
  for (int n = 0; n < 8; n++) begin
    rd(EVENT, data);
    if (data[31] && data[27:24] == 0) done_events++;
  end
  if (done_events != 3) fail($sformatf("%0d done events, expected 3", done_events));
  rd(IRQ_STATUS, data);
  if (!data[0]) fail("JOB_DONE missing for the SSB job with its IRQ bit");
  check_rd(QUEUE_STATUS, 32'h200, "QUEUE_STATUS after the SSB jobs");

  $display("ssb_job: SSB and PDSCH finishing in the same cycle");
  auto_done = 0;
  push_expect(make_desc(SSB, 4, model_s_next + 7680, 2, 4), OUT_QUEUED, "SSB");
  push_expect(make_desc(PDSCH, 5, model_s_next + 7680, 0, 14), OUT_QUEUED, "PDSCH");
  while (dispatched != 5) @(posedge clk);
  repeat (4) @(posedge clk);
  begin
    int ssb_ctx = -1;
    int pdsch_ctx = -1;
    int events_before;
    for (int c = 0; c < 6; c++) begin
      if (ctx_busy[c] && ctx_desc[c][1:0] == SSB) ssb_ctx = c;
      if (ctx_busy[c] && ctx_desc[c][1:0] == PDSCH) pdsch_ctx = c;
    end
    wait (grid_written[14*ctx_bank[pdsch_ctx]+:14] == 14'h3FFF);
    ctx_busy[ssb_ctx] = 0;
    ctx_busy[pdsch_ctx] = 0;
    @(negedge clk);
    events_before = events_written;
    sss_job_done     <= 1'b1;
    sss_job_done_ctx <= 3'(ssb_ctx);
    eq_job_done      <= 1'b1;
    eq_job_done_ctx  <= 3'(pdsch_ctx);
    @(negedge clk);
    sss_job_done <= 1'b0;
    eq_job_done  <= 1'b0;

    // The SSB job ends only with its last beat, some cycles after its record
    repeat (20) @(negedge clk);
    if (events_written != events_before + 1)
      fail($sformatf("%0d events after the record and the PDSCH end, expected 1",
                     events_written - events_before));
    eq_job_done         <= 1'b1;
    eq_job_done_ctx     <= 3'(ssb_ctx);
    eq_job_done_flagged <= 1'b1;
    @(negedge clk);
    eq_job_done         <= 1'b0;
    eq_job_done_flagged <= 1'b0;
    model_slot[ctx_bank[ssb_ctx]].jobs--;
  end
  auto_done = 1;
  drain(4 * 7680);
  check_ssb_events(5, 4);

  $display("ssb_job: flagged last beat ahead of the record");
  auto_done = 0;
  push_expect(make_desc(SSB, 6, model_s_next + 7680, 8, 4), OUT_QUEUED, "SSB");
  while (dispatched != 6) @(posedge clk);
  repeat (4) @(posedge clk);
  begin
    int ssb_ctx = -1;
    for (int c = 0; c < 6; c++) if (ctx_busy[c] && ctx_desc[c][1:0] == SSB) ssb_ctx = c;
    wait (grid_written[14*ctx_bank[ssb_ctx]+8+:4] == 4'hF);
    ctx_busy[ssb_ctx] = 0;
    @(negedge clk);
    eq_job_done         <= 1'b1;
    eq_job_done_ctx     <= 3'(ssb_ctx);
    eq_job_done_flagged <= 1'b1;
    @(negedge clk);
    eq_job_done         <= 1'b0;
    eq_job_done_flagged <= 1'b0;
    repeat (5) @(negedge clk);
    sss_job_done     <= 1'b1;
    sss_job_done_ctx <= 3'(ssb_ctx);
    @(negedge clk);
    sss_job_done <= 1'b0;
    model_slot[ctx_bank[ssb_ctx]].jobs--;
  end
  auto_done = 1;
  drain(4 * 7680);
  check_ssb_events(-1, 6);
endtask

// Read the event FIFO: one done record of tag done_tag, unless negative, and one flagged of flag_tag
task automatic check_ssb_events(int done_tag, int flag_tag);
  logic [31:0] data;
  int done_events = 0;
  int flagged_events = 0;
  for (int n = 0; n < 8; n++) begin
    rd(EVENT, data);
    if (data[31] && data[27:24] == 0 && int'(data[3:0]) == done_tag) done_events++;
    else if (data[31] && data[27:24] == 1 && int'(data[3:0]) == flag_tag) flagged_events++;
    else if (data[31]) fail($sformatf("unexpected event %08h", data));
  end
  if (done_events != (done_tag < 0 ? 0 : 1))
    fail($sformatf("%0d done events of tag %0d", done_events, done_tag));
  if (flagged_events != 1)
    fail($sformatf("%0d flagged events of SSB tag %0d, expected 1", flagged_events, flag_tag));
endtask

// ---------------------------------------------------------------------------
task automatic test_search();
  longint t;
  int ctx;
  logic [31:0] data;

  $display("search: three candidates, takes at markers 1 and 2, no NCO load");
  cand_valid  = 4'b0111;
  cand_timing = '{700, 1600, 1500, 0};
  cand_cfo    = '{-4200, 9000, 300, 0};
  cand_root   = '{1, 2, 0, 0};
  cand_gen    = '{3, 1, 7, 0};
  cand_best   = 2;
  start_search(3, 8, 11, 1, t, ctx);
  if (model_search_start != t + 3) fail("test setup: search start differs");

  // First period: no table yet
  wait (bursts_seen == 2);
  rd(SEARCH_STATUS, data);
  if (data[1:0] != 2'b11) fail($sformatf("SEARCH_STATUS %h in the first period", data));
  wait (takes_seen == 1);
  repeat (8) @(posedge clk);
  check_rd(NCO_INC, 0, "NCO_INC left alone by the search");
  rd(SEARCH_STATUS, data);
  if (data[1] || data[11:8] != 4'b0111 || data[13:12] != 2 || data[7:4] != 1)
    fail($sformatf("SEARCH_STATUS %h after the first period", data));

  $display("search: a PDSCH pushed during the search runs in the other bank");
  push_expect(make_desc(PDSCH, 12, model_s_next + 7680, 0, 14), OUT_QUEUED, "PDSCH in bank 1");

  $display("search: candidate 1 is replaced at marker 2");
  wait (bursts_seen == 3);
  cand_gen[1] = 2;
  cand_timing[1] = 2600;
  finish_search(ctx, 11, 1);
  repeat (20) @(posedge clk);
  if (rejected_late != 0 || rejected_no_bank != 0) fail("job beside the search rejected");
  if (bursts_seen != 3) fail($sformatf("%0d markers, expected 3", bursts_seen));
  if (takes_seen != 2) fail($sformatf("%0d takes, expected 2", takes_seen));
  for (int c = 0; c < 3; c++)
    if (requests_of_cand[c] != 8)
      fail($sformatf("candidate %0d had %0d requests, expected 8", c, requests_of_cand[c]));
  check_every_take();
  search_checks = 0;
  drain(4 * 7680);
endtask

// ---------------------------------------------------------------------------
task automatic test_search_no_candidate();
  longint t;
  int ctx;
  $display("search_no_candidate: empty table ends the search after the first period");
  cand_valid = 4'b0000;
  cand_best  = 0;
  start_search(3, 0, 5, 0, t, ctx);
  finish_search(ctx, 5, 0);
  if (search_requests != 0 || sss_starts != 0)
    fail("empty search requested transforms or started snp_sss");
  if (nco_change_at.size() != 0) fail("empty search changed the NCO increment");
  search_checks = 0;
endtask

// ---------------------------------------------------------------------------
task automatic test_search_early_end();
  longint t;
  int ctx;
  $display("search_early_end: margin reached after the first burst, gating on");
  cand_valid  = 4'b1001;
  cand_timing = '{300, 0, 0, 1500};
  cand_cfo    = '{100, 0, 0, -30000};
  cand_root   = '{0, 0, 0, 2};
  cand_gen    = '{0, 0, 0, 9};
  cand_best   = 0;
  start_search(8, 36, 9, 0, t, ctx);
  wr(GATE_CFG, 32'h1);
  sss_lead = 1'b1;
  finish_search(ctx, 9, 0);
  check_rd(NCO_INC, 0, "NCO_INC left alone with the register file gated");
  sss_lead = 1'b0;
  if (bursts_seen != 2) fail($sformatf("%0d markers, expected 2", bursts_seen));
  if (sss_starts != 2) fail($sformatf("%0d snp_sss starts, expected 2", sss_starts));
  check_every_take();
  wr(GATE_CFG, 32'h0);
  search_checks = 0;
endtask

// ---------------------------------------------------------------------------
task automatic test_search_soft_reset();
  longint t;
  int ctx;
  $display("search_soft_reset: soft reset while the first burst is read");
  cand_valid  = 4'b0011;
  cand_timing = '{900, 1200, 0, 0};
  cand_cfo    = '{0, 4096, 0, 0};
  cand_root   = '{0, 1, 0, 0};
  cand_gen    = '{0, 0, 0, 0};
  cand_best   = 0;
  sss_auto    = 0;
  start_search(4, 4, 6, 1, t, ctx);
  wait (sss_starts == 1);
  wr(CTRL, 32'h3);
  model_srst_busy = 1;
  model_queue.delete();
  expected_actions.delete();
  model_last_valid = 0;
  model_search_active = 0;
  foreach (ctx_busy[c]) ctx_busy[c] = 0;
  repeat (10) @(posedge clk);
  model_srst_busy = 0;
  if (seq_search_run || seq_cand_lock != 0) fail("search still running after the soft reset");
  if (ends_seen != 0) fail("soft reset gave a search end mark");
  check_rd(QUEUE_STATUS, 32'h200, "QUEUE_STATUS after the soft reset");
  check_rd(SEARCH_STATUS, 0, "SEARCH_STATUS after the soft reset");
  check_rd(EVENT, 0, "no event for the search");
  sss_auto = 1;
  search_checks = 0;

  $display("search_soft_reset: jobs run normally afterwards");
  push_expect(make_desc(PDSCH, 7, model_s_next + 7680, 0, 14), OUT_QUEUED, "PDSCH after the reset");
  drain(4 * 7680);
endtask

// ---------------------------------------------------------------------------
task automatic test_search_no_bank();
  logic [191:0] desc;
  longint t;
  int ctx;
  $display("search_no_bank: a SEARCH due while both banks hold slots");
  strobe_run = 1;
  start_timing(20000, 0, 300, 16000, 0);
  push_expect(make_desc(PDCCH, 1, 20000 + 7680, 0, 2, 0, 14'h3FFC), OUT_QUEUED, "PDCCH bank 0");
  push_expect(make_desc(PDCCH, 2, 20000 + 2 * 7680, 0, 2, 0, 14'h3FFC), OUT_QUEUED, "PDCCH bank 1");
  desc = '0;
  desc[1:0] = 2'(SEARCH);
  desc[7:4] = 4'd3;
  desc[95:32] = 20000 + 3 * 7680;
  push_expect(desc, OUT_QUEUED, "SEARCH one slot later");
  drain(12 * 7680);
  if (rejected_no_bank != 1 || dispatched != 2)
    fail($sformatf("%0d dispatched, %0d no bank; expected 2, 1", dispatched, rejected_no_bank));
  if (seq_search_run) fail("rejected search is running");

  $display("search_no_bank: a SEARCH beside one slot takes the other bank");
  push_expect(make_desc(PDCCH, 4, model_s_next + 7680, 0, 2, 0, 14'h3FFC), OUT_QUEUED, "PDCCH");
  wait_samples(7680);
  cand_valid  = 4'b0001;
  cand_timing = '{1000, 0, 0, 0};
  cand_cfo    = '{-700, 0, 0, 0};
  cand_root   = '{2, 0, 0, 0};
  cand_gen    = '{5, 0, 0, 0};
  cand_best   = 0;
  start_search(2, 0, 5, 0, t, ctx, 1'b0, 1);
  finish_search(ctx, 5, 0);
  check_every_take();
  search_checks = 0;
  drain(4 * 7680);
endtask

// ---------------------------------------------------------------------------
task automatic test_search_sss_cfo();
  longint t;
  int ctx;
  $display("search_sss_cfo: frozen CFO to snp_sss, derotation against the NCO increment");
  cand_valid  = 4'b1111;
  cand_timing = '{300, 700, 1100, 1500};
  cand_cfo    = '{1000, 1000 + 2 * 4096 + 2047, 1000 - 5 * 4096, -32768};
  cand_root   = '{0, 1, 2, 0};
  cand_gen    = '{1, 2, 3, 4};
  cand_best   = 0;
  strobe_run  = 1;
  start_timing(40000, 3, 100, 0, 0);
  wr(NCO_INC, 32'h8765_4321);
  start_search(1, 0, 3, 0, t, ctx, 1'b0);
  finish_search(ctx, 3, 0);
  if (takes_seen != 1 || take_nco[1] !== 32'h8765_4321)
    fail($sformatf("%0d takes with increment %h", takes_seen, take_nco[1]));
  check_every_take();
  search_checks = 0;
endtask

// ---------------------------------------------------------------------------
task automatic test_search_held();
  longint t;
  int ctx;
  $display("search_held: a candidate still read at the next marker and one whose windows cross it");
  cand_valid      = 4'b0111;
  cand_timing     = '{300, 5400, 1800, 0};
  cand_cfo        = '{0, 0, 0, 0};
  cand_root       = '{0, 1, 2, 0};
  cand_gen        = '{0, 0, 0, 0};
  cand_best       = 0;
  sss_delay_of[0] = search_period * 10 + 3000;
  start_search(3, 4, 8, 0, t, ctx);
  finish_search(ctx, 8, 0);
  check_every_take();
  if (bursts_seen != 4) fail($sformatf("%0d markers, expected 4", bursts_seen));
  sss_delay_of[0] = -1;
  search_checks   = 0;

  $display("search_held: a replaced candidate kept behind its crossing burst, one dropped");
  cand_valid  = 4'b0011;
  cand_timing = '{5400, 5500, 0, 0};
  cand_gen    = '{1, 1, 0, 0};
  start_search(3, 4, 10, 0, t, ctx, 1'b0);
  wait (bursts_seen == 2);
  repeat (table_delay + 10) @(posedge clk);
  cand_gen    = '{2, 2, 0, 0};
  cand_timing = '{5700, 200, 0, 0};
  finish_search(ctx, 10, 0);
  if (requests_of_cand[0] != 8 || requests_of_cand[1] != 4)
    fail($sformatf("candidates 0 and 1 had %0d and %0d requests, expected 8 and 4",
                   requests_of_cand[0], requests_of_cand[1]));
  if (sss_starts != 3) fail($sformatf("%0d snp_sss starts, expected 3", sss_starts));
  search_checks = 0;

  $display("search_held: BURSTS of 1 takes exactly one burst");
  cand_valid      = 4'b0111;
  cand_timing     = '{300, 5400, 1800, 0};
  cand_gen        = '{0, 0, 0, 0};
  sss_delay_of[1] = search_period * 10;
  start_search(1, 4, 9, 0, t, ctx, 1'b0);
  finish_search(ctx, 9, 0);
  check_every_take();
  sss_delay_of[1] = -1;
  search_checks   = 0;
endtask

// First increment step at or after a sample
function automatic longint nco_step_after(longint sample);
  foreach (nco_change_at[n]) if (nco_change_at[n] >= sample) return nco_change_at[n];
  return -1;
endfunction

// ---------------------------------------------------------------------------
task automatic test_search_nco_commit();
  longint t;
  int ctx;
  longint burst_end;
  longint step;
  $display("search_nco_commit: an NCO_INC commit inside a burst waits for its last window");
  cand_valid    = 4'b0001;
  cand_timing   = '{1000, 0, 0, 0};
  cand_cfo      = '{-5000, 0, 0, 0};
  cand_root     = '{2, 0, 0, 0};
  cand_gen      = '{1, 0, 0, 0};
  cand_best     = 0;
  search_period = 6000;
  start_search(2, 2, 4, 0, t, ctx);
  wait (takes_seen == 1);
  wr(NCO_INC, 32'h0012_3400);
  finish_search(ctx, 4, 0);
  check_every_take();
  wait_samples(8000);
  burst_end = burst_start[1] + 1000 + 3 * SSB_STEP + 511 - 2;
  step = nco_step_after(burst_start[1]);
  if (step < 0 || step <= burst_end)
    fail($sformatf("increment stepped at %0d, inside the burst ending at %0d", step, burst_end));
  if (step > burst_end + 7680)
    fail($sformatf("increment stepped at %0d, a slot after the burst end %0d", step, burst_end));
  if (seq_nco_inc !== 32'h0012_3400) fail("NCO_INC commit never applied");
  search_checks = 0;

  $display("search_nco_commit: a commit 20 samples before a taking marker waits as well");
  search_period = 7700;
  start_search(2, 2, 5, 0, t, ctx, 1'b0);
  wait (bursts_seen == 1);
  wr(NCO_INC, 32'h0000_0000);
  finish_search(ctx, 5, 0);
  check_every_take();
  wait_samples(8000);
  if (take_nco[1] !== 32'h0012_3400) fail("increment changed at the boundary before the marker");
  step = nco_step_after(burst_start[1] - 64);
  burst_end = burst_start[1] + 1000 + 3 * SSB_STEP + 511 - 2;
  if (step <= burst_end) fail($sformatf("increment stepped at %0d inside the burst", step));
  search_period = 6000;
  search_checks = 0;
endtask

// ---------------------------------------------------------------------------
task automatic test_search_commit_period();
  longint t;
  int ctx;
  longint step;
  $display("search_commit_period: commits between the bursts of a search apply at once");
  cand_valid    = 4'b0011;
  cand_timing   = '{200, 900, 0, 0};
  cand_cfo      = '{600, -2000, 0, 0};
  cand_root     = '{0, 1, 0, 0};
  cand_gen      = '{2, 0, 0, 0};
  cand_best     = 1;
  search_period = 30720;
  start_search(4, 4, 10, 0, t, ctx);
  wait (takes_seen == 1);
  wait (sss_starts == 2);
  wr(NCO_INC, 32'h0000_4000);
  wait (takes_seen == 2);
  finish_search(ctx, 10, 0);
  step = nco_step_after(burst_start[1]);
  if (step < 0 || step > burst_start[2] - 64)
    fail($sformatf("commit between the bursts applied at %0d, marker 2 at %0d", step,
                   burst_start[2]));
  if (take_nco[2] !== 32'h0000_4000 || take_nco[1] !== 32'h0)
    fail($sformatf("takes with increments %h and %h", take_nco[1], take_nco[2]));
  if (takes_seen != 3) fail($sformatf("%0d takes, expected 3", takes_seen));
  check_every_take();
  search_period = 6000;
  search_checks = 0;
endtask

// ---------------------------------------------------------------------------
task automatic test_search_gating();
  longint t;
  int ctx;
  $display("search_gating: GATE_CFG toggled in mid-search, snp_sss reading the grid");
  cand_valid     = 4'b1011;
  cand_timing    = '{600, 2000, 0, 3500};
  cand_cfo       = '{700, -900, 0, 4000};
  cand_root      = '{1, 1, 0, 2};
  cand_gen       = '{0, 5, 0, 7};
  cand_best      = 0;
  sss_grid_reads = 1'b1;
  sss_delay      = 3000;
  start_search(3, 0, 6, 1, t, ctx);
  fork
    begin
      for (int n = 0; n < 12; n++) begin
        wait_samples(1700);
        wr(GATE_CFG, 32'(n % 2 == 0));
      end
    end
  join
  wr(GATE_CFG, 32'h1);
  finish_search(ctx, 6, 1);
  check_every_take();
  wr(GATE_CFG, 32'h0);
  sss_grid_reads = 1'b0;
  sss_delay      = 200;
  search_checks  = 0;
endtask

// ---------------------------------------------------------------------------
// Hold each candidate's first read until window 0 of its second burst is the
// age given, and check the late flag of every window against the counter
task automatic run_late_search(int tag, int ages[4], bit [3:0] valid);
  longint t;
  int ctx;
  int expected = 0;
  cand_valid  = valid;
  cand_timing = '{300, 1100, 1900, 2700};
  cand_cfo    = '{-1200, 500, 0, 3000};
  cand_root   = '{0, 1, 2, 1};
  cand_gen    = '{1, 2, 3, 4};
  cand_best   = 0;
  hold_to_age = ages;
  for (int c = 0; c < 4; c++) expected += valid[c] ? 8 : 0;
  start_search(3, 4, tag, 0, t, ctx, tag == 1);
  while (search_requests < expected && model_count < t + 4 * search_period + 120000)
    @(posedge clk);
  finish_search(ctx, tag, 0);
  check_every_take();
  for (int c = 0; c < 4; c++) begin
    if (!valid[c]) continue;
    $display("search_late: candidate %0d window 0 of marker 2 requested at age %0d, late %0d",
             c, window0_age[c], window0_late[c]);
    if (window0_age[c] != longint'(ages[c]))
      fail($sformatf("candidate %0d window 0 requested at age %0d, the test holds it to %0d", c,
                     window0_age[c], ages[c]));
  end
  $display("search_late: %0d of %0d search requests late", late_requests, search_requests);
  hold_to_age   = '{-1, -1, -1, -1};
  search_checks = 0;
endtask

task automatic test_search_late();
  strobe_period = 8;

  $display("search_late: ages 1,536, 1,537, 32,768 and 66,000 samples");
  search_period = 10000;
  run_late_search(1, '{1536, 1537, 32768, 66000}, 4'b1111);

  $display("search_late: ages 67,073 and 100,000 samples");
  search_period = 12000;
  run_late_search(2, '{67073, 100000, -1, -1}, 4'b0011);

  search_period = 6000;
  strobe_period = 10;
endtask

// ---------------------------------------------------------------------------
task automatic test_search_held_past();
  longint t;
  int ctx;
  longint stop;
  $display("search_held_past: a take held behind reads of 15,000 samples loads after its windows");
  cand_valid      = 4'b0001;
  cand_timing     = '{300, 0, 0, 0};
  cand_cfo        = '{0, 0, 0, 0};
  cand_root       = '{0, 0, 0, 0};
  cand_gen        = '{0, 0, 0, 0};
  cand_best       = 0;
  search_period   = 4500;
  sss_delay_of[0] = 150000;
  start_search(4, 0, 8, 0, t, ctx);

  // Wait for three reads, then end and release
  stop = model_count + 80000;
  while (ends_seen == 0 && model_count < stop) @(posedge clk);
  finish_search(ctx, 8, 0);
  check_every_take();
  $display("search_held_past: %0d takes, %0d requests, %0d late, %0d missed, %0d snp_sss starts",
           takes_seen, search_requests, late_requests, missed_requests, sss_starts);
  if (takes_seen != 3) fail($sformatf("%0d takes, expected 3", takes_seen));
  if (missed_requests != 4)
    fail($sformatf("%0d windows missed at their load, expected the 4 of marker 3",
                   missed_requests));
  if (seq_cand_lock != 0) fail($sformatf("candidates %b still locked", seq_cand_lock));
  sss_delay_of[0] = -1;
  search_period   = 6000;
  search_checks   = 0;
endtask

// ---------------------------------------------------------------------------
task automatic test_search_held_inside();
  longint t;
  int ctx;
  longint stop;
  int read;
  if (!$value$plusargs("held_read=%d", read)) read = 90000;
  $display("search_held_inside: a take held behind reads of %0d cycles loads inside its windows",
           read);
  cand_valid      = 4'b0001;
  cand_timing     = '{300, 0, 0, 0};
  cand_cfo        = '{0, 0, 0, 0};
  cand_root       = '{0, 0, 0, 0};
  cand_gen        = '{0, 0, 0, 0};
  cand_best       = 0;
  search_period   = 4500;
  sss_delay_of[0] = read;
  start_search(4, 0, 8, 0, t, ctx);

  // Wait for three reads, then end and release
  stop = model_count + 80000;
  while (ends_seen == 0 && model_count < stop) @(posedge clk);
  finish_search(ctx, 8, 0);
  check_every_take();
  $display("search_held_inside: %0d takes, %0d requests, %0d late, %0d missed, %0d snp_sss starts",
           takes_seen, search_requests, late_requests, missed_requests, sss_starts);
  if (takes_seen != 3) fail($sformatf("%0d takes, expected 3", takes_seen));
  if (missed_requests != 3)
    fail($sformatf("%0d windows missed at their load, expected the first 3 of marker 3",
                   missed_requests));
  if (seq_cand_lock != 0) fail($sformatf("candidates %b still locked", seq_cand_lock));
  sss_delay_of[0] = -1;
  search_period   = 6000;
  search_checks   = 0;
endtask

// ---------------------------------------------------------------------------
task automatic test_search_record_gap();
  longint t;
  int ctx;
  longint marker1;
  longint marker2;
  $display("search_record_gap: records withheld under the last samples of waiting windows");
  cand_valid    = 4'b0011;
  cand_timing   = '{300, 2000, 0, 0};
  cand_cfo      = '{-1200, 500, 0, 0};
  cand_root     = '{0, 1, 0, 0};
  cand_gen      = '{1, 2, 0, 0};
  cand_best     = 0;
  search_period = 6000;
  start_search(3, 4, 12, 0, t, ctx);
  marker1 = model_search_start + search_period;
  marker2 = marker1 + search_period;

  // Withhold the record under the end of window 1 of candidate 0 at marker 1
  // and of window 3 of candidate 1 at marker 2, and both records under window
  // 2 of candidate 0 at marker 2, the first of which ends its window 1
  record_drop.push_back(marker1 + 300 - 4 + SSB_STEP + 511);
  record_drop.push_back(marker2 + 300 - 4 + 2 * SSB_STEP);
  record_drop.push_back(marker2 + 300 - 4 + 2 * SSB_STEP + 511);
  record_drop.push_back(marker2 + 2000 - 4 + 3 * SSB_STEP + 511);
  finish_search(ctx, 12, 0);
  check_every_take();
  $display("search_record_gap: %0d requests, %0d late, %0d missed, %0d of them at most %0d old",
           search_requests, late_requests, missed_requests, missed_young, SERVE_LIMIT);
  if (missed_requests != 4)
    fail($sformatf("%0d windows missed by the records, expected 4", missed_requests));
  if (missed_young == 0) fail("no missed window younger than the buffer limit");
  record_drop.delete();
  search_checks = 0;
endtask

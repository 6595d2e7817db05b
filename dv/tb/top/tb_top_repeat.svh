// Search run twice from a hardware reset

  bit [31:0] repeat_records[$] [4];
  bit [31:0] repeat_events [$];
  bit [31:0] repeat_status;
  bit [31:0] repeat_irq;
  bit [31:0] repeat_search;

  // First sample at which the loaded stimulus departs from the words given, -1 if none
  function automatic longint repeat_difference(int words[]);
    if (words.size() != trx.pre_words.size()) return 0;
    foreach (words[index]) if (words[index] != trx.pre_words[index]) return longint'(index / 4);
    return -1;
  endfunction

  // Last sample that can reach a record: the end of period BURSTS or the last window of
  // an SSB sent in that period, whichever is later
  function automatic longint repeat_last_sample(int bursts, int period, int advance);
    longint start;
    longint last;
    longint window_end;
    start = -1;
    foreach (job_words[index])
    if (job_words[index][0][SNP_D0_TYPE_LSB+:SNP_D0_TYPE_W] == 0)
      start = {job_words[index][2], job_words[index][1]} + longint'(timing);
    if (start < 0 || period <= 0) return -1;
    last = start + longint'(bursts) * longint'(period) - 1;
    foreach (search_truth[row]) begin
      if (search_truth[row].pss_sample < start + longint'(bursts - 1) * longint'(period)
          || search_truth[row].pss_sample >= start + longint'(bursts) * longint'(period))
        continue;
      window_end = search_truth[row].pss_sample - longint'(advance) + 3 * 548 + 511;
      if (window_end > last) last = window_end;
    end
    return last;
  endfunction

  // Read the SEARCH_CFG reset value in the first cycle after a hardware reset
  task automatic repeat_reset_read(string where);
    bit [31:0] data;
    bit        error;
    apb.access(1'b0, SNP_REG_SEARCH_CFG, 32'd0, 4'd0, data, error, 1'b1);
    if (error || data != SNP_SEARCH_CFG_RESET)
      fail($sformatf(
           "%s: SEARCH_CFG %08h error %0d in the first cycle after reset, expected %08h",
           where,
           data,
           error,
           SNP_SEARCH_CFG_RESET
           ));
  endtask

  // Records, events and status of one run, each checked against the interface rules
  task automatic repeat_collect(string where, int tag);
    bit [31:0] record         [4];
    bit [31:0] data;
    int        last_candidate;
    int        overrun;
    if (!$value$plusargs("expect_overrun=%d", overrun)) overrun = 0;

    // Wait for the search to end
    wait_idle(longint'(trx.count) * 12 + 400000, where);
    wait_beats(longint'(trx.count) * 12 + 200000);
    apb.read_ok(SNP_REG_SEARCH_STATUS, repeat_search);
    if (repeat_search[SNP_SS_RUNNING_BIT])
      fail($sformatf("%s: SEARCH_STATUS %08h at the end", where, repeat_search));

    // Drain the measurement FIFO
    repeat_records.delete();
    last_candidate = -1;
    for (int number = 0; number <= SNP_MEAS_DEPTH; number++) begin
      read_meas(record);
      if (!record[0][SNP_MEAS_VALID_BIT]) break;
      if (number == SNP_MEAS_DEPTH)
        fail($sformatf("%s: MEAS0 still valid after the FIFO depth", where));
      note($sformatf("%s: record %0d %s", where, number, record_text(record)));
      repeat_records.push_back(record);
      if (record[0][SNP_MEAS_TYPE_LSB+:SNP_MEAS_TYPE_W] != SNP_MEAS_SEARCH
          || int'(record[0][SNP_MEAS_TAG_LSB+:4]) != tag)
        fail($sformatf("%s: record %0d is not a search record of tag %0d", where, number, tag));
      if (int'(record[0][15:14]) <= last_candidate)
        fail($sformatf(
             "%s: record %0d of candidate %0d after candidate %0d",
             where,
             number,
             record[0][15:14],
             last_candidate
             ));
      last_candidate = int'(record[0][15:14]);
    end
    apb.read_ok(SNP_REG_MEAS_STATUS, data);
    if (data != 32'd0) fail($sformatf("%s: MEAS_STATUS %08h after draining the FIFO", where, data));

    // Drain the event FIFO, one done record of the search expected
    repeat_events.delete();
    for (int reads = 0; reads <= SNP_EVENT_DEPTH; reads++) begin
      apb.read_ok(SNP_REG_EVENT, data);
      if (!data[SNP_EV_VALID_BIT]) break;
      note($sformatf(
           "%s: event tag %0d code %0d", where, data[3:0], data[SNP_EV_CODE_LSB+:SNP_EV_CODE_W]));
      repeat_events.push_back(data);
    end
    if (repeat_events.size() != 1 || int'(repeat_events[0][3:0]) != tag
        || repeat_events[0][SNP_EV_CODE_LSB+:SNP_EV_CODE_W] > SNP_EV_DONE_FLAGGED)
      fail($sformatf(
           "%s: %0d events, expected one done record of tag %0d", where, repeat_events.size(), tag
           ));

    // Status and interrupts, with the overrun flags under +expect_overrun=1
    apb.read_ok(SNP_REG_STATUS, repeat_status);
    apb.read_ok(SNP_REG_IRQ_STATUS, repeat_irq);
    note($sformatf(
         "%s: STATUS %08h IRQ_STATUS %08h SEARCH_STATUS %08h, %0d records, gain changes %0d",
         where,
         repeat_status,
         repeat_irq,
         repeat_search,
         repeat_records.size(),
         trx.landings.size()
         ));
    if (overrun != 0 && !repeat_status[SNP_ST_FFT_OVERRUN_BIT])
      fail($sformatf("%s: STATUS %08h without FFT_OVERRUN", where, repeat_status));
    if (overrun != 0 && !repeat_irq[SNP_IRQ_OVERRUN_BIT])
      fail($sformatf("%s: IRQ_STATUS %08h without OVERRUN", where, repeat_irq));
    if (repeat_records.size() > 0 && !repeat_irq[SNP_IRQ_MEAS_BIT])
      fail($sformatf(
           "%s: IRQ_STATUS %08h without MEAS after %0d records",
           where,
           repeat_irq,
           repeat_records.size()
           ));
    if (trx.landings.size() != 0)
      fail($sformatf("%s: %0d gain changes with the AGC off", where, trx.landings.size()));
  endtask

  // The same search twice from a hardware reset, the second time with the +repeat_set
  // changes. The records are not compared with the model, because it serves a candidate as
  // soon as its windows are complete and has no snp_sss read time, so its records differ at
  // a short SEARCH_PERIOD.
  task automatic test_search_repeat();
    string         case_path;
    string         extra;
    string         second;
    bit     [31:0] data;
    bit     [31:0] first_records    [ $] [4];
    bit     [31:0] first_events     [ $];
    bit     [31:0] first_status;
    bit     [31:0] first_irq;
    bit     [31:0] first_search;
    int            second_words     [];
    int            expect_status;
    int            expect_records;
    int            expect_correct;
    int            cfo_tolerance;
    int            timing_tolerance;
    int            strict;
    int            tag;
    int            bursts;
    int            period;
    int            advance;
    int            differ;
    longint        departs;
    longint        last;

    // Both stimuli, the second with the +repeat_set changes as well
    if (!$value$plusargs("case=%s", case_path)) begin
      fail("no +case= given");
      return;
    end
    if (!$value$plusargs("stim_set=%s", extra)) extra = "";
    if (!$value$plusargs("repeat_set=%s", second) || second.len() == 0) begin
      fail("no +repeat_set= given, so both runs would be the same");
      return;
    end
    if (!$value$plusargs("expect_status=%h", expect_status)) expect_status = -1;
    if (!$value$plusargs("expect_records=%d", expect_records)) expect_records = -1;
    if (!$value$plusargs("expect_correct=%d", expect_correct)) expect_correct = 0;
    if (!$value$plusargs("cfo_tolerance=%d", cfo_tolerance)) cfo_tolerance = 205;
    if (!$value$plusargs("timing_tolerance=%d", timing_tolerance)) timing_tolerance = 16;
    if (!$value$plusargs("truth_strict=%d", strict)) strict = 1;
    if (!generate_case(case_path, extra)) return;
    if (!generate_case(
            case_path, extra.len() > 0 ? {extra, ";", second} : second, {stim_path, "_repeat"}
        ))
      return;
    if (!load_truth({stim_path, ".ssb"}, search_truth)) return;

    // Find where the second stimulus departs from the first
    if (!trx.load({stim_path, "_repeat.pre"})) return;
    second_words = new[trx.pre_words.size()];
    foreach (second_words[index]) second_words[index] = trx.pre_words[index];
    if (!trx.load({stim_path, ".pre"})) return;
    departs = repeat_difference(second_words);
    if (departs < 0) begin
      fail("stim: both stimuli are the same, +repeat_set changes no sample");
      return;
    end
    note($sformatf("stim: the second stimulus departs from the first at sample %0d", departs));
    second_words.delete();

    // First run, with every search window and its completion in the log
    search_fft_log = 1'b1;
    if (!board.load({stim_path, ".beats"})) return;
    apply_modes();
    hardware_reset(8);
    repeat_reset_read("first run");
    start_models();
    apply_setup({stim_path, ".setup"});
    tag = -1;
    foreach (job_words[index])
      if (job_words[index][0][SNP_D0_TYPE_LSB+:SNP_D0_TYPE_W] == 0)
        tag = int'(job_words[index][0][SNP_D0_TAG_LSB+:SNP_D0_TAG_W]);
    if (tag < 0) begin
      fail($sformatf("stimulus %s has no SEARCH job", case_path));
      return;
    end

    // The change must come after every sample that can reach a record
    apb.read_ok(SNP_REG_SEARCH_CFG, data);
    bursts = data[SNP_SEARCH_BURSTS_LSB+:SNP_SEARCH_BURSTS_W] == 0 ? 1 :
        int'(data[SNP_SEARCH_BURSTS_LSB+:SNP_SEARCH_BURSTS_W]);
    apb.read_ok(SNP_REG_SEARCH_PERIOD, data);
    period = int'(data[20:0]);
    apb.read_ok(SNP_REG_WINDOW, data);
    advance = int'(data[5:0]);
    last = repeat_last_sample(bursts, period, advance);
    note($sformatf(
         "search: BURSTS %0d, SEARCH_PERIOD %0d, last sample that can reach a record %0d",
         bursts,
         period,
         last
         ));
    if (last < 0 || departs <= last)
      fail($sformatf(
           "stim: the second stimulus departs at sample %0d, not after sample %0d", departs, last));

    repeat_collect("first run", tag);
    search_correct = 0;
    foreach (repeat_records[number])
      check_truth(repeat_records[number], number, case_path, cfo_tolerance, timing_tolerance,
                  strict != 0);
    note($sformatf("first run: %0d records agree with the stimulus", search_correct));
    if (search_correct < expect_correct)
      fail($sformatf(
           "first run: %0d records agree with the transmitted SSBs, expected at least %0d",
           search_correct,
           expect_correct
           ));
    first_records = repeat_records;
    first_events  = repeat_events;
    first_status  = repeat_status;
    first_irq     = repeat_irq;
    first_search  = repeat_search;

    // Second run on the changed samples
    note($sformatf("hardware reset at sample %0d for the second run", trx.captured));
    reset_assert();
    if (!trx.load({stim_path, "_repeat.pre"})) return;
    repeat (8) @(posedge clk);
    reset_release();
    repeat_reset_read("second run");
    if (!board.load({stim_path, "_repeat.beats"})) return;
    apply_setup({stim_path, "_repeat.setup"});
    repeat_collect("second run", tag);

    // Both runs give the same records, events and status
    if (repeat_records.size() != first_records.size())
      fail($sformatf(
           "search: %0d records in the first run, %0d in the second",
           first_records.size(),
           repeat_records.size()
           ));
    differ = 0;
    foreach (first_records[number]) begin
      if (number >= repeat_records.size()) break;
      if (first_records[number] == repeat_records[number]) continue;
      differ++;
      fail($sformatf(
           "search: record %0d differs between the runs, first %s, second %s",
           number,
           record_text(
               first_records[number]
           ),
           record_text(
               repeat_records[number]
           )
           ));
    end
    if (first_events != repeat_events) fail("search: the events differ between the runs");
    if (first_status != repeat_status || first_irq != repeat_irq)
      fail($sformatf(
           "search: STATUS %08h IRQ_STATUS %08h in the first run, %08h %08h in the second",
           first_status,
           first_irq,
           repeat_status,
           repeat_irq
           ));
    if (first_search != repeat_search)
      fail($sformatf(
           "search: SEARCH_STATUS %08h in the first run, %08h in the second",
           first_search,
           repeat_search
           ));
    if (expect_status >= 0 && (first_status != 32'(expect_status) || repeat_status != 32'(expect_status)))
      fail($sformatf(
           "search: STATUS %08h and %08h, expected %08h", first_status, repeat_status, expect_status
           ));
    if (expect_records >= 0 && first_records.size() != expect_records)
      fail($sformatf("search: %0d records, expected %0d", first_records.size(), expect_records));
    note($sformatf(
         "search: %0d of %0d records differ between the runs", differ, first_records.size()));
    check_gating();
  endtask

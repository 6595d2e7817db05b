// Cell-search checks from the stimulus

  bit      [31:0] search_seen            [$] [4];
  bit             nco_watch = 0;
  bit             nco_seen_any = 0;
  bit      [31:0] nco_seen_last = 0;
  longint         nco_seen_index         [$];
  bit      [31:0] nco_seen_value         [$];
  realtime        nco_write_time         [$];
  bit      [31:0] nco_write_value        [$];
  bit      [31:0] nco_software = 0;
  longint         nco_last_taken = -1;
  int             nco_period = 0;
  realtime        nco_enable_time = -1.0;

  // Keep every record that check_meas reads
  function automatic void search_note_record(bit [31:0] record[4]);
    search_seen.push_back(record);
  endfunction

  // Increment into snp_fe at every sample taken after ENABLE, and the NCO_INC and CTRL writes
  // seen at the APB port
  always @(posedge clk) begin
    if (nco_watch && !in_reset) begin
      if (nco_enable_time >= 0 && u_dut.seq_smp_valid === 1'b1)
        nco_last_taken = longint'(u_dut.seq_smp_index);
      if (nco_enable_time >= 0 && u_dut.seq_smp_valid === 1'b1
          && (!nco_seen_any || u_dut.seq_nco_inc !== nco_seen_last)) begin
        nco_seen_index.push_back(longint'(u_dut.seq_smp_index));
        nco_seen_value.push_back(u_dut.seq_nco_inc);
        nco_seen_last = u_dut.seq_nco_inc;
        nco_seen_any  = 1'b1;
      end
      if (apb_bus.psel === 1'b1 && apb_bus.penable === 1'b1 && apb_bus.pready === 1'b1
          && apb_bus.pwrite === 1'b1 && apb_bus.pslverr === 1'b0) begin
        if (apb_bus.paddr == SNP_REG_NCO_INC) begin
          for (int lane = 0; lane < 4; lane++)
          if (apb_bus.pstrb[lane]) nco_software[8*lane+:8] = apb_bus.pwdata[8*lane+:8];
          nco_write_time.push_back($realtime);
          nco_write_value.push_back(nco_software);
        end
        if (apb_bus.paddr == SNP_REG_CTRL && apb_bus.pstrb[0]
            && apb_bus.pwdata[SNP_CTRL_ENABLE_BIT] && nco_enable_time < 0)
          nco_enable_time = $realtime;
      end
    end
  end

  // Start the NCO watch before the setup writes
  function automatic void search_watch_start();
    if (!$test$plusargs("nco_check")) return;
    nco_watch = 1'b1;
    note("nco: watching the increment into snp_fe against NCO_INC and TRK_FREQ");
  endfunction

  // A boundary in the hold of a burst period: from 64 samples before each marker that starts
  // SSS bursts to the end of the last window of the SSBs sent in that period
  function automatic bit nco_in_burst(longint boundary, int bursts, int advance);
    longint start;
    longint period;
    longint marker;
    longint last;
    start = -1;
    foreach (job_words[index])
    if (job_words[index][0][SNP_D0_TYPE_LSB+:SNP_D0_TYPE_W] == 0)
      start = {job_words[index][2], job_words[index][1]} + longint'(timing);
    period = longint'(nco_period);
    if (start < 0 || period <= 0) return 1'b0;
    for (int burst = 1; burst < (bursts < 2 ? 2 : bursts); burst++) begin
      marker = start + longint'(burst) * period;
      last   = marker;
      foreach (search_truth[index])
      if (search_truth[index].burst == burst
          && search_truth[index].pss_sample - longint'(advance) + 3 * 548 + 511 > last)
        last = search_truth[index].pss_sample - longint'(advance) + 3 * 548 + 511;
      if (boundary >= marker - 64 && boundary <= last) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Increment into snp_fe against the active NCO_INC plus TRK_FREQ in every taken sample.
  // Active copies change only at slot boundaries, and with +nco_hold_spans a commit waits
  // for every boundary in the hold of a burst period.
  task automatic nco_check();
    bit     [31:0] data;
    bit     [31:0] active;
    bit     [31:0] start_value;
    bit     [31:0] pending;
    bit     [31:0] frequency;
    bit            waiting;
    bit            hold;
    longint        boundary;
    longint        enable_at;
    longint        last_index;
    longint        change_index[$];
    bit     [31:0] change_value[$];
    int            write;
    int            bursts;
    int            advance;
    int            held;
    int            seen;
    if (!nco_watch) return;
    nco_watch = 1'b0;
    hold = $test$plusargs("nco_hold_spans");
    apb.read_ok(SNP_REG_TRK_FREQ, frequency);
    apb.read_ok(SNP_REG_SEARCH_CFG, data);
    bursts = data[19:16] == 0 ? 1 : int'(data[19:16]);
    apb.read_ok(SNP_REG_WINDOW, data);
    advance = int'(data[5:0]);
    apb.read_ok(SNP_REG_SEARCH_PERIOD, data);
    nco_period = int'(data[20:0]);
    if (nco_enable_time < 0 || nco_seen_index.size() == 0) begin
      fail("nco: no ENABLE write or no taken sample seen");
      return;
    end

    // Writes before ENABLE reach the active copy at once
    active = 32'd0;
    write  = 0;
    while (write < nco_write_time.size() && nco_write_time[write] < nco_enable_time) begin
      active = nco_write_value[write];
      write++;
    end
    start_value = active;
    pending = active;
    waiting = 1'b0;

    // Commits at every boundary from the enable to the last taken sample
    enable_at = trx.count_before(nco_enable_time);
    last_index = nco_last_taken;
    held = 0;
    boundary = origin + longint'(timing);
    while (boundary < enable_at) boundary += 7680;
    for (; boundary <= last_index; boundary += 7680) begin
      while (write < nco_write_time.size() && trx.count_before(
          nco_write_time[write]
      ) <= boundary) begin
        pending = nco_write_value[write];
        waiting = 1'b1;
        write++;
      end
      if (!waiting) continue;
      if (hold && nco_in_burst(boundary, bursts, advance)) begin
        held++;
        note($sformatf(
             "nco: commit of %08h held at the boundary of sample %0d inside a burst",
             pending,
             boundary
             ));
        continue;
      end
      waiting = 1'b0;
      if (pending == active) continue;
      active = pending;
      change_index.push_back(boundary);
      change_value.push_back(active + frequency);
      note($sformatf("nco: NCO_INC %08h due at the boundary of sample %0d", active, boundary));
    end

    // Seen against expected: the first value, then each change within a sample of its boundary
    data = start_value + frequency;
    seen = 0;
    while (seen < change_index.size() && change_index[seen] < nco_seen_index[0]) begin
      data = change_value[seen];
      seen++;
    end
    if (nco_seen_value[0] != data)
      fail($sformatf(
           "nco: increment %08h at sample %0d, registers give %08h",
           nco_seen_value[0],
           nco_seen_index[0],
           data
           ));
    for (int index = 1; index < nco_seen_index.size(); index++) begin
      if (seen >= change_index.size()) begin
        fail($sformatf(
             "nco: increment moves to %08h at sample %0d, no NCO_INC commit is due",
             nco_seen_value[index],
             nco_seen_index[index]
             ));
        continue;
      end
      if (nco_seen_value[index] != change_value[seen]
          || nco_seen_index[index] < change_index[seen] - 1
          || nco_seen_index[index] > change_index[seen] + 1)
        fail($sformatf(
             "nco: increment moves to %08h at sample %0d, registers give %08h at the boundary of sample %0d",
             nco_seen_value[index],
             nco_seen_index[index],
             change_value[seen],
             change_index[seen]
             ));
      seen++;
    end
    if (seen < change_index.size())
      fail($sformatf(
           "nco: %0d NCO_INC commits due and %0d seen on the increment into snp_fe",
           change_index.size(),
           seen
           ));

    // The pending copy keeps the software value
    apb.read_ok(SNP_REG_NCO_INC, data);
    if (data != nco_software)
      fail($sformatf(
           "nco: NCO_INC reads %08h after the search, software wrote %08h", data, nco_software));
    note($sformatf(
         "nco: %0d changes of the increment seen, %0d due, %0d commits held, NCO_INC %08h, TRK_FREQ %08h",
         nco_seen_index.size() - 1,
         change_index.size(),
         held,
         data,
         frequency
         ));
    if (hold && held == 0) fail("nco: +nco_hold_spans given and no commit fell inside a burst");
  endtask

  // Parse a comma-separated list of numbers
  function automatic void search_numbers(string text, ref int values[$]);
    string item;
    int    value;
    values.delete();
    item = "";
    for (int index = 0; index <= text.len(); index++) begin
      if (index < text.len() && text[index] != ",") begin
        item = {item, text.substr(index, index)};
        continue;
      end
      if (item.len() > 0 && $sscanf(item, "%d", value) == 1) values.push_back(value);
      else if (item.len() > 0) fail($sformatf("bad number '%s' in '%s'", item, text));
      item = "";
    end
  endfunction

  // Search records against named cells, and the timing of each stimulus cell
  task automatic search_checks();
    string  text;
    int     wanted   [$];
    int     cells    [$];
    int     value;
    int     window;
    bit     found;
    longint distance;
    longint first;
    longint second;

    // Cells that must be found, in a record that agrees with the stimulus
    if ($value$plusargs("expect_ids=%s", text)) begin
      search_numbers(text, wanted);
      foreach (wanted[index])
      if (!(wanted[index] inside {search_cells}))
        fail($sformatf("search: no record agrees with the SSBs of cell %0d", wanted[index]));
    end

    // Cells that no search record may name
    if ($value$plusargs("reject_ids=%s", text)) begin
      search_numbers(text, wanted);
      foreach (search_seen[number])
      if (search_seen[number][0][29:28] == 2'd0 && int'(search_seen[number][0][9:0]) inside {wanted})
        fail($sformatf(
             "search: record %0d names cell %0d, %s",
             number,
             search_seen[number][0][9:0],
             record_text(
                 search_seen[number]
             )
             ));
    end

    // Every stimulus cell has a candidate at its own PSS timing, and no two candidates share one
    if ($value$plusargs("expect_timings=%d", window)) begin
      foreach (search_truth[row])
      if (!(search_truth[row].cell_id inside {cells})) cells.push_back(search_truth[row].cell_id);
      foreach (cells[item]) begin
        found = 1'b0;
        foreach (search_seen[number]) begin
          if (search_seen[number][0][29:28] != 2'd0) continue;
          foreach (search_truth[row]) begin
            if (search_truth[row].cell_id != cells[item]) continue;
            distance = (search_truth[row].pss_sample & 64'hFFFF_FFFF) - longint'(search_seen[number][1]);
            if (distance >= -longint'(window) && distance <= longint'(window)) found = 1'b1;
          end
        end
        if (!found)
          fail($sformatf(
               "search: no candidate within %0d samples of a PSS of cell %0d", window, cells[item]
               ));
        else note($sformatf("search: a candidate sits on the PSS timing of cell %0d", cells[item]));
      end
      foreach (search_seen[number]) begin
        for (int other = number + 1; other < search_seen.size(); other++) begin
          if (search_seen[number][0][29:28] != 2'd0 || search_seen[other][0][29:28] != 2'd0)
            continue;
          first  = longint'(search_seen[number][1]);
          second = longint'(search_seen[other][1]);
          if (first - second <= 2 * longint'(window) && second - first <= 2 * longint'(window))
            fail($sformatf(
                 "search: records %0d and %0d share the timing of sample %0d and %0d",
                 number,
                 other,
                 first,
                 second
                 ));
        end
      end
    end

    // Least number of records that agree with the stimulus, for tests other than +test=search
    if ($value$plusargs("search_correct=%d", value) && search_correct < value)
      fail($sformatf(
           "search: %0d records agree with the stimulus, expected at least %0d",
           search_correct,
           value
           ));
    nco_check();
  endtask

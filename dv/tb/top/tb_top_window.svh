// Gain changes against the FFT windows

  typedef struct {
    realtime   at;
    bit [11:0] address;
    bit [31:0] value;
    bit [3:0]  strobe;
  } register_write_t;

  typedef struct {
    longint first;
    int     margin;
    longint slot;
    int     symbol;
    longint pss;
    bit     search;
  } fft_window_t;

  register_write_t register_writes    [ $];
  fft_window_t     fft_windows        [ $];
  bit              rejected_tag       [16];
  longint          slot_boundary      [longint];
  int              slot_advance       [longint];
  longint          boundary_order     [ $];
  int              gain_search_period;
  int              gain_search_bursts;
  longint          gain_origin;

  // Record every accepted APB write with the edge it completes on
  always @(posedge clk) begin
    if (in_reset) register_writes.delete();
    else if (apb_bus.psel && apb_bus.penable && apb_bus.pready && apb_bus.pwrite && !apb_bus.pslverr)
      register_writes.push_back('{$realtime, apb_bus.paddr, apb_bus.pwdata, apb_bus.pstrb});
  end

  // Merge the strobed byte lanes of a write into a register value
  function automatic bit [31:0] merge_lanes(bit [31:0] old, bit [31:0] data, bit [3:0] strobe);
    bit [31:0] lanes;
    lanes = 32'd0;
    for (int lane = 0; lane < 4; lane++) if (strobe[lane]) lanes[8*lane+:8] = 8'hFF;
    return (old & ~lanes) | (data & lanes);
  endfunction

  function automatic int window_advance(bit [31:0] value);
    return value[5:0] > 6'd36 ? 36 : int'(value[5:0]);
  endfunction

  // Slot boundaries and window advances from the register writes, by the shadow rule
  function automatic bit place_boundaries();
    bit [31:0] registers[bit [11:0]];
    longint origin_value;
    longint d_active;
    int a_active;
    bit enabled;
    longint slot;
    longint next_boundary;
    longint count;
    realtime edge_time;
    int index;
    register_write_t write;
    bit placed;
    bit [11:0] tracked[5] = '{
        SNP_REG_ORIGIN_LO,
        SNP_REG_ORIGIN_HI,
        SNP_REG_TIMING,
        SNP_REG_WINDOW,
        SNP_REG_CTRL
    };

    slot_boundary.delete();
    slot_advance.delete();
    boundary_order.delete();
    foreach (register_writes[entry]) registers[register_writes[entry].address] = 32'd0;
    registers[SNP_REG_SEARCH_CFG] = SNP_SEARCH_CFG_RESET;
    registers[SNP_REG_SEARCH_PERIOD] = 32'(SNP_SEARCH_PERIOD_RESET);
    foreach (tracked[entry]) registers[tracked[entry]] = 32'd0;
    origin_value = 0;
    d_active = 0;
    a_active = 0;
    enabled = 0;
    slot = 0;
    next_boundary = 0;
    index = 0;
    placed = 1;

    forever begin
      // Take the writes before the next boundary, or all of them while disabled
      edge_time = enabled && next_boundary < trx.captured ? trx.capture_time[next_boundary] : 0;
      while (index < register_writes.size()
             && (!enabled || next_boundary >= trx.captured
                 || register_writes[index].at < edge_time + 2 * clock_period)) begin
        write = register_writes[index];
        index++;

        // A write within a cycle of the commit cannot be placed from the ports
        if (enabled && next_boundary < trx.captured && write.at > edge_time - clock_period
            && write.address inside {SNP_REG_TIMING, SNP_REG_WINDOW, SNP_REG_CTRL, SNP_REG_TRK_CFG}) begin
          fail($sformatf(
               "gain windows: write %03h at %0t lies within a cycle of the commit at boundary %0d",
               write.address,
               write.at,
               next_boundary
               ));
          placed = 0;
        end
        registers[write.address] = merge_lanes(registers[write.address], write.value, write.strobe);
        if (!enabled && write.address inside {SNP_REG_ORIGIN_LO, SNP_REG_ORIGIN_HI})
          origin_value = {registers[SNP_REG_ORIGIN_HI], registers[SNP_REG_ORIGIN_LO]};
        if (!enabled && write.address == SNP_REG_TIMING)
          d_active = longint'(signed'(registers[SNP_REG_TIMING][15:0]));
        if (!enabled && write.address == SNP_REG_WINDOW)
          a_active = window_advance(registers[SNP_REG_WINDOW]);

        // Refuse the loops that move D by themselves
        if (write.address == SNP_REG_TRK_CFG && (write.value[1] || write.value[2])) begin
          fail(
              "gain windows: TRK_CFG enables the sample-clock or timing loop, so D cannot be placed from the writes");
          placed = 0;
        end

        // Start the boundaries at the first ORIGIN + D that lies in the future
        if (write.address == SNP_REG_CTRL && registers[SNP_REG_CTRL][0] != enabled) begin
          enabled = registers[SNP_REG_CTRL][0];
          if (!enabled) continue;
          count = trx.count_before(write.at);
          slot  = 0;
          while (origin_value + longint'(SNP_SLOT_SAMPLES) * slot + d_active < count - 1) slot++;
          next_boundary = origin_value + longint'(SNP_SLOT_SAMPLES) * slot + d_active;
          if (next_boundary <= count + 1) begin
            fail($sformatf(
                 "gain windows: first boundary %0d within a sample of the enable at sample %0d",
                 next_boundary,
                 count
                 ));
            placed = 0;
          end
          edge_time = next_boundary < trx.captured ? trx.capture_time[next_boundary] : 0;
        end
      end
      if (!enabled || next_boundary >= trx.captured) break;

      // Commit the pending copies at the boundary
      d_active = longint'(signed'(registers[SNP_REG_TIMING][15:0]));
      a_active = window_advance(registers[SNP_REG_WINDOW]);
      slot_boundary[slot] = next_boundary;
      slot_advance[slot] = a_active;
      boundary_order.push_back(next_boundary);
      slot++;
      next_boundary = origin_value + longint'(SNP_SLOT_SAMPLES) * slot + d_active;
    end
    gain_search_period = int'(registers[SNP_REG_SEARCH_PERIOD][20:0]);
    gain_search_bursts = int'(registers[SNP_REG_SEARCH_CFG][19:16]);
    gain_origin = origin_value;
    return placed;
  endfunction

  // Boundaries against the model's own boundary log
  function automatic void compare_boundaries();
    longint sample;
    int     index;
    for (index = 0; index < boundary_order.size(); index++) begin
      if (snp_model_top_boundary(index, sample) != SNP_MODEL_OK) break;
      if (sample != boundary_order[index]) begin
        fail($sformatf(
             "gain windows: boundary %0d placed at sample %0d, model at %0d",
             index,
             boundary_order[index],
             sample
             ));
        return;
      end
    end
    if (index + 1 < boundary_order.size())
      fail($sformatf(
           "gain windows: %0d boundaries placed, the model logged %0d", boundary_order.size(), index
           ));
    note($sformatf(
         "gain windows: %0d boundaries placed, %0d agree with the model",
         boundary_order.size(),
         index
         ));
  endfunction

  // Slot of a sample, the latest boundary at or before it
  function automatic longint slot_at(longint sample);
    longint found;
    found = -1;
    foreach (slot_boundary[slot]) if (slot_boundary[slot] <= sample) found = slot;
    return found;
  endfunction

  // Data windows of every job that runs, and the SSS bursts of a search
  function automatic bit collect_windows(int tolerance);
    ssb_truth        rows      [$];
    longint          start;
    longint          relative;
    longint          slot;
    longint          marker;
    longint          take_slot;
    bit       [13:0] symbols;
    int              takes;
    int              type_code;
    bit              collected;
    fft_windows.delete();
    collected = 1;
    foreach (job_words[index]) begin
      type_code = int'(job_words[index][0][SNP_D0_TYPE_LSB+:2]);
      if (rejected_tag[job_words[index][0][SNP_D0_TAG_LSB+:SNP_D0_TAG_W]]) continue;
      start = longint'({job_words[index][2], job_words[index][1]});
      relative = start - gain_origin;
      if (relative % longint'(SNP_SLOT_SAMPLES) != 0) begin
        fail($sformatf("gain windows: job T %0d is not a nominal slot start", start));
        collected = 0;
        continue;
      end
      slot = relative / longint'(SNP_SLOT_SAMPLES);
      if (!slot_boundary.exists(slot)) begin
        fail($sformatf("gain windows: slot %0d of job T %0d never started", slot, start));
        collected = 0;
        continue;
      end

      // Search: the SSBs sent in every period that takes a burst
      if (type_code == int'(SNP_JOB_SEARCH)) begin
        if (rows.size() == 0 && !load_truth({stim_path, ".ssb"}, rows)) return 0;
        takes = gain_search_bursts > 2 ? gain_search_bursts - 1 : 1;
        for (int take = 1; take <= takes; take++) begin
          marker = slot_boundary[slot] + longint'(take) * longint'(gain_search_period);
          take_slot = slot_at(marker);
          if (take_slot < 0) begin
            fail($sformatf(
                 "gain windows: search marker at sample %0d lies before every boundary", marker));
            return 0;
          end
          foreach (rows[row]) begin
            if (rows[row].pss_sample < marker
                || rows[row].pss_sample >= marker + longint'(gain_search_period))
              continue;
            for (int window = 0; window < 4; window++)
            fft_windows.push_back(
                '{rows[row].pss_sample + longint'(548 * window - slot_advance[take_slot]),
                tolerance, slot, window, rows[row].pss_sample, 1'b1});
          end
        end
        continue;
      end

      // Slot jobs: the job's symbols and any capture mask
      symbols = 14'd0;
      for (int symbol = 0; symbol < 14; symbol++)
      if (symbol >= int'(job_words[index][0][SNP_D0_START_SYM_LSB+:4])
          && symbol < int'(job_words[index][0][SNP_D0_START_SYM_LSB+:4])
                      + int'(job_words[index][0][SNP_D0_NUM_SYM_LSB+:4]))
        symbols[symbol] = 1'b1;
      symbols |= job_words[index][5][SNP_D5_CAPTURE_LSB+:14];
      for (int symbol = 0; symbol < 14; symbol++)
      if (symbols[symbol])
        fft_windows.push_back('{
                              slot_boundary[slot]
                              + longint'(
                              symbol_offset(symbol) + symbol_cp(symbol) - slot_advance[slot]
                              ),
                              0, slot, symbol, 0, 1'b0});
    end
    return collected;
  endfunction

  // Every gain change at the ADC against every FFT window of the run
  task automatic check_gain_windows();
    int     tolerance;
    int     hits;
    int     first;
    string  window_kind[2] = '{"FFT", "search"};
    int     previous;
    int     next;
    longint sample;
    longint offset;
    longint slot;
    if (!$value$plusargs("gain_search_tolerance=%d", tolerance)) tolerance = 8;
    if (!place_boundaries()) return;
    compare_boundaries();
    if (!collect_windows(tolerance)) return;
    note($sformatf(
         "gain windows: %0d FFT windows, %0d gain changes at the ADC with latency %0d",
         fft_windows.size(),
         trx.landings.size(),
         trx.latency
         ));
    if (fft_windows.size() == 0) fail("gain windows: no FFT window to check");
    if (trx.landings.size() == 0)
      fail("gain windows: no gain change landed, so nothing was checked");

    // Fail a change that lands past the first sample of a window
    foreach (trx.landings[index]) begin
      sample = longint'(trx.landings[index]);
      previous = sample > longint'(trx.latency) ? trx.sampled_gain[sample-trx.latency-1] : 0;
      next = trx.sampled_gain[sample-trx.latency];
      slot = slot_at(sample);
      hits = 0;
      first = -1;
      foreach (fft_windows[window]) begin
        offset = sample - fft_windows[window].first;
        if (offset == 0) first = window;
        if (offset > 0 && offset <= 511
            && (offset <= longint'(fft_windows[window].margin)
                || offset > longint'(511 - fft_windows[window].margin)))
          note($sformatf(
               "gain windows: gain %0d to %0d lands on sample %0d, %0d into window %0d of the SSS burst of the PSS at sample %0d, within the timing tolerance of %0d and not judged",
               previous,
               next,
               sample,
               offset,
               fft_windows[window].symbol,
               fft_windows[window].pss,
               fft_windows[window].margin
               ));
        if (offset <= longint'(fft_windows[window].margin)
            || offset > longint'(511 - fft_windows[window].margin))
          continue;
        hits++;
        if (fft_windows[window].search)
          fail($sformatf(
               "gain windows: gain %0d to %0d lands on sample %0d, %0d into window %0d of the SSS burst of the PSS at sample %0d (%0d to %0d)",
               previous,
               next,
               sample,
               offset,
               fft_windows[window].symbol,
               fft_windows[window].pss,
               fft_windows[window].first,
               fft_windows[window].first + 511
               ));
        else
          fail($sformatf(
               "gain windows: gain %0d to %0d lands on sample %0d, %0d into the FFT window of slot %0d symbol %0d (%0d to %0d)",
               previous,
               next,
               sample,
               offset,
               fft_windows[window].slot,
               fft_windows[window].symbol,
               fft_windows[window].first,
               fft_windows[window].first + 511
               ));
      end
      if (hits == 0 && first >= 0)
        note($sformatf(
             "gain windows: gain %0d to %0d lands on sample %0d, the first of the %s window of slot %0d symbol %0d",
             previous,
             next,
             sample,
             window_kind[fft_windows[first].search],
             fft_windows[first].slot,
             fft_windows[first].symbol
             ));
      else if (hits == 0)
        note($sformatf(
             "gain windows: gain %0d to %0d lands on sample %0d, %0d after the boundary of slot %0d, outside every window",
             previous,
             next,
             sample,
             slot >= 0 ? sample - slot_boundary[slot] : sample,
             slot
             ));
    end
  endtask

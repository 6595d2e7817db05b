// Top-level testbench classes

package tb_top_pkg;

  `include "snp_defs.vh"
  `include "snp_regs.vh"
  `include "snp_model_dpi.svh"

  realtime clock_period = 13.02;
  int errors = 0;
  int error_limit = 25;
  longint cycle = 0;

  // Clock gate activity, counted by the monitor bound into snp_seq
  string gate_names[8] = '{"fe", "fft", "buf", "grid", "rs", "chest", "eq", "csr"};
  longint gate_closed[8];
  longint gate_wakes[8];
  longint buf_sleeps = 0;
  longint fft_held_cycles = 0;
  longint fft_alone_cycles = 0;
  bit fft_stall = 0;
  bit fft_stall_active = 0;
  bit search_fft_log = 0;
  bit [15:0] event_codes_seen = 0;
  longint fft_idle_held_cycles = 0;
  longint rs_idle_open_cycles = 0;
  longint gating_rises_busy = 0;
  longint gating_falls_busy = 0;
  bit [7:0] gate_state = '1;

  // Samples that snp_fe took, by index, and the DRX state of the cycle that offered each
  localparam int TakeRing = 4096;
  localparam logic [1:0] DrxAwake = 2'd0;
  localparam logic [1:0] DrxDrain = 2'd3;
  localparam int DrainUntakenMax = 2;
  longint fe_taken_index[TakeRing];
  longint work_idle_index[TakeRing];
  bit work_idle_flag[TakeRing];
  logic [1:0] drx_state_seen = DrxAwake;
  logic drx_asleep_seen = 1'b0;
  longint fe_untaken = 0;
  longint fe_valid_gated = 0;
  longint fe_untaken_drain = 0;
  longint fe_untaken_asleep = 0;
  longint fe_untaken_waking = 0;
  int fe_drain_run = 0;
  int fe_pending_drains = 0;
  int fe_drain_run_max = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= error_limit) $display("[%0d] ERROR: %s", cycle, message);
    if (errors == error_limit) $display("[%0d] further errors are counted, not printed", cycle);
  endfunction

  function automatic void note(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  function automatic int symbol_offset(int symbol);
    int offsets[14] = '{
        0,
        552,
        1100,
        1648,
        2196,
        2744,
        3292,
        3840,
        4392,
        4940,
        5488,
        6036,
        6584,
        7132
    };
    return offsets[symbol];
  endfunction

  function automatic int symbol_cp(int symbol);
    return (symbol % 7 == 0) ? 40 : 36;
  endfunction

  function automatic string tuser_text(bit [15:0] tuser);
    return $sformatf(
        "symbol %0d RB %0d subcarrier %0d layer %0d error %0d",
        tuser[5:2],
        tuser[10:6],
        tuser[14:11],
        tuser[1],
        tuser[0]
    );
  endfunction

  // Model return code check
  function automatic void model_ok(int code, string call);
    if (code != SNP_MODEL_OK) fail($sformatf("model %s returned %0d", call, code));
  endfunction

  // Transmitted SSBs of a search or SSB case, from the .ssb file
  class ssb_truth;
    int     cell_id;
    int     ssb_index;
    int     half_frame;
    int     burst;
    longint pss_sample;
    int     cfo_units;
  endclass

  function automatic bit load_truth(string path, ref ssb_truth rows[$]);
    int       handle;
    int       read;
    string    kind;
    ssb_truth row;
    rows.delete();
    handle = $fopen(path, "r");
    if (handle == 0) begin
      fail($sformatf("cannot open SSB truth file %s", path));
      return 0;
    end
    while (!$feof(
        handle
    )) begin
      read = $fscanf(handle, "%s", kind);
      if (read != 1) break;
      row = new();
      read = $fscanf(
          handle,
          "%d %d %d %d %d %d\n",
          row.cell_id,
          row.ssb_index,
          row.half_frame,
          row.burst,
          row.pss_sample,
          row.cfo_units
      );
      if (kind != "S" || read != 6) begin
        fail($sformatf("unparsed line in %s", path));
        break;
      end
      rows.push_back(row);
    end
    $fclose(handle);
    note($sformatf("search: %0d transmitted SSBs from %s", rows.size(), path));
    return rows.size() > 0;
  endfunction

  // One measurement record in words, as the designer reads it
  function automatic string record_text(bit [31:0] record[4]);
    shortint cfo;
    shortint sinr;
    int      metric;
    cfo    = shortint'(record[2][15:0]);
    sinr   = shortint'(record[3][15:0]);
    metric = record[0][29:28] == 2'd0 ? int'(shortint'(record[3][31:16])) : int'(record[3][31:16]);
    if (record[0][29:28] == 2'd2)
      return $sformatf(
          "tracking record %08h %08h %08h %08h", record[0], record[1], record[2], record[3]
      );
    return $sformatf(
        "%s tag %0d cell %0d SSB %0d half-frame %0d candidate %0d generation %0d found %0d sample %0d CFO %0d RSRP %0d SINR %0d metric %0d (words %08h %08h %08h %08h)",
        record[0][29:28] == 2'd0 ? "search" : "SSB",
        record[0][27:24],
        record[0][9:0],
        record[0][12:10],
        record[0][13],
        record[0][15:14],
        record[0][19:16],
        record[0][20],
        record[1],
        cfo,
        record[2][31:16],
        sinr,
        metric,
        record[0],
        record[1],
        record[2],
        record[3]
    );
  endfunction

  // Reference beats that the stimulus generator wrote
  class stim_beat;
    bit     [ 3:0] tid;
    bit     [15:0] tuser;
    bit     [ 7:0] tkeep;
    bit            tlast;
    bit            known;
    bit     [ 7:0] bits;
    int            eq_re;
    int            eq_im;
    longint        last_sample;
  endclass

  // One accepted output beat
  class beat_t;
    bit       [63:0] tdata;
    bit       [ 7:0] tkeep;
    bit       [ 3:0] tid;
    bit       [15:0] tuser;
    bit              tlast;
    longint          accepted;
    stim_beat        sent;

    function string text();
      return $sformatf("tid %0d tdata %016h tkeep %02h tlast %0d %s", tid, tdata, tkeep, tlast,
                       tuser_text(tuser));
    endfunction
  endclass

  // Transceiver sample interface
  class trx_bfm;
    localparam int NOMINAL = 0;
    localparam int JITTER = 1;
    localparam int VIOLATE = 2;
    localparam int FIXED = 3;

    virtual tb_trx_if vif;
    int               mode                        = NOMINAL;
    int               latency                     = 0;
    int               violate_percent             = 5;
    int               fixed_gap                   = 10;
    int               jitter_min                  = 8;
    int               jitter_max                  = 12;
    bit               use_model                   = 1;
    bit               running                     = 0;
    bit               stop                        = 0;
    int               pre_words         [];
    int               count                       = 0;
    longint           captured                    = 0;
    longint           fed                         = 0;
    longint           extra_strobes               = 0;
    longint           capture_cycle     [$ ];
    realtime          capture_time      [$ ];
    int               sampled_gain      [$ ];
    int               sampled_adc       [$ ] [4];
    int               landings          [$ ];
    real              gain_table        [32];
    bit               drove_strobe                = 0;
    bit               drove_extra                 = 0;
    int               countdown                   = 0;
    int               extra_at                    = -1;
    int               driven_adc        [4 ];
    longint           driven_index                = 0;
    bit               gain_mismatch_seen          = 0;
    longint           gain_checks                 = 0;
    bit               paused                      = 0;
    realtime          force_at                    = 0;

    function new(virtual tb_trx_if vif);
      this.vif = vif;
      for (int step = 0; step < 32; step++) gain_table[step] = 2.0 ** (step / 4.0);
    endfunction

    // Read a pre-gain file, four 32-bit words a line
    function bit load(string path);
      int handle;
      int read;
      bit [31:0] word[4];
      int lines[$];
      handle = $fopen(path, "r");
      if (handle == 0) begin
        fail($sformatf("cannot open sample file %s", path));
        return 0;
      end
      while (!$feof(
          handle
      )) begin
        read = $fscanf(handle, "%h %h %h %h\n", word[0], word[1], word[2], word[3]);
        if (read != 4) break;
        for (int index = 0; index < 4; index++) lines.push_back(int'(word[index]));
      end
      $fclose(handle);
      pre_words = new[lines.size()];
      foreach (lines[index]) pre_words[index] = lines[index];
      count = lines.size() / 4;
      note($sformatf("trx: %0d samples from %s", count, path));
      return count > 0;
    endfunction

    function void reset_state();
      captured = 0;
      fed = 0;
      capture_cycle.delete();
      capture_time.delete();
      sampled_gain.delete();
      sampled_adc.delete();
      landings.delete();
      drove_strobe = 0;
      drove_extra = 0;
      countdown = 0;
      extra_at = -1;
    endfunction

    // Samples accepted before a clock edge at this time
    function longint count_before(realtime edge_time);
      longint index;
      index = captured;
      while (index > 0 && capture_time[index-1] >= edge_time) index--;
      return index;
    endfunction

    // ADC word of one component at a gain step, rounded half up and saturated
    function int adc(longint index, int component, int gain);
      real value;
      int  code;
      if (index >= longint'(count)) return 0;
      value = $itor(pre_words[4*index+component]) / 65536.0 * gain_table[gain];
      code  = $rtoi($floor(value + 0.5));
      if (value + 0.5 >= 2048.0) code = 2047;
      if (value + 0.5 < -2048.0) code = -2048;
      return code;
    endfunction

    function int next_gap();
      if (mode == JITTER) return $urandom_range(jitter_min, jitter_max);
      if (mode == FIXED) return fixed_gap;
      return 10;
    endfunction

    // Gain at the ADC, sampled LATENCY strobes earlier
    function int gain_for(longint index);
      longint source;
      source = index - longint'(latency);
      if (source < 0) return 0;
      if (source < captured) return sampled_gain[source];
      return int'(vif.gain);
    endfunction

    // Record the strobe sampled at this edge with the gain word of its cycle
    function void capture();
      int gain;
      if (drove_strobe) begin
        if ($isunknown(vif.gain)) begin
          fail("trx_gain unknown at a strobe");
          gain = 0;
        end else begin
          gain = int'(vif.gain);
        end
        if (captured > 0 ? gain != sampled_gain[captured-1] : gain != 0)
          landings.push_back(int'(captured + longint'(latency)));
        capture_cycle.push_back(cycle);
        capture_time.push_back($realtime);
        sampled_gain.push_back(gain);
        sampled_adc.push_back(driven_adc);
        captured++;
      end
      if (drove_extra) extra_strobes++;
    endfunction

    // A sample that snp_fe did not take, against the bounds of the DRX states
    function void check_untaken(longint index);
      longint open;
      int     leads;
      fe_untaken++;
      if (drx_state_seen == DrxDrain) begin
        fe_untaken_drain++;
        fe_drain_run++;
        if (fe_drain_run == 1 && snp_model_fe_change_pending() != 0) fe_pending_drains++;
        if (fe_drain_run > fe_drain_run_max) fe_drain_run_max = fe_drain_run;
        if (fe_drain_run == DrainUntakenMax + 1)
          fail($sformatf(
               "fe: sample %0d is the %0d-th in a row that snp_fe did not take in a drain, at most %0d",
               index,
               fe_drain_run,
               DrainUntakenMax
               ));
      end else begin
        fe_drain_run = 0;
        if (drx_asleep_seen) begin
          fe_untaken_asleep++;
        end else if (drx_state_seen == DrxAwake) begin
          fail($sformatf("fe: sample %0d not taken by snp_fe while the block is awake", index));
        end else begin
          fe_untaken_waking++;
          open = snp_model_top_drx_fe_open();
          void'(snp_model_top_reg_read(int'(SNP_REG_DRX_LEAD0), leads));
          if (open >= 0 && index >= open && leads[15:0] != 0)
            fail($sformatf(
                 "fe: sample %0d not taken while waking, snp_fe opens at sample %0d", index, open));
        end
      end
      if (snp_model_top_sample_boundary() != 0 && (drx_state_seen == DrxDrain ||
                                                    drx_state_seen == DrxAwake && !drx_asleep_seen))
        fail($sformatf(
             "fe: sample %0d carries a slot boundary and snp_fe did not take it in a drain", index
             ));
    endfunction

    // Feed samples of earlier edges to the model, checking the gain word first
    function void feed();
      int expected;
      int code;
      bit taken;
      while (fed < captured && capture_time[fed] < $realtime) begin
        if (use_model) begin
          expected = snp_model_top_gain_next();
          gain_checks++;
          if (expected != sampled_gain[fed] && !gain_mismatch_seen) begin
            gain_mismatch_seen = 1;
            fail($sformatf(
                 "trx_gain %0d at the strobe of sample %0d, model %0d",
                 sampled_gain[fed],
                 fed,
                 expected
                 ));
          end
          taken = fe_taken_index[fed%TakeRing] == fed;
          model_ok(snp_model_top_work_idle(
                   int'(work_idle_index[fed%TakeRing] == fed && work_idle_flag[fed%TakeRing])),
                   "top_work_idle");
          code = snp_model_top_sample_taken(
              sampled_adc[fed][0],
              sampled_adc[fed][1],
              sampled_adc[fed][2],
              sampled_adc[fed][3],
              int'(taken)
          );
          model_ok(code, "top_sample_taken");
          if (taken) fe_drain_run = 0;
          else check_untaken(fed);
        end
        fed++;
      end
    endfunction

    // Drive the ADC words of one sample
    function void drive_data(longint index);
      int gain;
      gain = gain_for(index);
      for (int component = 0; component < 4; component++)
      driven_adc[component] = adc(index, component, gain);
      vif.a0_i <= driven_adc[0][11:0];
      vif.a0_q <= driven_adc[1][11:0];
      vif.a1_i <= driven_adc[2][11:0];
      vif.a1_q <= driven_adc[3][11:0];
    endfunction

    task run();
      running = 1;
      vif.strobe <= 1'b0;
      countdown = 2;
      while (!stop) begin
        @(posedge vif.clk);
        feed();
        capture();
        drove_strobe = 0;
        drove_extra  = 0;

        // A forced strobe at a chosen edge, after a pause that keeps the minimum gap
        if (force_at > 0 && $realtime > force_at - 1.0) begin
          force_at  = 0;
          paused    = 0;
          countdown = 1;
        end
        if (paused) begin
          vif.strobe <= 1'b0;
          continue;
        end
        countdown--;
        if (countdown == 0) begin
          vif.strobe <= 1'b1;
          driven_index = captured;
          drive_data(driven_index);
          drove_strobe = 1;
          countdown = next_gap();
          extra_at = -1;
          if (mode == VIOLATE && $urandom_range(0, 99) < violate_percent)
            extra_at = $urandom_range(1, 7);

          // With no latency the word of the strobe cycle itself sets the gain
          if (latency == 0) begin
            @(negedge vif.clk);
            drive_data(driven_index);
          end
        end else if (extra_at >= 0 && countdown == 10 - extra_at) begin
          // Extra strobe inside the minimum gap, with data the block must ignore
          vif.strobe <= 1'b1;
          vif.a0_i   <= 12'h5A5;
          vif.a1_q   <= 12'hA5A;
          drove_extra = 1;
        end else begin
          vif.strobe <= 1'b0;
        end
      end
      vif.strobe <= 1'b0;
      running = 0;
    endtask
  endclass

  // APB4 requester
  class apb_driver;
    virtual tb_apb_if vif;
    trx_bfm           trx;
    bit               use_model = 1;
    longint           accesses  = 0;
    realtime          last_end  = 0;
    int               last_push = -1;
    semaphore         lock;

    function new(virtual tb_apb_if vif, trx_bfm trx);
      this.vif = vif;
      this.trx = trx;
      lock = new(1);
    endfunction

    function void idle();
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      vif.paddr <= '0;
      vif.pwdata <= '0;
      vif.pstrb <= '0;
      vif.pprot <= '0;
    endfunction

    // Run one access up to its completing edge
    task access (bit write, bit [11:0] address, bit [31:0] wdata, bit [3:0] strobe,
                 output bit [31:0] rdata, output bit error, input bit setup_now = 0);
      if (!setup_now) @(posedge vif.clk);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= address;
      vif.pwdata <= write ? wdata : 32'd0;
      vif.pstrb <= write ? strobe : 4'd0;
      vif.pprot <= 3'd0;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do @(posedge vif.clk); while (vif.pready !== 1'b1);
      rdata = vif.prdata;
      error = vif.pslverr;
      last_end = $realtime;
      accesses++;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
    endtask

    // Copy a completed write into the model, keeping unstrobed bytes
    function void model_write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe, bit error);
      longint        at;
      bit     [31:0] lanes;
      int            old;
      int            words   [6];
      int            outcome;
      if (!use_model) return;
      at = trx.count_before(last_end);
      if (address == SNP_REG_PUSH) begin
        for (int index = 0; index < 6; index++)
        void'(snp_model_top_reg_read(int'(SNP_REG_DESC0) + 4 * index, words[index]));
        outcome   = snp_model_top_push_at(at, words);
        last_push = outcome;
        if (outcome < 0) fail($sformatf("model top_push_at(%0d) returned %0d", at, outcome));
        else if ((outcome == SNP_MODEL_PUSH_QUEUED || outcome == SNP_MODEL_PUSH_JOINED) == error)
          fail($sformatf("PUSH pslverr %0d, model outcome %0d", error, outcome));
        return;
      end
      if (address != SNP_REG_STATUS && address != SNP_REG_IRQ_STATUS) begin
        lanes = 32'd0;
        for (int lane = 0; lane < 4; lane++) if (strobe[lane]) lanes[8*lane+:8] = 8'hFF;
        if (lanes == 0) return;
        void'(snp_model_top_reg_read(int'(address), old));
        data = (32'(old) & ~lanes) | (data & lanes);
      end
      model_ok(snp_model_top_reg_write_at(at, int'(address), int'(data)), "top_reg_write_at");
    endfunction

    // The model copy waits 1 ns, so that every sample of the completing edge is counted
    task write(bit [11:0] address, bit [31:0] data, output bit error, input bit [3:0] strobe = 4'hF,
               input bit setup_now = 0);
      bit [31:0] unused;
      lock.get(1);
      access (1'b1, address, data, strobe, unused, error, setup_now);
      #1;
      model_write(address, data, strobe, error);
      lock.put(1);
    endtask

    task read(bit [11:0] address, output bit [31:0] data, output bit error,
              input bit setup_now = 0);
      lock.get(1);
      access (1'b0, address, 32'd0, 4'd0, data, error, setup_now);
      lock.put(1);
    endtask

    // Write that must succeed
    task write_ok(bit [11:0] address, bit [31:0] data);
      bit error;
      write(address, data, error);
      if (error) fail($sformatf("write %03h = %08h returned pslverr", address, data));
    endtask

    task read_ok(bit [11:0] address, output bit [31:0] data);
      bit error;
      read(address, data, error);
      if (error) fail($sformatf("read %03h returned pslverr", address));
    endtask

    task push(bit [31:0] words[6], output bit error);
      for (int index = 0; index < 6; index++)
        write_ok(SNP_REG_DESC0 + 12'(4 * index), words[index]);
      write(SNP_REG_PUSH, 32'd1, error);
    endtask
  endclass

  // AXI4-Stream sink with backpressure
  class axis_sink;
    localparam int READY = 0;
    localparam int RANDOM = 1;
    localparam int ONE_IN_FOUR = 2;
    localparam int LONG_HOLD = 3;
    localparam int HOLD = 4;
    localparam int MANUAL = 5;

    virtual tb_axis_if vif;
    mailbox #(beat_t)  beats;
    int                mode           = READY;
    int                ready_percent  = 70;
    int                hold_min       = 1000;
    int                hold_max       = 20000;
    int                hold_left      = 0;
    longint            accepted       = 0;
    longint            stalled_cycles = 0;
    bit                stop           = 0;

    function new(virtual tb_axis_if vif);
      this.vif = vif;
      beats = new();
    endfunction

    function bit ready_next();
      case (mode)
        RANDOM: return $urandom_range(0, 99) < ready_percent;
        ONE_IN_FOUR: return (cycle % 4) != 2;
        LONG_HOLD: begin
          if (hold_left > 0) begin
            hold_left--;
            return 0;
          end
          if ($urandom_range(0, 9999) < 2) hold_left = $urandom_range(hold_min, hold_max);
          return $urandom_range(0, 99) < 90;
        end
        HOLD: return 0;
        default: return 1;
      endcase
    endfunction

    task run();
      beat_t beat;
      vif.tready <= 1'b0;
      while (!stop) begin
        @(posedge vif.clk);
        if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
          beat = new();
          beat.tdata = vif.tdata;
          beat.tkeep = vif.tkeep;
          beat.tid = vif.tid;
          beat.tuser = vif.tuser;
          beat.tlast = vif.tlast;
          beat.accepted = cycle;
          accepted++;
          beats.put(beat);
        end else if (vif.tvalid === 1'b1) begin
          stalled_cycles++;
        end
        if (mode != MANUAL) vif.tready <= ready_next();
      end
    endtask
  endclass

  // Compares beats with the model in arrival order, and with the stimulus
  class scoreboard;
    mailbox #(beat_t) beats;
    bit               use_model                   = 1;
    bit               use_stim                    = 1;
    bit               paused                      = 0;
    beat_t            waiting           [ $];
    stim_beat         expected          [16] [$];
    stim_beat         in_order          [ $];
    bit               check_order                 = 1;
    bit               order_broken                = 0;
    bit               open_packet       [16];
    bit               format_symbols    [16];
    longint           compared                    = 0;
    longint           digest                      = 0;
    longint           model_matched               = 0;
    longint           flagged                     = 0;
    longint           bit_errors                  = 0;
    longint           bits_checked                = 0;
    real              error_power                 = 0.0;
    real              symbol_power                = 0.0;
    longint           symbols_checked             = 0;
    real              job_symbol_error  [16] [14];
    real              job_symbol_power  [16] [14];
    longint           worst_latency               = 0;
    int               latency_limit               = 5480;
    bit               check_latency               = 0;
    bit               latency_from_dmrs           = 0;
    bit               latency_tags      [16]      = '{default: 1'b1};
    longint           latency_misses              = 0;
    int               first_dmrs        [16];
    longint           before_dmrs_worst           = 0;
    longint           before_dmrs_symbols         = 0;
    bit               mismatch_seen     [16];
    bit               track_float                 = 0;
    real              float_error_power           = 0.0;
    real              float_symbol_power          = 0.0;
    longint           float_checked               = 0;
    real              sinr_inverse_sum          [16] [2];
    longint           sinr_count        [16] [2];
    bit               print_latency               = 1;
    bit               model_only                  = 0;
    trx_bfm           trx;

    function new(mailbox#(beat_t) beats, trx_bfm trx);
      this.beats = beats;
      this.trx   = trx;
      foreach (first_dmrs[tag]) first_dmrs[tag] = -1;
    endfunction

    // Note the format and the first DMRS symbol of a pushed job
    function void take_job(bit [31:0] word0, bit [31:0] word4);
      int tag = int'(word0[SNP_D0_TAG_LSB+:SNP_D0_TAG_W]);
      int start = int'(word0[SNP_D0_START_SYM_LSB+:4]);
      format_symbols[tag] = word0[SNP_D0_FORMAT_BIT];
      first_dmrs[tag] = -1;
      if (word0[SNP_D0_TYPE_LSB+:SNP_D0_TYPE_W] != SNP_JOB_PDSCH) return;
      for (int sym = 13; sym >= start; sym--)
        if (word4[SNP_D4_DMRS_POS_LSB+sym]) first_dmrs[tag] = sym;
    endfunction

    // Read the .beats file of a stimulus case
    function bit load(string path, bit [15:0] tag_mask = 16'hFFFF);
      int              handle;
      int              read;
      bit       [ 3:0] tid;
      bit       [15:0] tuser;
      bit       [ 7:0] tkeep;
      bit              tlast;
      bit              known;
      bit       [ 7:0] bits;
      bit       [15:0] eq_re;
      bit       [15:0] eq_im;
      longint          last_sample;
      stim_beat        beat;
      int              total;
      handle = $fopen(path, "r");
      if (handle == 0) begin
        fail($sformatf("cannot open beat file %s", path));
        return 0;
      end
      total = 0;
      while (!$feof(
          handle
      )) begin
        read = $fscanf(
            handle,
            "%h %h %h %h %h %h %h %h %d\n",
            tid,
            tuser,
            tkeep,
            tlast,
            known,
            bits,
            eq_re,
            eq_im,
            last_sample
        );
        if (read != 9) break;
        if (!tag_mask[tid]) continue;
        beat = new();
        beat.tid = tid;
        beat.tuser = tuser;
        beat.tkeep = tkeep;
        beat.tlast = tlast;
        beat.known = known;
        beat.bits = bits;
        beat.eq_re = int'(signed'(eq_re));
        beat.eq_im = int'(signed'(eq_im));
        beat.last_sample = last_sample;
        expected[tid].push_back(beat);
        in_order.push_back(beat);
        total++;
      end
      $fclose(handle);
      note($sformatf("scoreboard: %0d expected beats from %s", total, path));
      return 1;
    endfunction

    function int expected_left();
      int left = 0;
      foreach (expected[tid]) left += expected[tid].size();
      return left;
    endfunction

    function int waiting_left();
      return waiting.size();
    endfunction

    // Sign of each LLR against the bits that were sent
    function void check_llrs(beat_t beat, stim_beat sent);
      for (int index = 0; index < 8; index++) begin
        if (!beat.tkeep[index]) continue;
        bits_checked++;
        // A positive LLR means bit 0; zero counts as an error
        if ((sent.bits[index] == 0) != ($signed(beat.tdata[8*index+:8]) > 0)) bit_errors++;
      end
    endfunction

    function void check_symbol(beat_t beat, stim_beat sent);
      real re;
      real im;
      re = $itor($signed(beat.tdata[15:0]));
      im = $itor($signed(beat.tdata[31:16]));
      error_power += (re - sent.eq_re) ** 2 + (im - sent.eq_im) ** 2;
      symbol_power += $itor(sent.eq_re) ** 2 + $itor(sent.eq_im) ** 2;
      symbols_checked++;
      if (beat.tuser[5:2] < 14) begin
        job_symbol_error[beat.tid][beat.tuser[5:2]] += (re - sent.eq_re) ** 2 + (im - sent.eq_im) ** 2;
        job_symbol_power[beat.tid][beat.tuser[5:2]] += $itor(sent.eq_re) ** 2 + $itor(sent.eq_im) ** 2;
      end
    endfunction

    // Worst OFDM symbol of every job against the EVM over all symbols
    function int symbol_evm_spread(real limit_db);
      int outliers = 0;
      for (int tid = 0; tid < 16; tid++) begin
        for (int symbol = 0; symbol < 14; symbol++) begin
          real evm;
          if (job_symbol_power[tid][symbol] == 0.0) continue;
          evm = 10.0 * $log10(job_symbol_error[tid][symbol] / job_symbol_power[tid][symbol]);
          note($sformatf("scoreboard: job %0d symbol %0d EVM %0.2f dB", tid, symbol, evm));
          if (evm - evm_db() > limit_db) outliers++;
        end
      end
      return outliers;
    endfunction

    // Structure, bits and latency from the stimulus
    function void check_stim(beat_t beat);
      stim_beat sent;
      longint   latency;
      if (expected[beat.tid].size() == 0) begin
        fail($sformatf("beat beyond the stimulus: %s", beat.text()));
        return;
      end
      sent = expected[beat.tid].pop_front();
      beat.sent = sent;

      // Interleaving of the jobs of a slot, symbol by symbol in queue order
      if (check_order && !order_broken && in_order.size() > 0) begin
        if (in_order[0].tid != beat.tid || in_order[0].tuser[15:1] != beat.tuser[15:1]) begin
          order_broken = 1;
          fail($sformatf(
               "beat out of order: %s, expected job %0d %s next",
               beat.text(),
               in_order[0].tid,
               tuser_text(
                   in_order[0].tuser
               )
               ));
        end
        void'(in_order.pop_front());
      end
      if (beat.tuser[15:1] != sent.tuser[15:1] || beat.tkeep != sent.tkeep
          || beat.tlast != sent.tlast) begin
        if (!mismatch_seen[beat.tid])
          fail($sformatf(
               "job %0d beat %s, expected tkeep %02h tlast %0d %s",
               beat.tid,
               beat.text(),
               sent.tkeep,
               sent.tlast,
               tuser_text(
                   sent.tuser
               )
               ));
        mismatch_seen[beat.tid] = 1;
        return;
      end
      if (sent.known && !format_symbols[beat.tid]) check_llrs(beat, sent);
      if (sent.known && format_symbols[beat.tid]) check_symbol(beat, sent);

      // Sum the inverse SINR field of equalized symbols per job and layer, which is linear in
      // the noise estimate, so one noisy estimate does not dominate the mean
      if (format_symbols[beat.tid]) begin
        sinr_inverse_sum[beat.tid][beat.tuser[1]] += 64.0 / real'(beat.tdata[47:32] == 0 ? 1 : beat.tdata[47:32]);
        sinr_count[beat.tid][beat.tuser[1]]++;
      end

      // Latency of the last beat of each symbol
      if (check_latency && latency_tags[beat.tid]
          && sent.last_sample < longint'(trx.capture_cycle.size())
          && (expected[beat.tid].size() == 0
              || expected[beat.tid][0].tuser[5:2] != sent.tuser[5:2])) begin
        latency = beat.accepted - trx.capture_cycle[sent.last_sample];

        // Report data symbols ahead of the first DMRS symbol apart, as the listed limit
        if (latency_from_dmrs && int'(sent.tuser[5:2]) < first_dmrs[beat.tid]) begin
          if (latency > before_dmrs_worst) before_dmrs_worst = latency;
          before_dmrs_symbols++;
          if (print_latency)
            note($sformatf(
                 "latency: job %0d symbol %2d %5d cycles, before DMRS symbol %0d, listed limit",
                 beat.tid,
                 sent.tuser[5:2],
                 latency,
                 first_dmrs[beat.tid]
                 ));
          return;
        end
        if (latency > worst_latency) worst_latency = latency;
        if (print_latency)
          note($sformatf(
               "latency: job %0d symbol %2d %5d cycles, target %0d, %0s",
               beat.tid,
               sent.tuser[5:2],
               latency,
               latency_limit,
               latency > longint'(latency_limit) ? "missed" : "met"
               ));
        if (latency > longint'(latency_limit)) begin
          latency_misses++;
          if (latency_misses == 1)
            fail($sformatf(
                 "job %0d symbol %0d finished %0d cycles after its last sample, limit %0d",
                 beat.tid,
                 sent.tuser[5:2],
                 latency,
                 latency_limit
                 ));
        end
      end
    endfunction

    // Bit-exact comparison with the model's next beat of the same tag
    function bit match_model(beat_t beat);
      int expected_words[6];
      int code;
      bit [63:0] tdata;
      code = snp_model_top_next_beat(int'(beat.tid), expected_words);
      if (code == SNP_MODEL_E_EMPTY) return 0;
      if (code != SNP_MODEL_OK) begin
        fail($sformatf("model top_next_beat returned %0d", code));
        return 1;
      end
      tdata = {expected_words[SNP_MODEL_BEAT_TDATA_HI], expected_words[SNP_MODEL_BEAT_TDATA_LO]};
      if (beat.tdata != tdata || beat.tkeep != 8'(expected_words[SNP_MODEL_BEAT_TKEEP])
          || beat.tid != 4'(expected_words[SNP_MODEL_BEAT_TID])
          || beat.tuser != 16'(expected_words[SNP_MODEL_BEAT_TUSER])
          || beat.tlast != expected_words[SNP_MODEL_BEAT_TLAST][0]) begin
        if (!mismatch_seen[beat.tid])
          fail($sformatf(
               "job %0d first model mismatch at %s: model tdata %016h tkeep %02h tlast %0d %s",
               beat.tid,
               beat.text(),
               tdata,
               8'(expected_words[SNP_MODEL_BEAT_TKEEP]),
               expected_words[SNP_MODEL_BEAT_TLAST][0],
               tuser_text(
                   16'(expected_words[SNP_MODEL_BEAT_TUSER])
               )
               ));
        mismatch_seen[beat.tid] = 1;
      end else begin
        model_matched++;
        if (track_float && beat.sent != null && beat.sent.known && format_symbols[beat.tid])
          float_symbol(beat.sent);
      end
      return 1;
    endfunction

    // Double-precision equalized symbol of the beat taken last, against the one sent
    function void float_symbol(stim_beat sent);
      real re;
      real im;
      real sinr;
      void'(snp_model_float_mode(1));
      model_ok(snp_model_top_last_symbol(re, im, sinr), "top_last_symbol");
      void'(snp_model_float_mode(0));
      re = re * 2048.0;
      im = im * 2048.0;
      float_error_power += (re - sent.eq_re) ** 2 + (im - sent.eq_im) ** 2;
      float_symbol_power += $itor(sent.eq_re) ** 2 + $itor(sent.eq_im) ** 2;
      float_checked++;
    endfunction

    function real evm_db();
      return 10.0 * $log10(error_power / symbol_power);
    endfunction

    function real float_evm_db();
      return 10.0 * $log10(float_error_power / float_symbol_power);
    endfunction

    // Take new beats and match them with the model in the order the block sent them
    function void poll();
      beat_t beat;
      int    words[6];
      if (paused) return;

      // Check the model alone against the stimulus
      if (model_only) begin
        while (snp_model_top_next_beat(
            -1, words
        ) == SNP_MODEL_OK) begin
          beat = new();
          beat.tdata = {words[SNP_MODEL_BEAT_TDATA_HI], words[SNP_MODEL_BEAT_TDATA_LO]};
          beat.tkeep = 8'(words[SNP_MODEL_BEAT_TKEEP]);
          beat.tid = 4'(words[SNP_MODEL_BEAT_TID]);
          beat.tuser = 16'(words[SNP_MODEL_BEAT_TUSER]);
          beat.tlast = words[SNP_MODEL_BEAT_TLAST][0];
          beat.accepted = cycle;
          compared++;
          model_matched++;
          check_stim(beat);
          if (track_float && beat.sent != null && beat.sent.known && format_symbols[beat.tid])
            float_symbol(beat.sent);
        end
        return;
      end
      while (beats.try_get(
          beat
      ) != 0) begin
        compared++;
        if (beat.tuser[0]) flagged++;
        digest = {digest[62:0], digest[63]} ^ beat.tdata ^ {beat.tuser, beat.tkeep, beat.tid,
                                                             beat.tlast, 35'd0};
        if (beat.tkeep != 0) open_packet[beat.tid] = !beat.tlast;
        else open_packet[beat.tid] = 0;
        if (use_stim) check_stim(beat);
        if (use_model) waiting.push_back(beat);
      end
      if (!use_model) return;

      // Stop at the first beat the model has not produced, so jobs finish in block order
      while (waiting.size() > 0) begin
        if (!match_model(waiting[0])) break;
        void'(waiting.pop_front());
      end
    endfunction

    function void report();
      real evm;
      note($sformatf(
           "scoreboard: %0d beats, %0d matched the model, %0d waiting, %0d expected left, digest %016h",
           compared,
           model_matched,
           waiting_left(),
           use_stim ? expected_left() : 0,
           digest
           ));
      if (bits_checked > 0)
        note($sformatf("scoreboard: %0d bit errors in %0d LLR signs", bit_errors, bits_checked));
      if (symbols_checked > 0) begin
        evm = evm_db();
        note($sformatf("scoreboard: EVM %0.2f dB over %0d equalized symbols", evm, symbols_checked
             ));
      end
      if (float_checked > 0)
        note($sformatf(
             "scoreboard: model double-precision EVM %0.2f dB over %0d symbols",
             float_evm_db(),
             float_checked
             ));
      if (check_latency)
        note($sformatf(
             "scoreboard: worst symbol latency %0d cycles, limit %0d, %0d misses",
             worst_latency,
             latency_limit,
             latency_misses
             ));
      if (check_latency && latency_from_dmrs)
        note($sformatf(
             "scoreboard: %0d data symbols before the first DMRS symbol of their job not checked (listed limit), worst %0d cycles",
             before_dmrs_symbols,
             before_dmrs_worst
             ));
    endfunction
  endclass

endpackage

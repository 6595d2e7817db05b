// Front-end testbench

`timescale 1ns / 100ps

module tb_fe;

  `include "snp_model_dpi.svh"

  localparam int SLOT = 7680;
  localparam int SYMBOLS = 14;
  localparam int RECORD_DEADLINE = 32;
  localparam int SPAN_SHORT = 548;
  localparam real PI = 3.14159265358979;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Ports of the unit
  logic        seq_srst = 1'b0;
  logic        seq_smp_valid = 1'b0;
  logic [47:0] seq_smp_data = '0;
  logic [63:0] seq_smp_index = '0;
  logic        seq_smp_sym_start = 1'b0;
  logic [ 3:0] seq_smp_sym = '0;
  logic [ 9:0] seq_smp_sym_len = '0;
  logic        seq_smp_boundary = 1'b0;
  logic [ 9:0] seq_smp_skip = '0;
  logic [31:0] seq_smp_skip_phase = '0;
  logic        seq_gain_hold = 1'b0;
  logic [ 3:0] cfg_dc_shift = '0;
  logic [ 4:0] cfg_iq_step = '0;
  logic        cfg_iq_enable = 1'b0;
  logic        cfg_iq_freeze = 1'b0;
  logic        cfg_agc_enable = 1'b0;
  logic [ 4:0] cfg_agc_manual = '0;
  logic [ 5:0] cfg_agc_target = '0;
  logic [ 3:0] cfg_agc_hyst = '0;
  logic [ 4:0] cfg_agc_min = '0;
  logic [ 4:0] cfg_agc_max = 5'd31;
  logic [ 7:0] cfg_agc_latency = '0;
  logic [31:0] cfg_nco_inc = '0;
  logic        fe_buf_we;
  logic [10:0] fe_buf_addr;
  logic [63:0] fe_buf_wdata;
  logic        fe_pss_valid;
  logic [63:0] fe_pss_data;
  logic        fe_sym_valid;
  logic [ 3:0] fe_sym_index;
  logic [ 4:0] fe_sym_gain;
  logic [ 3:0] fe_sym_shift0;
  logic [ 3:0] fe_sym_shift1;
  logic [ 4:0] fe_gain;
  logic [ 5:0] fe_agc_level;
  logic        fe_idle;

  snp_fe dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .test_en           (1'b0),
      .seq_srst          (seq_srst),
      .seq_smp_valid     (seq_smp_valid),
      .seq_smp_data      (seq_smp_data),
      .seq_smp_index     (seq_smp_index),
      .seq_smp_sym_start (seq_smp_sym_start),
      .seq_smp_sym       (seq_smp_sym),
      .seq_smp_sym_len   (seq_smp_sym_len),
      .seq_smp_boundary  (seq_smp_boundary),
      .seq_smp_skip      (seq_smp_skip),
      .seq_smp_skip_phase(seq_smp_skip_phase),
      .seq_gain_hold     (seq_gain_hold),
      .cfg_dc_shift      (cfg_dc_shift),
      .cfg_iq_step       (cfg_iq_step),
      .cfg_iq_enable     (cfg_iq_enable),
      .cfg_iq_freeze     (cfg_iq_freeze),
      .cfg_agc_enable    (cfg_agc_enable),
      .cfg_agc_manual    (cfg_agc_manual),
      .cfg_agc_target    (cfg_agc_target),
      .cfg_agc_hyst      (cfg_agc_hyst),
      .cfg_agc_min       (cfg_agc_min),
      .cfg_agc_max       (cfg_agc_max),
      .cfg_agc_latency   (cfg_agc_latency),
      .cfg_nco_inc       (cfg_nco_inc),
      .fe_buf_we         (fe_buf_we),
      .fe_buf_addr       (fe_buf_addr),
      .fe_buf_wdata      (fe_buf_wdata),
      .fe_pss_valid      (fe_pss_valid),
      .fe_pss_data       (fe_pss_data),
      .fe_sym_valid      (fe_sym_valid),
      .fe_sym_index      (fe_sym_index),
      .fe_sym_gain       (fe_sym_gain),
      .fe_sym_shift0     (fe_sym_shift0),
      .fe_sym_shift1     (fe_sym_shift1),
      .fe_gain           (fe_gain),
      .fe_agc_level      (fe_agc_level),
      .fe_idle           (fe_idle)
  );

  // Configuration words as the model takes them
  typedef struct {
    int dc_shift;
    int iq_step;
    int iq_enable;
    int iq_freeze;
    int agc_enable;
    int agc_manual;
    int agc_target;
    int agc_hyst;
    int agc_min;
    int agc_max;
    int agc_latency;
    int nco_inc;
  } fe_config_t;

  fe_config_t active_cfg;
  fe_config_t pending_cfg;
  bit         pending_commit;

  function automatic int fe_word(fe_config_t c);
    return (c.dc_shift & 15) | ((c.iq_step & 31) << 4) | ((c.iq_enable & 1) << 9) |
        ((c.iq_freeze & 1) << 10);
  endfunction

  function automatic int agc_word(fe_config_t c);
    return (c.agc_enable & 1) | ((c.agc_manual & 31) << 8) | ((c.agc_target & 63) << 16) |
        ((c.agc_hyst & 15) << 24);
  endfunction

  function automatic int limits_word(fe_config_t c);
    return (c.agc_min & 31) | ((c.agc_max & 31) << 8) | ((c.agc_latency & 255) << 16);
  endfunction

  task automatic drive_cfg(fe_config_t c);
    cfg_dc_shift    = c.dc_shift[3:0];
    cfg_iq_step     = c.iq_step[4:0];
    cfg_iq_enable   = c.iq_enable[0];
    cfg_iq_freeze   = c.iq_freeze[0];
    cfg_agc_enable  = c.agc_enable[0];
    cfg_agc_manual  = c.agc_manual[4:0];
    cfg_agc_target  = c.agc_target[5:0];
    cfg_agc_hyst    = c.agc_hyst[3:0];
    cfg_agc_min     = c.agc_min[4:0];
    cfg_agc_max     = c.agc_max[4:0];
    cfg_agc_latency = c.agc_latency[7:0];
    cfg_nco_inc     = c.nco_inc;
  endtask

  // Apply a configuration at once, as with ENABLE low
  task automatic set_cfg_now(fe_config_t c);
    active_cfg  = c;
    pending_cfg = c;
    drive_cfg(c);
    void'(snp_model_fe_config(1, fe_word(c), agc_word(c), limits_word(c), c.nco_inc));
  endtask

  // Stage a configuration for the next boundary
  task automatic set_cfg_pending(fe_config_t c);
    pending_cfg = c;
    pending_commit = 1'b1;
    void'(snp_model_fe_config(0, fe_word(c), agc_word(c), limits_word(c), c.nco_inc));
  endtask

  // Progress, errors and the cycle watchdog
  int     errors = 0;
  longint cycles = 0;
  longint max_cycles = 2000000;
  string  test_name = "random";
  int     seed = 1;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= max_cycles) begin
      $display("tb_fe: watchdog expired ratio_end %0d cycles", cycles);
      $display("TEST FAILED");
      $finish;
    end
  end

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("tb_fe: ERROR at cycle %0d: %s", cycles, text);
  endtask

  // Expected outputs from the model, in order
  typedef struct {
    longint index;
    logic [63:0] word;
  } sample_word_t;

  typedef struct {
    int index;
    int gain;
    int shift0;
    int shift1;
    int level;
    longint last_cycle;
    longint sample;
  } record_t;

  sample_word_t buf_queue       [$];
  record_t      bench_queue     [$];
  sample_word_t pss_queue       [$];
  record_t      record_queue    [$];
  int           buf_seen = 0;
  int           record_seen = 0;

  // Check buffer writes and the search tap
  always @(posedge clk) begin
    if (rst_n && fe_buf_we) begin
      if (buf_queue.size() == 0) begin
        fail("buffer write with none expected");
      end else begin
        sample_word_t expect_word;
        expect_word = buf_queue.pop_front();
        buf_seen++;
        if (fe_buf_wdata !== expect_word.word || fe_buf_addr !== expect_word.index[10:0]) begin
          fail($sformatf(
               "sample %0d buffer word %h at %0d, expected %h at %0d",
               expect_word.index,
               fe_buf_wdata,
               fe_buf_addr,
               expect_word.word,
               expect_word.index[10:0]
               ));
        end
        buffer_word_seen(expect_word.index, fe_buf_wdata);
      end
    end
    if (rst_n && fe_pss_valid) begin
      if (pss_queue.size() == 0) begin
        fail("search tap word with none expected");
      end else begin
        sample_word_t expect_word;
        expect_word = pss_queue.pop_front();
        if (fe_pss_data !== expect_word.word) begin
          fail($sformatf(
               "sample %0d tap word %h, expected %h",
               expect_word.index,
               fe_pss_data,
               expect_word.word
               ));
        end
        tap_word_seen(expect_word.index, fe_pss_data);
      end
    end
  end

  // Check the symbol number and gain tag of records against the bench alone
  bit model_records = 1'b1;

  always @(posedge clk) begin
    if (rst_n && fe_sym_valid && !model_records) begin
      if (bench_queue.size() == 0) begin
        fail($sformatf("symbol record %0d with none expected", fe_sym_index));
      end else begin
        record_t expect_record;
        expect_record = bench_queue.pop_front();
        record_seen++;
        if (fe_sym_index != expect_record.index[3:0] || fe_sym_gain != expect_record.gain[4:0]) begin
          fail($sformatf(
               "record of the symbol starting at sample %0d: sym %0d gain %0d, expected %0d %0d",
               expect_record.sample,
               fe_sym_index,
               fe_sym_gain,
               expect_record.index,
               expect_record.gain
               ));
        end
      end
    end
  end

  // Check symbol records and their deadline
  always @(posedge clk) begin
    if (rst_n && fe_sym_valid && model_records) begin
      if (record_queue.size() == 0) begin
        fail($sformatf("symbol record %0d with none expected", fe_sym_index));
      end else begin
        record_t expect_record;
        expect_record = record_queue.pop_front();
        record_seen++;
        if (fe_sym_index != expect_record.index[3:0] || fe_sym_gain != expect_record.gain[4:0] ||
            fe_sym_shift0 != expect_record.shift0[3:0] || fe_sym_shift1 != expect_record.shift1[3:0] ||
            fe_agc_level != expect_record.level[5:0]) begin
          fail($sformatf(
               "record ratio_end sample %0d: sym %0d gain %0d shifts %0d %0d level %0d, expected %0d %0d %0d %0d %0d",
               expect_record.sample,
               fe_sym_index,
               fe_sym_gain,
               fe_sym_shift0,
               fe_sym_shift1,
               fe_agc_level,
               expect_record.index,
               expect_record.gain,
               expect_record.shift0,
               expect_record.shift1,
               expect_record.level
               ));
        end
        if (cycles - expect_record.last_cycle > RECORD_DEADLINE) begin
          fail($sformatf(
               "record %0d cycles ratio_end its last sample", cycles - expect_record.last_cycle));
        end
        record_peak_check(fe_sym_shift0, fe_sym_shift1);
      end
    end
  end

  // Peak of every symbol from the buffer words, independent of the model
  int     peak_now             [2];
  int     peak_done            [2];
  bit     peak_open = 1'b0;
  longint peak_last_index = -1;
  longint peak_start_index = 0;
  bit     peak_check = 1'b1;
  int     shift_checks = 0;

  function automatic int shift_from_peak(int peak);
    int msb = 0;
    if (peak == 0) return 15;
    for (int b = 0; b < 15; b++) if (peak[b]) msb = b;
    return msb >= 14 ? 0 : 14 - msb;
  endfunction

  function automatic int limited_magnitude(logic signed [15:0] value);
    int m = value < 0 ? -int'(value) : int'(value);
    return m > 32767 ? 32767 : m;
  endfunction

  longint symbol_first[$];
  longint symbol_last [$];

  task automatic buffer_word_seen(longint index, logic [63:0] word);
    if (symbol_first.size() > 0 && index == symbol_first[0]) begin
      void'(symbol_first.pop_front());
      peak_open   = 1'b1;
      peak_now[0] = 0;
      peak_now[1] = 0;
    end
    if (peak_open) begin
      for (int a = 0; a < 2; a++) begin
        int mi = limited_magnitude(word[32*a+:16]);
        int mq = limited_magnitude(word[32*a+16+:16]);
        if (mi > peak_now[a]) peak_now[a] = mi;
        if (mq > peak_now[a]) peak_now[a] = mq;
      end
    end
    if (symbol_last.size() > 0 && index == symbol_last[0]) begin
      void'(symbol_last.pop_front());
      peak_done = peak_now;
      peak_open = 1'b0;
    end
  endtask

  task automatic record_peak_check(logic [3:0] shift0, logic [3:0] shift1);
    if (!peak_check) return;
    if (shift0 != shift_from_peak(peak_done[0]) || shift1 != shift_from_peak(peak_done[1])) begin
      fail($sformatf(
           "record shifts %0d %0d do not match the buffer peaks %0d %0d",
           shift0,
           shift1,
           peak_done[0],
           peak_done[1]
           ));
    end
    shift_checks++;
  endtask

  // Statistics of the search tap for the convergence tests
  longint tap_first_index = 0;
  longint tap_total = 0;
  longint tap_head = 0;
  longint tap_tail = 0;
  real tap_stat[2][8];

  // Tap sums over a window of sample indices, for the DC across a gain step
  longint dc_window_from = -1;
  longint dc_window_to = -1;
  real dc_window_sum[4];
  int dc_window_count = 0;

  task automatic tap_word_seen(longint index, logic [63:0] word);
    longint offset = index - tap_first_index;
    int window = (offset >= 0 && offset < tap_head) ? 0 : ((offset >= tap_total - tap_tail && offset < tap_total) ? 1 : -1);
    if (index >= dc_window_from && index < dc_window_to) begin
      for (int k = 0; k < 4; k++) dc_window_sum[k] += $itor($signed(word[16*k+:16]));
      dc_window_count++;
    end
    if (window < 0) return;
    for (int a = 0; a < 2; a++) begin
      real zr = $itor($signed(word[32*a+:16]));
      real zi = $itor($signed(word[32*a+16+:16]));
      if (a == 0) begin
        tap_stat[window][0] += zr * zr - zi * zi;
        tap_stat[window][1] += 2.0 * zr * zi;
        tap_stat[window][2] += zr * zr + zi * zi;
      end
      tap_stat[window][3+2*a] += zr;
      tap_stat[window][4+2*a] += zi;
    end
    tap_stat[window][7] += 1.0;
  endtask

  // Transceiver model: the word seen at the strobe of sample c - L applies to sample c
  int     word_history            [longint];
  longint sample_index = 0;
  int     gain_changes = 0;
  longint landing_index = -1;
  longint landings[$];

  // Gain hold of a search, as sample ranges from the first to before the last
  longint hold_from[$];
  longint hold_to[$];
  bit     hold_history[longint];

  function automatic bit hold_at(longint index);
    foreach (hold_from[k]) if (index >= hold_from[k] && index < hold_to[k]) return 1'b1;
    return 1'b0;
  endfunction
  int     last_adc_gain = 0;
  bit     boundary_pending = 1'b0;

  function automatic int adc_gain(longint index);
    longint from = index - active_cfg.agc_latency;
    if (from < 0 || !word_history.exists(from)) return 0;
    return word_history[from];
  endfunction

  // Symbol structure of a slot
  function automatic int cp_length(int sym);
    return (sym == 0 || sym == 7) ? 40 : 36;
  endfunction

  int slot_sym = 0;
  int sym_left = 0;
  int last_len = 0;
  bit ticks_on = 1'b1;
  int gap_min = 8;
  int gap_max = 12;

  // Samples not taken: the bench sums their increments itself, as the
  // specification gives them, and drives the sum with the next taken sample
  bit sample_taken = 1'b1;
  bit model_gain_check = 1'b1;
  bit symbol_all_taken = 1'b0;
  int symbol_gain = 0;
  longint symbol_start_index = 0;
  int skip_count = 0;
  logic [31:0] skip_sum = '0;
  longint untaken_total = 0;
  bit phase_known = 1'b0;
  logic [31:0] phase_expected = '0;
  int adc_gain_expected = 0;
  longint phase_checks = 0;

  // Send one sample through the unit and the model
  task automatic send_sample(real sig[4], bit allow_clip = 1'b1);
    int adc[4];
    int out[16];
    int gap;
    int gain;
    bit start;
    int sym;
    int len;
    bit boundary;
    bit hold;
    longint drive_index;
    real scale;
    sample_word_t expect_buf;
    sample_word_t expect_tap;
    record_t expect_record;

    // Place the sample in the slot
    boundary = ticks_on && sym_left == 0 && slot_sym == 0;
    start = ticks_on && sym_left == 0;
    sym = slot_sym;
    len = 512 + cp_length(slot_sym);
    if (slot_sym == SYMBOLS - 1 && last_len > 0) len = last_len;
    if (start) sym_left = len;

    // Wait for the strobe cycle and record the word the transceiver sees
    gap = gap_min + ($urandom % (gap_max - gap_min + 1));
    repeat (gap - 1) @(posedge clk);
    #1;
    word_history[sample_index] = fe_gain;

    // The phase after the last taken sample, from the model, and the gain
    // snp_fe counts landed at it, from the transceiver model
    if (phase_known) begin
      if (dut.fe_phase !== phase_expected) begin
        fail($sformatf(
             "phase %08h before sample %0d, expected %08h",
             dut.fe_phase,
             sample_index,
             phase_expected
             ));
      end
      if (dut.fe_adc_gain !== adc_gain_expected[4:0]) begin
        fail($sformatf(
             "gain %0d counted landed before sample %0d, the ADC had %0d",
             dut.fe_adc_gain,
             sample_index,
             adc_gain_expected
             ));
      end
      phase_checks++;
      phase_known = 1'b0;
    end

    // Form the ADC words with the gain in effect
    gain = adc_gain(sample_index);
    if (gain != last_adc_gain) begin
      gain_changes++;
      landing_index = sample_index;
      landings.push_back(sample_index);
      if (!start)
        fail($sformatf("gain changed to %0d at sample %0d, not a symbol start", gain, sample_index
             ));

      // Check the landing against the FFT window of the symbol before, which
      // ends 548 - A samples after that symbol's start
      if (start && sample_index - symbol_start_index < SPAN_SHORT)
        fail($sformatf(
             "gain changed to %0d at sample %0d, %0d samples after the start of the symbol before",
             gain,
             sample_index,
             sample_index - symbol_start_index
             ));

      // Check that the drive sample was not under the gain hold
      drive_index = sample_index - active_cfg.agc_latency - 1;
      if (hold_history.exists(drive_index) && hold_history[drive_index])
        fail($sformatf("gain changed at sample %0d, driven under the gain hold", sample_index));
    end
    last_adc_gain = gain;
    scale = 2.0 ** ($itor(gain) / 4.0);
    for (int k = 0; k < 4; k++) begin
      real value = sig[k] * scale;
      int  rounded = $rtoi(value >= 0 ? value + 0.5 : value - 0.5);
      if (rounded > 2047) rounded = 2047;
      if (rounded < -2048) rounded = -2048;
      adc[k] = rounded;
    end

    // Run the model, committing pending configuration at the boundary
    if (boundary && pending_commit) begin
      active_cfg = pending_cfg;
    end
    hold = hold_at(sample_index);
    hold_history[sample_index] = hold;
    void'(snp_model_fe_gain_hold(int'(hold)));
    void'(snp_model_fe_sample(adc, int'(start), sym, len, int'(boundary), out));
    if (sample_taken) begin
      phase_expected = snp_model_fe_phase();
      adc_gain_expected = gain;
      phase_known = 1'b1;
    end

    // Follow which symbols are taken whole, with the gain at their start
    if (start) begin
      symbol_all_taken = sample_taken;
      symbol_gain = gain;
      symbol_start_index = sample_index;
    end else if (!sample_taken) begin
      symbol_all_taken = 1'b0;
    end
    if (model_gain_check && fe_gain != out[SNP_MODEL_FE_GAIN][4:0]) begin
      fail($sformatf(
           "gain word %0d at the strobe of sample %0d, model %0d",
           fe_gain,
           sample_index,
           out[SNP_MODEL_FE_GAIN]
           ));
    end
    if (sample_taken) begin
      expect_buf.index = sample_index;
      expect_buf.word  = {out[3][15:0], out[2][15:0], out[1][15:0], out[0][15:0]};
      buf_queue.push_back(expect_buf);
      expect_tap.index = sample_index;
      expect_tap.word  = {out[7][15:0], out[6][15:0], out[5][15:0], out[4][15:0]};
      pss_queue.push_back(expect_tap);
    end

    // Leave an untaken sample out, counting it and its increment
    if (!sample_taken) begin
      @(posedge clk);
      #1;
      if (skip_count < 1023) skip_count++;
      skip_sum = skip_sum + active_cfg.nco_inc;
      untaken_total++;
      @(posedge clk);
      #1;
      if (boundary && pending_commit) begin
        drive_cfg(pending_cfg);
        pending_commit = 1'b0;
      end
      if (ticks_on) begin
        sym_left--;
        if (sym_left == 0) slot_sym = (slot_sym + 1) % SYMBOLS;
      end
      sample_index++;
      return;
    end

    // Drive the sample
    @(posedge clk);
    #1;
    seq_smp_skip       = skip_count[9:0];
    seq_smp_skip_phase = skip_sum;
    skip_count         = 0;
    skip_sum           = '0;
    seq_smp_valid      = 1'b1;
    seq_smp_data       = {adc[3][11:0], adc[2][11:0], adc[1][11:0], adc[0][11:0]};
    seq_smp_index      = sample_index;
    seq_smp_sym_start  = start;
    seq_smp_sym        = sym[3:0];
    seq_smp_sym_len    = len[9:0];
    seq_smp_boundary   = boundary;
    seq_gain_hold      = hold;
    if (start) symbol_first.push_back(sample_index);
    if (ticks_on && sym_left == 1) symbol_last.push_back(sample_index);
    if (ticks_on && sym_left == 1 && symbol_all_taken && !model_records) begin
      expect_record.index  = slot_sym;
      expect_record.gain   = symbol_gain;
      expect_record.sample = symbol_start_index;
      bench_queue.push_back(expect_record);
    end
    if (out[SNP_MODEL_FE_SYM_VALID] != 0 && symbol_all_taken && model_records) begin
      expect_record.index = out[SNP_MODEL_FE_SYM_INDEX];
      expect_record.gain = out[SNP_MODEL_FE_SYM_GAIN];
      expect_record.shift0 = out[SNP_MODEL_FE_SYM_SHIFT0];
      expect_record.shift1 = out[SNP_MODEL_FE_SYM_SHIFT1];
      expect_record.level = out[SNP_MODEL_FE_AGC_LEVEL];
      expect_record.last_cycle = cycles;
      expect_record.sample = sample_index;
      record_queue.push_back(expect_record);
    end
    @(posedge clk);
    #1;
    seq_smp_valid = 1'b0;
    seq_smp_sym_start = 1'b0;
    seq_smp_boundary = 1'b0;
    seq_gain_hold = 1'b0;

    // The commit is seen one cycle ratio_end the boundary sample
    if (boundary && pending_commit) begin
      drive_cfg(pending_cfg);
      pending_commit = 1'b0;
    end

    // Advance the slot position
    if (ticks_on) begin
      sym_left--;
      if (sym_left == 0) slot_sym = (slot_sym + 1) % SYMBOLS;
    end
    sample_index++;
  endtask

  // Signal sources
  function automatic real gauss();
    real u1 = ($urandom % 1000000 + 1) / 1000001.0;
    real u2 = ($urandom % 1000000) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  task automatic noise(output real sig[4], input real sigma);
    for (int k = 0; k < 4; k++) sig[k] = sigma * gauss();
  endtask

  task automatic wait_drain();
    int guard = 0;
    repeat (3) @(posedge clk);
    while (!fe_idle && guard < 200) begin
      @(posedge clk);
      guard++;
    end
    repeat (2) @(posedge clk);
  endtask

  function automatic fe_config_t default_cfg();
    fe_config_t c;
    c.dc_shift = 0;
    c.iq_step = 0;
    c.iq_enable = 0;
    c.iq_freeze = 0;
    c.agc_enable = 0;
    c.agc_manual = 0;
    c.agc_target = 40;
    c.agc_hyst = 1;
    c.agc_min = 0;
    c.agc_max = 31;
    c.agc_latency = 0;
    c.nco_inc = 0;
    return c;
  endfunction

  task automatic hardware_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    void'(snp_model_fe_reset());
    word_history.delete();
    buf_queue.delete();
    pss_queue.delete();
    record_queue.delete();
    symbol_first.delete();
    symbol_last.delete();
    peak_open = 1'b0;
    last_adc_gain = 0;
    phase_known = 1'b0;
  endtask

  // Random data, every stage on, configuration changes at boundaries
  task automatic test_random();
    fe_config_t c = default_cfg();
    real sig[4];
    c.dc_shift = 7;
    c.iq_step = 10;
    c.iq_enable = 1;
    c.agc_enable = 1;
    c.agc_target = 38;
    c.agc_hyst = 1;
    c.agc_min = 2;
    c.agc_max = 28;
    c.agc_latency = 37;
    c.nco_inc = 32'h0123_4567;
    set_cfg_now(c);
    for (int slot = 0; slot < 3; slot++) begin
      $display("tb_fe: random slot %0d", slot);
      for (int n = 0; n < SLOT; n++) begin
        real sigma = 60.0 + 40.0 * $sin(
            2.0 * PI * n / 3000.0
        ) + (slot == 1 && n > 3500 ? 200.0 : 0.0);
        noise(sig, sigma);
        sig[0] += 25.0;
        sig[3] -= 13.0;
        if (n == 5000) begin
          c.nco_inc   = $urandom;
          c.dc_shift  = 1 + $urandom % 15;
          c.iq_step   = 8 + $urandom % 8;
          c.iq_freeze = slot == 1;
          c.agc_hyst  = $urandom % 4;
          set_cfg_pending(c);
        end
        send_sample(sig);
      end
    end
  endtask

  // NCO phase steps across an increment change at a boundary
  real    prev_angle;
  longint nco_checks = 0;

  task automatic test_nco();
    fe_config_t c = default_cfg();
    real sig[4] = '{1500.0, 0.0, 0.0, 1500.0};
    longint boundary_index = -1;
    int old_inc = 32'sh0290_0000;
    int new_inc = -32'sh06f0_0000;
    c.agc_manual = 0;
    c.nco_inc = old_inc;
    set_cfg_now(c);
    for (int n = 0; n < 2 * SLOT; n++) begin
      if (n == 100) begin
        c.nco_inc = new_inc;
        set_cfg_pending(c);
      end
      if (n == SLOT) boundary_index = sample_index;
      send_sample(sig);
    end
    wait_drain();

    // Compare each phase step with the increment in force ratio_end the sample
    check_nco_steps(boundary_index, old_inc, new_inc);
  endtask

  real nco_angle[longint];

  // NCO phase across several increment changes, each at a boundary
  task automatic test_nco_updates();
    fe_config_t c = default_cfg();
    real sig[4] = '{1500.0, 0.0, 0.0, 1500.0};
    int increments[6] = '{
        32'sh0290_0000,
        -32'sh06f0_0000,
        0,
        32'sh7fff_0000,
        32'sh0000_1000,
        -32'sh0123_4567
    };
    longint boundaries[$];
    c.agc_manual = 0;
    c.nco_inc = increments[0];
    set_cfg_now(c);
    for (int n = 0; n < 6 * SLOT; n++) begin
      if (n % SLOT == 100 && n / SLOT + 1 < 6) begin
        c.nco_inc = increments[n/SLOT+1];
        set_cfg_pending(c);
        $display("tb_fe: increment %08h staged in slot %0d", c.nco_inc, n / SLOT);
      end
      if (n % SLOT == 0 && n > 0) boundaries.push_back(sample_index);
      send_sample(sig);
    end
    wait_drain();
    check_nco_schedule(boundaries, increments);
  endtask

  task automatic check_nco_schedule(longint boundaries[$], int increments[6]);
    real worst = 0.0;
    longint checks = 0;
    for (longint n = 1; n < buf_seen; n++) begin
      int  in_force = 0;
      real expect_step;
      real step;
      real error;
      while (in_force < boundaries.size() && n - 1 >= boundaries[in_force]) in_force++;
      expect_step = -2.0 * PI * $itor(increments[in_force]) / 4294967296.0;
      step = nco_angle[n] - nco_angle[n-1];
      error = step - expect_step;
      while (error > PI) error -= 2.0 * PI;
      while (error < -PI) error += 2.0 * PI;
      if (error < 0) error = -error;
      if (error > worst) worst = error;
      if (error > 0.012) begin
        fail($sformatf("phase step %0d to %0d is %f rad, expected %f", n - 1, n, step, expect_step
             ));
      end
      checks++;
    end
    $display("tb_fe: %0d phase steps checked across %0d increment changes, worst error %f rad",
             checks, boundaries.size(), worst);
    if (boundaries.size() != 5) fail($sformatf("%0d boundaries, expected 5", boundaries.size()));
  endtask


  always @(posedge clk) begin
    if (rst_n && fe_buf_we) begin
      real vr;
      real vi;
      vr = $itor($signed(fe_buf_wdata[15:0]));
      vi = $itor($signed(fe_buf_wdata[31:16]));
      nco_angle[buf_seen] = $atan2(vi, vr);
    end
  end

  task automatic check_nco_steps(longint boundary_index, int old_inc, int new_inc);
    real worst = 0.0;
    for (longint n = 1; n < buf_seen; n++) begin
      real expect_step = -2.0 * PI * $itor(
          n - 1 < boundary_index ? old_inc : new_inc
      ) / 4294967296.0;
      real step = nco_angle[n] - nco_angle[n-1];
      real error = step - expect_step;
      while (error > PI) error -= 2.0 * PI;
      while (error < -PI) error += 2.0 * PI;
      if (error < 0) error = -error;
      if (error > worst) worst = error;
      if (error > 0.012) begin
        fail($sformatf("phase step %0d to %0d is %f rad, expected %f", n - 1, n, step, expect_step
             ));
      end
      nco_checks++;
    end
    $display("tb_fe: %0d phase steps checked, boundary at sample %0d, worst error %f rad",
             nco_checks, boundary_index, worst);
  endtask

  // AGC with level steps in mid-slot
  task automatic test_agc(int latency, int slots);
    fe_config_t c = default_cfg();
    real sig[4];
    c.agc_enable = 1;
    c.agc_target = 36;
    c.agc_hyst = 1;
    c.agc_min = 0;
    c.agc_max = 31;
    c.agc_latency = latency;
    c.dc_shift = 5;
    set_cfg_now(c);
    for (int slot = 0; slot < slots; slot++) begin
      $display("tb_fe: agc slot %0d, latency %0d, %0d gain changes so far", slot, latency,
               gain_changes);
      for (int n = 0; n < SLOT; n++) begin
        real sigma = (n < 2000) ? 30.0 : (n < 4500 ? 4.0 : 90.0);
        if (slot % 2 == 1) sigma = sigma * 0.25;
        noise(sig, sigma);
        send_sample(sig);
      end
    end
    if (gain_changes < 4) fail($sformatf("only %0d gain changes landed", gain_changes));
    $display("tb_fe: %0d gain changes landed on symbol starts", gain_changes);
  endtask

  // Manual gain steps at random times
  task automatic test_manual();
    fe_config_t c = default_cfg();
    real sig[4];
    c.agc_latency = 20;
    set_cfg_now(c);
    for (int n = 0; n < 2 * SLOT; n++) begin
      if (n % 1700 == 300) begin
        c.agc_manual = $urandom % 32;
        set_cfg_now(c);
      end
      noise(sig, 20.0);
      send_sample(sig);
    end
    if (gain_changes < 4) fail($sformatf("only %0d manual gain changes landed", gain_changes));
  endtask

  // Blind IQ correction against a fixed imbalance
  task automatic test_iq();
    fe_config_t c = default_cfg();
    real sig[4];
    real ratio_start;
    real ratio_end;
    c.iq_enable = 1;
    c.iq_step = 6;
    c.agc_manual = 8;
    c.agc_latency = 4;
    set_cfg_now(c);
    tap_total = 40000;
    tap_head = 500;
    tap_tail = 16000;
    tap_first_index = sample_index + 3;
    for (int n = 0; n < tap_total + 3; n++) begin
      real xr = 180.0 * gauss();
      real xi = 180.0 * gauss();
      // Image term a conj(x) with a = 0.12 exp(0.4 j)
      real ar = 0.12 * $cos(0.4);
      real ai = 0.12 * $sin(0.4);
      sig[0] = xr + ar * xr + ai * xi;
      sig[1] = xi + ai * xr - ar * xi;
      sig[2] = 180.0 * gauss();
      sig[3] = 180.0 * gauss();
      send_sample(sig);
    end
    wait_drain();
    ratio_start = $sqrt(tap_stat[0][0] ** 2 + tap_stat[0][1] ** 2) / tap_stat[0][2];
    ratio_end   = $sqrt(tap_stat[1][0] ** 2 + tap_stat[1][1] ** 2) / tap_stat[1][2];
    $display("tb_fe: image ratio %f at the start, %f at the end (%0.1f dB better)", ratio_start,
             ratio_end, 20.0 * $log10(ratio_start / ratio_end));
    if (!(ratio_end < ratio_start / 5.6)) fail("image rejection improved by less than 15 dB");
  endtask

  // DC removal with offsets on three components
  task automatic test_dc();
    fe_config_t c = default_cfg();
    real sig[4];
    real mean_start;
    real mean_end;
    c.dc_shift   = 6;
    c.agc_manual = 0;
    set_cfg_now(c);
    tap_total = 12000;
    tap_head = 200;
    tap_tail = 4000;
    tap_first_index = sample_index + 3;
    for (int n = 0; n < tap_total + 3; n++) begin
      noise(sig, 40.0);
      sig[0] += 300.0;
      sig[1] -= 120.0;
      sig[3] += 77.0;
      send_sample(sig);
    end
    wait_drain();
    for (int k = 0; k < 4; k++) begin
      mean_start = tap_stat[0][3+k] / tap_stat[0][7];
      mean_end   = tap_stat[1][3+k] / tap_stat[1][7];
      $display("tb_fe: component %0d mean %0.1f over the first window, %0.2f over the last", k,
               mean_start, mean_end);
      if (mean_end > 40.0 || mean_end < -40.0)
        fail($sformatf("component %0d keeps a DC of %f", k, mean_end));
    end
    if (tap_stat[0][3] / tap_stat[0][7] < 1000.0)
      fail("the offset was not seen ratio_start convergence");
  endtask

  // DC acquisition with DC_SHIFT 13 from the first sample, twice: after reset
  // and after a run with DC removal off, which clears the estimates and the
  // count. A loop at its own shift from the start would still leave about 83 %
  // of the offset over samples 1,024 to 2,047.
  task automatic test_dc_acquire();
    fe_config_t c = default_cfg();
    real sig[4];
    real offset[4] = '{300.0, -120.0, 0.0, 77.0};
    c.agc_manual = 0;
    for (int run = 0; run < 2; run++) begin
      c.dc_shift = 0;
      set_cfg_now(c);
      for (int n = 0; n < 200; n++) begin
        noise(sig, 40.0);
        for (int k = 0; k < 4; k++) sig[k] += offset[k];
        send_sample(sig);
      end
      c.dc_shift = 13;
      set_cfg_now(c);
      dc_window_from = sample_index + 1024;
      dc_window_to = sample_index + 2048;
      foreach (dc_window_sum[k]) dc_window_sum[k] = 0.0;
      dc_window_count = 0;
      for (int n = 0; n < 2100; n++) begin
        noise(sig, 40.0);
        for (int k = 0; k < 4; k++) sig[k] += offset[k];
        send_sample(sig);
      end
      wait_drain();
      for (int k = 0; k < 4; k++) begin
        real mean = dc_window_sum[k] / dc_window_count;
        real limit = 0.1 * 16.0 * (offset[k] < 0 ? -offset[k] : offset[k]) + 96.0;
        $display("tb_fe: acquisition %0d, component %0d offset %0.0f, mean over samples 1,024 to 2,047 %0.1f",
                 run, k, 16.0 * offset[k], mean);
        if (dc_window_count != 1024 || mean > limit || mean < -limit)
          fail($sformatf("acquisition %0d: component %0d keeps a DC of %0.1f over %0d samples",
                         run, k, mean, dc_window_count));
      end
    end
    dc_window_from = -1;
    dc_window_to = -1;
  endtask

  // DC offset ahead of the gain, with manual gain steps and a slow DC loop.
  // The mean of the tap over the samples after each landing must stay near
  // zero, because the estimate is scaled with the gain step.
  task automatic test_dc_gain_step();
    fe_config_t c = default_cfg();
    real sig[4];
    real offset[4] = '{60.0, -25.0, 0.0, 15.0};
    int gains[5] = '{9, 2, 11, 6, 7};
    int changes_seen;
    int old_gain;
    c.dc_shift = 6;
    c.agc_manual = 4;
    c.agc_latency = 12;
    set_cfg_now(c);
    for (int n = 0; n < 3000; n++) begin
      noise(sig, 8.0);
      for (int k = 0; k < 4; k++) sig[k] += offset[k];
      send_sample(sig);
    end
    c.dc_shift = 13;
    set_cfg_now(c);
    old_gain = 4;
    foreach (gains[step]) begin
      c.agc_manual = gains[step];
      set_cfg_now(c);
      changes_seen = gain_changes;
      while (gain_changes == changes_seen) begin
        noise(sig, 8.0);
        for (int k = 0; k < 4; k++) sig[k] += offset[k];
        send_sample(sig);
      end

      // Sum the tap over 1,024 samples after the landing sample
      dc_window_from = landing_index + 1;
      dc_window_to = landing_index + 1025;
      foreach (dc_window_sum[k]) dc_window_sum[k] = 0.0;
      dc_window_count = 0;
      for (int n = 0; n < 1100; n++) begin
        noise(sig, 8.0);
        for (int k = 0; k < 4; k++) sig[k] += offset[k];
        send_sample(sig);
      end
      wait_drain();
      for (int k = 0; k < 4; k++) begin
        real jump = 16.0 * offset[k] * (2.0 ** (gains[step] / 4.0) - 2.0 ** (old_gain / 4.0));
        real mean = dc_window_sum[k] / dc_window_count;
        real limit = 0.05 * (jump < 0 ? -jump : jump) + 64.0;
        $display("tb_fe: gain %0d to %0d at sample %0d, component %0d DC step %0.0f, mean after %0.1f",
                 old_gain, gains[step], landing_index, k, jump, mean);
        if (dc_window_count != 1024 || mean > limit || mean < -limit)
          fail($sformatf("component %0d keeps a DC of %0.1f over %0d samples after a gain step of %0.0f",
                         k, mean, dc_window_count, jump));
      end
      old_gain = gains[step];
    end
    dc_window_from = -1;
    dc_window_to = -1;
  endtask

  // Soft reset in mid-symbol: the open symbol has no record, the loops keep going
  task automatic test_srst();
    fe_config_t c = default_cfg();
    real sig[4];
    int dropped = 0;
    c.dc_shift = 4;
    c.iq_enable = 1;
    c.iq_step = 12;
    c.nco_inc = 32'h0400_0000;
    c.agc_manual = 5;
    c.agc_latency = 9;
    set_cfg_now(c);
    for (int n = 0; n < SLOT + 2000; n++) begin
      noise(sig, 50.0);
      if (n == 1300) begin
        // Pulse the soft reset between two samples and drop the model's record of this symbol
        @(posedge clk);
        #1;
        seq_srst = 1'b1;
        repeat (2) @(posedge clk);
        #1;
        seq_srst = 1'b0;
        peak_check = 1'b0;
        dropped = 1;
      end
      send_sample(sig);
      if (dropped == 1 && record_queue.size() > 0) begin
        void'(record_queue.pop_back());
        dropped = 2;
        peak_check = 1'b1;
      end
    end
    if (dropped != 2) fail("no record was dropped by the soft reset");
  endtask

  // Hardware reset in mid-traffic, then a sample in the first cycle ratio_end it
  task automatic test_reset();
    fe_config_t c = default_cfg();
    real sig[4];
    c.dc_shift = 3;
    c.nco_inc  = 32'h1000_0000;
    set_cfg_now(c);
    for (int n = 0; n < 900; n++) begin
      noise(sig, 50.0);
      send_sample(sig);
    end
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    hardware_reset_state();
    rst_n = 1'b1;
    set_cfg_now(c);
    for (int n = 0; n < SLOT; n++) begin
      noise(sig, 50.0);
      send_sample(sig);
      gap_min = 8;
      gap_max = 12;
    end
  endtask

  task automatic hardware_reset_state();
    void'(snp_model_fe_reset());
    word_history.delete();
    buf_queue.delete();
    pss_queue.delete();
    record_queue.delete();
    symbol_first.delete();
    symbol_last.delete();
    peak_open = 1'b0;
    last_adc_gain = 0;
    phase_known = 1'b0;
    slot_sym = 0;
    sym_left = 0;
    sample_index = 0;
    gap_min = 1;
    gap_max = 1;
  endtask

  // NCO phase across samples not taken: drains of one and two samples, a
  // sleep over two boundaries whose increments commit while it lasts, a soft
  // reset inside it and a drain just ahead of a boundary
  function automatic bit untaken_in_phase_test(int n);
    if (n == 600 || n == 601 || n == 2500) return 1'b1;
    if (n >= 14000 && n < 23500) return 1'b1;
    if (n == SLOT * 4 - 2 || n == SLOT * 4 - 1) return 1'b1;
    return 1'b0;
  endfunction

  task automatic test_skip_phase();
    fe_config_t c = default_cfg();
    real sig[4] = '{1500.0, 0.0, 0.0, 1500.0};
    c.agc_latency = 9;
    c.nco_inc = 32'sh0290_0000;
    set_cfg_now(c);
    peak_check = 1'b0;
    for (int n = 0; n < 5 * SLOT; n++) begin
      if (n == 100) begin
        c.nco_inc = -32'sh06f0_0123;
        set_cfg_pending(c);
      end
      if (n == 10000) begin
        c.nco_inc = 32'sh1234_5678;
        set_cfg_pending(c);
      end
      if (n == 16000) begin
        c.nco_inc = 32'sh0000_7001;
        set_cfg_pending(c);
      end
      if (n == 20000) begin
        @(posedge clk);
        #1;
        seq_srst = 1'b1;
        repeat (2) @(posedge clk);
        #1;
        seq_srst = 1'b0;
        $display("tb_fe: soft reset with %0d samples not taken so far in the run", skip_count);
      end
      if (n == 24000) begin
        c.nco_inc = -32'sh0000_0101;
        set_cfg_pending(c);
      end
      sample_taken = !untaken_in_phase_test(n);
      if (n % SLOT == 0)
        $display("tb_fe: skip phase slot %0d, %0d samples not taken", n / SLOT, untaken_total);
      send_sample(sig);
    end
    sample_taken = 1'b1;
    $display("tb_fe: %0d samples not taken, %0d phase checks", untaken_total, phase_checks);
    if (untaken_total != 9505)
      fail($sformatf("%0d samples not taken, expected 9505", untaken_total));
  endtask

  // Gain changes across samples not taken, at latency 20: a landing sample
  // not taken, a drive sample not taken, a landing inside a sleep over a
  // boundary, and a drain between the drive and the landing
  function automatic bit untaken_in_agc_test(int n);
    if (n >= 1090 && n <= 1110) return 1'b1;
    if (n >= 2715 && n <= 2730) return 1'b1;
    if (n >= 4930 && n <= 9000) return 1'b1;
    if (n == 2 * SLOT + 2730 || n == 2 * SLOT + 2731) return 1'b1;
    return 1'b0;
  endfunction

  task automatic check_word_change(longint index, int gain);
    if (!word_history.exists(index) || !word_history.exists(index - 1)) begin
      fail($sformatf("no gain word seen around sample %0d", index));
    end else if (word_history[index] != gain || word_history[index-1] == gain) begin
      fail($sformatf(
           "gain word %0d then %0d at the strobes of samples %0d and %0d, expected a change to %0d",
           word_history[index-1],
           word_history[index],
           index - 1,
           index,
           gain
           ));
    end
  endtask

  task automatic test_skip_agc();
    fe_config_t c = default_cfg();
    real sig[4];
    c.agc_latency = 20;
    set_cfg_now(c);
    peak_check = 1'b0;
    model_records = 1'b0;
    model_gain_check = 1'b0;
    for (int n = 0; n < 4 * SLOT; n++) begin
      if (n == 100 || n == 2000 || n == 4000 || n == 2 * SLOT + 2000) begin
        c.agc_manual = n == 100 ? 10 : (n == 2000 ? 4 : (n == 4000 ? 16 : 20));
        set_cfg_now(c);
      end
      sample_taken = !untaken_in_agc_test(n);
      if (n % SLOT == 0)
        $display("tb_fe: skip agc slot %0d, %0d gain changes", n / SLOT, gain_changes);
      noise(sig, 20.0);
      send_sample(sig);
    end
    sample_taken = 1'b1;

    // Drive samples, from the symbol starts and the latency
    check_word_change(1080, 10);
    check_word_change(3272, 4);
    check_word_change(4920, 16);
    check_word_change(2 * SLOT + 2724, 20);
    if (gain_changes != 4) fail($sformatf("%0d gain changes landed, expected 4", gain_changes));
    $display("tb_fe: %0d gain changes landed on symbol starts, %0d samples not taken",
             gain_changes, untaken_total);
  endtask

  // Symbol 13 cut short by an early boundary, as a TIMING step of -1 to -547
  // samples makes it. Its peaks run on over 548 samples into the next slot,
  // beside those of symbol 0. A soft reset and a sample not taken fall inside
  // two of these tails, and manual gain changes decided at the end of
  // symbol 12 wait in the cut symbols for symbol 0 of the next slot.
  task automatic test_short_last();
    fe_config_t c = default_cfg();
    int lengths[7] = '{1, 2, 3, 300, 547, 40, 200};
    real sig[4];
    longint slot_first;
    int dropped = 0;
    c.nco_inc = 32'h0310_0000;
    c.agc_latency = 9;
    c.agc_manual = 8;
    set_cfg_now(c);
    peak_check = 1'b0;
    for (int slot = 0; slot < 8; slot++) begin
      last_len = slot < 7 ? lengths[slot] : 0;
      $display("tb_fe: slot %0d, symbol 13 of %0d samples, %0d records so far", slot,
               last_len > 0 ? last_len : 548, record_seen);
      slot_first = sample_index;
      while (sample_index == slot_first || sym_left != 0 || slot_sym != 0) begin
        longint offset = sample_index - slot_first;

        // Toggle the manual gain inside symbol 12
        if (offset == 6700) begin
          c.agc_manual = c.agc_manual == 8 ? 14 : 8;
          set_cfg_now(c);
        end

        // Reset inside the tail of slot 5, whose two records the model still gives
        if (slot == 6 && offset == 100) begin
          @(posedge clk);
          #1;
          seq_srst = 1'b1;
          repeat (2) @(posedge clk);
          #1;
          seq_srst = 1'b0;
          dropped = 1;
        end
        sample_taken = !(slot == 7 && offset == 100);
        noise(sig, 60.0 + 40.0 * (offset % 7));
        send_sample(sig);
        if (dropped > 0 && dropped < 3 && record_queue.size() > 0) begin
          void'(record_queue.pop_back());
          dropped++;
        end
      end
    end
    sample_taken = 1'b1;
    for (int n = 0; n < 600; n++) begin
      noise(sig, 60.0);
      send_sample(sig);
    end
    if (dropped != 3) fail("the soft reset dropped fewer than two records");
  endtask

  // Gain changes decided on symbol 12 ahead of an early boundary, with the
  // loop and with manual gain. Each case has a slot at a low level and then a
  // slot whose level rises by 12 dB from symbol 12 on and whose symbol 13 is
  // cut to the case length. A change must skip the start after a cut symbol
  // and land on symbol 1 of the next slot. Symbols 13 of 548 and 1,023
  // samples are the controls, whose changes land on the boundary.
  task automatic test_agc_cut();
    fe_config_t c = default_cfg();
    int lengths[10] = '{495, 116, 508, 98, 547, 33, 1, 300, 1023, 548};
    int latencies[10] = '{5, 29, 17, 0, 29, 29, 5, 12, 20, 20};
    bit manual[10] = '{0, 0, 0, 0, 0, 0, 1, 1, 0, 1};
    longint rise_index[10];
    longint expect_index[10];
    real sig[4];
    real sigma;
    longint slot_first;
    int checked = 0;
    string mode;
    c.agc_enable = 1;
    c.agc_target = 36;
    c.agc_hyst = 2;
    c.agc_min = 0;
    c.agc_max = 24;
    c.agc_latency = latencies[0];
    set_cfg_now(c);
    peak_check = 1'b0;

    for (int k = 0; k <= 10; k++) begin
      // Run the low slot, where the previous case lands
      last_len = 0;
      slot_first = sample_index;
      if (k > 0) expect_index[k-1] = slot_first + (lengths[k-1] < SPAN_SHORT ? 552 : 0);
      while (sample_index == slot_first || sym_left != 0 || slot_sym != 0) begin
        if (k < 10 && sample_index - slot_first == 2900) begin
          c.agc_enable  = !manual[k];
          c.agc_manual  = 16;
          c.agc_latency = latencies[k];
          set_cfg_now(c);
        end
        noise(sig, 12.0);
        send_sample(sig);
      end
      if (k == 10) break;

      // Run the slot with the rise and the cut symbol 13
      mode = manual[k] ? "manual gain" : "the loop";
      $display("tb_fe: case %0d, symbol 13 of %0d samples, latency %0d, %0s", k, lengths[k],
               latencies[k], mode);
      last_len = lengths[k];
      slot_first = sample_index;
      rise_index[k] = slot_first + 6584;
      while (sample_index == slot_first || sym_left != 0 || slot_sym != 0) begin
        if (manual[k] && sample_index - slot_first == 6700) begin
          c.agc_manual = 6;
          set_cfg_now(c);
        end
        sigma = sample_index < rise_index[k] ? 12.0 : 48.0;
        noise(sig, sigma);
        send_sample(sig);
      end
    end
    last_len = 0;

    // Find the first landing after each rise
    for (int k = 0; k < 10; k++) begin
      longint seen = -1;
      foreach (landings[n]) begin
        if (seen < 0 && landings[n] > rise_index[k]) seen = landings[n];
      end
      if (seen != expect_index[k]) begin
        fail($sformatf(
             "case %0d: the change decided on symbol 12 landed at sample %0d, expected %0d",
             k,
             seen,
             expect_index[k]
             ));
      end else begin
        checked++;
      end
    end
    $display("tb_fe: %0d of 10 changes landed on the expected start", checked);
  endtask

  // Manual gain changes decided on symbol 0 at latency 20, so that each is
  // driven at slot offset 1079 and lands on symbol 2 at 1100. The gain hold
  // covers nothing, exactly the drive sample, the samples just before it, a
  // stretch over five drive points, and the flight after the drive.
  task automatic test_gain_hold();
    fe_config_t c = default_cfg();
    longint hold_first[5] = '{-1, 1079, 1000, 1079, 1080};
    longint hold_last[5] = '{-1, 1080, 1079, 3000, 1101};
    longint expect_offset[5] = '{1100, 1648, 1100, 3292, 1100};
    longint slot_first[5];
    real sig[4];
    int checked = 0;
    c.agc_latency = 20;
    c.agc_manual = 8;
    set_cfg_now(c);
    for (int n = 0; n < SLOT; n++) begin
      noise(sig, 20.0);
      send_sample(sig);
    end

    for (int k = 0; k < 5; k++) begin
      $display("tb_fe: hold case %0d, hold from offset %0d to %0d", k, hold_first[k],
               hold_last[k]);
      slot_first[k] = sample_index;
      if (hold_first[k] >= 0) begin
        hold_from.push_back(sample_index + hold_first[k]);
        hold_to.push_back(sample_index + hold_last[k]);
      end
      for (int n = 0; n < SLOT; n++) begin
        if (n == 100) begin
          c.agc_manual = c.agc_manual == 8 ? 14 : 8;
          set_cfg_now(c);
        end
        noise(sig, 20.0);
        send_sample(sig);
      end
    end

    // Find the landing of each case
    for (int k = 0; k < 5; k++) begin
      longint seen = -1;
      foreach (landings[n]) begin
        if (seen < 0 && landings[n] > slot_first[k]) seen = landings[n];
      end
      if (seen != slot_first[k] + expect_offset[k]) begin
        fail($sformatf(
             "hold case %0d: the change landed at slot offset %0d, expected %0d",
             k,
             seen - slot_first[k],
             expect_offset[k]
             ));
      end else begin
        checked++;
      end
    end
    $display("tb_fe: %0d of 5 changes landed on the expected start", checked);
  endtask

  // Run the selected test
  initial begin
    fe_config_t c = default_cfg();
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    $display("tb_fe: test %s, seed %0d", test_name, seed);
    hardware_reset();
    set_cfg_now(c);
    repeat (2) @(posedge clk);
    case (test_name)
      "random": test_random();
      "nco": test_nco();
      "nco_updates": test_nco_updates();
      "agc_latency1": test_agc(1, 3);
      "agc_latency37": test_agc(37, 3);
      "agc_latency255": test_agc(255, 3);
      "agc_latency0": test_agc(0, 3);
      "manual": test_manual();
      "iq": test_iq();
      "dc": test_dc();
      "dc_gain_step": test_dc_gain_step();
      "dc_acquire": test_dc_acquire();
      "srst": test_srst();
      "reset": test_reset();
      "skip_phase": test_skip_phase();
      "skip_agc": test_skip_agc();
      "short_last": test_short_last();
      "agc_cut": test_agc_cut();
      "gain_hold": test_gain_hold();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_drain();
    if (buf_queue.size() != 0) fail($sformatf("%0d buffer words never written", buf_queue.size()));
    if (pss_queue.size() != 0) fail($sformatf("%0d tap words never sent", pss_queue.size()));
    if (record_queue.size() != 0)
      fail($sformatf("%0d symbol records never sent", record_queue.size()));
    if (bench_queue.size() != 0)
      fail($sformatf("%0d symbol records never sent", bench_queue.size()));
    $display("tb_fe: %0d samples, %0d records, %0d shift checks, %0d gain changes, %0d errors",
             buf_seen, record_seen, shift_checks, gain_changes, errors);
    if (errors == 0 && buf_seen > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

// snp_trk unit testbench

`timescale 1ns / 1ps

module tb_trk;

  `include "snp_model_dpi.svh"

  import tb_slot_pkg::*;

  localparam int CYCLES_PER_SAMPLE = 10;
  localparam real TWO_PI = 6.283185307179586;
  localparam real TURN = 4294967296.0;
  localparam real SAMPLE_RATE = 7.68e6;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         seq_srst = 1'b0;
  logic         seq_smp_boundary = 1'b0;
  logic         seq_smp_restart = 1'b0;
  logic [ 13:0] seq_slot_count = '0;
  logic [ 63:0] seq_count = '0;
  logic [ 15:0] seq_timing_d = '0;
  logic         seq_ram_sleep_trk = 1'b0;
  logic         fft_cp_valid = 1'b0;
  logic         fft_cp_bank = 1'b0;
  logic [  3:0] fft_cp_sym = '0;
  logic [ 39:0] fft_cp_re = '0;
  logic [ 39:0] fft_cp_im = '0;
  logic         fft_out_valid = 1'b0;
  logic [  8:0] fft_out_bin = '0;
  logic         fft_out_ant = 1'b0;
  logic [ 15:0] fft_out_re = '0;
  logic [ 15:0] fft_out_im = '0;
  logic [  5:0] fft_out_exp = 6'd5;
  logic         fft_out_inverse = 1'b0;
  logic         fft_out_last = 1'b0;
  logic         chest_trk_valid = 1'b0;
  logic         chest_trk_bank = 1'b0;
  logic [  3:0] chest_trk_sym = '0;
  logic [  5:0] chest_trk_exp = '0;
  logic [ 31:0] chest_trk_freq_re = '0;
  logic [ 31:0] chest_trk_freq_im = '0;
  logic [  3:0] chest_trk_freq_delta = '0;
  logic [ 31:0] chest_trk_time_re = '0;
  logic [ 31:0] chest_trk_time_im = '0;
  logic         chest_trk_time_valid = 1'b0;
  logic [  3:0] chest_trk_time_dist = '0;
  logic [ 23:0] chest_trk_noise = '0;
  logic [ 21:0] grid_trk_ramp = '0;
  logic         cfg_trk_freq = 1'b0;
  logic         cfg_trk_sco = 1'b0;
  logic         cfg_trk_timing = 1'b0;
  logic         cfg_trk_ds_class = 1'b0;
  logic         cfg_trk_record = 1'b0;
  logic         cfg_trk_clear = 1'b0;
  logic [ 23:0] cfg_trk_gains = '0;
  logic         trk_meas_valid;
  logic [ 13:0] trk_meas_slot;
  logic         trk_meas_freq;
  logic         trk_meas_sco;
  logic         trk_meas_timing;
  logic [ 31:0] trk_freq;
  logic [ 31:0] trk_sco;
  logic [  7:0] trk_timing_step;
  logic [  1:0] trk_ds_class;
  logic         trk_rec_valid;
  logic [127:0] trk_rec_data;
  logic         trk_close_due;
  logic         trk_idle;
  logic         srst_q = 1'b0;
  logic         gating = 1'b0;
  logic         unit_gate;
  logic         unit_clk;

  // 76.8 MHz
  always #6.510 clk = ~clk;

  // Gate the unit clock as snp_seq and snp_top do. Gating is off in reset and
  // in the cycle after it, as GATE_CFG is after a hardware reset.
  always @(posedge clk) begin
    srst_q <= seq_srst;
    gating <= rst_n;
  end

  assign unit_gate = !gating || seq_srst || srst_q || !trk_idle || seq_smp_boundary || fft_cp_valid ||
      fft_out_valid && fft_out_inverse || chest_trk_valid || cfg_trk_clear || trk_close_due;

  snp_clk_gate u_unit_gate (
      .clk    (clk),
      .en     (unit_gate),
      .test_en(1'b0),
      .gclk   (unit_clk)
  );

  snp_trk u_dut (
      .clk                 (unit_clk),
      .rst_n               (rst_n),
      .test_en             (1'b0),
      .seq_srst            (seq_srst),
      .seq_smp_boundary    (seq_smp_boundary),
      .seq_smp_restart     (seq_smp_restart),
      .seq_slot_count      (seq_slot_count),
      .seq_count           (seq_count),
      .seq_timing_d        (seq_timing_d),
      .seq_ram_sleep_trk   (seq_ram_sleep_trk),
      .fft_cp_valid        (fft_cp_valid),
      .fft_cp_bank         (fft_cp_bank),
      .fft_cp_sym          (fft_cp_sym),
      .fft_cp_re           (fft_cp_re),
      .fft_cp_im           (fft_cp_im),
      .fft_out_valid       (fft_out_valid),
      .fft_out_bin         (fft_out_bin),
      .fft_out_ant         (fft_out_ant),
      .fft_out_re          (fft_out_re),
      .fft_out_im          (fft_out_im),
      .fft_out_exp         (fft_out_exp),
      .fft_out_inverse     (fft_out_inverse),
      .fft_out_last        (fft_out_last),
      .chest_trk_valid     (chest_trk_valid),
      .chest_trk_bank      (chest_trk_bank),
      .chest_trk_sym       (chest_trk_sym),
      .chest_trk_exp       (chest_trk_exp),
      .chest_trk_freq_re   (chest_trk_freq_re),
      .chest_trk_freq_im   (chest_trk_freq_im),
      .chest_trk_freq_delta(chest_trk_freq_delta),
      .chest_trk_time_re   (chest_trk_time_re),
      .chest_trk_time_im   (chest_trk_time_im),
      .chest_trk_time_valid(chest_trk_time_valid),
      .chest_trk_time_dist (chest_trk_time_dist),
      .chest_trk_noise     (chest_trk_noise),
      .grid_trk_ramp       (grid_trk_ramp),
      .cfg_trk_freq        (cfg_trk_freq),
      .cfg_trk_sco         (cfg_trk_sco),
      .cfg_trk_timing      (cfg_trk_timing),
      .cfg_trk_ds_class    (cfg_trk_ds_class),
      .cfg_trk_record      (cfg_trk_record),
      .cfg_trk_clear       (cfg_trk_clear),
      .cfg_trk_gains       (cfg_trk_gains),
      .trk_meas_valid      (trk_meas_valid),
      .trk_meas_slot       (trk_meas_slot),
      .trk_meas_freq       (trk_meas_freq),
      .trk_meas_sco        (trk_meas_sco),
      .trk_meas_timing     (trk_meas_timing),
      .trk_freq            (trk_freq),
      .trk_sco             (trk_sco),
      .trk_timing_step     (trk_timing_step),
      .trk_ds_class        (trk_ds_class),
      .trk_rec_valid       (trk_rec_valid),
      .trk_rec_data        (trk_rec_data),
      .trk_close_due       (trk_close_due),
      .trk_idle            (trk_idle)
  );

  // Test settings
  string  test = "freq_lock";
  int     seed = 1;
  int     slots = 30;
  int     settle = 10;
  int     quiet_first = -1;
  int     quiet_last = -1;
  bit     verbose = 1'b0;
  bit     bitexact = 1'b0;
  int     compared = 0;

  // Channel
  real    cfo_true = 0.0;
  real    cfo_step = 0.0;
  int     cfo_step_slot = -1;
  real    tau_start = 0.0;
  real    drift = 0.0;
  real    noise = 0.001;
  int     tap_delay             [$];
  real    tap_amp               [$];
  bit     alias_copy = 1'b0;
  int     comb_delta = 2;
  int     dmrs_sym              [$];
  int     skip_first = -1;
  int     skip_last = -1;
  int     skip_from             [$];
  int     skip_to               [$];
  int     pause_after           [int];
  bit     sco_expect            [int];
  bit     fast_skip = 1'b0;
  int     progress_every = 5;
  bit     skip_dmrs_only = 1'b0;
  int     srst_slot = -1;
  int     hwreset_slot = -1;
  bit     poke_cp = 1'b0;
  int     clear_slot = -1;
  real    freq_tol_hz = 5.0;
  real    sco_tol_ppm = 0.5;
  int     timing_tol = 1;
  bit     ramp_mode = 1'b0;
  real    ramp_tol = 0.0;

  // Sequencer model
  longint sample = 0;
  int     phase = 0;
  int     slot = 0;
  longint next_boundary = 2000;
  longint nominal_next = 2000;
  bit     restart_next = 1'b1;
  longint slot_start = 0;
  longint d_active = 0;
  longint d_active_placing = 0;
  longint f_active = 0;
  longint sco_active = 0;
  longint sco_acc = 0;
  longint slot_acc = 0;
  bit     started = 1'b0;

  // Reports and the expected state of each slot
  bit     rep_seen              [int];
  bit     rep_freq              [int];
  bit     rep_sco               [int];
  bit     rep_timing            [int];
  longint rep_f                 [int];
  longint rep_s                 [int];
  int     rep_step              [int];
  int     rep_class             [int];
  int     rep_terr              [int];
  int     rep_spread            [int];
  bit     slot_has_input        [int];
  bit     exp_freq              [int];
  bit     exp_timing            [int];
  real    slot_f_res            [int];
  real    slot_tau_rel          [int];
  int     reports = 0;
  int     records = 0;

  // Scheduled measurement inputs
  typedef struct {
    longint at;
    int     sym;
    bit     bank;
    longint re;
    longint im;
  } cp_event_t;

  typedef struct {
    longint at;
    int     sym;
    bit     bank;
    longint freq_re;
    longint freq_im;
    bit     time_valid;
    int     distance;
    longint time_re;
    longint time_im;
    int     ramp;
  } chest_event_t;

  typedef struct {
    longint at;
    int     slot;
    real    tau;
  } inverse_event_t;

  cp_event_t      cp_queue        [  $];
  chest_event_t   chest_queue     [  $];
  inverse_event_t inverse_queue   [  $];

  int             stream_pos = -1;
  int             stream_re0      [512];
  int             stream_im0      [512];
  int             stream_re1      [512];
  int             stream_im1      [512];

  `include "tb_watchdog.svh"

  function automatic real gauss();
    real u1;
    real u2;
    u1 = ($urandom % 1000000 + 1) / 1000001.0;
    u2 = ($urandom % 1000000) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  // Round half away from zero, in 64 bits
  function automatic longint round_real(real value);
    return longint'(value);
  endfunction

  function automatic int clamp16(real value);
    if (value > 32767.0) return 32767;
    if (value < -32768.0) return -32768;
    return int'(round_real(value));
  endfunction

  // Build the inverse output of a profile whose first path sits at delay tau
  task automatic build_profile(real tau);
    int base = int'(round_real(tau));
    for (int n = 0; n < 512; n++) begin
      stream_re0[n] = 0;
      stream_im0[n] = 0;
      stream_re1[n] = 0;
      stream_im1[n] = 0;
    end
    for (int t = 0; t < tap_delay.size(); t++) begin
      int  position = (base + tap_delay[t]) & 511;
      real angle = (noise > 0.0) ? TWO_PI * ($urandom % 1000) / 1000.0 : 0.0;
      real turn = (noise > 0.0) ? 1.0 : 0.0;
      stream_re0[position] = clamp16(tap_amp[t] * $cos(angle));
      stream_im0[position] = clamp16(tap_amp[t] * $sin(angle));
      stream_re1[position] = clamp16(tap_amp[t] * $cos(angle + turn));
      stream_im1[position] = clamp16(tap_amp[t] * $sin(angle + turn));
      if (alias_copy) begin
        stream_re0[position^256] = stream_re0[position];
        stream_im0[position^256] = -stream_im0[position];
        stream_re1[position^256] = stream_re1[position];
        stream_im1[position^256] = -stream_im1[position];
      end

      // Copies of an LS comb, one profile period apart
      for (int k = 1; k < comb_delta && comb_delta > 2; k++) begin
        int copy = (position + int'(round_real(512.0 * k / comb_delta))) & 511;
        stream_re0[copy] = stream_re0[position];
        stream_im0[copy] = stream_im0[position];
        stream_re1[copy] = stream_re1[position];
        stream_im1[copy] = stream_im1[position];
      end
    end
    if (noise > 0.0) begin
      for (int n = 0; n < 512; n++) begin
        stream_re0[n] = clamp16(stream_re0[n] + 2.0 * gauss());
        stream_im0[n] = clamp16(stream_im0[n] + 2.0 * gauss());
        stream_re1[n] = clamp16(stream_re1[n] + 2.0 * gauss());
        stream_im1[n] = clamp16(stream_im1[n] + 2.0 * gauss());
      end
    end
  endtask

  // Slots without input
  function automatic bit slot_skipped(int m);
    if (m >= skip_first && m <= skip_last) return 1'b1;
    foreach (skip_from[i]) if (m >= skip_from[i] && m <= skip_to[i]) return 1'b1;
    return 1'b0;
  endfunction

  // Jump the sample count to just before the next boundary once nothing more
  // can arrive in the slot, so that long runs without input cost few cycles
  function automatic bit fast_forward();
    if (!fast_skip || sample + 2 >= next_boundary) return 1'b0;
    if (cp_queue.size() > 0 || chest_queue.size() > 0 || inverse_queue.size() > 0) return 1'b0;
    if (stream_pos >= 0 || !trk_idle) return 1'b0;
    return slot_skipped(slot - 1) && slot_skipped(slot - 2) || sample + 1 - slot_start > 9000;
  endfunction

  // Measurements of slot m, from its residual offset and delay
  task automatic schedule_slot(int m, longint boundary);
    real f_res = (cfo_true - f_active) / TURN;
    real tau_rel = tau_start + drift * boundary - d_active_placing;
    real cp_amp = 4.0e9;
    real chest_amp = 2.0e8;
    real angle;
    int  previous = -1;
    bit  first_dmrs = 1'b1;
    bit  skipped = slot_skipped(m);
    slot_f_res[m] = f_res * SAMPLE_RATE;
    slot_tau_rel[m] = tau_rel;
    slot_has_input[m] = !skipped || skip_dmrs_only;
    exp_freq[m] = cfg_trk_freq && (!skipped || skip_dmrs_only);
    exp_timing[m] = (cfg_trk_timing || cfg_trk_ds_class) && tap_delay.size() > 0 &&
        dmrs_sym.size() > 0 && !skipped;
    if (!skipped || skip_dmrs_only) begin
      for (int l = 0; l < 14; l++) begin
        cp_event_t event_cp;
        angle = -TWO_PI * 512.0 * f_res;
        event_cp.at = boundary + useful_start(l) + 512 + 180;
        event_cp.sym = l;
        event_cp.bank = m[0];
        event_cp.re = round_real(cp_amp * ($cos(angle) + noise * gauss()));
        event_cp.im = round_real(cp_amp * ($sin(angle) + noise * gauss()));
        cp_queue.push_back(event_cp);
      end
    end
    if (!skipped) begin
      foreach (dmrs_sym[i]) begin
        chest_event_t event_chest;
        int           l = dmrs_sym[i];
        angle = -TWO_PI * real'(comb_delta) * tau_rel / 512.0;
        event_chest.at = boundary + useful_start(l) + 512 + 400;
        event_chest.sym = l;
        event_chest.bank = m[0];
        event_chest.freq_re = round_real(chest_amp * ($cos(angle) + noise * gauss()));
        event_chest.freq_im = round_real(chest_amp * ($sin(angle) + noise * gauss()));
        event_chest.time_valid = previous >= 0;
        event_chest.distance = previous >= 0 ? l - previous : 0;
        angle = previous >= 0 ? TWO_PI * f_res * (useful_start(l) - useful_start(previous)) : 0.0;
        event_chest.time_re = round_real(chest_amp * ($cos(angle) + noise * gauss()));
        event_chest.time_im = round_real(chest_amp * ($sin(angle) + noise * gauss()));
        event_chest.ramp = 0;

        // The grid's ramp at the symbol, and the residual delay it leaves
        if (ramp_mode) begin
          real tau_sym;
          longint ramp_wide = slot_acc + sco_active * useful_start(l);
          event_chest.ramp = int'(round_real(ramp_wide / 65536.0));
          if (event_chest.ramp > 2097151) event_chest.ramp = 2097151;
          if (event_chest.ramp < -2097152) event_chest.ramp = -2097152;
          tau_sym = tau_start + drift * (boundary + useful_start(l)) - d_active_placing -
              event_chest.ramp / 65536.0;
          angle = -TWO_PI * real'(comb_delta) * tau_sym / 512.0;
          event_chest.freq_re = round_real(chest_amp * ($cos(angle) + noise * gauss()));
          event_chest.freq_im = round_real(chest_amp * ($sin(angle) + noise * gauss()));
          if (first_dmrs) slot_tau_rel[m] = tau_sym;
        end
        chest_queue.push_back(event_chest);
        if (first_dmrs && tap_delay.size() > 0) begin
          inverse_event_t event_inverse;
          event_inverse.at   = event_chest.at + 100;
          event_inverse.slot = m;
          event_inverse.tau  = ramp_mode ? slot_tau_rel[m] : tau_rel;
          inverse_queue.push_back(event_inverse);
        end
        first_dmrs = 1'b0;
        previous   = l;
      end
    end
  endtask

  // Sample counter, boundaries and the loop outputs applied two slots later
  always @(posedge clk) begin
    seq_smp_boundary <= 1'b0;
    seq_smp_restart <= 1'b0;
    seq_srst <= 1'b0;
    cfg_trk_clear <= 1'b0;
    if (started) begin
      phase <= (phase == CYCLES_PER_SAMPLE - 1) ? 0 : phase + 1;
      if (phase == 0) begin
        sample <= sample + 1;
        seq_count <= 64'(sample + 1);
        if (sample + 1 == next_boundary) begin
          seq_smp_boundary <= 1'b1;
          seq_smp_restart  <= restart_next;
          seq_slot_count   <= 14'(slot);
          slot_start = sample + 1;
          d_active_placing = d_active;
          if (slot == cfo_step_slot) cfo_true = cfo_true + cfo_step;

          // Commit the report of the slot two back, then the drift
          if (rep_seen.exists(slot - 2)) begin
            if (rep_freq[slot-2]) f_active = rep_f[slot-2];
            if (rep_sco[slot-2]) sco_active = rep_s[slot-2];
            if (rep_timing[slot-2]) d_active += rep_step[slot-2];
          end
          // With the grid ramp the moves of a boundary place the next slot, as in snp_seq
          if (ramp_mode) begin
            slot_acc = sco_acc;
            while (sco_acc >= 64'sd4294967296) begin
              sco_acc -= 64'sd4294967296;
              d_active += 1;
            end
            while (sco_acc < 0) begin
              sco_acc += 64'sd4294967296;
              d_active -= 1;
            end
            sco_acc += sco_active * SLOT_SAMPLES;
          end else begin
            sco_acc += sco_active * SLOT_SAMPLES;
            while (sco_acc >= 64'sd4294967296) begin
              sco_acc -= 64'sd4294967296;
              d_active += 1;
            end
            while (sco_acc < 0) begin
              sco_acc += 64'sd4294967296;
              d_active -= 1;
            end
          end

          schedule_slot(slot, sample + 1);
          if (slot == srst_slot) begin
            fork
              begin
                repeat (2000 * CYCLES_PER_SAMPLE) @(posedge clk);
                seq_srst <= 1'b1;
                @(posedge clk);
                seq_srst <= 1'b1;
                @(posedge clk);
                poke_cp = 1'b1;
              end
            join_none
          end
          if (slot == hwreset_slot) begin
            fork
              begin
                repeat (3000 * CYCLES_PER_SAMPLE) @(posedge clk);
                rst_n <= 1'b0;
                repeat (20) @(posedge clk);
                rst_n <= 1'b1;
                poke_cp = 1'b1;
                @(posedge clk);
                if (trk_freq != 0 || trk_sco != 0 || !trk_idle || trk_meas_valid)
                  fail("outputs not at their reset values after the reset");
              end
            join_none
          end
          if (slot == clear_slot) begin
            cfg_trk_clear <= 1'b1;
            f_active = 0;
            sco_active = 0;
            sco_acc = 0;
            fork
              begin
                repeat (5) @(posedge clk);
                if (trk_freq != 0 || trk_sco != 0) fail("CLEAR left the loop outputs nonzero");
              end
            join_none
          end
          slot <= slot + 1;
          nominal_next += SLOT_SAMPLES;

          // Clear CTRL.ENABLE for whole nominal slots, none for a short clear,
          // so the boundaries stop, the slot count goes on from the last one
          // and the next boundary carries the restart mark
          restart_next = pause_after.exists(slot);
          if (restart_next) nominal_next += pause_after[slot] * SLOT_SAMPLES;
          next_boundary <= nominal_next + d_active;
        end else if (fast_forward()) begin
          sample <= next_boundary - 1;
          seq_count <= 64'(next_boundary - 1);
        end
      end
    end
  end

  // The active D changes in the cycle after the boundary
  always @(posedge clk) begin
    if (seq_smp_boundary) seq_timing_d <= 16'(d_active);
  end

  // Drive scheduled inputs
  always @(posedge clk) begin
    fft_cp_valid <= 1'b0;
    chest_trk_valid <= 1'b0;
    fft_out_valid <= 1'b0;
    fft_out_inverse <= 1'b0;
    fft_out_last <= 1'b0;
    // An input in the first cycle after a reset ends
    if (poke_cp) begin
      poke_cp = 1'b0;
      fft_cp_valid <= 1'b1;
      fft_cp_bank <= slot[0];
      fft_cp_sym <= 4'd0;
      fft_cp_re <= 40'd1000;
      fft_cp_im <= 40'd0;
    end else if (phase == 3 && cp_queue.size() > 0 && cp_queue[0].at <= sample) begin
      cp_event_t event_cp;
      event_cp = cp_queue.pop_front();
      fft_cp_valid <= 1'b1;
      fft_cp_bank <= event_cp.bank;
      fft_cp_sym <= 4'(event_cp.sym);
      fft_cp_re <= 40'(event_cp.re);
      fft_cp_im <= 40'(event_cp.im);
    end
    if (phase == 5 && chest_queue.size() > 0 && chest_queue[0].at <= sample) begin
      chest_event_t event_chest;
      event_chest = chest_queue.pop_front();
      chest_trk_valid <= 1'b1;
      chest_trk_bank <= event_chest.bank;
      chest_trk_sym <= 4'(event_chest.sym);
      chest_trk_freq_re <= 32'(event_chest.freq_re);
      chest_trk_freq_im <= 32'(event_chest.freq_im);
      chest_trk_freq_delta <= 4'(comb_delta);
      chest_trk_time_valid <= event_chest.time_valid;
      chest_trk_time_dist <= 4'(event_chest.distance);
      chest_trk_time_re <= 32'(event_chest.time_re);
      chest_trk_time_im <= 32'(event_chest.time_im);
      grid_trk_ramp <= 22'(event_chest.ramp);
    end
    if (stream_pos < 0 && inverse_queue.size() > 0 && inverse_queue[0].at <= sample) begin
      inverse_event_t event_inverse;
      event_inverse = inverse_queue.pop_front();
      build_profile(event_inverse.tau);
      stream_pos = 0;
    end
    if (stream_pos >= 0) begin
      int bin;
      bin = bit_reverse9(stream_pos >> 1);
      fft_out_valid <= 1'b1;
      fft_out_inverse <= 1'b1;
      fft_out_bin <= 9'(bin);
      fft_out_ant <= stream_pos[0];
      fft_out_re <= 16'(stream_pos[0] ? stream_re1[bin] : stream_re0[bin]);
      fft_out_im <= 16'(stream_pos[0] ? stream_im1[bin] : stream_im0[bin]);
      fft_out_last <= (stream_pos == 1023);
      stream_pos = (stream_pos == 1023) ? -1 : stream_pos + 1;
    end
  end

  // Collect reports and records
  always @(posedge clk) begin
    if (rst_n && trk_meas_valid) begin
      int m;
      m = (slot - 1) - ((slot - 1 - int'(trk_meas_slot)) & 16383);
      if (verbose)
        $display(
            "[%0d] tb_trk: report slot %0d freq %0d sco %0d timing %0d F %0d S %0d step %0d class %0d",
            cycle,
            m,
            trk_meas_freq,
            trk_meas_sco,
            trk_meas_timing,
            $signed(
                trk_freq
            ),
            $signed(
                trk_sco
            ),
            $signed(
                trk_timing_step
            ),
            trk_ds_class
        );
      reports++;
      rep_seen[m] = 1'b1;
      rep_freq[m] = trk_meas_freq;
      rep_sco[m] = trk_meas_sco;
      rep_timing[m] = trk_meas_timing;
      rep_f[m] = longint'($signed(trk_freq));
      rep_s[m] = longint'($signed(trk_sco));
      rep_step[m] = int'($signed(trk_timing_step));
      rep_class[m] = int'(trk_ds_class);
      if (trk_rec_valid) begin
        records++;
        rep_terr[m]   = int'($signed(trk_rec_data[111:96]));
        rep_spread[m] = int'(trk_rec_data[127:112]);
        if (trk_rec_data[18:17] != trk_ds_class) fail($sformatf("slot %0d: record class", m));
        if (trk_rec_data[16:14] != {trk_meas_timing, trk_meas_sco, trk_meas_freq})
          fail($sformatf("slot %0d: record presence bits", m));
      end
      if (sample - (next_boundary - SLOT_SAMPLES) > 4200)
        fail($sformatf(
             "slot %0d: report %0d samples into the next slot",
             m,
             sample - (next_boundary - SLOT_SAMPLES)
             ));
    end
  end

  // Replay every input into the model in the order snp_trk sees it. A
  // boundary goes first, because inputs of its cycle are registered before
  // snp_trk attributes them.
  int profile_re0[512];
  int profile_im0[512];
  int profile_re1[512];
  int profile_im1[512];
  bit profile_open = 1'b0;

  always @(posedge clk) begin
    if (bitexact && !rst_n) begin
      snp_model_trk_reset();
      snp_model_trk_config(int'(cfg_trk_freq), int'(cfg_trk_sco), int'(cfg_trk_timing),
                           int'(cfg_trk_ds_class), int'(cfg_trk_record), int'(cfg_trk_gains));
    end
    if (bitexact && rst_n) begin
      snp_model_trk_set_d(int'($signed(seq_timing_d)));
      if (seq_srst) snp_model_trk_soft_reset();
      if (cfg_trk_clear) snp_model_trk_clear();
      if (seq_smp_boundary)
        snp_model_trk_boundary(longint'(seq_count), int'(seq_slot_count), int'($signed(seq_timing_d
                               )), int'(seq_smp_restart));
      if (fft_cp_valid)
        snp_model_trk_cp(longint'(seq_count), int'(fft_cp_bank), int'(fft_cp_sym), longint'($signed(
                         fft_cp_re)), longint'($signed(fft_cp_im)));
      if (chest_trk_valid)
        snp_model_trk_dmrs(longint'(seq_count), int'(chest_trk_bank), int'(chest_trk_sym),
                           int'($signed(chest_trk_freq_re)), int'($signed(chest_trk_freq_im)),
                           int'(chest_trk_freq_delta), int'(chest_trk_time_valid), int'($signed(
                           chest_trk_time_re)), int'($signed(chest_trk_time_im)),
                           int'(chest_trk_time_dist), int'($signed(grid_trk_ramp)));
      if (fft_out_valid && fft_out_inverse) begin
        if (!profile_open) begin
          profile_re0 = stream_re0;
          profile_im0 = stream_im0;
          profile_re1 = stream_re1;
          profile_im1 = stream_im1;
          snp_model_trk_profile(longint'(seq_count), profile_re0, profile_im0, profile_re1,
                                profile_im1);
        end
        profile_open = !fft_out_last;
      end
      if (trk_meas_valid) begin
        int slot_model;
        int present;
        int freq;
        int sco;
        int step;
        int ds_class;
        int word0;
        int word1;
        int word2;
        int word3;
        snp_model_trk_advance(longint'(seq_count));
        if (snp_model_trk_report_dpi(
                slot_model, present, freq, sco, step, ds_class, word0, word1, word2, word3
            ) == 0) begin
          fail($sformatf("slot %0d: report that the model does not have", trk_meas_slot));
        end else begin
          compared++;
          if (slot_model != int'(trk_meas_slot) ||
              present != int'({trk_meas_timing, trk_meas_sco, trk_meas_freq}) ||
              freq != int'(trk_freq) || sco != int'(trk_sco) ||
              ds_class != int'(trk_ds_class) ||
              (trk_meas_timing && step != int'($signed(
                  trk_timing_step
              ))))
            fail($sformatf(
                 "slot %0d: report (presence %0d, F %0d, sco %0d, step %0d, class %0d), model slot %0d (presence %0d, F %0d, sco %0d, step %0d, class %0d)",
                 trk_meas_slot,
                 {
                   trk_meas_timing, trk_meas_sco, trk_meas_freq
                 },
                 $signed(
                     trk_freq
                 ),
                 $signed(
                     trk_sco
                 ),
                 $signed(
                     trk_timing_step
                 ),
                 trk_ds_class,
                 slot_model,
                 present,
                 freq,
                 sco,
                 step,
                 ds_class
                 ));
          if (trk_rec_valid && {word3, word2, word1, word0} != trk_rec_data)
            fail($sformatf(
                 "slot %0d: record %h, model %h",
                 trk_meas_slot,
                 trk_rec_data,
                 {
                   word3, word2, word1, word0
                 }
                 ));
        end
      end
    end
  end

  // Outputs hold while no report comes
  longint held_f = 0;
  longint held_cycle = 0;
  always @(posedge clk) begin
    if (trk_meas_valid || cfg_trk_clear || seq_srst || !rst_n) held_cycle <= cycle;
    else if (cycle > held_cycle + 2 && longint'($signed(trk_freq)) != held_f)
      fail("trk_freq changed between reports");
    held_f <= longint'($signed(trk_freq));
  end

  // Test setups
  task automatic configure();
    int kp = 1;
    int ki = 0;
    int ks = 2;
    int kt = 0;
    int hyst = 1;
    dmrs_sym  = '{2, 7, 11};
    tap_delay = '{0};
    tap_amp   = '{8000.0};
    case (test)
      "freq_lock": begin
        cfo_true = 3000.0 / SAMPLE_RATE * TURN;
        cfg_trk_freq = 1'b1;
        kp = 0;
      end
      "freq_step": begin
        cfo_true = 1000.0 / SAMPLE_RATE * TURN;
        cfo_step = -2500.0 / SAMPLE_RATE * TURN;
        cfo_step_slot = 15;
        quiet_first = 15;
        quiet_last = 26;
        slots = 35;
        cfg_trk_freq = 1'b1;
      end
      "freq_integral": begin
        cfo_true = -4000.0 / SAMPLE_RATE * TURN;
        cfg_trk_freq = 1'b1;
        kp = 1;
        ki = 2;
        slots = 40;
        settle = 25;
      end
      "freq_ties": begin
        cfo_true = -2200.0 / SAMPLE_RATE * TURN;
        dmrs_sym = '{2, 5, 8, 11};
        cfg_trk_freq = 1'b1;
      end
      "freq_cp_only": begin
        cfo_true = 2000.0 / SAMPLE_RATE * TURN;
        dmrs_sym = '{};
        tap_delay = '{};
        cfg_trk_freq = 1'b1;
        freq_tol_hz = 20.0;
      end
      "sco_lock": begin
        drift = 5.0e-6;
        tau_start = 0.3;
        noise = 0.00001;
        cfg_trk_sco = 1'b1;
        slots = 40;
        settle = 20;
      end
      "sco_ramp": begin
        drift = 50.0e-6;
        tau_start = 0.8;
        sco_acc = 64'd3435973837;
        noise = 0.00001;
        cfg_trk_sco = 1'b1;
        ramp_mode = 1'b1;
        ramp_tol = 0.01;
        slots = 40;
        settle = 20;
      end
      "timing_lock": begin
        tau_start = 17.0;
        cfg_trk_timing = 1'b1;
        tap_delay = '{0, 3};
        tap_amp = '{8000.0, 4000.0};
        kt = 1;
      end
      "timing_alias": begin
        tau_start = -9.0;
        alias_copy = 1'b1;
        cfg_trk_timing = 1'b1;
        tap_delay = '{0, 2};
        tap_amp = '{8000.0, 6000.0};
      end
      "timing_comb4", "timing_comb6": begin
        cfg_trk_timing = 1'b1;
        tap_delay = '{0, 3};
        tap_amp = '{8000.0, 4000.0};
        if (test == "timing_comb4") begin
          tau_start  = 7.0;
          comb_delta = 4;
        end else begin
          tau_start  = 20.0;
          comb_delta = 6;
        end
      end
      "hold": begin
        cfo_true = 1500.0 / SAMPLE_RATE * TURN;
        tau_start = 4.0;
        cfg_trk_freq = 1'b1;
        cfg_trk_timing = 1'b1;
        skip_first = 12;
        skip_last = 15;
        slots = 25;
      end
      "hold_dmrs": begin
        cfo_true = 1500.0 / SAMPLE_RATE * TURN;
        cfg_trk_freq = 1'b1;
        cfg_trk_timing = 1'b1;
        skip_first = 12;
        skip_last = 15;
        skip_dmrs_only = 1'b1;
        tau_start = 5.0;
        slots = 25;
      end
      "ds_class0", "ds_class1", "ds_class2", "ds_class3", "ds_edge1", "ds_edge2", "ds_under1": begin
        noise = 0.0;
        cfg_trk_ds_class = 1'b1;
        cfg_trk_record = 1'b1;
        slots = 8;
        settle = 3;
        tap_amp = '{8000.0, 8000.0};
        case (test)
          "ds_class0": tap_delay = '{0, 1};
          "ds_class1": tap_delay = '{0, 3};
          "ds_class2": tap_delay = '{0, 6};
          "ds_class3": tap_delay = '{0, 12};
          "ds_edge1":  tap_delay = '{0, 2};
          "ds_edge2":  tap_delay = '{0, 4};
          default: begin
            tap_delay = '{0, 2};
            tap_amp   = '{8000.0, 7000.0};
          end
        endcase
      end
      "record": begin
        cfo_true = 800.0 / SAMPLE_RATE * TURN;
        tau_start = 3.0;
        drift = 2.0e-6;
        noise = 0.0001;
        cfg_trk_freq = 1'b1;
        cfg_trk_sco = 1'b1;
        cfg_trk_timing = 1'b1;
        cfg_trk_ds_class = 1'b1;
        cfg_trk_record = 1'b1;
        sco_tol_ppm = 1.0;
        tap_delay = '{0, 2, 5};
        tap_amp = '{8000.0, 5000.0, 3000.0};
      end
      "sco_wrap": begin
        drift = 5.0e-6;
        tau_start = 0.3;
        noise = 0.00001;
        cfg_trk_sco = 1'b1;
        settle = 20;
        fast_skip = 1'b1;
        progress_every = 4096;

        // References 16,385 and 16,388 slots old, then one truly 4 slots old
        skip_from = '{25, 16411, 32800};
        skip_to = '{16408, 32797, 32802};
        sco_expect[16409] = 1'b0;
        sco_expect[16410] = 1'b1;
        sco_expect[32798] = 1'b0;
        sco_expect[32799] = 1'b1;
        sco_expect[32803] = 1'b1;
        slots = 32809;
      end
      "sco_restart": begin
        drift = 5.0e-6;
        tau_start = 0.3;
        noise = 0.00001;
        cfg_trk_sco = 1'b1;
        settle = 20;
        fast_skip = 1'b1;

        // Restarts 40, 3 and 0 nominal slots late, the second followed by
        // three slots without input
        pause_after[22] = 40;
        pause_after[30] = 3;
        pause_after[36] = 0;
        skip_from = '{31};
        skip_to = '{33};
        sco_expect[22] = 1'b1;
        sco_expect[23] = 1'b0;
        sco_expect[24] = 1'b1;
        sco_expect[30] = 1'b1;
        sco_expect[34] = 1'b0;
        sco_expect[35] = 1'b1;
        sco_expect[36] = 1'b1;
        sco_expect[37] = 1'b0;
        sco_expect[38] = 1'b1;
        slots = 42;
      end
      "srst": begin
        cfo_true = 1200.0 / SAMPLE_RATE * TURN;
        cfg_trk_freq = 1'b1;
        srst_slot = 12;
        slots = 20;
      end
      "hwreset": begin
        cfo_true = 1200.0 / SAMPLE_RATE * TURN;
        tau_start = 2.0;
        cfg_trk_freq = 1'b1;
        cfg_trk_ds_class = 1'b1;
        hwreset_slot = 12;
        quiet_first = 12;
        quiet_last = 22;
        slots = 26;
      end
      "clear": begin
        cfo_true = 1200.0 / SAMPLE_RATE * TURN;
        drift = 3.0e-6;
        noise = 0.00001;
        cfg_trk_freq = 1'b1;
        cfg_trk_sco = 1'b1;
        clear_slot = 12;
        quiet_first = 12;
        quiet_last = 19;
        slots = 20;
      end
      default: begin
        $display("tb_trk: unknown test %s", test);
        $display("TEST FAILED: %s, unknown test", test);
        $finish;
      end
    endcase
    cfg_trk_gains = 24'(kp | (ki << 4) | (ks << 8) | (kt << 12) | (hyst << 14));
  endtask

  // Spread of the two-tap profiles, in double precision
  function automatic real two_tap_spread();
    real p0 = tap_amp[0] * tap_amp[0];
    real p1 = tap_amp[1] * tap_amp[1];
    real s = tap_delay[1];
    real mean = p1 * s / (p0 + p1);
    return $sqrt((p0 * mean * mean + p1 * (s - mean) * (s - mean)) / (p0 + p1));
  endfunction

  // Checks after the run
  task automatic check_results();
    int last = slot - 3;
    for (int m = 1; m <= last; m++) begin
      bit expect_report = slot_has_input.exists(m) && slot_has_input[m];
      // The reset empties slot 11, and slot 12 reopens on its last symbol
      if (test == "hwreset" && m == hwreset_slot - 1) begin
        if (rep_seen.exists(m)) fail($sformatf("slot %0d: report across the hardware reset", m));
        continue;
      end
      if (test == "hwreset" && m == hwreset_slot) continue;
      if (test == "srst" && m == srst_slot - 1) begin
        if (rep_seen.exists(m)) fail($sformatf("slot %0d: report after the soft reset", m));
        continue;
      end
      if (!expect_report && rep_seen.exists(m))
        fail($sformatf("slot %0d: report for a slot without input", m));
      if (expect_report && !rep_seen.exists(m)) begin
        fail($sformatf("slot %0d: no report", m));
        continue;
      end
      if (!rep_seen.exists(m)) continue;
      if (rep_freq[m] != exp_freq[m])
        fail($sformatf("slot %0d: frequency presence %0d", m, rep_freq[m]));
      if (rep_timing[m] != exp_timing[m])
        fail($sformatf("slot %0d: timing presence %0d", m, rep_timing[m]));
      if (!exp_timing[m] && rep_seen.exists(m - 1) && rep_step[m] != rep_step[m-1])
        fail($sformatf("slot %0d: timing step changed without a profile", m));
      if (sco_expect.exists(m)) begin
        int previous = m - 1;
        if (rep_sco[m] != sco_expect[m])
          fail($sformatf(
               "slot %0d: sample-clock presence %0d, expected %0d", m, rep_sco[m], sco_expect[m]));
        while (previous > 0 && !rep_seen.exists(previous)) previous--;
        if (!sco_expect[m] && rep_seen.exists(previous) && rep_s[m] != rep_s[previous])
          fail($sformatf(
               "slot %0d: drift rate moved from %0d to %0d without an update",
               m,
               rep_s[previous],
               rep_s[m]
               ));
      end
      if (m < settle || (m >= quiet_first && m <= quiet_last)) continue;
      if (cfg_trk_freq && (slot_f_res[m] > freq_tol_hz || slot_f_res[m] < -freq_tol_hz))
        fail($sformatf("slot %0d: residual CFO %.2f Hz", m, slot_f_res[m]));
      if (cfg_trk_sco && rep_sco[m]) begin
        real ppm = rep_s[m] / TURN * 1.0e6;
        if (ppm - drift * 1.0e6 > sco_tol_ppm || drift * 1.0e6 - ppm > sco_tol_ppm)
          fail($sformatf("slot %0d: SCO %.3f ppm against %.3f", m, ppm, drift * 1.0e6));
      end
      if (ramp_mode && slot_tau_rel.exists(
              m - 1
          ) && (slot_tau_rel[m] - slot_tau_rel[m-1] > ramp_tol ||
                slot_tau_rel[m-1] - slot_tau_rel[m] > ramp_tol))
        fail($sformatf(
             "slot %0d: residual delay moved from %.4f to %.4f samples",
             m,
             slot_tau_rel[m-1],
             slot_tau_rel[m]
             ));
      if (cfg_trk_timing && (slot_tau_rel[m] > timing_tol + 0.5 ||
                             slot_tau_rel[m] < -timing_tol - 0.5))
        fail($sformatf("slot %0d: residual delay %.2f samples", m, slot_tau_rel[m]));
      if (test.substr(0, 2) == "ds_") begin
        real sigma = two_tap_spread();
        int  spread = $rtoi(sigma * 16.0 + 1.0e-9);
        int  expected = spread < 16 ? 0 : spread < 32 ? 1 : spread < 64 ? 2 : 3;
        if (rep_class[m] != expected)
          fail($sformatf(
               "slot %0d: class %0d, expected %0d (spread %.4f)", m, rep_class[m], expected, sigma
               ));
        if (rep_spread[m] > spread || rep_spread[m] < spread - 1)
          fail($sformatf("slot %0d: spread %0d/16, expected %0d/16", m, rep_spread[m], spread));
      end
      if (cfg_trk_record && rep_terr.exists(
              m
          ) && rep_timing[m] && rep_terr[m] != 16 * round_real(
              slot_tau_rel[m]
          ))
        fail($sformatf(
             "slot %0d: timing error %0d/16, expected %0d samples",
             m,
             rep_terr[m],
             round_real(
                 slot_tau_rel[m]
             )
             ));
    end
    if (cfg_trk_record && records != reports) fail("records and reports differ");
  endtask

  initial begin
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    verbose  = $test$plusargs("verbose");
    bitexact = $test$plusargs("bitexact");
    void'($urandom(seed));
    configure();
    snp_model_trk_reset();
    snp_model_trk_config(int'(cfg_trk_freq), int'(cfg_trk_sco), int'(cfg_trk_timing),
                         int'(cfg_trk_ds_class), int'(cfg_trk_record), int'(cfg_trk_gains));
    $display("tb_trk: test %s, seed %0d, %0d slots", test, seed, slots);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    started <= 1'b1;
    while (slot < slots) begin
      int shown;
      shown = slot;
      @(posedge clk);
      if (slot != shown && slot % progress_every == 0)
        $display("[%0d] tb_trk: slot %0d, %0d reports", cycle, slot, reports);
    end
    check_results();
    if (bitexact && compared != reports) fail("not every report was compared with the model");
    if (bitexact) $display("tb_trk: %0d reports compared bit for bit with the model", compared);
    if (errors == 0 && reports > 0) $display("TEST PASSED: %s, %0d reports", test, reports);
    else $display("TEST FAILED: %s, %0d errors, %0d reports", test, errors, reports);
    $finish;
  end

endmodule

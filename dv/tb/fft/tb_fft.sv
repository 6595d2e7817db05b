// FFT unit testbench

`timescale 1ns / 100ps

module tb_fft;

  `include "snp_model_dpi.svh"

  import tb_slot_pkg::*;

  import "DPI-C" function void tb_fft_dft(
    input  int  inverse,
    input  real in_re  [512],
    input  real in_im  [512],
    output real out_re [512],
    output real out_im [512]
  );

  localparam int POINTS = 512;
  localparam int HISTORY = 65536;
  localparam int MAX_INVERSE = 64;
  localparam int SERVE_LIMIT = 1536;

  // A late search request waits for no age. From its acceptance, or from the first output
  // of the frame before it if that comes later, it waits at most for a flush (1,024
  // cycles), its start phase (12) and the pipeline (1,061) before its first output.
  localparam int LATE_FIRST_LIMIT = 2200;

  // Bound the rounding error by 46 rounding points, each weighted by its gain
  // to the output and at most 0.7071 LSB in magnitude
  localparam real ROUNDING_BOUND = 46.0 * 0.70711;
  localparam real TWIDDLE_ERROR = 0.70711 / 16384.0;
  localparam real RMS_LIMIT = 2.0;

  // Output shift rule and the magnitude that no output may reach
  localparam int INPUT_MAX = 32767;
  localparam longint BOUND_LIMIT = 511;
  localparam int BOUND_STEP = 12;
  localparam int OUT_SHIFT_MAX = 5;
  localparam real OUTPUT_LIMIT = 32743.0;

  // Sample content kinds
  localparam int CONTENT_TONE = 0;
  localparam int CONTENT_TABLE = 1;

  typedef struct {
    longint start;
    int sym;
    int bank;
    int adv;
    int gain;
    int shift_mode;
    int shift0;
    int shift1;
    longint issue_at;
    int overrun;
    bit search;
    bit late;
    int unsigned rot_inc;
    int rot_offset;
  } plan_t;

  typedef struct {
    plan_t  plan;
    longint accept_cycle;
    int     id;
  } accepted_t;

  // Shift modes and overrun classes
  localparam int SHIFT_PEAK = 0;
  localparam int SHIFT_RANDOM = 1;
  localparam int SHIFT_FIXED = 2;
  localparam int OVERRUN_NO = 0;
  localparam int OVERRUN_YES = 1;
  localparam int OVERRUN_EITHER = 2;

  // Clock, reset and run control
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int seed = 1;
  bit bit_exact = 1'b0;
  string test = "forward";

  always #5 clk = ~clk;

  `include "tb_watchdog.svh"

  // DUT ports
  logic seq_srst = 1'b0;
  logic [63:0] seq_count = 64'd0;
  logic seq_buf_sleep = 1'b0;
  logic fe_buf_we = 1'b0;
  logic [10:0] fe_buf_addr = 11'd0;
  logic [63:0] fe_buf_wdata = 64'd0;
  logic seq_fft_req_valid = 1'b0;
  logic fft_req_ready;
  logic [15:0] seq_fft_req_start = 16'd0;
  logic seq_fft_req_bank = 1'b0;
  logic [3:0] seq_fft_req_sym = 4'd0;
  logic [4:0] seq_fft_req_gain = 5'd0;
  logic [3:0] seq_fft_req_shift0 = 4'd0;
  logic [3:0] seq_fft_req_shift1 = 4'd0;
  logic [5:0] seq_fft_req_adv = 6'd0;
  logic seq_fft_req_search = 1'b0;
  logic seq_fft_req_late = 1'b0;
  logic [31:0] seq_fft_req_rot_inc = 32'd0;
  logic [11:0] seq_fft_req_rot_offset = 12'd0;
  logic chest_ifft_valid = 1'b0;
  logic fft_ifft_ready;
  logic [63:0] chest_ifft_data = 64'd0;
  logic chest_ifft_last = 1'b0;
  logic fft_out_valid;
  logic [8:0] fft_out_bin;
  logic fft_out_ant;
  logic [15:0] fft_out_re;
  logic [15:0] fft_out_im;
  logic [5:0] fft_out_exp;
  logic fft_out_bank;
  logic [3:0] fft_out_sym;
  logic [4:0] fft_out_gain;
  logic fft_out_overrun;
  logic fft_out_inverse;
  logic fft_out_search;
  logic fft_out_last;
  logic fft_done_valid;
  logic fft_done_bank;
  logic [3:0] fft_done_sym;
  logic fft_done_overrun;
  logic fft_done_search;
  logic fft_cp_valid;
  logic [3:0] fft_cp_sym;
  logic fft_cp_bank;
  logic [39:0] fft_cp_re;
  logic [39:0] fft_cp_im;
  logic fft_idle;

  snp_fft u_dut (
      .clk                   (clk),
      .clk_buf               (clk),
      .rst_n                 (rst_n),
      .test_en               (1'b0),
      .seq_srst              (seq_srst),
      .seq_count             (seq_count),
      .seq_buf_sleep         (seq_buf_sleep),
      .fe_buf_we             (fe_buf_we),
      .fe_buf_addr           (fe_buf_addr),
      .fe_buf_wdata          (fe_buf_wdata),
      .seq_fft_req_valid     (seq_fft_req_valid),
      .fft_req_ready         (fft_req_ready),
      .seq_fft_req_start     (seq_fft_req_start),
      .seq_fft_req_bank      (seq_fft_req_bank),
      .seq_fft_req_sym       (seq_fft_req_sym),
      .seq_fft_req_gain      (seq_fft_req_gain),
      .seq_fft_req_shift0    (seq_fft_req_shift0),
      .seq_fft_req_shift1    (seq_fft_req_shift1),
      .seq_fft_req_adv       (seq_fft_req_adv),
      .seq_fft_req_search    (seq_fft_req_search),
      .seq_fft_req_late      (seq_fft_req_late),
      .seq_fft_req_rot_inc   (seq_fft_req_rot_inc),
      .seq_fft_req_rot_offset(seq_fft_req_rot_offset),
      .chest_ifft_valid      (chest_ifft_valid),
      .fft_ifft_ready        (fft_ifft_ready),
      .chest_ifft_data       (chest_ifft_data),
      .chest_ifft_last       (chest_ifft_last),
      .fft_out_valid         (fft_out_valid),
      .fft_out_bin           (fft_out_bin),
      .fft_out_ant           (fft_out_ant),
      .fft_out_re            (fft_out_re),
      .fft_out_im            (fft_out_im),
      .fft_out_exp           (fft_out_exp),
      .fft_out_bank          (fft_out_bank),
      .fft_out_sym           (fft_out_sym),
      .fft_out_gain          (fft_out_gain),
      .fft_out_overrun       (fft_out_overrun),
      .fft_out_inverse       (fft_out_inverse),
      .fft_out_search        (fft_out_search),
      .fft_out_last          (fft_out_last),
      .fft_done_valid        (fft_done_valid),
      .fft_done_bank         (fft_done_bank),
      .fft_done_sym          (fft_done_sym),
      .fft_done_overrun      (fft_done_overrun),
      .fft_done_search       (fft_done_search),
      .fft_cp_valid          (fft_cp_valid),
      .fft_cp_sym            (fft_cp_sym),
      .fft_cp_bank           (fft_cp_bank),
      .fft_cp_re             (fft_cp_re),
      .fft_cp_im             (fft_cp_im),
      .fft_idle              (fft_idle)
  );

  // Sample content, two settings
  real           tone_amp                               [      2] [2];
  int            tone_bin                               [      2] [2];
  real           tone_phase                             [      2] [2];
  int            noise_amp                              [      2] [2];
  longint        switch_index = 64'h7fff_ffff_ffff_ffff;
  logic   [63:0] history                                [HISTORY];
  longint        write_cycle                            [HISTORY];

  function automatic int sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  function automatic real magnitude_of(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic int clamp_input(longint value);
    if (value > INPUT_MAX) return INPUT_MAX;
    if (value < -INPUT_MAX) return -INPUT_MAX;
    return int'(value);
  endfunction

  // Periodic content: a 512-sample symbol with QAM on a range of bins
  int content_kind[2][2];
  int table_re[2][2][POINTS];
  int table_im[2][2][POINTS];

  function automatic void set_table(int setting, int ant, int first_bin, int bin_count, real peak);
    real spectrum_re[POINTS];
    real spectrum_im[POINTS];
    real time_re[POINTS];
    real time_im[POINTS];
    real largest = 0.0;
    for (int k = 0; k < POINTS; k++) begin
      spectrum_re[k] = 0.0;
      spectrum_im[k] = 0.0;
    end
    for (int k = first_bin; k < first_bin + bin_count; k++) begin
      spectrum_re[(k+POINTS)%POINTS] = real'(2 * int'($urandom_range(7, 0)) - 7);
      spectrum_im[(k+POINTS)%POINTS] = real'(2 * int'($urandom_range(7, 0)) - 7);
    end
    tb_fft_dft(1, spectrum_re, spectrum_im, time_re, time_im);
    for (int n = 0; n < POINTS; n++) begin
      if (magnitude_of(time_re[n]) > largest) largest = magnitude_of(time_re[n]);
      if (magnitude_of(time_im[n]) > largest) largest = magnitude_of(time_im[n]);
    end
    for (int n = 0; n < POINTS; n++) begin
      table_re[setting][ant][n] =
          int'($rtoi(time_re[n] * peak / largest + (time_re[n] < 0.0 ? -0.5 : 0.5)));
      table_im[setting][ant][n] =
          int'($rtoi(time_im[n] * peak / largest + (time_im[n] < 0.0 ? -0.5 : 0.5)));
    end
    content_kind[setting][ant] = CONTENT_TABLE;
  endfunction

  function automatic logic [63:0] make_sample(longint index);
    logic [63:0] word;
    int setting;
    setting = index >= switch_index ? 1 : 0;
    for (int ant = 0; ant < 2; ant++) begin
      real angle;
      longint re;
      longint im;
      angle = 2.0 * 3.14159265358979 * real'(tone_bin[setting][ant]) * real'(index % POINTS)
          / real'(POINTS) + tone_phase[setting][ant];
      re = longint'(tone_amp[setting][ant] * $cos(angle));
      im = longint'(tone_amp[setting][ant] * $sin(angle));
      if (content_kind[setting][ant] == CONTENT_TABLE) begin
        re = table_re[setting][ant][index%POINTS];
        im = table_im[setting][ant][index%POINTS];
      end else if (noise_amp[setting][ant] > 0) begin
        re += longint'($urandom_range(2 * noise_amp[setting][ant], 0)) - noise_amp[setting][ant];
        im += longint'($urandom_range(2 * noise_amp[setting][ant], 0)) - noise_amp[setting][ant];
      end
      word[32*ant+:16] = 16'(sat16(re));
      word[32*ant+16+:16] = 16'(sat16(im));
    end
    return word;
  endfunction

  function automatic int sample_part(longint index, int ant, int part);
    logic [63:0] word;
    word = history[index%HISTORY];
    return int'($signed(word[32*ant+16*part+:16]));
  endfunction

  // Input buffer writes
  bit     writer_on = 1'b0;
  int     gap_min = 8;
  int     gap_max = 10;
  int     gap_left = 0;
  longint next_index = 0;
  longint generated = 0;

  always @(posedge clk) begin
    if (!writer_on) begin
      fe_buf_we <= 1'b0;
    end else if (gap_left <= 0) begin
      logic [63:0] word;

      // Generate ahead, so that a request issued before its window is
      // complete can take its shifts from the whole window
      while (generated <= next_index + 64) begin
        history[generated%HISTORY] = make_sample(generated);
        generated++;
      end
      word = history[next_index%HISTORY];
      write_cycle[next_index%HISTORY] = cycle;
      fe_buf_we <= 1'b1;
      fe_buf_addr <= 11'(next_index % 2048);
      fe_buf_wdata <= word;
      seq_count <= 64'(next_index + 1);
      next_index <= next_index + 1;
      gap_left <= $urandom_range(gap_max, gap_min) - 1;
    end else begin
      fe_buf_we <= 1'b0;
      gap_left  <= gap_left - 1;
    end
  end

  // Forward requests
  plan_t     plan           [$];
  accepted_t forward        [$];
  accepted_t searches       [$];
  int        request_id = 0;
  plan_t     presented;

  function automatic int early_count(int sym, int adv);
    return adv < cp_length(sym) ? cp_length(sym) - adv : 0;
  endfunction

  function automatic int fe_shift(longint start, int ant);
    int peak = 0;
    int lead = -1;
    for (longint n = start; n < start + POINTS; n++) begin
      for (int part = 0; part < 2; part++) begin
        int value;
        value = sample_part(n, ant, part);
        if (value < 0) value = -value;
        if (value > 32767) value = 32767;
        if (value > peak) peak = value;
      end
    end
    if (peak == 0) return 15;
    for (int bit_index = 0; bit_index < 16; bit_index++) begin
      if (peak >= (1 << bit_index)) lead = bit_index;
    end
    return lead >= 14 ? 0 : 14 - lead;
  endfunction

  // Choose the shifts
  function automatic plan_t finish_plan(plan_t item);
    if (item.shift_mode == SHIFT_PEAK) begin
      item.shift0 = fe_shift(item.start, 0);
      item.shift1 = fe_shift(item.start, 1);
    end else if (item.shift_mode == SHIFT_RANDOM) begin
      // Go up to two steps above the peak rule, so that the input clamp acts
      for (int ant = 0; ant < 2; ant++) begin
        int shift;
        shift = fe_shift(item.start, ant) + $urandom_range(4, 0) - 2;
        shift = shift < 0 ? 0 : shift > 15 ? 15 : shift;
        if (ant == 0) item.shift0 = shift;
        else item.shift1 = shift;
      end
    end
    return item;
  endfunction

  // Requests stay presented through a reset, which must not accept them
  always @(posedge clk) begin
    begin
      bit free;
      free = !seq_fft_req_valid;
      if ((!rst_n || seq_srst) && fft_req_ready) fail("request ready during reset");
      if (seq_fft_req_valid && fft_req_ready && rst_n && !seq_srst) begin
        accepted_t entry;
        entry.plan = presented;
        entry.accept_cycle = cycle;
        entry.id = request_id;
        request_id++;
        if (presented.search) searches.push_back(entry);
        else forward.push_back(entry);
        free = 1'b1;
      end
      if (free && plan.size() > 0 && seq_count >= 64'(plan[0].issue_at)) begin
        presented = finish_plan(plan.pop_front());
        seq_fft_req_valid <= 1'b1;
        seq_fft_req_start <= 16'(presented.start);
        seq_fft_req_bank <= 1'(presented.bank);
        seq_fft_req_sym <= 4'(presented.sym);
        seq_fft_req_gain <= 5'(presented.gain);
        seq_fft_req_shift0 <= 4'(presented.shift0);
        seq_fft_req_shift1 <= 4'(presented.shift1);
        seq_fft_req_adv <= 6'(presented.adv);
        seq_fft_req_search <= presented.search;
        seq_fft_req_late <= presented.late;
        seq_fft_req_rot_inc <= presented.rot_inc;
        seq_fft_req_rot_offset <= 12'(presented.rot_offset);
      end else if (free) begin
        seq_fft_req_valid <= 1'b0;
      end
    end
  end

  // Inverse streams
  longint        inverse_plan          [          $];
  int            inverse_expected      [          $];
  logic   [63:0] inverse_words         [MAX_INVERSE] [POINTS];
  int            inverse_count = 0;
  int            inverse_word = 0;
  bit            inverse_active = 1'b0;
  int            inverse_amp = 8192;
  int            inverse_stall = 30;

  function automatic logic [63:0] inverse_value();
    logic [63:0] word;
    for (int part = 0; part < 4; part++) begin
      word[16*part+:16] = 16'($urandom_range(2 * inverse_amp, 0) - inverse_amp);
    end
    return word;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || seq_srst) begin
      chest_ifft_valid <= 1'b0;
      chest_ifft_last <= 1'b0;
      inverse_active <= 1'b0;
      inverse_word <= 0;
      if (fft_ifft_ready) fail("inverse input ready during reset");
    end else begin
      bit move;
      move = !chest_ifft_valid || fft_ifft_ready;
      if (chest_ifft_valid && fft_ifft_ready) begin
        if (inverse_word == 0) inverse_expected.push_back(inverse_count);
        if (inverse_word == POINTS - 1) begin
          inverse_active <= 1'b0;
          inverse_count  <= inverse_count + 1;
          inverse_word   <= 0;
        end else begin
          inverse_word <= inverse_word + 1;
        end
      end
      if (move) begin
        int next_word;
        bit running;
        next_word = (chest_ifft_valid && fft_ifft_ready) ? inverse_word + 1 : inverse_word;
        running = inverse_active && !(chest_ifft_valid && fft_ifft_ready && inverse_word == POINTS - 1);
        if (!running && !inverse_active && inverse_plan.size() > 0 && inverse_count < MAX_INVERSE
            && seq_count >= 64'(inverse_plan[0])) begin
          void'(inverse_plan.pop_front());
          for (int n = 0; n < POINTS; n++) inverse_words[inverse_count][n] = inverse_value();
          inverse_active <= 1'b1;
          running   = 1'b1;
          next_word = 0;
        end
        if (running && next_word < POINTS && $urandom_range(99, 0) >= inverse_stall) begin
          chest_ifft_valid <= 1'b1;
          chest_ifft_data  <= inverse_words[inverse_count][next_word];
          chest_ifft_last  <= next_word == POINTS - 1;
        end else begin
          chest_ifft_valid <= 1'b0;
          chest_ifft_last  <= 1'b0;
        end
      end
    end
  end

  // Output checking
  bit        in_frame = 1'b0;
  int        frame_index = 0;
  bit        frame_inverse = 1'b0;
  accepted_t frame;
  int        frame_inverse_id = 0;
  longint    frame_first_cycle = 0;
  longint    frame_before_first = -1;
  int        out_re                            [              2] [POINTS];
  int        out_im                            [              2] [POINTS];
  bit        done_due = 1'b0;
  accepted_t done_frame;
  bit        done_overrun = 1'b0;

  // Statistics
  int        frames_forward = 0;
  int        frames_overrun = 0;
  int        frames_inverse = 0;
  int        frames_search = 0;
  real       worst_derotation = 0.0;
  real       derotation_signal = 0.0;
  real       derotation_noise = 0.0;
  longint    data_latency_max = 0;
  longint    search_latency_max = 0;
  longint    data_latency_limit = 0;
  int        frames_late = 0;
  longint    late_first_max = 0;
  int        frames_exact = 0;
  int        cp_checked = 0;
  real       worst_error = 0.0;
  real       worst_bound = 0.0;
  real       worst_rms = 0.0;
  real       largest_output = 0.0;
  int        exponent_seen                     [              2];
  int        shift_counts                      [OUT_SHIFT_MAX+1];
  bit        measure_sqnr = 1'b0;
  real       sqnr_sum = 0.0;
  real       sqnr_min = 1000.0;
  int        sqnr_count = 0;
  real       sqnr_floor = 0.0;
  int        occupied_first = -150;
  int        occupied_count = 300;
  longint    latency_first_min = 64'h7fff_ffff;
  longint    latency_first_max = 0;
  longint    latency_last_min = 64'h7fff_ffff;
  longint    latency_last_max = 0;
  longint    last_done_cycle = -1;
  longint    done_interval_min = 64'h7fff_ffff;
  longint    done_interval_max = 0;
  longint    reads_seen = 0;
  longint    reads_expected = 0;

  // Check one antenna
  function automatic void check_antenna(string name, int inverse, int shift, int raw_re[POINTS],
                                        int raw_im[POINTS], int ant);
    real in_re[POINTS];
    real in_im[POINTS];
    real dft_re[POINTS];
    real dft_im[POINTS];
    real raw_dft_re[POINTS];
    real raw_dft_im[POINTS];
    int model_re[POINTS];
    int model_im[POINTS];
    real magnitude_sum = 0.0;
    longint input_bound = 0;
    int out_shift = 0;
    real scale;
    real bound;
    real worst = 0.0;
    real square_sum = 0.0;
    real rms;
    int mismatches = 0;
    int status;

    // Shift and clamp the input, and bound it by 2 max + min per sample
    for (int n = 0; n < POINTS; n++) begin
      int abs_re;
      int abs_im;
      in_re[n] = real'(clamp_input(longint'(raw_re[n]) <<< shift));
      in_im[n] = real'(clamp_input(longint'(raw_im[n]) <<< shift));
      magnitude_sum += $sqrt(in_re[n] * in_re[n] + in_im[n] * in_im[n]);
      abs_re = int'(magnitude_of(in_re[n]));
      abs_im = int'(magnitude_of(in_im[n]));
      input_bound += abs_re > abs_im ? 2 * abs_re + abs_im : 2 * abs_im + abs_re;
    end
    while (out_shift < OUT_SHIFT_MAX && input_bound >= (BOUND_LIMIT << (BOUND_STEP + out_shift)))
    out_shift++;
    shift_counts[out_shift]++;
    if (exponent_seen[ant] != 5 - shift + out_shift) begin
      fail($sformatf(
           "%s antenna %0d: exponent %0d, expected %0d",
           name,
           ant,
           exponent_seen[ant],
           5 - shift + out_shift
           ));
    end

    // Compare with the DFT, scaled by 1/32 and the output shift
    tb_fft_dft(inverse, in_re, in_im, dft_re, dft_im);
    scale = 32.0 * real'(1 << out_shift);
    bound = (ROUNDING_BOUND * (1.0 + 4.0 * TWIDDLE_ERROR) + 4.001 * TWIDDLE_ERROR * magnitude_sum
             / 32.0) / real'(1 << out_shift) + (out_shift > 0 ? 0.5 : 0.0);
    for (int bin = 0; bin < POINTS; bin++) begin
      real error_re;
      real error_im;
      real magnitude;
      error_re = magnitude_of(real'(out_re[ant][bin]) - dft_re[bin] / scale);
      error_im = magnitude_of(real'(out_im[ant][bin]) - dft_im[bin] / scale);
      if (error_re > worst) worst = error_re;
      if (error_im > worst) worst = error_im;
      square_sum += error_re * error_re + error_im * error_im;
      magnitude = $sqrt(real'(out_re[ant][bin]) ** 2 + real'(out_im[ant][bin]) ** 2);
      if (magnitude > largest_output) largest_output = magnitude;
      if (magnitude >= OUTPUT_LIMIT) begin
        fail($sformatf(
             "%s antenna %0d bin %0d: output (%0d, %0d) at the saturation margin",
             name,
             ant,
             bin,
             out_re[ant][bin],
             out_im[ant][bin]
             ));
      end
    end
    rms = $sqrt(square_sum / (2.0 * POINTS));
    if (worst > worst_error) worst_error = worst;
    if (bound > worst_bound) worst_bound = bound;
    if (rms > worst_rms) worst_rms = rms;
    if (worst > bound) begin
      fail($sformatf("%s antenna %0d: error %.2f LSB above the bound %.2f", name, ant, worst, bound
           ));
    end
    if (rms > RMS_LIMIT) begin
      fail($sformatf("%s antenna %0d: RMS error %.2f LSB above %.2f", name, ant, rms, RMS_LIMIT));
    end

    // Measure the SQNR of the occupied bins against the DFT of the buffer samples
    if (measure_sqnr && !inverse) begin
      real raw_in_re[POINTS];
      real raw_in_im[POINTS];
      real signal = 0.0;
      real noise = 0.0;
      real weight;
      real sqnr;
      for (int n = 0; n < POINTS; n++) begin
        raw_in_re[n] = real'(raw_re[n]);
        raw_in_im[n] = real'(raw_im[n]);
      end
      tb_fft_dft(0, raw_in_re, raw_in_im, raw_dft_re, raw_dft_im);
      weight = 2.0 ** (5 - shift + out_shift);
      for (int k = occupied_first; k < occupied_first + occupied_count; k++) begin
        int bin;
        bin = (k + POINTS) % POINTS;
        signal += raw_dft_re[bin] ** 2 + raw_dft_im[bin] ** 2;
        noise += (real'(out_re[ant][bin]) * weight - raw_dft_re[bin]) ** 2
            + (real'(out_im[ant][bin]) * weight - raw_dft_im[bin]) ** 2;
      end
      sqnr = 10.0 * $log10(signal / noise);
      sqnr_sum += sqnr;
      sqnr_count++;
      if (sqnr < sqnr_min) sqnr_min = sqnr;
      $display("%s antenna %0d: SQNR %.2f dB, shift %0d, output shift %0d", name, ant, sqnr, shift,
               out_shift);
      if (sqnr < sqnr_floor) begin
        fail($sformatf("%s antenna %0d: SQNR %.2f dB below %.2f dB", name, ant, sqnr, sqnr_floor));
      end
    end

    if (bit_exact) begin
      status = snp_model_fft(inverse, shift, raw_re, raw_im, model_re, model_im);
      if (status < 0) begin
        fail($sformatf("%s antenna %0d: model returned %0d", name, ant, status));
      end else if (status != out_shift) begin
        fail($sformatf(
             "%s antenna %0d: model output shift %0d, expected %0d", name, ant, status, out_shift));
      end
      for (int bin = 0; bin < POINTS; bin++) begin
        if (model_re[bin] != out_re[ant][bin] || model_im[bin] != out_im[ant][bin]) begin
          mismatches++;
          if (mismatches <= 3) begin
            fail($sformatf(
                 "%s antenna %0d bin %0d: (%0d, %0d), model (%0d, %0d)",
                 name,
                 ant,
                 bin,
                 out_re[ant][bin],
                 out_im[ant][bin],
                 model_re[bin],
                 model_im[bin]
                 ));
          end
        end
      end
      if (mismatches == 0) frames_exact++;
    end
  endfunction

  // Derotate the window of a search request through the model, and hold the model to
  // the exact rotation within the phase step of its table
  function automatic void derotate_window(accepted_t item, int ant, output int raw_re[POINTS],
                                          output int raw_im[POINTS]);
    int x_re[POINTS];
    int x_im[POINTS];
    int status;
    for (int n = 0; n < POINTS; n++) begin
      x_re[n]   = sample_part(item.plan.start + n, ant, 0);
      x_im[n]   = sample_part(item.plan.start + n, ant, 1);
      raw_re[n] = x_re[n];
      raw_im[n] = x_im[n];
    end
    status =
        snp_model_fft_derotate(item.plan.rot_inc, item.plan.rot_offset, POINTS, raw_re, raw_im);
    if (status != SNP_MODEL_OK)
      fail($sformatf("request %0d: derotation model returned %0d", item.id, status));
    for (int n = 0; n < POINTS; n++) begin
      int unsigned theta;
      real angle;
      real exact_re;
      real exact_im;
      real bound;
      real error;
      theta = item.plan.rot_inc * 32'(item.plan.rot_offset + n);
      angle = 2.0 * 3.14159265358979 * real'(theta) / 4294967296.0;
      exact_re = real'(x_re[n]) * $cos(angle) + real'(x_im[n]) * $sin(angle);
      exact_im = real'(x_im[n]) * $cos(angle) - real'(x_re[n]) * $sin(angle);
      exact_re = exact_re > 32767.0 ? 32767.0 : exact_re < -32768.0 ? -32768.0 : exact_re;
      exact_im = exact_im > 32767.0 ? 32767.0 : exact_im < -32768.0 ? -32768.0 : exact_im;
      bound = $sqrt(real'(x_re[n]) ** 2 + real'(x_im[n]) ** 2) *
          (3.14159265358979 / 1024.0 + 2.0 / 32768.0) + 0.6;
      error = magnitude_of(real'(raw_re[n]) - exact_re);
      if (magnitude_of(real'(raw_im[n]) - exact_im) > error)
        error = magnitude_of(real'(raw_im[n]) - exact_im);
      if (error / bound > worst_derotation) worst_derotation = error / bound;
      derotation_signal += exact_re ** 2 + exact_im ** 2;
      derotation_noise += (real'(raw_re[n]) - exact_re) ** 2 + (real'(raw_im[n]) - exact_im) ** 2;
      if (error > bound) begin
        fail($sformatf(
             "request %0d sample %0d: derotation error %.2f above %.2f", item.id, n, error, bound));
      end
    end
  endfunction

  function automatic void check_frame();
    int raw_re[POINTS];
    int raw_im[POINTS];
    string name;
    if (frame_inverse) begin
      name = $sformatf("inverse %0d", frame_inverse_id);
      for (int ant = 0; ant < 2; ant++) begin
        for (int n = 0; n < POINTS; n++) begin
          logic [63:0] word;
          word = inverse_words[frame_inverse_id][n];
          raw_re[n] = int'($signed(word[32*ant+:16]));
          raw_im[n] = int'($signed(word[32*ant+16+:16]));
        end
        check_antenna(name, 1, 0, raw_re, raw_im, ant);
      end
      frames_inverse++;
    end else if (fft_out_overrun) begin
      for (int ant = 0; ant < 2; ant++) begin
        for (int bin = 0; bin < POINTS; bin++) begin
          if (out_re[ant][bin] != 0 || out_im[ant][bin] != 0) begin
            fail($sformatf("request %0d: overrun output not zero at bin %0d", frame.id, bin));
          end
        end
      end
      frames_overrun++;
    end else if (frame.plan.search) begin
      name = $sformatf("search request %0d", frame.id);
      for (int ant = 0; ant < 2; ant++) begin
        derotate_window(frame, ant, raw_re, raw_im);
        check_antenna(name, 0, ant == 0 ? frame.plan.shift0 : frame.plan.shift1, raw_re, raw_im,
                      ant);
      end
      frames_search++;
    end else begin
      name = $sformatf("request %0d", frame.id);
      for (int ant = 0; ant < 2; ant++) begin
        for (int n = 0; n < POINTS; n++) begin
          raw_re[n] = sample_part(frame.plan.start + n, ant, 0);
          raw_im[n] = sample_part(frame.plan.start + n, ant, 1);
        end
        check_antenna(name, 0, ant == 0 ? frame.plan.shift0 : frame.plan.shift1, raw_re, raw_im,
                      ant);
      end
      frames_forward++;
    end
  endfunction

  // Check the CP sums
  function automatic void check_cp(accepted_t item);
    longint sum_re = 0;
    longint sum_im = 0;
    int count;
    count = early_count(item.plan.sym, item.plan.adv);
    for (int index = 0; index < count; index++) begin
      longint early = item.plan.start - count + index;
      for (int ant = 0; ant < 2; ant++) begin
        longint early_re = sample_part(early, ant, 0);
        longint early_im = sample_part(early, ant, 1);
        longint late_re = sample_part(early + POINTS, ant, 0);
        longint late_im = sample_part(early + POINTS, ant, 1);
        sum_re += early_re * late_re + early_im * late_im;
        sum_im += early_im * late_re - early_re * late_im;
      end
    end
    if ($signed(fft_cp_re) != sum_re || $signed(fft_cp_im) != sum_im) begin
      fail($sformatf(
           "request %0d: CP sums (%0d, %0d), expected (%0d, %0d) over %0d samples",
           item.id,
           $signed(
               fft_cp_re
           ),
           $signed(
               fft_cp_im
           ),
           sum_re,
           sum_im,
           count
           ));
    end
    if (fft_cp_sym != 4'(item.plan.sym) || fft_cp_bank != 1'(item.plan.bank)) begin
      fail($sformatf("request %0d: CP tags sym %0d bank %0d", item.id, fft_cp_sym, fft_cp_bank));
    end
    cp_checked++;
  endfunction

  // Drop expectations on a reset
  function automatic void clear_expectations();
    forward.delete();
    searches.delete();
    inverse_expected.delete();
    in_frame = 1'b0;
    done_due = 1'b0;
    reads_seen = 0;
    reads_expected = 0;
    last_done_cycle = -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || seq_srst) begin
      clear_expectations();
    end else begin
      // Count buffer reads
      if (u_dut.u_sched.fft_buf_en && !fe_buf_we) reads_seen++;

      // Completion and correlation one cycle after the last output
      if (done_due) begin
        if (!fft_done_valid) begin
          fail($sformatf("request %0d: no completion after the last output", done_frame.id));
        end else if (fft_done_bank != 1'(done_frame.plan.bank) || fft_done_sym != 4'(done_frame.plan.sym)
                     || fft_done_overrun != done_overrun || fft_done_search != done_frame.plan.search) begin
          fail($sformatf("request %0d: completion tags wrong", done_frame.id));
        end
        if (done_frame.plan.search) begin
          if (fft_cp_valid) fail($sformatf("search request %0d: CP result", done_frame.id));
          if (!done_overrun) reads_expected += POINTS;
        end else if (done_overrun && fft_cp_valid) begin
          fail($sformatf("request %0d: CP result after an overrun", done_frame.id));
        end else if (!done_overrun && !fft_cp_valid) begin
          fail($sformatf("request %0d: no CP result", done_frame.id));
        end else if (!done_overrun) begin
          check_cp(done_frame);
        end
        if (!done_overrun && !done_frame.plan.search) begin
          reads_expected += POINTS + early_count(done_frame.plan.sym, done_frame.plan.adv);
        end
        if (last_done_cycle >= 0) begin
          if (cycle - last_done_cycle < done_interval_min)
            done_interval_min = cycle - last_done_cycle;
          if (cycle - last_done_cycle > done_interval_max)
            done_interval_max = cycle - last_done_cycle;
        end
        last_done_cycle = cycle;
        done_due = 1'b0;
      end else if (fft_done_valid || fft_cp_valid) begin
        fail("completion or CP pulse without a finished request");
      end

      if (fft_out_valid) begin
        // Start a frame
        if (!in_frame) begin
          in_frame = 1'b1;
          frame_index = 0;
          frame_inverse = fft_out_inverse;
          frame_before_first = frame_first_cycle;
          frame_first_cycle = cycle;
          if (fft_out_inverse) begin
            if (inverse_expected.size() == 0) begin
              fail("inverse output without an inverse stream");
            end else begin
              frame_inverse_id = inverse_expected.pop_front();
            end
          end else if (fft_out_search && searches.size() == 0) begin
            fail("search output without a search request");
          end else if (!fft_out_search && forward.size() == 0) begin
            fail("forward output without a request");
          end else begin
            frame = fft_out_search ? searches.pop_front() : forward.pop_front();
            if (frame.plan.overrun == OVERRUN_NO && fft_out_overrun) begin
              fail($sformatf("request %0d: unexpected overrun", frame.id));
            end
            if (frame.plan.overrun == OVERRUN_YES && !fft_out_overrun) begin
              fail($sformatf("request %0d: overrun not flagged", frame.id));
            end
          end
        end

        // Check order and tags
        if (fft_out_inverse != frame_inverse) fail("inverse flag changed inside a frame");
        if (fft_out_search != (!frame_inverse && frame.plan.search)) begin
          fail("search flag does not match the frame");
        end
        if (fft_out_bin != 9'(bit_reverse9(frame_index / 2)) || fft_out_ant != frame_index[0]) begin
          fail($sformatf(
               "output %0d: bin %0d antenna %0d out of order", frame_index, fft_out_bin, fft_out_ant
               ));
        end
        if (fft_out_last != (frame_index == 2 * POINTS - 1)) fail("last flag misplaced");
        if (frame_index < 2) begin
          exponent_seen[fft_out_ant] = int'($signed(fft_out_exp));
        end else if (int'($signed(fft_out_exp)) != exponent_seen[fft_out_ant]) begin
          fail("exponent changed inside a frame");
        end
        if (frame_inverse) begin
          if (fft_out_overrun) fail("overrun flag on an inverse transform");
        end else begin
          int shift;
          shift = fft_out_ant ? frame.plan.shift1 : frame.plan.shift0;
          if (fft_out_overrun && fft_out_exp != 6'(5 - shift)) fail("overrun exponent wrong");
          if (fft_out_bank != 1'(frame.plan.bank) || fft_out_sym != 4'(frame.plan.sym)
              || fft_out_gain != 5'(frame.plan.gain)) begin
            fail($sformatf("request %0d: output tags wrong", frame.id));
          end
        end
        out_re[fft_out_ant][fft_out_bin] = int'($signed(fft_out_re));
        out_im[fft_out_ant][fft_out_bin] = int'($signed(fft_out_im));
        frame_index++;

        // Finish a frame
        if (fft_out_last) begin
          check_frame();
          in_frame = 1'b0;
          if (!frame_inverse) begin
            longint first;
            longint last;
            first = frame_first_cycle - frame.accept_cycle;
            last  = cycle - frame.accept_cycle;
            if (!fft_out_overrun) begin
              longint complete;
              complete = cycle - write_cycle[(frame.plan.start+POINTS-1)%HISTORY];
              if (frame.plan.search) begin
                if (complete > search_latency_max) search_latency_max = complete;
              end else begin
                if (complete > data_latency_max) data_latency_max = complete;
                if (data_latency_limit > 0 && complete > data_latency_limit) begin
                  fail($sformatf(
                       "request %0d: last output %0d cycles after its window, limit %0d",
                       frame.id,
                       complete,
                       data_latency_limit
                       ));
                end
              end
            end
            if (frame.plan.late) begin
              longint wait_cycles;
              wait_cycles = frame_first_cycle - (frame_before_first > frame.accept_cycle ?
                                                 frame_before_first : frame.accept_cycle);
              frames_late++;
              if (wait_cycles > late_first_max) late_first_max = wait_cycles;
              if (wait_cycles > LATE_FIRST_LIMIT) begin
                fail($sformatf(
                     "late search request %0d: first output %0d cycles after it could start, limit %0d",
                     frame.id,
                     wait_cycles,
                     LATE_FIRST_LIMIT
                     ));
              end
            end
            if (!fft_out_overrun) begin
              if (first < latency_first_min) latency_first_min = first;
              if (first > latency_first_max) latency_first_max = first;
              if (last < latency_last_min) latency_last_min = last;
              if (last > latency_last_max) latency_last_max = last;
            end
            $display(
                "[%0d] %srequest %0d done: sym %0d start %0d shifts %0d/%0d%s, first output %0d, last %0d cycles after acceptance",
                cycle, frame.plan.search ? "search " : "", frame.id, frame.plan.sym,
                frame.plan.start, frame.plan.shift0, frame.plan.shift1,
                fft_out_overrun ? " overrun" : "", first, last);
            done_due = 1'b1;
            done_frame = frame;
            done_overrun = fft_out_overrun;
          end else begin
            $display("[%0d] inverse %0d done", cycle, frame_inverse_id);
          end
        end
      end
    end
  end

  // Largest window age at which a forward request starts without overrun
  int largest_age = 0;
  int largest_search_age = 0;
  bit show_starts = 1'b0;
  initial show_starts = $test$plusargs("starts");
  int search_gaps = 0;
  always @(posedge clk) begin
    if (rst_n && u_dut.u_sched.fft_forward_go && !u_dut.u_sched.fft_head_overrun) begin
      if (int'(u_dut.u_sched.fft_age) > largest_age) largest_age = int'(u_dut.u_sched.fft_age);
    end
    if (rst_n && u_dut.u_sched.fft_search_go && !u_dut.u_sched.fft_search_overrun) begin
      if (int'(u_dut.u_sched.fft_search_age) > largest_search_age)
        largest_search_age = int'(u_dut.u_sched.fft_search_age);
    end

    if (rst_n && show_starts && u_dut.u_sched.fft_forward_go)
      $display("[%0d] start data, age %0d", cycle, u_dut.u_sched.fft_age);
    if (rst_n && show_starts && u_dut.u_sched.fft_search_go)
      $display("[%0d] start search, age %0d", cycle, u_dut.u_sched.fft_search_age);
    if (rst_n && show_starts && u_dut.u_feed.fft_load_dummy) $display("[%0d] flush", cycle);

    // Count the cycles in which a search frame waits for a word after its first token
    if (rst_n && u_dut.u_feed.fft_active && !u_dut.u_feed.fft_dummy && u_dut.u_feed.fft_frame[21]
        && !u_dut.u_feed.fft_frame[20] && u_dut.u_feed.fft_count != 10'd0
        && !u_dut.u_feed.fft_emit) begin
      search_gaps++;
    end
  end

  // Idle must fall while work is outstanding
  int busy_cycles = 0;
  always @(posedge clk) begin
    if (rst_n && !seq_srst && (forward.size() > 0 || searches.size() > 0 || in_frame || done_due)) begin
      busy_cycles <= busy_cycles + 1;
      if (busy_cycles > 2 && fft_idle) fail("idle while work is outstanding");
    end else begin
      busy_cycles <= 0;
    end
  end

  // Stimulus plans
  function automatic plan_t new_plan(longint start, int sym, int adv, longint issue_at);
    plan_t item;
    item.start = start;
    item.sym = sym;
    item.bank = $urandom_range(1, 0);
    item.adv = adv;
    item.gain = $urandom_range(31, 0);
    item.shift_mode = SHIFT_PEAK;
    item.shift0 = 0;
    item.shift1 = 0;
    item.issue_at = issue_at;
    item.overrun = OVERRUN_NO;
    item.search = 1'b0;
    item.late = 1'b0;
    item.rot_inc = 0;
    item.rot_offset = 0;
    return item;
  endfunction

  // Derotation increment of a candidate, (cfo << 11) minus the NCO increment
  function automatic int unsigned candidate_inc(int kind);
    int cfo;
    int nco;
    if (kind == 0) return $urandom();
    cfo = $urandom_range(20480, 0) - 10240;
    nco = $urandom_range(16384, 0) - 8192;
    return 32'(cfo <<< 11) - 32'(nco <<< 11);
  endfunction

  // Four windows of each candidate, candidate c at pss_first[c], slot 4 c + s
  function automatic void add_search_burst(longint pss_first[4], int bank, int overrun_every);
    int unsigned inc[4];
    int adv;
    adv = $urandom_range(36, 0);
    for (int c = 0; c < 4; c++) inc[c] = candidate_inc(c);
    for (int symbol = 0; symbol < 4; symbol++) begin
      for (int c = 0; c < 4; c++) begin
        plan_t  item;
        longint start;
        start = pss_first[c] + 548 * symbol - adv;
        item = new_plan(start, 4 * c + symbol, adv, start + POINTS - $urandom_range(36, 0));
        item.bank = bank;
        item.search = 1'b1;
        item.rot_inc = inc[c];
        item.rot_offset = 548 * symbol;
        if (overrun_every > 0 && (4 * c + symbol) % overrun_every == 1) begin
          item.issue_at = start + SERVE_LIMIT + 1 + $urandom_range(200, 0);
          item.overrun  = OVERRUN_YES;
        end
        plan.push_back(item);
      end
    end
  endfunction

  // Late search requests, each followed by a search request in time. Their ages give a
  // 16-bit age that reads as not started (100,000 and 32,768 samples), as not complete
  // (66,000), and as in time (600 and 1,000), and one just past the limit (1,537).
  function automatic void add_late_searches(longint first);
    int ages[6] = '{100000, 32768, 66000, 1000, 600, 1537};
    longint issue[6];
    issue[0] = first + useful_start(3) + 100;
    issue[1] = first + useful_start(9) + 300;
    issue[2] = first + SLOT_SAMPLES + 1500;
    issue[3] = first + SLOT_SAMPLES + useful_start(10);
    issue[4] = first + 2 * SLOT_SAMPLES + useful_start(9) + 700;
    issue[5] = first + 2 * SLOT_SAMPLES + useful_start(13);
    for (int index = 0; index < 6; index++) begin
      plan_t item;
      plan_t beside;
      item = new_plan(issue[index] - ages[index], 2 * index, 0, issue[index]);
      item.bank = 1;
      item.search = 1'b1;
      item.late = 1'b1;
      item.overrun = OVERRUN_YES;
      item.shift_mode = SHIFT_FIXED;
      item.shift0 = index % 4;
      item.shift1 = 3 - index % 4;
      item.rot_inc = candidate_inc(1);
      item.rot_offset = 548 * (index % 4);
      plan.push_back(item);
      beside = new_plan(issue[index] - POINTS - 8, 2 * index + 1, 0, issue[index] + 1);
      beside.bank = 1;
      beside.search = 1'b1;
      beside.rot_inc = candidate_inc(1);
      beside.rot_offset = 548 * (index % 4);
      plan.push_back(beside);
    end
    plan.sort() with (item.issue_at);
  endfunction

  // Full slots of data windows without inverse streams
  function automatic void add_data_slots(int count, longint first);
    for (int slot = 0; slot < count; slot++) begin
      for (int sym = 0; sym < 14; sym++) begin
        longint start;
        int adv;
        adv   = $urandom_range(36, 0);
        start = first + slot * SLOT_SAMPLES + useful_start(sym) - adv;
        plan.push_back(new_plan(start, sym, adv, start + POINTS - $urandom_range(36, 0)));
      end
    end
  endfunction

  // Search bursts beside three slots of data: four candidates at one timing on symbols 2 to
  // 5, four spread candidates, and four at one timing on symbols 8 to 11
  function automatic void add_search_load(longint first, int overrun_every);
    longint pss_first[4];
    for (int c = 0; c < 4; c++) pss_first[c] = first + useful_start(2);
    add_search_burst(pss_first, 0, overrun_every);
    pss_first[0] = first + SLOT_SAMPLES + 300;
    pss_first[1] = first + SLOT_SAMPLES + 420;
    pss_first[2] = first + SLOT_SAMPLES + 1900;
    pss_first[3] = first + SLOT_SAMPLES + 2700;
    add_search_burst(pss_first, 1, overrun_every);
    for (int c = 0; c < 4; c++) pss_first[c] = first + 2 * SLOT_SAMPLES + useful_start(8);
    add_search_burst(pss_first, 0, overrun_every);
    plan.sort() with (item.issue_at);
  endfunction

  // Windows one symbol apart, issued up to 36 samples before they complete
  function automatic longint add_symbols(int count, longint first, int shift_mode);
    longint start = first;
    for (int index = 0; index < count; index++) begin
      plan_t item;
      int sym;
      int adv;
      sym = index % 14;
      adv = $urandom_range(36, 0);
      item = new_plan(start, sym, adv, start + POINTS - $urandom_range(36, 0));
      item.shift_mode = shift_mode;
      plan.push_back(item);
      start += 512 + cp_length((index + 1) % 14) + $urandom_range(40, 0);
    end
    return start;
  endfunction

  // Add a burst of close windows
  function automatic longint add_burst(int count, longint first, int spacing);
    longint issue;
    issue = first + (count - 1) * spacing + POINTS;
    for (int index = 0; index < count; index++) begin
      plan.push_back(new_plan(
                     first + index * spacing, $urandom_range(13, 0), $urandom_range(36, 0), issue));
    end
    return issue;
  endfunction

  // Full slots of 14 symbol windows, and one inverse stream per slot that
  // starts one sample before a window completes

  function automatic void add_slots(int count, longint first, int inverse_symbol);
    for (int slot = 0; slot < count; slot++) begin
      for (int sym = 0; sym < 14; sym++) begin
        longint start;
        int adv;
        adv   = $urandom_range(36, 0);
        start = first + slot * SLOT_SAMPLES + useful_start(sym) - adv;
        plan.push_back(new_plan(start, sym, adv, start + POINTS - $urandom_range(36, 0)));
        if (sym == (inverse_symbol + 5 * slot) % 14) inverse_plan.push_back(start + POINTS - 1);
      end
    end
  endfunction

  function automatic void set_content(int setting, int ant, real amp, int bin, int noise);
    content_kind[setting][ant] = CONTENT_TONE;
    tone_amp[setting][ant] = amp;
    tone_bin[setting][ant] = bin;
    tone_phase[setting][ant] = real'($urandom_range(6283, 0)) / 1000.0;
    noise_amp[setting][ant] = noise;
  endfunction

  // Ten windows, five on each side of the content switch at sample 6000
  function automatic void add_switch_windows();
    longint start = 600;
    switch_index = 6000;
    for (int index = 0; index < 10; index++) begin
      plan.push_back(new_plan(start, index, $urandom_range(36, 0), start + POINTS + 20));
      start += index == 4 ? 6000 - start + 40 : 1000;
    end
  endfunction

  function automatic void configure();
    longint start;
    for (int setting = 0; setting < 2; setting++) begin
      set_content(setting, 0, 400.0, $urandom_range(511, 0), 3000);
      set_content(setting, 1, 250.0, $urandom_range(511, 0), 1200);
    end
    case (test)
      "forward": begin
        void'(add_symbols(10, 600, SHIFT_PEAK));
      end
      "bitexact": begin
        start = add_symbols(10, 600, SHIFT_RANDOM);
        void'(add_symbols(6, start, SHIFT_PEAK));
        inverse_plan.push_back(2000);
        inverse_plan.push_back(4000);
        inverse_plan.push_back(start);
      end
      "antennas": begin
        set_content(0, 0, 250.0, 37, 0);
        set_content(0, 1, 0.0, 0, 600);
        set_content(1, 0, 0.0, 0, 200);
        set_content(1, 1, 60.0, 300, 0);
        switch_index = 6000;
        start = 600;
        for (int index = 0; index < 8; index++) begin
          plan_t item;
          item = new_plan(start, index, 8, start + POINTS + 20);
          item.shift_mode = SHIFT_FIXED;
          item.shift0 = 1 + index % 3;
          item.shift1 = 5 - index % 3;
          plan.push_back(item);
          start += index == 3 ? 6000 - start + 40 : 700;
        end
      end
      "narrow": begin
        // One RB on one antenna and two on the other at full scale, then swapped
        set_table(0, 0, $urandom_range(138, 0) - 150, 12, 32767.0);
        set_table(0, 1, $urandom_range(126, 0) - 150, 24, 32767.0);
        set_table(1, 0, $urandom_range(126, 0), 24, 32767.0);
        set_table(1, 1, $urandom_range(138, 0), 12, 32767.0);
        add_switch_windows();
      end
      "tone": begin
        // A full-scale tone on antenna 0 and then on antenna 1, the other quiet
        set_content(0, 0, 32767.0, $urandom_range(511, 0), 0);
        set_content(0, 1, 0.0, 0, 100);
        set_content(1, 0, 0.0, 0, 100);
        set_content(1, 1, 32767.0, $urandom_range(511, 0), 0);
        tone_phase[0][0] = 3.14159265358979 / 4.0;
        add_switch_windows();
      end
      "sqnr": begin
        // Full allocation at a high and a low level
        set_table(0, 0, -150, 300, 20000.0);
        set_table(0, 1, -150, 300, 9000.0);
        set_table(1, 0, -150, 300, 2500.0);
        set_table(1, 1, -150, 300, 28000.0);
        measure_sqnr = 1'b1;
        sqnr_floor   = 63.8;
        add_switch_windows();
      end
      "inverse": begin
        start = add_symbols(8, 600, SHIFT_PEAK);
        for (int index = 0; index < 6; index++) inverse_plan.push_back(900 + index * 650);
        inverse_plan.push_back(start + 200);
        inverse_stall = 50;
      end
      "backtoback", "stall": begin
        start = 600;
        for (int burst = 0; burst < 3; burst++) begin
          start = add_burst(6, start, 60) + $urandom_range(400, 0);
        end
        void'(add_burst(4, start, 0));
        if (test == "stall") begin
          gap_min = 8;
          gap_max = 8;
        end
      end
      "overrun": begin
        start = 600;
        for (int index = 0; index < 8; index++) begin
          plan_t item;
          if (index % 2 == 1) begin
            item = new_plan(start, index, 0, start + SERVE_LIMIT + 1 + $urandom_range(300, 0));
            item.overrun = OVERRUN_YES;
          end else begin
            item = new_plan(start, index, 0, start + POINTS);
          end
          plan.push_back(item);
          start = item.issue_at + 100;
        end
      end
      "interleave8", "interleave10": begin
        add_slots(3, 600, 2);
        inverse_stall = 0;
        gap_min = test == "interleave8" ? 8 : 10;
        gap_max = gap_min;
      end
      "search8", "search10": begin
        add_data_slots(3, 600);
        if (test == "search10") begin
          for (int slot = 0; slot < 3; slot++) begin
            inverse_plan.push_back(600 + slot * SLOT_SAMPLES + useful_start((4 + 5 * slot) % 14
                                   ) + 511);
          end
        end else begin
          // At most one search frame or one flush ahead of a data window, and reader drain
          data_latency_limit = 3200;
        end
        add_search_load(600, 0);
        inverse_stall = 0;
        gap_min = test == "search8" ? 8 : 10;
        gap_max = gap_min;
      end
      "search_overrun": begin
        add_data_slots(3, 600);
        add_search_load(600, 3);
      end
      "search_late": begin
        add_data_slots(3, 600);
        add_search_load(600, 0);
        add_late_searches(600);
      end
      "search_srst", "search_hwreset": begin
        add_data_slots(2, 600);
        add_search_load(600, 0);
      end
      "cp": begin
        start = 600;
        for (int index = 0; index < 28; index++) begin
          int adv;
          adv = index < 14 ? (index % 2 == 0 ? 0 : 36) :
              index < 24 ? $urandom_range(36, 0) : 36 + index - 23;
          plan.push_back(new_plan(start, index % 14, adv, start + POINTS));
          start += 560;
        end
      end
      "srst", "hwreset": begin
        start = add_symbols(6, 600, SHIFT_PEAK);
        inverse_plan.push_back(1500);
        inverse_plan.push_back(start + 100);
        void'(add_symbols(4, start, SHIFT_PEAK));
      end
      "random": begin
        start = 600;
        for (int group = 0; group < 8; group++) begin
          case ($urandom_range(
              3, 0
          ))
            0: start = add_symbols(3, start, SHIFT_RANDOM);
            1: start = add_burst(4, start, $urandom_range(100, 20)) + 50;
            2: begin
              plan_t item;
              item = new_plan(
                  start,
                  $urandom_range(
                      13, 0
                  ),
                  $urandom_range(
                      36, 0
                  ),
                  start + SERVE_LIMIT - 200 + $urandom_range(
                      400, 0)
              );
              item.overrun = item.issue_at - item.start > SERVE_LIMIT ? OVERRUN_YES : OVERRUN_EITHER;
              plan.push_back(item);
              start = item.issue_at + 50;
            end
            default: begin
              inverse_plan.push_back(start + 300);
              start = add_symbols(2, start, SHIFT_PEAK);
            end
          endcase
        end
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test);
        $fatal(1, "unknown test");
      end
    endcase
  endfunction

  // Resets in mid-traffic
  task automatic reset_in_traffic(bit hardware);
    int accepted;
    while (!((forward.size() > 0 || searches.size() > 0) && in_frame)) @(posedge clk);
    repeat ($urandom_range(300, 20)) @(posedge clk);
    if (hardware)
      $display(
          "[%0d] hardware reset with %0d data and %0d search requests outstanding",
          cycle,
          forward.size(),
          searches.size()
      );
    else
      $display(
          "[%0d] soft reset with %0d data and %0d search requests outstanding",
          cycle,
          forward.size(),
          searches.size()
      );

    // Present a request with a complete window during the reset
    if (hardware) begin
      #2 rst_n = 1'b0;
      plan.push_front(new_plan(longint'(seq_count) - POINTS - 40, 3, 10, 0));
      repeat (3) @(posedge clk);
      #1 rst_n = 1'b1;
      accepted = request_id;
      repeat (2) @(posedge clk);
    end else begin
      seq_srst <= 1'b1;
      plan.push_front(new_plan(longint'(seq_count) - POINTS - 40, 3, 10, 0));
      repeat (2) @(posedge clk);
      seq_srst <= 1'b0;
      accepted = request_id;
      @(posedge clk);
    end

    // Expect it taken in the first cycle the unit can take it
    @(negedge clk);
    if (request_id == accepted) begin
      fail("request not accepted right after the reset");
    end else begin
      $display("[%0d] request accepted right after the reset", cycle);
    end
  endtask

  // Main sequence
  initial begin
    longint stop_at;
    if (!$value$plusargs("test=%s", test)) test = "forward";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    bit_exact = $test$plusargs("bitexact");
    void'($urandom(seed));
    $display("tb_fft: test %s, seed %0d, bit-exact check %s", test, seed, bit_exact ? "on" : "off");
    configure();
    $display("tb_fft: %0d requests and %0d inverse streams planned", plan.size(),
             inverse_plan.size());

    // Assert reset with an edge before the first clock, then release it
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    writer_on = 1'b1;

    if (test == "srst") reset_in_traffic(1'b0);
    if (test == "hwreset") reset_in_traffic(1'b1);
    if (test == "search_srst" || test == "search_hwreset") begin
      // Reset while search windows are queued behind a data window
      while (!(searches.size() > 1 && in_frame && u_dut.u_sched.fft_read_search)) @(posedge clk);
      reset_in_traffic(test == "search_hwreset");
    end

    // Wait for every planned transform to leave
    while (!(plan.size() == 0 && inverse_plan.size() == 0 && !inverse_active && !chest_ifft_valid
             && forward.size() == 0 && searches.size() == 0 && inverse_expected.size() == 0
             && !in_frame && !done_due
             && !seq_fft_req_valid)) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (!fft_idle) fail("not idle after the last transform");
    if (reads_seen != reads_expected) begin
      fail($sformatf("%0d buffer reads, expected %0d", reads_seen, reads_expected));
    end

    $display("tb_fft: %0d forward, %0d overrun and %0d inverse transforms checked, %0d CP sums",
             frames_forward, frames_overrun, frames_inverse, cp_checked);
    if (frames_search > 0) begin
      $display("tb_fft: %0d search transforms checked, worst derotation error %.3f of its bound",
               frames_search, worst_derotation);
      $display("tb_fft: derotated samples %.1f dB above their error from the exact rotation",
               10.0 * $log10(derotation_signal / derotation_noise));
      $display("tb_fft: largest search window age at a start %0d samples, %0d token gaps",
               largest_search_age, search_gaps);
      $display("tb_fft: last output after the window, data %0d and search %0d cycles at most",
               data_latency_max, search_latency_max);
    end
    if (frames_late > 0) begin
      $display("tb_fft: %0d late search requests, first output at most %0d cycles after it could start",
               frames_late, late_first_max);
    end
    $display("tb_fft: worst error %.2f LSB (bound %.2f), worst RMS error %.3f LSB", worst_error,
             worst_bound, worst_rms);
    $display(
        "tb_fft: largest output magnitude %.1f, output shifts 0 to 5 used %0d %0d %0d %0d %0d %0d times",
        largest_output, shift_counts[0], shift_counts[1], shift_counts[2], shift_counts[3],
        shift_counts[4], shift_counts[5]);
    if (sqnr_count > 0) begin
      $display(
          "tb_fft: full-allocation SQNR mean %.2f dB, minimum %.2f dB over %0d antenna transforms",
          sqnr_sum / real'(sqnr_count), sqnr_min, sqnr_count);
    end
    if (measure_sqnr && sqnr_count == 0) fail("no SQNR measured");
    if (bit_exact)
      $display("tb_fft: %0d antenna transforms bit-exact with the model", frames_exact);
    if (latency_first_max > 0) begin
      $display(
          "tb_fft: latency from acceptance, first output %0d to %0d, last output %0d to %0d cycles",
          latency_first_min, latency_first_max, latency_last_min, latency_last_max);
    end
    if (done_interval_max > 0) begin
      $display("tb_fft: completion interval %0d to %0d cycles", done_interval_min,
               done_interval_max);
    end
    $display("tb_fft: %0d buffer reads", reads_seen);
    $display("tb_fft: largest window age at a start %0d samples, overrun above %0d", largest_age,
             SERVE_LIMIT);
    if (frames_forward + frames_overrun + frames_inverse == 0) fail("no transform checked");

    if (errors == 0) begin
      $display("TEST PASSED: %s after %0d cycles", test, cycle);
      $finish;
    end else begin
      $display("TEST FAILED: %s, %0d errors", test, errors);
      $fatal(1, "test failed");
    end
  end

endmodule

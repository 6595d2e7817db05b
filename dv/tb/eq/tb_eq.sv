// Equalizer unit testbench

`timescale 1ns / 100ps

module tb_eq;

  `include "snp_model_dpi.svh"

  import tb_complex_pkg::*;

  localparam int CTX = 6;
  localparam int SYMBOLS = 14;
  localparam int SC = 300;
  localparam int TAGS = 16;
  // CELL register word: identity in bits 9:0, carrier offset 0
  int cell_word = 0;
  localparam real AMPLITUDE = 7000.0;
  localparam real PI = 3.14159265358979;

  // Sink modes
  localparam int SINK_OPEN = 0;
  localparam int SINK_RANDOM = 1;
  localparam int SINK_HOLD = 2;
  localparam int SINK_ONE_IN_FOUR = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycles = 0;
  longint max_cycles = 2000000;
  int errors = 0;
  string test = "pdsch_one";

  always #5 clk = ~clk;

  // Stop a hung run
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (max_cycles > 0 && cycles > max_cycles) begin
      $display("ERROR watchdog expired after %0d cycles", cycles);
      $display(
          "ERROR state: scan %0h active %b outstanding %0d written %07h ready %021h rs %0d/%0d",
          u_eq.u_scan.scan_state, u_eq.u_scan.scan_active, u_eq.u_scan.scan_outstanding,
          grid_written, chest_est_ready, rs_wait, rs_list.size());
      $display("TEST FAILED");
      $finish;
    end
  end

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR @%0d %s", cycles, message);
  endtask

  // Unit under test
  logic         srst_drive = 1'b0;
  logic         srst_pulse = 1'b0;
  wire          seq_srst = srst_drive || srst_pulse;
  logic         seq_job_valid = 1'b0;
  logic [  2:0] seq_job_ctx = '0;
  logic         seq_job_bank = 1'b0;
  logic         seq_job_late = 1'b0;
  logic [191:0] seq_job_desc = '0;
  logic [ 27:0] grid_written = '0;
  logic         eq_grid_req;
  logic         eq_grid_bank;
  logic [  3:0] eq_grid_sym;
  logic [  8:0] eq_grid_sc;
  logic         grid_eq_gnt;
  logic         grid_eq_rvalid = 1'b0;
  logic [ 63:0] grid_eq_rdata = '0;
  logic [  5:0] grid_eq_rexp0 = '0;
  logic [  5:0] grid_eq_rexp1 = '0;
  logic         grid_eq_rflag = 1'b0;
  logic         eq_rs_start;
  logic [191:0] eq_rs_desc;
  logic [  3:0] eq_rs_sym;
  logic         rs_data_valid = 1'b0;
  logic         eq_rs_ready;
  logic [  8:0] rs_data_sc = '0;
  logic         rs_data_last = 1'b0;
  logic         rs_data_empty = 1'b0;
  logic [ 83:0] chest_est_ready = '0;
  logic [ 83:0] chest_est_early = '0;
  logic [  8:0] chest_est_fill = '0;
  logic [ 35:0] chest_ctx_exp = '0;
  logic         eq_est_req;
  logic [  2:0] eq_est_ctx;
  logic [  3:0] eq_est_sym;
  logic [  8:0] eq_est_sc;
  logic         chest_est_rvalid = 1'b0;
  logic [127:0] chest_est_rdata = '0;
  logic [ 23:0] chest_est_noise = '0;
  logic         eq_sym_done;
  logic [  2:0] eq_sym_done_ctx;
  logic [  3:0] eq_sym_done_sym;
  logic         eq_job_done;
  logic [  2:0] eq_job_done_ctx;
  logic         eq_job_done_flagged;
  logic         eq_closing;
  logic [  7:0] cfg_llr_scale = 8'd16;
  logic         axis_tvalid;
  logic         axis_tready = 1'b0;
  logic [ 63:0] axis_tdata;
  logic [  7:0] axis_tkeep;
  logic [  3:0] axis_tid;
  logic [ 15:0] axis_tuser;
  logic         axis_tlast;
  logic         eq_idle;

  // Gate the unit clock on its own idle, as snp_seq does. The gate is open in
  // hardware reset, because GATE_CFG.GATING resets to zero.
  logic         eq_clk;
  logic         srst_open = 1'b0;
  wire          eq_gate = !eq_idle || seq_job_valid || seq_srst || srst_open || !rst_n;

  always @(posedge clk) srst_open <= seq_srst;

  snp_clk_gate u_gate_eq (
      .clk    (clk),
      .en     (eq_gate),
      .test_en(1'b0),
      .gclk   (eq_clk)
  );

  snp_eq u_eq (
      .clk                (eq_clk),
      .rst_n              (rst_n),
      .test_en            (1'b0),
      .seq_srst           (seq_srst),
      .seq_job_valid      (seq_job_valid),
      .seq_job_ctx        (seq_job_ctx),
      .seq_job_bank       (seq_job_bank),
      .seq_job_late       (seq_job_late),
      .seq_job_desc       (seq_job_desc),
      .grid_written       (grid_written),
      .eq_grid_req        (eq_grid_req),
      .eq_grid_bank       (eq_grid_bank),
      .eq_grid_sym        (eq_grid_sym),
      .eq_grid_sc         (eq_grid_sc),
      .grid_eq_gnt        (grid_eq_gnt),
      .grid_eq_rvalid     (grid_eq_rvalid),
      .grid_eq_rdata      (grid_eq_rdata),
      .grid_eq_rexp0      (grid_eq_rexp0),
      .grid_eq_rexp1      (grid_eq_rexp1),
      .grid_eq_rflag      (grid_eq_rflag),
      .eq_rs_start        (eq_rs_start),
      .eq_rs_desc         (eq_rs_desc),
      .eq_rs_sym          (eq_rs_sym),
      .rs_data_valid      (rs_data_valid),
      .eq_rs_ready        (eq_rs_ready),
      .rs_data_sc         (rs_data_sc),
      .rs_data_last       (rs_data_last),
      .rs_data_empty      (rs_data_empty),
      .chest_est_ready    (chest_est_ready),
      .chest_est_early    (chest_est_early),
      .chest_est_fill     (chest_est_fill),
      .chest_ctx_exp      (chest_ctx_exp),
      .eq_est_req         (eq_est_req),
      .eq_est_ctx         (eq_est_ctx),
      .eq_est_sym         (eq_est_sym),
      .eq_est_sc          (eq_est_sc),
      .chest_est_rvalid   (chest_est_rvalid),
      .chest_est_rdata    (chest_est_rdata),
      .chest_est_noise    (chest_est_noise),
      .eq_sym_done        (eq_sym_done),
      .eq_sym_done_ctx    (eq_sym_done_ctx),
      .eq_sym_done_sym    (eq_sym_done_sym),
      .eq_job_done        (eq_job_done),
      .eq_job_done_ctx    (eq_job_done_ctx),
      .eq_job_done_flagged(eq_job_done_flagged),
      .eq_closing         (eq_closing),
      .cfg_llr_scale      (cfg_llr_scale),
      .axis_tvalid        (axis_tvalid),
      .axis_tready        (axis_tready),
      .axis_tdata         (axis_tdata),
      .axis_tkeep         (axis_tkeep),
      .axis_tid           (axis_tid),
      .axis_tuser         (axis_tuser),
      .axis_tlast         (axis_tlast),
      .eq_idle            (eq_idle)
  );

  // Slot and job bookkeeping
  typedef int desc_t[6];

  typedef struct {
    logic [63:0] data;
    logic [7:0]  keep;
    logic [3:0]  id;
    logic [15:0] user;
    logic        last;
  } beat_t;

  typedef struct {
    desc_t desc;
    int    ctx;
    int    bank;
    int    slot;
    bit    late;
    bit    dispatched;
    bit    done;
    bit    flagged;
    int    beats;
    int    tag;
  } job_t;

  job_t           jobs                    [   $];
  int             slot_bank               [   $];
  int             slot_jobs               [   $] [      $];
  bit             slot_open               [   $];
  bit             bank_busy               [   2];
  int             ctx_job                 [ CTX];
  bit             ctx_busy                [ CTX];

  // Several processes set the flags through these copies
  logic   [ 27:0] written_next = '0;
  logic   [ 83:0] ready_next = '0;
  logic   [ 83:0] early_next = '0;
  int             fill_next = 0;
  int             fill_index = -1;

  logic   [ 63:0] grid_mem                [   2] [SYMBOLS] [SC];
  int             grid_exp                [   2] [SYMBOLS] [ 2];
  bit             grid_overrun            [   2] [SYMBOLS];
  logic   [127:0] est_mem                 [ CTX] [SYMBOLS] [SC];
  int             noise_mem               [ CTX] [SYMBOLS];

  beat_t          expect_tag              [TAGS] [      $];
  int             tag_job                 [TAGS];
  beat_t          expect_order            [   $];
  int             expect_sym_done         [ CTX] [      $];
  longint         accepted = 0;
  longint         format1_checked = 0;
  real            worst_x = 0.0;
  real            worst_sinr = 0.0;
  bit             closed_form = 1'b0;
  int             writer_gap = 40;
  int             ready_percent = 20;
  int             early_percent = 0;
  longint         open_reads = 0;
  int             grant_percent = 70;
  int             sink_mode = SINK_RANDOM;
  int             overrun_sym = -1;
  real            noise_sigma = 0.03;
  bit             flat_channel = 1'b0;

  // Constellation levels per modulation
  function automatic real level(int modulation, int index);
    int  points = 1 << (modulation + 1);
    real norm;
    case (modulation)
      0: norm = $sqrt(2.0);
      1: norm = $sqrt(10.0);
      2: norm = $sqrt(42.0);
      default: norm = $sqrt(170.0);
    endcase
    return (2.0 * index - points + 1) / norm;
  endfunction

  function automatic real gauss();
    real sum = 0.0;
    for (int draw = 0; draw < 12; draw++) sum += $urandom_range(0, 1000000) / 1000000.0;
    return sum - 6.0;
  endfunction

  function automatic int field(int word, int lsb, int width);
    return (word >> lsb) & ((1 << width) - 1);
  endfunction

  // SSB subcarriers of an SSB job
  function automatic int ssb_first(desc_t desc);
    return 12 * field(desc[3], 14, 5) + field(desc[5], 18, 4);
  endfunction

  // PBCH data REs: SSB symbols 1 to 3 off the DMRS comb, around the SSS in symbol 2
  function automatic bit is_pbch_re(desc_t desc, int sym, int sc);
    int ssb_sym = sym - field(desc[0], 18, 4);
    int k = sc - ssb_first(desc);
    if (ssb_sym < 1 || ssb_sym > 3 || k < 0 || k >= 240) return 1'b0;
    if (ssb_sym == 2 && k >= 48 && k < 192) return 1'b0;
    return k % 4 != cell_word % 4;
  endfunction

  // Data-RE rule of the interface page
  function automatic bit is_data_re(desc_t desc, int sym, int sc);
    int kind = field(desc[0], 0, 2);
    int start = field(desc[0], 18, 4);
    int count = field(desc[0], 22, 4);
    int rb_start = field(desc[3], 14, 5);
    int rb_num = field(desc[3], 19, 5);
    int type2 = field(desc[3], 24, 1);
    int double_sym = field(desc[3], 25, 1);
    int nodata = field(desc[3], 26, 2);
    int positions = field(desc[4], 17, 14);
    int dmrs_symbols;
    int group;
    if (sym < start || sym >= start + count) return 1'b0;
    if (kind == 1) return is_pbch_re(desc, sym, sc);
    if (sc < 12 * rb_start || sc >= 12 * (rb_start + rb_num)) return 1'b0;
    if (kind == 2) return (sc % 4) != 1;
    dmrs_symbols = positions | (double_sym ? (positions << 1) : 0);
    if (!dmrs_symbols[sym]) return 1'b1;
    group = type2 ? (sc % 6) / 2 : sc % 2;
    return group >= nodata;
  endfunction

  function automatic desc_t make_desc(int kind, int tag, int modulation, bit two_layers, bit format,
                                      int start, int count, int rb_start, int rb_num, bit type2,
                                      bit double_sym, int nodata, int port, int positions,
                                      bit doppler);
    desc_t desc;
    desc[0] = kind | (int'(format) << 3) | (tag << 4) | (modulation << 8) |
        (int'(two_layers) << 10) | (int'(doppler) << 11) | (start << 18) | (count << 22);
    desc[1] = 1000;
    desc[2] = 0;
    desc[3] = 5 | (rb_start << 14) | (rb_num << 19) | (int'(type2) << 24) |
        (int'(double_sym) << 25) | (nodata << 26) | (port << 28);
    desc[4] = (tag * 97 + 11) | (positions << 17);
    desc[5] = 0;
    return desc;
  endfunction

  // PDSCH over the whole slot and carrier, DMRS on symbol 2
  function automatic desc_t full_pdsch(int tag, int modulation, bit two_layers);
    return make_desc(
        3,
        tag,
        modulation,
        two_layers,
        1'b0,
        0,
        14,
        0,
        25,
        1'b0,
        1'b0,
        2,
        0,
        14'b00000000000100,
        1'b0
    );
  endfunction

  function automatic desc_t make_pdcch(int tag, int start, int count, int rb_start, int rb_num,
                                       bit format);
    return make_desc(2, tag, 0, 1'b0, format, start, count, rb_start, rb_num, 1'b0, 1'b0, 0, 0, 0,
                     1'b0);
  endfunction

  function automatic desc_t make_ssb(int tag, int start, int rb_start, int k_ssb, int ssb_index,
                                     bit format, int modulation);
    desc_t desc;
    desc[0] = 1 | (int'(format) << 3) | (tag << 4) | (modulation << 8) | (start << 18) | (4 << 22);
    desc[1] = 1000;
    desc[2] = 0;
    desc[3] = 5 | (rb_start << 14) | (20 << 19);
    desc[4] = 0;
    desc[5] = (ssb_index << 14) | ((ssb_index >> 2) << 17) | (k_ssb << 18);
    return desc;
  endfunction

  // Channel of one slot
  complex_t channel_base [2][2];
  complex_t channel_slope[2][2];

  function automatic complex_t channel(int layer, int antenna, int sc);
    complex_t value = channel_base[layer][antenna];
    real angle = 2.0 * PI * sc / 300.0;
    if (!flat_channel) begin
      value.re += channel_slope[layer][antenna].re * $cos(
          angle
      ) - channel_slope[layer][antenna].im * $sin(
          angle
      );
      value.im += channel_slope[layer][antenna].re * $sin(
          angle
      ) + channel_slope[layer][antenna].im * $cos(
          angle
      );
    end
    return value;
  endfunction

  function automatic int saturate16(real value);
    int rounded = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
    if (rounded > 32767) return 32767;
    if (rounded < -32768) return -32768;
    return rounded;
  endfunction

  // Build one slot in the model and in the stand-ins, and the expected beats
  task automatic prepare_slot(int bank, desc_t descs[$], bit late[$], output int slot);
    complex_t symbol[SYMBOLS][SC][2];
    bit pilot[SYMBOLS][SC];
    int sc_list[300];
    real pilot_re[300];
    real pilot_im[300];
    int count;
    int status;
    int beat_words[6];
    int est[10];
    int ids[$];

    slot = slot_bank.size();
    slot_bank.push_back(bank);
    slot_open.push_back(1'b1);
    bank_busy[bank] = 1'b1;

    // Draw the channel
    for (int layer = 0; layer < 2; layer++) begin
      for (int antenna = 0; antenna < 2; antenna++) begin
        real angle = $urandom_range(0, 359) * PI / 180.0;
        real gain = $urandom_range(35, 70) / 100.0;
        channel_base[layer][antenna] = '{gain * $cos(angle), gain * $sin(angle)};
        angle = $urandom_range(0, 359) * PI / 180.0;
        gain = $urandom_range(0, 25) / 100.0;
        channel_slope[layer][antenna] = '{gain * $cos(angle), gain * $sin(angle)};
      end
    end

    // Random data everywhere, then DMRS of each job
    for (int sym = 0; sym < SYMBOLS; sym++) begin
      for (int sc = 0; sc < SC; sc++) begin
        pilot[sym][sc] = 1'b0;
        for (int layer = 0; layer < 2; layer++) begin
          symbol[sym][sc][layer] = '{
              level(3, $urandom_range(0, 15)),
              level(3, $urandom_range(0, 15))
          };
        end
      end
    end
    foreach (descs[index]) begin
      int  kind = field(descs[index][0], 0, 2);
      int  modulation = field(descs[index][0], 8, 2);
      int  layers = field(descs[index][0], 10, 1) + 1;
      int  start = field(descs[index][0], 18, 4);
      int  sym_count = field(descs[index][0], 22, 4);
      int  double_sym = field(descs[index][3], 25, 1);
      int  nodata = field(descs[index][3], 26, 2);
      int  port = field(descs[index][3], 28, 4);
      int  type2 = field(descs[index][3], 24, 1);
      int  span_first = kind == 1 ? ssb_first(descs[index]) : 0;
      int  span_end = kind == 1 ? span_first + 240 : SC;
      real boost;
      // PBCH data carries QPSK whatever MOD says
      if (kind == 1) modulation = 0;
      if (kind <= 2) boost = 1.0;
      else boost = $sqrt(real'(type2 != 0 ? nodata : (nodata > 2 ? 2 : nodata)));
      for (int sym = start; sym < start + sym_count; sym++) begin
        for (int sc = 0; sc < SC; sc++) begin
          if (is_data_re(descs[index], sym, sc)) begin
            for (int layer = 0; layer < 2; layer++) begin
              int points = 1 << (modulation + 1);
              symbol[sym][sc][layer] = layer < layers ?
              '{
                  level(modulation, $urandom_range(0, points - 1)),
                  level(modulation, $urandom_range(0, points - 1))
              }
              :
              '{0.0, 0.0};
            end
          end
        end
        if (snp_model_rs_is_dmrs_symbol(descs[index], sym) != 0) begin
          int second = 0;
          if (kind == 3 && double_sym != 0 && sym > 0 && field(
                  descs[index][4], 17 + sym - 1, 1
              ) != 0)
            second = 1;
          for (int sc = 0; sc < SC; sc++) begin
            if (!is_data_re(descs[index], sym, sc) && sc >= span_first && sc < span_end) begin
              symbol[sym][sc][0] = '{0.0, 0.0};
              symbol[sym][sc][1] = '{0.0, 0.0};
              pilot[sym][sc] = 1'b1;
            end
          end
          for (int layer = 0; layer < layers; layer++) begin
            status = snp_model_rs_dmrs_port(
                descs[index],
                cell_word,
                sym,
                second,
                port + layer,
                sc_list,
                pilot_re,
                pilot_im,
                count
            );
            if (status != SNP_MODEL_OK) fail($sformatf("rs_dmrs_port returned %0d", status));
            for (int entry = 0; entry < count; entry++) begin
              symbol[sym][sc_list[entry]][layer] = '{
                  boost * pilot_re[entry],
                  boost * pilot_im[entry]
              };
            end
          end
        end
      end
    end

    // Received grid with per-symbol exponents
    void'(snp_model_grid_clear());
    for (int sym = 0; sym < SYMBOLS; sym++) begin
      int exponent0 = $urandom_range(0, 3) - 1;
      int exponent1 = $urandom_range(0, 3) - 1;
      bit overrun = sym == overrun_sym;
      grid_exp[bank][sym][0]  = exponent0;
      grid_exp[bank][sym][1]  = exponent1;
      grid_overrun[bank][sym] = overrun;
      void'(snp_model_grid_put_exp(sym, exponent0, exponent1, int'(overrun)));
      for (int sc = 0; sc < SC; sc++) begin
        int stored[2][2];
        for (int antenna = 0; antenna < 2; antenna++) begin
          complex_t received = '{0.0, 0.0};
          real scale = AMPLITUDE / (2.0 ** (antenna == 0 ? exponent0 : exponent1));
          for (int layer = 0; layer < 2; layer++) begin
            complex_t h = channel(layer, antenna, sc);
            received.re += h.re * symbol[sym][sc][layer].re - h.im * symbol[sym][sc][layer].im;
            received.im += h.re * symbol[sym][sc][layer].im + h.im * symbol[sym][sc][layer].re;
          end
          received.re += noise_sigma * gauss();
          received.im += noise_sigma * gauss();
          stored[antenna][0] = saturate16(received.re * scale);
          stored[antenna][1] = saturate16(received.im * scale);
        end
        void'(snp_model_grid_put(sym, sc, stored[0][0], stored[0][1], stored[1][0], stored[1][1]));
        grid_mem[bank][sym][sc] = {
          16'(stored[1][1]), 16'(stored[1][0]), 16'(stored[0][1]), 16'(stored[0][0])
        };
      end
    end

    // Estimates and expected beats of every job
    foreach (descs[index]) begin
      job_t job;
      int   layers = field(descs[index][0], 10, 1) + 1;
      int   start = field(descs[index][0], 18, 4);
      int   sym_count = field(descs[index][0], 22, 4);
      int   rb_start = field(descs[index][3], 14, 5);
      int   rb_num = field(descs[index][3], 19, 5);
      int   sc_first;
      int   sc_end;
      int   beat_count;
      job.desc = descs[index];
      job.ctx  = -1;
      for (int ctx = 0; ctx < CTX; ctx++) begin
        if (!ctx_busy[ctx] && job.ctx < 0) job.ctx = ctx;
      end
      if (job.ctx < 0) fail("no free job context");
      ctx_busy[job.ctx] = 1'b1;
      ctx_job[job.ctx] = jobs.size();
      job.bank = bank;
      job.slot = slot;
      job.late = late[index];
      job.dispatched = 1'b0;
      job.done = 1'b0;
      job.flagged = 1'b0;
      job.tag = field(descs[index][0], 4, 4);
      status = snp_model_chest_run(descs[index], cell_word, 0, 0);
      if (status != SNP_MODEL_OK) fail($sformatf("chest_run returned %0d", status));
      chest_ctx_exp[6*job.ctx+:6] = 6'(snp_model_chest_exponent());
      if (field(descs[index][0], 0, 2) == 1) begin
        sc_first = ssb_first(descs[index]);
        sc_end   = sc_first + 240;
      end else begin
        sc_first = 12 * rb_start;
        sc_end   = 12 * (rb_start + rb_num);
      end
      for (int sym = start; sym < start + sym_count; sym++) begin
        for (int sc = sc_first; sc < sc_end; sc++) begin
          status = snp_model_chest_estimate(sym, sc, est);
          if (status != SNP_MODEL_OK) fail($sformatf("chest_estimate returned %0d", status));
          est_mem[job.ctx][sym][sc] = {
            16'(est[7]),
            16'(est[6]),
            16'(est[5]),
            16'(est[4]),
            16'(est[3]),
            16'(est[2]),
            16'(est[1]),
            16'(est[0])
          };
          if (layers == 1) est_mem[job.ctx][sym][sc][127:64] = '0;
          noise_mem[job.ctx][sym] = est[8];
        end
      end
      status = snp_model_eq_run(descs[index], cell_word, int'(cfg_llr_scale));
      if (status != SNP_MODEL_OK) fail($sformatf("eq_run returned %0d", status));
      beat_count = snp_model_eq_beat_count();
      job.beats  = beat_count;
      for (int beat_index = 0; beat_index < beat_count; beat_index++) begin
        beat_t beat;
        void'(snp_model_eq_beat(beat_index, beat_words));
        beat.data = {32'(beat_words[1]), 32'(beat_words[0])};
        beat.keep = 8'(beat_words[2]);
        beat.id   = 4'(beat_words[3]);
        beat.user = 16'(beat_words[4]);
        beat.last = beat_words[5] != 0;
        if (beat.user[0]) job.flagged = 1'b1;
        expect_tag[job.tag].push_back(beat);
      end
      tag_job[job.tag] = jobs.size();
      ids.push_back(jobs.size());
      jobs.push_back(job);
      $display(
          "[prepare] slot %0d bank %0d ctx %0d tag %0d type %0d mod %0d layers %0d format %0d symbols %0d-%0d RB %0d+%0d%s: %0d beats",
          slot, bank, job.ctx, job.tag, field(job.desc[0], 0, 2), field(job.desc[0], 8, 2), layers,
          field(job.desc[0], 3, 1), start, start + sym_count - 1, rb_start, rb_num,
          job.late ? " late" : "", beat_count);
    end
    slot_jobs.push_back(ids);

    // Order within the slot: symbol, then job in dispatch order
    for (int sym = 0; sym < SYMBOLS; sym++) begin
      foreach (ids[index]) begin
        if (!jobs[ids[index]].late) begin
          beat_t queue[$] = expect_tag[jobs[ids[index]].tag];
          foreach (queue[entry]) begin
            if (int'(queue[entry].user[5:2]) == sym) expect_order.push_back(queue[entry]);
          end
        end
      end
    end
  endtask

  // Dispatch one job
  // Last symbol that snp_eq scans, the last data symbol unless the job has none
  function automatic int last_scanned_sym(desc_t desc);
    int start = field(desc[0], 18, 4);
    int sym_count = field(desc[0], 22, 4);
    for (int sym = start + sym_count - 1; sym >= start; sym--) begin
      for (int sc = 0; sc < SC; sc++) if (is_data_re(desc, sym, sc)) return sym;
    end
    return start + sym_count - 1;
  endfunction

  task automatic dispatch(int id);
    int start = field(jobs[id].desc[0], 18, 4);
    int last = last_scanned_sym(jobs[id].desc);
    @(posedge clk);
    seq_job_valid <= 1'b1;
    seq_job_ctx   <= 3'(jobs[id].ctx);
    seq_job_bank  <= 1'(jobs[id].bank);
    seq_job_late  <= jobs[id].late;
    for (int word = 0; word < 6; word++) seq_job_desc[32*word+:32] <= jobs[id].desc[word];
    jobs[id].dispatched = 1'b1;
    for (int sym = start; sym <= last; sym++) expect_sym_done[jobs[id].ctx].push_back(sym);
    @(posedge clk);
    seq_job_valid <= 1'b0;
  endtask

  // Grid writer: symbols of a bank become written one after the other
  task automatic write_bank(int bank, int gap);
    for (int sym = 0; sym < SYMBOLS; sym++) begin
      repeat ($urandom_range(1, gap + 1)) @(posedge clk);
      if (!bank_busy[bank]) return;
      written_next[14*bank+sym] = 1'b1;
    end
  endtask

  // Drive the flags from one place
  always @(posedge clk) begin
    grid_written    <= written_next;
    chest_est_ready <= ready_next;
    chest_est_early <= early_next;
    chest_est_fill  <= 9'(fill_next);
  end

  // Estimate stand-in: a symbol of a dispatched job becomes ready after it is written
  // With +early_percent one written symbol at a time is first opened with a
  // fill that rises by one subcarrier every four cycles on average, as the
  // estimate stage of snp_chest writes it.
  always @(posedge clk) begin
    if (!rst_n || seq_srst) begin
      early_next = '0;
      fill_index = -1;
      fill_next  = 0;
    end else if (fill_index >= 0) begin
      if (!ctx_busy[fill_index/14] || ready_next[fill_index]) begin
        early_next[fill_index] = 1'b0;
        fill_index = -1;
      end else if (fill_next >= SC) begin
        early_next[fill_index] = 1'b0;
        ready_next[fill_index] = 1'b1;
        fill_index = -1;
      end else if ($urandom_range(0, 3) == 0) begin
        fill_next++;
      end
    end else if ($urandom_range(0, 99) < early_percent) begin
      for (int ctx = 0; ctx < CTX && fill_index < 0; ctx++) begin
        if (ctx_busy[ctx] && jobs[ctx_job[ctx]].dispatched && !jobs[ctx_job[ctx]].done) begin
          automatic int id = ctx_job[ctx];
          automatic int start = field(jobs[id].desc[0], 18, 4);
          automatic int sym_count = field(jobs[id].desc[0], 22, 4);
          for (int sym = start; sym < start + sym_count && fill_index < 0; sym++) begin
            if (grid_written[14*jobs[id].bank+sym] && !ready_next[14*ctx+sym]) begin
              fill_index = 14 * ctx + sym;
              fill_next = 0;
              early_next[fill_index] = 1'b1;
            end
          end
        end
      end
    end
    if (rst_n && !seq_srst) begin
      for (int ctx = 0; ctx < CTX; ctx++) begin
        if (ctx_busy[ctx] && jobs[ctx_job[ctx]].dispatched && !jobs[ctx_job[ctx]].done) begin
          automatic int id = ctx_job[ctx];
          automatic int start = field(jobs[id].desc[0], 18, 4);
          automatic int sym_count = field(jobs[id].desc[0], 22, 4);
          for (int sym = start; sym < start + sym_count; sym++) begin
            if (grid_written[14*jobs[id].bank+sym] && !ready_next[14*ctx+sym] &&
                !early_next[14*ctx+sym] && $urandom_range(
                    0, 99
                ) < ready_percent)
              ready_next[14*ctx+sym] = 1'b1;
          end
        end
      end
    end
  end

  // Grid read stand-in: random refusals, data three cycles after the grant
  logic        grant_allow = 1'b0;
  logic [14:0] grid_pipe            [2];
  logic [ 1:0] grid_pipe_valid = '0;

  assign grid_eq_gnt = eq_grid_req && grant_allow;

  always @(posedge clk) begin
    grant_allow <= $urandom_range(0, 99) < grant_percent;
    grid_pipe_valid <= rst_n ? {grid_pipe_valid[0], grid_eq_gnt} : 2'b00;
    grid_pipe[0] <= {eq_grid_bank, eq_grid_sym, 1'b0, eq_grid_sc};
    grid_pipe[1] <= grid_pipe[0];
    grid_eq_rvalid <= rst_n && grid_pipe_valid[1];
    if (grid_pipe_valid[1]) begin
      automatic int bank = grid_pipe[1][14];
      automatic int sym = grid_pipe[1][13:10];
      automatic int sc = grid_pipe[1][8:0];
      grid_eq_rdata <= grid_mem[bank][sym][sc];
      grid_eq_rexp0 <= 6'(grid_exp[bank][sym][0]);
      grid_eq_rexp1 <= 6'(grid_exp[bank][sym][1]);
      grid_eq_rflag <= grid_overrun[bank][sym];
    end else begin
      grid_eq_rdata <= {$urandom, $urandom};
    end
    if (rst_n && grid_eq_gnt && !grid_written[14*eq_grid_bank+eq_grid_sym])
      fail($sformatf(
           "grid read of bank %0d symbol %0d before it is written", eq_grid_bank, eq_grid_sym));
  end

  // Estimate read stand-in: data five cycles after the request
  logic [15:0] est_pipe[4];
  logic [3:0] est_pipe_valid = '0;

  always @(posedge clk) begin
    est_pipe_valid <= rst_n ? {est_pipe_valid[2:0], eq_est_req} : 4'b0000;
    est_pipe[0] <= {eq_est_ctx, eq_est_sym, eq_est_sc};
    est_pipe[1] <= est_pipe[0];
    est_pipe[2] <= est_pipe[1];
    est_pipe[3] <= est_pipe[2];
    chest_est_rvalid <= rst_n && est_pipe_valid[3];
    if (est_pipe_valid[3]) begin
      automatic int ctx = est_pipe[3][15:13];
      automatic int sym = est_pipe[3][12:9];
      automatic int sc = est_pipe[3][8:0];
      chest_est_rdata <= est_mem[ctx][sym][sc];
      chest_est_noise <= 24'(noise_mem[ctx][sym]);
    end else begin
      chest_est_rdata <= {$urandom, $urandom, $urandom, $urandom};
      chest_est_noise <= 24'($urandom);
    end
    if (rst_n && eq_est_req && !chest_est_ready[14*eq_est_ctx+eq_est_sym]) open_reads++;
    if (rst_n && eq_est_req && !chest_est_ready[14*eq_est_ctx+eq_est_sym] &&
        !(chest_est_early[14*eq_est_ctx+eq_est_sym] && eq_est_sc < chest_est_fill))
      fail($sformatf(
           "estimate read of context %0d symbol %0d subcarrier %0d before it is written",
           eq_est_ctx,
           eq_est_sym,
           eq_est_sc
           ));
  end

  // Data-RE list stand-in
  int rs_list[$];
  int rs_wait = -1;

  always @(posedge clk) begin
    if (!rst_n || seq_srst) begin
      rs_list.delete();
      rs_wait = -1;
      rs_data_valid <= 1'b0;
      rs_data_empty <= 1'b0;
    end else begin
      rs_data_empty <= 1'b0;
      if (rs_data_valid && eq_rs_ready) begin
        void'(rs_list.pop_front());
        rs_data_valid <= 1'b0;
        rs_wait = rs_list.size() > 0 ? ($urandom_range(0, 9) < 8 ? 0 : $urandom_range(1, 3)) : -1;
      end
      if (eq_rs_start) begin
        desc_t desc;
        if (rs_wait >= 0 || rs_list.size() > 0) fail("data-RE list started while one is open");
        for (int word = 0; word < 6; word++) desc[word] = eq_rs_desc[32*word+:32];
        rs_list.delete();
        for (int sc = 0; sc < SC; sc++) begin
          if (is_data_re(desc, int'(eq_rs_sym), sc)) rs_list.push_back(sc);
        end
        rs_wait = $urandom_range(0, 3);
        if (rs_list.size() == 0) rs_list.push_back(-1);
      end
      if (rs_wait == 0 && !(rs_data_valid && !eq_rs_ready)) begin
        if (rs_list[0] < 0) begin
          rs_list.delete();
          rs_data_empty <= 1'b1;
          rs_wait = -1;
        end else begin
          rs_data_valid <= 1'b1;
          rs_data_sc <= 9'(rs_list[0]);
          rs_data_last <= rs_list.size() == 1;
          rs_wait = -1;
        end
      end else if (rs_wait > 0) begin
        rs_wait--;
      end
    end
  end

  // Sink
  int hold_left = 0;

  always @(posedge clk) begin
    case (sink_mode)
      SINK_OPEN: axis_tready <= 1'b1;
      SINK_RANDOM: axis_tready <= $urandom_range(0, 99) < 60;
      SINK_HOLD: begin
        if (hold_left > 0) begin
          hold_left--;
          axis_tready <= 1'b0;
        end else begin
          axis_tready <= 1'b1;
          if ($urandom_range(0, 199) == 0) hold_left = $urandom_range(100, 1500);
        end
      end
      default: axis_tready <= (cycles % 4) != 3;
    endcase
  end

  // Soft reset placed a set number of cycles after a grid grant
  int srst_grant_delay = 0;
  bit srst_fired = 1'b0;
  int srst_left = 0;
  logic [4:0] grant_history = '0;
  logic [5:0] grant_recent;

  assign grant_recent = {grant_history, eq_grid_req && grid_eq_gnt};

  always @(posedge clk) begin
    grant_history <= grant_recent[4:0];
    if (srst_left > 0) begin
      srst_left <= srst_left - 1;
      if (srst_left == 1) srst_pulse <= 1'b0;
    end else if (srst_grant_delay > 0 && grant_recent[srst_grant_delay-1]) begin
      srst_pulse <= 1'b1;
      srst_left <= 2;
      srst_fired <= 1'b1;
      srst_grant_delay <= 0;
    end
  end

  // Soft-reset closing state
  logic [TAGS-1:0] open_tags = '0;
  bit closing_pending = 1'b0;
  bit held_pending = 1'b0;
  beat_t held_beat;
  bit srst_seen = 1'b0;
  int closing_beats = 0;

  function automatic int lowest_open(logic [TAGS-1:0] tags);
    for (int tag = 0; tag < TAGS; tag++) if (tags[tag]) return tag;
    return -1;
  endfunction

  // Closed-form MMSE of one RE and layer from what the unit was given
  function automatic int align(int value, int exponent, int reference);
    int difference = exponent - reference;
    longint wide;
    if (difference > 0) begin
      if (difference > 16) difference = 16;
      wide = longint'(value) <<< difference;
      return wide > 32767 ? 32767 : (wide < -32768 ? -32768 : int'(wide));
    end
    if (difference == 0) return value;
    difference = -difference;
    if (difference > 16) difference = 16;
    return int'((longint'(value) + (longint'(1) <<< (difference - 1))) >>> difference);
  endfunction

  task automatic check_closed_form(beat_t beat, int id);
    int ctx = jobs[id].ctx;
    int bank = jobs[id].bank;
    int sym = beat.user[5:2];
    int sc = 12 * beat.user[10:6] + beat.user[14:11];
    int layer = beat.user[1];
    int reference = $signed(chest_ctx_exp[6*ctx+:6]);
    logic [63:0] word = grid_mem[bank][sym][sc];
    logic [127:0] estimate = est_mem[ctx][sym][sc];
    complex_t y[2];
    complex_t hk[2];
    complex_t ho[2];
    complex_t zk;
    complex_t zo;
    complex_t b;
    real v = noise_mem[ctx][sym] < 1 ? 1.0 : real'(noise_mem[ctx][sym]);
    real pk;
    real po;
    real det;
    real sinr;
    complex_t mmse;
    complex_t x;
    real got_re;
    real got_im;
    real got_sinr;
    real tolerance;
    real want_field;
    for (int antenna = 0; antenna < 2; antenna++) begin
      y[antenna].re = align($signed(word[32*antenna+:16]), grid_exp[bank][sym][antenna], reference);
      y[antenna].im =
          align($signed(word[32*antenna+16+:16]), grid_exp[bank][sym][antenna], reference);
      hk[antenna].re = $signed(estimate[64*layer+32*antenna+:16]);
      hk[antenna].im = $signed(estimate[64*layer+32*antenna+16+:16]);
      ho[antenna].re = $signed(estimate[64*(1-layer)+32*antenna+:16]);
      ho[antenna].im = $signed(estimate[64*(1-layer)+32*antenna+16+:16]);
    end
    pk = hk[0].re ** 2 + hk[0].im ** 2 + hk[1].re ** 2 + hk[1].im ** 2;
    po = ho[0].re ** 2 + ho[0].im ** 2 + ho[1].re ** 2 + ho[1].im ** 2;
    b = cadd(cmul(cconj(hk[0]), ho[0]), cmul(cconj(hk[1]), ho[1]));
    zk = cadd(cmul(cconj(hk[0]), y[0]), cmul(cconj(hk[1]), y[1]));
    zo = cadd(cmul(cconj(ho[0]), y[0]), cmul(cconj(ho[1]), y[1]));
    det = (pk + v) * (po + v) - (b.re ** 2 + b.im ** 2);
    sinr = det / (v * (po + v)) - 1.0;
    mmse.re = ((po + v) * zk.re - cmul(b, zo).re) / det;
    mmse.im = ((po + v) * zk.im - cmul(b, zo).im) / det;
    x.re = mmse.re * (1.0 + sinr) / sinr * 2048.0;
    x.im = mmse.im * (1.0 + sinr) / sinr * 2048.0;
    got_re = real'($signed(beat.data[15:0]));
    got_im = real'($signed(beat.data[31:16]));
    got_sinr = real'(beat.data[47:32]);
    if (x.re > 32000.0 || x.re < -32000.0 || x.im > 32000.0 || x.im < -32000.0) return;
    tolerance = 2.0 + ($sqrt(x.re ** 2 + x.im ** 2) + 2048.0) / 512.0;
    if ((got_re - x.re) ** 2 + (got_im - x.im) ** 2 > tolerance ** 2)
      fail($sformatf(
           "symbol %0d sc %0d layer %0d: x (%0.0f, %0.0f), closed form (%0.1f, %0.1f)",
           sym,
           sc,
           layer,
           got_re,
           got_im,
           x.re,
           x.im
           ));
    if ($sqrt((got_re - x.re) ** 2 + (got_im - x.im) ** 2) > worst_x)
      worst_x = $sqrt((got_re - x.re) ** 2 + (got_im - x.im) ** 2);
    want_field = sinr * 64.0 > 65535.0 ? 65535.0 : sinr * 64.0;
    if (got_sinr - want_field > 1.0 + want_field / 512.0 ||
        want_field - got_sinr > 1.0 + want_field / 512.0)
      fail($sformatf(
           "symbol %0d sc %0d layer %0d: SINR field %0.0f, closed form %0.2f",
           sym,
           sc,
           layer,
           got_sinr,
           want_field
           ));
    if (want_field > 64.0 && (got_sinr - want_field) / want_field > worst_sinr)
      worst_sinr = (got_sinr - want_field) / want_field;
    if (want_field > 64.0 && (want_field - got_sinr) / want_field > worst_sinr)
      worst_sinr = (want_field - got_sinr) / want_field;
    format1_checked++;
  endtask

  function automatic string show(beat_t beat);
    return $sformatf(
        "tid %0d tuser %04h tkeep %02h tlast %0d tdata %016h",
        beat.id,
        beat.user,
        beat.keep,
        beat.last,
        beat.data
    );
  endfunction

  // Release the bank of a slot whose jobs have all finished
  task automatic release_slots();
    foreach (slot_open[slot]) begin
      if (slot_open[slot]) begin
        bit finished = 1'b1;
        foreach (slot_jobs[slot][index]) if (!jobs[slot_jobs[slot][index]].done) finished = 1'b0;
        if (finished) begin
          slot_open[slot] = 1'b0;
          bank_busy[slot_bank[slot]] = 1'b0;
          written_next[14*slot_bank[slot]+:14] = '0;
        end
      end
    end
  endtask

  // Output monitor and scoreboard
  beat_t previous;
  bit previous_waiting = 1'b0;
  bit srst_previous = 1'b0;
  logic [3:0] previous_id = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      previous_waiting <= 1'b0;
    end else begin
      automatic beat_t seen;
      automatic bit want_closing;
      seen = '{axis_tdata, axis_tkeep, axis_tid, axis_tuser, axis_tlast};

      // Held beat at the start of a soft reset
      if (seq_srst && !srst_previous) begin
        closing_pending = 1'b1;
        held_pending = axis_tvalid;
        held_beat = seen;
        $display("[srst] soft reset, %0s, open tags %04h",
                 axis_tvalid ? "beat held" : "no beat held", open_tags);
      end
      srst_previous <= seq_srst;
      want_closing = seq_srst || (closing_pending && (held_pending || open_tags != 0));
      if (eq_closing !== want_closing)
        fail($sformatf("eq_closing %0b, expected %0b", eq_closing, want_closing));
      if (eq_idle && eq_closing) fail("eq_idle high while eq_closing is high");

      // Payload held while waiting
      if (previous_waiting && (!axis_tvalid || seen !== previous))
        fail("beat changed or withdrawn before it was accepted");
      previous_waiting <= axis_tvalid && !axis_tready;
      previous <= seen;

      if (axis_tvalid && axis_tready) begin
        accepted++;
        if (held_pending) begin
          if (seen !== held_beat) fail($sformatf("held beat changed: %s", show(seen)));
          held_pending = 1'b0;
          if (expect_tag[seen.id].size() > 0) void'(expect_tag[seen.id].pop_front());
        end else if (closing_pending && !seq_srst) begin
          automatic int tag = lowest_open(open_tags);
          automatic beat_t closing = '{64'd0, 8'd0, 4'(tag), 16'd1, 1'b1};
          if (tag < 0 || seen !== closing)
            fail($sformatf("closing beat %s, expected tid %0d", show(seen), tag));
          else $display("[srst] closing beat for tag %0d", tag);
          closing_beats++;
        end else if (closing_pending) begin
          fail($sformatf("beat during the soft reset: %s", show(seen)));
        end else if (expect_tag[seen.id].size() == 0) begin
          fail($sformatf("unexpected beat %s", show(seen)));
        end else begin
          automatic beat_t want = expect_tag[seen.id].pop_front();
          automatic int id = tag_job[seen.id];
          if (seen !== want) fail($sformatf("beat %s, model %s", show(seen), show(want)));
          if (!jobs[id].late) begin
            automatic beat_t order = expect_order.pop_front();
            if (seen !== order)
              fail($sformatf("order: beat %s, expected %s", show(seen), show(order)));
          end
          if (closed_form && jobs[id].desc[0][3]) check_closed_form(seen, id);
        end
        if (seen.id != previous_id)
          $display("[sink] tid %0d from cycle %0d, open tags %04h", seen.id, cycles, open_tags);
        previous_id = seen.id;
        open_tags[seen.id] = !seen.last;
        if (accepted % 2000 == 0) $display("[sink] %0d beats accepted", accepted);
      end
      if (!seq_srst && !held_pending && open_tags == 0) closing_pending = 1'b0;

      // Symbol and job completion
      if (eq_sym_done) begin
        if (expect_sym_done[eq_sym_done_ctx].size() == 0)
          fail($sformatf(
               "eq_sym_done for context %0d symbol %0d not expected",
               eq_sym_done_ctx,
               eq_sym_done_sym
               ));
        else if (expect_sym_done[eq_sym_done_ctx].pop_front() != int'(eq_sym_done_sym))
          fail($sformatf(
               "eq_sym_done for context %0d symbol %0d out of order",
               eq_sym_done_ctx,
               eq_sym_done_sym
               ));
      end
      if (eq_job_done) begin
        automatic int id = ctx_job[eq_job_done_ctx];
        if (!ctx_busy[eq_job_done_ctx] || !jobs[id].dispatched || jobs[id].done) begin
          fail($sformatf("eq_job_done for idle context %0d", eq_job_done_ctx));
        end else begin
          if (expect_tag[jobs[id].tag].size() != 0 || expect_sym_done[eq_job_done_ctx].size() != 0)
            fail($sformatf(
                 "eq_job_done for context %0d before its last beat or symbol", eq_job_done_ctx));
          if (eq_job_done_flagged !== jobs[id].flagged)
            fail($sformatf(
                 "eq_job_done_flagged %0b for tag %0d, expected %0b",
                 eq_job_done_flagged,
                 jobs[id].tag,
                 jobs[id].flagged
                 ));
          $display("[done] tag %0d context %0d%s", jobs[id].tag, eq_job_done_ctx,
                   eq_job_done_flagged ? " flagged" : "");
          jobs[id].done = 1'b1;
          ctx_busy[eq_job_done_ctx] = 1'b0;
          ready_next[14*eq_job_done_ctx+:14] = '0;
          release_slots();
        end
      end
    end
  end

  // Wait until every dispatched job has finished and the unit is idle
  task automatic wait_done(string label);
    bit busy = 1'b1;
    while (busy) begin
      @(posedge clk);
      busy = 1'b0;
      foreach (jobs[id]) if (jobs[id].dispatched && !jobs[id].done) busy = 1'b1;
    end
    repeat (8) @(posedge clk);
    if (!eq_idle) fail($sformatf("[%s] eq_idle low after the last job", label));
    if (axis_tvalid) fail($sformatf("[%s] beat left after the last job", label));
    foreach (expect_tag[tag])
      if (expect_tag[tag].size() != 0)
        fail($sformatf("[%s] %0d beats of tag %0d missing", label, expect_tag[tag].size(), tag));
    if (expect_order.size() != 0) fail($sformatf("[%s] order list not drained", label));
    $display("[%s] all jobs done, %0d beats accepted", label, accepted);
  endtask

  // Wait for a free bank and run one slot
  task automatic run_slot(desc_t descs[$]);
    bit late [$];
    int slot;
    int bank;
    while (bank_busy[0] && bank_busy[1]) @(posedge clk);
    bank = bank_busy[0] ? 1 : 0;
    foreach (descs[index]) late.push_back(1'b0);
    prepare_slot(bank, descs, late, slot);
    foreach (slot_jobs[slot][index]) dispatch(slot_jobs[slot][index]);
    fork
      write_bank(bank, writer_gap);
    join_none
  endtask

  // Random PDSCH descriptor
  function automatic desc_t random_pdsch(int tag, int modulation, bit two_layers, bit format);
    bit type2 = $urandom_range(0, 1);
    bit double_sym = $urandom_range(0, 3) == 0;
    int start = $urandom_range(0, 3);
    int count = $urandom_range(4, 14 - start);
    int rb_start = $urandom_range(0, 20);
    int rb_num = $urandom_range(1, 25 - rb_start);
    int nodata;
    int port;
    int positions = 0;
    int first = start + $urandom_range(0, 1);
    if (first + 1 >= start + count) first = start;
    positions[first] = 1'b1;
    if (count > 7 && $urandom_range(0, 1)) positions[first+5] = 1'b1;
    if (double_sym && first + 1 >= start + count) double_sym = 1'b0;
    if (double_sym && positions[first+5] && first + 6 >= start + count) positions[first+5] = 1'b0;
    if (type2) begin
      port   = two_layers ? 2 * $urandom_range(0, 2) : $urandom_range(0, 5);
      nodata = port / 2 + 1 + $urandom_range(0, 2 - port / 2);
    end else begin
      port   = two_layers ? 2 * $urandom_range(0, 1) : $urandom_range(0, 3);
      nodata = port / 2 + 1 + $urandom_range(0, 1 - port / 2);
    end
    return make_desc(
        3,
        tag,
        modulation,
        two_layers,
        format,
        start,
        count,
        rb_start,
        rb_num,
        type2,
        double_sym,
        nodata,
        port,
        positions,
        $urandom_range(
            0, 1)
    );
  endfunction

  // Tests
  task automatic test_pdsch(bit two_layers);
    int tag = 1;
    for (int format = 0; format < 2; format++) begin
      for (int modulation = 0; modulation < 4; modulation++) begin
        desc_t descs[$];
        descs.push_back(random_pdsch(tag, modulation, two_layers, format[0]));
        run_slot(descs);
        tag = tag % 15 + 1;
      end
    end
    wait_done("pdsch");
  endtask

  // SSB jobs: K_SSB, every PBCH DMRS offset, MOD ignored, both formats, beside PDSCH jobs
  task automatic test_pbch();
    desc_t descs[$];
    cell_word = 0;
    descs.push_back(make_ssb(1, 2, 0, 0, 0, 1'b0, 0));
    run_slot(descs);
    wait_done("pbch");
    cell_word = 737;
    descs.delete();
    descs.push_back(make_ssb(2, 8, 2, 6, 3, 1'b0, 2));
    descs.push_back(make_desc(
                    3, 3, 1, 1'b0, 1'b0, 0, 14, 23, 2, 1'b0, 1'b0, 2, 0, 14'b00000000000100, 1'b0));
    run_slot(descs);
    descs.delete();
    descs.push_back(make_ssb(4, 2, 1, 11, 5, 1'b1, 3));
    run_slot(descs);
    wait_done("pbch");
    cell_word = 1003;
    descs.delete();
    descs.push_back(make_desc(
                    3, 6, 2, 1'b1, 1'b0, 0, 14, 0, 2, 1'b0, 1'b0, 2, 0, 14'b00000000000010, 1'b1));
    descs.push_back(make_ssb(7, 2, 4, 11, 1, 1'b0, 1));
    run_slot(descs);
    wait_done("pbch");
    cell_word = 42;
    descs.delete();
    descs.push_back(make_ssb(8, 8, 3, 5, 6, 1'b1, 0));
    run_slot(descs);
    wait_done("pbch");
  endtask

  task automatic test_pdcch();
    desc_t descs[$];
    descs.push_back(make_pdcch(2, 0, 2, 0, 25, 1'b0));
    descs.push_back(make_desc(
                    3, 5, 2, 1'b1, 1'b0, 2, 12, 0, 25, 1'b0, 1'b0, 2, 0, 14'b00100000000100, 1'b1));
    run_slot(descs);
    descs.delete();
    descs.push_back(make_pdcch(7, 1, 3, 4, 10, 1'b0));
    run_slot(descs);
    descs.delete();
    descs.push_back(make_desc(
                    3, 9, 1, 1'b0, 1'b1, 0, 6, 3, 12, 1'b1, 1'b0, 1, 1, 14'b00000000000100, 1'b0));
    descs.push_back(make_pdcch(4, 6, 2, 0, 25, 1'b1));
    run_slot(descs);
    wait_done("pdcch");
  endtask

  // Empty DMRS symbols, an overrun symbol and a job with no data RE
  task automatic test_empty();
    desc_t descs[$];
    overrun_sym = 5;
    descs.push_back(make_desc(
                    3, 3, 3, 1'b1, 1'b0, 0, 14, 0, 25, 1'b0, 1'b1, 2, 0, 14'b00000100000100, 1'b1));
    run_slot(descs);
    overrun_sym = -1;
    descs.delete();
    descs.push_back(make_desc(
                    3, 6, 0, 1'b0, 1'b0, 3, 1, 2, 5, 1'b1, 1'b0, 3, 0, 14'b00000000001000, 1'b0));
    descs.push_back(make_pdcch(8, 0, 2, 0, 6, 1'b0));
    run_slot(descs);
    wait_done("empty");
  endtask

  // Empty DMRS pair after the last data symbol, written after the last beat, then a new slot
  task automatic test_trailing();
    desc_t descs[$];
    sink_mode  = SINK_RANDOM;
    writer_gap = 3000;
    descs.push_back(make_pdcch(4, 0, 1, 15, 1, 1'b0));
    descs.push_back(make_desc(
                    3, 5, 2, 1'b0, 1'b0, 1, 7, 24, 1, 1'b0, 1'b1, 2, 7, 14'b00000001000010, 1'b0));
    run_slot(descs);
    wait_done("trailing");
    writer_gap = 40;
    descs.delete();
    descs.push_back(make_desc(
                    3, 6, 1, 1'b1, 1'b0, 0, 7, 21, 2, 1'b0, 1'b0, 1, 0, 14'b00000000010001, 1'b1));
    run_slot(descs);
    wait_done("trailing");
  endtask

  task automatic test_llr();
    int scales  [6] = '{16, 1, 4, 40, 120, 255};
    int tag = 1;
    foreach (scales[index]) begin
      cfg_llr_scale = 8'(scales[index]);
      $display("[llr] LLR_SCALE %0d", scales[index]);
      noise_sigma = index % 2 == 0 ? 0.01 : 0.1;
      for (int modulation = 0; modulation < 4; modulation++) begin
        desc_t descs[$];
        descs.push_back(full_pdsch(tag, modulation, modulation[0]));
        run_slot(descs);
        tag = tag % 15 + 1;
      end
      wait_done("llr");
    end
  endtask

  task automatic test_flat();
    int tag = 1;
    flat_channel = 1'b1;
    closed_form  = 1'b1;
    for (int layers = 0; layers < 2; layers++) begin
      for (int modulation = 0; modulation < 4; modulation++) begin
        desc_t descs[$];
        noise_sigma = 0.005 * (modulation + 1) * (layers + 1);
        descs.push_back(make_desc(
                        3,
                        tag,
                        modulation,
                        layers[0],
                        1'b1,
                        0,
                        14,
                        0,
                        25,
                        1'b1,
                        1'b0,
                        1,
                        0,
                        14'b00100000000100,
                        1'b0
                        ));
        run_slot(descs);
        tag = tag % 15 + 1;
      end
    end
    wait_done("flat");
    $display(
        "[flat] %0d symbols against the closed form, worst x error %0.2f LSB, worst SINR error %e",
        format1_checked, worst_x, worst_sinr);
    if (format1_checked == 0) fail("no FORMAT 1 beat checked against the closed form");
  endtask

  task automatic test_backpressure();
    int modes[3] = '{SINK_HOLD, SINK_ONE_IN_FOUR, SINK_RANDOM};
    int tag = 1;
    foreach (modes[index]) begin
      sink_mode = modes[index];
      $display("[backpressure] sink mode %0d", sink_mode);
      for (int slot = 0; slot < 4; slot++) begin
        desc_t descs[$];
        writer_gap = slot % 2 == 0 ? 400 : 5;
        descs.push_back(random_pdsch(tag, $urandom_range(0, 3), $urandom_range(0, 1), 1'b0));
        tag = tag % 15 + 1;
        if (slot == 1) begin
          descs.delete();
          descs.push_back(make_pdcch(tag, 0, 1, 0, 25, 1'b0));
          descs.push_back(make_desc(
                          3,
                          tag % 15 + 1,
                          3,
                          1'b1,
                          1'b0,
                          1,
                          13,
                          3,
                          20,
                          1'b1,
                          1'b1,
                          2,
                          2,
                          14'b00000100000010,
                          1'b1
                          ));
          tag = (tag + 1) % 15 + 1;
        end
        run_slot(descs);
      end
      wait_done("backpressure");
    end
  endtask

  // Drop every job and beat behind the output register after a soft reset
  task automatic forget_jobs();
    foreach (expect_tag[tag]) begin
      beat_t keep[$];
      if (held_pending && tag == int'(held_beat.id) && expect_tag[tag].size() > 0)
        keep.push_back(expect_tag[tag][0]);
      expect_tag[tag] = keep;
    end
    expect_order.delete();
    foreach (expect_sym_done[ctx]) expect_sym_done[ctx].delete();
    foreach (jobs[id]) begin
      if (jobs[id].dispatched) jobs[id].done = 1'b1;
    end
    for (int ctx = 0; ctx < CTX; ctx++) ctx_busy[ctx] = 1'b0;
    bank_busy[0] = 1'b0;
    bank_busy[1] = 1'b0;
    foreach (slot_open[slot]) slot_open[slot] = 1'b0;
    written_next = '0;
    ready_next   = '0;
  endtask

  // Soft reset with two tags open, then a new job in the first cycle after it
  task automatic test_srst();
    desc_t descs[$];
    bit late[$];
    int slot_a;
    int slot_b;
    int waited = 0;
    sink_mode  = SINK_RANDOM;
    writer_gap = 5;

    descs.push_back(make_pdcch(1, 0, 1, 0, 25, 1'b0));
    descs.push_back(make_desc(
                    3, 3, 1, 1'b1, 1'b0, 1, 13, 0, 25, 1'b0, 1'b0, 2, 0, 14'b00000000000100, 1'b0));
    late.push_back(1'b0);
    late.push_back(1'b1);
    prepare_slot(0, descs, late, slot_a);
    dispatch(slot_jobs[slot_a][0]);
    fork
      write_bank(0, 4000);
    join_none

    descs.delete();
    late.delete();
    descs.push_back(make_desc(
                    3, 2, 2, 1'b1, 1'b0, 0, 14, 0, 25, 1'b1, 1'b0, 1, 0, 14'b00000000000100, 1'b1));
    late.push_back(1'b0);
    prepare_slot(1, descs, late, slot_b);
    dispatch(slot_jobs[slot_b][0]);
    fork
      write_bank(1, 5);
    join_none
    dispatch(slot_jobs[slot_a][1]);

    // Wait for two open tags and a waiting beat
    while (!($countones(
        open_tags
    ) >= 2 && axis_tvalid && !axis_tready) && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    if ($countones(open_tags) < 2) fail("never had two open tags");
    $display("[srst] open tags %04h before the soft reset", open_tags);
    srst_drive <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    srst_drive <= 1'b0;
    forget_jobs();

    // New job in the first cycle after the soft reset
    descs.delete();
    descs.push_back(make_desc(
                    3, 4, 0, 1'b0, 1'b0, 2, 6, 5, 10, 1'b0, 1'b0, 2, 0, 14'b00000000000100, 1'b0));
    late.delete();
    late.push_back(1'b0);
    prepare_slot(0, descs, late, slot_a);
    seq_job_valid <= 1'b1;
    seq_job_ctx   <= 3'(jobs[slot_jobs[slot_a][0]].ctx);
    seq_job_bank  <= 1'b0;
    seq_job_late  <= 1'b0;
    for (int word = 0; word < 6; word++) seq_job_desc[32*word+:32] <= descs[0][word];
    jobs[slot_jobs[slot_a][0]].dispatched = 1'b1;
    for (int sym = 2; sym < 8; sym++)
      expect_sym_done[jobs[slot_jobs[slot_a][0]].ctx].push_back(sym);
    @(posedge clk);
    seq_job_valid <= 1'b0;
    fork
      write_bank(0, 5);
    join_none
    wait_done("srst");
    if (closing_beats < 2)
      fail($sformatf("%0d closing beats, expected at least two", closing_beats));
  endtask

  // Soft reset one to five cycles after a grid grant, so that the estimate stand-in still
  // answers a cancelled read after seq_srst falls
  task automatic test_srst_read();
    desc_t descs[$];
    int waited;
    int modulation;
    longint first;
    sink_mode  = SINK_RANDOM;
    writer_gap = 5;
    for (int delay = 1; delay <= 5; delay++) begin
      descs.delete();
      modulation = $urandom_range(0, 3);
      descs.push_back(full_pdsch(delay, modulation, delay[0]));
      run_slot(descs);

      // Arm the soft reset once beats are flowing
      waited = 0;
      first  = accepted;
      while (accepted < first + 10 * delay && waited < 200000) begin
        @(posedge clk);
        waited++;
      end
      srst_fired = 1'b0;
      srst_grant_delay = delay;
      waited = 0;
      while (!(srst_fired && !seq_srst) && waited < 200000) begin
        @(posedge clk);
        waited++;
      end
      if (!srst_fired) begin
        fail("no grid grant to place the soft reset after");
        srst_grant_delay = 0;
      end
      $display("[srst_read] soft reset %0d cycles after a grant", delay);
      forget_jobs();

      // Idle once the closing beats are gone
      waited = 0;
      while (eq_closing && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      repeat (8) @(posedge clk);
      if (!eq_idle)
        fail($sformatf("eq_idle low after a soft reset %0d cycles after a grant", delay));
    end
    descs.delete();
    descs.push_back(random_pdsch(5, 1, 1'b1, 1'b0));
    run_slot(descs);
    wait_done("srst_read");
  endtask

  // Soft reset with nothing to close, twice, then a job
  task automatic test_srst_idle();
    desc_t descs[$];
    int waited;
    repeat (20) @(posedge clk);
    if (!eq_idle) fail("eq_idle low before any job");
    for (int round = 0; round < 2; round++) begin
      $display("[srst_idle] soft reset %0d with no job", round);
      srst_drive <= 1'b1;
      @(posedge clk);
      @(posedge clk);
      srst_drive <= 1'b0;
      waited = 0;
      while (!eq_idle && waited < 4) begin
        @(posedge clk);
        waited++;
      end
      if (!eq_idle) fail("eq_idle still low four cycles after the soft reset");
      repeat (round * 10) @(posedge clk);
    end
    descs.push_back(random_pdsch(1, 1, 1'b0, 1'b0));
    run_slot(descs);
    wait_done("srst_idle");
  endtask

  // Hardware reset in mid-job, then a job in the first cycle after it
  task automatic test_reset();
    desc_t descs[$];
    int waited = 0;
    descs.push_back(random_pdsch(1, 2, 1'b1, 1'b0));
    run_slot(descs);
    while (accepted < 300 && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    rst_n <= 1'b0;
    @(posedge clk);
    #1;
    if (axis_tvalid !== 1'b0 || eq_closing !== 1'b0 || eq_job_done !== 1'b0)
      fail("outputs not idle in hardware reset");
    foreach (expect_tag[tag]) expect_tag[tag].delete();
    expect_order.delete();
    foreach (expect_sym_done[ctx]) expect_sym_done[ctx].delete();
    foreach (jobs[id]) if (jobs[id].dispatched) jobs[id].done = 1'b1;
    for (int ctx = 0; ctx < CTX; ctx++) ctx_busy[ctx] = 1'b0;
    bank_busy[0] = 1'b0;
    bank_busy[1] = 1'b0;
    foreach (slot_open[slot]) slot_open[slot] = 1'b0;
    open_tags = '0;
    written_next = '0;
    ready_next = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    $display("[reset] hardware reset released");
    descs.delete();
    descs.push_back(random_pdsch(2, 1, 1'b0, 1'b0));
    run_slot(descs);
    wait_done("reset");
  endtask

  initial begin
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("early_percent=%d", early_percent));
    $display("[tb_eq] test %s", test);
    for (int ctx = 0; ctx < CTX; ctx++) begin
      ctx_busy[ctx] = 1'b0;
      ctx_job[ctx]  = 0;
    end
    bank_busy[0] = 1'b0;
    bank_busy[1] = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    case (test)
      "pdsch_one": test_pdsch(1'b0);
      "pdsch_two": test_pdsch(1'b1);
      "pdcch": test_pdcch();
      "pbch": test_pbch();
      "empty": test_empty();
      "llr": test_llr();
      "flat": test_flat();
      "backpressure": test_backpressure();
      "srst": test_srst();
      "srst_idle": test_srst_idle();
      "srst_read": test_srst_read();
      "trailing": test_trailing();
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", test));
    endcase
    if (early_percent > 0) $display("[tb_eq] %0d estimate reads on an open estimate", open_reads);
    $display("[tb_eq] %0d beats accepted, %0d errors", accepted, errors);
    $display("%s", errors == 0 ? "TEST PASSED" : "TEST FAILED");
    $finish;
  end

endmodule

// Grid testbench

`timescale 1ns / 100ps

module tb_grid;

  `include "snp_model_dpi.svh"

  import tb_slot_pkg::*;

  localparam int READERS = 3;
  localparam int CHEST = 0;
  localparam int SSS = 1;
  localparam int EQ = 2;
  localparam int LATENCY = 3;
  localparam int GRANT_LIMIT = 64;
  localparam real PI = 3.14159265358979;
  localparam int MANTISSA[4] = '{16384, 13777, 11585, 9742};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Ports of the unit
  logic        seq_srst = 1'b0;
  logic [31:0] cfg_carrier_inc = '0;
  logic        seq_gating = 1'b1;
  logic        fft_out_valid = 1'b0;
  logic [ 8:0] fft_out_bin = '0;
  logic        fft_out_ant = 1'b0;
  logic [15:0] fft_out_re = '0;
  logic [15:0] fft_out_im = '0;
  logic [ 5:0] fft_out_exp = '0;
  logic        fft_out_bank = 1'b0;
  logic [ 3:0] fft_out_sym = '0;
  logic [ 4:0] fft_out_gain = '0;
  logic        fft_out_overrun = 1'b0;
  logic        fft_out_inverse = 1'b0;
  logic        fft_out_search = 1'b0;
  logic        sss_search = 1'b0;
  logic [31:0] grid_search_written;
  logic        fft_out_last = 1'b0;
  logic        seq_bank_alloc = 1'b0;
  logic        seq_bank_alloc_id = 1'b0;
  logic        seq_bank_release = 1'b0;
  logic        seq_bank_release_id = 1'b0;
  logic        seq_grid_ramp_valid = 1'b0;
  logic        seq_grid_ramp_bank = 1'b0;
  logic [ 3:0] seq_grid_ramp_sym = '0;
  logic [21:0] seq_grid_ramp_delay = '0;
  logic        chest_trk_bank = 1'b0;
  logic [ 3:0] chest_trk_sym = '0;
  logic [21:0] grid_trk_ramp;
  logic [27:0] grid_written;
  logic [27:0] grid_overrun;
  logic        grid_idle;
  logic        req                        [READERS];
  logic        bank                       [READERS];
  logic [ 3:0] sym                        [READERS];
  logic [ 8:0] sc                         [READERS];
  logic        gnt                        [READERS];
  logic        rvalid                     [READERS];
  logic [63:0] rdata                      [READERS];
  logic [ 5:0] rexp0                      [READERS];
  logic [ 5:0] rexp1                      [READERS];
  logic        rflag                      [READERS];

  initial begin
    for (int r = 0; r < READERS; r++) begin
      req[r]  = 1'b0;
      bank[r] = 1'b0;
      sym[r]  = '0;
      sc[r]   = '0;
    end
  end

  snp_grid dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .test_en            (1'b0),
      .seq_srst           (seq_srst),
      .seq_ram_sleep_grid (1'b0),
      .cfg_carrier_inc    (cfg_carrier_inc),
      .seq_gating         (seq_gating),
      .fft_out_valid      (fft_out_valid),
      .fft_out_bin        (fft_out_bin),
      .fft_out_ant        (fft_out_ant),
      .fft_out_re         (fft_out_re),
      .fft_out_im         (fft_out_im),
      .fft_out_exp        (fft_out_exp),
      .fft_out_bank       (fft_out_bank),
      .fft_out_sym        (fft_out_sym),
      .fft_out_gain       (fft_out_gain),
      .fft_out_overrun    (fft_out_overrun),
      .fft_out_inverse    (fft_out_inverse),
      .fft_out_search     (fft_out_search),
      .fft_out_last       (fft_out_last),
      .seq_bank_alloc     (seq_bank_alloc),
      .seq_bank_alloc_id  (seq_bank_alloc_id),
      .seq_bank_release   (seq_bank_release),
      .seq_bank_release_id(seq_bank_release_id),
      .seq_grid_ramp_valid(seq_grid_ramp_valid),
      .seq_grid_ramp_bank (seq_grid_ramp_bank),
      .seq_grid_ramp_sym  (seq_grid_ramp_sym),
      .seq_grid_ramp_delay(seq_grid_ramp_delay),
      .chest_trk_bank     (chest_trk_bank),
      .chest_trk_sym      (chest_trk_sym),
      .grid_trk_ramp      (grid_trk_ramp),
      .grid_written       (grid_written),
      .grid_overrun       (grid_overrun),
      .grid_search_written(grid_search_written),
      .grid_idle          (grid_idle),
      .chest_grid_req     (req[CHEST]),
      .chest_grid_bank    (bank[CHEST]),
      .chest_grid_sym     (sym[CHEST]),
      .chest_grid_sc      (sc[CHEST]),
      .grid_chest_gnt     (gnt[CHEST]),
      .grid_chest_rvalid  (rvalid[CHEST]),
      .grid_chest_rdata   (rdata[CHEST]),
      .grid_chest_rexp0   (rexp0[CHEST]),
      .grid_chest_rexp1   (rexp1[CHEST]),
      .grid_chest_rflag   (rflag[CHEST]),
      .sss_grid_req       (req[SSS]),
      .sss_grid_bank      (bank[SSS]),
      .sss_grid_sym       (sym[SSS]),
      .sss_grid_sc        (sc[SSS]),
      .sss_grid_search    (sss_search),
      .grid_sss_gnt       (gnt[SSS]),
      .grid_sss_rvalid    (rvalid[SSS]),
      .grid_sss_rdata     (rdata[SSS]),
      .grid_sss_rexp0     (rexp0[SSS]),
      .grid_sss_rexp1     (rexp1[SSS]),
      .grid_sss_rflag     (rflag[SSS]),
      .eq_grid_req        (req[EQ]),
      .eq_grid_bank       (bank[EQ]),
      .eq_grid_sym        (sym[EQ]),
      .eq_grid_sc         (sc[EQ]),
      .grid_eq_gnt        (gnt[EQ]),
      .grid_eq_rvalid     (rvalid[EQ]),
      .grid_eq_rdata      (rdata[EQ]),
      .grid_eq_rexp0      (rexp0[EQ]),
      .grid_eq_rexp1      (rexp1[EQ]),
      .grid_eq_rflag      (rflag[EQ])
  );

  // Progress, errors and the cycle watchdog
  string test_name = "random";
  int    seed = 1;

  `include "tb_watchdog.svh"

  // Independent arithmetic from the specification text
  function automatic int table_value(real value);
    real product = 32767.0 * value;
    return product >= 0 ? $rtoi(product + 0.5) : -$rtoi(-product + 0.5);
  endfunction

  function automatic longint asr(longint value, int k);
    return value >>> k;
  endfunction

  function automatic int sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  function automatic void factor(int gain, logic [31:0] inc, int sym_index, output int cr,
                                 output int ci, input int ramp = 0, input int f = 0);
    longint k = useful_start(sym_index);
    longint carrier = (longint'(inc) * k) & 64'hFFFF_FFFF;

    // Delay ramp, f ramp / 512 turns with the ramp in 2^-16 samples
    longint theta = (carrier + ((longint'(f) * ramp * 128) & 64'hFFFF_FFFF)) & 64'hFFFF_FFFF;
    int p = int'(((theta + (1 << 21)) >> 22) & 1023);
    int c = table_value($cos(2.0 * PI * p / 1024.0));
    int s = table_value($sin(2.0 * PI * p / 1024.0));
    cr = int'(asr(longint'(MANTISSA[gain%4]) * c + (1 << 14), 15));
    ci = int'(asr(longint'(MANTISSA[gain%4]) * s + (1 << 14), 15));
  endfunction

  function automatic void compensate(int xr, int xi, int cr, int ci, output int yr, output int yi);
    yr = sat16(asr(longint'(xr) * cr - longint'(xi) * ci + (1 << 13), 14));
    yi = sat16(asr(longint'(xr) * ci + longint'(xi) * cr + (1 << 13), 14));
  endfunction

  // Expected grid contents
  logic [63:0] expect_word         [2][14] [300];
  logic [ 5:0] expect_exp0         [2][14];
  logic [ 5:0] expect_exp1         [2][14];
  logic        expect_flag         [2][14];
  bit          expect_written      [2][14];
  logic [63:0] raw_word            [2][14] [300];

  // Expected search slots, one bank at a time for the exponents
  logic [63:0] search_word         [2][16] [240];
  logic [ 5:0] search_exp0         [16];
  logic [ 5:0] search_exp1         [16];
  logic        search_flag         [2][16];
  bit          search_written      [2][16];
  int          search_model_checks = 0;
  int          model_checks = 0;
  bit          abort_stream = 1'b0;

  // Send one forward transform of random bins, or an inverse one
  int          gap_percent = 30;

  // Ramp table as written, and a flat channel delayed by flat_delay samples
  int          ramp_table          [2][14];
  bit          flat_on = 1'b0;
  real         flat_delay = 0.0;
  int          flat_amplitude = 8000;

  task automatic send_transform(bit bank_id, int sym_index, int gain, int shift0, int shift1,
                                bit overrun, bit inverse = 1'b0, bit zero_gaps = 1'b0,
                                int ramp = 0, bit write_ramp = 1'b1, bit search = 1'b0);
    int cr;
    int bins_re[2][512];
    int bins_im[2][512];
    int phase_sym;
    int ci;
    int model_cr;
    int model_ci;
    logic [5:0] fft_exp[2];
    fft_exp[0] = 6'(6 - shift0);
    fft_exp[1] = 6'(6 - shift1);
    // A search slot takes the carrier phase of symbol 2 + slot mod 4 and no ramp
    phase_sym = search ? 2 + sym_index % 4 : sym_index;
    if (search) begin
      write_ramp = 1'b0;
      ramp = 0;
    end else if (write_ramp) begin
      ramp_table[bank_id][sym_index] = ramp;
    end else begin
      ramp = ramp_table[bank_id][sym_index];
    end
    factor(gain, cfg_carrier_inc, phase_sym, cr, ci);
    void'(snp_model_grid_factor(gain, cfg_carrier_inc, phase_sym, model_cr, model_ci));
    if (model_cr != cr || model_ci != ci) begin
      fail($sformatf("factor %0d %0d, the model gives %0d %0d", cr, ci, model_cr, model_ci));
    end
    for (int position = 0; position < 512; position++) begin
      int bin = bit_reverse9(position);
      int k = snp_model_grid_bin_to_sc(bin);
      int f = bin < 256 ? bin : bin - 512;
      logic [31:0] pair = '0;

      // Factor of the bin with its delay ramp
      if (!inverse && k >= 0 && ramp != 0) begin
        factor(gain, cfg_carrier_inc, sym_index, cr, ci, ramp, f);
        void'(snp_model_grid_factor_ramp(gain, cfg_carrier_inc, sym_index, ramp, f, model_cr,
                                         model_ci));
        if (model_cr != cr || model_ci != ci) begin
          fail($sformatf(
               "factor of bin %0d with ramp %0d is %0d %0d, the model gives %0d %0d",
               f,
               ramp,
               cr,
               ci,
               model_cr,
               model_ci
               ));
        end
      end
      for (int ant = 0; ant < 2; ant++) begin
        int xr = $signed(16'($urandom));
        int xi = $signed(16'($urandom));
        int yr;
        int yi;
        int model_yr;
        int model_yi;
        if ($urandom % 8 == 0) xr = ($urandom % 2) ? 32767 : -32768;
        if ($urandom % 8 == 0) xi = ($urandom % 2) ? 32767 : -32768;
        if (flat_on) begin
          real angle = -2.0 * PI * f * flat_delay / 512.0;
          xr = $rtoi($floor(flat_amplitude * $cos(angle) + 0.5));
          xi = $rtoi($floor(flat_amplitude * $sin(angle) + 0.5));
        end
        compensate(xr, xi, cr, ci, yr, yi);
        void'(snp_model_grid_re(xr, xi, cr, ci, model_yr, model_yi));
        if (model_yr != yr || model_yi != yi) fail("compensated bin differs from the model");
        model_checks++;
        bins_re[ant][bin] = xr;
        bins_im[ant][bin] = xi;
        if (!inverse && search && f >= -120 && f < 120) begin
          search_word[bank_id][sym_index][f+120][32*ant+:32] = {yi[15:0], yr[15:0]};
        end else if (!inverse && !search && k >= 0) begin
          expect_word[bank_id][sym_index][k][32*ant+:32] = {yi[15:0], yr[15:0]};
          raw_word[bank_id][sym_index][k][32*ant+:32] = {xi[15:0], xr[15:0]};
        end
        if (abort_stream) break;
        while (!zero_gaps && $urandom % 100 < gap_percent) begin
          fft_out_valid = 1'b0;
          @(posedge clk) #1;
        end
        fft_out_valid   = 1'b1;
        fft_out_bin     = bin[8:0];
        fft_out_ant     = ant[0];
        fft_out_re      = xr[15:0];
        fft_out_im      = xi[15:0];
        fft_out_exp     = fft_exp[ant];
        fft_out_bank    = bank_id;
        fft_out_sym     = sym_index[3:0];
        fft_out_gain    = gain[4:0];
        fft_out_overrun = overrun;
        fft_out_inverse = inverse;
        fft_out_search  = search;
        fft_out_last    = position == 511 && ant == 1;

        // Write the symbol's ramp with its first bin, ahead of the bin's table read
        seq_grid_ramp_valid = write_ramp && !inverse && position == 0 && ant == 0;
        seq_grid_ramp_bank = bank_id;
        seq_grid_ramp_sym = sym_index[3:0];
        seq_grid_ramp_delay = ramp[21:0];
        @(posedge clk) #1;
        seq_grid_ramp_valid = 1'b0;
      end
      if (abort_stream) break;
    end
    fft_out_valid = 1'b0;
    if (abort_stream) begin
      abort_stream = 1'b0;
      return;
    end
    fft_out_last = 1'b0;
    if (!inverse && search) begin
      search_exp0[sym_index] = 6'(fft_exp[0] - (gain >> 2));
      search_exp1[sym_index] = 6'(fft_exp[1] - (gain >> 2));
      search_flag[bank_id][sym_index] = overrun;
      search_written[bank_id][sym_index] = 1'b1;

      // The model's search slot, antenna by antenna
      for (int ant = 0; ant < 2; ant++) begin
        int k_re[240];
        int k_im[240];
        int exponent;
        void'(snp_model_grid_search_symbol(cfg_carrier_inc, sym_index, gain, 6 - (ant ? shift1 :
                                                                                   shift0),
                                           bins_re[ant], bins_im[ant], k_re, k_im, exponent));
        for (int k = 0; k < 240; k++) begin
          if (search_word[bank_id][sym_index][k][32*ant+:32] != {k_im[k][15:0], k_re[k][15:0]})
          begin
            fail($sformatf("search slot %0d sc %0d antenna %0d differs from the model", sym_index,
                           k, ant));
          end
        end
        if (6'(exponent) != (ant ? search_exp1[sym_index] : search_exp0[sym_index])) begin
          fail("search exponent differs from the model");
        end
        search_model_checks++;
      end
    end else if (!inverse) begin
      expect_exp0[bank_id][sym_index] = 6'(fft_exp[0] - (gain >> 2));
      expect_exp1[bank_id][sym_index] = 6'(fft_exp[1] - (gain >> 2));
      expect_flag[bank_id][sym_index] = overrun;
      if (6'(snp_model_grid_exponent(6 - shift0, gain)) != expect_exp0[bank_id][sym_index]) begin
        fail("exponent differs from the model");
      end
      expect_written[bank_id][sym_index] = 1'b1;
    end
  endtask

  // Read checks: fixed latency, data, exponents and flag
  typedef struct {
    bit     search;
    bit     bank_id;
    int     sym_index;
    int     sc_index;
    longint due;
  } read_t;

  read_t in_flight[READERS][$];
  int    reads_checked = 0;
  int    search_reads = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < READERS; r++) begin
        if (rvalid[r]) begin
          if (in_flight[r].size() == 0) begin
            fail($sformatf("reader %0d data with no grant", r));
          end else begin
            read_t read;
            read = in_flight[r].pop_front();
            if (read.due != cycle) begin
              fail($sformatf(
                   "reader %0d data %0d cycles after its grant", r, cycle - read.due + LATENCY));
            end
            if (read.search) begin
              if (rdata[r] !== search_word[read.bank_id][read.sym_index][read.sc_index] ||
                  rexp0[r] !== search_exp0[read.sym_index] ||
                  rexp1[r] !== search_exp1[read.sym_index] ||
                  rflag[r] !== search_flag[read.bank_id][read.sym_index]) begin
                fail($sformatf(
                     "search read bank %0d slot %0d sc %0d: %h %0d %0d %0d, expected %h %0d %0d %0d",
                     read.bank_id, read.sym_index, read.sc_index, rdata[r], rexp0[r], rexp1[r],
                     rflag[r], search_word[read.bank_id][read.sym_index][read.sc_index],
                     search_exp0[read.sym_index], search_exp1[read.sym_index],
                     search_flag[read.bank_id][read.sym_index]));
              end
              search_reads++;
            end else if (rdata[r] !== expect_word[read.bank_id][read.sym_index][read.sc_index] ||
                rexp0[r] !== expect_exp0[read.bank_id][read.sym_index] ||
                rexp1[r] !== expect_exp1[read.bank_id][read.sym_index] ||
                rflag[r] !== expect_flag[read.bank_id][read.sym_index]) begin
              fail($sformatf(
                   "reader %0d bank %0d sym %0d sc %0d: %h %0d %0d %0d, expected %h %0d %0d %0d",
                   r,
                   read.bank_id,
                   read.sym_index,
                   read.sc_index,
                   rdata[r],
                   rexp0[r],
                   rexp1[r],
                   rflag[r],
                   expect_word[read.bank_id][read.sym_index][read.sc_index],
                   expect_exp0[read.bank_id][read.sym_index],
                   expect_exp1[read.bank_id][read.sym_index],
                   expect_flag[read.bank_id][read.sym_index]
                   ));
            end
            reads_checked++;
          end
        end
      end
    end
  end

  // Arbitration checks: writes first, then chest, sss, eq, one grant per macro
  int contested = 0;
  int write_blocked = 0;

  function automatic int macro_of(bit bank_id, logic [3:0] sym_index);
    return 5 * bank_id + sym_index % 5;
  endfunction

  always @(posedge clk) begin
    if (rst_n && !seq_srst) begin
      int write_macro;
      write_macro = dut.grid_wnext_valid ?
          macro_of(dut.grid_wnext_bank, {1'b0, dut.grid_wnext_macro}) : -1;
      for (int r = 0; r < READERS; r++) begin
        bit higher;
        higher = 1'b0;
        for (int h = 0; h < r; h++)
        if (req[h] && macro_of(bank[h], sym[h]) == macro_of(bank[r], sym[r])) higher = 1'b1;
        if (gnt[r] && !req[r]) fail($sformatf("reader %0d granted without a request", r));
        if (req[r] && gnt[r] && (higher || write_macro == macro_of(bank[r], sym[r]))) begin
          fail($sformatf("reader %0d granted over a write or a higher reader", r));
        end
        if (req[r] && !gnt[r] && !higher && write_macro != macro_of(bank[r], sym[r])) begin
          fail($sformatf("reader %0d refused with its macro free", r));
        end
        if (req[r] && !gnt[r] && higher) contested++;
        if (req[r] && !gnt[r] && write_macro == macro_of(bank[r], sym[r])) write_blocked++;
        if (gnt[r]) begin
          read_t read;
          read.search = r == SSS && sss_search;
          read.bank_id = bank[r];
          read.sym_index = sym[r];
          read.sc_index = sc[r];
          read.due = cycle + LATENCY;
          in_flight[r].push_back(read);
        end
      end
    end else if (rst_n && seq_srst) begin
      for (int r = 0; r < READERS; r++) if (gnt[r]) fail("grant during the soft reset");
    end
  end

  // One reader: random written symbols, request held until granted
  bit readers_on = 1'b0;
  int reader_reads[READERS];

  task automatic reader(int r);
    forever begin
      int wait_cycles = 0;
      bit picked = 1'b0;
      bit pick_bank;
      int pick_sym;
      @(posedge clk) #1;
      if (!readers_on) continue;
      for (int tries = 0; tries < 8 && !picked; tries++) begin
        pick_bank = $urandom % 2;
        pick_sym = $urandom % 14;
        picked = grid_written[14*pick_bank+pick_sym] && expect_written[pick_bank][pick_sym];
      end
      if (!picked || $urandom % 4 == 0) continue;
      req[r]  = 1'b1;
      bank[r] = pick_bank;
      sym[r]  = pick_sym[3:0];
      sc[r]   = 9'($urandom % 300);
      while (1) begin
        @(posedge clk);
        if (gnt[r]) break;
        wait_cycles++;
        if (wait_cycles > GRANT_LIMIT) begin
          fail($sformatf("reader %0d not granted within %0d cycles", r, GRANT_LIMIT));
          break;
        end
      end
      #1 req[r] = 1'b0;
      reader_reads[r]++;
    end
  endtask

  // Read every RE of a symbol through one reader
  task automatic read_symbol(int r, bit bank_id, int sym_index);
    for (int k = 0; k < 300; k++) begin
      req[r]  = 1'b1;
      bank[r] = bank_id;
      sym[r]  = sym_index[3:0];
      sc[r]   = k[8:0];
      do @(posedge clk); while (!gnt[r]);
      #1 req[r] = 1'b0;
    end
  endtask

  task automatic read_all(bit bank_id);
    fork
      for (int l = 0; l < 14; l += 3)
      if (expect_written[bank_id][l]) read_symbol(CHEST, bank_id, l);
      for (int l = 1; l < 14; l += 3) if (expect_written[bank_id][l]) read_symbol(SSS, bank_id, l);
      for (int l = 2; l < 14; l += 3) if (expect_written[bank_id][l]) read_symbol(EQ, bank_id, l);
    join
    repeat (LATENCY + 2) @(posedge clk);
    #1;
  endtask

  // Bank control
  task automatic allocate(bit bank_id);
    seq_bank_alloc = 1'b1;
    seq_bank_alloc_id = bank_id;
    @(posedge clk) #1;
    seq_bank_alloc = 1'b0;
    for (int l = 0; l < 14; l++) expect_written[bank_id][l] = 1'b0;
  endtask

  task automatic release_bank(bit bank_id);
    seq_bank_release = 1'b1;
    seq_bank_release_id = bank_id;
    @(posedge clk) #1;
    seq_bank_release = 1'b0;
  endtask

  task automatic wait_idle();
    int guard = 0;
    repeat (2) @(posedge clk);
    while (!grid_idle && guard < 100) begin
      @(posedge clk);
      guard++;
    end
    if (!grid_idle) fail("grid never went idle");
    #1;
  endtask

  task automatic check_flags();
    for (int b = 0; b < 2; b++) begin
      for (int l = 0; l < 14; l++) begin
        if (grid_written[14*b+l] != expect_written[b][l]) begin
          fail($sformatf("written flag of bank %0d sym %0d is %0d", b, l, grid_written[14*b+l]));
        end
        if (expect_written[b][l] && grid_overrun[14*b+l] != expect_flag[b][l]) begin
          fail($sformatf("overrun flag of bank %0d sym %0d is %0d", b, l, grid_overrun[14*b+l]));
        end
      end
    end
  endtask

  // Words of one macro row range, read through the RAM wrapper's array
  logic [63:0] peek_words[300];

  task automatic peek_macro0(ref int same);
    same = 0;
    for (int k = 0; k < 300; k++) begin
      if (dut.g_macro[0].u_ram.g_array.memory[k] === expect_word[0][0][k]) same++;
    end
  endtask

  task automatic hardware_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // Random traffic on both banks with readers running
  task automatic test_random();
    int order[28];
    cfg_carrier_inc = $urandom;
    allocate(0);
    allocate(1);
    for (int i = 0; i < 28; i++) order[i] = i;
    order.shuffle();
    readers_on = 1'b1;
    for (int i = 0; i < 28; i++) begin
      bit b = order[i] / 14;
      int l = order[i] % 14;
      if (i % 5 == 3) send_transform($urandom % 2, $urandom % 14, $urandom % 32, 0, 0, 0, 1'b1);
      send_transform(b, l, $urandom % 32, $urandom % 15, $urandom % 15, $urandom % 6 == 0, 1'b0,
                     i % 4 == 0);
      if (i % 7 == 0)
        $display("tb_grid: %0d transforms written, %0d reads checked", i + 1, reads_checked);
    end
    readers_on = 1'b0;
    repeat (GRANT_LIMIT + 8) @(posedge clk);
    wait_idle();
    check_flags();
    $display("tb_grid: reading every RE of both banks");
    read_all(0);
    read_all(1);
  endtask

  // Carrier rotation by a quarter turn and by zero
  task automatic test_rotation();
    int cr;
    int ci;
    allocate(0);
    cfg_carrier_inc = 32'd26843546;
    factor(0, cfg_carrier_inc, 0, cr, ci);
    if (cr != 0 || ci != 16384) fail($sformatf("quarter-turn factor %0d %0d", cr, ci));
    send_transform(0, 0, 0, 2, 3, 0);
    wait_idle();
    // Stored value must be j x
    for (int k = 0; k < 300; k++) begin
      for (int ant = 0; ant < 2; ant++) begin
        logic [31:0] x;
        logic [31:0] y;
        x = raw_word[0][0][k][32*ant+:32];
        y = expect_word[0][0][k][32*ant+:32];
        if (y[15:0] != 16'(sat16(-longint'($signed(x[31:16])))) || y[31:16] != x[15:0]) begin
          fail($sformatf("quarter turn of %h gives %h", x, y));
        end
      end
    end
    read_all(0);
    cfg_carrier_inc = 32'd0;
    send_transform(0, 5, 8, 0, 14, 1);
    wait_idle();
    read_all(0);
    check_flags();
  endtask

  // Sleep loses a released bank, gating off keeps it, allocation clears the flags
  task automatic test_sleep();
    int same;
    cfg_carrier_inc = $urandom;
    seq_gating = 1'b1;
    allocate(0);
    send_transform(0, 0, 5, 3, 4, 0);
    send_transform(0, 7, 9, 1, 1, 1);
    wait_idle();
    check_flags();
    read_all(0);
    peek_macro0(same);
    if (same != 300) fail($sformatf("only %0d of 300 words written before sleep", same));

    // Release with gating on
    release_bank(0);
    repeat (4) @(posedge clk);
    #1;
    peek_macro0(same);
    $display("tb_grid: %0d of 300 words survived sleep", same);
    if (same > 30) fail("a sleeping bank kept its contents");
    if (grid_written[0] !== 1'b1) fail("release cleared the written flag");
    allocate(0);
    check_flags();
    send_transform(0, 0, 6, 2, 2, 0);
    wait_idle();
    check_flags();
    read_all(0);

    // Release with gating off
    seq_gating = 1'b0;
    release_bank(0);
    repeat (4) @(posedge clk);
    #1;
    allocate(0);
    check_flags();
    peek_macro0(same);
    if (same != 300) fail($sformatf("%0d of 300 words kept with gating off", same));
  endtask

  // Soft reset and hardware reset in mid-transform, then traffic in the first cycle after
  task automatic test_resets();
    cfg_carrier_inc = $urandom;
    seq_gating = 1'b1;
    allocate(0);
    allocate(1);
    send_transform(0, 3, 4, 2, 2, 0);
    fork
      send_transform(1, 4, 4, 2, 2, 0, 1'b0, 1'b1);
      begin
        repeat (300) @(posedge clk);
        #1 seq_srst = 1'b1;
        abort_stream = 1'b1;
        for (int r = 0; r < READERS; r++) begin
          req[r]  = 1'b1;
          bank[r] = 0;
          sym[r]  = 4'd3;
        end
        repeat (2) @(posedge clk);
        #1 seq_srst = 1'b0;
        for (int r = 0; r < READERS; r++) req[r] = 1'b0;
      end
    join
    wait_idle();
    for (int b = 0; b < 2; b++) for (int l = 0; l < 14; l++) expect_written[b][l] = 1'b0;
    check_flags();

    // First cycle after the soft reset: allocation and a new transform
    allocate(1);
    send_transform(1, 9, 13, 0, 7, 1, 1'b0, 1'b1);
    wait_idle();
    check_flags();
    read_all(1);

    // Hardware reset in mid-transform
    fork
      send_transform(1, 10, 2, 2, 2, 0, 1'b0, 1'b1);
      begin
        repeat (200) @(posedge clk);
        #1 rst_n = 1'b0;
        abort_stream = 1'b1;
      end
    join
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int b = 0; b < 2; b++) for (int l = 0; l < 14; l++) expect_written[b][l] = 1'b0;
    check_flags();
    allocate(1);
    send_transform(1, 11, 3, 1, 1, 0, 1'b0, 1'b1);
    wait_idle();
    check_flags();
    read_all(1);
  endtask


  // Watch the written flag of one symbol while it is transformed again
  bit rearm_watch = 1'b0;
  bit rearm_bank;
  int rearm_sym;
  int rearm_writes = 0;
  int rearm_high_writes = 0;

  always @(posedge clk) begin
    if (rst_n && rearm_watch && dut.grid_wr_valid && dut.grid_wr_bank == rearm_bank &&
        dut.grid_wr_row >= 10'(300 * (rearm_sym / 5)) &&
        dut.grid_wr_row < 10'(300 * (rearm_sym / 5) + 300) &&
        {1'b0, dut.grid_wr_macro} == 4'(rearm_sym % 5)) begin
      rearm_writes++;
      if (grid_written[14*rearm_bank+rearm_sym]) rearm_high_writes++;
    end
  end

  // A symbol slot written again reads as not written until its new data is complete
  task automatic test_rearm();
    cfg_carrier_inc = $urandom;
    allocate(0);
    allocate(1);
    send_transform(0, 3, 4, 2, 2, 0);
    send_transform(1, 9, 4, 2, 2, 0);
    wait_idle();
    check_flags();
    read_all(0);

    $display("tb_grid: symbol 3 of bank 0 transformed again");
    rearm_bank = 0;
    rearm_sym = 3;
    rearm_watch = 1'b1;
    expect_written[0][3] = 1'b0;
    send_transform(0, 3, 7, 1, 3, 0);
    if (grid_written[3]) fail("written flag high right after the new transform's last bin");
    wait_idle();
    rearm_watch = 1'b0;
    if (rearm_writes != 300) fail($sformatf("%0d writes of the symbol seen", rearm_writes));
    if (rearm_high_writes != 0)
      fail($sformatf("%0d writes with the old written flag still set", rearm_high_writes));
    check_flags();
    read_all(0);

    $display("tb_grid: an inverse transform leaves the flags alone");
    send_transform(0, 3, 0, 0, 0, 0, 1'b1, 1'b1);
    wait_idle();
    check_flags();

    $display("tb_grid: two transforms of one symbol back to back");
    rearm_writes = 0;
    rearm_high_writes = 0;
    rearm_bank = 1;
    rearm_sym = 9;
    rearm_watch = 1'b1;
    expect_written[1][9] = 1'b0;
    send_transform(1, 9, 2, 2, 2, 0, 1'b0, 1'b1);
    expect_written[1][9] = 1'b0;
    send_transform(1, 9, 5, 3, 1, 0, 1'b0, 1'b1);
    wait_idle();
    rearm_watch = 1'b0;
    if (rearm_writes != 600) fail($sformatf("%0d writes of the symbol seen", rearm_writes));
    if (rearm_high_writes != 0)
      fail($sformatf("%0d writes with the written flag set", rearm_high_writes));
    check_flags();
    read_all(1);
  endtask

  // Largest phase error of a flat symbol after its ramp, in radians
  function automatic real flat_error(bit bank_id, int sym_index);
    real worst = 0.0;
    for (int k = 0; k < 300; k++) begin
      for (int ant = 0; ant < 2; ant++) begin
        logic [31:0] y = expect_word[bank_id][sym_index][k][32*ant+:32];
        real angle = $atan2($itor($signed(y[31:16])), $itor($signed(y[15:0])));
        if (angle < 0) angle = -angle;
        if (angle > worst) worst = angle;
      end
    end
    return worst;
  endfunction

  // Delay ramp: a flat channel delayed by a fraction of a sample comes out flat
  task automatic test_ramp();
    real delays[8] = '{0.37, 1.02, -0.38, 1.49, -1.49, 0.9, -0.1, 0.02};
    real limit = 0.01;
    real error;
    real band_edge;
    cfg_carrier_inc = 32'd0;
    allocate(0);
    allocate(1);
    readers_on = 1'b1;

    // Flat channels, the symbol at D + 1 after one at D with 0.9 samples of drift
    flat_on = 1'b1;
    for (int i = 0; i < 8; i++) begin
      int ramp = $rtoi($floor(delays[i] * 65536.0 + 0.5));
      flat_delay = delays[i];
      send_transform(0, i, i % 4, 1, 1, 0, 1'b0, 1'b0, ramp);
      error = flat_error(0, i);
      $display("tb_grid: delay %0.2f samples, ramp %0d, largest phase error %0.4f rad", delays[i],
               ramp, error);
      if (error > limit) fail($sformatf("phase error %0.4f rad above %0.2f", error, limit));
    end

    // The wrapped fraction leaves a phase of 2 pi 150 / 512 at the band edge
    flat_delay = 1.02;
    send_transform(0, 8, 0, 1, 1, 0, 1'b0, 1'b0, $rtoi($floor(0.02 * 65536.0 + 0.5)));
    band_edge = flat_error(0, 8);
    $display("tb_grid: delay 1.02 samples with the wrapped ramp 0.02, phase error %0.2f rad", band_edge);
    if (band_edge < 1.5) fail("the wrapped ramp left no phase error");
    flat_on = 1'b0;

    // Random bins with ramps over the whole range, the table written ahead in another order
    for (int b = 0; b < 2; b++) begin
      for (int l = 0; l < 14; l++) begin
        int ramp = $signed(22'($urandom));
        if (l == 12) ramp = 2097151;
        if (l == 13) ramp = -2097152;
        ramp_table[b][l] = ramp;
        seq_grid_ramp_valid = 1'b1;
        seq_grid_ramp_bank = b[0];
        seq_grid_ramp_sym = l[3:0];
        seq_grid_ramp_delay = ramp[21:0];
        @(posedge clk) #1;
      end
    end
    seq_grid_ramp_valid = 1'b0;

    // Read port of snp_trk
    for (int b = 0; b < 2; b++) begin
      for (int l = 0; l < 14; l++) begin
        chest_trk_bank = b[0];
        chest_trk_sym  = l[3:0];
        #1;
        if ($signed(grid_trk_ramp) != ramp_table[b][l]) begin
          fail($sformatf(
               "ramp read of bank %0d sym %0d is %0d, written %0d",
               b,
               l,
               $signed(grid_trk_ramp),
               ramp_table[b][l]
               ));
        end
      end
    end
    for (int l = 13; l >= 0; l--) begin
      send_transform(1, l, $urandom % 32, $urandom % 15, $urandom % 15, 0, 1'b0, l % 3 == 0, 0,
                     1'b0);
    end
    readers_on = 1'b0;
    repeat (GRANT_LIMIT + 8) @(posedge clk);
    wait_idle();
    check_flags();
    $display("tb_grid: reading every RE of both banks");
    read_all(0);
    read_all(1);
  endtask

  // Read every word of a search slot through the sss reader
  task automatic read_search_slot(bit bank_id, int slot);
    for (int k = 0; k < 240; k++) begin
      req[SSS]   = 1'b1;
      sss_search = 1'b1;
      bank[SSS]  = bank_id;
      sym[SSS]   = slot[3:0];
      sc[SSS]    = k[8:0];
      do @(posedge clk); while (!gnt[SSS]);
      #1 req[SSS] = 1'b0;
      sss_search = 1'b0;
    end
  endtask

  task automatic check_search_flags();
    for (int b = 0; b < 2; b++) begin
      for (int slot = 0; slot < 16; slot++) begin
        if (grid_search_written[16*b+slot] != search_written[b][slot]) begin
          fail($sformatf("search written flag of bank %0d slot %0d is %0d", b, slot,
                         grid_search_written[16*b+slot]));
        end
      end
    end
  endtask

  // Each search word sits in macro s mod 5 of its bank, row 240 (s div 5) + k
  task automatic check_search_layout(bit bank_id);
    int placed = 0;
    for (int slot = 0; slot < 16; slot++) begin
      for (int k = 0; k < 240; k++) begin
        logic [63:0] word;
        int macro;
        int row;
        macro = 5 * bank_id + slot % 5;
        row = 240 * (slot / 5) + k;
        case (macro)
          0: word = dut.g_macro[0].u_ram.g_array.memory[row];
          1: word = dut.g_macro[1].u_ram.g_array.memory[row];
          2: word = dut.g_macro[2].u_ram.g_array.memory[row];
          3: word = dut.g_macro[3].u_ram.g_array.memory[row];
          4: word = dut.g_macro[4].u_ram.g_array.memory[row];
          5: word = dut.g_macro[5].u_ram.g_array.memory[row];
          6: word = dut.g_macro[6].u_ram.g_array.memory[row];
          7: word = dut.g_macro[7].u_ram.g_array.memory[row];
          8: word = dut.g_macro[8].u_ram.g_array.memory[row];
          default: word = dut.g_macro[9].u_ram.g_array.memory[row];
        endcase
        if (word === search_word[bank_id][slot][k]) begin
          placed++;
        end else if (slot * 240 + k - placed < 3) begin
          fail($sformatf("search slot %0d sc %0d not at macro %0d row %0d", slot, k, macro, row));
        end
      end
    end
    $display("tb_grid: %0d of 3840 search words at their packed place in bank %0d", placed,
             bank_id);
  endtask

  // Sixteen search slots in one bank beside slot jobs in the other, with the readers on
  task automatic test_search();
    bit search_bank;
    int order[16];
    cfg_carrier_inc = $urandom;
    search_bank = $urandom % 2;
    allocate(search_bank);
    for (int slot = 0; slot < 16; slot++) search_written[search_bank][slot] = 1'b0;
    allocate(!search_bank);
    for (int slot = 0; slot < 16; slot++) order[slot] = slot;
    order.shuffle();
    readers_on = 1'b1;
    for (int i = 0; i < 16; i++) begin
      int slot = order[i];
      send_transform(search_bank, slot, $urandom % 32, $urandom % 15, $urandom % 15,
                     $urandom % 5 == 0, 1'b0, i % 3 == 0, 0, 1'b0, 1'b1);
      if (i % 2 == 0) begin
        send_transform(!search_bank, (i / 2) % 14, $urandom % 32, $urandom % 15, $urandom % 15,
                       1'b0, 1'b0, 1'b0, $urandom_range(2000, 0) - 1000);
      end
      if (i % 4 == 3)
        $display("tb_grid: %0d search slots written, %0d reads checked", i + 1, reads_checked);
    end
    readers_on = 1'b0;
    repeat (GRANT_LIMIT + 8) @(posedge clk);
    wait_idle();
    check_flags();
    check_search_flags();
    check_search_layout(search_bank);

    // Read every search word while the slot bank is read and rewritten
    $display("tb_grid: reading every search word");
    fork
      for (int slot = 0; slot < 16; slot++) read_search_slot(search_bank, slot);
      for (int l = 0; l < 8; l += 2) read_symbol(CHEST, !search_bank, l);
      for (int l = 1; l < 8; l += 2) read_symbol(EQ, !search_bank, l);
      send_transform(!search_bank, 13, 7, 3, 3, 1'b0, 1'b0, 1'b1);
    join
    wait_idle();
    check_flags();
    repeat (LATENCY + 2) @(posedge clk);
    #1;

    // A new transform of a slot re-arms its flag from its first word, and allocating the
    // other bank leaves the search flags alone
    fork
      send_transform(search_bank, 9, 4, 1, 1, 1'b0, 1'b0, 1'b1, 0, 1'b0, 1'b1);
      begin
        repeat (40) @(posedge clk);
        #1;
        if (grid_search_written[16*search_bank+9]) fail("search flag not re-armed by a rewrite");
      end
    join
    wait_idle();
    allocate(!search_bank);
    check_search_flags();
    allocate(search_bank);
    for (int slot = 0; slot < 16; slot++) search_written[search_bank][slot] = 1'b0;
    check_search_flags();
    check_flags();
  endtask

  // Run the selected test
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    $display("tb_grid: test %s, seed %0d", test_name, seed);
    hardware_reset();
    fork
      reader(CHEST);
      reader(SSS);
      reader(EQ);
    join_none
    repeat (2) @(posedge clk);
    #1;
    case (test_name)
      "random": test_random();
      "rotation": test_rotation();
      "sleep": test_sleep();
      "resets": test_resets();
      "rearm": test_rearm();
      "ramp": test_ramp();
      "search": test_search();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (8) @(posedge clk);
    for (int r = 0; r < READERS; r++) if (in_flight[r].size() != 0) fail("read data missing");
    $display(
        "tb_grid: %0d reads checked, %0d contested, %0d held by writes, %0d model checks, %0d errors",
        reads_checked, contested, write_blocked, model_checks, errors);
    if (search_reads > 0 || search_model_checks > 0) begin
      $display("tb_grid: %0d search reads and %0d search slots checked against the model",
               search_reads, search_model_checks);
    end
    if (errors == 0 && reads_checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

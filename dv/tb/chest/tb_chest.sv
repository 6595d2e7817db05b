// snp_chest unit testbench

module tb_chest;

  localparam int GRID_LATENCY = 3;
  localparam int EST_LATENCY = 5;
  localparam int SYMBOL_GAP = 700;

  `include "snp_model_dpi.svh"

  logic         clk = 1'b0;
  logic         rst_n = 1'b1;
  logic         seq_srst = 1'b0;
  logic         seq_job_valid = 1'b0;
  logic         seq_job_late = 1'b0;
  logic [  2:0] seq_job_ctx = '0;
  logic         seq_job_bank = 1'b0;
  logic [191:0] seq_job_desc = '0;
  logic [ 11:0] seq_slot_adv = '0;
  logic [ 27:0] grid_written = '0;
  logic         chest_grid_req;
  logic         chest_grid_bank;
  logic [  3:0] chest_grid_sym;
  logic [  8:0] chest_grid_sc;
  logic         grid_chest_gnt;
  logic         grid_chest_rvalid;
  logic [ 63:0] grid_chest_rdata;
  logic [  5:0] grid_chest_rexp0;
  logic [  5:0] grid_chest_rexp1;
  logic         chest_rs_start;
  logic [191:0] chest_rs_desc;
  logic [  3:0] chest_rs_sym;
  logic         chest_rs_second;
  logic         rs_dmrs_valid = 1'b0;
  logic         chest_rs_ready;
  logic [  8:0] rs_dmrs_sc = '0;
  logic [  1:0] rs_dmrs_ref = '0;
  logic         rs_dmrs_kprime = 1'b0;
  logic         rs_dmrs_last = 1'b0;
  logic         eq_est_req = 1'b0;
  logic [  2:0] eq_est_ctx = '0;
  logic [  3:0] eq_est_sym = '0;
  logic [  8:0] eq_est_sc = '0;
  logic         chest_est_rvalid;
  logic [127:0] chest_est_rdata;
  logic [ 23:0] chest_est_noise;
  logic [ 83:0] chest_est_ready;
  logic [ 83:0] chest_est_early;
  logic [  8:0] chest_est_fill;
  logic [ 35:0] chest_ctx_exp;
  logic         eq_sym_done = 1'b0;
  logic [  2:0] eq_sym_done_ctx = '0;
  logic [  3:0] eq_sym_done_sym = '0;
  logic         eq_job_done = 1'b0;
  logic [  2:0] eq_job_done_ctx = '0;
  logic         chest_idle;
  logic [  1:0] cfg_ds_class = '0;
  logic [  1:0] cfg_snr_class = '0;
  logic [  9:0] cfg_cell_id = '0;
  logic         cfg_trk_ds_enable = 1'b0;
  logic [  1:0] trk_ds_class = '0;
  logic         chest_ifft_valid;
  logic         fft_ifft_ready;
  logic [ 63:0] chest_ifft_data;
  logic         chest_ifft_last;
  logic         chest_trk_valid;
  logic         chest_trk_bank;
  logic [  3:0] chest_trk_sym;
  logic [  5:0] chest_trk_exp;
  logic [ 31:0] chest_trk_freq_re;
  logic [ 31:0] chest_trk_freq_im;
  logic [  3:0] chest_trk_freq_delta;
  logic [ 31:0] chest_trk_time_re;
  logic [ 31:0] chest_trk_time_im;
  logic         chest_trk_time_valid;
  logic [  3:0] chest_trk_time_dist;
  logic [ 23:0] chest_trk_noise;

  always #5 clk = !clk;

  // Give the asynchronous reset an edge before the first clock
  initial #1 rst_n = 1'b0;

  // Gate the unit clock as snp_seq does, open around the soft reset
  logic   chest_clk;
  logic   srst_q = 1'b0;
  logic   chest_gate_en;
  longint clock_on_cycles = 0;
  longint run_cycles = 0;

  always @(posedge clk) srst_q <= seq_srst;

  assign chest_gate_en = !chest_idle || seq_job_valid || eq_est_req || eq_sym_done ||
      eq_job_done || seq_srst || srst_q;

  snp_clk_gate u_gate (
      .clk    (clk),
      .en     (chest_gate_en),
      .test_en(1'b0),
      .gclk   (chest_clk)
  );

  always @(posedge clk) begin
    if (rst_n) begin
      run_cycles++;
      if (chest_gate_en) clock_on_cycles++;
    end
  end

  snp_chest dut (
      .clk                 (chest_clk),
      .rst_n               (rst_n),
      .test_en             (1'b0),
      .seq_srst            (seq_srst),
      .seq_ram_sleep_chest (1'b0),
      .seq_job_valid       (seq_job_valid),
      .seq_job_ctx         (seq_job_ctx),
      .seq_job_bank        (seq_job_bank),
      .seq_job_late        (seq_job_late),
      .seq_job_desc        (seq_job_desc),
      .seq_slot_adv        (seq_slot_adv),
      .grid_written        (grid_written),
      .chest_grid_req      (chest_grid_req),
      .chest_grid_bank     (chest_grid_bank),
      .chest_grid_sym      (chest_grid_sym),
      .chest_grid_sc       (chest_grid_sc),
      .grid_chest_gnt      (grid_chest_gnt),
      .grid_chest_rvalid   (grid_chest_rvalid),
      .grid_chest_rdata    (grid_chest_rdata),
      .grid_chest_rexp0    (grid_chest_rexp0),
      .grid_chest_rexp1    (grid_chest_rexp1),
      .grid_chest_rflag    (1'b0),
      .chest_rs_start      (chest_rs_start),
      .chest_rs_desc       (chest_rs_desc),
      .chest_rs_sym        (chest_rs_sym),
      .chest_rs_second     (chest_rs_second),
      .rs_dmrs_valid       (rs_dmrs_valid),
      .chest_rs_ready      (chest_rs_ready),
      .rs_dmrs_sc          (rs_dmrs_sc),
      .rs_dmrs_ref         (rs_dmrs_ref),
      .rs_dmrs_kprime      (rs_dmrs_kprime),
      .rs_dmrs_last        (rs_dmrs_last),
      .eq_est_req          (eq_est_req),
      .eq_est_ctx          (eq_est_ctx),
      .eq_est_sym          (eq_est_sym),
      .eq_est_sc           (eq_est_sc),
      .chest_est_rvalid    (chest_est_rvalid),
      .chest_est_rdata     (chest_est_rdata),
      .chest_est_noise     (chest_est_noise),
      .chest_est_ready     (chest_est_ready),
      .chest_est_early     (chest_est_early),
      .chest_est_fill      (chest_est_fill),
      .chest_ctx_exp       (chest_ctx_exp),
      .eq_sym_done         (eq_sym_done),
      .eq_sym_done_ctx     (eq_sym_done_ctx),
      .eq_sym_done_sym     (eq_sym_done_sym),
      .eq_job_done         (eq_job_done),
      .eq_job_done_ctx     (eq_job_done_ctx),
      .cfg_ds_class        (cfg_ds_class),
      .cfg_snr_class       (cfg_snr_class),
      .cfg_cell_id         (cfg_cell_id),
      .cfg_trk_ds_enable   (cfg_trk_ds_enable),
      .trk_ds_class        (trk_ds_class),
      .chest_ifft_valid    (chest_ifft_valid),
      .fft_ifft_ready      (fft_ifft_ready),
      .chest_ifft_data     (chest_ifft_data),
      .chest_ifft_last     (chest_ifft_last),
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
      .chest_idle          (chest_idle)
  );

  // Case contents
  typedef struct {
    int ctx;
    int bank;
    logic [191:0] desc;
    int late_after;
  } job_t;
  job_t jobs[$];
  logic [63:0] grid_word[28][300];
  logic [5:0] grid_exp[28][2];
  int rs_sc[int][$];
  int rs_ref[int][$];
  int rs_kprime[int][$];
  int expected[string][8];
  int noise_exact[string];
  real noise_awgn[string];
  real noise_tolerance[string];
  bit noise_checked[string];
  int noise_errors = 0;
  bit soft_reset_case = 1'b0;
  bit again_case = 1'b0;
  bit ifft_hold_case = 1'b0;

  // Tracking expectations
  longint trk_expected[string][11];
  bit trk_seen[string];
  int trk_records = 0;
  int trk_errors = 0;
  logic [63:0] ifft_expected[int];
  int ifft_count_expected = -1;
  int class_expected[int][2];
  real limit_db;
  int stall_max;
  int errors = 0;
  longint cycle = 0;
  longint max_cycles = 2000000;
  real error_power = 0.0;
  real signal_power = 0.0;
  int reads = 0;
  int open_reads = 0;
  int close_reads = 0;

  // Reference model expectations
  bit model_check = 1'b0;
  int model_word[string][SNP_MODEL_EST_WORDS];
  int model_exp[int];
  int model_compared = 0;
  int model_mismatches = 0;
  int noise_mismatches = 0;
  int exp_mismatches = 0;

  function automatic string key(int ctx, int sym, int sc);
    return $sformatf("%0d_%0d_%0d", ctx, sym, sc);
  endfunction

  task automatic load_case(string path);
    int fd;
    string word;
    int values[8];
    int ctx, bank, sym, sc, count, code, e0, e1, adv;
    logic [31:0] desc_word[6];
    logic [63:0] re_word;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_chest: cannot open %s", path);
    for (int index = 0; index < 28; index++) begin
      for (int k = 0; k < 300; k++) grid_word[index][k] = '0;
    end
    forever begin
      code = $fscanf(fd, "%s", word);
      if (code != 1 || word == "end") break;
      case (word)
        "adv": begin
          code = $fscanf(fd, "%d %d", bank, adv);
          seq_slot_adv[bank*6+:6] = adv[5:0];
        end
        "limit": code = $fscanf(fd, "%f", limit_db);
        "stall": code = $fscanf(fd, "%d", stall_max);
        "job": begin
          code = $fscanf(
              fd,
              "%d %d %h %h %h %h %h %h",
              ctx,
              bank,
              desc_word[0],
              desc_word[1],
              desc_word[2],
              desc_word[3],
              desc_word[4],
              desc_word[5]
          );
          jobs.push_back(
              '{ctx, bank,
              {desc_word[5], desc_word[4], desc_word[3], desc_word[2], desc_word[1], desc_word[0]},
              -1});
        end
        "late": begin
          code = $fscanf(fd, "%d %d", ctx, sym);
          foreach (jobs[index]) if (jobs[index].ctx == ctx) jobs[index].late_after = sym;
        end
        "srst": soft_reset_case = 1'b1;
        "cell": begin
          code = $fscanf(fd, "%d", values[0]);
          cfg_cell_id = values[0][9:0];
        end
        "again": again_case = 1'b1;
        "ifft_hold": ifft_hold_case = 1'b1;
        "cfg": begin
          code = $fscanf(fd, "%d %d %d %d", values[0], values[1], values[2], values[3]);
          cfg_ds_class = values[0][1:0];
          cfg_snr_class = values[1][1:0];
          cfg_trk_ds_enable = values[2][0];
          trk_ds_class = values[3][1:0];
        end
        "trk": begin
          longint fields[11];
          for (int index = 0; index < 11; index++) code = $fscanf(fd, "%d", fields[index]);
          trk_expected[$sformatf("%0d_%0d", fields[0], fields[1])] = fields;
        end
        "ifft": begin
          logic [63:0] bin_word;
          code = $fscanf(fd, "%d %h", sc, bin_word);
          ifft_expected[sc] = bin_word;
        end
        "ifft_count": code = $fscanf(fd, "%d", ifft_count_expected);
        "class": begin
          code = $fscanf(fd, "%d %d %d", ctx, values[0], values[1]);
          class_expected[ctx] = '{values[0], values[1]};
        end
        "noise": begin
          real awgn, tolerance;
          code = $fscanf(fd, "%d %d %d %f %f", ctx, sym, e0, awgn, tolerance);
          noise_exact[key(ctx, sym, 0)] = e0;
          noise_awgn[key(ctx, sym, 0)] = awgn;
          noise_tolerance[key(ctx, sym, 0)] = tolerance;
        end
        "rs": begin
          code = $fscanf(fd, "%d %d %d", e0, sym, count);
          for (int index = 0; index < count; index++) begin
            code = $fscanf(fd, "%d %d %d", sc, values[0], values[1]);
            rs_sc[e0*16+sym].push_back(sc);
            rs_ref[e0*16+sym].push_back(values[0]);
            rs_kprime[e0*16+sym].push_back(values[1]);
          end
        end
        "exp_grid": begin
          code = $fscanf(fd, "%d %d %d %d", bank, sym, e0, e1);
          grid_exp[bank*14+sym][0] = e0[5:0];
          grid_exp[bank*14+sym][1] = e1[5:0];
        end
        "re": begin
          code = $fscanf(fd, "%d %d %d %h", bank, sym, sc, re_word);
          grid_word[bank*14+sym][sc] = re_word;
        end
        "exp": begin
          code = $fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %d",
              ctx,
              sym,
              sc,
              values[0],
              values[1],
              values[2],
              values[3],
              values[4],
              values[5],
              values[6],
              values[7]
          );
          expected[key(ctx, sym, sc)] = values;
        end
        default: $fatal(1, "tb_chest: bad line %s", word);
      endcase
    end
    $fclose(fd);
  endtask

  // Progress of the unit stages
  always @(posedge clk) begin
    if (dut.chest_cmd_valid)
      $display(
          "tb_chest: cycle %0d, measure symbol %0d page %0d",
          cycle,
          dut.chest_cmd_sym,
          dut.chest_cmd_page
      );
    if (dut.chest_meas_done)
      $display("tb_chest: cycle %0d, measured, noise %0d", cycle, dut.chest_meas_noise);
    if (dut.chest_est_done)
      $display(
          "tb_chest: cycle %0d, estimate of symbol %0d in buffer %0d",
          cycle,
          dut.chest_est_sym,
          dut.u_buf.write_buf
      );
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("tb_chest: watchdog after %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Grid read port, with refused grants, no grant and no data in flight across a soft reset
  logic [8:0] read_sc[GRID_LATENCY];
  logic [4:0] read_slot[GRID_LATENCY];
  logic read_valid[GRID_LATENCY];
  logic grant_roll = 1'b1;
  always @(negedge clk) grant_roll <= $urandom_range(0, 4) != 0;
  assign grid_chest_gnt = chest_grid_req && grant_roll && !seq_srst;
  always @(posedge clk) begin
    read_valid[0] <= chest_grid_req && grid_chest_gnt;
    read_sc[0] <= chest_grid_sc;
    read_slot[0] <= chest_grid_bank * 14 + chest_grid_sym;
    for (int stage = 1; stage < GRID_LATENCY; stage++) begin
      read_valid[stage] <= read_valid[stage-1] && !seq_srst;
      read_sc[stage] <= read_sc[stage-1];
      read_slot[stage] <= read_slot[stage-1];
    end
    if (chest_grid_req && grid_chest_gnt && !grid_written[chest_grid_bank*14+chest_grid_sym]) begin
      $display("tb_chest: read of unwritten symbol %0d", chest_grid_sym);
      errors++;
    end
  end
  assign grid_chest_rvalid = read_valid[GRID_LATENCY-1];
  assign grid_chest_rdata  = grid_word[read_slot[GRID_LATENCY-1]][read_sc[GRID_LATENCY-1]];
  assign grid_chest_rexp0  = grid_exp[read_slot[GRID_LATENCY-1]][0];
  assign grid_chest_rexp1  = grid_exp[read_slot[GRID_LATENCY-1]][1];

  // Traffic stops at a soft reset
  bit abort = 1'b0;

  // DMRS stream stand-in, dropped by the soft reset like snp_rs
  initial begin
    forever begin
      int list;
      @(posedge clk);
      if (chest_rs_start && rst_n) begin
        list = chest_rs_desc[1:0] * 16 + chest_rs_sym;
        if (!rs_sc.exists(list)) begin
          $display("tb_chest: no DMRS list for type %0d symbol %0d", chest_rs_desc[1:0],
                   chest_rs_sym);
          errors++;
        end else begin
          // Drive at the falling edge and sample ready there, where it is settled
          for (int index = 0; index < rs_sc[list].size() && !abort; index++) begin
            @(negedge clk);
            while ($urandom_range(0, 3) == 0) @(negedge clk);
            if (abort) break;
            rs_dmrs_valid = 1'b1;
            rs_dmrs_sc = rs_sc[list][index][8:0];
            rs_dmrs_ref = rs_ref[list][index][1:0];
            rs_dmrs_kprime = rs_kprime[list][index][0];
            rs_dmrs_last = index == rs_sc[list].size() - 1;
            #1;
            while (!chest_rs_ready && !abort) begin
              @(negedge clk);
              #1;
            end
            if (abort) break;
            @(posedge clk);
            #1;
            rs_dmrs_valid = 1'b0;
          end
          rs_dmrs_valid = 1'b0;
        end
      end
    end
  end

  // Run the model on each job over the grid of its bank
  task automatic load_model();
    foreach (jobs[index]) begin
      int words[6];
      int est[SNP_MODEL_EST_WORDS];
      int bank, adv, status, start, count, first_sc, width;
      bank = jobs[index].bank;
      adv  = seq_slot_adv[bank*6+:6];
      void'(snp_model_grid_clear());
      for (int sym = 0; sym < 14; sym++) begin
        logic signed [5:0] exponent[2];
        for (int k = 0; k < 300; k++) begin
          logic signed [15:0] field[4];
          for (int part = 0; part < 4; part++) field[part] = grid_word[bank*14+sym][k][part*16+:16];
          void'(snp_model_grid_put(sym, k, field[0], field[1], field[2], field[3]));
        end
        exponent[0] = grid_exp[bank*14+sym][0];
        exponent[1] = grid_exp[bank*14+sym][1];
        void'(snp_model_grid_put_exp(sym, exponent[0], exponent[1], 0));
      end

      for (int part = 0; part < 6; part++) words[part] = jobs[index].desc[part*32+:32];
      status = snp_model_chest_run(words, int'(cfg_cell_id), 0, adv);
      if (status != SNP_MODEL_OK) begin
        $display("tb_chest: model refused job %0d, status %0d", jobs[index].ctx, status);
        errors++;
        continue;
      end
      model_exp[jobs[index].ctx] = snp_model_chest_exponent();

      // Read back every estimate of the job through the time rule
      start = jobs[index].desc[21:18];
      count = jobs[index].desc[25:22];
      first_sc = job_first_sc(jobs[index].desc);
      width = job_width(jobs[index].desc);
      for (int sym = start; sym < start + count; sym++) begin
        for (int k = first_sc; k < first_sc + width; k++) begin
          string name;
          name   = key(jobs[index].ctx, sym, k);
          status = snp_model_chest_estimate(sym, k, est);
          if (status != SNP_MODEL_OK) begin
            $display("tb_chest: model has no estimate for %s, status %0d", name, status);
            errors++;
          end else begin
            model_word[name] = est;
          end
        end
      end
      $display("tb_chest: model ran job %0d, adv %0d, E_ref %0d, %0d estimate words",
               jobs[index].ctx, adv, model_exp[jobs[index].ctx], count * width);
    end
  endtask

  // Compare one returned word with the model, bit for bit
  function automatic string lane_name(int lane);
    return $sformatf("L%0dA%0d %s", lane / 4, (lane / 2) % 2, lane % 2 != 0 ? "im" : "re");
  endfunction

  task automatic check_model(int ctx, int sym, int sc);
    string name;
    int want[SNP_MODEL_EST_WORDS];
    int seen[8];
    int bad_lane;
    logic [5:0] seen_exp;
    name = key(ctx, sym, sc);
    if (!model_word.exists(name)) begin
      $display("tb_chest: no model word for %s", name);
      errors++;
      return;
    end
    want = model_word[name];
    model_compared++;

    // Unpack the word before printing, signed lanes
    for (int lane = 0; lane < 8; lane++) begin
      logic signed [15:0] field;
      field = chest_est_rdata[lane*16+:16];
      seen[lane] = field;
    end

    bad_lane = -1;
    for (int lane = 7; lane >= 0; lane--) if (seen[lane] != want[lane]) bad_lane = lane;
    if (bad_lane >= 0) begin
      if (model_mismatches == 0) begin
        $display("tb_chest: first estimate mismatch at job %0d symbol %0d subcarrier %0d, lane %s",
                 ctx, sym, sc, lane_name(bad_lane));
        for (int lane = 0; lane < 8; lane++) begin
          string marker;
          marker = seen[lane] != want[lane] ? "  <<" : "";
          $display("tb_chest:   %s seen %0d, model %0d%s", lane_name(lane), seen[lane], want[lane],
                   marker);
        end
      end
      model_mismatches++;
    end

    if ($unsigned(chest_est_noise) != want[SNP_MODEL_EST_NOISE0]) begin
      if (noise_mismatches == 0)
        $display(
            "tb_chest: first noise mismatch at job %0d symbol %0d subcarrier %0d, seen %0d, model %0d",
            ctx,
            sym,
            sc,
            chest_est_noise,
            want[SNP_MODEL_EST_NOISE0]
        );
      noise_mismatches++;
    end

    // Check E_ref of the context while its estimates are read
    seen_exp = chest_ctx_exp[ctx*6+:6];
    if (model_exp.exists(ctx) && $signed(seen_exp) != model_exp[ctx]) begin
      if (exp_mismatches == 0)
        $display("tb_chest: job %0d E_ref %0d, model %0d", ctx, $signed(seen_exp), model_exp[ctx]);
      exp_mismatches++;
    end
  endtask

  // Check every estimate word and its noise five cycles after the read
  int pending_ctx[$];
  int pending_sym[$];
  int pending_sc[$];
  longint pending_cycle[$];
  int responses = 0;

  task automatic check_noise(int ctx, int sym);
    string name;
    real   ratio;
    name = key(ctx, sym, 0);
    if (!noise_exact.exists(name)) begin
      $display("tb_chest: no expected noise for job %0d symbol %0d", ctx, sym);
      errors++;
      return;
    end
    if (chest_est_noise != noise_exact[name]) begin
      if (noise_errors < 5)
        $display(
            "tb_chest: job %0d symbol %0d noise %0d, definition gives %0d",
            ctx,
            sym,
            chest_est_noise,
            noise_exact[name]
        );
      noise_errors++;
      errors++;
    end
    if (noise_checked.exists(name)) return;
    noise_checked[name] = 1'b1;
    if (noise_tolerance[name] < 0.0) begin
      $display("tb_chest: job %0d symbol %0d noise %0d, definition %0d, no AWGN", ctx, sym,
               chest_est_noise, noise_exact[name]);
      return;
    end
    ratio = $itor(chest_est_noise) / noise_awgn[name];
    $display(
        "tb_chest: job %0d symbol %0d noise %0d, definition %0d, AWGN %0.0f, ratio %0.3f, tolerance %0.3f",
        ctx, sym, chest_est_noise, noise_exact[name], noise_awgn[name], ratio,
        noise_tolerance[name]);
    if (ratio > 1.0 + noise_tolerance[name] || ratio < 1.0 - noise_tolerance[name]) begin
      $display("tb_chest: noise of job %0d symbol %0d outside the AWGN tolerance", ctx, sym);
      errors++;
    end
  endtask

  always @(posedge clk) begin
    if (eq_est_req && !seq_srst) begin
      pending_ctx.push_back(eq_est_ctx);
      pending_sym.push_back(eq_est_sym);
      pending_sc.push_back(eq_est_sc);
      pending_cycle.push_back(cycle);
    end
    if (chest_est_rvalid) begin
      int ctx, sym, sc;
      longint issued;
      if (pending_ctx.size() == 0) begin
        $display("tb_chest: estimate without a read");
        errors++;
      end else begin
        ctx = pending_ctx.pop_front();
        sym = pending_sym.pop_front();
        sc = pending_sc.pop_front();
        issued = pending_cycle.pop_front();
        if (cycle - issued != EST_LATENCY) begin
          $display("tb_chest: estimate after %0d cycles", cycle - issued);
          errors++;
        end
        if (!expected.exists(key(ctx, sym, sc))) begin
          $display("tb_chest: no expected word for %s", key(ctx, sym, sc));
          errors++;
        end else begin
          for (int lane = 0; lane < 8; lane++) begin
            real got, want;
            got  = $itor($signed(chest_est_rdata[lane*16+:16]));
            want = $itor(expected[key(ctx, sym, sc)][lane]);
            error_power += (got - want) * (got - want);
            signal_power += want * want;
          end
        end
        check_noise(ctx, sym);
        if (model_check) check_model(ctx, sym, sc);
        responses++;
      end
    end
  end

  // Compare each tracking record with the case script's sums
  always @(posedge clk) begin
    if (chest_trk_valid) begin
      string  name;
      longint seen [11];
      name = $sformatf("%0d_%0d", chest_trk_bank, chest_trk_sym);
      seen = '{
          chest_trk_bank,
          chest_trk_sym,
          $signed(chest_trk_exp),
          $signed(chest_trk_freq_re),
          $signed(chest_trk_freq_im),
          chest_trk_freq_delta,
          $signed(chest_trk_time_re),
          $signed(chest_trk_time_im),
          chest_trk_time_valid,
          chest_trk_time_dist,
          chest_trk_noise
      };
      trk_records++;
      if (!trk_expected.exists(name)) begin
        $display("tb_chest: tracking record for bank and symbol %s not expected", name);
        trk_errors++;
      end else begin
        trk_seen[name] = 1'b1;
        $display(
            "tb_chest: cycle %0d, tracking record of symbol %0d, freq (%0d, %0d), time (%0d, %0d) valid %0b",
            cycle, chest_trk_sym, seen[3], seen[4], seen[6], seen[7], seen[8]);
        for (int field = 0; field < 11; field++) begin
          if (seen[field] != trk_expected[name][field]) begin
            $display("tb_chest: tracking record %s field %0d is %0d, expected %0d", name, field,
                     seen[field], trk_expected[name][field]);
            trk_errors++;
          end
        end
      end
    end
  end

  // Inverse FFT input stand-in, with random ready and a hold for the skip case
  bit ifft_release = 1'b0;
  bit ready_roll = 1'b1;
  int ifft_index = 0;
  int ifft_streams = 0;
  int ifft_errors = 0;
  always @(negedge clk) ready_roll <= $urandom_range(0, 3) != 0;
  assign fft_ifft_ready = ready_roll && (!ifft_hold_case || ifft_release) && !seq_srst;
  always @(posedge clk) begin
    if (seq_srst) ifft_index <= 0;
    if (chest_ifft_valid && fft_ifft_ready && !seq_srst) begin
      logic [63:0] want;
      want = ifft_expected.exists(ifft_index) ? ifft_expected[ifft_index] : 64'd0;
      if (chest_ifft_data != want) begin
        if (ifft_errors < 5)
          $display(
              "tb_chest: inverse FFT bin %0d is %h, expected %h", ifft_index, chest_ifft_data, want
          );
        ifft_errors++;
      end
      if (chest_ifft_last != (ifft_index == 511)) begin
        $display("tb_chest: inverse FFT last flag %0b at bin %0d", chest_ifft_last, ifft_index);
        ifft_errors++;
      end
      if (chest_ifft_last) begin
        ifft_streams++;
        $display("tb_chest: cycle %0d, inverse FFT stream %0d complete", cycle, ifft_streams);
        ifft_index <= 0;
      end else begin
        ifft_index <= ifft_index + 1;
      end
    end
  end

  // Check the classes that the filter uses for each estimate
  int class_errors = 0;
  int class_checks = 0;
  always @(posedge clk) begin
    if (dut.chest_est_done && !dut.chest_est_discard) begin
      int ctx;
      logic [3:0] used;
      ctx  = dut.chest_est_ctx;
      used = dut.u_filt.filt_class;
      class_checks++;
      if (!class_expected.exists(
              ctx
          ) || used != {class_expected[ctx][0][1:0], class_expected[ctx][1][1:0]}) begin
        $display("tb_chest: job %0d estimate with delay-spread class %0d and SNR class %0d", ctx,
                 used[3:2], used[1:0]);
        class_errors++;
      end
    end
  end

  // Tell whether snp_eq finds no data RE in a job symbol
  function automatic bit empty_symbol(logic [191:0] desc, int sym);
    bit type2, double, dmrs;
    int groups;
    logic [13:0] positions;
    if (desc[1:0] == 2'd1) return sym == desc[21:18];
    if (desc[1:0] != 2'd3) return 1'b0;
    type2 = desc[96+24];
    double = desc[96+25];
    groups = desc[96+26+:2];
    positions = desc[128+17+:14];
    dmrs = positions[sym] || (double && sym > 0 && positions[sym-1]);
    return dmrs && (type2 ? groups == 3 : groups >= 2);
  endfunction

  // Subcarriers of a job, the SSB ones for an SSB job
  function automatic int job_first_sc(logic [191:0] desc);
    return 12 * desc[96+18-:5] + (desc[1:0] == 2'd1 ? int'(desc[160+18+:4]) : 0);
  endfunction

  function automatic int job_width(logic [191:0] desc);
    return desc[1:0] == 2'd1 ? 240 : 12 * desc[96+23-:5];
  endfunction

  // SSB symbol 0 has no PBCH, and SSB symbol 2 none between the two PBCH spans
  function automatic bit pbch_skip(logic [191:0] desc, int sym, int sc);
    int relative = sym - desc[21:18];
    int k = sc - job_first_sc(desc);
    if (desc[1:0] != 2'd1) return 1'b0;
    return relative == 0 || (relative == 2 && k >= 48 && k < 192);
  endfunction

  // Keep the flags of the previous cycle, which snp_eq decides on
  logic [83:0] ready_seen = '0;
  logic [83:0] early_seen = '0;
  logic [ 8:0] fill_seen = '0;
  bit          lagged_reads = 1'b0;
  always @(posedge clk) begin
    ready_seen <= chest_est_ready;
    early_seen <= chest_est_early;
    fill_seen  <= chest_est_fill;
  end

  function automatic bit readable(int ctx, int sym, int sc);
    if (lagged_reads)
      return ready_seen[ctx*14+sym] || early_seen[ctx*14+sym] && sc < int'(fill_seen);
    return chest_est_ready[ctx*14+sym] || chest_est_early[ctx*14+sym] && sc < int'(chest_est_fill);
  endfunction

  // Hold a read at random, or while its subcarrier is not yet readable
  function automatic bit hold_read(int ctx, int sym, int sc);
    return !lagged_reads && $urandom_range(0, 3) == 0 || !readable(ctx, sym, sc);
  endfunction

  // Start a symbol on the flags, or with lagged reads only once its open estimate is
  // within 16 subcarriers of its end, so that the reads run across the estimate's close
  function automatic bit startable(int ctx, int sym, int first_sc, int count);
    if (!lagged_reads) return chest_est_ready[ctx*14+sym] || chest_est_early[ctx*14+sym];
    return ready_seen[ctx*14+sym] ||
        early_seen[ctx*14+sym] && int'(fill_seen) + 16 >= first_sc + count;
  endfunction

  // Read one job symbol the way snp_eq does, with no read for a symbol without data,
  // starting on an open estimate and reading it only below its fill
  task automatic read_symbol(int ctx, int sym, int first_sc, int count, bit empty,
                             logic [191:0] desc);
    int stall;
    while (!startable(ctx, sym, first_sc, count) && !abort) @(posedge clk);
    if (abort) return;
    stall = stall_max > 0 ? $urandom_range(0, stall_max) : 0;
    repeat (stall) @(posedge clk);
    for (int k = first_sc; k < first_sc + count && !empty; k++) begin
      if (pbch_skip(desc, sym, k)) continue;
      @(negedge clk);
      while (hold_read(
          ctx, sym, k
      ) && !abort) begin
        eq_est_req = 1'b0;
        @(negedge clk);
      end
      if (abort) begin
        eq_est_req = 1'b0;
        return;
      end
      eq_est_req = 1'b1;
      eq_est_ctx = ctx[2:0];
      eq_est_sym = sym[3:0];
      eq_est_sc  = k[8:0];
      reads++;
      if (!chest_est_ready[ctx*14+sym]) open_reads++;
      if (lagged_reads && early_seen[ctx*14+sym] && !chest_est_early[ctx*14+sym]) close_reads++;
    end
    @(negedge clk);
    eq_est_req = 1'b0;
    repeat (EST_LATENCY + 1) @(negedge clk);
    if (abort) return;
    eq_sym_done = 1'b1;
    eq_sym_done_ctx = ctx[2:0];
    eq_sym_done_sym = sym[3:0];
    @(negedge clk);
    eq_sym_done = 1'b0;
  endtask

  // End the last job in the cycle in which the estimate stage samples whether the job
  // is still open, for the estimate of the job's last symbol
  bit close_on_estimate = 1'b0;
  function automatic bit estimate_sampled(int ctx, int sym);
    return dut.u_filt.done_load && dut.u_filt.filt_ctx == ctx && dut.u_filt.filt_sym == sym;
  endfunction

  task automatic close_at_estimate(int ctx, int sym);
    while (!estimate_sampled(ctx, sym) && !abort) @(negedge clk);
    if (abort) return;
    $display("tb_chest: cycle %0d, job %0d closed as the estimate of symbol %0d starts", cycle,
             ctx, sym);
  endtask

  // Run the jobs of one slot, entered at a falling edge
  bit dispatched[$];
  bit finished[$];
  bit reader_done;
  task automatic run_slot(bit with_reset);
    abort = 1'b0;
    reader_done = 1'b0;
    dispatched.delete();
    finished.delete();
    foreach (jobs[index]) begin
      dispatched.push_back(1'b0);
      finished.push_back(1'b0);
    end

    // Dispatch the jobs that are not late, one per cycle
    foreach (jobs[index]) begin
      if (jobs[index].late_after < 0) begin
        seq_job_valid = 1'b1;
        seq_job_ctx = jobs[index].ctx[2:0];
        seq_job_bank = jobs[index].bank[0];
        seq_job_desc = jobs[index].desc;
        dispatched[index] = 1'b1;
        @(negedge clk);
      end
    end
    seq_job_valid = 1'b0;

    fork
      // Write the symbols one by one
      begin
        for (int sym = 0; sym < 14 && !abort; sym++) begin
          for (int wait_cycle = 0; wait_cycle < SYMBOL_GAP && !abort; wait_cycle++) @(negedge clk);
          if (!abort) grid_written[sym] = 1'b1;
        end
      end

      // Push a late job once the jobs before it have finished and its symbol is written
      begin
        foreach (jobs[index]) begin
          if (jobs[index].late_after >= 0) begin
            bit earlier_open;
            do begin
              @(negedge clk);
              earlier_open = 1'b0;
              for (int other = 0; other < index; other++) if (!finished[other]) earlier_open = 1'b1;
            end while (!abort && (earlier_open || !grid_written[jobs[index].late_after]));
            if (!abort) begin
              $display("tb_chest: cycle %0d, late job %0d pushed after symbol %0d", cycle,
                       jobs[index].ctx, jobs[index].late_after);
              seq_job_valid = 1'b1;
              seq_job_late = 1'b1;
              seq_job_ctx = jobs[index].ctx[2:0];
              seq_job_bank = jobs[index].bank[0];
              seq_job_desc = jobs[index].desc;
              dispatched[index] = 1'b1;
              @(negedge clk);
              seq_job_valid = 1'b0;
              seq_job_late  = 1'b0;
            end
          end
        end
      end

      // Read out symbol by symbol, job by job
      begin
        for (int sym = 0; sym < 14 && !abort; sym++) begin
          foreach (jobs[index]) begin
            int start, count;
            bit closing;
            start   = jobs[index].desc[21:18];
            count   = jobs[index].desc[25:22];
            closing = close_on_estimate && index == jobs.size() - 1 && sym == start + count - 1;
            if (sym >= start && sym < start + count && !abort) begin
              while (!dispatched[index] && !abort) @(negedge clk);
              if (closing) begin
                close_at_estimate(jobs[index].ctx, sym);
              end else begin
                read_symbol(jobs[index].ctx, sym, job_first_sc(jobs[index].desc), job_width(
                            jobs[index].desc), empty_symbol(jobs[index].desc, sym),
                            jobs[index].desc);
              end
              if (!abort && !closing)
                $display(
                    "tb_chest: cycle %0d, job %0d symbol %0d %s",
                    cycle,
                    jobs[index].ctx,
                    sym,
                    empty_symbol(
                        jobs[index].desc, sym
                    ) ? "done without data" : "read"
                );
              if (sym == start + count - 1 && !abort) begin
                eq_job_done = 1'b1;
                eq_job_done_ctx = jobs[index].ctx[2:0];
                @(negedge clk);
                eq_job_done = 1'b0;
                finished[index] = 1'b1;
              end
            end
          end
        end
        reader_done = 1'b1;
      end

      // Soft reset while a DMRS symbol is measured or filtered and estimates are read
      if (with_reset) begin
        while (!((dut.chest_meas_busy || !dut.chest_filt_idle) && eq_est_req) && !reader_done)
        @(negedge clk);
        if (reader_done) begin
          $display("tb_chest: no cycle with a read and a DMRS symbol in flight for the soft reset");
          errors++;
        end else begin
          $display(
              "tb_chest: cycle %0d, soft reset, measurement busy %0b, filter idle %0b, %0d buffers valid",
              cycle, dut.chest_meas_busy, dut.chest_filt_idle, $countones(dut.u_buf.buf_valid));
          seq_srst = 1'b1;
          abort = 1'b1;
          eq_est_req = 1'b0;
          eq_sym_done = 1'b0;
          eq_job_done = 1'b0;
          seq_job_valid = 1'b0;
          repeat (2) @(negedge clk);
          seq_srst = 1'b0;
        end
      end
    join
  endtask

  string case_name;
  string case_path;
  string root;
  string command;
  initial begin
    if (!$value$plusargs("case=%s", case_name)) case_name = "flat";
    if (!$value$plusargs("root=%s", root)) root = ".";
    void'($value$plusargs("max_cycles=%d", max_cycles));
    model_check = $test$plusargs("model");
    lagged_reads = $test$plusargs("lagged_reads");
    close_on_estimate = $test$plusargs("close_on_estimate");
    case_path = $sformatf("chest_%s.txt", case_name);
    command = $sformatf("python3 %s/dv/tb/chest/chest_cases.py %s %s", root, case_name, case_path);
    $display("tb_chest: %s", command);
    if ($system(command) != 0) begin
      $display("tb_chest: case generation failed");
      $display("TEST FAILED");
      $finish;
    end
    load_case(case_path);
    $display("tb_chest: case %s, %0d jobs, limit %0.1f dB%s", case_name, jobs.size(), limit_db,
             lagged_reads ? ", reads decided on the flags of the previous cycle" : "");
    if (model_check) load_model();

    // Reset, then run the slot
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    @(negedge clk);
    run_slot(soft_reset_case);

    // After a soft reset the unit must be empty, and the same jobs run again from the first cycle
    if (soft_reset_case) begin
      if (!chest_idle || chest_est_ready != '0 || chest_rs_ready) begin
        $display("tb_chest: state left after the soft reset, idle %0b, ready %h", chest_idle,
                 chest_est_ready);
        errors++;
      end
      pending_ctx.delete();
      pending_sym.delete();
      pending_sc.delete();
      pending_cycle.delete();
      reads = responses;
      noise_checked.delete();
      grid_written = '0;
      $display("tb_chest: cycle %0d, soft reset done, jobs dispatched again", cycle);
      run_slot(1'b0);
    end

    // Run the same slot again, with the first stream held back in the skip case
    if (again_case) begin
      grid_written = '0;
      $display("tb_chest: cycle %0d, slot run again", cycle);
      fork
        run_slot(1'b0);
        if (ifft_hold_case) begin
          @(posedge dut.chest_meas_done);
          @(negedge clk);
          $display("tb_chest: cycle %0d, first symbol measured again, inverse FFT released", cycle);
          ifft_release = 1'b1;
        end
      join
    end
    while (chest_ifft_valid || dut.chest_ifft_busy) @(posedge clk);

    repeat (20) @(posedge clk);
    $display("tb_chest: %0d reads, %0d of them on an open estimate", reads, open_reads);
    if (lagged_reads) begin
      $display("tb_chest: %0d reads decided on an open flag that has since fallen", close_reads);
      if (close_reads == 0) errors++;
    end
    if (responses != reads) begin
      $display("tb_chest: %0d reads, %0d estimates", reads, responses);
      errors++;
    end
    if (!chest_idle) begin
      $display("tb_chest: not idle at the end");
      errors++;
    end
    begin
      real ratio_db;
      ratio_db = 10.0 * $log10((error_power + 1e-9) / (signal_power + 1e-9));
      $display("tb_chest: error %0.1f dB relative to the channel, limit %0.1f dB", ratio_db,
               limit_db);
      if (ratio_db > limit_db) errors++;
    end
    if (model_check) begin
      $display(
          "tb_chest: model comparison, %0d words, %0d estimate mismatches, %0d noise mismatches, %0d E_ref mismatches",
          model_compared, model_mismatches, noise_mismatches, exp_mismatches);
      if (model_compared == 0) begin
        $display("tb_chest: no estimate compared with the model");
        errors++;
      end
      errors += model_mismatches + noise_mismatches + exp_mismatches;
    end
    // Tracking outputs and classes
    foreach (trk_expected[name]) begin
      if (!trk_seen.exists(name)) begin
        $display("tb_chest: no tracking record for bank and symbol %s", name);
        trk_errors++;
      end
    end
    $display("tb_chest: %0d tracking records, %0d errors", trk_records, trk_errors);
    $display("tb_chest: %0d inverse FFT streams, %0d expected, %0d bin errors", ifft_streams,
             ifft_count_expected, ifft_errors);
    if (soft_reset_case ? ifft_streams < 1 : ifft_streams != ifft_count_expected) ifft_errors++;
    $display("tb_chest: %0d class checks, %0d errors", class_checks, class_errors);
    if (class_checks == 0) class_errors++;
    errors += trk_errors + ifft_errors + class_errors;
    $display("tb_chest: unit clock on %0d of %0d cycles", clock_on_cycles, run_cycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule

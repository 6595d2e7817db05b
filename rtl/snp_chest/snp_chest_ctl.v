// Channel estimator job control

module snp_chest_ctl (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire         seq_srst,
    input  wire         seq_job_valid,
    input  wire [  2:0] seq_job_ctx,
    input  wire         seq_job_bank,
    input  wire         seq_job_late,
    input  wire [191:0] seq_job_desc,
    input  wire [ 11:0] seq_slot_adv,
    input  wire [ 27:0] grid_written,
    input  wire         eq_job_done,
    input  wire [  2:0] eq_job_done_ctx,
    input  wire [  1:0] cfg_ds_class,
    input  wire [  1:0] cfg_snr_class,
    input  wire         cfg_trk_ds_enable,
    input  wire [  1:0] trk_ds_class,
    input  wire [  1:0] chest_trk_snr_class,
    // Measurement commands
    output reg          chest_cmd_valid,
    output reg  [  3:0] chest_cmd_sym,
    output reg          chest_cmd_second,
    output reg          chest_cmd_final,
    output reg          chest_cmd_first,
    output reg  [  2:0] chest_cmd_page,
    output reg          chest_cmd_bank,
    output reg  [  5:0] chest_cmd_adv,
    output reg  [  5:0] chest_cmd_exp,
    output reg  [191:0] chest_cmd_desc,
    input  wire         chest_meas_busy,
    input  wire         chest_meas_exp_valid,
    input  wire [  5:0] chest_meas_exp,
    input  wire         chest_meas_done,
    input  wire [ 23:0] chest_meas_noise,
    // LS pages to the estimate stage
    output wire         chest_page_ready,
    output wire [  2:0] chest_page_index,
    output wire [  2:0] chest_page_ctx,
    output wire         chest_page_gen,
    output wire [  3:0] chest_page_sym,
    output wire [  3:0] chest_page_count,
    output wire [  5:0] chest_page_adv,
    output wire [ 23:0] chest_page_noise,
    input  wire         chest_page_pop,
    input  wire [  3:0] chest_buf_free,
    // Context fields
    output reg  [  5:0] chest_ctx_active,
    output reg  [  5:0] chest_ctx_gen,
    output wire [ 11:0] chest_ctx_pattern,
    output wire [ 11:0] chest_ctx_group,
    output wire [ 29:0] chest_ctx_rb_start,
    output wire [ 29:0] chest_ctx_rb_num,
    output wire [  5:0] chest_ctx_layers,
    output wire [  5:0] chest_ctx_doppler,
    output reg  [ 23:0] chest_ctx_class,
    output wire [ 83:0] chest_ctx_est_mask,
    output wire [ 83:0] chest_ctx_job_mask,
    output wire [ 23:0] chest_ctx_last,
    output wire [  5:0] chest_ctx_ssb,
    output wire [ 23:0] chest_ctx_sc_offset,
    // Ready flags from the estimate stage
    input  wire         chest_ready_set,
    input  wire [  2:0] chest_ready_ctx,
    input  wire         chest_ready_gen,
    input  wire [ 13:0] chest_ready_mask,
    output wire [ 83:0] chest_est_ready,
    output wire [ 35:0] chest_ctx_exp,
    output wire         chest_ctl_idle
);

  `include "snp_defs.vh"

  // Per-context fields of the context ports
  localparam integer PATTERN_W = 2;
  localparam integer GROUP_W = 2;
  localparam integer CLASS_PAIR_W = 2 * SNP_D0_CLASS_W;

  localparam integer PAGES = 8;
  localparam [1:0] PATTERN_TYPE1 = 2'd0;
  localparam [1:0] PATTERN_TYPE2 = 2'd1;
  localparam [1:0] PATTERN_PDCCH = 2'd2;
  localparam [1:0] PATTERN_PBCH = 2'd3;
  localparam [4:0] SSB_RBS = 5'd20;
  localparam [2:0] SCAN_DECIDE = SNP_JOB_CTX[2:0];

  // Descriptor fields of the dispatched job
  wire    [ 1:0] desc_type = seq_job_desc[SNP_D0_TYPE_LSB+:SNP_D0_TYPE_W];
  wire           desc_layers = seq_job_desc[SNP_D0_LAYERS_BIT];
  wire           desc_doppler = seq_job_desc[SNP_D0_DOPPLER_BIT];
  wire           desc_ds_ovr = seq_job_desc[SNP_D0_DS_OVR_BIT];
  wire    [ 1:0] desc_ds = seq_job_desc[SNP_D0_DS_CLASS_LSB+:SNP_D0_CLASS_W];
  wire           desc_snr_ovr = seq_job_desc[SNP_D0_SNR_OVR_BIT];
  wire    [ 1:0] desc_snr = seq_job_desc[SNP_D0_SNR_CLASS_LSB+:SNP_D0_CLASS_W];
  wire    [ 3:0] desc_start = seq_job_desc[SNP_D0_START_SYM_LSB+:SNP_SYM_W];
  wire    [ 3:0] desc_num = seq_job_desc[SNP_D0_NUM_SYM_LSB+:SNP_SYM_W];
  wire    [ 4:0] desc_rb_start = seq_job_desc[96+SNP_D3_RB_START_LSB+:SNP_RB_W];
  wire    [ 4:0] desc_rb_num = seq_job_desc[96+SNP_D3_RB_NUM_LSB+:SNP_RB_W];
  wire           desc_dmrs_type = seq_job_desc[96+SNP_D3_DMRS_TYPE_BIT];
  wire           desc_double = seq_job_desc[96+SNP_D3_DOUBLE_BIT];
  wire    [ 2:0] desc_port_pair = seq_job_desc[96+SNP_D3_PORT_LSB+1+:SNP_D3_PORT_W-1];
  wire    [13:0] desc_dmrs_pos = seq_job_desc[128+SNP_D4_DMRS_POS_LSB+:SNP_SYMBOLS];
  wire    [ 3:0] desc_k_ssb = seq_job_desc[160+SNP_D5_K_SSB_LSB+:SNP_D5_K_SSB_W];
  wire           desc_pdcch = desc_type == SNP_JOB_PDCCH;
  wire           desc_ssb = desc_type == SNP_JOB_SSB;
  wire           desc_kept = desc_pdcch || desc_ssb || desc_type == SNP_JOB_PDSCH;
  wire    [ 3:0] desc_last = desc_start + desc_num - 4'd1;

  // Build the job's symbol masks
  reg     [13:0] dispatch_job_mask;
  integer        symbol;
  always @(*) begin
    for (symbol = 0; symbol < SNP_SYMBOLS; symbol = symbol + 1) begin
      dispatch_job_mask[symbol] = symbol >= desc_start && symbol <= desc_last;
    end
  end

  // PBCH symbols are SSB symbols 1 to 3
  wire [13:0] dispatch_pbch_mask = dispatch_job_mask & ~(14'd1 << desc_start);
  wire [13:0] dispatch_est_mask = desc_pdcch ? dispatch_job_mask : desc_ssb ? dispatch_pbch_mask :
      desc_dmrs_pos & dispatch_job_mask;
  wire [13:0] dispatch_pend_mask = desc_pdcch || desc_ssb ? dispatch_est_mask :
      (dispatch_est_mask | (desc_double ? {dispatch_est_mask[12:0], 1'b0} : 14'd0)) & dispatch_job_mask;
  wire [ 1:0] dispatch_pattern = desc_pdcch ? PATTERN_PDCCH : desc_ssb ? PATTERN_PBCH :
      desc_dmrs_type ? PATTERN_TYPE2 : PATTERN_TYPE1;

  // Map the port pair to its CDM group
  reg [1:0] type2_group;
  always @(*) begin
    case (desc_port_pair)
      3'd0, 3'd3: type2_group = 2'd0;
      3'd1, 3'd4: type2_group = 2'd1;
      default:    type2_group = 2'd2;
    endcase
  end

  wire [ 1:0] dispatch_group = desc_pdcch || desc_ssb ? 2'd0 : desc_dmrs_type ? type2_group :
      {1'b0, desc_port_pair[0]};

  // Per-context state
  reg [13:0] ctx_pend[0:SNP_JOB_CTX-1];
  reg [13:0] ctx_ready[0:SNP_JOB_CTX-1];
  reg [5:0] ctx_exp[0:SNP_JOB_CTX-1];
  reg [5:0] ctx_exp_valid;
  reg [7:0] ctx_slot_seq[0:SNP_JOB_CTX-1];
  reg [7:0] ctx_job_seq[0:SNP_JOB_CTX-1];
  reg [5:0] ctx_bank;
  reg [3:0] ctx_count[0:SNP_JOB_CTX-1];
  reg [2:0] ctx_page[0:SNP_JOB_CTX-1];
  wire [191:0] ctx_desc[0:SNP_JOB_CTX-1];
  reg [7:0] dispatch_seq;
  reg [7:0] bank_slot_seq[0:1];
  reg [2:0] chest_cmd_ctx;

  // Find the slot of a job that shares its bank. A late PDSCH whose slot has no
  // open job left takes the age that its bank last gave, so it is not counted
  // as newer than the next slot.
  reg [7:0] shared_slot_seq;
  reg shared_found;
  integer peer;
  always @(*) begin
    shared_slot_seq = seq_job_late ? bank_slot_seq[seq_job_bank] : dispatch_seq;
    shared_found = 1'b0;
    for (peer = 0; peer < SNP_JOB_CTX; peer = peer + 1) begin
      if (chest_ctx_active[peer] && ctx_bank[peer] == seq_job_bank && !shared_found) begin
        shared_slot_seq = ctx_slot_seq[peer];
        shared_found = 1'b1;
      end
    end
  end

  // Scanner over the contexts, offered only written symbols so that an unwritten
  // symbol never holds back a written one
  reg     [ 2:0] scan_index;
  reg            best_valid;
  reg     [ 2:0] best_ctx;
  reg     [ 3:0] best_sym;
  reg     [ 5:0] best_ctx_hot;
  reg     [13:0] best_sym_hot;
  reg     [ 7:0] best_slot;
  reg     [ 7:0] best_job;

  wire    [ 2:0] scan_ctx = scan_index == SCAN_DECIDE ? 3'd0 : scan_index;
  wire    [13:0] scan_written = grid_written[ctx_bank[scan_ctx]*SNP_SYMBOLS+:SNP_SYMBOLS];
  wire    [13:0] scan_pend = ctx_pend[scan_ctx] & scan_written;
  reg     [ 3:0] scan_sym;
  integer        bit_index;
  always @(*) begin
    scan_sym = 4'd0;
    for (bit_index = SNP_SYMBOLS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (scan_pend[bit_index]) scan_sym = bit_index[3:0];
    end
  end

  wire [7:0] slot_difference = ctx_slot_seq[scan_ctx] - best_slot;
  wire [7:0] job_difference = ctx_job_seq[scan_ctx] - best_job;
  wire scan_older = !best_valid || slot_difference[7] ||
      (slot_difference == 8'd0 && (scan_sym < best_sym || (scan_sym == best_sym && job_difference[7])));
  wire scan_end = scan_index == SCAN_DECIDE;
  wire scan_candidate = !scan_end && chest_ctx_active[scan_ctx] && scan_pend != 14'd0;

  // Page pool
  reg [PAGES-1:0] page_valid;
  reg [PAGES-1:0] page_done;
  reg [PAGES-1:0] page_older[0:PAGES-1];
  reg [PAGES-1:0] page_same_job[0:PAGES-1];
  reg [2:0] page_write;
  wire [2:0] page_ctx[0:PAGES-1];
  wire page_gen[0:PAGES-1];
  wire [3:0] page_sym[0:PAGES-1];
  wire [3:0] page_count[0:PAGES-1];
  wire [5:0] page_adv[0:PAGES-1];
  wire [23:0] page_noise[0:PAGES-1];
  reg [2:0] meas_page;

  // Select the candidate's flags with the one-hot copies
  reg [5:0] best_est_hits;
  reg [5:0] best_pend_hits;
  integer hit_ctx;
  always @(*) begin
    for (hit_ctx = 0; hit_ctx < SNP_JOB_CTX; hit_ctx = hit_ctx + 1) begin
      best_est_hits[hit_ctx] = |(chest_ctx_est_mask[hit_ctx*SNP_SYMBOLS+:SNP_SYMBOLS] & best_sym_hot);
      best_pend_hits[hit_ctx] = |(ctx_pend[hit_ctx] & best_sym_hot);
    end
  end

  // Decide on the best candidate once the scan ends. The launch fans out to
  // every context and page gate, so its decode reads the one-hot copies of
  // best_ctx and best_sym rather than indexing by them.
  wire best_bank = |(ctx_bank & best_ctx_hot);
  wire best_written = |((best_bank ? grid_written[2*SNP_SYMBOLS-1:SNP_SYMBOLS] :
      grid_written[SNP_SYMBOLS-1:0]) & best_sym_hot);
  wire best_second = ~|(best_est_hits & best_ctx_hot);
  wire page_free = page_valid != {PAGES{1'b1}};
  wire best_launch = scan_end && best_valid && |(chest_ctx_active & best_ctx_hot) && best_written &&
      !chest_meas_busy && !chest_cmd_valid && (best_second || page_free) &&
      |(best_pend_hits & best_ctx_hot);
  wire best_final = best_second || !ctx_desc[best_ctx][96+SNP_D3_DOUBLE_BIT] ||
      ctx_desc[best_ctx][SNP_D0_TYPE_LSB+:SNP_D0_TYPE_W] != SNP_JOB_PDSCH;

  integer ctx_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chest_ctx_active <= 6'd0;
      chest_ctx_gen <= 6'd0;
      ctx_exp_valid <= 6'd0;
      ctx_bank <= 6'd0;
      dispatch_seq <= 8'd0;
      bank_slot_seq[0] <= 8'd0;
      bank_slot_seq[1] <= 8'd0;
      for (ctx_index = 0; ctx_index < SNP_JOB_CTX; ctx_index = ctx_index + 1) begin
        ctx_pend[ctx_index] <= 14'd0;
        ctx_ready[ctx_index] <= 14'd0;
        ctx_exp[ctx_index] <= 6'd0;
        ctx_slot_seq[ctx_index] <= 8'd0;
        ctx_job_seq[ctx_index] <= 8'd0;
        ctx_count[ctx_index] <= 4'd0;
        ctx_page[ctx_index] <= 3'd0;
      end
    end else if (seq_srst) begin
      chest_ctx_active <= 6'd0;
      ctx_exp_valid <= 6'd0;
      for (ctx_index = 0; ctx_index < SNP_JOB_CTX; ctx_index = ctx_index + 1) begin
        ctx_pend[ctx_index]  <= 14'd0;
        ctx_ready[ctx_index] <= 14'd0;
      end
    end else begin
      // Close finished jobs
      if (eq_job_done) begin
        chest_ctx_active[eq_job_done_ctx] <= 1'b0;
        ctx_pend[eq_job_done_ctx] <= 14'd0;
        ctx_ready[eq_job_done_ctx] <= 14'd0;
      end

      // Open a dispatched job
      if (seq_job_valid && desc_kept) begin
        chest_ctx_active[seq_job_ctx] <= 1'b1;
        chest_ctx_gen[seq_job_ctx] <= !chest_ctx_gen[seq_job_ctx];
        ctx_exp_valid[seq_job_ctx] <= 1'b0;
        ctx_bank[seq_job_ctx] <= seq_job_bank;
        ctx_pend[seq_job_ctx] <= dispatch_pend_mask;
        // SSB symbol 0 has no data RE, so snp_eq can pass it without waiting for an estimate
        ctx_ready[seq_job_ctx] <= desc_ssb ? 14'd1 << desc_start : 14'd0;
        ctx_slot_seq[seq_job_ctx] <= shared_slot_seq;
        bank_slot_seq[seq_job_bank] <= shared_slot_seq;
        ctx_job_seq[seq_job_ctx] <= dispatch_seq;
        ctx_count[seq_job_ctx] <= 4'd0;
        dispatch_seq <= dispatch_seq + 8'd1;
      end

      // Take a symbol for measurement
      for (ctx_index = 0; ctx_index < SNP_JOB_CTX; ctx_index = ctx_index + 1) begin
        if (best_launch && best_ctx_hot[ctx_index]) begin
          ctx_pend[ctx_index][best_sym] <= 1'b0;
          if (!best_second) begin
            ctx_count[ctx_index] <= ctx_count[ctx_index] + 4'd1;
            ctx_page[ctx_index]  <= page_write;
          end
        end
      end

      // Record the reference exponent
      if (chest_meas_exp_valid) begin
        ctx_exp[chest_cmd_ctx] <= chest_meas_exp;
        ctx_exp_valid[chest_cmd_ctx] <= 1'b1;
      end

      // Mark estimated symbols ready
      if (chest_ready_set && chest_ctx_active[chest_ready_ctx] &&
          chest_ctx_gen[chest_ready_ctx] == chest_ready_gen) begin
        ctx_ready[chest_ready_ctx] <= ctx_ready[chest_ready_ctx] | chest_ready_mask;
      end
    end
  end

  // Pick the classes, the SNR class measured on PDSCH unless overridden
  wire [1:0] dispatch_ds = desc_ds_ovr ? desc_ds : cfg_trk_ds_enable ? trk_ds_class : cfg_ds_class;
  wire [1:0] dispatch_snr = desc_snr_ovr ? desc_snr : cfg_snr_class;
  wire dispatch_kept = seq_job_valid && desc_kept;
  reg [5:0] ctx_snr_measured;
  wire snr_update = chest_meas_done && chest_cmd_final && page_count[meas_page] == 4'd1 &&
      ctx_snr_measured[chest_cmd_ctx];

  // Keep the SNR class, measured on PDSCH unless overridden
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chest_ctx_class  <= 24'd0;
      ctx_snr_measured <= 6'd0;
    end else begin
      if (snr_update)
        chest_ctx_class[chest_cmd_ctx*CLASS_PAIR_W+:SNP_D0_CLASS_W] <= chest_trk_snr_class;
      if (dispatch_kept) begin
        chest_ctx_class[seq_job_ctx*CLASS_PAIR_W+:CLASS_PAIR_W] <= {dispatch_ds, dispatch_snr};
        ctx_snr_measured[seq_job_ctx] <= !desc_snr_ovr && !desc_pdcch && !desc_ssb;
      end
    end
  end

  // Latch the descriptor fields at dispatch, each context on its own gate
  genvar ctx_slot;
  generate
    for (ctx_slot = 0; ctx_slot < SNP_JOB_CTX; ctx_slot = ctx_slot + 1) begin : g_ctx
      wire chest_ctx_load = dispatch_kept && seq_job_ctx == ctx_slot;
      wire chest_ctx_clk;
      reg [PATTERN_W-1:0] pattern;
      reg [GROUP_W-1:0] group;
      reg [SNP_RB_W-1:0] rb_start;
      reg [SNP_RB_W-1:0] rb_num;
      reg layers;
      reg doppler;
      reg ssb;
      reg [SNP_D5_K_SSB_W-1:0] sc_offset;
      reg [SNP_SYMBOLS-1:0] est_mask;
      reg [SNP_SYMBOLS-1:0] job_mask;
      reg [SNP_SYM_W-1:0] last;
      reg [SNP_DESC_W-1:0] desc;

      snp_clk_gate u_gate_ctx (
          .clk    (clk),
          .en     (chest_ctx_load),
          .test_en(test_en),
          .gclk   (chest_ctx_clk)
      );

      always @(posedge chest_ctx_clk) begin
        pattern <= dispatch_pattern;
        group <= dispatch_group;
        rb_start <= desc_rb_start;
        rb_num <= desc_ssb ? SSB_RBS : desc_rb_num;
        layers <= desc_layers && !desc_pdcch && !desc_ssb;
        // Run PBCH as INTERPOLATE, which has no running mean to mix the symbols
        doppler <= desc_doppler || desc_ssb;
        ssb <= desc_ssb;
        sc_offset <= desc_ssb ? desc_k_ssb : 4'd0;
        est_mask <= dispatch_est_mask;
        job_mask <= dispatch_job_mask;
        last <= desc_last;
        desc <= seq_job_desc;
      end

      assign chest_ctx_pattern[ctx_slot*PATTERN_W+:PATTERN_W] = pattern;
      assign chest_ctx_group[ctx_slot*GROUP_W+:GROUP_W] = group;
      assign chest_ctx_rb_start[ctx_slot*SNP_RB_W+:SNP_RB_W] = rb_start;
      assign chest_ctx_rb_num[ctx_slot*SNP_RB_W+:SNP_RB_W] = rb_num;
      assign chest_ctx_layers[ctx_slot] = layers;
      assign chest_ctx_doppler[ctx_slot] = doppler;
      assign chest_ctx_ssb[ctx_slot] = ssb;
      assign chest_ctx_sc_offset[ctx_slot*SNP_D5_K_SSB_W+:SNP_D5_K_SSB_W] = sc_offset;
      assign chest_ctx_est_mask[ctx_slot*SNP_SYMBOLS+:SNP_SYMBOLS] = est_mask;
      assign chest_ctx_job_mask[ctx_slot*SNP_SYMBOLS+:SNP_SYMBOLS] = job_mask;
      assign chest_ctx_last[ctx_slot*SNP_SYM_W+:SNP_SYM_W] = last;
      assign ctx_desc[ctx_slot] = desc;
    end
  endgenerate

  // Scan the contexts one per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_index <= 3'd0;
      best_valid <= 1'b0;
      best_ctx <= 3'd0;
      best_sym <= 4'd0;
      best_ctx_hot <= 6'd1;
      best_sym_hot <= 14'd1;
      best_slot <= 8'd0;
      best_job <= 8'd0;
    end else if (seq_srst || scan_end) begin
      scan_index <= 3'd0;
      best_valid <= 1'b0;
    end else begin
      scan_index <= scan_index + 3'd1;
      if (scan_candidate && scan_older) begin
        best_valid <= 1'b1;
        best_ctx <= scan_ctx;
        best_sym <= scan_sym;
        best_ctx_hot <= 6'd1 << scan_ctx;
        best_sym_hot <= 14'd1 << scan_sym;
        best_slot <= ctx_slot_seq[scan_ctx];
        best_job <= ctx_job_seq[scan_ctx];
      end
    end
  end

  // Issue the measurement command
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chest_cmd_valid <= 1'b0;
    end else begin
      chest_cmd_valid <= best_launch && !seq_srst;
    end
  end

  wire chest_cmd_clk;
  snp_clk_gate u_gate_cmd (
      .clk    (clk),
      .en     (best_launch),
      .test_en(test_en),
      .gclk   (chest_cmd_clk)
  );

  always @(posedge chest_cmd_clk) begin
    chest_cmd_ctx <= best_ctx;
    chest_cmd_sym <= best_sym;
    chest_cmd_second <= best_second;
    chest_cmd_final <= best_final;
    chest_cmd_first <= !ctx_exp_valid[best_ctx] && !best_second;
    chest_cmd_page <= best_second ? ctx_page[best_ctx] : page_write;
    chest_cmd_bank <= ctx_bank[best_ctx];
    chest_cmd_adv <= seq_slot_adv[ctx_bank[best_ctx]*SNP_ADV_W+:SNP_ADV_W];
    chest_cmd_exp <= ctx_exp[best_ctx];
    chest_cmd_desc <= ctx_desc[best_ctx];
  end

  // Keep the page pool
  wire page_push = best_launch && !best_second;
  // Page words, the entry and the noise each on their own gate
  genvar page_slot;
  generate
    for (page_slot = 0; page_slot < PAGES; page_slot = page_slot + 1) begin : g_page
      wire chest_page_load = page_push && page_write == page_slot;
      wire chest_noise_load = chest_meas_done && meas_page == page_slot;
      wire chest_page_clk;
      wire chest_noise_clk;
      reg [2:0] entry_ctx;
      reg entry_gen;
      reg [3:0] entry_sym;
      reg [3:0] entry_count;
      reg [5:0] entry_adv;
      reg [23:0] entry_noise;

      snp_clk_gate u_gate_page (
          .clk    (clk),
          .en     (chest_page_load),
          .test_en(test_en),
          .gclk   (chest_page_clk)
      );

      snp_clk_gate u_gate_noise (
          .clk    (clk),
          .en     (chest_noise_load),
          .test_en(test_en),
          .gclk   (chest_noise_clk)
      );

      always @(posedge chest_page_clk) begin
        entry_ctx   <= best_ctx;
        entry_gen   <= chest_ctx_gen[best_ctx];
        entry_sym   <= best_sym;
        entry_count <= ctx_count[best_ctx] + 4'd1;
        entry_adv   <= seq_slot_adv[ctx_bank[best_ctx]*SNP_ADV_W+:SNP_ADV_W];
      end

      always @(posedge chest_noise_clk) begin
        entry_noise <= chest_meas_noise;
      end

      assign page_ctx[page_slot]   = entry_ctx;
      assign page_gen[page_slot]   = entry_gen;
      assign page_sym[page_slot]   = entry_sym;
      assign page_count[page_slot] = entry_count;
      assign page_adv[page_slot]   = entry_adv;
      assign page_noise[page_slot] = entry_noise;
    end
  endgenerate

  // Pick the lowest free page
  integer free_index;
  always @(*) begin
    page_write = 3'd0;
    for (free_index = PAGES - 1; free_index >= 0; free_index = free_index - 1) begin
      if (!page_valid[free_index]) page_write = free_index[2:0];
    end
  end

  // Mark the pages of the pushed job that are still queued
  reg [PAGES-1:0] push_same_job;
  integer same_index;
  always @(*) begin
    for (same_index = 0; same_index < PAGES; same_index = same_index + 1) begin
      push_same_job[same_index] = page_valid[same_index] && page_ctx[same_index] == best_ctx &&
          page_gen[same_index] == chest_ctx_gen[best_ctx];
    end
  end

  // Keep the pool flags and the age of every page
  reg [PAGES-1:0] head_hot;
  wire [PAGES-1:0] page_pop_hot = chest_page_pop ? head_hot : {PAGES{1'b0}};
  wire [PAGES-1:0] page_push_hot = page_push ? {{(PAGES - 1) {1'b0}}, 1'b1} << page_write :
      {PAGES{1'b0}};
  wire [PAGES-1:0] page_finish_hot = chest_meas_done && chest_cmd_final ?
      {{(PAGES - 1) {1'b0}}, 1'b1} << meas_page : {PAGES{1'b0}};
  integer age_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_valid <= {PAGES{1'b0}};
      page_done  <= {PAGES{1'b0}};
      meas_page  <= 3'd0;
      for (age_index = 0; age_index < PAGES; age_index = age_index + 1) begin
        page_older[age_index] <= {PAGES{1'b0}};
        page_same_job[age_index] <= {PAGES{1'b0}};
      end
    end else if (seq_srst) begin
      page_valid <= {PAGES{1'b0}};
      page_done  <= {PAGES{1'b0}};
    end else begin
      page_valid <= (page_valid & ~page_pop_hot) | page_push_hot;
      page_done  <= (page_done & ~page_pop_hot & ~page_push_hot) | page_finish_hot;
      if (best_launch) begin
        meas_page <= best_second ? ctx_page[best_ctx] : page_write;
      end

      // A new page is younger than every queued page
      for (age_index = 0; age_index < PAGES; age_index = age_index + 1) begin
        if (page_push_hot[age_index]) begin
          page_older[age_index] <= page_valid & ~page_pop_hot;
          page_same_job[age_index] <= push_same_job & ~page_pop_hot;
        end else begin
          page_older[age_index] <= page_older[age_index] & ~page_pop_hot & ~page_push_hot;
          page_same_job[age_index] <= page_same_job[age_index] & ~page_pop_hot & ~page_push_hot;
        end
      end
    end
  end

  // Find the pages the estimate stage can take now. A page waiting for a
  // buffer that only snp_eq frees must not hold back the pages behind it,
  // because snp_eq may need one of them first. A page of a closed job is
  // dropped, also unfinished, once no measurement writes it.
  wire meas_active = chest_cmd_valid || chest_meas_busy;
  reg [PAGES-1:0] page_takeable;
  integer take_index;
  always @(*) begin
    for (take_index = 0; take_index < PAGES; take_index = take_index + 1) begin
      if (!chest_ctx_active[page_ctx[take_index]] ||
          chest_ctx_gen[page_ctx[take_index]] != page_gen[take_index]) begin
        page_takeable[take_index] = page_valid[take_index] &&
            (page_done[take_index] || !meas_active || meas_page != take_index[2:0]);
      end else begin
        page_takeable[take_index] = page_valid[take_index] && page_done[take_index] &&
            (page_same_job[take_index] & page_valid) == {PAGES{1'b0}} &&
            (chest_ctx_ssb[page_ctx[take_index]] ? chest_buf_free[3] : chest_buf_free[2:0] != 3'd0);
      end
    end
  end

  // Offer the oldest takeable page
  reg [PAGES-1:0] page_pick;
  integer pick_index;
  always @(*) begin
    for (pick_index = 0; pick_index < PAGES; pick_index = pick_index + 1) begin
      page_pick[pick_index] = page_takeable[pick_index] &&
          (page_takeable & page_older[pick_index]) == {PAGES{1'b0}};
    end
  end

  reg [2:0] pick_page;
  integer encode_index;
  always @(*) begin
    pick_page = 3'd0;
    for (encode_index = 0; encode_index < PAGES; encode_index = encode_index + 1) begin
      if (page_pick[encode_index]) pick_page = encode_index[2:0];
    end
  end

  // Hold the offered page until the estimate stage pops it
  reg         head_ready;
  reg  [ 2:0] head_index;
  reg  [ 2:0] head_ctx;
  reg         head_gen;
  reg  [ 3:0] head_sym;
  reg  [ 3:0] head_count;
  reg  [ 5:0] head_adv;
  reg  [23:0] head_noise;
  wire        page_offer = page_takeable != {PAGES{1'b0}};
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ready <= 1'b0;
      head_hot   <= {PAGES{1'b0}};
    end else if (seq_srst) begin
      head_ready <= 1'b0;
    end else if (head_ready) begin
      head_ready <= !chest_page_pop;
    end else begin
      head_ready <= page_offer;
      head_hot   <= page_pick;
    end
  end

  // Load the head fields once per page, as the head turns ready
  wire chest_head_load = page_offer && !head_ready;
  wire chest_head_clk;
  snp_clk_gate u_gate_head (
      .clk    (clk),
      .en     (chest_head_load),
      .test_en(test_en),
      .gclk   (chest_head_clk)
  );

  always @(posedge chest_head_clk) begin
    head_index <= pick_page;
    head_ctx   <= page_ctx[pick_page];
    head_gen   <= page_gen[pick_page];
    head_sym   <= page_sym[pick_page];
    head_count <= page_count[pick_page];
    head_adv   <= page_adv[pick_page];
    head_noise <= page_noise[pick_page];
  end

  assign chest_page_ready = head_ready;
  assign chest_page_index = head_index;
  assign chest_page_ctx   = head_ctx;
  assign chest_page_gen   = head_gen;
  assign chest_page_sym   = head_sym;
  assign chest_page_count = head_count;
  assign chest_page_adv   = head_adv;
  assign chest_page_noise = head_noise;

  // Flatten the outputs
  genvar ctx_out;
  generate
    for (ctx_out = 0; ctx_out < SNP_JOB_CTX; ctx_out = ctx_out + 1) begin : g_out
      assign chest_est_ready[ctx_out*SNP_SYMBOLS+:SNP_SYMBOLS] = ctx_ready[ctx_out];
      assign chest_ctx_exp[ctx_out*SNP_EXP_W+:SNP_EXP_W] = ctx_exp[ctx_out];
    end
  endgenerate

  // Find a pending symbol that the grid has written
  reg written_pending;
  always @(*) begin : find_written
    integer ctx;
    written_pending = 1'b0;
    for (ctx = 0; ctx < SNP_JOB_CTX; ctx = ctx + 1) begin
      if (chest_ctx_active[ctx] && (ctx_pend[ctx] & (ctx_bank[ctx] ?
          grid_written[2*SNP_SYMBOLS-1:SNP_SYMBOLS] : grid_written[SNP_SYMBOLS-1:0])) != 14'd0) begin
        written_pending = 1'b1;
      end
    end
  end

  // Sleep with the scan parked at its start, so a woken scan sees every context
  wire scan_parked = scan_index == 3'd0 && !best_valid;
  wire head_loading = page_offer && !head_ready;
  assign chest_ctl_idle = !written_pending && scan_parked && !head_loading && !chest_cmd_valid;

endmodule

// Channel estimator filter engine

module snp_chest_filt (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire         seq_srst,
    // LS pages
    input  wire         chest_page_ready,
    input  wire [  2:0] chest_page_index,
    input  wire [  2:0] chest_page_ctx,
    input  wire         chest_page_gen,
    input  wire [  3:0] chest_page_sym,
    input  wire [  3:0] chest_page_count,
    input  wire [  5:0] chest_page_adv,
    input  wire [ 23:0] chest_page_noise,
    output reg          chest_page_pop,
    // Context fields
    input  wire [  5:0] chest_ctx_active,
    input  wire [  5:0] chest_ctx_gen,
    input  wire [ 11:0] chest_ctx_pattern,
    input  wire [ 11:0] chest_ctx_group,
    input  wire [ 29:0] chest_ctx_rb_start,
    input  wire [ 29:0] chest_ctx_rb_num,
    input  wire [  5:0] chest_ctx_layers,
    input  wire [  5:0] chest_ctx_doppler,
    input  wire [ 23:0] chest_ctx_class,
    input  wire [ 83:0] chest_ctx_est_mask,
    input  wire [ 83:0] chest_ctx_job_mask,
    input  wire [ 23:0] chest_ctx_last,
    input  wire [  5:0] chest_ctx_ssb,
    input  wire [ 23:0] chest_ctx_sc_offset,
    input  wire [  1:0] cfg_pbch_offset,
    // LS buffer read
    output wire         chest_filt_ls_rd_en,
    output wire [  9:0] chest_filt_ls_rd_addr,
    input  wire         chest_meas_ls_rd_en,
    input  wire [127:0] chest_ls_rd_data,
    // Estimate buffers
    input  wire [  3:0] chest_buf_free,
    input  wire [ 71:0] chest_buf_noise,
    output wire         chest_avg_rd_en,
    output reg  [  1:0] chest_avg_rd_buf,
    output wire [  8:0] chest_avg_rd_addr,
    input  wire         chest_avg_gnt,
    input  wire [127:0] chest_avg_rd_data,
    output wire         chest_est_wr_en,
    output wire [  1:0] chest_est_wr_buf,
    output wire [  8:0] chest_est_wr_addr,
    output wire [127:0] chest_est_wr_mask,
    output wire [127:0] chest_est_wr_data,
    output reg          chest_est_alloc,
    output wire [  1:0] chest_est_alloc_buf,
    output reg          chest_est_open,
    output reg          chest_est_done,
    output reg          chest_est_discard,
    output reg  [  2:0] chest_est_ctx,
    output reg  [  3:0] chest_est_sym,
    output reg          chest_est_first,
    output reg  [  1:0] chest_est_prev,
    output reg  [  3:0] chest_est_last_user,
    output reg  [ 23:0] chest_new_noise,
    output reg  [  8:0] chest_est_base,
    output reg          chest_est_hold,
    output reg          chest_est_release,
    // Ready flags
    output reg          chest_ready_set,
    output reg  [  2:0] chest_ready_ctx,
    output reg          chest_ready_gen,
    output reg  [ 13:0] chest_ready_mask,
    output wire [ 83:0] chest_est_early,
    output reg  [  8:0] chest_est_fill,
    output wire         chest_filt_idle
);

  `include "snp_defs.vh"

  // Per-context fields of the context ports
  localparam integer PATTERN_W = 2;
  localparam integer GROUP_W = 2;
  localparam integer CLASS_PAIR_W = 2 * SNP_D0_CLASS_W;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_PREP = 3'd1;
  localparam [2:0] STATE_FILL = 3'd2;
  localparam [2:0] STATE_RUN = 3'd3;
  localparam [2:0] STATE_DRAIN = 3'd4;
  localparam [2:0] STATE_DONE = 3'd5;
  localparam [1:0] PATTERN_TYPE2 = 2'd1;
  localparam [1:0] PATTERN_PDCCH = 2'd2;
  localparam [1:0] PBCH_BUFFER = 2'd3;
  localparam [6:0] PBCH_LS = 7'd60;
  localparam [6:0] PBCH_SPAN_LS = 7'd12;
  localparam [8:0] PBCH_OUTPUTS = 9'd240;
  localparam [8:0] PBCH_SPAN_OUTPUTS = 9'd48;
  localparam [8:0] PBCH_SPAN_SC = 9'd192;
  localparam [3:0] PREP_CYCLES = 4'd5;
  localparam [3:0] DRAIN_CYCLES = 4'd14;
  localparam [4:0] POS_OFFSET = 5'd12;

  reg [ 2:0] filt_state;
  reg [ 3:0] filt_wait;

  // Job fields of the page
  reg [ 2:0] filt_ctx;
  reg        filt_gen;
  reg [ 3:0] filt_sym;
  reg [ 3:0] filt_count;
  reg [ 5:0] filt_adv;
  reg [23:0] filt_noise;
  reg [ 1:0] filt_pattern;
  reg [ 1:0] filt_group;
  reg [ 4:0] filt_rb_start;
  reg [ 4:0] filt_rb_num;
  reg        filt_layers;
  reg        filt_average;
  reg [ 3:0] filt_class;
  reg [13:0] filt_est_mask;
  reg [13:0] filt_job_mask;
  reg [ 3:0] filt_last;
  reg [ 9:0] filt_page_base;
  reg [ 1:0] filt_buf;
  reg [ 1:0] filt_prev;
  reg        filt_ssb;
  reg [ 3:0] filt_k_ssb;
  reg        filt_span;
  reg [ 1:0] ctx_last_buf   [0:SNP_JOB_CTX-1];

  assign chest_est_alloc_buf = filt_buf;

  wire page_stale = !chest_ctx_active[chest_page_ctx] ||
      chest_ctx_gen[chest_page_ctx] != chest_page_gen;
  // A PBCH page takes the PBCH buffer, any other page a data buffer
  wire page_ssb = chest_ctx_ssb[chest_page_ctx];
  wire page_buffer_free = page_ssb ? chest_buf_free[PBCH_BUFFER] : chest_buf_free[2:0] != 3'd0;
  wire [1:0] free_buf = page_ssb ? PBCH_BUFFER : chest_buf_free[0] ? 2'd0 :
      chest_buf_free[1] ? 2'd1 : 2'd2;
  wire start = filt_state == STATE_IDLE && chest_page_ready && !chest_page_pop && !page_stale &&
      page_buffer_free && !seq_srst;
  wire drop = filt_state == STATE_IDLE && chest_page_ready && !chest_page_pop && page_stale &&
      !seq_srst;
  wire [9:0] page_base = {1'b0, chest_page_index, 6'd0} + {4'd0, chest_page_index, 3'd0} +
      {6'd0, chest_page_index, 1'b0} + {7'd0, chest_page_index};

  // Derived sizes, with SSB symbol 2 filtered as two spans on either side of the SSS
  wire filt_type2 = filt_pattern == PATTERN_TYPE2;
  wire filt_sss_sym = filt_ssb && filt_sym == filt_last - 4'd1;
  wire [6:0] job_ls_count = filt_type2 ? {1'b0, filt_rb_num, 1'b0} :
      {1'b0, filt_rb_num, 1'b0} + {2'd0, filt_rb_num};
  wire [6:0] ls_count = !filt_ssb ? job_ls_count : filt_sss_sym ? PBCH_SPAN_LS : PBCH_LS;
  wire [8:0] output_count = !filt_ssb ? {filt_rb_num, 3'd0} + {1'b0, filt_rb_num, 2'd0} :
      filt_sss_sym ? PBCH_SPAN_OUTPUTS : PBCH_OUTPUTS;
  wire [8:0] job_first_sc = {filt_rb_start, 3'd0} + {1'b0, filt_rb_start, 2'd0} + {5'd0, filt_k_ssb};
  wire [8:0] span_sc = filt_span ? PBCH_SPAN_SC : 9'd0;
  wire [8:0] first_sc = job_first_sc + span_sc;
  wire [6:0] first_pos2 = filt_ssb ? {4'd0, cfg_pbch_offset, 1'b0} :
      filt_pattern == PATTERN_PDCCH ? 7'd2 :
      filt_type2 ? 7'd1 + {3'd0, filt_group, 2'd0} : 7'd2 + {4'd0, filt_group, 1'b0};
  wire rerun = filt_sss_sym && !filt_span;
  wire [6:0] spacing2 = filt_type2 ? 7'd12 : 7'd8;
  wire [1:0] last_stream = filt_layers ? 2'd3 : 2'd1;
  wire last_pair = filt_layers;
  wire use_old = filt_average && filt_count != 4'd1;

  // Next estimate symbols after this one
  reg [13:0] above_sym;
  reg [13:0] above_next;
  reg [3:0] next1;
  reg has_next1;
  reg [3:0] next2;
  reg has_next2;
  always @(*) begin : find_next
    integer symbol;
    next1 = 4'd0;
    has_next1 = 1'b0;
    next2 = 4'd0;
    has_next2 = 1'b0;
    for (symbol = 0; symbol < SNP_SYMBOLS; symbol = symbol + 1) begin
      above_sym[symbol] = filt_est_mask[symbol] && symbol > filt_sym;
    end
    for (symbol = SNP_SYMBOLS - 1; symbol >= 0; symbol = symbol - 1) begin
      if (above_sym[symbol]) begin
        next1 = symbol[3:0];
        has_next1 = 1'b1;
      end
    end
    for (symbol = 0; symbol < SNP_SYMBOLS; symbol = symbol + 1) begin
      above_next[symbol] = filt_est_mask[symbol] && symbol > next1 && has_next1;
    end
    for (symbol = SNP_SYMBOLS - 1; symbol >= 0; symbol = symbol - 1) begin
      if (above_next[symbol]) begin
        next2 = symbol[3:0];
        has_next2 = 1'b1;
      end
    end
  end

  // Last symbol that reads this estimate
  wire [3:0] end_after_next = has_next2 ? next2 - 4'd1 : filt_last;
  wire [3:0] last_user = !has_next1 ? filt_last : filt_average ? next1 - 4'd1 :
      end_after_next > next1 ? end_after_next : next1 - 4'd1;
  reg [13:0] ready_mask;
  always @(*) begin : mark_ready
    integer symbol;
    for (symbol = 0; symbol < SNP_SYMBOLS; symbol = symbol + 1) begin
      ready_mask[symbol] = filt_job_mask[symbol] && (!has_next1 || symbol < next1);
    end
  end

  // Clock the page set-up only while it runs
  wire chest_prep_clk;
  wire chest_new_noise_clk;
  wire chest_page_clk;
  wire chest_done_clk;
  wire new_noise_load = filt_state == STATE_PREP && filt_wait == PREP_CYCLES;
  wire open_load = new_noise_load && !filt_ssb;
  wire done_load = filt_state >= STATE_DONE || open_load;

  snp_clk_gate u_gate_prep (
      .clk    (clk),
      .en     (filt_state == STATE_PREP),
      .test_en(test_en),
      .gclk   (chest_prep_clk)
  );

  snp_clk_gate u_gate_new_noise (
      .clk    (clk),
      .en     (new_noise_load),
      .test_en(test_en),
      .gclk   (chest_new_noise_clk)
  );

  snp_clk_gate u_gate_page (
      .clk    (clk),
      .en     (start),
      .test_en(test_en),
      .gclk   (chest_page_clk)
  );

  snp_clk_gate u_gate_done (
      .clk    (clk),
      .en     (done_load),
      .test_en(test_en),
      .gclk   (chest_done_clk)
  );

  // Running mean weights and noise
  wire [14:0] newest_weight;
  snp_chest_mean u_mean (
      .index(filt_count),
      .value(newest_weight)
  );

  // Register the page weight ahead of the multipliers
  reg [15:0] weight_new;
  reg [23:0] prev_noise;
  reg signed [24:0] noise_step;
  always @(posedge chest_prep_clk) begin
    weight_new <= use_old ? {1'b0, newest_weight} : 16'd16384;
    prev_noise <= chest_buf_noise[filt_prev*SNP_NOISE_W+:SNP_NOISE_W];
    noise_step <= $signed({1'b0, filt_noise}) - $signed({1'b0, prev_noise});
  end

  // Share one multiplier in the set-up: the phase of the first subcarrier
  // from the operands picked in set-up cycle 0, then the noise step from
  // those picked in cycle 2
  localparam [3:0] PHASE_READY = 4'd3;
  wire              prep_phase = filt_wait < 4'd2;
  reg signed [24:0] prep_a;
  reg signed [15:0] prep_b;
  always @(posedge chest_prep_clk) begin
    prep_a <= prep_phase ? {16'd0, first_sc} : noise_step;
    prep_b <= prep_phase ? {10'd0, filt_adv} : weight_new;
  end
  wire signed [40:0] prep_product;
  snp_mul #(
      .A_WIDTH(25),
      .B_WIDTH(16)
  ) u_prep_mul (
      .clk(chest_prep_clk),
      .a  (prep_a),
      .b  (prep_b),
      .p  (prep_product)
  );

  // Form V_n n + V_p b as 16384 b + V_n (n - b), since V_p = 16384 - V_n
  wire [ 40:0] noise_mean = {3'd0, prev_noise, 14'd0} + prep_product + 41'd8192;

  // Sweep registers
  reg  [  8:0] sweep_j;
  reg          sweep_pair;
  reg  [  6:0] sweep_i0;
  reg  [  6:0] sweep_d2;
  reg  [  8:0] sweep_phase;
  wire [127:0] window                                                                         [0:3];
  reg  [  1:0] fill_count;
  reg  [127:0] next_word;
  reg          next_valid;
  reg          fetch_pending;
  reg  [  6:0] fetch_index;

  wire [  6:0] d2_step = sweep_d2 + 7'd2;
  wire         shift_after = !d2_step[6] && d2_step >= spacing2 && sweep_i0 + 7'd1 < ls_count;
  wire         last_of_j = sweep_pair == last_pair;
  wire         last_output = last_of_j && sweep_j == output_count - 9'd1;
  wire         old_ready = !use_old || sweep_pair || chest_avg_gnt;
  wire         shift_ready = !(last_of_j && shift_after) || next_valid;
  wire         issue = filt_state == STATE_RUN && old_ready && shift_ready;
  wire         fill_shift = filt_state == STATE_FILL && next_valid;
  wire         shift_now = fill_shift || (issue && last_of_j && shift_after);

  // Next state of the sweep
  reg  [  2:0] state_next;
  always @(*) begin
    state_next = filt_state;
    case (filt_state)
      STATE_IDLE:  if (start && !drop) state_next = STATE_PREP;
      STATE_PREP:  if (filt_wait == PREP_CYCLES) state_next = STATE_FILL;
      STATE_FILL:  if (fill_shift && fill_count == 2'd2) state_next = STATE_RUN;
      STATE_RUN:   if (issue && last_output) state_next = STATE_DRAIN;
      STATE_DRAIN: if (filt_wait == DRAIN_CYCLES) state_next = rerun ? STATE_PREP : STATE_DONE;
      default:     state_next = STATE_IDLE;
    endcase
    if (seq_srst) state_next = STATE_IDLE;
  end

  // Keep one copy of the state for each window word
  // The state decides the window shift, which reaches 512 flops, so each
  // word of the window has its own state copy and its own shift term.
  reg [2:0] window_state[0:3];
  (* keep *)
  always @(posedge clk or negedge rst_n) begin : copy_state
    integer word;
    if (!rst_n) begin
      for (word = 0; word < 4; word = word + 1) window_state[word] <= STATE_IDLE;
    end else begin
      for (word = 0; word < 4; word = word + 1) window_state[word] <= state_next;
    end
  end

  reg [3:0] window_shift;
  always @(*) begin : shift_words
    integer word;
    for (word = 0; word < 4; word = word + 1) begin
      window_shift[word] = (window_state[word] == STATE_FILL && next_valid) ||
          (window_state[word] == STATE_RUN && old_ready && shift_ready && last_of_j && shift_after);
    end
  end

  // Prefetch the next LS word
  wire fetch_active = filt_state == STATE_FILL || filt_state == STATE_RUN;
  wire fetch_beyond = fetch_index >= ls_count;
  assign chest_filt_ls_rd_en = fetch_active && !next_valid && !fetch_pending && !fetch_beyond &&
      !chest_meas_ls_rd_en;
  assign chest_filt_ls_rd_addr = filt_page_base + {3'd0, fetch_index} +
      (filt_span ? {3'd0, PBCH_SPAN_LS} : 10'd0);

  // Load the next word from the LS buffer, or zero past the last LS value
  wire fetch_zero = fetch_active && !next_valid && fetch_beyond;
  wire chest_next_load = fetch_pending || fetch_zero;
  wire chest_next_clk;

  snp_clk_gate u_gate_next (
      .clk    (clk),
      .en     (chest_next_load),
      .test_en(test_en),
      .gclk   (chest_next_clk)
  );

  always @(posedge chest_next_clk) begin
    next_word <= fetch_pending ? chest_ls_rd_data : 128'd0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
      fetch_pending <= 1'b0;
      fetch_index <= 7'd0;
    end else if (seq_srst || filt_state == STATE_PREP) begin
      next_valid <= 1'b0;
      fetch_pending <= 1'b0;
      fetch_index <= 7'd0;
    end else begin
      if (fetch_pending) begin
        next_valid <= 1'b1;
        fetch_pending <= 1'b0;
      end else if (shift_now) begin
        next_valid <= 1'b0;
      end else if (fetch_zero) begin
        next_valid  <= 1'b1;
        fetch_index <= fetch_index + 7'd1;
      end
      if (chest_filt_ls_rd_en) begin
        fetch_pending <= 1'b1;
        fetch_index   <= fetch_index + 7'd1;
      end
    end
  end

  // Latch the job fields of the page
  always @(posedge chest_page_clk) begin
    filt_ctx <= chest_page_ctx;
    filt_gen <= chest_page_gen;
    filt_sym <= chest_page_sym;
    filt_count <= chest_page_count;
    filt_adv <= chest_page_adv;
    filt_noise <= chest_page_noise;
    filt_pattern <= chest_ctx_pattern[chest_page_ctx*PATTERN_W+:PATTERN_W];
    filt_group <= chest_ctx_group[chest_page_ctx*GROUP_W+:GROUP_W];
    filt_rb_start <= chest_ctx_rb_start[chest_page_ctx*SNP_RB_W+:SNP_RB_W];
    filt_rb_num <= chest_ctx_rb_num[chest_page_ctx*SNP_RB_W+:SNP_RB_W];
    filt_layers <= chest_ctx_layers[chest_page_ctx];
    filt_average <= !chest_ctx_doppler[chest_page_ctx];
    filt_class <= chest_ctx_class[chest_page_ctx*CLASS_PAIR_W+:CLASS_PAIR_W];
    filt_est_mask <= chest_ctx_est_mask[chest_page_ctx*SNP_SYMBOLS+:SNP_SYMBOLS];
    filt_job_mask <= chest_ctx_job_mask[chest_page_ctx*SNP_SYMBOLS+:SNP_SYMBOLS];
    filt_last <= chest_ctx_last[chest_page_ctx*SNP_SYM_W+:SNP_SYM_W];
    filt_page_base <= page_base;
    filt_buf <= free_buf;
    filt_prev <= ctx_last_buf[chest_page_ctx];
    filt_ssb <= page_ssb;
    filt_k_ssb <= chest_ctx_sc_offset[chest_page_ctx*SNP_D5_K_SSB_W+:SNP_D5_K_SSB_W];
  end

  always @(posedge chest_new_noise_clk) begin
    chest_new_noise <= noise_mean[40:14] > 27'hFFFFFF ? 24'hFFFFFF : noise_mean[37:14];
  end

  // Describe the finished estimate
  always @(posedge chest_done_clk) begin
    chest_est_discard <= !chest_ctx_active[filt_ctx] || chest_ctx_gen[filt_ctx] != filt_gen;
    chest_est_ctx <= filt_ctx;
    chest_est_sym <= filt_sym;
    chest_est_first <= filt_count == 4'd1;
    chest_est_prev <= filt_prev;
    chest_est_last_user <= last_user;
    chest_est_base <= job_first_sc;
    chest_est_hold <= filt_average && has_next1;
    chest_est_release <= use_old;
    chest_ready_ctx <= filt_ctx;
    chest_ready_gen <= filt_gen;
    chest_ready_mask <= ready_mask;
  end

  // Control sequence
  integer ctx_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filt_state <= STATE_IDLE;
      filt_wait <= 4'd0;
      filt_span <= 1'b0;
      chest_page_pop <= 1'b0;
      chest_est_alloc <= 1'b0;
      chest_est_open <= 1'b0;
      chest_est_done <= 1'b0;
      chest_avg_rd_buf <= 2'd0;
      chest_ready_set <= 1'b0;
      sweep_j <= 9'd0;
      sweep_pair <= 1'b0;
      sweep_i0 <= 7'd0;
      sweep_d2 <= 7'd0;
      sweep_phase <= 9'd0;
      fill_count <= 2'd0;
      for (ctx_index = 0; ctx_index < SNP_JOB_CTX; ctx_index = ctx_index + 1) begin
        ctx_last_buf[ctx_index] <= 2'd0;
      end
    end else if (seq_srst) begin
      filt_state <= state_next;
      chest_page_pop <= 1'b0;
      chest_est_alloc <= 1'b0;
      chest_est_open <= 1'b0;
      chest_est_done <= 1'b0;
      chest_ready_set <= 1'b0;
    end else begin
      filt_state      <= state_next;
      chest_page_pop  <= 1'b0;
      chest_est_alloc <= 1'b0;
      chest_est_open  <= open_load;
      chest_est_done  <= 1'b0;
      chest_ready_set <= 1'b0;
      case (filt_state)
        STATE_IDLE: begin
          if (drop) begin
            chest_page_pop <= 1'b1;
          end else if (start) begin
            filt_wait <= 4'd0;
            filt_span <= 1'b0;
            chest_est_alloc <= 1'b1;
          end
        end

        // Wait for the start phase and the noise mean
        STATE_PREP: begin
          filt_wait <= filt_wait + 4'd1;
          sweep_j <= 9'd0;
          sweep_pair <= 1'b0;
          sweep_i0 <= 7'd0;
          sweep_d2 <= 7'd0 - first_pos2;
          fill_count <= 2'd0;
          chest_avg_rd_buf <= filt_prev;
          if (filt_wait == PHASE_READY) begin
            sweep_phase <= prep_product[8:0];
          end
        end

        STATE_FILL: begin
          if (fill_shift) begin
            fill_count <= fill_count + 2'd1;
          end
        end

        STATE_RUN: begin
          if (issue) begin
            if (last_of_j) begin
              sweep_pair <= 1'b0;
              sweep_j <= sweep_j + 9'd1;
              sweep_phase <= sweep_phase + {3'd0, filt_adv};
              if (shift_after) begin
                sweep_i0 <= sweep_i0 + 7'd1;
                sweep_d2 <= d2_step - spacing2;
              end else begin
                sweep_d2 <= d2_step;
              end
            end else begin
              sweep_pair <= 1'b1;
            end
            if (last_output) filt_wait <= 4'd0;
          end
        end

        STATE_DRAIN: begin
          filt_wait <= filt_wait + 4'd1;
          if (filt_wait == DRAIN_CYCLES && rerun) begin
            filt_wait <= 4'd0;
            filt_span <= 1'b1;
          end
        end

        default: begin
          chest_page_pop  <= 1'b1;
          chest_est_done  <= 1'b1;
          chest_ready_set <= 1'b1;
          if (!filt_ssb) ctx_last_buf[filt_ctx] <= filt_buf;
        end
      endcase
    end
  end

  // Publish the words written so far
  // A data estimate opens to snp_eq once its noise is known. Words below
  // chest_est_fill are final, so snp_eq can equalize the first subcarriers
  // while the rest of the symbol is still filtered. The estimate closes with
  // chest_ready_set, at the edge that sets the ready bits, because snp_eq
  // reads on flags it registered a cycle earlier.
  wire last_word_write = chest_est_wr_en && chest_est_wr_mask[last_stream*32];
  reg  fill_open;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_open <= 1'b0;
      chest_est_fill <= 9'd0;
    end else if (seq_srst || start || chest_ready_set) begin
      fill_open <= 1'b0;
      chest_est_fill <= 9'd0;
    end else begin
      if (chest_est_open) fill_open <= 1'b1;
      if (last_word_write) chest_est_fill <= chest_est_wr_addr + 9'd1;
    end
  end

  // Flag the symbols of the open estimate while its job holds the context
  wire fill_live = fill_open && !chest_est_discard && chest_ctx_active[chest_ready_ctx] &&
      chest_ctx_gen[chest_ready_ctx] == chest_ready_gen;
  genvar early_ctx;
  generate
    for (early_ctx = 0; early_ctx < SNP_JOB_CTX; early_ctx = early_ctx + 1) begin : g_early
      assign chest_est_early[early_ctx*SNP_SYMBOLS+:SNP_SYMBOLS] =
          fill_live && chest_ready_ctx == early_ctx ? chest_ready_mask : {SNP_SYMBOLS{1'b0}};
    end
  endgenerate

  // Shift the LS window
  // Only the last word is cleared for a page, because the three fill shifts
  // move it to the first tap and overwrite the other three.
  wire window_clear = window_state[3] == STATE_PREP;
  genvar tap;
  generate
    for (tap = 0; tap < 4; tap = tap + 1) begin : g_window
      wire chest_window_load = window_shift[tap] || tap == 3 && window_clear;
      wire chest_window_clk;
      reg [127:0] window_word;

      snp_clk_gate u_gate_window (
          .clk    (clk),
          .en     (chest_window_load),
          .test_en(test_en),
          .gclk   (chest_window_clk)
      );

      if (tap < 3) begin : g_shift
        always @(posedge chest_window_clk) begin
          window_word <= window[tap+1];
        end
      end else begin : g_last
        always @(posedge chest_window_clk) begin
          window_word <= window_clear ? 128'd0 : next_word;
        end
      end

      assign window[tap] = window_word;
    end
  endgenerate

  // Read the previous running mean
  assign chest_avg_rd_en   = issue && use_old && !sweep_pair;
  assign chest_avg_rd_addr = first_sc + sweep_j;

  reg  [127:0] old_word;
  reg          old_fresh_s1;
  wire         chest_old_clk;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_fresh_s1 <= 1'b0;
    end else begin
      old_fresh_s1 <= chest_avg_rd_en;
    end
  end

  // Keep the previous mean word for the second pair of the output
  snp_clk_gate u_gate_old (
      .clk    (clk),
      .en     (old_fresh_s1 && last_pair),
      .test_en(test_en),
      .gclk   (chest_old_clk)
  );

  always @(posedge chest_old_clk) begin
    old_word <= chest_avg_rd_data;
  end

  // Issue two streams of one output
  wire [1:0] edge_code = sweep_i0 == 7'd0 ? 2'd1 : sweep_i0 == ls_count - 7'd1 ? 2'd3 :
      sweep_i0 == ls_count - 7'd2 ? 2'd2 : 2'd0;
  wire [4:0] position = sweep_d2[4:0] + POS_OFFSET;

  reg out_valid_s1;
  reg [255:0] out_taps_s1;
  reg out_pair_s1;
  reg [8:0] out_address_s1;
  reg [12:0] out_rom_s1;
  reg [8:0] out_phase_s1;
  reg out_use_old_s1;
  integer tap_word;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_s1 <= 1'b0;
    end else begin
      out_valid_s1 <= issue && !seq_srst;
    end
  end

  wire chest_out_clk;
  snp_clk_gate u_gate_out (
      .clk    (clk),
      .en     (issue),
      .test_en(test_en),
      .gclk   (chest_out_clk)
  );

  always @(posedge chest_out_clk) begin
    for (tap_word = 0; tap_word < 4; tap_word = tap_word + 1) begin
      out_taps_s1[tap_word*64+:64] <= window[tap_word][sweep_pair*64+:64];
    end
    out_pair_s1 <= sweep_pair;
    out_address_s1 <= (filt_ssb ? span_sc : first_sc) + sweep_j;
    out_rom_s1 <= {filt_class, filt_pattern, edge_code, position};
    out_phase_s1 <= sweep_phase;
    out_use_old_s1 <= use_old;
  end

  // Select the previous running mean of the output
  wire [63:0] old_value_s1 = old_fresh_s1 ? chest_avg_rd_data[out_pair_s1*64+:64] :
      old_word[out_pair_s1*64+:64];
  wire [63:0] out_old_s1 = out_use_old_s1 ? old_value_s1 : 64'd0;

  // Filter, restore and average
  snp_chest_taps u_taps (
      .clk              (clk),
      .rst_n            (rst_n),
      .test_en          (test_en),
      .seq_srst         (seq_srst),
      .out_valid_s1     (out_valid_s1),
      .out_taps_s1      (out_taps_s1),
      .out_pair_s1      (out_pair_s1),
      .out_address_s1   (out_address_s1),
      .out_rom_s1       (out_rom_s1),
      .out_phase_s1     (out_phase_s1),
      .out_old_s1       (out_old_s1),
      .weight_new       (weight_new),
      .filt_buf         (filt_buf),
      .chest_est_wr_en  (chest_est_wr_en),
      .chest_est_wr_buf (chest_est_wr_buf),
      .chest_est_wr_addr(chest_est_wr_addr),
      .chest_est_wr_mask(chest_est_wr_mask),
      .chest_est_wr_data(chest_est_wr_data)
  );

  // A page waiting for an estimate buffer is not work, a page that can start or drop is
  wire page_takeable = chest_page_ready && !chest_page_pop && (page_stale || page_buffer_free);
  wire filt_pulses = chest_page_pop || chest_est_alloc || chest_est_open || chest_est_done ||
      chest_ready_set;
  assign chest_filt_idle = filt_state == STATE_IDLE && !page_takeable && !filt_pulses &&
      !chest_est_wr_en;

endmodule

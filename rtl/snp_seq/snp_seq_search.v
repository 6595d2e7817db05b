// Sequencer cell search

module snp_seq_search (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        seq_srst,
    input  wire        seq_smp_valid,
    input  wire [63:0] seq_count,
    input  wire [31:0] seq_smp_index,
    input  wire        seq_smp_sym_start,
    input  wire        seq_smp_boundary,
    input  wire [ 3:0] seq_smp_sym,
    input  wire [ 9:0] seq_smp_sym_len,
    input  wire [ 5:0] cfg_window_adv,
    input  wire [ 3:0] cfg_search_bursts,
    input  wire [20:0] cfg_search_period,
    input  wire        seq_search_go,
    input  wire [ 2:0] seq_search_go_ctx,
    input  wire [63:0] seq_search_go_start,
    input  wire        fe_sym_valid,
    input  wire [ 3:0] fe_sym_index,
    input  wire [ 4:0] fe_sym_gain,
    input  wire [ 3:0] fe_sym_shift0,
    input  wire [ 3:0] fe_sym_shift1,
    input  wire        pss_period_done,
    input  wire [ 3:0] pss_cand_valid,
    input  wire [83:0] pss_cand_timing,
    input  wire [ 7:0] pss_cand_root,
    input  wire [63:0] pss_cand_cfo,
    input  wire [15:0] pss_cand_gen,
    input  wire [ 3:0] pss_cand_fresh,
    input  wire [ 1:0] pss_best,
    input  wire        sss_cand_done,
    input  wire [ 1:0] sss_cand_done_cand,
    input  wire        sss_lead,
    input  wire        sss_job_done,
    input  wire [ 2:0] sss_job_done_ctx,
    input  wire        fft_done_valid,
    input  wire        fft_done_bank,
    input  wire [ 3:0] fft_done_sym,
    input  wire [27:0] grid_written,
    input  wire        seq_req_room,
    output wire        seq_search_active,
    output wire        seq_search_sss_take,
    output reg         seq_search_run,
    output wire        seq_search_burst,
    output wire [ 3:0] seq_search_burst_num,
    output reg         seq_search_end,
    output reg  [ 3:0] seq_cand_lock,
    output reg         seq_sss_start,
    output reg  [ 1:0] seq_sss_cand,
    output reg  [ 3:0] seq_sss_gen,
    output reg  [ 1:0] seq_sss_root,
    output reg  [ 2:0] seq_sss_shift,
    output reg         seq_sss_bank,
    output reg  [ 3:0] seq_sss_slot,
    output reg  [31:0] seq_sss_timing,
    output reg  [15:0] seq_sss_cfo,
    output reg         seq_nco_load,
    output reg  [31:0] seq_nco_load_value,
    output wire [13:0] seq_search_status,
    output wire        seq_search_req_push,
    output wire [15:0] seq_search_req_start,
    output wire        seq_search_req_bank,
    output wire [ 3:0] seq_search_req_sym,
    output wire [ 4:0] seq_search_req_gain,
    output wire [ 3:0] seq_search_req_shift0,
    output wire [ 3:0] seq_search_req_shift1,
    output wire [ 5:0] seq_search_req_adv,
    output reg         seq_search_release,
    output reg         seq_search_release_id,
    output reg         seq_search_done,
    output reg  [ 2:0] seq_search_ctx
);

  `include "snp_defs.vh"

  localparam [2:0] SEARCH_IDLE = 3'd0;
  localparam [2:0] SEARCH_FIRST = 3'd1;
  localparam [2:0] SEARCH_RUN = 3'd2;
  localparam [2:0] SEARCH_END = 3'd3;
  localparam [2:0] SEARCH_RELEASE0 = 3'd4;
  localparam [2:0] SEARCH_RELEASE1 = 3'd5;
  localparam [2:0] SEARCH_DONE = 3'd6;

  localparam integer CANDS = SNP_CANDIDATES;
  localparam integer REQS = SNP_CANDIDATES * SNP_SSB_SYMBOLS;
  localparam [3:0] BURSTS_MAX = 4'd15;
  localparam signed [16:0] SHIFT_ROUND = 17'sd2048;
  localparam [31:0] COMMIT_MARGIN = 32'd1;

  reg [2:0] seq_search_state;

  // Burst timing
  reg [63:0] seq_burst_next;
  reg [3:0] seq_burst_count;
  reg [3:0] seq_period_now;
  reg [CANDS-1:0] seq_tab_valid;
  reg [3:0] seq_taken;
  reg seq_nco_wait;
  reg seq_nco_active;
  reg [31:0] seq_burst_base;
  reg [31:0] seq_commit_sample;
  reg seq_commit_due_s0;
  reg seq_commit_due_s1;

  // Symbol starts and lengths of the current slot
  wire [31:0] seq_sym_start_at[0:SNP_SYMBOLS-1];
  wire [9:0] seq_sym_len_at[0:SNP_SYMBOLS-1];

  // Last symbol record with its sample range
  reg seq_rec_seen;
  reg seq_rec_valid_s1;
  reg [31:0] seq_rec_first_s1;
  reg [31:0] seq_rec_last_s1;
  reg [3:0] seq_rec_shift0_s1;
  reg [3:0] seq_rec_shift1_s1;
  reg [4:0] seq_rec_gain_s1;

  // Candidate work: windows of a burst, a take held behind them, snp_sss reading
  reg [CANDS-1:0] seq_cand_work;
  reg [CANDS-1:0] seq_cand_next;
  reg [CANDS-1:0] seq_cand_reading;
  reg [15:0] seq_cfo_loaded;
  wire [3:0] seq_cand_gen_q[0:CANDS-1];
  wire [1:0] seq_cand_root_q[0:CANDS-1];
  wire [15:0] seq_cand_cfo_q[0:CANDS-1];
  wire [31:0] seq_cand_time_q[0:CANDS-1];
  wire [5:0] seq_cand_adv_q[0:CANDS-1];
  wire [31:0] seq_next_first[0:CANDS-1];

  reg seq_busy_was;

  integer taking;
  integer start;
  integer candidate;

  wire seq_srch_running = seq_search_state == SEARCH_FIRST || seq_search_state == SEARCH_RUN;
  reg seq_burst_due;
  wire seq_burst_hit = seq_srch_running && seq_smp_valid && seq_burst_due;
  wire [63:0] seq_period_step = {43'd0, cfg_search_period};
  wire [3:0] seq_bursts_target = cfg_search_bursts == 4'd0 ? 4'd1 : cfg_search_bursts;

  // Mark the sample that starts the next burst, one cycle before it arrives
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_burst_due <= 1'b0;
    end else begin
      seq_burst_due <= seq_count == seq_burst_next;
    end
  end

  // Record the start and length of every symbol, one gated word per symbol
  genvar symbol;
  generate
    for (symbol = 0; symbol < SNP_SYMBOLS; symbol = symbol + 1) begin : g_symbol
      wire seq_sym_load = seq_smp_sym_start && seq_smp_sym == symbol;
      wire seq_sym_clk;
      reg [31:0] seq_sym_start_word;
      reg [9:0] seq_sym_len_word;

      snp_clk_gate u_gate_symbol (
          .clk    (clk),
          .en     (seq_sym_load),
          .test_en(1'b0),
          .gclk   (seq_sym_clk)
      );

      always @(posedge seq_sym_clk or negedge rst_n) begin
        if (!rst_n) begin
          seq_sym_start_word <= 32'd0;
          seq_sym_len_word   <= 10'd0;
        end else if (seq_sym_load) begin
          seq_sym_start_word <= seq_smp_index;
          seq_sym_len_word   <= seq_smp_sym_len;
        end
      end

      assign seq_sym_start_at[symbol] = seq_sym_start_word;
      assign seq_sym_len_at[symbol]   = seq_sym_len_word;
    end
  endgenerate

  // Register each symbol record, then look up the samples it covers
  reg seq_rec_valid_s0;
  reg [3:0] seq_rec_index_s0;
  reg [3:0] seq_rec_shift0_s0;
  reg [3:0] seq_rec_shift1_s0;
  reg [4:0] seq_rec_gain_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_rec_valid_s0  <= 1'b0;
      seq_rec_index_s0  <= 4'd0;
      seq_rec_shift0_s0 <= 4'd0;
      seq_rec_shift1_s0 <= 4'd0;
      seq_rec_gain_s0   <= 5'd0;
    end else begin
      seq_rec_valid_s0 <= fe_sym_valid;
      if (fe_sym_valid) begin
        seq_rec_index_s0  <= fe_sym_index;
        seq_rec_shift0_s0 <= fe_sym_shift0;
        seq_rec_shift1_s0 <= fe_sym_shift1;
        seq_rec_gain_s0   <= fe_sym_gain;
      end
    end
  end

  wire [31:0] seq_rec_first = seq_sym_start_at[seq_rec_index_s0];
  wire [31:0] seq_rec_last = seq_rec_first + {22'd0, seq_sym_len_at[seq_rec_index_s0]} - 32'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_rec_seen      <= 1'b0;
      seq_rec_valid_s1  <= 1'b0;
      seq_rec_first_s1  <= 32'd0;
      seq_rec_last_s1   <= 32'd0;
      seq_rec_shift0_s1 <= 4'd0;
      seq_rec_shift1_s1 <= 4'd0;
      seq_rec_gain_s1   <= 5'd0;
    end else begin
      seq_rec_valid_s1 <= seq_rec_valid_s0;
      if (seq_rec_valid_s0) begin
        seq_rec_seen      <= 1'b1;
        seq_rec_first_s1  <= seq_rec_first;
        seq_rec_last_s1   <= seq_rec_last;
        seq_rec_shift0_s1 <= seq_rec_shift0_s0;
        seq_rec_shift1_s1 <= seq_rec_shift1_s0;
        seq_rec_gain_s1   <= seq_rec_gain_s0;
      end
    end
  end

  // Take every valid candidate at each burst start once the loaded NCO
  // increment is active, until BURSTS bursts have been taken. A commit in the
  // burst's own cycle counts, because it already applies to that sample.
  wire seq_nco_ready = seq_nco_active || seq_nco_wait && seq_smp_boundary;
  wire seq_take_now = seq_search_state == SEARCH_RUN && seq_burst_hit && seq_nco_ready &&
      seq_taken < seq_bursts_target;
  reg seq_period_done_q;

  // Take the candidates of the commit period whose windows start after the
  // commit. The take waits two cycles so that the window offsets hold the
  // advance that the boundary commits, and still comes before the next sample.
  wire seq_commit_take = seq_search_state == SEARCH_RUN && seq_commit_due_s1 &&
      seq_taken < seq_bursts_target;

  // Act on the final table one cycle after it, when the registered copy holds it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_period_done_q <= 1'b0;
    end else begin
      seq_period_done_q <= pss_period_done;
    end
  end
  wire [31:0] seq_take_base = seq_commit_take ? seq_burst_base : seq_smp_index;

  // Note the burst start and the commit sample
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_burst_base    <= 32'd0;
      seq_commit_sample <= 32'd0;
      seq_commit_due_s0 <= 1'b0;
      seq_commit_due_s1 <= 1'b0;
    end else begin
      if (seq_burst_hit) begin
        seq_burst_base <= seq_smp_index;
      end
      if (seq_nco_wait && seq_smp_boundary) begin
        seq_commit_sample <= seq_smp_index;
      end
      seq_commit_due_s0 <= seq_search_state == SEARCH_RUN && seq_nco_wait && seq_smp_boundary &&
          !seq_burst_hit && !seq_srst;
      seq_commit_due_s1 <= seq_commit_due_s0 && !seq_srst;
    end
  end

  // Window offsets of each candidate's first symbol, from snp_seq_window
  wire [127:0] seq_tab_first;

  // Start of snp_sss work, needed by the take below
  reg [1:0] seq_start_cand;
  reg seq_start_valid;
  wire seq_start_fire = seq_start_valid && !seq_sss_start && !seq_srst;

  // A take loads the windows at once unless the candidate still has windows
  // or an snp_sss start of an earlier burst, and is then held until that
  // start leaves
  reg [CANDS-1:0] seq_take;
  reg [CANDS-1:0] seq_after;
  reg [CANDS-1:0] seq_fire;
  reg [CANDS-1:0] seq_load_now;
  reg [CANDS-1:0] seq_load_next;
  reg [CANDS-1:0] seq_load;
  reg [CANDS-1:0] seq_hold;

  always @(*) begin
    for (taking = 0; taking < CANDS; taking = taking + 1) begin
      seq_after[taking] = $signed(
          seq_burst_base + seq_tab_first[32*taking+:32] - seq_commit_sample - COMMIT_MARGIN) >= 0;
      seq_take[taking] = seq_tab_valid[taking] &&
          (seq_take_now || seq_commit_take && seq_after[taking]);
      seq_fire[taking] = seq_start_fire && seq_start_cand == taking[1:0];
      seq_load_now[taking] = seq_take[taking] &&
          (!seq_cand_work[taking] || seq_fire[taking] && !seq_cand_next[taking]);
      seq_load_next[taking] = seq_fire[taking] && seq_cand_next[taking];
      seq_load[taking] = seq_load_now[taking] || seq_load_next[taking];
      seq_hold[taking] = seq_take[taking] && !seq_load_now[taking];
    end
  end

  // Windows and their FFT requests
  wire [REQS-1:0] seq_new_overlap;
  wire seq_issue;
  wire [1:0] seq_pick_cand;
  wire [CANDS-1:0] seq_cand_written;
  wire [4:0] seq_outstanding;
  wire [127:0] seq_next_first_flat;
  wire [23:0] seq_cand_adv_flat;

  genvar flat;
  generate
    for (flat = 0; flat < CANDS; flat = flat + 1) begin : g_flat
      assign seq_next_first_flat[32*flat+:32] = seq_next_first[flat];
      assign seq_cand_adv_flat[6*flat+:6] = seq_cand_adv_q[flat];
    end
  endgenerate

  snp_seq_window u_window (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_srst             (seq_srst),
      .seq_srch_idle        (seq_search_state == SEARCH_IDLE),
      .cfg_window_adv       (cfg_window_adv),
      .pss_cand_timing      (pss_cand_timing),
      .pss_cand_fresh       (pss_cand_fresh),
      .seq_load             (seq_load),
      .seq_load_next        (seq_load_next),
      .seq_next_first       (seq_next_first_flat),
      .seq_take_base        (seq_take_base),
      .seq_rec_seen         (seq_rec_seen),
      .seq_rec_valid_s1     (seq_rec_valid_s1),
      .seq_rec_first_s1     (seq_rec_first_s1),
      .seq_rec_last_s1      (seq_rec_last_s1),
      .seq_rec_shift0_s1    (seq_rec_shift0_s1),
      .seq_rec_shift1_s1    (seq_rec_shift1_s1),
      .seq_rec_gain_s1      (seq_rec_gain_s1),
      .seq_cand_reading     (seq_cand_reading),
      .seq_cand_adv         (seq_cand_adv_flat),
      .seq_req_room         (seq_req_room),
      .fft_done_valid       (fft_done_valid),
      .fft_done_bank        (fft_done_bank),
      .fft_done_sym         (fft_done_sym),
      .grid_written         (grid_written),
      .seq_tab_first        (seq_tab_first),
      .seq_new_overlap      (seq_new_overlap),
      .seq_issue            (seq_issue),
      .seq_pick_cand        (seq_pick_cand),
      .seq_cand_written     (seq_cand_written),
      .seq_outstanding      (seq_outstanding),
      .seq_search_req_push  (seq_search_req_push),
      .seq_search_req_start (seq_search_req_start),
      .seq_search_req_bank  (seq_search_req_bank),
      .seq_search_req_sym   (seq_search_req_sym),
      .seq_search_req_gain  (seq_search_req_gain),
      .seq_search_req_shift0(seq_search_req_shift0),
      .seq_search_req_shift1(seq_search_req_shift1),
      .seq_search_req_adv   (seq_search_req_adv)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_tab_valid <= {CANDS{1'b0}};
    end else begin
      seq_tab_valid <= pss_cand_valid;
    end
  end

  // Start snp_sss on the lowest candidate whose four symbols are written
  wire [CANDS-1:0] seq_start_ready = seq_cand_work & ~seq_cand_reading & seq_cand_written;

  always @(*) begin
    seq_start_cand  = 2'd0;
    seq_start_valid = 1'b0;
    for (start = CANDS - 1; start >= 0; start = start - 1) begin
      if (seq_start_ready[start]) begin
        seq_start_cand  = start[1:0];
        seq_start_valid = 1'b1;
      end
    end
  end

  // Integer shift of the SSB from the CFO left after the NCO load
  wire signed [16:0] seq_cfo_left = $signed(
      {seq_cand_cfo_q[seq_start_cand][15], seq_cand_cfo_q[seq_start_cand]}
  ) - $signed(
      {seq_cfo_loaded[15], seq_cfo_loaded}
  ) + SHIFT_ROUND;
  wire signed [4:0] seq_shift_round = seq_cfo_left[16:12];
  wire [2:0] seq_shift_sat = seq_shift_round > 5'sd3 ? 3'd3 :
      seq_shift_round < -5'sd3 ? 3'b101 : seq_shift_round[2:0];

  // Take and held words of each candidate, each behind its own gate
  genvar word;
  generate
    for (word = 0; word < CANDS; word = word + 1) begin : g_cand
      wire seq_cand_load = !seq_srst && seq_search_state != SEARCH_IDLE &&
          (seq_load_next[word] || seq_load_now[word]);
      wire seq_next_load = !seq_srst && seq_search_state != SEARCH_IDLE && seq_hold[word];
      wire seq_cand_clk;
      wire seq_next_clk;
      reg [3:0] seq_gen_word;
      reg [1:0] seq_root_word;
      reg [15:0] seq_cfo_word;
      reg [31:0] seq_time_word;
      reg [5:0] seq_adv_word;
      reg [3:0] seq_next_gen_word;
      reg [1:0] seq_next_root_word;
      reg [15:0] seq_next_cfo_word;
      reg [31:0] seq_next_time_word;
      reg [31:0] seq_next_first_word;
      reg [5:0] seq_next_adv_word;

      snp_clk_gate u_gate_cand (
          .clk    (clk),
          .en     (seq_cand_load),
          .test_en(1'b0),
          .gclk   (seq_cand_clk)
      );

      always @(posedge seq_cand_clk) begin
        if (seq_load_next[word]) begin
          seq_gen_word  <= seq_next_gen_word;
          seq_root_word <= seq_next_root_word;
          seq_cfo_word  <= seq_next_cfo_word;
          seq_time_word <= seq_next_time_word;
          seq_adv_word  <= seq_next_adv_word;
        end else begin
          seq_gen_word <= pss_cand_gen[4*word+:4];
          seq_root_word <= pss_cand_root[2*word+:2];
          seq_cfo_word <= pss_cand_cfo[16*word+:16];
          seq_time_word <= seq_take_base +
              {11'd0, pss_cand_timing[SNP_CAND_TIMING_W*word+:SNP_CAND_TIMING_W]};
          seq_adv_word <= cfg_window_adv;
        end
      end

      snp_clk_gate u_gate_next (
          .clk    (clk),
          .en     (seq_next_load),
          .test_en(1'b0),
          .gclk   (seq_next_clk)
      );

      always @(posedge seq_next_clk) begin
        seq_next_gen_word <= pss_cand_gen[4*word+:4];
        seq_next_root_word <= pss_cand_root[2*word+:2];
        seq_next_cfo_word <= pss_cand_cfo[16*word+:16];
        seq_next_time_word  <= seq_take_base +
            {11'd0, pss_cand_timing[SNP_CAND_TIMING_W*word+:SNP_CAND_TIMING_W]};
        seq_next_first_word <= seq_take_base + seq_tab_first[32*word+:32];
        seq_next_adv_word <= cfg_window_adv;
      end

      assign seq_cand_gen_q[word]  = seq_gen_word;
      assign seq_cand_root_q[word] = seq_root_word;
      assign seq_cand_cfo_q[word]  = seq_cfo_word;
      assign seq_cand_time_q[word] = seq_time_word;
      assign seq_cand_adv_q[word]  = seq_adv_word;
      assign seq_next_first[word]  = seq_next_first_word;
    end
  endgenerate

  // Candidates: taken, locked on their first request, started, read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_cand_work    <= {CANDS{1'b0}};
      seq_cand_next    <= {CANDS{1'b0}};
      seq_cand_reading <= {CANDS{1'b0}};
      seq_cand_lock    <= {CANDS{1'b0}};
    end else if (seq_srst || seq_search_state == SEARCH_IDLE) begin
      seq_cand_work    <= {CANDS{1'b0}};
      seq_cand_next    <= {CANDS{1'b0}};
      seq_cand_reading <= {CANDS{1'b0}};
      seq_cand_lock    <= {CANDS{1'b0}};
    end else begin
      for (candidate = 0; candidate < CANDS; candidate = candidate + 1) begin
        if (seq_fire[candidate]) begin
          seq_cand_work[candidate]    <= 1'b0;
          seq_cand_reading[candidate] <= 1'b1;
        end

        // Load a take from the table or from its held copy
        if (seq_load_next[candidate]) begin
          seq_cand_work[candidate] <= 1'b1;
          seq_cand_next[candidate] <= 1'b0;
        end else if (seq_load_now[candidate]) begin
          seq_cand_work[candidate] <= 1'b1;
        end

        // Hold a take behind the windows of the burst before
        if (seq_hold[candidate]) begin
          seq_cand_next[candidate] <= 1'b1;
        end

        if (seq_issue && seq_pick_cand == candidate[1:0]) begin
          seq_cand_lock[candidate] <= 1'b1;
        end
        if (sss_cand_done && sss_cand_done_cand == candidate[1:0] && seq_cand_reading[candidate])
        begin
          seq_cand_reading[candidate] <= 1'b0;
          seq_cand_lock[candidate]    <= 1'b0;
        end
      end
    end
  end

  // Start pulses to snp_sss
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_sss_start  <= 1'b0;
      seq_sss_cand   <= 2'd0;
      seq_sss_gen    <= 4'd0;
      seq_sss_root   <= 2'd0;
      seq_sss_shift  <= 3'd0;
      seq_sss_bank   <= 1'b0;
      seq_sss_slot   <= 4'd0;
      seq_sss_timing <= 32'd0;
      seq_sss_cfo    <= 16'd0;
    end else begin
      seq_sss_start <= seq_start_fire;
      if (seq_start_fire) begin
        seq_sss_cand   <= seq_start_cand;
        seq_sss_gen    <= seq_cand_gen_q[seq_start_cand];
        seq_sss_root   <= seq_cand_root_q[seq_start_cand];
        seq_sss_shift  <= seq_shift_sat;
        seq_sss_bank   <= seq_start_cand[1];
        seq_sss_slot   <= seq_start_cand[0] ? 4'd8 : 4'd2;
        seq_sss_timing <= seq_cand_time_q[seq_start_cand];
        seq_sss_cfo    <= seq_cfo_loaded + {seq_shift_sat[2], seq_shift_sat, 12'd0};
      end
    end
  end

  // End a burst once every candidate taken has been read
  wire seq_busy_now = (seq_cand_work | seq_cand_next | seq_cand_reading) != {CANDS{1'b0}};
  reg  seq_burst_over;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_busy_was   <= 1'b0;
      seq_burst_over <= 1'b0;
    end else begin
      seq_busy_was   <= seq_busy_now && !seq_srst;
      seq_burst_over <= seq_busy_was && !seq_busy_now && !seq_srst;
    end
  end

  wire seq_final = seq_taken >= seq_bursts_target || sss_lead;
  wire seq_sss_any_done = seq_search_state == SEARCH_END && sss_job_done &&
      sss_job_done_ctx == seq_search_ctx;
  reg seq_sss_answered;

  assign seq_search_sss_take = seq_sss_any_done;

  // Search sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_search_state      <= SEARCH_IDLE;
      seq_search_ctx        <= 3'd0;
      seq_search_run        <= 1'b0;
      seq_search_end        <= 1'b0;
      seq_period_now        <= 4'd0;
      seq_burst_next        <= 64'd0;
      seq_burst_count       <= 4'd0;
      seq_taken             <= 4'd0;
      seq_nco_wait          <= 1'b0;
      seq_nco_active        <= 1'b0;
      seq_cfo_loaded        <= 16'd0;
      seq_nco_load          <= 1'b0;
      seq_nco_load_value    <= 32'd0;
      seq_search_release    <= 1'b0;
      seq_search_release_id <= 1'b0;
      seq_search_done       <= 1'b0;
      seq_sss_answered      <= 1'b0;
    end else if (seq_srst) begin
      seq_search_state   <= SEARCH_IDLE;
      seq_search_run     <= 1'b0;
      seq_search_end     <= 1'b0;
      seq_nco_wait       <= 1'b0;
      seq_nco_active     <= 1'b0;
      seq_nco_load       <= 1'b0;
      seq_search_release <= 1'b0;
      seq_search_done    <= 1'b0;
    end else begin
      seq_search_end     <= 1'b0;
      seq_nco_load       <= 1'b0;
      seq_search_release <= 1'b0;
      seq_search_done    <= 1'b0;

      // Burst starts, one period apart from the first
      if (seq_burst_hit) begin
        seq_period_now <= seq_burst_count;
        seq_burst_next <= seq_burst_next + seq_period_step;
        if (seq_burst_count != BURSTS_MAX) begin
          seq_burst_count <= seq_burst_count + 4'd1;
        end
      end

      // Count the bursts taken, the commit period only with a candidate
      if (seq_take_now || seq_commit_take && seq_take != {CANDS{1'b0}}) begin
        seq_taken <= seq_taken + 4'd1;
      end

      // Loaded increment active from the first boundary after the load
      if (seq_nco_wait && seq_smp_boundary) begin
        seq_nco_wait   <= 1'b0;
        seq_nco_active <= 1'b1;
      end

      case (seq_search_state)
        SEARCH_IDLE: begin
          if (seq_search_go) begin
            seq_search_state <= SEARCH_FIRST;
            seq_search_ctx   <= seq_search_go_ctx;
            seq_search_run   <= 1'b1;
            seq_burst_next   <= seq_search_go_start;
            seq_burst_count  <= 4'd0;
            seq_period_now   <= 4'd0;
            seq_taken        <= 4'd0;
            seq_nco_wait     <= 1'b0;
            seq_nco_active   <= 1'b0;
            seq_sss_answered <= 1'b0;
          end
        end
        SEARCH_FIRST: begin
          if (seq_period_done_q && seq_burst_count != 4'd0) begin
            if (seq_tab_valid == 4'd0) begin
              seq_search_state <= SEARCH_END;
              seq_search_run   <= 1'b0;
              seq_search_end   <= 1'b1;
            end else begin
              seq_search_state <= SEARCH_RUN;
              seq_cfo_loaded <= pss_cand_cfo[16*pss_best+:16];
              seq_nco_wait <= 1'b1;
              seq_nco_load <= 1'b1;
              seq_nco_load_value <= {
                {5{pss_cand_cfo[16*pss_best+15]}},
                pss_cand_cfo[16*pss_best+:16],
                {SNP_NCO_CFO_SHIFT{1'b0}}
              };
            end
          end
        end
        SEARCH_RUN: begin
          if (seq_burst_over && seq_final) begin
            seq_search_state <= SEARCH_END;
            seq_search_run   <= 1'b0;
            seq_search_end   <= 1'b1;
          end
        end
        SEARCH_END: begin
          if (seq_sss_any_done) begin
            seq_sss_answered <= 1'b1;
          end
          if ((seq_sss_any_done || seq_sss_answered) && seq_outstanding == 5'd0) begin
            seq_search_state      <= SEARCH_RELEASE0;
            seq_search_release    <= 1'b1;
            seq_search_release_id <= 1'b0;
          end
        end
        SEARCH_RELEASE0: begin
          seq_search_state      <= SEARCH_RELEASE1;
          seq_search_release    <= 1'b1;
          seq_search_release_id <= 1'b1;
        end
        SEARCH_RELEASE1: begin
          seq_search_state <= SEARCH_DONE;
          seq_search_done  <= 1'b1;
        end
        default: begin
          seq_search_state <= SEARCH_IDLE;
        end
      endcase
    end
  end

  assign seq_search_burst = seq_burst_hit;
  assign seq_search_burst_num = seq_burst_count;
  assign seq_search_active = seq_search_state != SEARCH_IDLE;
  assign seq_search_status = {
    seq_search_active ? pss_best : 2'd0,
    seq_search_active ? pss_cand_valid : 4'd0,
    seq_search_active ? seq_period_now : 4'd0,
    2'd0,
    seq_search_state == SEARCH_FIRST,
    seq_search_active
  };

endmodule

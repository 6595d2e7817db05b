// Sequencer search windows and their FFT requests

module snp_seq_window (
    clk,
    rst_n,
    test_en,
    seq_srst,
    seq_search_idle,
    seq_search_bank,
    seq_count,
    seq_smp_index,
    seq_smp_sym_start,
    seq_smp_sym,
    seq_smp_sym_len,
    fe_sym_valid,
    fe_sym_index,
    fe_sym_gain,
    fe_sym_shift0,
    fe_sym_shift1,
    seq_load,
    seq_load_first,
    seq_cand_reading,
    seq_req_room,
    fft_done_valid,
    fft_done_search,
    fft_done_bank,
    fft_done_sym,
    grid_search_written,
    seq_cand_written,
    seq_outstanding,
    seq_search_req_push,
    seq_search_req_start,
    seq_search_req_late,
    seq_search_req_sym,
    seq_search_req_gain,
    seq_search_req_shift0,
    seq_search_req_shift1
);

  `include "snp_defs.vh"
  `include "snp_seq_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire seq_srst;
  input wire seq_search_idle;
  input wire seq_search_bank;
  input wire [SNP_INDEX_W-1:0] seq_count;
  input wire [SNP_INDEX_W-1:0] seq_smp_index;
  input wire seq_smp_sym_start;
  input wire [SNP_SYM_W-1:0] seq_smp_sym;
  input wire [9:0] seq_smp_sym_len;
  input wire fe_sym_valid;
  input wire [SNP_SYM_W-1:0] fe_sym_index;
  input wire [SNP_GAIN_W-1:0] fe_sym_gain;
  input wire [SNP_SHIFT_W-1:0] fe_sym_shift0;
  input wire [SNP_SHIFT_W-1:0] fe_sym_shift1;
  input wire [SNP_CANDIDATES-1:0] seq_load;
  input wire [SNP_CAND_INDEX_BUS_W-1:0] seq_load_first;
  input wire [SNP_CANDIDATES-1:0] seq_cand_reading;
  input wire seq_req_room;
  input wire fft_done_valid;
  input wire fft_done_search;
  input wire fft_done_bank;
  input wire [SNP_SEARCH_SLOT_W-1:0] fft_done_sym;
  input wire [SNP_SEARCH_WRITTEN_W-1:0] grid_search_written;
  output reg [SNP_CANDIDATES-1:0] seq_cand_written;
  output reg [SNP_SEARCH_OUTSTANDING_W-1:0] seq_outstanding;
  output wire seq_search_req_push;
  output wire [15:0] seq_search_req_start;
  output wire seq_search_req_late;
  output wire [SNP_SEARCH_SLOT_W-1:0] seq_search_req_sym;
  output wire [SNP_GAIN_W-1:0] seq_search_req_gain;
  output wire [SNP_SHIFT_W-1:0] seq_search_req_shift0;
  output wire [SNP_SHIFT_W-1:0] seq_search_req_shift1;

  localparam integer CANDS = SNP_CANDIDATES;
  localparam integer REQS = SNP_SEARCH_SLOTS;
  localparam [SNP_INDEX_W-1:0] WINDOW_LAST = SNP_FFT_N - 1;
  localparam [SNP_INDEX_W-1:0] SERVE_LIMIT = SNP_BUF_SERVE_LIMIT;
  localparam [SNP_SHIFT_W-1:0] SHIFT_NONE = {SNP_SHIFT_W{1'b1}};
  localparam [31:0] OUTSTANDING_MAX_WORD = SNP_SEARCH_QUEUE;
  localparam [SNP_SEARCH_OUTSTANDING_W-1:0] OUTSTANDING_MAX =
      OUTSTANDING_MAX_WORD[SNP_SEARCH_OUTSTANDING_W-1:0];

  reg [REQS-1:0] seq_req_wait;
  reg [REQS-1:0] seq_req_ready;
  reg [REQS-1:0] seq_req_issued;
  reg [REQS-1:0] seq_req_done;
  reg [REQS-1:0] seq_req_missed;
  reg [SNP_SHIFT_W-1:0] seq_req_shift0[0:REQS-1];
  reg [SNP_SHIFT_W-1:0] seq_req_shift1[0:REQS-1];
  reg [SNP_GAIN_W-1:0] seq_req_gain[0:REQS-1];
  wire [SNP_INDEX_W-1:0] seq_req_first[0:REQS-1];
  wire [SNP_INDEX_W-1:0] seq_req_last[0:REQS-1];

  integer match;
  integer complete;
  integer pick;
  integer written;
  integer entry;
  integer aged;

  // Record the start and length of every symbol, one gated word per symbol
  wire [SNP_INDEX_W-1:0] seq_sym_start_at[0:SNP_SYMBOLS-1];
  wire [9:0] seq_sym_len_at[0:SNP_SYMBOLS-1];

  genvar symbol;
  generate
    for (symbol = 0; symbol < SNP_SYMBOLS; symbol = symbol + 1) begin : g_symbol
      wire seq_sym_load = seq_smp_sym_start && seq_smp_sym == symbol;
      wire seq_sym_clk;
      reg [SNP_INDEX_W-1:0] seq_sym_start_word;
      reg [9:0] seq_sym_len_word;

      snp_clk_gate u_gate_symbol (
          .clk    (clk),
          .en     (seq_sym_load),
          .test_en(test_en),
          .gclk   (seq_sym_clk)
      );

      always @(posedge seq_sym_clk or negedge rst_n) begin
        if (!rst_n) begin
          seq_sym_start_word <= {SNP_INDEX_W{1'b0}};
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
  reg [SNP_SYM_W-1:0] seq_rec_index_s0;
  reg [SNP_SHIFT_W-1:0] seq_rec_shift0_s0;
  reg [SNP_SHIFT_W-1:0] seq_rec_shift1_s0;
  reg [SNP_GAIN_W-1:0] seq_rec_gain_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_rec_valid_s0  <= 1'b0;
      seq_rec_index_s0  <= {SNP_SYM_W{1'b0}};
      seq_rec_shift0_s0 <= {SNP_SHIFT_W{1'b0}};
      seq_rec_shift1_s0 <= {SNP_SHIFT_W{1'b0}};
      seq_rec_gain_s0   <= {SNP_GAIN_W{1'b0}};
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

  wire [SNP_INDEX_W-1:0] seq_rec_first = seq_sym_start_at[seq_rec_index_s0];
  wire [SNP_INDEX_W-1:0] seq_rec_last = seq_rec_first +
      {{(SNP_INDEX_W - 10) {1'b0}}, seq_sym_len_at[seq_rec_index_s0]} - 1'b1;

  reg seq_rec_seen;
  reg seq_rec_valid_s1;
  reg [SNP_INDEX_W-1:0] seq_rec_first_s1;
  reg [SNP_INDEX_W-1:0] seq_rec_last_s1;
  reg [SNP_SHIFT_W-1:0] seq_rec_shift0_s1;
  reg [SNP_SHIFT_W-1:0] seq_rec_shift1_s1;
  reg [SNP_GAIN_W-1:0] seq_rec_gain_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_rec_seen      <= 1'b0;
      seq_rec_valid_s1  <= 1'b0;
      seq_rec_first_s1  <= {SNP_INDEX_W{1'b0}};
      seq_rec_last_s1   <= {SNP_INDEX_W{1'b0}};
      seq_rec_shift0_s1 <= {SNP_SHIFT_W{1'b0}};
      seq_rec_shift1_s1 <= {SNP_SHIFT_W{1'b0}};
      seq_rec_gain_s1   <= {SNP_GAIN_W{1'b0}};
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

  // Windows of a load, one gated word pair per window
  reg [SNP_INDEX_W-1:0] seq_new_first[0:REQS-1];
  reg [SNP_INDEX_W-1:0] seq_new_last [0:REQS-1];

  genvar word;
  generate
    for (word = 0; word < REQS; word = word + 1) begin : g_window
      wire seq_win_load = !seq_srst && !seq_search_idle && seq_load[word/SNP_SSB_SYMBOLS];
      wire seq_win_clk;
      reg [SNP_INDEX_W-1:0] seq_first_word;
      reg [SNP_INDEX_W-1:0] seq_last_word;

      snp_clk_gate u_gate_window (
          .clk    (clk),
          .en     (seq_win_load),
          .test_en(test_en),
          .gclk   (seq_win_clk)
      );

      always @(posedge seq_win_clk) begin
        seq_first_word <= seq_new_first[word];
        seq_last_word  <= seq_new_last[word];
      end

      assign seq_req_first[word] = seq_first_word;
      assign seq_req_last[word]  = seq_last_word;
    end
  endgenerate

  // Windows of a load, against the last record. Make a window that starts
  // before that record ready and late at once, because part of it lies in an
  // earlier record that is no longer held (a held take loaded after its
  // windows have begun).
  reg [SNP_INDEX_W-1:0] seq_new_lead[0:REQS-1];
  reg [REQS-1:0] seq_new_reach;
  reg [REQS-1:0] seq_new_overlap;
  reg [REQS-1:0] seq_new_complete;
  reg [REQS-1:0] seq_new_passed;

  // Test both the reach and the start of a window on the lead of its last
  // sample over the record, so that one subtract serves both
  always @(*) begin
    for (match = 0; match < REQS; match = match + 1) begin
      seq_new_first[match] = seq_load_first[SNP_INDEX_W*(match/SNP_SSB_SYMBOLS)+:SNP_INDEX_W] +
          SNP_SSB_SPACING * (match % SNP_SSB_SYMBOLS);
      seq_new_last[match] = seq_new_first[match] + WINDOW_LAST;
      seq_new_lead[match] = seq_new_last[match] - seq_rec_first_s1;
      seq_new_reach[match] = $signed(seq_new_lead[match]) >= 0;
      seq_new_overlap[match] = seq_rec_seen &&
          $signed(seq_rec_last_s1 - seq_new_first[match]) >= 0 && seq_new_reach[match];
      seq_new_complete[match] = seq_new_overlap[match] &&
          $signed(seq_rec_last_s1 - seq_new_last[match]) >= 0;
      seq_new_passed[match] = seq_rec_seen && $signed(seq_new_lead[match]) < $signed(WINDOW_LAST);
    end
  end

  // Records against the waiting windows. Make a window that a record starts
  // after ready and late, because the records have skipped it.
  reg [REQS-1:0] seq_rec_reach;
  reg [REQS-1:0] seq_rec_overlap;
  reg [REQS-1:0] seq_rec_complete;
  reg [REQS-1:0] seq_rec_skipped;

  always @(*) begin
    for (complete = 0; complete < REQS; complete = complete + 1) begin
      seq_rec_reach[complete] = $signed(seq_req_last[complete] - seq_rec_first_s1) >= 0;
      seq_rec_overlap[complete] = seq_rec_valid_s1 && seq_req_wait[complete] &&
          $signed(seq_rec_last_s1 - seq_req_first[complete]) >= 0 && seq_rec_reach[complete];
      seq_rec_complete[complete] = seq_rec_overlap[complete] &&
          $signed(seq_rec_last_s1 - seq_req_last[complete]) >= 0;
      seq_rec_skipped[complete] = seq_rec_valid_s1 && seq_req_wait[complete] &&
          !seq_rec_reach[complete];
    end
  end

  // Pick the lowest ready window of a candidate that snp_sss is not reading,
  // so that a new burst never overwrites the slots of the last. The FFT
  // search queue never fills, so a search request never blocks a data one.
  reg [SNP_SEARCH_SLOT_W-1:0] seq_pick;
  reg seq_pick_valid;

  always @(*) begin
    seq_pick = {SNP_SEARCH_SLOT_W{1'b0}};
    seq_pick_valid = 1'b0;
    for (pick = REQS - 1; pick >= 0; pick = pick - 1) begin
      if (seq_req_ready[pick] && !seq_cand_reading[pick/SNP_SSB_SYMBOLS]) begin
        seq_pick = pick[SNP_SEARCH_SLOT_W-1:0];
        seq_pick_valid = 1'b1;
      end
    end
  end

  wire seq_issue = seq_pick_valid && seq_req_room && seq_outstanding < OUTSTANDING_MAX && !seq_srst;

  // Mark every window older than the input buffer serves, against seq_count,
  // the counter that snp_fft ages its requests against. The compare is made
  // in full width, because a window can wait for snp_sss far longer than 2^16
  // samples, and per window, so that the request select stays short.
  wire [SNP_INDEX_W-1:0] seq_old_line = seq_count - SERVE_LIMIT;
  reg  [       REQS-1:0] seq_req_old;

  always @(*) begin
    for (aged = 0; aged < REQS; aged = aged + 1) begin
      seq_req_old[aged] = $signed(seq_req_first[aged] - seq_old_line) < 0;
    end
  end

  assign seq_search_req_push = seq_issue;
  assign seq_search_req_start = seq_req_first[seq_pick][15:0];
  assign seq_search_req_late = seq_req_old[seq_pick] || seq_req_missed[seq_pick];
  assign seq_search_req_sym = seq_pick;
  assign seq_search_req_gain = seq_req_gain[seq_pick];
  assign seq_search_req_shift0 = seq_req_shift0[seq_pick];
  assign seq_search_req_shift1 = seq_req_shift1[seq_pick];

  // Completions from the FFT and the grid
  reg [REQS-1:0] seq_done_hit;
  wire [SNP_SEARCH_SLOTS-1:0] seq_bank_written = seq_search_bank ?
      grid_search_written[SNP_SEARCH_SLOTS+:SNP_SEARCH_SLOTS] :
      grid_search_written[0+:SNP_SEARCH_SLOTS];

  always @(*) begin
    for (written = 0; written < REQS; written = written + 1) begin
      seq_done_hit[written] = fft_done_valid && fft_done_search && seq_req_issued[written] &&
          !seq_req_done[written] && fft_done_bank == seq_search_bank &&
          fft_done_sym == written[SNP_SEARCH_SLOT_W-1:0];
    end
    for (written = 0; written < CANDS; written = written + 1) begin
      seq_cand_written[written] = seq_req_done[SNP_SSB_SYMBOLS*written+:SNP_SSB_SYMBOLS] ==
          {SNP_SSB_SYMBOLS{1'b1}} &&
          seq_bank_written[SNP_SSB_SYMBOLS*written+:SNP_SSB_SYMBOLS] == {SNP_SSB_SYMBOLS{1'b1}};
    end
  end

  // Per-window state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_req_wait   <= {REQS{1'b0}};
      seq_req_ready  <= {REQS{1'b0}};
      seq_req_issued <= {REQS{1'b0}};
      seq_req_done   <= {REQS{1'b0}};
      seq_req_missed <= {REQS{1'b0}};
      for (entry = 0; entry < REQS; entry = entry + 1) begin
        seq_req_shift0[entry] <= {SNP_SHIFT_W{1'b0}};
        seq_req_shift1[entry] <= {SNP_SHIFT_W{1'b0}};
        seq_req_gain[entry]   <= {SNP_GAIN_W{1'b0}};
      end
    end else if (seq_srst || seq_search_idle) begin
      seq_req_wait   <= {REQS{1'b0}};
      seq_req_ready  <= {REQS{1'b0}};
      seq_req_issued <= {REQS{1'b0}};
      seq_req_done   <= {REQS{1'b0}};
      seq_req_missed <= {REQS{1'b0}};
    end else begin
      for (entry = 0; entry < REQS; entry = entry + 1) begin
        if (seq_load[entry/SNP_SSB_SYMBOLS]) begin
          seq_req_wait[entry]   <= !seq_new_complete[entry] && !seq_new_passed[entry];
          seq_req_ready[entry]  <= seq_new_complete[entry] || seq_new_passed[entry];
          seq_req_issued[entry] <= 1'b0;
          seq_req_done[entry]   <= 1'b0;
          seq_req_missed[entry] <= seq_new_passed[entry];
          seq_req_shift0[entry] <= seq_new_overlap[entry] ? seq_rec_shift0_s1 : SHIFT_NONE;
          seq_req_shift1[entry] <= seq_new_overlap[entry] ? seq_rec_shift1_s1 : SHIFT_NONE;
          seq_req_gain[entry]   <= seq_new_overlap[entry] ? seq_rec_gain_s1 : {SNP_GAIN_W{1'b0}};
        end else begin
          if (seq_rec_overlap[entry]) begin
            if (seq_rec_shift0_s1 < seq_req_shift0[entry]) begin
              seq_req_shift0[entry] <= seq_rec_shift0_s1;
            end
            if (seq_rec_shift1_s1 < seq_req_shift1[entry]) begin
              seq_req_shift1[entry] <= seq_rec_shift1_s1;
            end
            seq_req_gain[entry] <= seq_rec_gain_s1;
          end
          if (seq_rec_complete[entry] || seq_rec_skipped[entry]) begin
            seq_req_wait[entry]  <= 1'b0;
            seq_req_ready[entry] <= 1'b1;
          end
          if (seq_rec_skipped[entry]) begin
            seq_req_missed[entry] <= 1'b1;
          end
          if (seq_issue && seq_pick == entry[SNP_SEARCH_SLOT_W-1:0]) begin
            seq_req_ready[entry]  <= 1'b0;
            seq_req_issued[entry] <= 1'b1;
          end
          if (seq_done_hit[entry]) begin
            seq_req_done[entry] <= 1'b1;
          end
        end
      end
    end
  end

  // Search requests inside snp_fft
  wire seq_done_any = seq_done_hit != {REQS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_outstanding <= {SNP_SEARCH_OUTSTANDING_W{1'b0}};
    end else if (seq_srst || seq_search_idle) begin
      seq_outstanding <= {SNP_SEARCH_OUTSTANDING_W{1'b0}};
    end else begin
      seq_outstanding <= seq_outstanding + {{(SNP_SEARCH_OUTSTANDING_W - 1) {1'b0}}, seq_issue} -
          {{(SNP_SEARCH_OUTSTANDING_W - 1) {1'b0}}, seq_done_any};
    end
  end

endmodule

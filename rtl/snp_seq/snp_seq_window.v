// Sequencer search windows and their FFT requests

module snp_seq_window (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         seq_srst,
    input  wire         seq_srch_idle,
    input  wire [  5:0] cfg_window_adv,
    input  wire [ 83:0] pss_cand_timing,
    input  wire [  3:0] pss_cand_fresh,
    input  wire [  3:0] seq_load,
    input  wire [  3:0] seq_load_next,
    input  wire [127:0] seq_next_first,
    input  wire [ 31:0] seq_take_base,
    input  wire         seq_rec_seen,
    input  wire         seq_rec_valid_s1,
    input  wire [ 31:0] seq_rec_first_s1,
    input  wire [ 31:0] seq_rec_last_s1,
    input  wire [  3:0] seq_rec_shift0_s1,
    input  wire [  3:0] seq_rec_shift1_s1,
    input  wire [  4:0] seq_rec_gain_s1,
    input  wire [  3:0] seq_cand_reading,
    input  wire [ 23:0] seq_cand_adv,
    input  wire         seq_req_room,
    input  wire         fft_done_valid,
    input  wire         fft_done_bank,
    input  wire [  3:0] fft_done_sym,
    input  wire [ 27:0] grid_written,
    output wire [127:0] seq_tab_first,
    output reg  [ 15:0] seq_new_overlap,
    output wire         seq_issue,
    output wire [  1:0] seq_pick_cand,
    output reg  [  3:0] seq_cand_written,
    output reg  [  4:0] seq_outstanding,
    output wire         seq_search_req_push,
    output wire [ 15:0] seq_search_req_start,
    output wire         seq_search_req_bank,
    output wire [  3:0] seq_search_req_sym,
    output wire [  4:0] seq_search_req_gain,
    output wire [  3:0] seq_search_req_shift0,
    output wire [  3:0] seq_search_req_shift1,
    output wire [  5:0] seq_search_req_adv
);

  `include "snp_defs.vh"

  localparam integer CANDS = SNP_CANDIDATES;
  localparam integer REQS = SNP_CANDIDATES * SNP_SSB_SYMBOLS;
  localparam [31:0] SSB_SPACING = 32'd548;
  localparam [31:0] WINDOW_LAST = SNP_FFT_N - 1;
  localparam [3:0] SHIFT_NONE = 4'd15;

  reg [REQS-1:0] seq_req_wait;
  reg [REQS-1:0] seq_req_ready;
  reg [REQS-1:0] seq_req_issued;
  reg [REQS-1:0] seq_req_done;
  reg [3:0] seq_req_shift0[0:REQS-1];
  reg [3:0] seq_req_shift1[0:REQS-1];
  reg [4:0] seq_req_gain[0:REQS-1];
  wire [31:0] seq_req_first[0:REQS-1];
  wire [31:0] seq_req_last[0:REQS-1];
  wire [31:0] seq_tab_off[0:REQS-1];

  integer match;
  integer complete;
  integer pick;
  integer written;
  integer entry;

  // Grid symbol slot of a request
  function [3:0] req_slot;
    input [2:0] request;
    begin
      req_slot = (request[2] ? 4'd8 : 4'd2) + {2'd0, request[1:0]};
    end
  endfunction

  // Window offsets from the burst start, loaded when a candidate's published
  // timing or the advance changes, one word per window
  reg [5:0] seq_adv_q;
  wire seq_adv_change = seq_adv_q != cfg_window_adv;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_adv_q <= 6'd0;
    end else begin
      seq_adv_q <= cfg_window_adv;
    end
  end

  // Windows of a load, one gated word pair per window
  reg [31:0] seq_new_first[0:REQS-1];
  reg [31:0] seq_new_last [0:REQS-1];

  genvar word;
  generate
    for (word = 0; word < REQS; word = word + 1) begin : g_window
      wire seq_tab_load = pss_cand_fresh[word/SNP_SSB_SYMBOLS] || seq_adv_change;
      wire seq_tab_clk;
      reg [31:0] seq_tab_word;
      wire seq_win_load = !seq_srst && !seq_srch_idle && seq_load[word/SNP_SSB_SYMBOLS];
      wire seq_win_clk;
      reg [31:0] seq_first_word;
      reg [31:0] seq_last_word;

      snp_clk_gate u_gate_tab (
          .clk    (clk),
          .en     (seq_tab_load),
          .test_en(1'b0),
          .gclk   (seq_tab_clk)
      );

      always @(posedge seq_tab_clk) begin
        seq_tab_word <=
            {11'd0, pss_cand_timing[SNP_CAND_TIMING_W*(word/SNP_SSB_SYMBOLS)+:SNP_CAND_TIMING_W]} +
            SSB_SPACING * (word % SNP_SSB_SYMBOLS) - {26'd0, cfg_window_adv};
      end

      snp_clk_gate u_gate_window (
          .clk    (clk),
          .en     (seq_win_load),
          .test_en(1'b0),
          .gclk   (seq_win_clk)
      );

      always @(posedge seq_win_clk) begin
        seq_first_word <= seq_new_first[word];
        seq_last_word  <= seq_new_last[word];
      end

      assign seq_tab_off[word]   = seq_tab_word;
      assign seq_req_first[word] = seq_first_word;
      assign seq_req_last[word]  = seq_last_word;
    end
    for (word = 0; word < CANDS; word = word + 1) begin : g_first
      assign seq_tab_first[32*word+:32] = seq_tab_off[SNP_SSB_SYMBOLS*word];
    end
  endgenerate

  // Windows of a load, against the last record
  reg [REQS-1:0] seq_new_complete;

  always @(*) begin
    for (match = 0; match < REQS; match = match + 1) begin
      if (seq_load_next[match/SNP_SSB_SYMBOLS]) begin
        seq_new_first[match] = seq_next_first[32*(match/SNP_SSB_SYMBOLS)+:32] +
            SSB_SPACING * (match % SNP_SSB_SYMBOLS);
      end else begin
        seq_new_first[match] = seq_take_base + seq_tab_off[match];
      end
      seq_new_last[match] = seq_new_first[match] + WINDOW_LAST;
      seq_new_overlap[match] = seq_rec_seen && $signed(seq_rec_last_s1 - seq_new_first[match]) >=
          0 && $signed(seq_new_last[match] - seq_rec_first_s1) >= 0;
      seq_new_complete[match] = seq_new_overlap[match] &&
          $signed(seq_rec_last_s1 - seq_new_last[match]) >= 0;
    end
  end

  // Records against the waiting windows
  reg [REQS-1:0] seq_rec_overlap;
  reg [REQS-1:0] seq_rec_complete;

  always @(*) begin
    for (complete = 0; complete < REQS; complete = complete + 1) begin
      seq_rec_overlap[complete] = seq_rec_valid_s1 && seq_req_wait[complete] &&
          $signed(seq_rec_last_s1 - seq_req_first[complete]) >= 0 &&
          $signed(seq_req_last[complete] - seq_rec_first_s1) >= 0;
      seq_rec_complete[complete] = seq_rec_overlap[complete] &&
          $signed(seq_rec_last_s1 - seq_req_last[complete]) >= 0;
    end
  end

  // Pick the lowest ready request of a candidate that snp_sss is not
  // reading, so that a new burst never overwrites the symbols of the last
  reg [3:0] seq_pick;
  reg seq_pick_valid;

  always @(*) begin
    seq_pick = 4'd0;
    seq_pick_valid = 1'b0;
    for (pick = REQS - 1; pick >= 0; pick = pick - 1) begin
      if (seq_req_ready[pick] && !seq_cand_reading[pick/SNP_SSB_SYMBOLS]) begin
        seq_pick = pick[3:0];
        seq_pick_valid = 1'b1;
      end
    end
  end

  assign seq_issue = seq_pick_valid && seq_req_room && !seq_srst;
  assign seq_pick_cand = seq_pick[3:2];

  assign seq_search_req_push   = seq_issue;
  assign seq_search_req_start  = seq_req_first[seq_pick][15:0];
  assign seq_search_req_bank   = seq_pick_cand[1];
  assign seq_search_req_sym    = (seq_pick_cand[0] ? 4'd8 : 4'd2) + {2'd0, seq_pick[1:0]};
  assign seq_search_req_gain   = seq_req_gain[seq_pick];
  assign seq_search_req_shift0 = seq_req_shift0[seq_pick];
  assign seq_search_req_shift1 = seq_req_shift1[seq_pick];
  assign seq_search_req_adv    = seq_cand_adv[6*seq_pick_cand+:6];

  // Completions from the FFT and the grid
  reg [REQS-1:0] seq_done_hit;

  always @(*) begin
    for (written = 0; written < REQS; written = written + 1) begin
      seq_done_hit[written] = fft_done_valid && seq_req_issued[written] && !seq_req_done[written] &&
          fft_done_bank == written[3] && fft_done_sym == req_slot(written[2:0]);
    end
    for (written = 0; written < CANDS; written = written + 1) begin
      seq_cand_written[written] = seq_req_done[4*written+:4] == 4'hF &&
          grid_written[14*(written/2)+(written%2 == 1 ? 8 : 2)+:4] == 4'hF;
    end
  end

  // Per-entry state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_req_wait   <= {REQS{1'b0}};
      seq_req_ready  <= {REQS{1'b0}};
      seq_req_issued <= {REQS{1'b0}};
      seq_req_done   <= {REQS{1'b0}};
      for (entry = 0; entry < REQS; entry = entry + 1) begin
        seq_req_shift0[entry] <= 4'd0;
        seq_req_shift1[entry] <= 4'd0;
        seq_req_gain[entry]   <= 5'd0;
      end
    end else if (seq_srst || seq_srch_idle) begin
      seq_req_wait   <= {REQS{1'b0}};
      seq_req_ready  <= {REQS{1'b0}};
      seq_req_issued <= {REQS{1'b0}};
      seq_req_done   <= {REQS{1'b0}};
    end else begin
      for (entry = 0; entry < REQS; entry = entry + 1) begin
        if (seq_load[entry/SNP_SSB_SYMBOLS]) begin
          seq_req_wait[entry]   <= !seq_new_complete[entry];
          seq_req_ready[entry]  <= seq_new_complete[entry];
          seq_req_issued[entry] <= 1'b0;
          seq_req_done[entry]   <= 1'b0;
          seq_req_shift0[entry] <= seq_new_overlap[entry] ? seq_rec_shift0_s1 : SHIFT_NONE;
          seq_req_shift1[entry] <= seq_new_overlap[entry] ? seq_rec_shift1_s1 : SHIFT_NONE;
          seq_req_gain[entry]   <= seq_new_overlap[entry] ? seq_rec_gain_s1 : 5'd0;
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
          if (seq_rec_complete[entry]) begin
            seq_req_wait[entry]  <= 1'b0;
            seq_req_ready[entry] <= 1'b1;
          end
          if (seq_issue && seq_pick == entry[3:0]) begin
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

  // Requests inside snp_fft
  wire seq_done_any = seq_done_hit != {REQS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_outstanding <= 5'd0;
    end else if (seq_srst || seq_srch_idle) begin
      seq_outstanding <= 5'd0;
    end else begin
      seq_outstanding <= seq_outstanding + {4'd0, seq_issue} - {4'd0, seq_done_any};
    end
  end


endmodule

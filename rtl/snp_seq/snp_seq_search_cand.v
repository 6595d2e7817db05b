// Search candidates and their bursts

module snp_seq_search_cand (
    clk,
    rst_n,
    test_en,
    seq_srst,
    seq_search_idle,
    seq_take,
    seq_take_base,
    seq_take_nco,
    cfg_window_adv,
    pss_cand_valid,
    pss_cand_timing,
    pss_cand_root,
    pss_cand_cfo,
    pss_cand_gen,
    seq_start_fire,
    seq_start_cand,
    sss_cand_done,
    sss_cand_done_cand,
    seq_load,
    seq_load_first,
    seq_cand_work,
    seq_cand_reading,
    seq_cand_busy,
    seq_cand_gen,
    seq_cand_root,
    seq_cand_cfo,
    seq_cand_time,
    seq_cand_rot_inc,
    seq_cand_adv,
    seq_cand_kept
);

  `include "snp_defs.vh"
  `include "snp_seq_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire seq_srst;
  input wire seq_search_idle;
  input wire seq_take;
  input wire [SNP_INDEX_W-1:0] seq_take_base;
  input wire [SNP_PHASE_W-1:0] seq_take_nco;
  input wire [SNP_ADV_W-1:0] cfg_window_adv;
  input wire [SNP_CAND_VALID_BUS_W-1:0] pss_cand_valid;
  input wire [SNP_CAND_TIMING_BUS_W-1:0] pss_cand_timing;
  input wire [SNP_CAND_ROOT_BUS_W-1:0] pss_cand_root;
  input wire [SNP_CAND_CFO_BUS_W-1:0] pss_cand_cfo;
  input wire [SNP_CAND_GEN_BUS_W-1:0] pss_cand_gen;
  input wire seq_start_fire;
  input wire [SNP_CAND_W-1:0] seq_start_cand;
  input wire sss_cand_done;
  input wire [SNP_CAND_W-1:0] sss_cand_done_cand;
  output reg [SNP_CANDIDATES-1:0] seq_load;
  output wire [SNP_CAND_INDEX_BUS_W-1:0] seq_load_first;
  output reg [SNP_CANDIDATES-1:0] seq_cand_work;
  output reg [SNP_CANDIDATES-1:0] seq_cand_reading;
  output wire [SNP_CANDIDATES-1:0] seq_cand_busy;
  output wire [SNP_CAND_GEN_BUS_W-1:0] seq_cand_gen;
  output wire [SNP_CAND_ROOT_BUS_W-1:0] seq_cand_root;
  output wire [SNP_CAND_CFO_BUS_W-1:0] seq_cand_cfo;
  output wire [SNP_CAND_INDEX_BUS_W-1:0] seq_cand_time;
  output wire [SNP_CAND_ROT_BUS_W-1:0] seq_cand_rot_inc;
  output wire [SNP_CANDIDATES*SNP_ADV_W-1:0] seq_cand_adv;
  output wire [SNP_CANDIDATES-1:0] seq_cand_kept;

  localparam integer CANDS = SNP_CANDIDATES;
  localparam [SNP_INDEX_W-1:0] BURST_SPAN = SNP_SEARCH_BURST_SPAN;
  localparam [SNP_INDEX_W-1:0] BURST_GAP = SNP_SEARCH_BURST_GAP;

  reg [CANDS-1:0] seq_cand_next;
  reg [CANDS-1:0] seq_cand_had;
  wire [CANDS-1:0] seq_too_close;
  reg [CANDS-1:0] seq_fire;
  reg [CANDS-1:0] seq_take_cand;
  reg [CANDS-1:0] seq_load_now;
  reg [CANDS-1:0] seq_load_next;
  reg [CANDS-1:0] seq_hold;

  integer taking;
  integer candidate;

  // Keep the valid candidates of a take whose burst is not dropped
  assign seq_cand_kept = pss_cand_valid & ~seq_too_close;

  // A take loads a candidate's burst at once unless its burst before still
  // waits for snp_sss, and is then held until that burst's start leaves
  always @(*) begin
    for (taking = 0; taking < CANDS; taking = taking + 1) begin
      seq_take_cand[taking] = seq_take && seq_cand_kept[taking];
      seq_fire[taking] = seq_start_fire && seq_start_cand == taking[SNP_CAND_W-1:0];
      seq_load_now[taking] = seq_take_cand[taking] &&
          (!seq_cand_work[taking] || seq_fire[taking] && !seq_cand_next[taking]);
      seq_load_next[taking] = seq_fire[taking] && seq_cand_next[taking];
      seq_load[taking] = !seq_srst && !seq_search_idle &&
          (seq_load_now[taking] || seq_load_next[taking]);
      seq_hold[taking] = seq_take_cand[taking] && !seq_load_now[taking];
    end
  end

  // Burst and held words of each candidate, each behind its own gate
  genvar word;
  generate
    for (word = 0; word < CANDS; word = word + 1) begin : g_cand
      wire [SNP_INDEX_W-1:0] seq_table_time = seq_take_base +
          {{(SNP_INDEX_W - SNP_CAND_TIMING_W) {1'b0}},
           pss_cand_timing[SNP_CAND_TIMING_W*word+:SNP_CAND_TIMING_W]};
      wire [SNP_INDEX_W-1:0] seq_table_first = seq_table_time -
          {{(SNP_INDEX_W - SNP_ADV_W) {1'b0}}, cfg_window_adv};
      wire [SNP_CFO_W-1:0] seq_table_cfo = pss_cand_cfo[SNP_CFO_W*word+:SNP_CFO_W];
      wire [SNP_PHASE_W-1:0] seq_table_rot = {
        {(SNP_PHASE_W - SNP_CFO_W - SNP_NCO_CFO_SHIFT) {seq_table_cfo[SNP_CFO_W-1]}},
        seq_table_cfo,
        {SNP_NCO_CFO_SHIFT{1'b0}}
      } - seq_take_nco;
      wire seq_burst_load = seq_load[word];
      wire seq_next_load = !seq_srst && !seq_search_idle && seq_hold[word];
      wire seq_burst_clk;
      wire seq_next_clk;
      reg [SNP_GEN_W-1:0] seq_gen_word;
      reg [1:0] seq_root_word;
      reg [SNP_CFO_W-1:0] seq_cfo_word;
      reg [SNP_INDEX_W-1:0] seq_time_word;
      reg [SNP_PHASE_W-1:0] seq_rot_word;
      reg [SNP_ADV_W-1:0] seq_adv_word;
      reg [SNP_GEN_W-1:0] seq_next_gen_word;
      reg [1:0] seq_next_root_word;
      reg [SNP_CFO_W-1:0] seq_next_cfo_word;
      reg [SNP_INDEX_W-1:0] seq_next_time_word;
      reg [SNP_INDEX_W-1:0] seq_next_first_word;
      reg [SNP_PHASE_W-1:0] seq_next_rot_word;
      reg [SNP_ADV_W-1:0] seq_next_adv_word;

      snp_clk_gate u_gate_burst (
          .clk    (clk),
          .en     (seq_burst_load),
          .test_en(test_en),
          .gclk   (seq_burst_clk)
      );

      always @(posedge seq_burst_clk) begin
        if (seq_load_next[word]) begin
          seq_gen_word  <= seq_next_gen_word;
          seq_root_word <= seq_next_root_word;
          seq_cfo_word  <= seq_next_cfo_word;
          seq_time_word <= seq_next_time_word;
          seq_rot_word  <= seq_next_rot_word;
          seq_adv_word  <= seq_next_adv_word;
        end else begin
          seq_gen_word  <= pss_cand_gen[SNP_GEN_W*word+:SNP_GEN_W];
          seq_root_word <= pss_cand_root[2*word+:2];
          seq_cfo_word  <= seq_table_cfo;
          seq_time_word <= seq_table_time;
          seq_rot_word  <= seq_table_rot;
          seq_adv_word  <= cfg_window_adv;
        end
      end

      snp_clk_gate u_gate_next (
          .clk    (clk),
          .en     (seq_next_load),
          .test_en(test_en),
          .gclk   (seq_next_clk)
      );

      always @(posedge seq_next_clk) begin
        seq_next_gen_word   <= pss_cand_gen[SNP_GEN_W*word+:SNP_GEN_W];
        seq_next_root_word  <= pss_cand_root[2*word+:2];
        seq_next_cfo_word   <= seq_table_cfo;
        seq_next_time_word  <= seq_table_time;
        seq_next_first_word <= seq_table_first;
        seq_next_rot_word   <= seq_table_rot;
        seq_next_adv_word   <= cfg_window_adv;
      end

      // A take that would start within the gap after this candidate's last
      // burst is dropped, so that a held take never loads behind its windows
      wire [SNP_INDEX_W-1:0] seq_gap = seq_table_first - seq_time_word - BURST_SPAN;
      assign seq_too_close[word] = seq_cand_had[word] && $signed(seq_gap - BURST_GAP) < 0;

      assign seq_load_first[SNP_INDEX_W*word+:SNP_INDEX_W] = seq_load_next[word] ?
          seq_next_first_word : seq_table_first;
      assign seq_cand_gen[SNP_GEN_W*word+:SNP_GEN_W] = seq_gen_word;
      assign seq_cand_root[2*word+:2] = seq_root_word;
      assign seq_cand_cfo[SNP_CFO_W*word+:SNP_CFO_W] = seq_cfo_word;
      assign seq_cand_time[SNP_INDEX_W*word+:SNP_INDEX_W] = seq_time_word;
      assign seq_cand_rot_inc[SNP_PHASE_W*word+:SNP_PHASE_W] = seq_rot_word;
      assign seq_cand_adv[SNP_ADV_W*word+:SNP_ADV_W] = seq_adv_word;
    end
  endgenerate

  // Candidate flags: windows loaded, a take held, snp_sss reading
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_cand_work    <= {CANDS{1'b0}};
      seq_cand_next    <= {CANDS{1'b0}};
      seq_cand_reading <= {CANDS{1'b0}};
      seq_cand_had     <= {CANDS{1'b0}};
    end else if (seq_srst || seq_search_idle) begin
      seq_cand_work    <= {CANDS{1'b0}};
      seq_cand_next    <= {CANDS{1'b0}};
      seq_cand_reading <= {CANDS{1'b0}};
      seq_cand_had     <= {CANDS{1'b0}};
    end else begin
      seq_cand_had <= seq_cand_had | seq_load;
      for (candidate = 0; candidate < CANDS; candidate = candidate + 1) begin
        if (seq_fire[candidate]) begin
          seq_cand_work[candidate]    <= 1'b0;
          seq_cand_reading[candidate] <= 1'b1;
        end
        if (seq_load_next[candidate]) begin
          seq_cand_work[candidate] <= 1'b1;
          seq_cand_next[candidate] <= 1'b0;
        end else if (seq_load_now[candidate]) begin
          seq_cand_work[candidate] <= 1'b1;
        end
        if (seq_hold[candidate]) begin
          seq_cand_next[candidate] <= 1'b1;
        end
        if (sss_cand_done && sss_cand_done_cand == candidate[SNP_CAND_W-1:0]) begin
          seq_cand_reading[candidate] <= 1'b0;
        end
      end
    end
  end

  assign seq_cand_busy = seq_cand_work | seq_cand_next | seq_cand_reading;

endmodule

// Sequencer FFT requests

module snp_seq_request (
    clk,
    rst_n,
    test_en,
    seq_srst,
    seq_smp_boundary,
    seq_smp_sym_start,
    seq_smp_sym,
    seq_slot_valid,
    seq_slot_started,
    seq_slot_syms,
    seq_slot_issued,
    seq_slot_base,
    seq_slot_window,
    seq_bank_release,
    seq_bank_release_id,
    fe_sym_valid,
    fe_sym_index,
    fe_sym_gain,
    fe_sym_shift0,
    fe_sym_shift1,
    seq_search_req_push,
    seq_search_req_start,
    seq_search_req_late,
    seq_search_req_bank,
    seq_search_req_sym,
    seq_search_req_gain,
    seq_search_req_shift0,
    seq_search_req_shift1,
    seq_search_rot_inc,
    seq_req_push,
    seq_record_bank,
    seq_req_room,
    seq_req_empty,
    seq_fft_req_valid,
    fft_req_ready,
    seq_fft_req_start,
    seq_fft_req_bank,
    seq_fft_req_sym,
    seq_fft_req_gain,
    seq_fft_req_shift0,
    seq_fft_req_shift1,
    seq_fft_req_adv,
    seq_fft_req_search,
    seq_fft_req_late,
    seq_fft_req_rot_inc,
    seq_fft_req_rot_offset
);

  `include "snp_defs.vh"
  `include "snp_seq_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire seq_srst;
  input wire seq_smp_boundary;
  input wire seq_smp_sym_start;
  input wire [SNP_SYM_W-1:0] seq_smp_sym;
  input wire [SNP_BANKS-1:0] seq_slot_valid;
  input wire [SNP_BANKS-1:0] seq_slot_started;
  input wire [SNP_BANKS*SNP_SYMBOLS-1:0] seq_slot_syms;
  input wire [SNP_BANKS*SNP_SYMBOLS-1:0] seq_slot_issued;
  input wire [31:0] seq_slot_base;
  input wire [SNP_BANKS*SNP_ADV_W-1:0] seq_slot_window;
  input wire seq_bank_release;
  input wire seq_bank_release_id;
  input wire fe_sym_valid;
  input wire [SNP_SYM_W-1:0] fe_sym_index;
  input wire [SNP_GAIN_W-1:0] fe_sym_gain;
  input wire [SNP_SHIFT_W-1:0] fe_sym_shift0;
  input wire [SNP_SHIFT_W-1:0] fe_sym_shift1;
  input wire seq_search_req_push;
  input wire [15:0] seq_search_req_start;
  input wire seq_search_req_late;
  input wire seq_search_req_bank;
  input wire [SNP_SEARCH_SLOT_W-1:0] seq_search_req_sym;
  input wire [SNP_GAIN_W-1:0] seq_search_req_gain;
  input wire [SNP_SHIFT_W-1:0] seq_search_req_shift0;
  input wire [SNP_SHIFT_W-1:0] seq_search_req_shift1;
  input wire [SNP_CAND_ROT_BUS_W-1:0] seq_search_rot_inc;
  output wire seq_req_push;
  output wire seq_record_bank;
  output wire seq_req_room;
  output wire seq_req_empty;
  output wire seq_fft_req_valid;
  input wire fft_req_ready;
  output wire [15:0] seq_fft_req_start;
  output wire seq_fft_req_bank;
  output wire [SNP_SYM_W-1:0] seq_fft_req_sym;
  output wire [SNP_GAIN_W-1:0] seq_fft_req_gain;
  output wire [SNP_SHIFT_W-1:0] seq_fft_req_shift0;
  output wire [SNP_SHIFT_W-1:0] seq_fft_req_shift1;
  output wire [SNP_ADV_W-1:0] seq_fft_req_adv;
  output wire seq_fft_req_search;
  output wire seq_fft_req_late;
  output wire [SNP_PHASE_W-1:0] seq_fft_req_rot_inc;
  output wire [SNP_ROT_OFFSET_W-1:0] seq_fft_req_rot_offset;

  localparam integer SEQ_REQ_W = 2 + 16 + 1 + SNP_SYM_W + SNP_GAIN_W + 2 * SNP_SHIFT_W + SNP_ADV_W;
  localparam integer SEQ_REQ_DEPTH = 4;
  localparam [31:0] SEQ_CP_LONG_WORD = SNP_CP_LONG;
  localparam [31:0] SEQ_CP_SHORT_WORD = SNP_CP_SHORT;
  localparam [15:0] SEQ_CP_LONG = SEQ_CP_LONG_WORD[15:0];
  localparam [15:0] SEQ_CP_SHORT = SEQ_CP_SHORT_WORD[15:0];

  // Slot of the current symbols
  reg seq_cur_valid;
  reg seq_cur_bank;
  reg seq_last_sym_valid;
  reg seq_last_sym_bank;

  // Requests waiting for the FFT
  wire seq_req_full;
  wire [SEQ_REQ_W-1:0] seq_req_word;
  wire [2:0] seq_req_count;
  assign seq_record_bank = fe_sym_index == 4'd13 ? seq_last_sym_bank : seq_cur_bank;
  wire seq_record_slot = fe_sym_index == 4'd13 ? seq_last_sym_valid : seq_cur_valid;
  wire seq_record_hit = fe_sym_valid && seq_record_slot && !seq_srst &&
      seq_slot_valid[seq_record_bank] && seq_slot_started[seq_record_bank] &&
      seq_slot_syms[14*seq_record_bank+fe_sym_index] &&
      !seq_slot_issued[14*seq_record_bank+fe_sym_index];
  assign seq_req_push = seq_record_hit && !seq_req_full;
  wire seq_req_pop = seq_fft_req_valid && fft_req_ready;
  wire seq_fifo_push = seq_req_push || seq_search_req_push;
  assign seq_req_room = !seq_req_full && !seq_req_push;
  reg [15:0] seq_useful_start;
  wire [5:0] seq_record_adv = seq_slot_window[6*seq_record_bank+:6];
  wire [15:0] seq_window_start = seq_slot_base[16*seq_record_bank+:16] + seq_useful_start -
      {10'd0, seq_record_adv};

  // Start of the useful part of each symbol
  always @(*) begin
    case (fe_sym_index)
      4'd0: seq_useful_start = {2'd0, SNP_SYM_OFFSET_0} + SEQ_CP_LONG;
      4'd1: seq_useful_start = {2'd0, SNP_SYM_OFFSET_1} + SEQ_CP_SHORT;
      4'd2: seq_useful_start = {2'd0, SNP_SYM_OFFSET_2} + SEQ_CP_SHORT;
      4'd3: seq_useful_start = {2'd0, SNP_SYM_OFFSET_3} + SEQ_CP_SHORT;
      4'd4: seq_useful_start = {2'd0, SNP_SYM_OFFSET_4} + SEQ_CP_SHORT;
      4'd5: seq_useful_start = {2'd0, SNP_SYM_OFFSET_5} + SEQ_CP_SHORT;
      4'd6: seq_useful_start = {2'd0, SNP_SYM_OFFSET_6} + SEQ_CP_SHORT;
      4'd7: seq_useful_start = {2'd0, SNP_SYM_OFFSET_7} + SEQ_CP_LONG;
      4'd8: seq_useful_start = {2'd0, SNP_SYM_OFFSET_8} + SEQ_CP_SHORT;
      4'd9: seq_useful_start = {2'd0, SNP_SYM_OFFSET_9} + SEQ_CP_SHORT;
      4'd10: seq_useful_start = {2'd0, SNP_SYM_OFFSET_10} + SEQ_CP_SHORT;
      4'd11: seq_useful_start = {2'd0, SNP_SYM_OFFSET_11} + SEQ_CP_SHORT;
      4'd12: seq_useful_start = {2'd0, SNP_SYM_OFFSET_12} + SEQ_CP_SHORT;
      default: seq_useful_start = {2'd0, SNP_SYM_OFFSET_13} + SEQ_CP_SHORT;
    endcase
  end

  snp_fifo #(
      .WIDTH      (SEQ_REQ_W),
      .DEPTH      (SEQ_REQ_DEPTH),
      .COUNT_WIDTH(3)
  ) u_req_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .test_en(test_en),
      .clr(seq_srst),
      .push(seq_fifo_push),
      .push_data(seq_req_push ? {
        1'b0,
        1'b0,
        seq_window_start,
        seq_record_bank,
        fe_sym_index,
        fe_sym_gain,
        fe_sym_shift0,
        fe_sym_shift1,
        seq_record_adv
      } : {
        1'b1,
        seq_search_req_late,
        seq_search_req_start,
        seq_search_req_bank,
        seq_search_req_sym,
        seq_search_req_gain,
        seq_search_req_shift0,
        seq_search_req_shift1,
        {SNP_ADV_W{1'b0}}
      }),
      .full(seq_req_full),
      .pop(seq_req_pop),
      .pop_data(seq_req_word),
      .empty(seq_req_empty),
      .count(seq_req_count)
  );

  assign seq_fft_req_valid = !seq_req_empty;
  assign {seq_fft_req_search, seq_fft_req_late, seq_fft_req_start, seq_fft_req_bank,
          seq_fft_req_sym, seq_fft_req_gain, seq_fft_req_shift0, seq_fft_req_shift1,
          seq_fft_req_adv} = seq_req_word;

  // Derotation of a search window from its candidate's burst, which stays
  // fixed until every window of that burst is written
  wire [SNP_CAND_W-1:0] seq_req_cand = seq_fft_req_sym[SNP_SEARCH_SLOT_W-1-:SNP_CAND_W];
  wire [1:0] seq_req_symbol = seq_fft_req_sym[1:0];
  localparam [31:0] SEQ_OFFSET_1_WORD = SNP_SSB_SPACING;
  localparam [31:0] SEQ_OFFSET_2_WORD = 2 * SNP_SSB_SPACING;
  localparam [31:0] SEQ_OFFSET_3_WORD = 3 * SNP_SSB_SPACING;
  localparam [SNP_ROT_OFFSET_W-1:0] SEQ_OFFSET_1 = SEQ_OFFSET_1_WORD[SNP_ROT_OFFSET_W-1:0];
  localparam [SNP_ROT_OFFSET_W-1:0] SEQ_OFFSET_2 = SEQ_OFFSET_2_WORD[SNP_ROT_OFFSET_W-1:0];
  localparam [SNP_ROT_OFFSET_W-1:0] SEQ_OFFSET_3 = SEQ_OFFSET_3_WORD[SNP_ROT_OFFSET_W-1:0];
  reg [SNP_ROT_OFFSET_W-1:0] seq_req_offset;

  always @(*) begin
    case (seq_req_symbol)
      2'd0: seq_req_offset = {SNP_ROT_OFFSET_W{1'b0}};
      2'd1: seq_req_offset = SEQ_OFFSET_1;
      2'd2: seq_req_offset = SEQ_OFFSET_2;
      default: seq_req_offset = SEQ_OFFSET_3;
    endcase
  end

  assign seq_fft_req_rot_inc = seq_fft_req_search ?
      seq_search_rot_inc[SNP_PHASE_W*seq_req_cand+:SNP_PHASE_W] : {SNP_PHASE_W{1'b0}};
  assign seq_fft_req_rot_offset = seq_fft_req_search ? seq_req_offset : {SNP_ROT_OFFSET_W{1'b0}};

  // Follow which slot owns the symbols now being received
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_cur_valid      <= 1'b0;
      seq_cur_bank       <= 1'b0;
      seq_last_sym_valid <= 1'b0;
      seq_last_sym_bank  <= 1'b0;
    end else if (seq_srst) begin
      seq_cur_valid      <= 1'b0;
      seq_last_sym_valid <= 1'b0;
    end else begin
      if (seq_smp_boundary) begin
        seq_cur_valid <= seq_slot_valid[0] && !seq_slot_started[0] ||
            seq_slot_valid[1] && !seq_slot_started[1];
        seq_cur_bank <= !(seq_slot_valid[0] && !seq_slot_started[0]);
      end else if (seq_bank_release && seq_bank_release_id == seq_cur_bank) begin
        seq_cur_valid <= 1'b0;
      end
      if (seq_smp_sym_start && seq_smp_sym == 4'd13) begin
        seq_last_sym_valid <= seq_cur_valid;
        seq_last_sym_bank  <= seq_cur_bank;
      end else if (seq_bank_release && seq_bank_release_id == seq_last_sym_bank) begin
        seq_last_sym_valid <= 1'b0;
      end
    end
  end

endmodule

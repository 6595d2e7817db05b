// Sequencer job queue and push checks

module snp_seq_queue (
    clk,
    rst_n,
    test_en,
    seq_clear,
    csr_push_req,
    csr_push_desc,
    seq_slot_open,
    seq_slot_t,
    seq_slot_capture,
    seq_slot_pdcch_syms,
    seq_slot_pdsch,
    seq_queue_pop,
    seq_push_ack,
    seq_push_status,
    seq_late_valid,
    seq_late_bank,
    seq_late_desc,
    seq_head_valid,
    seq_head_desc,
    seq_queue_count,
    seq_push_full,
    seq_push_malformed,
    seq_push_order
);

  `include "snp_defs.vh"
  `include "snp_seq_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire seq_clear;
  input wire csr_push_req;
  input wire [SNP_DESC_W-1:0] csr_push_desc;
  input wire [SNP_BANKS-1:0] seq_slot_open;
  input wire [SNP_BANKS*SNP_COUNT_W-1:0] seq_slot_t;
  input wire [SNP_BANKS*SNP_SYMBOLS-1:0] seq_slot_capture;
  input wire [SNP_BANKS*SNP_SYMBOLS-1:0] seq_slot_pdcch_syms;
  input wire [SNP_BANKS-1:0] seq_slot_pdsch;
  input wire seq_queue_pop;
  output reg seq_push_ack;
  output reg [1:0] seq_push_status;
  output reg seq_late_valid;
  output reg seq_late_bank;
  output reg [SNP_DESC_W-1:0] seq_late_desc;
  output wire seq_head_valid;
  output reg [SNP_DESC_W-1:0] seq_head_desc;
  output reg [SNP_QUEUE_W-1:0] seq_queue_count;
  output reg seq_push_full;
  output reg seq_push_malformed;
  output reg seq_push_order;

  localparam [1:0] SEQ_PUSH_QUEUED = 2'd0;
  localparam [1:0] SEQ_PUSH_FULL = 2'd1;
  localparam [1:0] SEQ_PUSH_MALFORMED = 2'd2;
  localparam [1:0] SEQ_PUSH_ORDER = 2'd3;
  localparam [31:0] SEQ_DEPTH_WORD = SNP_QUEUE_DEPTH;
  localparam [31:0] SEQ_SYMBOLS_WORD = SNP_SYMBOLS;
  localparam [31:0] SEQ_RB_WORD = SNP_RB;
  localparam [3:0] SEQ_QUEUE_FULL = SEQ_DEPTH_WORD[3:0];
  localparam [4:0] SEQ_SYMBOLS = SEQ_SYMBOLS_WORD[4:0];
  localparam [5:0] SEQ_RB = SEQ_RB_WORD[5:0];
  localparam [3:0] SEQ_SLOTS_PER_FRAME = 4'd10;

  wire [SNP_DESC_W-1:0] seq_queue_entry[0:SNP_QUEUE_DEPTH-1];
  reg [2:0] seq_queue_head;
  reg [2:0] seq_queue_tail;

  // Order and same-T state of the last queued job
  reg seq_last_valid;
  reg [63:0] seq_last_t;
  reg [3:0] seq_group_types;
  reg [13:0] seq_group_pdcch_syms;
  reg [13:0] seq_group_pdsch_syms;

  // Descriptor checks registered from the staging registers
  reg seq_desc_bad_s1;
  reg [13:0] seq_desc_syms_s1;
  reg [13:0] seq_desc_syms;
  reg [3:0] seq_pair_group;
  reg seq_port_bad;
  reg seq_desc_bad;
  integer sym;

  // Descriptor fields
  wire [1:0] seq_type = csr_push_desc[SNP_D0_TYPE_LSB+:SNP_D0_TYPE_W];
  wire [1:0] seq_mod = csr_push_desc[SNP_D0_MOD_LSB+:SNP_D0_MOD_W];
  wire seq_layers = csr_push_desc[SNP_D0_LAYERS_BIT];
  wire [3:0] seq_start_sym = csr_push_desc[SNP_D0_START_SYM_LSB+:SNP_SYM_W];
  wire [3:0] seq_num_sym = csr_push_desc[SNP_D0_NUM_SYM_LSB+:SNP_SYM_W];
  wire [63:0] seq_t = csr_push_desc[SNP_DESC_T_LSB+:SNP_DESC_T_W];
  wire [3:0] seq_slot = csr_push_desc[SNP_DESC_D3_LSB+SNP_D3_SLOT_LSB+:SNP_D3_SLOT_W];
  wire [4:0] seq_rb_start = csr_push_desc[SNP_DESC_D3_LSB+SNP_D3_RB_START_LSB+:SNP_RB_W];
  wire [4:0] seq_rb_num = csr_push_desc[SNP_DESC_D3_LSB+SNP_D3_RB_NUM_LSB+:SNP_RB_W];
  wire seq_dmrs_type = csr_push_desc[SNP_DESC_D3_LSB+SNP_D3_DMRS_TYPE_BIT];
  wire seq_double = csr_push_desc[SNP_DESC_D3_LSB+SNP_D3_DOUBLE_BIT];
  wire [1:0] seq_cdm_nodata = csr_push_desc[SNP_DESC_D3_LSB+SNP_D3_CDM_NODATA_LSB+:SNP_D3_CDM_NODATA_W];
  wire [3:0] seq_port = csr_push_desc[SNP_DESC_D3_LSB+SNP_D3_PORT_LSB+:SNP_D3_PORT_W];
  wire [13:0] seq_dmrs_pos = csr_push_desc[SNP_DESC_D4_LSB+SNP_D4_DMRS_POS_LSB+:SNP_SYMBOLS];
  wire [13:0] seq_capture = csr_push_desc[SNP_DESC_D5_LSB+SNP_D5_CAPTURE_LSB+:SNP_SYMBOLS];
  wire seq_is_pdcch = seq_type == SNP_JOB_PDCCH;
  wire seq_is_pdsch = seq_type == SNP_JOB_PDSCH;
  wire seq_is_ssb = seq_type == SNP_JOB_SSB;
  wire seq_is_search = seq_type == SNP_JOB_SEARCH;
  wire [3:0] seq_k_ssb = csr_push_desc[SNP_DESC_D5_LSB+SNP_D5_K_SSB_LSB+:SNP_D5_K_SSB_W];
  wire [8:0] seq_ssb_first_sc = {4'd0, seq_rb_start} * 9'd12 + {5'd0, seq_k_ssb};
  wire [3:0] seq_type_onehot = 4'd1 << seq_type;
  wire [13:0] seq_pair_first = seq_dmrs_pos & seq_desc_syms;

  // Symbols of the job
  always @(*) begin
    for (sym = 0; sym < SNP_SYMBOLS; sym = sym + 1) begin
      seq_desc_syms[sym] = sym >= seq_start_sym && sym < {28'd0, seq_start_sym} + {28'd0, seq_num_sym};
    end
  end

  localparam [1:0] CDM_GROUPS_TYPE1 = 2'd2;
  localparam [31:0] SSB_SYMBOLS_WORD = SNP_SSB_SYMBOLS;
  localparam [3:0] SSB_SYMBOLS = SSB_SYMBOLS_WORD[3:0];
  localparam [8:0] SSB_FIRST_SC_MAX = 9'd60;

  // CDM group of the first port, ports checked against the configuration type
  always @(*) begin
    if (!seq_dmrs_type) begin
      seq_pair_group = {3'd0, seq_port[1]};
      seq_port_bad   = seq_double ? seq_port > 4'd7 : seq_port > 4'd3;
    end else begin
      case (seq_port[3:1])
        3'd1, 3'd4: seq_pair_group = 4'd1;
        3'd2, 3'd5: seq_pair_group = 4'd2;
        default: seq_pair_group = 4'd0;
      endcase
      seq_port_bad = seq_double ? seq_port > 4'd11 : seq_port > 4'd5;
    end
  end

  // Field checks that need only the descriptor
  always @(*) begin
    seq_desc_bad = 1'b0;
    if ({1'b0, seq_start_sym} + {1'b0, seq_num_sym} > SEQ_SYMBOLS) seq_desc_bad = 1'b1;
    if (seq_num_sym == 4'd0) seq_desc_bad = 1'b1;
    if (seq_rb_num == 5'd0) seq_desc_bad = 1'b1;
    if ({1'b0, seq_rb_start} + {1'b0, seq_rb_num} > SEQ_RB) seq_desc_bad = 1'b1;
    if (seq_slot >= SEQ_SLOTS_PER_FRAME) seq_desc_bad = 1'b1;
    if (seq_is_ssb && (seq_num_sym != SSB_SYMBOLS || seq_layers)) seq_desc_bad = 1'b1;
    if (seq_is_ssb && seq_ssb_first_sc > SSB_FIRST_SC_MAX) seq_desc_bad = 1'b1;
    if (seq_is_pdcch && (seq_mod != SNP_MOD_QPSK || seq_layers)) seq_desc_bad = 1'b1;
    if (seq_is_pdsch) begin
      if (seq_layers && seq_port[0]) seq_desc_bad = 1'b1;
      if (seq_port_bad) seq_desc_bad = 1'b1;
      if ({2'd0, seq_cdm_nodata} < seq_pair_group + 4'd1) seq_desc_bad = 1'b1;
      if (!seq_dmrs_type && seq_cdm_nodata > CDM_GROUPS_TYPE1) seq_desc_bad = 1'b1;
      if ((seq_dmrs_pos & seq_desc_syms) == 14'd0) seq_desc_bad = 1'b1;
      if (seq_double && (seq_dmrs_pos & (seq_desc_syms ^ {1'b0, seq_desc_syms[13:1]})) != 14'd0) begin
        seq_desc_bad = 1'b1;
      end
      if (seq_double && (seq_pair_first & {1'b0, seq_pair_first[13:1]}) != 14'd0)
        seq_desc_bad = 1'b1;
    end
    if (!seq_is_pdcch && seq_capture != 14'd0) seq_desc_bad = 1'b1;

    // A search uses only its type, interrupt flag, tag and T
    if (seq_is_search) seq_desc_bad = 1'b0;
  end

  // The staging registers are stable for at least a cycle before a push, so
  // these checks are registered to keep them off the push path.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_desc_bad_s1  <= 1'b1;
      seq_desc_syms_s1 <= 14'd0;
    end else begin
      seq_desc_bad_s1  <= seq_desc_bad;
      seq_desc_syms_s1 <= seq_desc_syms;
    end
  end

  // Checks that meet the queue and the open captures
  wire seq_same_t = seq_last_valid && seq_t == seq_last_t;
  wire       seq_group_clash = seq_same_t &&
      ((seq_group_types & seq_type_onehot) != 4'd0 ||
       seq_is_search || seq_group_types[SNP_JOB_SEARCH] ||
       (seq_is_pdcch && (seq_group_pdsch_syms & seq_desc_syms_s1) != 14'd0) ||
       (seq_is_pdsch && (seq_group_pdcch_syms & seq_desc_syms_s1) != 14'd0));
  wire seq_order_bad = seq_last_valid && $signed(seq_t) < $signed(seq_last_t);
  wire [1:0] seq_join_hit;
  genvar bank;
  generate
    for (bank = 0; bank < SNP_BANKS; bank = bank + 1) begin : g_join
      assign seq_join_hit[bank] = seq_slot_open[bank] && seq_t == seq_slot_t[64*bank+:64] &&
          (seq_desc_syms_s1 & ~seq_slot_capture[14*bank+:14]) == 14'd0;
    end
  endgenerate
  wire seq_join = seq_is_pdsch && seq_join_hit != 2'd0;
  wire seq_join_bank = !seq_join_hit[0];
  wire        seq_join_clash = seq_slot_pdsch[seq_join_bank] ||
      (seq_slot_pdcch_syms[14*seq_join_bank+:14] & seq_desc_syms_s1) != 14'd0;
  wire seq_full = seq_queue_count == SEQ_QUEUE_FULL;
  wire seq_enqueue;
  reg [1:0] seq_outcome;

  // Pick the outcome in the order of the checks
  always @(*) begin
    if (seq_join) begin
      seq_outcome = seq_desc_bad_s1 || seq_join_clash ? SEQ_PUSH_MALFORMED : SEQ_PUSH_QUEUED;
    end else if (seq_full) begin
      seq_outcome = SEQ_PUSH_FULL;
    end else if (seq_desc_bad_s1 || seq_group_clash) begin
      seq_outcome = SEQ_PUSH_MALFORMED;
    end else if (seq_order_bad) begin
      seq_outcome = SEQ_PUSH_ORDER;
    end else begin
      seq_outcome = SEQ_PUSH_QUEUED;
    end
  end

  assign seq_enqueue = csr_push_req && !seq_clear && !seq_join && seq_outcome == SEQ_PUSH_QUEUED;

  // Answer the push
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_push_ack       <= 1'b0;
      seq_push_status    <= SEQ_PUSH_QUEUED;
      seq_push_full      <= 1'b0;
      seq_push_malformed <= 1'b0;
      seq_push_order     <= 1'b0;
      seq_late_valid     <= 1'b0;
      seq_late_bank      <= 1'b0;
    end else begin
      seq_push_ack <= csr_push_req;
      seq_push_status <= seq_outcome;
      seq_push_full <= csr_push_req && seq_outcome == SEQ_PUSH_FULL;
      seq_push_malformed <= csr_push_req && seq_outcome == SEQ_PUSH_MALFORMED;
      seq_push_order <= csr_push_req && seq_outcome == SEQ_PUSH_ORDER;
      seq_late_valid <= csr_push_req && !seq_clear && seq_join && seq_outcome == SEQ_PUSH_QUEUED;
      if (csr_push_req && seq_join) begin
        seq_late_bank <= seq_join_bank;
      end
    end
  end

  // Keep the descriptor of a late join
  wire seq_late_load = csr_push_req && seq_join;
  wire seq_late_clk;

  snp_clk_gate u_gate_late (
      .clk    (clk),
      .en     (seq_late_load),
      .test_en(test_en),
      .gclk   (seq_late_clk)
  );

  always @(posedge seq_late_clk) begin
    if (seq_late_load) begin
      seq_late_desc <= csr_push_desc;
    end
  end

  // Keep the order reference and the same-T group
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_last_valid       <= 1'b0;
      seq_group_types      <= 4'd0;
      seq_group_pdcch_syms <= 14'd0;
      seq_group_pdsch_syms <= 14'd0;
    end else if (seq_clear) begin
      seq_last_valid       <= 1'b0;
      seq_group_types      <= 4'd0;
      seq_group_pdcch_syms <= 14'd0;
      seq_group_pdsch_syms <= 14'd0;
    end else if (seq_enqueue) begin
      seq_last_valid <= 1'b1;
      if (seq_same_t) begin
        seq_group_types      <= seq_group_types | seq_type_onehot;
        seq_group_pdcch_syms <= seq_group_pdcch_syms | (seq_is_pdcch ? seq_desc_syms_s1 : 14'd0);
        seq_group_pdsch_syms <= seq_group_pdsch_syms | (seq_is_pdsch ? seq_desc_syms_s1 : 14'd0);
      end else begin
        seq_group_types      <= seq_type_onehot;
        seq_group_pdcch_syms <= seq_is_pdcch ? seq_desc_syms_s1 : 14'd0;
        seq_group_pdsch_syms <= seq_is_pdsch ? seq_desc_syms_s1 : 14'd0;
      end
    end
  end

  // Keep T of the last queued job, read only while seq_last_valid is set
  wire seq_last_clk;

  wire seq_last_load = seq_enqueue;

  snp_clk_gate u_gate_last (
      .clk    (clk),
      .en     (seq_last_load),
      .test_en(test_en),
      .gclk   (seq_last_clk)
  );

  always @(posedge seq_last_clk) begin
    if (seq_last_load) begin
      seq_last_t <= seq_t;
    end
  end

  // Move the queue pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_queue_head  <= 3'd0;
      seq_queue_tail  <= 3'd0;
      seq_queue_count <= 4'd0;
    end else if (seq_clear) begin
      seq_queue_head  <= 3'd0;
      seq_queue_tail  <= 3'd0;
      seq_queue_count <= 4'd0;
    end else begin
      if (seq_enqueue) begin
        seq_queue_tail <= seq_queue_tail + 3'd1;
      end
      if (seq_queue_pop) begin
        seq_queue_head <= seq_queue_head + 3'd1;
      end
      if (seq_enqueue && !seq_queue_pop) begin
        seq_queue_count <= seq_queue_count + 4'd1;
      end else if (seq_queue_pop && !seq_enqueue) begin
        seq_queue_count <= seq_queue_count - 4'd1;
      end
    end
  end

  // Store the descriptor, each entry behind its own gate. Every gated process
  // keeps its load condition, because the proofs replace the gate with a wire.
  wire [SNP_QUEUE_DEPTH-1:0] seq_queue_gate_en;
  genvar entry;
  generate
    for (entry = 0; entry < SNP_QUEUE_DEPTH; entry = entry + 1) begin : g_entry
      localparam [2:0] ENTRY = entry;
      wire seq_entry_clk;

      assign seq_queue_gate_en[entry] = seq_enqueue && seq_queue_tail == ENTRY;

      snp_clk_gate u_gate_entry (
          .clk    (clk),
          .en     (seq_queue_gate_en[entry]),
          .test_en(test_en),
          .gclk   (seq_entry_clk)
      );

      reg [SNP_DESC_W-1:0] seq_entry_q;

      always @(posedge seq_entry_clk) begin
        if (seq_queue_gate_en[entry]) begin
          seq_entry_q <= csr_push_desc;
        end
      end

      assign seq_queue_entry[entry] = seq_entry_q;
    end
  endgenerate

  assign seq_head_valid = seq_queue_count != 4'd0;

  // Keep the head descriptor in flops, so that the dispatch compares start
  // from a register instead of the entry multiplexer. A push into a queue
  // that the same cycle leaves empty goes straight to the head.
  wire [2:0] seq_head_after = seq_queue_head + 3'd1;
  wire seq_head_bypass = seq_enqueue && seq_queue_count == {3'd0, seq_queue_pop};
  wire seq_head_load = seq_head_bypass || seq_queue_pop;
  wire seq_head_clk;

  snp_clk_gate u_gate_head (
      .clk    (clk),
      .en     (seq_head_load),
      .test_en(test_en),
      .gclk   (seq_head_clk)
  );

  always @(posedge seq_head_clk) begin
    if (seq_head_bypass) begin
      seq_head_desc <= csr_push_desc;
    end else if (seq_queue_pop) begin
      seq_head_desc <= seq_queue_entry[seq_head_after];
    end
  end

endmodule

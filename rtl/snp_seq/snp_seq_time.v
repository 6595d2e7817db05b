// Sequencer sample timing

module snp_seq_time (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        trx_strobe,
    input  wire [11:0] trx_a0_i,
    input  wire [11:0] trx_a0_q,
    input  wire [11:0] trx_a1_i,
    input  wire [11:0] trx_a1_q,
    input  wire        csr_enable,
    input  wire [63:0] cfg_origin,
    input  wire [15:0] cfg_timing_d,
    input  wire [11:0] cfg_wake_lead,
    input  wire        seq_time_open,
    input  wire [ 5:0] cfg_window_adv,
    output reg         seq_smp_valid,
    output reg  [47:0] seq_smp_data,
    output reg  [63:0] seq_smp_index,
    output reg         seq_smp_sym_start,
    output reg  [ 3:0] seq_smp_sym,
    output reg  [ 9:0] seq_smp_sym_len,
    output reg         seq_smp_boundary,
    output wire        seq_smp_restart,
    output reg         seq_smp_window,
    output reg  [ 3:0] seq_window_sym,
    output reg  [63:0] seq_count,
    output reg         seq_strobe_gap,
    output reg  [63:0] seq_nominal_next,
    output reg  [63:0] seq_boundary_next,
    output reg  [63:0] seq_dispatch_time,
    output wire        seq_time_settled
);

  `include "snp_defs.vh"

  localparam [1:0] SEQ_TIME_OFF = 2'd0;
  localparam [1:0] SEQ_TIME_STEP = 2'd1;
  localparam [1:0] SEQ_TIME_RUN = 2'd2;

  localparam [31:0] SEQ_GAP_WORD = SNP_STROBE_MIN_GAP;
  localparam [31:0] SEQ_SLOT_WORD = SNP_SLOT_SAMPLES;
  localparam [31:0] SEQ_LAST_WORD = SNP_SYMBOLS - 1;
  localparam [31:0] SEQ_LONG_WORD = SNP_FFT_N + SNP_CP_LONG;
  localparam [31:0] SEQ_SHORT_WORD = SNP_FFT_N + SNP_CP_SHORT;
  localparam [3:0] SEQ_GAP_FULL = SEQ_GAP_WORD[3:0];
  localparam [63:0] SEQ_SLOT_STEP = {32'd0, SEQ_SLOT_WORD};
  localparam [3:0] SEQ_LAST_SYM = SEQ_LAST_WORD[3:0];
  localparam [12:0] SEQ_POS_MAX = {13{1'b1}};
  localparam [2:0] SEQ_SETTLE_CYCLES = 3'd4;
  localparam [9:0] SEQ_LEN_LONG = SEQ_LONG_WORD[9:0];
  localparam [9:0] SEQ_LEN_SHORT = SEQ_SHORT_WORD[9:0];

  reg [1:0] seq_time_state;
  reg [3:0] seq_strobe_age;
  reg seq_in_slot;
  reg [12:0] seq_slot_pos;
  reg [3:0] seq_sym_cur;
  reg [2:0] seq_settle;
  reg [12:0] seq_sym_next_pos;
  reg [12:0] seq_useful_pos;
  reg seq_restart_due;

  wire seq_accept = trx_strobe && seq_strobe_age >= SEQ_GAP_FULL;
  wire [63:0] seq_count_inc = seq_count + 64'd1;
  wire [63:0] seq_timing_ext = {{48{cfg_timing_d[15]}}, cfg_timing_d};
  // Compare sample times signed, because ORIGIN + D can lie below zero
  wire seq_count_gt = $signed(seq_count) > $signed(seq_boundary_next);
  wire seq_count_eq = seq_count == seq_boundary_next;
  wire seq_run = seq_time_state == SEQ_TIME_RUN;
  wire seq_boundary_hit = seq_accept && seq_run && (seq_count_gt || seq_count_eq);
  wire        seq_sym_hit = seq_accept && seq_in_slot && !seq_boundary_hit &&
      seq_sym_cur != SEQ_LAST_SYM && seq_slot_pos == seq_sym_next_pos;
  wire [3:0] seq_sym_following = seq_sym_cur + 4'd1;
  wire [9:0] seq_last_len = seq_boundary_next[9:0] - seq_count[9:0];
  wire [3:0] seq_sym_here = seq_sym_hit ? seq_sym_following : seq_sym_cur;
  wire [12:0] seq_window_pos = seq_useful_pos - {7'd0, cfg_window_adv};
  wire        seq_window_hit = seq_accept && seq_in_slot && !seq_boundary_hit &&
      seq_slot_pos == seq_window_pos;

  // Start of the symbol after the current one, within the slot
  always @(*) begin
    case (seq_sym_cur)
      4'd0: seq_sym_next_pos = SNP_SYM_OFFSET_1[12:0];
      4'd1: seq_sym_next_pos = SNP_SYM_OFFSET_2[12:0];
      4'd2: seq_sym_next_pos = SNP_SYM_OFFSET_3[12:0];
      4'd3: seq_sym_next_pos = SNP_SYM_OFFSET_4[12:0];
      4'd4: seq_sym_next_pos = SNP_SYM_OFFSET_5[12:0];
      4'd5: seq_sym_next_pos = SNP_SYM_OFFSET_6[12:0];
      4'd6: seq_sym_next_pos = SNP_SYM_OFFSET_7[12:0];
      4'd7: seq_sym_next_pos = SNP_SYM_OFFSET_8[12:0];
      4'd8: seq_sym_next_pos = SNP_SYM_OFFSET_9[12:0];
      4'd9: seq_sym_next_pos = SNP_SYM_OFFSET_10[12:0];
      4'd10: seq_sym_next_pos = SNP_SYM_OFFSET_11[12:0];
      4'd11: seq_sym_next_pos = SNP_SYM_OFFSET_12[12:0];
      default: seq_sym_next_pos = SNP_SYM_OFFSET_13[12:0];
    endcase
  end

  // Strobe-clocked groups. The counter loads on an accepted strobe only. The
  // boundary generator and symbol marks also run while the boundary settles,
  // while the generator is not running and around register writes. Gated
  // processes keep their load condition, because the proofs replace the gate
  // with a wire.
  wire seq_count_load = seq_accept;
  wire seq_time_load = seq_accept || !seq_run || seq_settle != 3'd0 || seq_time_open;
  wire seq_count_clk;
  wire seq_time_clk;

  snp_clk_gate u_gate_count (
      .clk    (clk),
      .en     (seq_count_load),
      .test_en(test_en),
      .gclk   (seq_count_clk)
  );

  snp_clk_gate u_gate_time (
      .clk    (clk),
      .en     (seq_time_load),
      .test_en(test_en),
      .gclk   (seq_time_clk)
  );

  // Start of the useful part of the symbol of this sample
  always @(*) begin
    case (seq_sym_here)
      4'd0: seq_useful_pos = SNP_SYM_OFFSET_0[12:0] + SNP_CP_LONG[12:0];
      4'd1: seq_useful_pos = SNP_SYM_OFFSET_1[12:0] + SNP_CP_SHORT[12:0];
      4'd2: seq_useful_pos = SNP_SYM_OFFSET_2[12:0] + SNP_CP_SHORT[12:0];
      4'd3: seq_useful_pos = SNP_SYM_OFFSET_3[12:0] + SNP_CP_SHORT[12:0];
      4'd4: seq_useful_pos = SNP_SYM_OFFSET_4[12:0] + SNP_CP_SHORT[12:0];
      4'd5: seq_useful_pos = SNP_SYM_OFFSET_5[12:0] + SNP_CP_SHORT[12:0];
      4'd6: seq_useful_pos = SNP_SYM_OFFSET_6[12:0] + SNP_CP_SHORT[12:0];
      4'd7: seq_useful_pos = SNP_SYM_OFFSET_7[12:0] + SNP_CP_LONG[12:0];
      4'd8: seq_useful_pos = SNP_SYM_OFFSET_8[12:0] + SNP_CP_SHORT[12:0];
      4'd9: seq_useful_pos = SNP_SYM_OFFSET_9[12:0] + SNP_CP_SHORT[12:0];
      4'd10: seq_useful_pos = SNP_SYM_OFFSET_10[12:0] + SNP_CP_SHORT[12:0];
      4'd11: seq_useful_pos = SNP_SYM_OFFSET_11[12:0] + SNP_CP_SHORT[12:0];
      4'd12: seq_useful_pos = SNP_SYM_OFFSET_12[12:0] + SNP_CP_SHORT[12:0];
      default: seq_useful_pos = SNP_SYM_OFFSET_13[12:0] + SNP_CP_SHORT[12:0];
    endcase
  end

  // Capture strobes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_strobe_age <= SEQ_GAP_FULL;
      seq_strobe_gap <= 1'b0;
      seq_smp_valid  <= 1'b0;
    end else begin
      seq_smp_valid  <= seq_accept;
      seq_strobe_gap <= trx_strobe && !seq_accept;
      if (seq_accept) begin
        seq_strobe_age <= 4'd1;
      end else if (seq_strobe_age != SEQ_GAP_FULL) begin
        seq_strobe_age <= seq_strobe_age + 4'd1;
      end
    end
  end

  // Count accepted strobes
  always @(posedge seq_count_clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_smp_index <= 64'd0;
      seq_count     <= 64'd0;
    end else if (seq_count_load) begin
      seq_smp_index <= seq_count;
      seq_count     <= seq_count_inc;
    end
  end

  always @(posedge seq_count_clk) begin
    if (seq_count_load) begin
      seq_smp_data <= {trx_a1_q, trx_a1_i, trx_a0_q, trx_a0_i};
    end
  end

  // Place boundaries, catching up one slot per cycle after enable
  always @(posedge seq_time_clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_time_state    <= SEQ_TIME_OFF;
      seq_nominal_next  <= 64'd0;
      seq_boundary_next <= 64'd0;
      seq_dispatch_time <= 64'd0;
    end else begin
      seq_dispatch_time <= seq_boundary_next - {52'd0, cfg_wake_lead};
      case (seq_time_state)
        SEQ_TIME_OFF: begin
          if (csr_enable) begin
            seq_nominal_next  <= cfg_origin;
            seq_boundary_next <= cfg_origin + seq_timing_ext;
            seq_time_state    <= SEQ_TIME_STEP;
          end
        end
        SEQ_TIME_STEP: begin
          if (!csr_enable) begin
            seq_time_state <= SEQ_TIME_OFF;
          end else if (seq_count_gt || (seq_accept && seq_count_eq)) begin
            seq_nominal_next  <= seq_nominal_next + SEQ_SLOT_STEP;
            seq_boundary_next <= seq_boundary_next + SEQ_SLOT_STEP;
          end else begin
            seq_time_state <= SEQ_TIME_RUN;
          end
        end
        default: begin
          if (!csr_enable) begin
            seq_time_state <= SEQ_TIME_OFF;
          end else if (seq_boundary_hit) begin
            seq_nominal_next <= seq_nominal_next + SEQ_SLOT_STEP;
          end else begin
            seq_boundary_next <= seq_nominal_next + seq_timing_ext;
          end
        end
      endcase
    end
  end

  // Hold dispatch decisions off while the boundary and lead settle
  always @(posedge seq_time_clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_settle <= SEQ_SETTLE_CYCLES;
    end else if (!seq_run || seq_boundary_hit) begin
      seq_settle <= SEQ_SETTLE_CYCLES;
    end else if (seq_settle != 3'd0) begin
      seq_settle <= seq_settle - 3'd1;
    end
  end

  assign seq_time_settled = seq_run && seq_settle == 3'd0;

  // Mark boundaries and symbol starts on the sample
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_smp_boundary  <= 1'b0;
      seq_smp_window    <= 1'b0;
      seq_smp_sym_start <= 1'b0;
    end else begin
      seq_smp_boundary  <= seq_boundary_hit;
      seq_smp_window    <= seq_window_hit;
      seq_smp_sym_start <= seq_boundary_hit || seq_sym_hit;
    end
  end

  // Mark the first boundary after the generator leaves the off state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_restart_due <= 1'b1;
    end else if (!seq_run) begin
      seq_restart_due <= 1'b1;
    end else if (seq_smp_boundary) begin
      seq_restart_due <= 1'b0;
    end
  end

  assign seq_smp_restart = seq_smp_boundary && seq_restart_due;

  // Remember the symbol of the last window start
  always @(posedge seq_time_clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_window_sym <= 4'd0;
    end else if (seq_window_hit) begin
      seq_window_sym <= seq_sym_here;
    end
  end

  // Follow the symbols of the slot
  always @(posedge seq_time_clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_in_slot     <= 1'b0;
      seq_slot_pos    <= 13'd0;
      seq_sym_cur     <= 4'd0;
      seq_smp_sym     <= 4'd0;
      seq_smp_sym_len <= 10'd0;
    end else begin
      if (!seq_run) begin
        seq_in_slot <= 1'b0;
      end else if (seq_boundary_hit) begin
        seq_in_slot     <= 1'b1;
        seq_slot_pos    <= 13'd1;
        seq_sym_cur     <= 4'd0;
        seq_smp_sym     <= 4'd0;
        seq_smp_sym_len <= SEQ_LEN_LONG;
      end else if (seq_accept && seq_in_slot) begin
        if (seq_slot_pos != SEQ_POS_MAX) begin
          seq_slot_pos <= seq_slot_pos + 13'd1;
        end
        if (seq_sym_hit) begin
          seq_sym_cur <= seq_sym_following;
          seq_smp_sym <= seq_sym_following;
          if (seq_sym_following == SEQ_LAST_SYM) begin
            seq_smp_sym_len <= seq_last_len;
          end else if (seq_sym_following == 4'd7) begin
            seq_smp_sym_len <= SEQ_LEN_LONG;
          end else begin
            seq_smp_sym_len <= SEQ_LEN_SHORT;
          end
        end
      end
    end
  end

endmodule

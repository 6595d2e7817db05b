// Event FIFO

module snp_csr_event (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       test_en,
    input  wire       cfg_gating,
    input  wire       seq_event_valid,
    input  wire [3:0] seq_event_code,
    input  wire [3:0] seq_event_tag,
    input  wire       csr_event_read,
    output wire       csr_event_empty,
    output wire [7:0] csr_event_word,
    output wire [3:0] csr_event_count,
    output wire       csr_event_push,
    output wire       csr_event_drop
);

  `include "snp_defs.vh"
  `include "snp_regs.vh"

  localparam [31:0] CSR_EVENT_WORD = SNP_EVENT_DEPTH;
  localparam [3:0] CSR_EVENT_ENTRIES = CSR_EVENT_WORD[3:0];
  localparam integer CSR_EVENT_W = 2 * SNP_EV_CODE_W;

  wire csr_event_full;
  wire csr_event_pop = csr_event_read && !csr_event_empty;

  // One spare entry lets a record arrive in the cycle a read frees a place,
  // so only a record meeting eight stored ones and no read is dropped.
  wire csr_event_room = csr_event_count < CSR_EVENT_ENTRIES || csr_event_pop;
  assign csr_event_push = seq_event_valid && csr_event_room;
  assign csr_event_drop = seq_event_valid && !csr_event_room;

  // Clock the FIFO on a record or a read, and in every cycle while gating is
  // off, which includes the hardware reset
  wire csr_event_load = seq_event_valid || csr_event_read || !cfg_gating;
  wire csr_event_clk;

  snp_clk_gate u_gate_fifo (
      .clk    (clk),
      .en     (csr_event_load),
      .test_en(test_en),
      .gclk   (csr_event_clk)
  );

  snp_fifo #(
      .WIDTH      (CSR_EVENT_W),
      .DEPTH      (SNP_EVENT_DEPTH + 1),
      .COUNT_WIDTH(4)
  ) u_fifo (
      .clk      (csr_event_clk),
      .rst_n    (rst_n),
      .test_en  (test_en),
      .clr      (1'b0),
      .push     (csr_event_push),
      .push_data({seq_event_code, seq_event_tag}),
      .full     (csr_event_full),
      .pop      (csr_event_pop),
      .pop_data (csr_event_word),
      .empty    (csr_event_empty),
      .count    (csr_event_count)
  );

endmodule

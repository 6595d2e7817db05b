// Register file and job queue miter

module m027 (
    input wire         clk,
    input wire         csr_gclk,
    input wire         rst_n,
    input wire         apb_psel,
    input wire         apb_penable,
    input wire         apb_pwrite,
    input wire [ 11:0] apb_paddr,
    input wire [ 31:0] apb_pwdata,
    input wire [  3:0] apb_pstrb,
    input wire [  2:0] apb_pprot,
    input wire         seq_gate_csr,
    input wire         seq_commit,
    input wire         seq_srst,
    input wire [ 63:0] seq_count,
    input wire         seq_busy,
    input wire [  2:0] seq_ctx_used,
    input wire [  1:0] seq_slots,
    input wire         seq_event_valid,
    input wire [  3:0] seq_event_code,
    input wire [  3:0] seq_event_tag,
    input wire         seq_event_irq,
    input wire [  9:0] seq_status_set,
    input wire         eq_closing,
    input wire [  4:0] fe_gain,
    input wire [  5:0] fe_agc_level,
    input wire         seq_clear,
    input wire [  1:0] seq_slot_open,
    input wire [127:0] seq_slot_t,
    input wire [ 27:0] seq_slot_capture,
    input wire [ 27:0] seq_slot_pdcch_syms,
    input wire [  1:0] seq_slot_pdsch,
    input wire         seq_queue_pop
);

  wire trigger;
  reg  started = 1'b0;

  miter u_miter (
      .in_clk                (clk),
      .in_csr_gclk           (csr_gclk),
      .in_rst_n              (rst_n),
      .in_apb_psel           (apb_psel),
      .in_apb_penable        (apb_penable),
      .in_apb_pwrite         (apb_pwrite),
      .in_apb_paddr          (apb_paddr),
      .in_apb_pwdata         (apb_pwdata),
      .in_apb_pstrb          (apb_pstrb),
      .in_apb_pprot          (apb_pprot),
      .in_seq_gate_csr       (seq_gate_csr),
      .in_seq_commit         (seq_commit),
      .in_seq_srst           (seq_srst),
      .in_seq_count          (seq_count),
      .in_seq_busy           (seq_busy),
      .in_seq_ctx_used       (seq_ctx_used),
      .in_seq_slots          (seq_slots),
      .in_seq_event_valid    (seq_event_valid),
      .in_seq_event_code     (seq_event_code),
      .in_seq_event_tag      (seq_event_tag),
      .in_seq_event_irq      (seq_event_irq),
      .in_seq_status_set     (seq_status_set),
      .in_eq_closing         (eq_closing),
      .in_fe_gain            (fe_gain),
      .in_fe_agc_level       (fe_agc_level),
      .in_seq_clear          (seq_clear),
      .in_seq_slot_open      (seq_slot_open),
      .in_seq_slot_t         (seq_slot_t),
      .in_seq_slot_capture   (seq_slot_capture),
      .in_seq_slot_pdcch_syms(seq_slot_pdcch_syms),
      .in_seq_slot_pdsch     (seq_slot_pdsch),
      .in_seq_queue_pop      (seq_queue_pop),
      .trigger               (trigger)
  );

  // Reset first, compare afterwards
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
    if (started) assert (!trigger);
  end

endmodule

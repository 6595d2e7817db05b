// Register file access phase

module snp_csr_apb (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       apb_psel,
    input  wire       apb_penable,
    input  wire       apb_pwrite,
    output wire       apb_pready,
    output wire       apb_pslverr,
    input  wire       seq_gate_csr,
    input  wire       seq_gate_core,
    input  wire       seq_push_ack,
    input  wire [1:0] seq_push_status,
    input  wire       csr_hit_push,
    input  wire       csr_mapped,
    input  wire       csr_srst_busy,
    output wire       csr_first,
    output wire       csr_push_first,
    output wire       csr_push_req,
    output wire       csr_write,
    output wire       csr_read_first
);

  localparam [1:0] CSR_PUSH_QUEUED = 2'd0;

  reg csr_started;
  reg csr_ready_q;
  reg csr_error_q;
  reg csr_push_wait;

  // Hold the access until the register file and the sequencer core are clocked
  assign csr_first = apb_psel && apb_penable && !csr_started && seq_gate_csr && seq_gate_core;
  assign csr_push_first = csr_first && apb_pwrite && csr_hit_push;
  assign csr_write = apb_pready && apb_pwrite;
  assign csr_read_first = csr_first && !apb_pwrite;

  // Ask for the push in the first access cycle so that the answer meets the wait state
  assign csr_push_req = csr_push_first && !csr_srst_busy;

  assign apb_pready = csr_ready_q || (csr_push_wait && seq_push_ack);
  assign apb_pslverr = csr_ready_q ? csr_error_q :
      csr_push_wait && seq_push_ack && seq_push_status != CSR_PUSH_QUEUED;

  // Run the access phase with one wait state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_started   <= 1'b0;
      csr_ready_q   <= 1'b0;
      csr_error_q   <= 1'b0;
      csr_push_wait <= 1'b0;
    end else begin
      if (apb_pready) begin
        csr_started   <= 1'b0;
        csr_ready_q   <= 1'b0;
        csr_error_q   <= 1'b0;
        csr_push_wait <= 1'b0;
      end else if (csr_first) begin
        csr_started <= 1'b1;
        if (csr_push_req) begin
          csr_push_wait <= 1'b1;
        end else begin
          csr_ready_q <= 1'b1;
          csr_error_q <= !csr_mapped || csr_push_first;
        end
      end
    end
  end

endmodule

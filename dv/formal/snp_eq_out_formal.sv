// Output stage formal harness

module snp_eq_out_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_srst,
    input logic        seq_job_valid,
    input logic [ 2:0] seq_job_ctx,
    input logic        out_push,
    input logic [95:0] out_push_entry,
    input logic        axis_tready
);

  logic        started = 1'b0;
  logic        out_pop;
  logic        out_idle;
  logic        out_job_done;
  logic [ 2:0] out_job_done_ctx;
  logic        out_job_done_flagged;
  logic        eq_closing;
  logic        axis_tvalid;
  logic [63:0] axis_tdata;
  logic [ 7:0] axis_tkeep;
  logic [ 3:0] axis_tid;
  logic [15:0] axis_tuser;
  logic        axis_tlast;

  // Start in reset
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Four words are enough to reach every state of the output register
  snp_eq_out #(
      .DEPTH     (4),
      .ADDR_WIDTH(2)
  ) u_out (
      .clk                 (clk),
      .rst_n               (rst_n),
      .test_en             (1'b0),
      .seq_srst            (seq_srst),
      .seq_job_valid       (seq_job_valid),
      .seq_job_ctx         (seq_job_ctx),
      .out_push            (out_push),
      .out_push_entry      (out_push_entry),
      .out_pop             (out_pop),
      .out_idle            (out_idle),
      .out_job_done        (out_job_done),
      .out_job_done_ctx    (out_job_done_ctx),
      .out_job_done_flagged(out_job_done_flagged),
      .eq_closing          (eq_closing),
      .axis_tvalid         (axis_tvalid),
      .axis_tready         (axis_tready),
      .axis_tdata          (axis_tdata),
      .axis_tkeep          (axis_tkeep),
      .axis_tid            (axis_tid),
      .axis_tuser          (axis_tuser),
      .axis_tlast          (axis_tlast)
  );

endmodule

// Port recorder for the netlist replay

module tb_gl_record (
    input logic        clk,
    input logic        rst_n,
    input logic        test_en,
    input logic        trx_strobe,
    input logic [11:0] trx_a0_i,
    input logic [11:0] trx_a0_q,
    input logic [11:0] trx_a1_i,
    input logic [11:0] trx_a1_q,
    input logic [ 4:0] trx_gain,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic [ 2:0] apb_pprot,
    input logic [31:0] apb_prdata,
    input logic        apb_pready,
    input logic        apb_pslverr,
    input logic        axis_tvalid,
    input logic        axis_tready,
    input logic [63:0] axis_tdata,
    input logic [ 7:0] axis_tkeep,
    input logic [ 3:0] axis_tid,
    input logic [15:0] axis_tuser,
    input logic        axis_tlast,
    input logic        irq
);

  int     handle = 0;
  longint limit = 0;
  longint written = 0;
  string  path;

  initial begin
    if ($value$plusargs("gl_record=%s", path)) begin
      handle = $fopen(path, "w");
      if (handle == 0) $fatal(1, "tb_gl_record: cannot open %s", path);
      void'($value$plusargs("gl_record_cycles=%d", limit));
    end
  end

  // Write inputs and outputs between the edges, where both are settled
  always @(negedge clk) begin
    if (handle != 0 && (limit == 0 || written < limit)) begin
      $fwrite(handle,
              "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h  %h %h %h %h %h %h %h %h %h %h %h\n",
              rst_n, test_en, trx_strobe, trx_a0_i, trx_a0_q, trx_a1_i, trx_a1_q, apb_psel,
              apb_penable, apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot, axis_tready,
              trx_gain, apb_prdata, apb_pready, apb_pslverr, axis_tvalid, axis_tdata, axis_tkeep,
              axis_tid, axis_tuser, axis_tlast, irq);
      written++;
    end
  end

  final begin
    if (handle != 0) $fclose(handle);
  end

endmodule

bind snp_top tb_gl_record u_tb_gl_record (
    .clk        (clk),
    .rst_n      (rst_n),
    .test_en    (test_en),
    .trx_strobe (trx_strobe),
    .trx_a0_i   (trx_a0_i),
    .trx_a0_q   (trx_a0_q),
    .trx_a1_i   (trx_a1_i),
    .trx_a1_q   (trx_a1_q),
    .trx_gain   (trx_gain),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite (apb_pwrite),
    .apb_paddr  (apb_paddr),
    .apb_pwdata (apb_pwdata),
    .apb_pstrb  (apb_pstrb),
    .apb_pprot  (apb_pprot),
    .apb_prdata (apb_prdata),
    .apb_pready (apb_pready),
    .apb_pslverr(apb_pslverr),
    .axis_tvalid(axis_tvalid),
    .axis_tready(axis_tready),
    .axis_tdata (axis_tdata),
    .axis_tkeep (axis_tkeep),
    .axis_tid   (axis_tid),
    .axis_tuser (axis_tuser),
    .axis_tlast (axis_tlast),
    .irq        (irq)
);

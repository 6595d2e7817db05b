// Gold generator formal harness

module snp_rs_gold_formal (
    input logic         clk,
    input logic         rst_n,
    input logic         rs_gold_clr,
    input logic         rs_gold_start,
    input logic [191:0] rs_gold_desc,
    input logic [  3:0] rs_gold_sym,
    input logic [  1:0] rs_gold_ssb_symbol,
    input logic [  9:0] rs_gold_cell_id,
    input logic [  8:0] rs_gold_crb_offset,
    input logic         rs_gold_advance
);

  logic       started = 1'b0;
  logic       rs_gold_ready;
  logic       rs_gold_busy;
  logic [1:0] rs_gold_bits;

  // Start in reset
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  snp_rs_gold u_gold (
      .clk               (clk),
      .rst_n             (rst_n),
      .test_en           (1'b0),
      .rs_gold_clr       (rs_gold_clr),
      .rs_gold_start     (rs_gold_start),
      .rs_gold_desc      (rs_gold_desc),
      .rs_gold_sym       (rs_gold_sym),
      .rs_gold_ssb_symbol(rs_gold_ssb_symbol),
      .rs_gold_cell_id   (rs_gold_cell_id),
      .rs_gold_crb_offset(rs_gold_crb_offset),
      .rs_gold_advance   (rs_gold_advance),
      .rs_gold_ready     (rs_gold_ready),
      .rs_gold_busy      (rs_gold_busy),
      .rs_gold_bits      (rs_gold_bits)
  );

endmodule

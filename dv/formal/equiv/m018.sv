// Gold-sequence generator miter

module m018 (
    input wire         clk,
    input wire         rst_n,
    input wire         rs_gold_clr,
    input wire         rs_gold_start,
    input wire [191:0] rs_gold_desc,
    input wire [  3:0] rs_gold_sym,
    input wire [  1:0] rs_gold_ssb_symbol,
    input wire [  9:0] rs_gold_cell_id,
    input wire [  8:0] rs_gold_crb_offset,
    input wire         rs_gold_advance
);

  wire trigger;
  reg  started = 1'b0;

  miter u_miter (
      .in_clk               (clk),
      .in_rst_n             (rst_n),
      .in_rs_gold_clr       (rs_gold_clr),
      .in_rs_gold_start     (rs_gold_start),
      .in_rs_gold_desc      (rs_gold_desc),
      .in_rs_gold_sym       (rs_gold_sym),
      .in_rs_gold_ssb_symbol(rs_gold_ssb_symbol),
      .in_rs_gold_cell_id   (rs_gold_cell_id),
      .in_rs_gold_crb_offset(rs_gold_crb_offset),
      .in_rs_gold_advance   (rs_gold_advance),
      .trigger              (trigger)
  );

  // Reset first, compare afterwards
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
    if (started) assert (!trigger);
  end

endmodule

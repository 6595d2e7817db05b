// Clock gate stand-in for proofs

// The proofs run on one clock, so the gate passes the clock through. Every
// gated array keeps its own write enable, so the registers still load only
// when the gate would open.
module snp_clk_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

  logic unused_enable;
  assign unused_enable = en | test_en;
  assign gclk = clk;

endmodule

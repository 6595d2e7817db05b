// Clock gate

module snp_clk_gate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

  reg enable_latch;

  // Hold the enable while the clock is high so gclk never glitches
  always @(*) begin
    if (!clk) begin
      enable_latch = en | test_en;
    end
  end

  assign gclk = clk & enable_latch;

endmodule

// Clock gate bench

`timescale 1ns / 100ps

module tb_common_clk_gate (
    input logic clk
);

  // Clock rises at 5 and falls at 0 modulo the 10 ns period
  localparam longint PERIOD = 10;

  logic en = 1'b0;
  logic test_en = 1'b0;
  logic gclk;
  bit   active = 1'b0;
  int   errors = 0;
  int   pulses = 0;
  int   blocked = 0;

  snp_clk_gate u_dut (
      .clk    (clk),
      .en     (en),
      .test_en(test_en),
      .gclk   (gclk)
  );

  task automatic fail(string message);
    errors++;
    if (errors <= 10) $display("ERROR [clk_gate] %0t: %s", $time, message);
  endtask

  // Allow gclk edges only on matching clk edges
  always @(posedge gclk) begin
    if (active && $time % PERIOD != PERIOD / 2) fail("gclk rose away from a clk rising edge");
  end

  always @(negedge gclk) begin
    if (active && $time % PERIOD != 0) fail("gclk fell away from a clk falling edge");
  end

  // Check each clk high phase against the enable at the rising edge
  always @(posedge clk) begin
    bit enabled;
    enabled = en | test_en;
    if (active) begin
      #0.5;
      if (gclk !== enabled)
        fail($sformatf("gclk %b with enable %b at the rising edge", gclk, enabled));
      if (enabled) pulses++;
      else blocked++;
    end
  end

  always @(negedge clk) begin
    if (active) begin
      #0.5;
      if (gclk !== 1'b0) fail("gclk high while clk is low");
    end
  end

  task automatic run(int cycles);
    int step;
    $display("[clk_gate] %0d cycles of enable changes at random times", cycles);
    @(negedge clk);
    #1;
    active = 1'b1;

    // Change the enables at whole nanoseconds, never on a clk edge
    for (int change = 0; change < cycles; change++) begin
      step = $urandom_range(1, 4);
      #(step);
      if ($time % (PERIOD / 2) == 0) #1;
      if ($urandom_range(0, 7) == 0) test_en = ~test_en;
      else en = ~en;
      if (change > 0 && change % 10000 == 0) begin
        $display("[clk_gate] %0d enable changes, %0d pulses passed, %0d blocked", change, pulses,
                 blocked);
      end
    end
    en = 1'b0;
    test_en = 1'b0;
    repeat (2) @(negedge clk);
    active = 1'b0;
    if (pulses == 0 || blocked == 0) fail("enable never toggled across an edge");
    $display("[clk_gate] done, %0d pulses passed, %0d blocked, %0d errors", pulses, blocked,
             errors);
  endtask

endmodule

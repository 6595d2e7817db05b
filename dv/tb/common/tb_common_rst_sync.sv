// Reset synchronizer bench

`timescale 1ns / 100ps

module tb_common_rst_sync (
    input logic clk
);

  logic rst_n_async = 1'b0;
  logic rst_n_sync;
  int   errors = 0;

  snp_rst_sync u_dut (
      .clk        (clk),
      .rst_n_async(rst_n_async),
      .rst_n_sync (rst_n_sync)
  );

  task automatic fail(string message);
    errors++;
    if (errors <= 10) $display("ERROR [rst_sync] %0t: %s", $time, message);
  endtask

  task automatic run(int trials);
    int offset;
    $display("[rst_sync] %0d assertions and releases at random times", trials);
    for (int trial = 0; trial < trials; trial++) begin
      // Assert in mid-cycle, seen at once
      @(posedge clk);
      offset = $urandom_range(1, 9);
      #(offset);
      rst_n_async = 1'b0;
      #0.5;
      if (rst_n_sync !== 1'b0) fail("rst_n_sync did not follow the assertion");

      // Release in mid-cycle, seen after exactly two rising edges
      repeat ($urandom_range(0, 3)) @(posedge clk);
      offset = $urandom_range(1, 9);
      #(offset);
      rst_n_async = 1'b1;
      @(posedge clk);
      #0.5;
      if (rst_n_sync !== 1'b0) fail("rst_n_sync released after one edge");
      @(posedge clk);
      #0.5;
      if (rst_n_sync !== 1'b1) fail("rst_n_sync not released after two edges");
      repeat ($urandom_range(1, 5)) @(posedge clk);
      if (rst_n_sync !== 1'b1) fail("rst_n_sync dropped without an assertion");
    end
    $display("[rst_sync] done, %0d errors", errors);
  endtask

endmodule

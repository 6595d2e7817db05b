// Common module testbench

`timescale 1ns / 100ps

module tb_common;

  logic   clk = 1'b0;
  longint cycles = 0;
  longint max_cycles = 0;
  int     seed = 0;
  int     errors;
  string  test;

  always #5 clk = ~clk;

  // Multipliers, including odd and two-bit operands
  tb_common_mul #(
      .A_WIDTH(16),
      .B_WIDTH(16)
  ) u_mul_16x16 (
      .clk(clk)
  );
  tb_common_mul #(
      .A_WIDTH(18),
      .B_WIDTH(18)
  ) u_mul_18x18 (
      .clk(clk)
  );
  tb_common_mul #(
      .A_WIDTH(12),
      .B_WIDTH(9)
  ) u_mul_12x9 (
      .clk(clk)
  );
  tb_common_mul #(
      .A_WIDTH(25),
      .B_WIDTH(18)
  ) u_mul_25x18 (
      .clk(clk)
  );
  tb_common_mul #(
      .A_WIDTH(32),
      .B_WIDTH(32)
  ) u_mul_32x32 (
      .clk(clk)
  );
  tb_common_mul #(
      .A_WIDTH(9),
      .B_WIDTH(3)
  ) u_mul_9x3 (
      .clk(clk)
  );
  tb_common_mul #(
      .A_WIDTH(4),
      .B_WIDTH(2)
  ) u_mul_4x2 (
      .clk(clk)
  );

  // FIFOs of odd, power-of-two and single depth
  tb_common_fifo #(
      .WIDTH(8),
      .DEPTH(5),
      .COUNT_WIDTH(3)
  ) u_fifo_5 (
      .clk(clk)
  );
  tb_common_fifo #(
      .WIDTH(12),
      .DEPTH(4),
      .COUNT_WIDTH(3)
  ) u_fifo_4 (
      .clk(clk)
  );
  tb_common_fifo #(
      .WIDTH(8),
      .DEPTH(1),
      .COUNT_WIDTH(1)
  ) u_fifo_1 (
      .clk(clk)
  );

  // RAMs mapping to macro columns, macro rows, one whole macro and flops
  tb_common_ram_1p #(
      .DEPTH(300),
      .WIDTH(128),
      .ADDR_WIDTH(9),
      .MACROS(2)
  ) u_ram_1p_300x128 (
      .clk(clk)
  );
  tb_common_ram_1p #(
      .DEPTH(3000),
      .WIDTH(40),
      .ADDR_WIDTH(12),
      .MACROS(2)
  ) u_ram_1p_3000x40 (
      .clk(clk)
  );
  tb_common_ram_1p #(
      .DEPTH(2048),
      .WIDTH(64),
      .ADDR_WIDTH(11),
      .MACROS(1)
  ) u_ram_1p_2048x64 (
      .clk(clk)
  );
  tb_common_ram_1p #(
      .DEPTH(100),
      .WIDTH(24),
      .ADDR_WIDTH(7)
  ) u_ram_1p_100x24 (
      .clk(clk)
  );
  tb_common_ram_2p #(
      .DEPTH(300),
      .WIDTH(48),
      .ADDR_WIDTH(9),
      .MACROS(2)
  ) u_ram_2p_300x48 (
      .clk(clk)
  );
  tb_common_ram_2p #(
      .DEPTH(1500),
      .WIDTH(20),
      .ADDR_WIDTH(11),
      .MACROS(2)
  ) u_ram_2p_1500x20 (
      .clk(clk)
  );
  tb_common_ram_2p #(
      .DEPTH(64),
      .WIDTH(32),
      .ADDR_WIDTH(6)
  ) u_ram_2p_64x32 (
      .clk(clk)
  );

  tb_common_ram_shapes u_ram_shapes (.clk(clk));
  tb_common_clk_gate u_clk_gate (.clk(clk));
  tb_common_rst_sync u_rst_sync (.clk(clk));

  // Stop a hung test
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (max_cycles > 0 && cycles >= max_cycles) begin
      $display("TEST FAILED: watchdog, %0d cycles without finishing", cycles);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test)) begin
      $display("TEST FAILED: no +test= given");
      $fatal(1, "no test");
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 1000000;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("tb_common: test %s, seed %0d, cycle limit %0d", test, seed, max_cycles);

    // Run the benches of the chosen test side by side
    case (test)
      "mul":
      fork
        u_mul_16x16.run(20000);
        u_mul_18x18.run(20000);
        u_mul_12x9.run(20000);
        u_mul_25x18.run(20000);
        u_mul_32x32.run(20000);
        u_mul_9x3.run(5000);
        u_mul_4x2.run(2000);
      join
      "fifo": begin
        u_fifo_5.run(30000);
        u_fifo_4.run(30000);
        u_fifo_1.run(10000);
      end
      "ram_1p":
      fork
        u_ram_1p_300x128.run(30000);
        u_ram_1p_3000x40.run(30000);
        u_ram_1p_2048x64.run(20000);
        u_ram_1p_100x24.run(20000);
      join
      "ram_2p":
      fork
        u_ram_2p_300x48.run(30000);
        u_ram_2p_1500x20.run(30000);
        u_ram_2p_64x32.run(20000);
      join
      "ram_shapes": u_ram_shapes.run();
      "clk_gate":   u_clk_gate.run(40000);
      "rst_sync":   u_rst_sync.run(500);
      default: begin
        $display("TEST FAILED: unknown test %s", test);
        $fatal(1, "unknown test");
      end
    endcase

    // Add up the errors of every bench
    errors = u_mul_16x16.errors + u_mul_18x18.errors + u_mul_12x9.errors + u_mul_25x18.errors
        + u_mul_32x32.errors + u_mul_9x3.errors + u_mul_4x2.errors;
    errors += u_fifo_5.errors + u_fifo_4.errors + u_fifo_1.errors;
    errors += u_ram_1p_300x128.errors + u_ram_1p_3000x40.errors + u_ram_1p_2048x64.errors
        + u_ram_1p_100x24.errors;
    errors += u_ram_2p_300x48.errors + u_ram_2p_1500x20.errors + u_ram_2p_64x32.errors;
    errors += u_ram_shapes.errors + u_clk_gate.errors + u_rst_sync.errors;
    if (errors == 0) begin
      $display("TEST PASSED: %s after %0d cycles", test, cycles);
      $finish;
    end else begin
      $display("TEST FAILED: %s, %0d errors", test, errors);
      $fatal(1, "test failed");
    end
  end

endmodule

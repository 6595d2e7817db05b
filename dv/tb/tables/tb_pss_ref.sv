// snp_pss_ref table testbench

`timescale 1ns / 1ps

module tb_pss_ref;

  localparam int ROOTS = 3;
  localparam int SEGMENTS = 16;

  logic          clk = 1'b0;
  logic   [ 1:0] root_index = 2'd0;
  logic   [ 3:0] segment = 4'd0;
  wire    [15:0] signs;

  longint        cycle = 0;
  longint        max_cycles = 0;
  int            errors = 0;
  string         root = ".";

  snp_pss_ref u_dut (
      .root   (root_index),
      .segment(segment),
      .signs  (signs)
  );

  always #5 clk = !clk;

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (max_cycles > 0 && cycle >= max_cycles) begin
      $display("TEST FAILED: pss_ref, watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  initial begin
    string path;
    int    file;
    int    nid2;
    int    index;
    int    word;
    int    checked;
    void'($value$plusargs("root=%s", root));
    void'($value$plusargs("max_cycles=%d", max_cycles));

    // Write the expected words from py3gpp
    path = "pss_ref_words.txt";
    $display("tb_pss_ref: expected words from py3gpp");
    if ($system($sformatf("python3 %s/dv/tb/tables/pss_ref_words.py %s", root, path)) != 0) begin
      $display("TEST FAILED: pss_ref, word generator failed");
      $finish;
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("TEST FAILED: pss_ref, no word file");
      $finish;
    end

    // Compare every root and segment
    checked = 0;
    while ($fscanf(
        file, "%d %d %d", nid2, index, word
    ) == 3) begin
      @(negedge clk);
      root_index = 2'(nid2);
      segment    = 4'(index);
      @(posedge clk);
      if (signs !== 16'(word)) begin
        errors++;
        $display("tb_pss_ref: root %0d segment %0d, expected %04h, seen %04h", nid2, index, word,
                 signs);
      end
      checked++;
    end
    $fclose(file);

    if (checked != ROOTS * SEGMENTS)
      $display("TEST FAILED: pss_ref, %0d words read, %0d expected", checked, ROOTS * SEGMENTS);
    else if (errors == 0) $display("TEST PASSED: pss_ref, %0d words", checked);
    else $display("TEST FAILED: pss_ref, %0d of %0d words differ", errors, checked);
    $finish;
  end

endmodule

// Cycle watchdog and error count

  longint cycle = 0;
  longint max_cycles = 2000000;
  int     errors = 0;

  // Count cycles and stop a run that does not finish
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $display("[%0d] %m: watchdog, %0d cycles without finishing", cycle, cycle);
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

  // Count an error and print the first twenty
  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, message);
  endfunction

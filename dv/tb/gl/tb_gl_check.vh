// Gate-level output checks

integer gl_cycle = 0;
integer gl_errors = 0;
integer gl_checks = 0;
localparam integer GL_REPORT_LIMIT = 20;

// Fail an output that has an X or Z bit
task check_known;
  input [8*24-1:0] name;
  input [63:0] value;
  input integer width;
  reg [63:0] mask;
  begin
    mask = (width >= 64) ? {64{1'b1}} : ((64'd1 << width) - 64'd1);
    gl_checks = gl_checks + 1;
    if (^(value & mask) === 1'bx) begin
      gl_errors = gl_errors + 1;
      if (gl_errors <= GL_REPORT_LIMIT) begin
        $display("FAIL cycle %0d: %0s is not known (%b)", gl_cycle, name, value & mask);
      end
    end
  end
endtask

// Fail an output that differs from its required value
task check_value;
  input [8*24-1:0] name;
  input [63:0] value;
  input [63:0] expected;
  input integer width;
  reg [63:0] mask;
  begin
    mask = (width >= 64) ? {64{1'b1}} : ((64'd1 << width) - 64'd1);
    gl_checks = gl_checks + 1;
    if ((value & mask) !== (expected & mask)) begin
      gl_errors = gl_errors + 1;
      if (gl_errors <= GL_REPORT_LIMIT) begin
        $display("FAIL cycle %0d: %0s is %b, expected %b", gl_cycle, name, value & mask,
                 expected & mask);
      end
    end
  end
endtask

// Print the verdict and stop
task finish_check;
  begin
    if (gl_errors == 0 && gl_checks > 0) begin
      $display("gl reset: PASS, %0d checks over %0d cycles", gl_checks, gl_cycle);
    end else begin
      $display("gl reset: FAIL, %0d of %0d checks failed over %0d cycles", gl_errors, gl_checks,
               gl_cycle);
    end
    $finish;
  end
endtask

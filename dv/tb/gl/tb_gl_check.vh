// Gate-level output checks

localparam integer GL_OUTPUTS = 32;

integer gl_cycle = 0;
integer gl_errors = 0;
integer gl_checks = 0;
reg [8*24-1:0] gl_name[0:GL_OUTPUTS-1];
integer gl_failed[0:GL_OUTPUTS-1];
integer gl_first[0:GL_OUTPUTS-1];
integer gl_index;

initial begin
  for (gl_index = 0; gl_index < GL_OUTPUTS; gl_index = gl_index + 1) begin
    gl_name[gl_index]   = "";
    gl_failed[gl_index] = 0;
    gl_first[gl_index]  = -1;
  end
end

// Count one failed check, reporting the first of each output
task note_failure;
  input integer index;
  input [8*24-1:0] name;
  input [63:0] value;
  input integer width;
  reg [8*64-1:0] bits;
  integer bit_index;
  begin
    // Spell the low bits, as %b would print all 64
    bits = "";
    for (bit_index = width - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      bits = {bits[8*63-1:0], value[bit_index] === 1'bx ? "x" : value[bit_index] === 1'bz ? "z" :
              value[bit_index] ? "1" : "0"};
    end
    gl_errors = gl_errors + 1;
    gl_name[index] = name;
    gl_failed[index] = gl_failed[index] + 1;
    if (gl_first[index] < 0) begin
      gl_first[index] = gl_cycle;
      $display("FAIL cycle %0d: %0s is %0s (first failure)", gl_cycle, name, bits);
    end
  end
endtask

// Fail an output that has an X or Z bit
task check_known;
  input integer index;
  input [8*24-1:0] name;
  input [63:0] value;
  input integer width;
  reg [63:0] mask;
  begin
    mask = (width >= 64) ? {64{1'b1}} : ((64'd1 << width) - 64'd1);
    gl_checks = gl_checks + 1;
    if (^(value & mask) === 1'bx) note_failure(index, name, value, width);
  end
endtask

// Fail an output that differs from its required value
task check_value;
  input integer index;
  input [8*24-1:0] name;
  input [63:0] value;
  input [63:0] expected;
  input integer width;
  reg [63:0] mask;
  begin
    mask = (width >= 64) ? {64{1'b1}} : ((64'd1 << width) - 64'd1);
    gl_checks = gl_checks + 1;
    if ((value & mask) !== (expected & mask)) note_failure(index, name, value, width);
  end
endtask

// Print the failures of each output and the verdict, then stop
task finish_check;
  begin
    for (gl_index = 0; gl_index < GL_OUTPUTS; gl_index = gl_index + 1) begin
      if (gl_failed[gl_index] > 0) begin
        $display("FAIL %0s: %0d failed checks from cycle %0d", gl_name[gl_index],
                 gl_failed[gl_index], gl_first[gl_index]);
      end
    end
    if (gl_errors == 0 && gl_checks > 0) begin
      $display("gl reset: PASS, %0d checks over %0d cycles", gl_checks, gl_cycle);
    end else begin
      $display("gl reset: FAIL, %0d of %0d checks failed over %0d cycles", gl_errors, gl_checks,
               gl_cycle);
    end
    $finish;
  end
endtask

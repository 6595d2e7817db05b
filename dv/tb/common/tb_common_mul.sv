// Multiplier bench

`timescale 1ns / 100ps

module tb_common_mul #(
    parameter A_WIDTH = 16,
    parameter B_WIDTH = 16
) (
    input logic clk
);

  localparam int P_WIDTH = A_WIDTH + B_WIDTH;

  logic signed [A_WIDTH-1:0] a;
  logic signed [B_WIDTH-1:0] b;
  logic signed [P_WIDTH-1:0] p;
  longint                    expected    [$];
  int                        errors = 0;
  int                        checked = 0;

  snp_mul #(
      .A_WIDTH(A_WIDTH),
      .B_WIDTH(B_WIDTH)
  ) u_dut (
      .clk(clk),
      .a  (a),
      .b  (b),
      .p  (p)
  );

  // Draw an operand, often an extreme value
  function automatic logic [63:0] operand(int width);
    logic [63:0] value;
    value = {$urandom, $urandom};
    case ($urandom_range(
        0, 9
    ))
      0: value = 64'd1 << (width - 1);
      1: value = (64'd1 << (width - 1)) - 1;
      2: value = 64'd0;
      3: value = '1;
      4: value = 64'd1;
      default: ;
    endcase
    return value;
  endfunction

  task automatic run(int products);
    longint want;
    $display("[mul %0dx%0d] %0d random products", A_WIDTH, B_WIDTH, products);
    expected.delete();
    for (int cycle = 0; cycle < products + 2; cycle++) begin
      @(negedge clk);

      // Check the product of the operands from two edges back
      if (expected.size() == 2) begin
        want = expected.pop_front();
        checked++;
        if (p !== want[P_WIDTH-1:0]) begin
          errors++;
          if (errors <= 10) begin
            $display("ERROR [mul %0dx%0d] p %0d, expected %0d", A_WIDTH, B_WIDTH, p, want);
          end
        end
      end

      // Drive new operands
      if (cycle < products) begin
        a = A_WIDTH'(operand(A_WIDTH));
        b = B_WIDTH'(operand(B_WIDTH));
        expected.push_back(longint'(a) * longint'(b));
      end else begin
        expected.push_back(0);
        a = '0;
        b = '0;
      end
      if (checked > 0 && checked % 5000 == 0) begin
        $display("[mul %0dx%0d] %0d products checked", A_WIDTH, B_WIDTH, checked);
      end
    end
    $display("[mul %0dx%0d] done, %0d checked, %0d errors", A_WIDTH, B_WIDTH, checked, errors);
  endtask

endmodule

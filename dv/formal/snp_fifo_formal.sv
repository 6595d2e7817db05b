// FIFO formal harness

module snp_fifo_formal #(
    parameter WIDTH = 2,
    parameter DEPTH = 4,
    parameter COUNT_WIDTH = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clr,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop
);

  logic                   started = 1'b0;
  logic                   full;
  logic                   empty;
  logic [      WIDTH-1:0] pop_data;
  logic [COUNT_WIDTH-1:0] count;

  // Start in reset
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  snp_fifo #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .COUNT_WIDTH(COUNT_WIDTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_en  (1'b0),
      .clr      (clr),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count)
  );

endmodule

// FIFO bench

`timescale 1ns / 100ps

module tb_common_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter COUNT_WIDTH = 3
) (
    input logic clk
);

  logic                   rst_n = 1'b0;
  logic                   clr = 1'b0;
  logic                   push = 1'b0;
  logic [      WIDTH-1:0] push_data = '0;
  logic                   full;
  logic                   pop = 1'b0;
  logic [      WIDTH-1:0] pop_data;
  logic                   empty;
  logic [COUNT_WIDTH-1:0] count;
  logic [      WIDTH-1:0] model          [$];
  int                     errors = 0;
  int                     pushes = 0;
  int                     pops = 0;
  int                     fills = 0;

  snp_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .COUNT_WIDTH(COUNT_WIDTH)
  ) u_dut (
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

  // Compare flags, count and head with the model
  task automatic check(string where);
    bit bad;
    bad = empty !== (model.size() == 0) || full !== (model.size() == DEPTH) || int'(count) != model.size();
    if (model.size() > 0 && pop_data !== model[0]) bad = 1;
    if (bad) begin
      errors++;
      if (errors <= 10) begin
        $display(
            "ERROR [fifo depth %0d] %s: count %0d empty %0b full %0b head %h, model %0d entries head %h",
            DEPTH, where, count, empty, full, pop_data, model.size(),
            model.size() > 0 ? model[0] : '0);
      end
    end
  endtask

  // Drive one cycle, updating the model as the FIFO should
  task automatic step(bit do_push, bit do_pop, bit do_clr);
    push = do_push;
    pop = do_pop;
    clr = do_clr;
    push_data = WIDTH'($urandom);
    if (do_clr) begin
      model.delete();
    end else begin
      if (do_pop && !empty) begin
        void'(model.pop_front());
        pops++;
      end
      if (do_push && !full) begin
        model.push_back(push_data);
        pushes++;
      end
    end
    @(negedge clk);
    push = 1'b0;
    pop  = 1'b0;
    clr  = 1'b0;
    if (model.size() == DEPTH) fills++;
    check("after step");
  endtask

  task automatic run(int cycles);
    int push_weight;
    int pop_weight;
    $display("[fifo depth %0d] reset, then %0d random cycles", DEPTH, cycles);
    rst_n = 1'b0;
    model.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    check("out of reset");

    // Random traffic, with the push rate swept so the FIFO fills and drains
    for (int cycle = 0; cycle < cycles; cycle++) begin
      if (cycle % 200 == 0) begin
        push_weight = $urandom_range(10, 90);
        pop_weight  = $urandom_range(10, 90);
      end
      step($urandom_range(1, 100) <= push_weight && !full, $urandom_range(1, 100
           ) <= pop_weight && !empty, $urandom_range(0, 299) == 0);
      if (cycle == cycles / 2) begin
        $display("[fifo depth %0d] reset in mid-traffic", DEPTH);
        rst_n = 1'b0;
        model.delete();
        @(negedge clk);
        rst_n = 1'b1;
        check("after mid-traffic reset");
      end
      if (cycle > 0 && cycle % 5000 == 0) begin
        $display("[fifo depth %0d] %0d cycles, %0d pushes, %0d pops", DEPTH, cycle, pushes, pops);
      end
    end

    // Push and pop together, at one entry and at one short of full
    if (DEPTH > 1) begin
      while (!empty) step(1'b0, 1'b1, 1'b0);
      step(1'b1, 1'b0, 1'b0);
      step(1'b1, 1'b1, 1'b0);
      while (count != DEPTH - 1) step(1'b1, 1'b0, 1'b0);
      step(1'b1, 1'b1, 1'b0);
    end

    // Errors the FIFO ignores, with the checker silenced
    $display("[fifo depth %0d] push when full and pop when empty, checker off", DEPTH);
    $assertoff;
    while (!full) step(1'b1, 1'b0, 1'b0);
    step(1'b1, 1'b0, 1'b0);
    while (!empty) step(1'b0, 1'b1, 1'b0);
    step(1'b0, 1'b1, 1'b0);
    @(negedge clk);
    $asserton;

    if (fills == 0) begin
      errors++;
      $display("ERROR [fifo depth %0d] never filled", DEPTH);
    end
    $display("[fifo depth %0d] done, %0d pushes, %0d pops, full %0d times, %0d errors", DEPTH,
             pushes, pops, fills, errors);
  endtask

endmodule

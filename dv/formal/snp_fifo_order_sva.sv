// FIFO order checkers

module snp_fifo_order_sva #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter COUNT_WIDTH = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   clr,
    input logic                   push,
    input logic [      WIDTH-1:0] push_data,
    input logic                   full,
    input logic                   pop,
    input logic [      WIDTH-1:0] pop_data,
    input logic                   empty,
    input logic [COUNT_WIDTH-1:0] count
);

  localparam integer MODEL_WIDTH = COUNT_WIDTH + 1;
  localparam [MODEL_WIDTH-1:0] MODEL_FULL = MODEL_WIDTH'(DEPTH);

  logic [MODEL_WIDTH-1:0] model_count;
  logic                   model_push;
  logic                   model_pop;
  logic                   tracked;
  logic [MODEL_WIDTH-1:0] tracked_ahead;
  logic [      WIDTH-1:0] tracked_data;
  logic                   track_pick;
  logic                   tracked_leaves;

  // Pick the tracked element
`ifdef FORMAL
  (* anyseq *) logic formal_pick;
  assign track_pick = formal_pick;
`else
  always @(posedge clk) track_pick <= $urandom_range(7) == 0;
`endif

  // Count accepted pushes and pops
  assign model_push = push && model_count != MODEL_FULL;
  assign model_pop  = pop && model_count != {MODEL_WIDTH{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count <= {MODEL_WIDTH{1'b0}};
    end else if (clr) begin
      model_count <= {MODEL_WIDTH{1'b0}};
    end else begin
      model_count <= model_count + MODEL_WIDTH'(model_push) - MODEL_WIDTH'(model_pop);
    end
  end

  // Follow one pushed element to the read port
  assign tracked_leaves = tracked && model_pop && tracked_ahead == {MODEL_WIDTH{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked       <= 1'b0;
      tracked_ahead <= {MODEL_WIDTH{1'b0}};
      tracked_data  <= {WIDTH{1'b0}};
    end else if (clr) begin
      tracked <= 1'b0;
    end else if (tracked) begin
      if (tracked_leaves) begin
        tracked <= 1'b0;
      end else if (model_pop) begin
        tracked_ahead <= tracked_ahead - 1'b1;
      end
    end else if (model_push && track_pick) begin
      tracked       <= 1'b1;
      tracked_ahead <= model_count - MODEL_WIDTH'(model_pop);
      tracked_data  <= push_data;
    end
  end

`ifdef FORMAL
  a_fifo_count :
  assert property (@(posedge clk) !rst_n || MODEL_WIDTH'(count) == model_count);

  a_fifo_no_overflow :
  assert property (@(posedge clk) !rst_n || MODEL_WIDTH'(count) <= MODEL_FULL);

  a_fifo_no_underflow :
  assert property (@(posedge clk) !rst_n || !$past(
      rst_n && !clr && empty && pop && !push
  ) || empty);

  a_fifo_full_exact :
  assert property (@(posedge clk) !rst_n || full == (model_count == MODEL_FULL));

  a_fifo_empty_exact :
  assert property (@(posedge clk) !rst_n || empty == (model_count == {MODEL_WIDTH{1'b0}}));

  a_fifo_order :
  assert property (@(posedge clk) !rst_n || !tracked_leaves || pop_data == tracked_data);

  a_fifo_kept :
  assert property (@(posedge clk) !rst_n || !tracked || tracked_ahead < model_count);
`else
  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n) MODEL_WIDTH'(count) == model_count)
  else $error("snp_fifo: count %0d, expected %0d", count, model_count);

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) MODEL_WIDTH'(count) <= MODEL_FULL)
  else $error("snp_fifo: count %0d beyond depth", count);

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !clr && empty && pop && !push |=> empty)
  else $error("snp_fifo: pop of an empty FIFO changed the count");

  a_fifo_full_exact :
  assert property (@(posedge clk) disable iff (!rst_n) full == (model_count == MODEL_FULL))
  else $error("snp_fifo: full is %0b with %0d entries", full, model_count);

  a_fifo_empty_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      empty == (model_count == {MODEL_WIDTH{1'b0}}))
  else $error("snp_fifo: empty is %0b with %0d entries", empty, model_count);

  a_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_leaves |-> pop_data == tracked_data)
  else $error("snp_fifo: tracked entry left with the wrong data");

  a_fifo_kept :
  assert property (@(posedge clk) disable iff (!rst_n) tracked |-> tracked_ahead < model_count)
  else $error("snp_fifo: tracked entry lost");
`endif

endmodule

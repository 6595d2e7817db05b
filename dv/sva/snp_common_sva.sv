// Checkers for the common modules

module snp_clk_gate_sva (
    input logic clk,
    input logic en,
    input logic test_en
);

  // Keep the enable known once it has been known
  a_enable_known :
  assert property (@(posedge clk) !$isunknown(en | test_en) |=> !$isunknown(en | test_en))
  else $error("snp_clk_gate: enable went unknown");

endmodule

module snp_ram_1p_sva #(
    parameter DEPTH = 1024,
    parameter WIDTH = 64,
    parameter ADDR_WIDTH = 10,
    parameter WORDS = 0
) (
    input logic                  clk,
    input logic                  sleep,
    input logic                  en,
    input logic                  we,
    input logic [ADDR_WIDTH-1:0] addr,
    input logic                  memory_gate_en,
    input logic [     DEPTH-1:0] word_gate_en
);

  // Check the address width
  initial begin
    if ((1 << ADDR_WIDTH) < DEPTH)
      $error("snp_ram_1p: ADDR_WIDTH %0d too narrow for depth %0d", ADDR_WIDTH, DEPTH);
  end

  a_no_access_asleep :
  assert property (@(posedge clk) sleep |-> !en)
  else $error("snp_ram_1p: access while asleep");

  a_known_access :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}))
  else $error("snp_ram_1p: unknown address or write enable");

  a_address_in_range :
  assert property (@(posedge clk) en |-> int'(addr) < DEPTH)
  else $error("snp_ram_1p: address %0d beyond depth %0d", addr, DEPTH);

  a_write_gate_open :
  assert property (@(posedge clk) en && we && !sleep |-> memory_gate_en)
  else $error("snp_ram_1p: gate of the written word closed");

  // Open at most one word gate, except on entry to sleep
  if (WORDS) begin : g_words
    a_one_word_gate :
    assert property (@(posedge clk) !sleep |-> $onehot0(word_gate_en))
    else $error("snp_ram_1p: more than one word gate open");
  end

endmodule

module snp_ram_2p_sva #(
    parameter DEPTH = 512,
    parameter WIDTH = 32,
    parameter ADDR_WIDTH = 9,
    parameter WORDS = 0
) (
    input logic                  clk,
    input logic                  sleep,
    input logic                  wr_en,
    input logic [ADDR_WIDTH-1:0] wr_addr,
    input logic                  rd_en,
    input logic [ADDR_WIDTH-1:0] rd_addr,
    input logic                  memory_gate_en,
    input logic [     DEPTH-1:0] word_gate_en
);

  // Check the address width
  initial begin
    if ((1 << ADDR_WIDTH) < DEPTH)
      $error("snp_ram_2p: ADDR_WIDTH %0d too narrow for depth %0d", ADDR_WIDTH, DEPTH);
  end

  a_no_write_asleep :
  assert property (@(posedge clk) sleep |-> !wr_en)
  else $error("snp_ram_2p: write while asleep");

  a_no_read_asleep :
  assert property (@(posedge clk) sleep |-> !rd_en)
  else $error("snp_ram_2p: read while asleep");

  a_write_gate_open :
  assert property (@(posedge clk) wr_en && !sleep |-> memory_gate_en)
  else $error("snp_ram_2p: gate of the written word closed");

  // Open at most one word gate, except on entry to sleep
  if (WORDS) begin : g_words
    a_one_word_gate :
    assert property (@(posedge clk) !sleep |-> $onehot0(word_gate_en))
    else $error("snp_ram_2p: more than one word gate open");
  end

  a_known_write_address :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr))
  else $error("snp_ram_2p: unknown write address");

  a_known_read_address :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr))
  else $error("snp_ram_2p: unknown read address");

  a_write_in_range :
  assert property (@(posedge clk) wr_en |-> int'(wr_addr) < DEPTH)
  else $error("snp_ram_2p: write address %0d beyond depth %0d", wr_addr, DEPTH);

  a_read_in_range :
  assert property (@(posedge clk) rd_en |-> int'(rd_addr) < DEPTH)
  else $error("snp_ram_2p: read address %0d beyond depth %0d", rd_addr, DEPTH);

endmodule

module snp_fifo_sva #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter COUNT_WIDTH = 3,
    parameter POINTER_WIDTH = 2
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     clr,
    input logic                     push,
    input logic                     full,
    input logic                     pop,
    input logic                     empty,
    input logic [  COUNT_WIDTH-1:0] count,
    input logic [POINTER_WIDTH-1:0] write_pointer,
    input logic [        DEPTH-1:0] word_gate_en
);

  // Check the count width
  initial begin
    if ((1 << COUNT_WIDTH) <= DEPTH)
      $error("snp_fifo: COUNT_WIDTH %0d too narrow for depth %0d", COUNT_WIDTH, DEPTH);
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) full |-> !push)
  else $error("snp_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) empty |-> !pop)
  else $error("snp_fifo: pop while empty");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else $error("snp_fifo: count %0d beyond depth %0d", count, DEPTH);

  a_flags_match_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      empty == (count == 0) && full == (int'(count) == DEPTH))
  else $error("snp_fifo: flags disagree with count %0d", count);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !clr |=> int'(count) == int'($past(
      count
  )) + ($past(
      push && !full
  ) ? 1 : 0) - ($past(
      pop && !empty
  ) ? 1 : 0))
  else $error("snp_fifo: count did not follow push and pop");

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clr |=> count == 0)
  else $error("snp_fifo: count not zero after clear");

  a_write_gate_open :
  assert property (@(posedge clk) disable iff (!rst_n) push && !full |-> word_gate_en[write_pointer])
  else $error("snp_fifo: gate of the written word closed");

  a_one_word_gate :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(word_gate_en))
  else $error("snp_fifo: more than one word gate open");

endmodule

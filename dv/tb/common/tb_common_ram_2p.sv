// Two-port RAM bench

`timescale 1ns / 100ps

module tb_common_ram_2p #(
    parameter DEPTH = 512,
    parameter WIDTH = 32,
    parameter ADDR_WIDTH = 9,
    parameter MACROS = 0
) (
    input logic clk
);

  localparam bit ON_MACROS = tb_common_pkg::MACRO_VIEW && MACROS > 0;
  localparam bit CONTENTS_LOST = !ON_MACROS;

  logic                   sleep = 1'b0;
  logic                   wr_en = 1'b0;
  logic  [ADDR_WIDTH-1:0] wr_addr = '0;
  logic  [     WIDTH-1:0] wr_mask = '0;
  logic  [     WIDTH-1:0] wr_data = '0;
  logic                   rd_en = 1'b0;
  logic  [ADDR_WIDTH-1:0] rd_addr = '0;
  logic  [     WIDTH-1:0] rd_data;
  logic  [     WIDTH-1:0] model               [DEPTH];
  logic  [     WIDTH-1:0] known               [DEPTH];
  logic  [     WIDTH-1:0] expected_rdata = '0;
  logic  [     WIDTH-1:0] expected_known = '0;
  string                  prefix;
  int                     errors = 0;
  int                     reads = 0;
  int                     writes = 0;
  int                     collisions = 0;

  snp_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_dut (
      .clk    (clk),
      .sleep  (sleep),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_mask(wr_mask),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Check that the wrapper uses the macros where expected
  initial begin
    prefix = $sformatf("%m.u_dut.");
    if (tb_common_pkg::wrong_macro_use(
            $sformatf("ram_2p %0dx%0d", DEPTH, WIDTH), u_dut.USE_MACRO, ON_MACROS
        ))
      errors++;
  end

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'(tb_common_pkg::random_bits(WIDTH));
  endfunction

  // Drive one cycle and check rd_data, which holds unless a read happened
  task automatic drive(bit do_write, int write_address, logic [WIDTH-1:0] mask,
                       logic [WIDTH-1:0] data, bit do_read, int read_address);
    wr_en   = do_write;
    wr_addr = ADDR_WIDTH'(write_address);
    wr_mask = mask;
    wr_data = data;
    rd_en   = do_read;
    rd_addr = ADDR_WIDTH'(read_address);
    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;

    // A read of the address being written sees the old data
    if (do_read) begin
      expected_rdata = model[read_address];
      expected_known = known[read_address];
      reads++;
      if (do_write && write_address == read_address) collisions++;
    end
    if (do_write) begin
      model[write_address] = (model[write_address] & ~mask) | (data & mask);
      known[write_address] |= mask;
      writes++;
    end
    if (((rd_data ^ expected_rdata) & expected_known) != '0) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR [ram_2p %0dx%0d] read address %0d: rd_data %h, expected %h (known bits %h)",
                 DEPTH, WIDTH, read_address, rd_data, expected_rdata, expected_known);
      end
    end
  endtask

  task automatic random_traffic(int cycles);
    int write_address;
    int read_address;
    logic [WIDTH-1:0] mask;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      write_address = $urandom_range(0, DEPTH - 1);
      read_address = $urandom_range(0, 3) == 0 ? write_address : $urandom_range(0, DEPTH - 1);
      mask = $urandom_range(0, 1) != 0 ? '1 : random_word();
      drive($urandom_range(0, 2) != 0, write_address, mask, random_word(), $urandom_range(0, 2
            ) != 0, read_address);
      if (cycle > 0 && cycle % 10000 == 0) begin
        $display("[ram_2p %0dx%0d] %0d cycles, %0d reads, %0d writes, %0d same-address", DEPTH,
                 WIDTH, cycle, reads, writes, collisions);
      end
    end
  endtask

  task automatic run(int cycles);
    logic [WIDTH-1:0] saved[DEPTH];
    logic [WIDTH-1:0] first;
    int kept;
    longint edges;

    // Count the macro models under this wrapper
    if (tb_common_pkg::wrong_macro_count(
            $sformatf("ram_2p %0dx%0d", DEPTH, WIDTH), prefix, ON_MACROS ? MACROS : 0
        ))
      errors++;

    $display("[ram_2p %0dx%0d] fill, %0d random cycles, sleep", DEPTH, WIDTH, cycles);
    for (int address = 0; address < DEPTH; address++) known[address] = '0;

    // Fill every word
    for (int address = 0; address < DEPTH; address++) begin
      drive(1'b1, address, '1, random_word(), 1'b0, 0);
    end

    // Write and read one address in the same cycle, then read it again
    first = model[DEPTH-1];
    drive(1'b1, DEPTH - 1, '1, ~first, 1'b1, DEPTH - 1);
    if (rd_data !== first) begin
      errors++;
      $display("ERROR [ram_2p %0dx%0d] same-address read returned %h, old data %h", DEPTH, WIDTH,
               rd_data, first);
    end
    drive(1'b0, 0, '0, '0, 1'b1, DEPTH - 1);
    if (rd_data !== ~first) begin
      errors++;
      $display("ERROR [ram_2p %0dx%0d] read after write returned %h, expected %h", DEPTH, WIDTH,
               rd_data, ~first);
    end

    random_traffic(cycles);

    // Sleep, checking that rd_data holds, then read every word back
    saved = model;
    sleep = 1'b1;
    @(negedge clk);
    edges = tb_common_pkg::edges_under(prefix);
    repeat (5) drive(1'b0, 0, '0, '0, 1'b0, 0);
    if (tb_common_pkg::edges_under(prefix) != edges) begin
      errors++;
      $display("ERROR [ram_2p %0dx%0d] macro clock ran while asleep", DEPTH, WIDTH);
    end
    sleep = 1'b0;
    for (int address = 0; address < DEPTH; address++) known[address] = '0;
    expected_known = '0;
    kept = 0;
    for (int address = 0; address < DEPTH; address++) begin
      drive(1'b0, 0, '0, '0, 1'b1, address);
      if (rd_data === saved[address]) kept++;
    end
    $display("[ram_2p %0dx%0d] %0d of %0d words unchanged after sleep", DEPTH, WIDTH, kept, DEPTH);
    if (CONTENTS_LOST && kept > DEPTH / 8) begin
      errors++;
      $display("ERROR [ram_2p %0dx%0d] contents survived sleep", DEPTH, WIDTH);
    end

    random_traffic(cycles / 4);
    if (collisions == 0) begin
      errors++;
      $display("ERROR [ram_2p %0dx%0d] no same-address cycle was run", DEPTH, WIDTH);
    end
    $display("[ram_2p %0dx%0d] done, %0d reads, %0d writes, %0d same-address, %0d errors", DEPTH,
             WIDTH, reads, writes, collisions, errors);
  endtask

endmodule

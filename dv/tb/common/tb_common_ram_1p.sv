// Single-port RAM bench

`timescale 1ns / 100ps

module tb_common_ram_1p #(
    parameter DEPTH = 1024,
    parameter WIDTH = 64,
    parameter ADDR_WIDTH = 10,
    parameter MACROS = 0
) (
    input logic clk
);

  localparam bit ON_MACROS = tb_common_pkg::MACRO_VIEW && MACROS > 0;
  localparam bit CONTENTS_LOST = !ON_MACROS;

  logic                   sleep = 1'b0;
  logic                   en = 1'b0;
  logic                   we = 1'b0;
  logic  [ADDR_WIDTH-1:0] addr = '0;
  logic  [     WIDTH-1:0] wmask = '0;
  logic  [     WIDTH-1:0] wdata = '0;
  logic  [     WIDTH-1:0] rdata;
  logic  [     WIDTH-1:0] model               [DEPTH];
  logic  [     WIDTH-1:0] known               [DEPTH];
  logic  [     WIDTH-1:0] expected_rdata = '0;
  logic  [     WIDTH-1:0] expected_known = '0;
  string                  prefix;
  int                     errors = 0;
  int                     reads = 0;
  int                     writes = 0;

  snp_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_dut (
      .clk  (clk),
      .sleep(sleep),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wmask(wmask),
      .wdata(wdata),
      .rdata(rdata)
  );

  // Check that the wrapper uses the macros where expected
  initial begin
    prefix = $sformatf("%m.u_dut.");
    if (tb_common_pkg::wrong_macro_use(
            $sformatf("ram_1p %0dx%0d", DEPTH, WIDTH), u_dut.USE_MACRO, ON_MACROS
        ))
      errors++;
  end

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'(tb_common_pkg::random_bits(WIDTH));
  endfunction

  // Drive one cycle and check rdata, which holds unless a read happened
  task automatic drive(bit do_en, bit do_we, int address, logic [WIDTH-1:0] mask,
                       logic [WIDTH-1:0] data);
    en = do_en;
    we = do_we;
    addr = ADDR_WIDTH'(address);
    wmask = mask;
    wdata = data;
    @(negedge clk);
    en = 1'b0;
    if (do_en && do_we) begin
      model[address] = (model[address] & ~mask) | (data & mask);
      known[address] |= mask;
      writes++;
    end else if (do_en) begin
      expected_rdata = model[address];
      expected_known = known[address];
      reads++;
    end
    if (((rdata ^ expected_rdata) & expected_known) != '0) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR [ram_1p %0dx%0d] address %0d: rdata %h, expected %h (known bits %h)",
                 DEPTH, WIDTH, address, rdata, expected_rdata, expected_known);
      end
    end
  endtask

  task automatic random_traffic(int cycles);
    int address;
    logic [WIDTH-1:0] mask;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      address = $urandom_range(0, DEPTH - 1);
      mask = $urandom_range(0, 1) != 0 ? '1 : random_word();
      case ($urandom_range(
          0, 4
      ))
        0, 1: drive(1'b1, 1'b1, address, mask, random_word());
        2, 3: drive(1'b1, 1'b0, address, random_word(), random_word());
        default: drive(1'b0, 1'($urandom_range(0, 1)), address, mask, random_word());
      endcase
      if (cycle > 0 && cycle % 10000 == 0) begin
        $display("[ram_1p %0dx%0d] %0d cycles, %0d reads, %0d writes", DEPTH, WIDTH, cycle, reads,
                 writes);
      end
    end
  endtask

  task automatic run(int cycles);
    logic [WIDTH-1:0] saved[DEPTH];
    int kept;
    longint edges;

    // Count the macro models under this wrapper
    if (tb_common_pkg::wrong_macro_count(
            $sformatf("ram_1p %0dx%0d", DEPTH, WIDTH), prefix, ON_MACROS ? MACROS : 0
        ))
      errors++;

    $display("[ram_1p %0dx%0d] fill, %0d random cycles, sleep", DEPTH, WIDTH, cycles);
    for (int address = 0; address < DEPTH; address++) known[address] = '0;

    // Fill every word, then mix reads, masked writes and idle cycles
    for (int address = 0; address < DEPTH; address++) begin
      drive(1'b1, 1'b1, address, '1, random_word());
    end
    random_traffic(cycles);

    // Sleep, checking that rdata holds, then read every word back
    saved = model;
    sleep = 1'b1;
    @(negedge clk);
    edges = tb_common_pkg::edges_under(prefix);
    repeat (5) drive(1'b0, 1'b0, 0, '0, '0);
    if (tb_common_pkg::edges_under(prefix) != edges) begin
      errors++;
      $display("ERROR [ram_1p %0dx%0d] macro clock ran while asleep", DEPTH, WIDTH);
    end
    sleep = 1'b0;
    for (int address = 0; address < DEPTH; address++) known[address] = '0;
    expected_known = '0;
    kept = 0;
    for (int address = 0; address < DEPTH; address++) begin
      drive(1'b1, 1'b0, address, '0, '0);
      if (rdata === saved[address]) kept++;
    end
    $display("[ram_1p %0dx%0d] %0d of %0d words unchanged after sleep", DEPTH, WIDTH, kept, DEPTH);
    if (CONTENTS_LOST && kept > DEPTH / 8) begin
      errors++;
      $display("ERROR [ram_1p %0dx%0d] contents survived sleep", DEPTH, WIDTH);
    end

    // Write and read again after the wake
    random_traffic(cycles / 4);
    $display("[ram_1p %0dx%0d] done, %0d reads, %0d writes, %0d errors", DEPTH, WIDTH, reads,
             writes, errors);
  endtask

endmodule

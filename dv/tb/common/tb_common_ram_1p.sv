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

  localparam string KIND = "ram_1p";

  logic                  sleep = 1'b0;
  logic                  en = 1'b0;
  logic                  we = 1'b0;
  logic [ADDR_WIDTH-1:0] addr = '0;
  logic [     WIDTH-1:0] wmask = '0;
  logic [     WIDTH-1:0] wdata = '0;
  logic [     WIDTH-1:0] rdata;

  snp_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_dut (
      .clk  (clk),
      .test_en(1'b0),
      .sleep(sleep),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wmask(wmask),
      .wdata(wdata),
      .rdata(rdata)
  );

  `include "tb_common_ram_checks.svh"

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
    check_read("rdata", address, rdata);
  endtask

  task automatic drive_idle();
    drive(1'b0, 1'b0, 0, '0, '0);
  endtask

  task automatic drive_write(int address, logic [WIDTH-1:0] mask, logic [WIDTH-1:0] data);
    drive(1'b1, 1'b1, address, mask, data);
  endtask

  task automatic drive_read(int address, output logic [WIDTH-1:0] data);
    drive(1'b1, 1'b0, address, '0, '0);
    data = rdata;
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
        $display("[%s] %0d cycles, %0d reads, %0d writes", label, cycle, reads, writes);
      end
    end
  endtask

  task automatic run(int cycles);
    check_macro_count();
    $display("[%s] fill, %0d random cycles, sleep", label, cycles);

    // Fill every word, then mix reads, masked writes and idle cycles
    fill();
    random_traffic(cycles);
    sleep_and_read_back();

    // Write and read again after the wake
    random_traffic(cycles / 4);
    $display("[%s] done, %0d reads, %0d writes, %0d errors", label, reads, writes, errors);
  endtask

endmodule

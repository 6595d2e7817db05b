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

  localparam string KIND = "ram_2p";

  logic                  sleep = 1'b0;
  logic                  wr_en = 1'b0;
  logic [ADDR_WIDTH-1:0] wr_addr = '0;
  logic [     WIDTH-1:0] wr_mask = '0;
  logic [     WIDTH-1:0] wr_data = '0;
  logic                  rd_en = 1'b0;
  logic [ADDR_WIDTH-1:0] rd_addr = '0;
  logic [     WIDTH-1:0] rd_data;
  int                    collisions = 0;

  snp_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_dut (
      .clk    (clk),
      .test_en(1'b0),
      .sleep  (sleep),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_mask(wr_mask),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  `include "tb_common_ram_checks.svh"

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
    check_read("rd_data", read_address, rd_data);
  endtask

  task automatic drive_idle();
    drive(1'b0, 0, '0, '0, 1'b0, 0);
  endtask

  task automatic drive_write(int address, logic [WIDTH-1:0] mask, logic [WIDTH-1:0] data);
    drive(1'b1, address, mask, data, 1'b0, 0);
  endtask

  task automatic drive_read(int address, output logic [WIDTH-1:0] data);
    drive(1'b0, 0, '0, '0, 1'b1, address);
    data = rd_data;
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
        $display("[%s] %0d cycles, %0d reads, %0d writes, %0d same-address", label, cycle, reads,
                 writes, collisions);
      end
    end
  endtask

  task automatic run(int cycles);
    logic [WIDTH-1:0] first;

    check_macro_count();
    $display("[%s] fill, %0d random cycles, sleep", label, cycles);
    fill();

    // Write and read one address in the same cycle, then read it again
    first = model[DEPTH-1];
    drive(1'b1, DEPTH - 1, '1, ~first, 1'b1, DEPTH - 1);
    if (rd_data !== first) begin
      errors++;
      $display("ERROR [%s] same-address read returned %h, old data %h", label, rd_data, first);
    end
    drive(1'b0, 0, '0, '0, 1'b1, DEPTH - 1);
    if (rd_data !== ~first) begin
      errors++;
      $display("ERROR [%s] read after write returned %h, expected %h", label, rd_data, ~first);
    end

    random_traffic(cycles);
    sleep_and_read_back();

    random_traffic(cycles / 4);
    if (collisions == 0) begin
      errors++;
      $display("ERROR [%s] no same-address cycle was run", label);
    end
    $display("[%s] done, %0d reads, %0d writes, %0d same-address, %0d errors", label, reads,
             writes, collisions, errors);
  endtask

endmodule

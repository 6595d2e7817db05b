// RAM macro selection bench

`timescale 1ns / 100ps

module tb_common_ram_shapes (
    input logic clk
);

  // Depth, width, then the expected macro depth, macro width, rows and columns
  // (zero rows for flops). At least one size selects each macro shape, and
  // 241 x 17 and the last size sit just above and at the flop limit.
  localparam int SIZES_1P = 17;
  localparam logic [0:SIZES_1P-1][0:5][15:0] SHAPES_1P = '{
      '{26, 158, 64, 64, 1, 3},
      '{129, 32, 256, 32, 1, 1},
      '{65, 64, 256, 64, 1, 1},
      '{257, 16, 512, 16, 1, 1},
      '{257, 17, 512, 32, 1, 1},
      '{257, 33, 512, 64, 1, 1},
      '{300, 128, 512, 64, 1, 2},
      '{513, 8, 1024, 8, 1, 1},
      '{513, 9, 1024, 16, 1, 1},
      '{513, 17, 1024, 32, 1, 1},
      '{513, 33, 1024, 64, 1, 1},
      '{2048, 64, 2048, 64, 1, 1},
      '{4200, 64, 2048, 64, 3, 1},
      '{1025, 4, 4096, 8, 1, 1},
      '{1025, 9, 4096, 16, 1, 1},
      '{241, 17, 256, 32, 1, 1},
      '{64, 64, 0, 0, 0, 0}
  };
  localparam int SIZES_2P = 9;
  localparam logic [0:SIZES_2P-1][0:5][15:0] SHAPES_2P = '{
      '{26, 158, 256, 32, 1, 5},
      '{257, 16, 512, 16, 1, 1},
      '{257, 17, 512, 32, 1, 1},
      '{300, 48, 512, 32, 1, 2},
      '{513, 8, 1024, 16, 1, 1},
      '{513, 17, 1024, 32, 1, 1},
      '{1500, 20, 1024, 32, 2, 1},
      '{241, 17, 256, 32, 1, 1},
      '{128, 32, 0, 0, 0, 0}
  };

  logic start = 1'b0;
  int   errors = 0;
  int   checked = 0;

  // Compare the macro models under one wrapper with the expected tiling
  task automatic compare(string name, string prefix, int depth, int width, bit use_macro,
                         logic [0:5][15:0] expected);
    bit on_macros;
    bit bad;
    string probe;
    on_macros = tb_common_pkg::MACRO_VIEW && expected[4] > 0;
    checked++;
    bad = use_macro != on_macros;
    if (tb_common_pkg::macros_under(prefix) != (on_macros ? expected[4] * expected[5] : 0)) begin
      bad = 1;
    end
    for (int row = 0; row < expected[4] && on_macros; row++) begin
      for (int column = 0; column < expected[5]; column++) begin
        probe =
            $sformatf("%sg_macro.g_row[%0d].g_column[%0d].u_macro.u_probe", prefix, row, column);
        if (!tb_common_pkg::macro_depth.exists(probe)) bad = 1;
        else if (tb_common_pkg::macro_depth[probe] != expected[2]) bad = 1;
        else if (tb_common_pkg::macro_width[probe] != expected[3]) bad = 1;
      end
    end
    if (bad) begin
      errors++;
      $display("ERROR [%s] %0d x %0d: macro use %0b with %0d macros, expected %0d x %0d of %0dx%0d",
               name, depth, width, use_macro, tb_common_pkg::macros_under(prefix), expected[4],
               expected[5], expected[2], expected[3]);
    end else if (on_macros) begin
      $display("[%s] %0d x %0d: %0d x %0d macros of %0dx%0d", name, depth, width, expected[4],
               expected[5], expected[2], expected[3]);
    end else begin
      $display("[%s] %0d x %0d: flops", name, depth, width);
    end
  endtask

  for (genvar size = 0; size < SIZES_1P; size++) begin : g_1p
    localparam int DEPTH = int'(SHAPES_1P[size][0]);
    localparam int WIDTH = int'(SHAPES_1P[size][1]);
    localparam int ADDR_WIDTH = $clog2(DEPTH);
    logic [WIDTH-1:0] rdata;

    snp_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .ADDR_WIDTH(ADDR_WIDTH)
    ) u_ram (
        .clk  (clk),
        .test_en(1'b0),
        .sleep(1'b0),
        .en   (1'b0),
        .we   (1'b0),
        .addr ('0),
        .wmask('0),
        .wdata('0),
        .rdata(rdata)
    );

    always @(posedge start) begin
      compare("ram_1p shape", $sformatf("%m.u_ram."), DEPTH, WIDTH, u_ram.USE_MACRO,
              SHAPES_1P[size]);
    end
  end

  for (genvar size = 0; size < SIZES_2P; size++) begin : g_2p
    localparam int DEPTH = int'(SHAPES_2P[size][0]);
    localparam int WIDTH = int'(SHAPES_2P[size][1]);
    localparam int ADDR_WIDTH = $clog2(DEPTH);
    logic [WIDTH-1:0] rd_data;

    snp_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .ADDR_WIDTH(ADDR_WIDTH)
    ) u_ram (
        .clk    (clk),
        .test_en(1'b0),
        .sleep  (1'b0),
        .wr_en  (1'b0),
        .wr_addr('0),
        .wr_mask('0),
        .wr_data('0),
        .rd_en  (1'b0),
        .rd_addr('0),
        .rd_data(rd_data)
    );

    always @(posedge start) begin
      compare("ram_2p shape", $sformatf("%m.u_ram."), DEPTH, WIDTH, u_ram.USE_MACRO,
              SHAPES_2P[size]);
    end
  end

  task automatic run();
    $display("[ram shapes] %0d single-port and %0d two-port sizes", SIZES_1P, SIZES_2P);
    start = 1'b1;
    repeat (2) @(posedge clk);
    if (checked != SIZES_1P + SIZES_2P) begin
      errors++;
      $display("ERROR [ram shapes] %0d of %0d sizes checked", checked, SIZES_1P + SIZES_2P);
    end
    $display("[ram shapes] done, %0d errors", errors);
  endtask

endmodule

// Single-port RAM wrapper

module snp_ram_1p #(
    parameter DEPTH = 1024,
    parameter WIDTH = 64,
    parameter ADDR_WIDTH = 10
) (
    input  wire                  clk,
    input  wire                  sleep,
    input  wire                  en,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] addr,
    input  wire [     WIDTH-1:0] wmask,
    input  wire [     WIDTH-1:0] wdata,
    output wire [     WIDTH-1:0] rdata
);

  // Arrays up to this size stay in flops
  localparam integer FLOP_BITS_MAX = 4096;
  localparam integer MACRO_COUNT = 13;

  // Macro shapes, in the order listed in snp_ram_1p_macro
  function integer macro_depth;
    input integer index;
    begin
      if (index == 0) macro_depth = 64;
      else if (index <= 2) macro_depth = 256;
      else if (index <= 5) macro_depth = 512;
      else if (index <= 9) macro_depth = 1024;
      else if (index == 10) macro_depth = 2048;
      else macro_depth = 4096;
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0, 2, 5, 9, 10: macro_width = 64;
        1, 4, 8: macro_width = 32;
        3, 7, 12: macro_width = 16;
        default: macro_width = 8;
      endcase
    end
  endfunction

  `include "snp_ram_tiling.vh"

  localparam USE_MACRO = MACROS_PRESENT && DEPTH * WIDTH > FLOP_BITS_MAX;

  // Tile with the shape that best_macro picks, for example two 512x64 macros
  // side by side for 300 x 128 and two 2048x64 macros stacked for 3000 x 40
  generate
    if (USE_MACRO) begin : g_macro
      localparam integer SHAPE = best_macro(DEPTH, WIDTH);
      localparam integer MACRO_DEPTH = macro_depth(SHAPE);
      localparam integer MACRO_WIDTH = macro_width(SHAPE);
      localparam integer MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
      localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam integer ROW_WIDTH = ROWS > 1 ? $clog2(ROWS) : 1;
      localparam integer PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
      localparam integer PAD_WIDTH = PADDED_WIDTH - WIDTH;

      wire                                   gclk;
      wire [               PADDED_WIDTH-1:0] padded_wmask;
      wire [               PADDED_WIDTH-1:0] padded_wdata;
      wire [               PADDED_WIDTH-1:0] row_rdata    [0:ROWS-1];
      wire [ADDR_WIDTH+MACRO_ADDR_WIDTH-1:0] wide_addr;
      wire [           MACRO_ADDR_WIDTH-1:0] macro_addr;
      wire [                 ADDR_WIDTH-1:0] row;
      reg  [                  ROW_WIDTH-1:0] row_s1;

      // Stop the macro clock while asleep, because the macros have no power-down pin
      snp_clk_gate u_clk_gate (
          .clk    (clk),
          .en     (~sleep),
          .test_en(1'b0),
          .gclk   (gclk)
      );

      // Pad to whole macros, padding bits never written
      if (PAD_WIDTH > 0) begin : g_pad
        assign padded_wmask = {{PAD_WIDTH{1'b0}}, wmask};
        assign padded_wdata = {{PAD_WIDTH{1'b0}}, wdata};
      end else begin : g_no_pad
        assign padded_wmask = wmask;
        assign padded_wdata = wdata;
      end

      // Split the address into row and macro word
      assign wide_addr = {{MACRO_ADDR_WIDTH{1'b0}}, addr};
      assign macro_addr = wide_addr[MACRO_ADDR_WIDTH-1:0];
      assign row = wide_addr[ADDR_WIDTH+MACRO_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];

      // Remember which row the last read used
      always @(posedge clk) begin
        if (en && !sleep && !we) begin
          row_s1 <= row[ROW_WIDTH-1:0];
        end
      end

      genvar row_index;
      genvar column;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          snp_ram_1p_macro #(
              .DEPTH(MACRO_DEPTH),
              .WIDTH(MACRO_WIDTH),
              .ADDR_WIDTH(MACRO_ADDR_WIDTH)
          ) u_macro (
              .clk  (gclk),
              .en   (en && !sleep && row == row_index),
              .we   (we),
              .addr (macro_addr),
              .wmask(padded_wmask[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wdata(padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata(row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      assign rdata = row_rdata[row_s1][WIDTH-1:0];
    end else begin : g_array
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] array_rdata;

`ifndef SYNTHESIS
      reg     sleep_q;
      integer word;
`endif

      always @(posedge clk) begin
        if (en && !sleep) begin
          if (we) begin
            memory[addr] <= (memory[addr] & ~wmask) | (wdata & wmask);
          end else begin
            array_rdata <= memory[addr];
          end
        end

`ifndef SYNTHESIS
        // Lose the contents on entry to sleep so that no reader can rely on them
        sleep_q <= sleep;
        if (sleep && !sleep_q) begin
          for (word = 0; word < DEPTH; word = word + 1) begin
            memory[word] <= {WIDTH{1'bx}};
          end
        end
`endif
      end

      assign rdata = array_rdata;
    end
  endgenerate

endmodule

// Single-port RAM wrapper

module snp_ram_1p #(
    parameter DEPTH = 1024,
    parameter WIDTH = 64,
    parameter ADDR_WIDTH = 10
) (
    input  wire                  clk,
    input  wire                  test_en,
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
  localparam USE_WORDS = DEPTH * WIDTH <= FLOP_BITS_MAX;

  // Gate enable of the written word, or of the accessed macro row
  wire memory_gate_en;
  wire [DEPTH-1:0] word_gate_en;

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

      wire [               PADDED_WIDTH-1:0] padded_wmask;
      wire [               PADDED_WIDTH-1:0] padded_wdata;
      wire [               PADDED_WIDTH-1:0] row_rdata    [0:ROWS-1];
      wire [ADDR_WIDTH+MACRO_ADDR_WIDTH-1:0] wide_addr;
      wire [           MACRO_ADDR_WIDTH-1:0] macro_addr;
      wire [                 ADDR_WIDTH-1:0] row;
      reg  [                  ROW_WIDTH-1:0] row_s1;

      assign memory_gate_en = en && !sleep;
      assign word_gate_en   = {DEPTH{memory_gate_en}};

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
        wire row_access = en && !sleep && row == row_index;
        wire row_clk;

        // Clock a row of macros only in its access cycles
        snp_clk_gate u_gate_row (
            .clk    (clk),
            .en     (row_access),
            .test_en(test_en),
            .gclk   (row_clk)
        );

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          snp_ram_1p_macro #(
              .DEPTH(MACRO_DEPTH),
              .WIDTH(MACRO_WIDTH),
              .ADDR_WIDTH(MACRO_ADDR_WIDTH)
          ) u_macro (
              .clk  (row_clk),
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
    end else if (USE_WORDS) begin : g_words
      wire             read_clk;
      wire             word_open_all;
      wire [WIDTH-1:0] memory        [0:DEPTH-1];
      reg  [WIDTH-1:0] array_rdata;

`ifndef SYNTHESIS
      reg sleep_q;

      always @(posedge clk) begin
        sleep_q <= sleep;
      end

      // Open every word on entry to sleep, for the loss of contents below
      assign word_open_all = sleep && !sleep_q;
`else
      assign word_open_all = 1'b0;
`endif

      assign memory_gate_en = word_gate_en[addr];

      // Clock only the word that is written
      genvar word;
      for (word = 0; word < DEPTH; word = word + 1) begin : g_word
        wire             word_write = en && we && !sleep && addr == word;
        wire             word_clk;
        reg  [WIDTH-1:0] word_data;

        assign word_gate_en[word] = word_write || word_open_all;

        snp_clk_gate u_gate_word (
            .clk    (clk),
            .en     (word_gate_en[word]),
            .test_en(test_en),
            .gclk   (word_clk)
        );

        always @(posedge word_clk) begin
`ifndef SYNTHESIS
          // Lose the contents on entry to sleep so that no reader can rely on them
          if (word_open_all) begin
            word_data <= {WIDTH{1'bx}};
          end else begin
            word_data <= (word_data & ~wmask) | (wdata & wmask);
          end
`else
          word_data <= (word_data & ~wmask) | (wdata & wmask);
`endif
        end

        assign memory[word] = word_data;
      end

      // Clock the read data only on a read
      snp_clk_gate u_gate_read (
          .clk    (clk),
          .en     (en && !we && !sleep),
          .test_en(test_en),
          .gclk   (read_clk)
      );

      always @(posedge read_clk) begin
        array_rdata <= memory[addr];
      end

      assign rdata = array_rdata;
    end else begin : g_array
      // Stand in for the macros in a simulation without their models
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] array_rdata;

      assign memory_gate_en = !sleep;
      assign word_gate_en   = {DEPTH{memory_gate_en}};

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

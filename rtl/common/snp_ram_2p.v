// Two-port RAM wrapper

module snp_ram_2p #(
    parameter DEPTH = 512,
    parameter WIDTH = 32,
    parameter ADDR_WIDTH = 9
) (
    input  wire                  clk,
    input  wire                  test_en,
    input  wire                  sleep,
    input  wire                  wr_en,
    input  wire [ADDR_WIDTH-1:0] wr_addr,
    input  wire [     WIDTH-1:0] wr_mask,
    input  wire [     WIDTH-1:0] wr_data,
    input  wire                  rd_en,
    input  wire [ADDR_WIDTH-1:0] rd_addr,
    output wire [     WIDTH-1:0] rd_data
);

  // Arrays up to this size stay in flops
  localparam integer FLOP_BITS_MAX = 4096;
  localparam integer MACRO_COUNT = 5;

  // Macro shapes, in the order listed in snp_ram_2p_macro
  function integer macro_depth;
    input integer index;
    begin
      if (index == 0) macro_depth = 256;
      else if (index <= 2) macro_depth = 512;
      else macro_depth = 1024;
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        1, 3: macro_width = 16;
        default: macro_width = 32;
      endcase
    end
  endfunction

  `include "snp_ram_tiling.vh"

  localparam USE_MACRO = MACROS_PRESENT && DEPTH * WIDTH > FLOP_BITS_MAX;
  localparam USE_WORDS = DEPTH * WIDTH <= FLOP_BITS_MAX;

  // Gate enable of the written word, or of the array or macro clock
  wire memory_gate_en;
  wire [DEPTH-1:0] word_gate_en;

  // A read and a write of one address in the same cycle return the old data
  // from the flops and the simulation model. The macros have no collision
  // handling, so on silicon that read returns undefined data.

  // Tile with the shape that best_macro picks, for example two 512x32 macros
  // side by side for 300 x 48 and two 1024x32 macros stacked for 1500 x 20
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

      wire [               PADDED_WIDTH-1:0] padded_mask;
      wire [               PADDED_WIDTH-1:0] padded_data;
      wire [               PADDED_WIDTH-1:0] row_rd_data   [0:ROWS-1];
      wire [ADDR_WIDTH+MACRO_ADDR_WIDTH-1:0] wide_wr_addr;
      wire [ADDR_WIDTH+MACRO_ADDR_WIDTH-1:0] wide_rd_addr;
      wire [           MACRO_ADDR_WIDTH-1:0] macro_wr_addr;
      wire [           MACRO_ADDR_WIDTH-1:0] macro_rd_addr;
      wire [                 ADDR_WIDTH-1:0] wr_row;
      wire [                 ADDR_WIDTH-1:0] rd_row;
      reg  [                  ROW_WIDTH-1:0] rd_row_s1;

      assign memory_gate_en = (wr_en || rd_en) && !sleep;
      assign word_gate_en   = {DEPTH{memory_gate_en}};

      // Pad to whole macros, padding bits never written
      if (PAD_WIDTH > 0) begin : g_pad
        assign padded_mask = {{PAD_WIDTH{1'b0}}, wr_mask};
        assign padded_data = {{PAD_WIDTH{1'b0}}, wr_data};
      end else begin : g_no_pad
        assign padded_mask = wr_mask;
        assign padded_data = wr_data;
      end

      // Split the addresses into row and macro word
      assign wide_wr_addr = {{MACRO_ADDR_WIDTH{1'b0}}, wr_addr};
      assign wide_rd_addr = {{MACRO_ADDR_WIDTH{1'b0}}, rd_addr};
      assign macro_wr_addr = wide_wr_addr[MACRO_ADDR_WIDTH-1:0];
      assign macro_rd_addr = wide_rd_addr[MACRO_ADDR_WIDTH-1:0];
      assign wr_row = wide_wr_addr[ADDR_WIDTH+MACRO_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      assign rd_row = wide_rd_addr[ADDR_WIDTH+MACRO_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];

      // Remember which row the last read used
      always @(posedge clk) begin
        if (rd_en && !sleep) begin
          rd_row_s1 <= rd_row[ROW_WIDTH-1:0];
        end
      end

      genvar row_index;
      genvar column;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        wire row_write = wr_en && !sleep && wr_row == row_index;
        wire row_read = rd_en && !sleep && rd_row == row_index;
        wire row_clk;

        // Clock a row of macros only in its access cycles
        snp_clk_gate u_gate_row (
            .clk    (clk),
            .en     (row_write || row_read),
            .test_en(test_en),
            .gclk   (row_clk)
        );

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          snp_ram_2p_macro #(
              .DEPTH(MACRO_DEPTH),
              .WIDTH(MACRO_WIDTH),
              .ADDR_WIDTH(MACRO_ADDR_WIDTH)
          ) u_macro (
              .clk    (row_clk),
              .wr_en  (row_write),
              .wr_addr(macro_wr_addr),
              .wr_mask(padded_mask[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wr_data(padded_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_en  (row_read),
              .rd_addr(macro_rd_addr),
              .rd_data(row_rd_data[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      assign rd_data = row_rd_data[rd_row_s1][WIDTH-1:0];
    end else if (USE_WORDS) begin : g_words
      wire             read_clk;
      wire             word_open_all;
      wire [WIDTH-1:0] memory        [0:DEPTH-1];
      reg  [WIDTH-1:0] array_rd_data;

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

      assign memory_gate_en = word_gate_en[wr_addr];

      // Clock only the word that is written
      genvar word;
      for (word = 0; word < DEPTH; word = word + 1) begin : g_word
        wire             word_write = wr_en && !sleep && wr_addr == word;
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
            word_data <= (word_data & ~wr_mask) | (wr_data & wr_mask);
          end
`else
          word_data <= (word_data & ~wr_mask) | (wr_data & wr_mask);
`endif
        end

        assign memory[word] = word_data;
      end

      // Clock the read data only on a read
      snp_clk_gate u_gate_read (
          .clk    (clk),
          .en     (rd_en && !sleep),
          .test_en(test_en),
          .gclk   (read_clk)
      );

      always @(posedge read_clk) begin
        array_rd_data <= memory[rd_addr];
      end

      assign rd_data = array_rd_data;
    end else begin : g_array
      // Stand in for the macros in a simulation without their models
      reg [WIDTH-1:0] memory        [0:DEPTH-1];
      reg [WIDTH-1:0] array_rd_data;

`ifndef SYNTHESIS
      reg     sleep_q;
      integer word;
`endif

      assign memory_gate_en = !sleep;
      assign word_gate_en   = {DEPTH{memory_gate_en}};

      always @(posedge clk) begin
        if (wr_en && !sleep) begin
          memory[wr_addr] <= (memory[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
        end
        if (rd_en && !sleep) begin
          array_rd_data <= memory[rd_addr];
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

      assign rd_data = array_rd_data;
    end
  endgenerate

endmodule

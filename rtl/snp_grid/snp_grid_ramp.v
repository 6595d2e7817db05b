// Grid delay ramp table

module snp_grid_ramp (
    input  wire        clk,
    input  wire        test_en,
    input  wire        seq_grid_ramp_valid,
    input  wire        seq_grid_ramp_bank,
    input  wire [ 3:0] seq_grid_ramp_sym,
    input  wire [21:0] seq_grid_ramp_delay,
    input  wire        grid_ramp_bank,
    input  wire [ 3:0] grid_ramp_sym,
    output wire [21:0] grid_ramp_delay,
    input  wire        chest_trk_bank,
    input  wire [ 3:0] chest_trk_sym,
    output wire [21:0] grid_trk_ramp
);

  `include "snp_defs.vh"
  `include "snp_grid_map.vh"

  localparam integer WORDS = SNP_BANKS * SNP_SYMBOLS;
  localparam integer INDEX_W = 5;
  localparam [INDEX_W-1:0] BANK_STRIDE = SNP_SYMBOLS[INDEX_W-1:0];

  // Word of a bank and symbol, symbols of bank 1 after those of bank 0
  function [INDEX_W-1:0] ramp_index;
    input bank;
    input [3:0] sym;
    begin
      ramp_index = {1'b0, sym} + (bank ? BANK_STRIDE : {INDEX_W{1'b0}});
    end
  endfunction

  wire [INDEX_W-1:0] write_index = ramp_index(seq_grid_ramp_bank, seq_grid_ramp_sym);
  wire [INDEX_W-1:0] read_index = ramp_index(grid_ramp_bank, grid_ramp_sym);
  wire [INDEX_W-1:0] trk_index = ramp_index(chest_trk_bank, chest_trk_sym);
  wire [SNP_GRID_RAMP_W-1:0] ramp_table[0:WORDS-1];

  // Clock only the word that a request writes
  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      wire                       word_load = seq_grid_ramp_valid && write_index == word;
      wire                       word_clk;
      reg  [SNP_GRID_RAMP_W-1:0] word_delay;

      snp_clk_gate u_gate_word (
          .clk    (clk),
          .en     (word_load),
          .test_en(test_en),
          .gclk   (word_clk)
      );

      always @(posedge word_clk) word_delay <= seq_grid_ramp_delay;

      assign ramp_table[word] = word_delay;
    end
  endgenerate

  assign grid_ramp_delay = ramp_table[read_index];
  assign grid_trk_ramp   = ramp_table[trk_index];

endmodule

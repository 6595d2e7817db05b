// Grid bank placement of a symbol

// Delay ramp of a symbol, signed, 2^-16 samples
localparam integer SNP_GRID_RAMP_W = 22;
localparam integer SNP_GRID_RAMP_FRAC = 16;

// Macro of a symbol, symbol l on macro l mod 5
function [2:0] sym_macro;
  input [3:0] sym;
  begin
    if (sym >= 4'd10) begin
      sym_macro = sym[2:0] - 3'd2;
    end else if (sym >= 4'd5) begin
      sym_macro = sym[2:0] - 3'd5;
    end else begin
      sym_macro = sym[2:0];
    end
  end
endfunction

// First row of a symbol, 300 rows for each round of five
function [9:0] sym_row_base;
  input [3:0] sym;
  begin
    if (sym >= 4'd10) begin
      sym_row_base = 10'd600;
    end else if (sym >= 4'd5) begin
      sym_row_base = 10'd300;
    end else begin
      sym_row_base = 10'd0;
    end
  end
endfunction

// Packed search slots of one bank, 240 SSB subcarriers each
localparam integer SNP_GRID_SEARCH_SLOTS = 16;
localparam integer SNP_GRID_SEARCH_SC = 240;
localparam integer SNP_GRID_SEARCH_SC_FIRST = 30;
localparam integer SNP_GRID_SEARCH_SYM0 = 2;

// Macro of a search slot, slot s on macro s mod 5
function [2:0] search_macro;
  input [3:0] slot;
  begin
    if (slot >= 4'd15) begin
      search_macro = 3'd0;
    end else if (slot >= 4'd10) begin
      search_macro = slot[2:0] - 3'd2;
    end else if (slot >= 4'd5) begin
      search_macro = slot[2:0] - 3'd5;
    end else begin
      search_macro = slot[2:0];
    end
  end
endfunction

// First row of a search slot, 240 rows for each round of five
function [9:0] search_row_base;
  input [3:0] slot;
  begin
    if (slot >= 4'd15) begin
      search_row_base = 10'd720;
    end else if (slot >= 4'd10) begin
      search_row_base = 10'd480;
    end else if (slot >= 4'd5) begin
      search_row_base = 10'd240;
    end else begin
      search_row_base = 10'd0;
    end
  end
endfunction

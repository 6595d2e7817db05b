// Grid read arbitration and return path

module snp_grid_read (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         seq_srst,
    input  wire         chest_grid_req,
    input  wire         chest_grid_bank,
    input  wire [  3:0] chest_grid_sym,
    input  wire [  8:0] chest_grid_sc,
    input  wire         sss_grid_req,
    input  wire         sss_grid_bank,
    input  wire [  3:0] sss_grid_sym,
    input  wire [  8:0] sss_grid_sc,
    input  wire         eq_grid_req,
    input  wire         eq_grid_bank,
    input  wire [  3:0] eq_grid_sym,
    input  wire [  8:0] eq_grid_sc,
    input  wire         grid_wnext_valid,
    input  wire         grid_wnext_bank,
    input  wire [  2:0] grid_wnext_macro,
    input  wire [335:0] grid_exp_flat,
    input  wire [ 27:0] grid_overrun_flags,
    input  wire [639:0] grid_ram_rdata,
    output wire         grid_chest_gnt,
    output wire         grid_sss_gnt,
    output wire         grid_eq_gnt,
    output reg  [  9:0] grid_rd_en,
    output reg  [ 99:0] grid_rd_addr,
    output reg          grid_chest_rvalid,
    output reg  [ 63:0] grid_chest_rdata,
    output reg  [  5:0] grid_chest_rexp0,
    output reg  [  5:0] grid_chest_rexp1,
    output reg          grid_chest_rflag,
    output reg          grid_sss_rvalid,
    output reg  [ 63:0] grid_sss_rdata,
    output reg  [  5:0] grid_sss_rexp0,
    output reg  [  5:0] grid_sss_rexp1,
    output reg          grid_sss_rflag,
    output reg          grid_eq_rvalid,
    output reg  [ 63:0] grid_eq_rdata,
    output reg  [  5:0] grid_eq_rexp0,
    output reg  [  5:0] grid_eq_rexp1,
    output reg          grid_eq_rflag,
    output wire         grid_read_busy
);

  `include "snp_defs.vh"

  localparam integer READERS = 3;
  localparam integer CHEST = 0;
  localparam integer SSS = 1;
  localparam integer EQ = 2;
  localparam integer MACROS = SNP_BANKS * SNP_GRID_MACROS;
  localparam integer MACRO_INDEX_W = 4;

  // Macro and row of a symbol
  `include "snp_grid_map.vh"

  // Macros are numbered bank by bank
  function [MACRO_INDEX_W-1:0] macro_index;
    input bank;
    input [2:0] macro_in_bank;
    begin
      macro_index = bank ? {1'b0, macro_in_bank} + 4'd5 : {1'b0, macro_in_bank};
    end
  endfunction

  // Symbol slot of the flags, bank by bank
  function [4:0] slot_index;
    input bank;
    input [3:0] sym;
    begin
      slot_index = bank ? {1'b0, sym} + 5'd14 : {1'b0, sym};
    end
  endfunction

  // Gather the readers
  wire                     grid_req   [0:READERS-1];
  wire                     grid_bank  [0:READERS-1];
  wire [    SNP_SYM_W-1:0] grid_sym   [0:READERS-1];
  wire [     SNP_SC_W-1:0] grid_sc    [0:READERS-1];
  wire [MACRO_INDEX_W-1:0] grid_target[0:READERS-1];
  wire                     grid_gnt   [0:READERS-1];

  assign grid_req[CHEST]  = chest_grid_req;
  assign grid_bank[CHEST] = chest_grid_bank;
  assign grid_sym[CHEST]  = chest_grid_sym;
  assign grid_sc[CHEST]   = chest_grid_sc;
  assign grid_req[SSS]    = sss_grid_req;
  assign grid_bank[SSS]   = sss_grid_bank;
  assign grid_sym[SSS]    = sss_grid_sym;
  assign grid_sc[SSS]     = sss_grid_sc;
  assign grid_req[EQ]     = eq_grid_req;
  assign grid_bank[EQ]    = eq_grid_bank;
  assign grid_sym[EQ]     = eq_grid_sym;
  assign grid_sc[EQ]      = eq_grid_sc;

  // Writes win, then readers in fixed order, one grant per macro
  wire [MACRO_INDEX_W-1:0] grid_write_target = macro_index(grid_wnext_bank, grid_wnext_macro);
  genvar reader;

  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_reader
      assign grid_target[reader] = macro_index(grid_bank[reader], sym_macro(grid_sym[reader]));
    end
  endgenerate

  wire grid_write_hit_chest = grid_wnext_valid && grid_write_target == grid_target[CHEST];
  wire grid_write_hit_sss = grid_wnext_valid && grid_write_target == grid_target[SSS];
  wire grid_write_hit_eq = grid_wnext_valid && grid_write_target == grid_target[EQ];
  wire grid_chest_over_sss = grid_req[CHEST] && grid_target[CHEST] == grid_target[SSS];
  wire grid_chest_over_eq = grid_req[CHEST] && grid_target[CHEST] == grid_target[EQ];
  wire grid_sss_over_eq = grid_req[SSS] && grid_target[SSS] == grid_target[EQ];

  assign grid_gnt[CHEST] = grid_req[CHEST] && !seq_srst && !grid_write_hit_chest;
  assign grid_gnt[SSS] = grid_req[SSS] && !seq_srst && !grid_write_hit_sss && !grid_chest_over_sss;
  assign grid_gnt[EQ]    = grid_req[EQ] && !seq_srst && !grid_write_hit_eq && !grid_chest_over_eq && !grid_sss_over_eq;
  assign grid_chest_gnt = grid_gnt[CHEST];
  assign grid_sss_gnt = grid_gnt[SSS];
  assign grid_eq_gnt = grid_gnt[EQ];

  // Register the granted reads
  reg                     grid_valid_r1 [0:READERS-1];
  reg [MACRO_INDEX_W-1:0] grid_target_r1[0:READERS-1];
  reg [             11:0] grid_exp_r1   [0:READERS-1];
  reg                     grid_flag_r1  [0:READERS-1];
  reg [              9:0] grid_row_r1   [0:READERS-1];

  always @(posedge clk or negedge rst_n) begin : flag_grants
    integer index;
    if (!rst_n) begin
      for (index = 0; index < READERS; index = index + 1) begin
        grid_valid_r1[index] <= 1'b0;
      end
    end else begin
      for (index = 0; index < READERS; index = index + 1) begin
        grid_valid_r1[index] <= grid_gnt[index];
      end
    end
  end

  always @(posedge clk) begin : capture_requests
    integer index;
    for (index = 0; index < READERS; index = index + 1) begin
      if (grid_gnt[index]) begin
        grid_target_r1[index] <= grid_target[index];
        grid_row_r1[index] <= sym_row_base(grid_sym[index]) + {1'b0, grid_sc[index]};
        grid_exp_r1[index] <= grid_exp_flat[12*slot_index(grid_bank[index], grid_sym[index])+:12];
        grid_flag_r1[index] <= grid_overrun_flags[slot_index(grid_bank[index], grid_sym[index])];
      end
    end
  end

  // Drive each macro from its granted reader
  always @(*) begin : drive_macros
    integer macro;
    integer index;
    grid_rd_en   = {MACROS{1'b0}};
    grid_rd_addr = {MACROS * SNP_GRID_MACRO_ADDR_W{1'b0}};
    for (macro = 0; macro < MACROS; macro = macro + 1) begin
      for (index = 0; index < READERS; index = index + 1) begin
        if (grid_valid_r1[index] && {28'd0, grid_target_r1[index]} == macro) begin
          grid_rd_en[macro] = 1'b1;
          grid_rd_addr[macro*SNP_GRID_MACRO_ADDR_W+:SNP_GRID_MACRO_ADDR_W] = grid_row_r1[index];
        end
      end
    end
  end

  // Wait for the macro output
  reg                     grid_valid_r2 [0:READERS-1];
  reg [MACRO_INDEX_W-1:0] grid_target_r2[0:READERS-1];
  reg [             11:0] grid_exp_r2   [0:READERS-1];
  reg                     grid_flag_r2  [0:READERS-1];

  always @(posedge clk or negedge rst_n) begin : delay_valid
    integer index;
    if (!rst_n) begin
      for (index = 0; index < READERS; index = index + 1) begin
        grid_valid_r2[index] <= 1'b0;
      end
    end else begin
      for (index = 0; index < READERS; index = index + 1) begin
        grid_valid_r2[index] <= grid_valid_r1[index] && !seq_srst;
      end
    end
  end

  always @(posedge clk) begin : delay_fields
    integer index;
    for (index = 0; index < READERS; index = index + 1) begin
      if (grid_valid_r1[index]) begin
        grid_target_r2[index] <= grid_target_r1[index];
        grid_exp_r2[index]    <= grid_exp_r1[index];
        grid_flag_r2[index]   <= grid_flag_r1[index];
      end
    end
  end

  // Select the macro word and return it
  wire [SNP_RE_PAIR_W-1:0] grid_word_r2[0:READERS-1];

  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_select
      wire [9:0] grid_offset = 10'd64 * {6'd0, grid_target_r2[reader]};
      assign grid_word_r2[reader] = grid_ram_rdata[grid_offset+:SNP_RE_PAIR_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_chest_rvalid <= 1'b0;
      grid_chest_rdata  <= {SNP_RE_PAIR_W{1'b0}};
      grid_chest_rexp0  <= {SNP_EXP_W{1'b0}};
      grid_chest_rexp1  <= {SNP_EXP_W{1'b0}};
      grid_chest_rflag  <= 1'b0;
      grid_sss_rvalid   <= 1'b0;
      grid_sss_rdata    <= {SNP_RE_PAIR_W{1'b0}};
      grid_sss_rexp0    <= {SNP_EXP_W{1'b0}};
      grid_sss_rexp1    <= {SNP_EXP_W{1'b0}};
      grid_sss_rflag    <= 1'b0;
      grid_eq_rvalid    <= 1'b0;
      grid_eq_rdata     <= {SNP_RE_PAIR_W{1'b0}};
      grid_eq_rexp0     <= {SNP_EXP_W{1'b0}};
      grid_eq_rexp1     <= {SNP_EXP_W{1'b0}};
      grid_eq_rflag     <= 1'b0;
    end else begin
      grid_chest_rvalid <= grid_valid_r2[CHEST] && !seq_srst;
      grid_sss_rvalid   <= grid_valid_r2[SSS] && !seq_srst;
      grid_eq_rvalid    <= grid_valid_r2[EQ] && !seq_srst;
      if (grid_valid_r2[CHEST]) begin
        grid_chest_rdata <= grid_word_r2[CHEST];
        grid_chest_rexp0 <= grid_exp_r2[CHEST][5:0];
        grid_chest_rexp1 <= grid_exp_r2[CHEST][11:6];
        grid_chest_rflag <= grid_flag_r2[CHEST];
      end
      if (grid_valid_r2[SSS]) begin
        grid_sss_rdata <= grid_word_r2[SSS];
        grid_sss_rexp0 <= grid_exp_r2[SSS][5:0];
        grid_sss_rexp1 <= grid_exp_r2[SSS][11:6];
        grid_sss_rflag <= grid_flag_r2[SSS];
      end
      if (grid_valid_r2[EQ]) begin
        grid_eq_rdata <= grid_word_r2[EQ];
        grid_eq_rexp0 <= grid_exp_r2[EQ][5:0];
        grid_eq_rexp1 <= grid_exp_r2[EQ][11:6];
        grid_eq_rflag <= grid_flag_r2[EQ];
      end
    end
  end

  assign grid_read_busy = grid_valid_r1[CHEST] | grid_valid_r1[SSS] | grid_valid_r1[EQ] |
      grid_valid_r2[CHEST] | grid_valid_r2[SSS] | grid_valid_r2[EQ] |
      grid_chest_rvalid | grid_sss_rvalid | grid_eq_rvalid;

endmodule

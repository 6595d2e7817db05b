// Grid read arbitration and return path

module snp_grid_read (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire         seq_srst,
    input  wire         chest_grid_req,
    input  wire         chest_grid_bank,
    input  wire [  3:0] chest_grid_sym,
    input  wire [  8:0] chest_grid_sc,
    input  wire         sss_grid_req,
    input  wire         sss_grid_bank,
    input  wire [  3:0] sss_grid_sym,
    input  wire [  8:0] sss_grid_sc,
    input  wire         sss_grid_search,
    input  wire         eq_grid_req,
    input  wire         eq_grid_bank,
    input  wire [  3:0] eq_grid_sym,
    input  wire [  8:0] eq_grid_sc,
    input  wire         grid_wnext_valid,
    input  wire         grid_wnext_bank,
    input  wire [  2:0] grid_wnext_macro,
    input  wire [335:0] grid_exp_flat,
    input  wire [ 27:0] grid_overrun_flags,
    input  wire [191:0] grid_search_exp_flat,
    input  wire [ 31:0] grid_search_overrun,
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
    output wire         grid_read_busy,
    output wire         grid_read_load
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
  wire                     grid_search[0:READERS-1];
  wire [MACRO_INDEX_W-1:0] grid_target[0:READERS-1];
  wire                     grid_gnt   [0:READERS-1];

  assign grid_req[CHEST]    = chest_grid_req;
  assign grid_bank[CHEST]   = chest_grid_bank;
  assign grid_sym[CHEST]    = chest_grid_sym;
  assign grid_sc[CHEST]     = chest_grid_sc;
  assign grid_search[CHEST] = 1'b0;
  assign grid_req[SSS]      = sss_grid_req;
  assign grid_bank[SSS]     = sss_grid_bank;
  assign grid_sym[SSS]      = sss_grid_sym;
  assign grid_sc[SSS]       = sss_grid_sc;
  assign grid_search[SSS]   = sss_grid_search;
  assign grid_req[EQ]       = eq_grid_req;
  assign grid_bank[EQ]      = eq_grid_bank;
  assign grid_sym[EQ]       = eq_grid_sym;
  assign grid_sc[EQ]        = eq_grid_sc;
  assign grid_search[EQ]    = 1'b0;

  // Writes win, then readers in fixed order, one grant per macro
  wire [MACRO_INDEX_W-1:0] grid_write_target = macro_index(grid_wnext_bank, grid_wnext_macro);
  genvar reader;

  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_reader
      assign grid_target[reader] = macro_index(
          grid_bank[reader],
          grid_search[reader] ? search_macro(
              grid_sym[reader]
          ) : sym_macro(
              grid_sym[reader])
      );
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
  reg                      grid_valid_r1 [0:READERS-1];
  wire [MACRO_INDEX_W-1:0] grid_target_r1[0:READERS-1];
  wire [             11:0] grid_exp_r1   [0:READERS-1];
  wire                     grid_flag_r1  [0:READERS-1];
  wire [              9:0] grid_row_r1   [0:READERS-1];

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

  // Capture each request on its own gate
  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_request
      wire grid_request_clk;
      reg [MACRO_INDEX_W-1:0] grid_target_q;
      reg [11:0] grid_exp_q;
      reg grid_flag_q;
      reg [9:0] grid_row_q;
      wire [9:0] grid_row_base = grid_search[reader] ? search_row_base(
          grid_sym[reader]
      ) : sym_row_base(
          grid_sym[reader]
      );
      wire [9:0] grid_row = grid_row_base + {1'b0, grid_sc[reader]};
      wire [4:0] grid_search_slot = {grid_bank[reader], grid_sym[reader]};
      wire [4:0] grid_slot = slot_index(grid_bank[reader], grid_sym[reader]);

      snp_clk_gate u_gate_request (
          .clk    (clk),
          .en     (grid_gnt[reader]),
          .test_en(test_en),
          .gclk   (grid_request_clk)
      );

      always @(posedge grid_request_clk) begin
        if (grid_gnt[reader]) begin
          grid_target_q <= grid_target[reader];
          grid_row_q <= grid_row;
          grid_exp_q    <= grid_search[reader] ? grid_search_exp_flat[12*grid_sym[reader]+:12] :
              grid_exp_flat[12*grid_slot+:12];
          grid_flag_q   <= grid_search[reader] ? grid_search_overrun[grid_search_slot] :
              grid_overrun_flags[grid_slot];
        end
      end

      assign grid_target_r1[reader] = grid_target_q;
      assign grid_row_r1[reader]    = grid_row_q;
      assign grid_exp_r1[reader]    = grid_exp_q;
      assign grid_flag_r1[reader]   = grid_flag_q;
    end
  endgenerate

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
  reg                      grid_valid_r2 [0:READERS-1];
  wire [MACRO_INDEX_W-1:0] grid_target_r2[0:READERS-1];
  wire [             11:0] grid_exp_r2   [0:READERS-1];
  wire                     grid_flag_r2  [0:READERS-1];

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

  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_delay
      wire                     grid_delay_clk;
      reg  [MACRO_INDEX_W-1:0] grid_target_q;
      reg  [             11:0] grid_exp_q;
      reg                      grid_flag_q;

      snp_clk_gate u_gate_delay (
          .clk    (clk),
          .en     (grid_valid_r1[reader]),
          .test_en(test_en),
          .gclk   (grid_delay_clk)
      );

      always @(posedge grid_delay_clk) begin
        if (grid_valid_r1[reader]) begin
          grid_target_q <= grid_target_r1[reader];
          grid_exp_q    <= grid_exp_r1[reader];
          grid_flag_q   <= grid_flag_r1[reader];
        end
      end

      assign grid_target_r2[reader] = grid_target_q;
      assign grid_exp_r2[reader]    = grid_exp_q;
      assign grid_flag_r2[reader]   = grid_flag_q;
    end
  endgenerate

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
      grid_sss_rvalid   <= 1'b0;
      grid_eq_rvalid    <= 1'b0;
    end else begin
      grid_chest_rvalid <= grid_valid_r2[CHEST] && !seq_srst;
      grid_sss_rvalid   <= grid_valid_r2[SSS] && !seq_srst;
      grid_eq_rvalid    <= grid_valid_r2[EQ] && !seq_srst;
    end
  end

  // Return the chest word
  wire grid_chest_return_clk;

  snp_clk_gate u_gate_chest_return (
      .clk    (clk),
      .en     (grid_valid_r2[CHEST]),
      .test_en(test_en),
      .gclk   (grid_chest_return_clk)
  );

  always @(posedge grid_chest_return_clk) begin
    if (grid_valid_r2[CHEST]) begin
      grid_chest_rdata <= grid_word_r2[CHEST];
      grid_chest_rexp0 <= grid_exp_r2[CHEST][5:0];
      grid_chest_rexp1 <= grid_exp_r2[CHEST][11:6];
      grid_chest_rflag <= grid_flag_r2[CHEST];
    end
  end

  // Return the sss word
  wire grid_sss_return_clk;

  snp_clk_gate u_gate_sss_return (
      .clk    (clk),
      .en     (grid_valid_r2[SSS]),
      .test_en(test_en),
      .gclk   (grid_sss_return_clk)
  );

  always @(posedge grid_sss_return_clk) begin
    if (grid_valid_r2[SSS]) begin
      grid_sss_rdata <= grid_word_r2[SSS];
      grid_sss_rexp0 <= grid_exp_r2[SSS][5:0];
      grid_sss_rexp1 <= grid_exp_r2[SSS][11:6];
      grid_sss_rflag <= grid_flag_r2[SSS];
    end
  end

  // Return the eq word
  wire grid_eq_return_clk;

  snp_clk_gate u_gate_eq_return (
      .clk    (clk),
      .en     (grid_valid_r2[EQ]),
      .test_en(test_en),
      .gclk   (grid_eq_return_clk)
  );

  always @(posedge grid_eq_return_clk) begin
    if (grid_valid_r2[EQ]) begin
      grid_eq_rdata <= grid_word_r2[EQ];
      grid_eq_rexp0 <= grid_exp_r2[EQ][5:0];
      grid_eq_rexp1 <= grid_exp_r2[EQ][11:6];
      grid_eq_rflag <= grid_flag_r2[EQ];
    end
  end

  assign grid_read_busy = grid_valid_r1[CHEST] | grid_valid_r1[SSS] | grid_valid_r1[EQ] |
      grid_valid_r2[CHEST] | grid_valid_r2[SSS] | grid_valid_r2[EQ] |
      grid_chest_rvalid | grid_sss_rvalid | grid_eq_rvalid;

  // Wake the read side for a request, a read inside or the soft reset
  assign grid_read_load = chest_grid_req | sss_grid_req | eq_grid_req | grid_read_busy | seq_srst;

endmodule

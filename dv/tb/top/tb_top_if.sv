// Top-level testbench interfaces

interface tb_trx_if (
    input logic clk
);
  logic        strobe;
  logic [11:0] a0_i;
  logic [11:0] a0_q;
  logic [11:0] a1_i;
  logic [11:0] a1_q;
  logic [ 4:0] gain;
endinterface

interface tb_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

interface tb_axis_if (
    input logic clk
);
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic [ 7:0] tkeep;
  logic [ 3:0] tid;
  logic [15:0] tuser;
  logic        tlast;
endinterface

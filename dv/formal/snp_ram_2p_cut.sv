// Two-port RAM cut point

// The output stage passes its RAM words through untouched, so the formal runs
// replace the RAM with free read data to keep the state space small.
(* blackbox *)
module snp_ram_2p #(
    parameter DEPTH = 512,
    parameter WIDTH = 32,
    parameter ADDR_WIDTH = 9
) (
    input  logic                  clk,
    input  logic                  test_en,
    input  logic                  sleep,
    input  logic                  wr_en,
    input  logic [ADDR_WIDTH-1:0] wr_addr,
    input  logic [     WIDTH-1:0] wr_mask,
    input  logic [     WIDTH-1:0] wr_data,
    input  logic                  rd_en,
    input  logic [ADDR_WIDTH-1:0] rd_addr,
    output logic [     WIDTH-1:0] rd_data
);
endmodule

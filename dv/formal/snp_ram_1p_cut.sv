// Single-port RAM cut point

// The gate proofs of snp_trk depend on its control state only, so the
// formal runs replace the profile RAM with free read data.
module snp_ram_1p #(
    parameter DEPTH = 1024,
    parameter WIDTH = 64,
    parameter ADDR_WIDTH = 10
) (
    input  logic                  clk,
    input  logic                  test_en,
    input  logic                  sleep,
    input  logic                  en,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wmask,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign rdata = free_data;

endmodule

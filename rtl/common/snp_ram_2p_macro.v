// Two-port RAM macro

module snp_ram_2p_macro #(
    parameter DEPTH = 512,
    parameter WIDTH = 32,
    parameter ADDR_WIDTH = 9
) (
    input  wire                  clk,
    input  wire                  wr_en,
    input  wire [ADDR_WIDTH-1:0] wr_addr,
    input  wire [     WIDTH-1:0] wr_mask,
    input  wire [     WIDTH-1:0] wr_data,
    input  wire                  rd_en,
    input  wire [ADDR_WIDTH-1:0] rd_addr,
    output wire [     WIDTH-1:0] rd_data
);

`ifdef SYNTHESIS
  // Write on port A, read on port B, BIST ports tied off
  `define SNP_RAM_2P_MACRO(name) \
        name u_macro ( \
            .A_CLK(clk), \
            .A_MEN(wr_en), \
            .A_WEN(1'b1), \
            .A_REN(1'b0), \
            .A_ADDR(wr_addr), \
            .A_DIN(wr_data), \
            .A_DLY(1'b1), \
            .A_DOUT(), \
            .A_BM(wr_mask), \
            .A_BIST_CLK(1'b0), \
            .A_BIST_EN(1'b0), \
            .A_BIST_MEN(1'b0), \
            .A_BIST_WEN(1'b0), \
            .A_BIST_REN(1'b0), \
            .A_BIST_ADDR({ADDR_WIDTH{1'b0}}), \
            .A_BIST_DIN({WIDTH{1'b0}}), \
            .A_BIST_BM({WIDTH{1'b0}}), \
            .B_CLK(clk), \
            .B_MEN(rd_en), \
            .B_WEN(1'b0), \
            .B_REN(1'b1), \
            .B_ADDR(rd_addr), \
            .B_DIN({WIDTH{1'b0}}), \
            .B_DLY(1'b1), \
            .B_DOUT(rd_data), \
            .B_BM({WIDTH{1'b0}}), \
            .B_BIST_CLK(1'b0), \
            .B_BIST_EN(1'b0), \
            .B_BIST_MEN(1'b0), \
            .B_BIST_WEN(1'b0), \
            .B_BIST_REN(1'b0), \
            .B_BIST_ADDR({ADDR_WIDTH{1'b0}}), \
            .B_BIST_DIN({WIDTH{1'b0}}), \
            .B_BIST_BM({WIDTH{1'b0}}) \
        );

  // Shapes match the list in snp_ram_2p
  generate
    case (DEPTH * 65536 + WIDTH)
      256 * 65536 + 32: begin : g_256x32
        `SNP_RAM_2P_MACRO(RM_IHPSG13_2P_256x32_c2_bm_bist)
      end
      512 * 65536 + 16: begin : g_512x16
        `SNP_RAM_2P_MACRO(RM_IHPSG13_2P_512x16_c2_bm_bist)
      end
      512 * 65536 + 32: begin : g_512x32
        `SNP_RAM_2P_MACRO(RM_IHPSG13_2P_512x32_c2_bm_bist)
      end
      1024 * 65536 + 16: begin : g_1024x16
        `SNP_RAM_2P_MACRO(RM_IHPSG13_2P_1024x16_c2_bm_bist)
      end
      1024 * 65536 + 32: begin : g_1024x32
        `SNP_RAM_2P_MACRO(RM_IHPSG13_2P_1024x32_c2_bm_bist)
      end
      default:
      begin : g_unsupported
        snp_ram_2p_macro_shape_not_available u_macro ();
      end
    endcase
  endgenerate

  `undef SNP_RAM_2P_MACRO
`else
  reg [WIDTH-1:0] memory[0:DEPTH-1];
  reg [WIDTH-1:0] dout;

  // Model the macro, output held between reads
  always @(posedge clk) begin
    if (wr_en) begin
      memory[wr_addr] <= (memory[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
    end
    if (rd_en) begin
      dout <= memory[rd_addr];
    end
  end

  assign rd_data = dout;
`endif

endmodule

// Single-port RAM macro

module snp_ram_1p_macro #(
    parameter DEPTH = 1024,
    parameter WIDTH = 64,
    parameter ADDR_WIDTH = 10
) (
    input  wire                  clk,
    input  wire                  en,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] addr,
    input  wire [     WIDTH-1:0] wmask,
    input  wire [     WIDTH-1:0] wdata,
    output wire [     WIDTH-1:0] rdata
);

`ifdef SYNTHESIS
  // Tie off the BIST port and set A_DLY to its recommended value
  `define SNP_RAM_1P_MACRO(name) \
        name u_macro ( \
            .A_CLK(clk), \
            .A_MEN(en), \
            .A_WEN(we), \
            .A_REN(~we), \
            .A_ADDR(addr), \
            .A_DIN(wdata), \
            .A_DLY(1'b1), \
            .A_DOUT(rdata), \
            .A_BM(wmask), \
            .A_BIST_CLK(1'b0), \
            .A_BIST_EN(1'b0), \
            .A_BIST_MEN(1'b0), \
            .A_BIST_WEN(1'b0), \
            .A_BIST_REN(1'b0), \
            .A_BIST_ADDR({ADDR_WIDTH{1'b0}}), \
            .A_BIST_DIN({WIDTH{1'b0}}), \
            .A_BIST_BM({WIDTH{1'b0}}) \
        );

  // Shapes match the list in snp_ram_1p
  generate
    case (DEPTH * 65536 + WIDTH)
      64 * 65536 + 64: begin : g_64x64
        `SNP_RAM_1P_MACRO(RM_IHPSG13_1P_64x64_c2_bm_bist)
      end
      256 * 65536 + 32: begin : g_256x32
        `SNP_RAM_1P_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist)
      end
      256 * 65536 + 64: begin : g_256x64
        `SNP_RAM_1P_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist)
      end
      512 * 65536 + 16: begin : g_512x16
        `SNP_RAM_1P_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist)
      end
      512 * 65536 + 32: begin : g_512x32
        `SNP_RAM_1P_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist)
      end
      512 * 65536 + 64: begin : g_512x64
        `SNP_RAM_1P_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist)
      end
      1024 * 65536 + 8: begin : g_1024x8
        `SNP_RAM_1P_MACRO(RM_IHPSG13_1P_1024x8_c2_bm_bist)
      end
      1024 * 65536 + 16: begin : g_1024x16
        `SNP_RAM_1P_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist)
      end
      1024 * 65536 + 32: begin : g_1024x32
        `SNP_RAM_1P_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist)
      end
      1024 * 65536 + 64: begin : g_1024x64
        `SNP_RAM_1P_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist)
      end
      2048 * 65536 + 64: begin : g_2048x64
        `SNP_RAM_1P_MACRO(RM_IHPSG13_1P_2048x64_c2_bm_bist)
      end
      4096 * 65536 + 8: begin : g_4096x8
        `SNP_RAM_1P_MACRO(RM_IHPSG13_1P_4096x8_c3_bm_bist)
      end
      4096 * 65536 + 16: begin : g_4096x16
        `SNP_RAM_1P_MACRO(RM_IHPSG13_1P_4096x16_c3_bm_bist)
      end
      default:
      begin : g_unsupported
        snp_ram_1p_macro_shape_not_available u_macro ();
      end
    endcase
  endgenerate

  `undef SNP_RAM_1P_MACRO
`else
  reg [WIDTH-1:0] memory[0:DEPTH-1];
  reg [WIDTH-1:0] dout;

  // Model the macro, output held between reads
  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        memory[addr] <= (memory[addr] & ~wmask) | (wdata & wmask);
      end else begin
        dout <= memory[addr];
      end
    end
  end

  assign rdata = dout;
`endif

endmodule

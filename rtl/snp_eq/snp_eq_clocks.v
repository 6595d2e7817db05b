// Pipeline stage clocks

module snp_eq_clocks #(
    parameter STAGES = 39,
    parameter MULS   = 10
) (
    input  wire            clk,
    input  wire            test_en,
    input  wire [STAGES:0] stage_valid,
    output wire [STAGES:1] stage_clk,
    output wire [MULS-1:0] mul_clk
);

  // Operand stages of the multipliers: terms, ratio, Q, the two of the
  // reciprocal, T and B, SINR and x, then the scale, weight and LLR products
  localparam [MULS*6-1:0] MUL_STAGE = {
    6'd35, 6'd31, 6'd29, 6'd25, 6'd22, 6'd18, 6'd15, 6'd11, 6'd7, 6'd1
  };

  genvar stage;
  genvar index;
  generate
    // Open a stage for the edge that moves an item into it
    for (stage = 1; stage <= STAGES; stage = stage + 1) begin : g_stage
      snp_clk_gate u_gate_stage (
          .clk    (clk),
          .en     (stage_valid[stage-1]),
          .test_en(test_en),
          .gclk   (stage_clk[stage])
      );
    end

    // Open a multiplier while an item is in either of its two stages
    for (index = 0; index < MULS; index = index + 1) begin : g_mul
      localparam [5:0] OPERANDS = MUL_STAGE[index*6+:6];

      snp_clk_gate u_gate_mul (
          .clk    (clk),
          .en     (stage_valid[OPERANDS] || stage_valid[OPERANDS+1]),
          .test_en(test_en),
          .gclk   (mul_clk[index])
      );
    end
  endgenerate

endmodule

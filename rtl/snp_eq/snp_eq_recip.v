// Newton-Raphson reciprocal

module snp_eq_recip #(
    parameter EXP_WIDTH = 10,
    parameter COPIES    = 1
) (
    input  wire        [          8:1] stage_clk,
    input  wire                        error_clk,
    input  wire                        refine_clk,
    input  wire        [         15:0] mantissa,
    input  wire signed [EXP_WIDTH-1:0] exponent,
    output wire        [COPIES*16-1:0] recip_mantissa_s8,
    output wire signed [EXP_WIDTH-1:0] recip_exponent_s8
);

  localparam signed [EXP_WIDTH-1:0] RECIP_OFFSET = 32;
  localparam [34:0] TWO = 35'h2_0000_0000;

  wire        [         16:0] seed;
  reg         [         15:0] mantissa_s1;
  reg         [         16:0] seed_s1;
  reg         [         16:0] seed_s2;
  reg         [         16:0] seed_s3;
  reg         [         16:0] seed_s4;
  reg signed  [EXP_WIDTH-1:0] exponent_s1;
  reg signed  [EXP_WIDTH-1:0] exponent_s2;
  reg signed  [EXP_WIDTH-1:0] exponent_s3;
  reg signed  [EXP_WIDTH-1:0] exponent_s4;
  reg signed  [EXP_WIDTH-1:0] exponent_s5;
  reg signed  [EXP_WIDTH-1:0] exponent_s6;
  wire signed [         34:0] product_s3;
  reg         [         17:0] correction_s4;
  wire signed [         36:0] refined_s6;
  wire        [         34:0] error_term;

  // Look up the seed
  snp_eq_seed u_seed (
      .index(mantissa[14:8]),
      .seed (seed)
  );

  always @(posedge stage_clk[1]) begin
    mantissa_s1 <= mantissa;
    seed_s1     <= seed;
    exponent_s1 <= exponent;
  end

  // Form m times the seed
  snp_mul #(
      .A_WIDTH(17),
      .B_WIDTH(18)
  ) u_mul_error (
      .clk(error_clk),
      .a  ({1'b0, mantissa_s1}),
      .b  ({1'b0, seed_s1}),
      .p  (product_s3)
  );

  always @(posedge stage_clk[2]) begin
    seed_s2     <= seed_s1;
    exponent_s2 <= exponent_s1;
  end

  always @(posedge stage_clk[3]) begin
    seed_s3     <= seed_s2;
    exponent_s3 <= exponent_s2;
  end

  // Take two minus the product
  assign error_term = TWO - product_s3;

  always @(posedge stage_clk[4]) begin
    correction_s4 <= error_term[33:16];
    seed_s4       <= seed_s3;
    exponent_s4   <= exponent_s3;
  end

  // Refine the seed
  snp_mul #(
      .A_WIDTH(18),
      .B_WIDTH(19)
  ) u_mul_refine (
      .clk(refine_clk),
      .a  ({1'b0, seed_s4}),
      .b  ({1'b0, correction_s4}),
      .p  (refined_s6)
  );

  always @(posedge stage_clk[5]) begin
    exponent_s5 <= -exponent_s4 - RECIP_OFFSET;
  end

  always @(posedge stage_clk[6]) begin
    exponent_s6 <= exponent_s5;
  end

  // Normalize the result
  snp_eq_fnorm #(
      .IN_WIDTH (19),
      .EXP_WIDTH(EXP_WIDTH),
      .COPIES   (COPIES)
  ) u_norm (
      .clk_s1     (stage_clk[7]),
      .clk_s2     (stage_clk[8]),
      .value      (refined_s6[34:16]),
      .exponent   (exponent_s6),
      .mantissa_s2(recip_mantissa_s8),
      .exponent_s2(recip_exponent_s8),
      .zero_s2    ()
  );

endmodule

// Product normalizer

module snp_eq_pnorm #(
    parameter EXP_WIDTH = 10
) (
    input  wire        [         33:0] product,
    input  wire signed [EXP_WIDTH-1:0] exponent,
    output reg         [         15:0] mantissa,
    output reg signed  [EXP_WIDTH-1:0] result_exponent,
    output reg                         zero
);

  localparam signed [EXP_WIDTH-1:0] EXP_ZERO = 0;
  localparam signed [EXP_WIDTH-1:0] EXP_FIFTEEN = 15;
  localparam signed [EXP_WIDTH-1:0] EXP_SIXTEEN = 16;

  // Take the leading one from bit 31 or 30 of two normalized mantissas
  always @(*) begin
    if (product[31]) begin
      mantissa        = product[31:16];
      result_exponent = exponent + EXP_SIXTEEN;
      zero            = 1'b0;
    end else if (product[30]) begin
      mantissa        = product[30:15];
      result_exponent = exponent + EXP_FIFTEEN;
      zero            = 1'b0;
    end else begin
      mantissa        = 16'd0;
      result_exponent = EXP_ZERO;
      zero            = 1'b1;
    end
  end

endmodule

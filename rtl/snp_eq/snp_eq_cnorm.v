// Complex block normalizer

module snp_eq_cnorm #(
    parameter IN_WIDTH  = 34,
    parameter EXP_WIDTH = 10,
    parameter COPIES    = 1
) (
    input  wire                        clk_s1,
    input  wire                        clk_s2,
    input  wire signed [ IN_WIDTH-1:0] value_re,
    input  wire signed [ IN_WIDTH-1:0] value_im,
    input  wire signed [EXP_WIDTH-1:0] exponent,
    output reg         [COPIES*16-1:0] re_s2,
    output reg         [COPIES*16-1:0] im_s2,
    output reg signed  [EXP_WIDTH-1:0] exponent_s2,
    output reg                         zero_s2
);

  localparam integer LEAD_WIDTH = $clog2(IN_WIDTH + 1);
  localparam integer WIDE = IN_WIDTH + 30;
  localparam signed [EXP_WIDTH-1:0] MANTISSA_TOP = 14;

  reg signed  [  IN_WIDTH-1:0] re_s1;
  reg signed  [  IN_WIDTH-1:0] im_s1;
  reg signed  [ EXP_WIDTH-1:0] exponent_s1;
  reg         [LEAD_WIDTH-1:0] lead_s1;
  reg                          zero_s1;
  reg         [  IN_WIDTH-1:0] magnitude;
  reg         [LEAD_WIDTH-1:0] lead;
  reg signed  [      WIDE-1:0] shifted_re;
  reg signed  [      WIDE-1:0] shifted_im;
  wire signed [ EXP_WIDTH-1:0] lead_exponent;
  integer                      bit_index;

  // Find the leading one of the larger magnitude
  always @(*) begin
    magnitude = (value_re[IN_WIDTH-1] ? -value_re : value_re) |
        (value_im[IN_WIDTH-1] ? -value_im : value_im);
    lead = {LEAD_WIDTH{1'b0}};
    for (bit_index = 0; bit_index < IN_WIDTH; bit_index = bit_index + 1) begin
      if (magnitude[bit_index]) begin
        lead = bit_index[LEAD_WIDTH-1:0];
      end
    end
  end

  always @(posedge clk_s1) begin
    re_s1       <= value_re;
    im_s1       <= value_im;
    exponent_s1 <= exponent;
    lead_s1     <= lead;
    zero_s1     <= ~|magnitude;
  end

  // Move the leading one to bit 14 with an arithmetic shift
  always @(*) begin
    shifted_re = $signed({re_s1, {30{1'b0}}}) >>> lead_s1;
    shifted_im = $signed({im_s1, {30{1'b0}}}) >>> lead_s1;
  end

  assign lead_exponent = $signed({{(EXP_WIDTH - LEAD_WIDTH) {1'b0}}, lead_s1});

  // Keep every copy, so that each multiplier has its own driver
  (* keep *)
  always @(posedge clk_s2) begin
    re_s2 <= zero_s1 ? {COPIES * 16{1'b0}} : {COPIES{shifted_re[31:16]}};
    im_s2 <= zero_s1 ? {COPIES * 16{1'b0}} : {COPIES{shifted_im[31:16]}};
  end

  always @(posedge clk_s2) begin
    exponent_s2 <= zero_s1 ? {EXP_WIDTH{1'b0}} : exponent_s1 + lead_exponent - MANTISSA_TOP;
    zero_s2     <= zero_s1;
  end

endmodule

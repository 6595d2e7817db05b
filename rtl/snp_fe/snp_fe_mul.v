// Two-stage signed multiplier with a clock per stage

module snp_fe_mul #(
    parameter A_WIDTH = 16,
    parameter B_WIDTH = 16
) (
    input  wire                              clk_s1,
    input  wire                              clk_s2,
    input  wire signed [        A_WIDTH-1:0] a,
    input  wire signed [        B_WIDTH-1:0] b,
    output reg signed  [A_WIDTH+B_WIDTH-1:0] p
);

  // Split b into an unsigned low half and a signed high half
  localparam integer LOW_WIDTH = B_WIDTH / 2;
  localparam integer HIGH_WIDTH = B_WIDTH - LOW_WIDTH;
  localparam integer LOW_PRODUCT_WIDTH = A_WIDTH + LOW_WIDTH + 1;
  localparam integer HIGH_PRODUCT_WIDTH = A_WIDTH + HIGH_WIDTH;
  localparam integer PRODUCT_WIDTH = A_WIDTH + B_WIDTH;

  wire signed [           LOW_WIDTH:0] b_low = {1'b0, b[LOW_WIDTH-1:0]};
  wire signed [        HIGH_WIDTH-1:0] b_high = b[B_WIDTH-1:LOW_WIDTH];

  reg signed  [ LOW_PRODUCT_WIDTH-1:0] low_product_s1;
  reg signed  [HIGH_PRODUCT_WIDTH-1:0] high_product_s1;
  wire signed [     PRODUCT_WIDTH-1:0] low_extended;
  wire signed [     PRODUCT_WIDTH-1:0] high_aligned;

  // Form the two partial products
  always @(posedge clk_s1) begin
    low_product_s1  <= a * b_low;
    high_product_s1 <= a * b_high;
  end

  // Align the partial products
  generate
    if (HIGH_WIDTH > 1) begin : g_extend
      assign low_extended = {
        {(HIGH_WIDTH - 1) {low_product_s1[LOW_PRODUCT_WIDTH-1]}}, low_product_s1
      };
    end else begin : g_no_extend
      assign low_extended = low_product_s1;
    end
  endgenerate

  assign high_aligned = {high_product_s1, {LOW_WIDTH{1'b0}}};

  // Add and register
  always @(posedge clk_s2) begin
    p <= high_aligned + low_extended;
  end

endmodule

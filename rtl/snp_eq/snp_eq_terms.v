// Exact channel and signal terms

module snp_eq_terms (
    input  wire        [ 5:1] stage_clk,
    input  wire               mul_clk,
    input  wire               pair_first,
    input  wire               pair_second,
    input  wire signed [15:0] hk0_re,
    input  wire signed [15:0] hk0_im,
    input  wire signed [15:0] hk1_re,
    input  wire signed [15:0] hk1_im,
    input  wire signed [15:0] ho0_re,
    input  wire signed [15:0] ho0_im,
    input  wire signed [15:0] ho1_re,
    input  wire signed [15:0] ho1_im,
    input  wire signed [15:0] y0_re,
    input  wire signed [15:0] y0_im,
    input  wire signed [15:0] y1_re,
    input  wire signed [15:0] y1_im,
    input  wire        [23:0] noise,
    output reg         [32:0] power_k_s5,
    output reg         [33:0] power_w_s5,
    output reg signed  [33:0] det_re_s5,
    output reg signed  [33:0] det_im_s5,
    output reg signed  [33:0] u_re_s5,
    output reg signed  [33:0] u_im_s5,
    output reg signed  [33:0] z_re_s5,
    output reg signed  [33:0] z_im_s5,
    output reg         [23:0] noise_s5
);

  localparam integer SQUARES = 4;
  localparam integer COMPLEX = 5;
  localparam [COMPLEX-1:0] CONJUGATE = 5'b11000;
  localparam integer COPIES = 3;

  // Squares of the own layer's channel. The other layer's squares come from
  // the partner pass of a two-layer RE, which is zero for one layer.
  wire [SQUARES*16-1:0] square_in = {hk1_im, hk1_re, hk0_im, hk0_re};

  // Complex products (a + jb)(c + jd): hk0 ho1, ho1 y0, ho0 y1, then
  // conj(hk0) y0 and conj(hk1) y1. The determinant takes hk0 ho1 of both
  // passes of a pair, because ho0 hk1 of one layer is hk0 ho1 of the other.
  wire [COMPLEX*16-1:0] left_re = {hk1_re, hk0_re, ho0_re, ho1_re, hk0_re};
  wire [COMPLEX*16-1:0] left_im = {hk1_im, hk0_im, ho0_im, ho1_im, hk0_im};
  wire [COMPLEX*16-1:0] right_re = {y1_re, y0_re, y1_re, y0_re, ho1_re};
  wire [COMPLEX*16-1:0] right_im = {y1_im, y0_im, y1_im, y0_im, ho1_im};

  reg  [SQUARES*16-1:0] square_s1;
  wire [SQUARES*32-1:0] square_s3;
  wire [COMPLEX*34-1:0] product_re_s3;
  wire [COMPLEX*34-1:0] product_im_s3;

  // Register the squares. Every multiplier input has its own flop, kept so that
  // synthesis does not merge copies of the same channel component again.
  (* keep *)
  always @(posedge stage_clk[1]) begin
    square_s1 <= square_in;
  end

  genvar index;
  generate
    for (index = 0; index < SQUARES; index = index + 1) begin : g_square
      snp_mul #(
          .A_WIDTH(16),
          .B_WIDTH(16)
      ) u_mul (
          .clk(mul_clk),
          .a  (square_s1[index*16+:16]),
          .b  (square_s1[index*16+:16]),
          .p  (square_s3[index*32+:32])
      );
    end
  endgenerate

  // Form each complex product from three real ones: k1 = c (a + b),
  // k2 = a (d - c), k3 = b (c + d), re = k1 - k3, im = k1 + k2. A conjugated
  // left factor uses a - b in k1 and re = k1 + k3.
  generate
    for (index = 0; index < COMPLEX; index = index + 1) begin : g_complex
      wire signed [16:0] a = {left_re[index*16+15], left_re[index*16+:16]};
      wire signed [16:0] b = {left_im[index*16+15], left_im[index*16+:16]};
      wire signed [16:0] c = {right_re[index*16+15], right_re[index*16+:16]};
      wire signed [16:0] d = {right_im[index*16+15], right_im[index*16+:16]};
      wire signed [16:0] left_sum = CONJUGATE[index] ? a - b : a + b;
      reg signed  [16:0] k1_left_s1;
      reg signed  [16:0] k1_right_s1;
      reg signed  [16:0] k2_left_s1;
      reg signed  [16:0] k2_right_s1;
      reg signed  [16:0] k3_left_s1;
      reg signed  [16:0] k3_right_s1;
      wire signed [33:0] k1_s3;
      wire signed [33:0] k2_s3;
      wire signed [33:0] k3_s3;

      (* keep *)
      always @(posedge stage_clk[1]) begin
        k1_left_s1  <= c;
        k1_right_s1 <= left_sum;
        k2_left_s1  <= a;
        k2_right_s1 <= d - c;
        k3_left_s1  <= b;
        k3_right_s1 <= c + d;
      end

      snp_mul #(
          .A_WIDTH(17),
          .B_WIDTH(17)
      ) u_mul_k1 (
          .clk(mul_clk),
          .a  (k1_left_s1),
          .b  (k1_right_s1),
          .p  (k1_s3)
      );

      snp_mul #(
          .A_WIDTH(17),
          .B_WIDTH(17)
      ) u_mul_k2 (
          .clk(mul_clk),
          .a  (k2_left_s1),
          .b  (k2_right_s1),
          .p  (k2_s3)
      );

      snp_mul #(
          .A_WIDTH(17),
          .B_WIDTH(17)
      ) u_mul_k3 (
          .clk(mul_clk),
          .a  (k3_left_s1),
          .b  (k3_right_s1),
          .p  (k3_s3)
      );

      assign product_re_s3[index*34+:34] = CONJUGATE[index] ? k1_s3 + k3_s3 : k1_s3 - k3_s3;
      assign product_im_s3[index*34+:34] = k1_s3 + k2_s3;
    end
  endgenerate

  // Delay the noise and the pair flags
  reg [23:0] noise_s1;
  reg [23:0] noise_s2;
  reg [23:0] noise_s3;
  reg [23:0] noise_s4;
  reg        first_s1;
  reg        first_s2;
  reg        first_s3;
  reg        second_s1;
  reg        second_s2;
  reg        second_s3;

  always @(posedge stage_clk[1]) begin
    noise_s1  <= noise;
    first_s1  <= pair_first;
    second_s1 <= pair_second;
  end

  always @(posedge stage_clk[2]) begin
    noise_s2  <= noise_s1;
    first_s2  <= first_s1;
    second_s2 <= second_s1;
  end

  always @(posedge stage_clk[3]) begin
    noise_s3  <= noise_s2;
    first_s3  <= first_s2;
    second_s3 <= second_s2;
  end

  always @(posedge stage_clk[4]) begin
    noise_s4 <= noise_s3;
  end

  always @(posedge stage_clk[5]) begin
    noise_s5 <= noise_s4;
  end

  // Keep one copy of each pair flag per group of partner selects. Each copy is
  // its own register, because synthesis folds the bits of one register together.
  wire [COPIES-1:0] first_s4;
  wire [COPIES-1:0] second_s4;

  generate
    for (index = 0; index < COPIES; index = index + 1) begin : g_flag
      reg first_copy_s4;
      reg second_copy_s4;

      (* keep *)
      always @(posedge stage_clk[4]) begin
        first_copy_s4  <= first_s3;
        second_copy_s4 <= second_s3;
      end

      assign first_s4[index]  = first_copy_s4;
      assign second_s4[index] = second_copy_s4;
    end
  endgenerate

  // Sum the terms of this pass
  wire [33:0] square_wide[0:SQUARES-1];
  wire signed [33:0] product_re[0:COMPLEX-1];
  wire signed [33:0] product_im[0:COMPLEX-1];

  generate
    for (index = 0; index < SQUARES; index = index + 1) begin : g_square_wide
      assign square_wide[index] = {2'b00, square_s3[index*32+:32]};
    end
    for (index = 0; index < COMPLEX; index = index + 1) begin : g_product
      assign product_re[index] = product_re_s3[index*34+:34];
      assign product_im[index] = product_im_s3[index*34+:34];
    end
  endgenerate

  wire [33:0] power_sum_s3 = square_wide[0] + square_wide[1] + square_wide[2] + square_wide[3];
  wire [33:0] power_noise_s3 = power_sum_s3 + {10'd0, noise_s3};
  reg [33:0] power_s4;
  reg [33:0] power_noise_s4;
  reg [33:0] power_noise_s5;
  reg signed [33:0] cross_re_s4;
  reg signed [33:0] cross_im_s4;
  reg signed [33:0] cross_re_s5;
  reg signed [33:0] cross_im_s5;
  reg signed [33:0] u_re_s4;
  reg signed [33:0] u_im_s4;
  reg signed [33:0] z_re_s4;
  reg signed [33:0] z_im_s4;

  always @(posedge stage_clk[5]) begin
    power_noise_s5 <= power_noise_s4;
    cross_re_s5    <= cross_re_s4;
    cross_im_s5    <= cross_im_s4;
  end

  always @(posedge stage_clk[4]) begin
    power_s4       <= power_sum_s3;
    power_noise_s4 <= power_noise_s3;
    cross_re_s4    <= product_re[0];
    cross_im_s4    <= product_im[0];
    u_re_s4        <= product_re[1] - product_re[2];
    u_im_s4        <= product_im[1] - product_im[2];
    z_re_s4        <= product_re[3] + product_re[4];
    z_im_s4        <= product_im[3] + product_im[4];
  end

  // Take the partner's power and cross product: the next pass for layer 0 of
  // a pair, the previous pass for layer 1, zero for one layer
  reg [33:0] partner_power_noise;
  reg signed [33:0] partner_cross_re;
  reg signed [33:0] partner_cross_im;

  always @(*) begin
    if (first_s4[0]) begin
      partner_power_noise = power_noise_s3;
    end else if (second_s4[0]) begin
      partner_power_noise = power_noise_s5;
    end else begin
      partner_power_noise = {10'd0, noise_s4};
    end
    if (first_s4[1]) begin
      partner_cross_re = product_re[0];
    end else if (second_s4[1]) begin
      partner_cross_re = cross_re_s5;
    end else begin
      partner_cross_re = 34'sd0;
    end
    if (first_s4[2]) begin
      partner_cross_im = product_im[0];
    end else if (second_s4[2]) begin
      partner_cross_im = cross_im_s5;
    end else begin
      partner_cross_im = 34'sd0;
    end
  end

  // Form the terms of the layer
  always @(posedge stage_clk[5]) begin
    power_k_s5 <= power_s4[32:0];
    power_w_s5 <= partner_power_noise;
    det_re_s5  <= cross_re_s4 - partner_cross_re;
    det_im_s5  <= cross_im_s4 - partner_cross_im;
    u_re_s5    <= u_re_s4;
    u_im_s5    <= u_im_s4;
    z_re_s5    <= z_re_s4;
    z_im_s5    <= z_im_s4;
  end

endmodule

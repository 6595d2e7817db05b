// Numerator and denominators of the solve

module snp_eq_ratio #(
    parameter EXP_WIDTH = 10
) (
    input  wire        [         13:6] stage_clk,
    input  wire                        mul_clk,
    input  wire        [         32:0] power_k_s5,
    input  wire        [         33:0] power_w_s5,
    input  wire signed [         33:0] det_re_s5,
    input  wire signed [         33:0] det_im_s5,
    input  wire signed [         33:0] u_re_s5,
    input  wire signed [         33:0] u_im_s5,
    input  wire signed [         33:0] z_re_s5,
    input  wire signed [         33:0] z_im_s5,
    input  wire        [         23:0] noise_s5,
    output reg         [         15:0] s_mantissa_s10,
    output reg signed  [EXP_WIDTH-1:0] s_exponent_s10,
    output reg         [         15:0] d_mantissa_s11,
    output reg signed  [EXP_WIDTH-1:0] d_exponent_s11,
    output wire signed [         15:0] a_re_s13,
    output wire signed [         15:0] a_im_s13,
    output wire signed [EXP_WIDTH-1:0] a_exponent_s13
);

  localparam signed [EXP_WIDTH-1:0] EXP_ZERO = 0;
  localparam signed [EXP_WIDTH-1:0] EXP_ONE = 1;
  localparam signed [EXP_WIDTH-1:0] EXP_THIRTEEN = 13;
  localparam signed [EXP_WIDTH-1:0] EXP_FOURTEEN = 14;
  localparam signed [EXP_WIDTH-1:0] EXP_FIFTEEN = 15;
  localparam signed [EXP_WIDTH-1:0] EXP_SIXTEEN = 16;
  localparam signed [EXP_WIDTH-1:0] EXP_SHIFT_CAP = 31;
  localparam signed [EXP_WIDTH-1:0] EXP_ALIGN_CAP = 40;

  // Normalize the exact terms
  wire        [         63:0] fv_m_s7;
  wire signed [EXP_WIDTH-1:0] fv_e_s7;
  wire        [         15:0] fp_m_s7;
  wire signed [EXP_WIDTH-1:0] fp_e_s7;
  wire                        fp_zero_s7;
  wire        [         15:0] fw_m_s7;
  wire signed [EXP_WIDTH-1:0] fw_e_s7;
  wire        [         63:0] cd_re_s7;
  wire        [         63:0] cd_im_s7;
  wire signed [EXP_WIDTH-1:0] cd_e_s7;
  wire                        cd_zero_s7;
  wire        [         31:0] cu_re_s7;
  wire        [         31:0] cu_im_s7;
  wire signed [EXP_WIDTH-1:0] cu_e_s7;
  wire                        cu_zero_s7;
  wire        [         15:0] cz_re_s7;
  wire        [         15:0] cz_im_s7;
  wire signed [EXP_WIDTH-1:0] cz_e_s7;
  wire                        cz_zero_s7;

  snp_eq_fnorm #(
      .IN_WIDTH (24),
      .EXP_WIDTH(EXP_WIDTH),
      .COPIES   (4)
  ) u_norm_noise (
      .clk_s1     (stage_clk[6]),
      .clk_s2     (stage_clk[7]),
      .value      (noise_s5),
      .exponent   (EXP_ZERO),
      .mantissa_s2(fv_m_s7),
      .exponent_s2(fv_e_s7),
      .zero_s2    ()
  );

  snp_eq_fnorm #(
      .IN_WIDTH (33),
      .EXP_WIDTH(EXP_WIDTH)
  ) u_norm_power (
      .clk_s1     (stage_clk[6]),
      .clk_s2     (stage_clk[7]),
      .value      (power_k_s5),
      .exponent   (EXP_ZERO),
      .mantissa_s2(fp_m_s7),
      .exponent_s2(fp_e_s7),
      .zero_s2    (fp_zero_s7)
  );

  snp_eq_fnorm #(
      .IN_WIDTH (34),
      .EXP_WIDTH(EXP_WIDTH)
  ) u_norm_other (
      .clk_s1     (stage_clk[6]),
      .clk_s2     (stage_clk[7]),
      .value      (power_w_s5),
      .exponent   (EXP_ZERO),
      .mantissa_s2(fw_m_s7),
      .exponent_s2(fw_e_s7),
      .zero_s2    ()
  );

  snp_eq_cnorm #(
      .IN_WIDTH (34),
      .EXP_WIDTH(EXP_WIDTH),
      .COPIES   (4)
  ) u_norm_det (
      .clk_s1     (stage_clk[6]),
      .clk_s2     (stage_clk[7]),
      .value_re   (det_re_s5),
      .value_im   (det_im_s5),
      .exponent   (EXP_ZERO),
      .re_s2      (cd_re_s7),
      .im_s2      (cd_im_s7),
      .exponent_s2(cd_e_s7),
      .zero_s2    (cd_zero_s7)
  );

  snp_eq_cnorm #(
      .IN_WIDTH (34),
      .EXP_WIDTH(EXP_WIDTH),
      .COPIES   (2)
  ) u_norm_u (
      .clk_s1     (stage_clk[6]),
      .clk_s2     (stage_clk[7]),
      .value_re   (u_re_s5),
      .value_im   (u_im_s5),
      .exponent   (EXP_ZERO),
      .re_s2      (cu_re_s7),
      .im_s2      (cu_im_s7),
      .exponent_s2(cu_e_s7),
      .zero_s2    (cu_zero_s7)
  );

  snp_eq_cnorm #(
      .IN_WIDTH (34),
      .EXP_WIDTH(EXP_WIDTH)
  ) u_norm_z (
      .clk_s1     (stage_clk[6]),
      .clk_s2     (stage_clk[7]),
      .value_re   (z_re_s5),
      .value_im   (z_im_s5),
      .exponent   (EXP_ZERO),
      .re_s2      (cz_re_s7),
      .im_s2      (cz_im_s7),
      .exponent_s2(cz_e_s7),
      .zero_s2    (cz_zero_s7)
  );

  // Square the determinant
  wire signed [31:0] g_re_product_s9;
  wire signed [31:0] g_im_product_s9;

  snp_mul #(
      .A_WIDTH(16),
      .B_WIDTH(16)
  ) u_mul_g_re (
      .clk(mul_clk),
      .a  (cd_re_s7[15:0]),
      .b  (cd_re_s7[31:16]),
      .p  (g_re_product_s9)
  );

  snp_mul #(
      .A_WIDTH(16),
      .B_WIDTH(16)
  ) u_mul_g_im (
      .clk(mul_clk),
      .a  (cd_im_s7[15:0]),
      .b  (cd_im_s7[31:16]),
      .p  (g_im_product_s9)
  );

  // Scale the powers by the noise
  wire [33:0] vp_product_s9;
  wire [33:0] s_product_s9;

  snp_mul #(
      .A_WIDTH(17),
      .B_WIDTH(17)
  ) u_mul_vp (
      .clk(mul_clk),
      .a  ({1'b0, fv_m_s7[15:0]}),
      .b  ({1'b0, fp_m_s7}),
      .p  (vp_product_s9)
  );

  snp_mul #(
      .A_WIDTH(17),
      .B_WIDTH(17)
  ) u_mul_s (
      .clk(mul_clk),
      .a  ({1'b0, fv_m_s7[31:16]}),
      .b  ({1'b0, fw_m_s7}),
      .p  (s_product_s9)
  );

  // Project the signal on the determinant
  wire signed [31:0] a1_re_re_s9;
  wire signed [31:0] a1_im_im_s9;
  wire signed [31:0] a1_re_im_s9;
  wire signed [31:0] a1_im_re_s9;

  snp_mul #(
      .A_WIDTH(16),
      .B_WIDTH(16)
  ) u_mul_a1_re_re (
      .clk(mul_clk),
      .a  (cd_re_s7[47:32]),
      .b  (cu_re_s7[15:0]),
      .p  (a1_re_re_s9)
  );

  snp_mul #(
      .A_WIDTH(16),
      .B_WIDTH(16)
  ) u_mul_a1_im_im (
      .clk(mul_clk),
      .a  (cd_im_s7[47:32]),
      .b  (cu_im_s7[15:0]),
      .p  (a1_im_im_s9)
  );

  snp_mul #(
      .A_WIDTH(16),
      .B_WIDTH(16)
  ) u_mul_a1_re_im (
      .clk(mul_clk),
      .a  (cd_re_s7[63:48]),
      .b  (cu_im_s7[31:16]),
      .p  (a1_re_im_s9)
  );

  snp_mul #(
      .A_WIDTH(16),
      .B_WIDTH(16)
  ) u_mul_a1_im_re (
      .clk(mul_clk),
      .a  (cd_im_s7[63:48]),
      .b  (cu_re_s7[31:16]),
      .p  (a1_im_re_s9)
  );

  // Scale the matched filter by the noise
  wire signed [32:0] a2_re_product_s9;
  wire signed [32:0] a2_im_product_s9;

  snp_mul #(
      .A_WIDTH(17),
      .B_WIDTH(16)
  ) u_mul_a2_re (
      .clk(mul_clk),
      .a  ({1'b0, fv_m_s7[47:32]}),
      .b  (cz_re_s7),
      .p  (a2_re_product_s9)
  );

  snp_mul #(
      .A_WIDTH(17),
      .B_WIDTH(16)
  ) u_mul_a2_im (
      .clk(mul_clk),
      .a  ({1'b0, fv_m_s7[63:48]}),
      .b  (cz_im_s7),
      .p  (a2_im_product_s9)
  );

  // Carry the exponents of the products
  reg signed [EXP_WIDTH-1:0] g_e_s8;
  reg signed [EXP_WIDTH-1:0] vp_e_s8;
  reg signed [EXP_WIDTH-1:0] s_e_s8;
  reg signed [EXP_WIDTH-1:0] a1_e_s8;
  reg signed [EXP_WIDTH-1:0] a2_e_s8;
  reg                        g_zero_s8;
  reg                        vp_zero_s8;
  reg                        a1_zero_s8;
  reg                        a2_zero_s8;
  reg signed [EXP_WIDTH-1:0] g_e_s9;
  reg signed [EXP_WIDTH-1:0] vp_e_s9;
  reg signed [EXP_WIDTH-1:0] s_e_s9;
  reg signed [EXP_WIDTH-1:0] a1_e_s9;
  reg signed [EXP_WIDTH-1:0] a2_e_s9;
  reg                        g_zero_s9;
  reg                        vp_zero_s9;
  reg                        a1_zero_s9;
  reg                        a2_zero_s9;

  always @(posedge stage_clk[8]) begin
    g_e_s8     <= cd_e_s7 + cd_e_s7;
    vp_e_s8    <= fv_e_s7 + fp_e_s7;
    s_e_s8     <= fv_e_s7 + fw_e_s7;
    a1_e_s8    <= cd_e_s7 + cu_e_s7;
    a2_e_s8    <= fv_e_s7 + cz_e_s7;
    g_zero_s8  <= cd_zero_s7;
    vp_zero_s8 <= fp_zero_s7;
    a1_zero_s8 <= cd_zero_s7 | cu_zero_s7;
    a2_zero_s8 <= cz_zero_s7;
  end

  always @(posedge stage_clk[9]) begin
    g_e_s9     <= g_e_s8;
    vp_e_s9    <= vp_e_s8;
    s_e_s9     <= s_e_s8;
    a1_e_s9    <= a1_e_s8;
    a2_e_s9    <= a2_e_s8;
    g_zero_s9  <= g_zero_s8;
    vp_zero_s9 <= vp_zero_s8;
    a1_zero_s9 <= a1_zero_s8;
    a2_zero_s9 <= a2_zero_s8;
  end

  // Normalize v P and S
  wire        [         15:0] vp_m_norm;
  wire signed [EXP_WIDTH-1:0] vp_e_norm;
  wire                        vp_zero_norm;
  wire        [         15:0] s_m_norm;
  wire signed [EXP_WIDTH-1:0] s_e_norm;

  snp_eq_pnorm #(
      .EXP_WIDTH(EXP_WIDTH)
  ) u_pnorm_vp (
      .product        (vp_product_s9),
      .exponent       (vp_e_s9),
      .mantissa       (vp_m_norm),
      .result_exponent(vp_e_norm),
      .zero           (vp_zero_norm)
  );

  snp_eq_pnorm #(
      .EXP_WIDTH(EXP_WIDTH)
  ) u_pnorm_s (
      .product        (s_product_s9),
      .exponent       (s_e_s9),
      .mantissa       (s_m_norm),
      .result_exponent(s_e_norm),
      .zero           ()
  );

  // Form G, v P, S and the two parts of A
  wire       [           33:0] g_sum = {{2{g_re_product_s9[31]}}, g_re_product_s9} +
      {{2{g_im_product_s9[31]}}, g_im_product_s9};
  wire [33:0] a1_re_sum = {{2{a1_re_re_s9[31]}}, a1_re_re_s9} + {{2{a1_im_im_s9[31]}}, a1_im_im_s9};
  wire [33:0] a1_im_sum = {{2{a1_re_im_s9[31]}}, a1_re_im_s9} - {{2{a1_im_re_s9[31]}}, a1_im_re_s9};
  wire signed [  EXP_WIDTH:0] a_diff = {a1_e_s9[EXP_WIDTH-1], a1_e_s9} -
      {a2_e_s9[EXP_WIDTH-1], a2_e_s9};
  wire a1_larger = !a_diff[EXP_WIDTH];
  wire [EXP_WIDTH:0] a_shift = a1_larger ? a_diff : -a_diff;
  reg [15:0] g_m_s10;
  reg signed [EXP_WIDTH-1:0] g_e_s10;
  reg g_zero_s10;
  reg [15:0] vp_m_s10;
  reg signed [EXP_WIDTH-1:0] vp_e_s10;
  reg vp_zero_s10;
  reg signed [33:0] a_big_re_s10;
  reg signed [33:0] a_big_im_s10;
  reg signed [33:0] a_small_re_s10;
  reg signed [33:0] a_small_im_s10;
  reg signed [EXP_WIDTH-1:0] a_e_s10;
  reg [11:0] a_amount_s10;
  wire signed [33:0] a2_re_wide = {a2_re_product_s9[32], a2_re_product_s9};
  wire signed [33:0] a2_im_wide = {a2_im_product_s9[32], a2_im_product_s9};
  wire [5:0] a_amount = a_shift > {1'b0, EXP_ALIGN_CAP} ? 6'd40 : a_shift[5:0];

  always @(posedge stage_clk[10]) begin
    if (g_sum[31]) begin
      g_m_s10 <= g_sum[31:16];
      g_e_s10 <= g_e_s9 + EXP_SIXTEEN;
    end else if (g_sum[30]) begin
      g_m_s10 <= g_sum[30:15];
      g_e_s10 <= g_e_s9 + EXP_FIFTEEN;
    end else if (g_sum[29]) begin
      g_m_s10 <= g_sum[29:14];
      g_e_s10 <= g_e_s9 + EXP_FOURTEEN;
    end else begin
      g_m_s10 <= g_sum[28:13];
      g_e_s10 <= g_e_s9 + EXP_THIRTEEN;
    end
    g_zero_s10     <= g_zero_s9;
    vp_m_s10       <= vp_zero_s9 ? 16'd0 : vp_m_norm;
    vp_e_s10       <= vp_zero_s9 ? EXP_ZERO : vp_e_norm;
    vp_zero_s10    <= vp_zero_s9 | vp_zero_norm;
    s_mantissa_s10 <= s_m_norm;
    s_exponent_s10 <= s_e_norm;
  end

  // Order the two parts of A by exponent, a zero part becomes the smaller one
  always @(posedge stage_clk[10]) begin
    if (a1_zero_s9) begin
      a_big_re_s10   <= a2_re_wide;
      a_big_im_s10   <= a2_im_wide;
      a_small_re_s10 <= 34'sd0;
      a_small_im_s10 <= 34'sd0;
      a_e_s10        <= a2_e_s9;
    end else if (a2_zero_s9 || a1_larger) begin
      a_big_re_s10   <= a1_re_sum;
      a_big_im_s10   <= a1_im_sum;
      a_small_re_s10 <= a2_zero_s9 ? 34'sd0 : a2_re_wide;
      a_small_im_s10 <= a2_zero_s9 ? 34'sd0 : a2_im_wide;
      a_e_s10        <= a1_e_s9;
    end else begin
      a_big_re_s10   <= a2_re_wide;
      a_big_im_s10   <= a2_im_wide;
      a_small_re_s10 <= a1_re_sum;
      a_small_im_s10 <= a1_im_sum;
      a_e_s10        <= a2_e_s9;
    end
  end

  // Keep one copy of the shift for each part
  (* keep *)
  always @(posedge stage_clk[10]) begin
    a_amount_s10 <= {a_amount, a_amount};
  end

  // Add G and v P, then renormalize D in the same cycle
  wire signed [EXP_WIDTH:0] d_diff = {g_e_s10[EXP_WIDTH-1], g_e_s10} - {vp_e_s10[EXP_WIDTH-1], vp_e_s10};
  wire g_larger = !d_diff[EXP_WIDTH];
  wire [EXP_WIDTH:0] d_shift = g_larger ? d_diff : -d_diff;
  wire [4:0] d_amount = d_shift > {1'b0, EXP_SHIFT_CAP} ? 5'd31 : d_shift[4:0];
  wire [15:0] d_big = g_larger ? g_m_s10 : vp_m_s10;
  wire [15:0] d_small = g_larger ? vp_m_s10 : g_m_s10;
  wire signed [EXP_WIDTH-1:0] d_big_e = g_larger ? g_e_s10 : vp_e_s10;
  reg [16:0] d_sum;
  reg signed [EXP_WIDTH-1:0] d_sum_e;

  always @(*) begin
    if (g_zero_s10) begin
      d_sum   = {1'b0, vp_m_s10};
      d_sum_e = vp_e_s10;
    end else if (vp_zero_s10) begin
      d_sum   = {1'b0, g_m_s10};
      d_sum_e = g_e_s10;
    end else begin
      d_sum   = {1'b0, d_big} + {1'b0, d_small >> d_amount};
      d_sum_e = d_big_e;
    end
  end

  always @(posedge stage_clk[11]) begin
    if (g_zero_s10 && vp_zero_s10) begin
      d_mantissa_s11 <= 16'd0;
      d_exponent_s11 <= EXP_ZERO;
    end else if (d_sum[16]) begin
      d_mantissa_s11 <= d_sum[16:1];
      d_exponent_s11 <= d_sum_e + EXP_ONE;
    end else begin
      d_mantissa_s11 <= d_sum[15:0];
      d_exponent_s11 <= d_sum_e;
    end
  end

  // Add the two parts of A
  reg signed [33:0] a_re_s11;
  reg signed [33:0] a_im_s11;
  reg signed [EXP_WIDTH-1:0] a_e_s11;

  always @(posedge stage_clk[11]) begin
    a_re_s11 <= a_big_re_s10 + (a_small_re_s10 >>> a_amount_s10[5:0]);
    a_im_s11 <= a_big_im_s10 + (a_small_im_s10 >>> a_amount_s10[11:6]);
    a_e_s11  <= a_e_s10;
  end

  // Normalize A
  snp_eq_cnorm #(
      .IN_WIDTH (34),
      .EXP_WIDTH(EXP_WIDTH)
  ) u_norm_a (
      .clk_s1     (stage_clk[12]),
      .clk_s2     (stage_clk[13]),
      .value_re   (a_re_s11),
      .value_im   (a_im_s11),
      .exponent   (a_e_s11),
      .re_s2      (a_re_s13),
      .im_s2      (a_im_s13),
      .exponent_s2(a_exponent_s13),
      .zero_s2    ()
  );

endmodule

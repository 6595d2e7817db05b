// Per-layer MMSE solve

module snp_eq_solve #(
    parameter EXP_WIDTH = 10
) (
    input  wire                        clk,
    input  wire signed [         15:0] hk0_re,
    input  wire signed [         15:0] hk0_im,
    input  wire signed [         15:0] hk1_re,
    input  wire signed [         15:0] hk1_im,
    input  wire signed [         15:0] ho0_re,
    input  wire signed [         15:0] ho0_im,
    input  wire signed [         15:0] ho1_re,
    input  wire signed [         15:0] ho1_im,
    input  wire signed [         15:0] y0_re,
    input  wire signed [         15:0] y0_im,
    input  wire signed [         15:0] y1_re,
    input  wire signed [         15:0] y1_im,
    input  wire        [         23:0] noise,
    output reg signed  [         15:0] x_re_s28,
    output reg signed  [         15:0] x_im_s28,
    output reg         [         15:0] sinr_mantissa_s28,
    output reg signed  [EXP_WIDTH-1:0] sinr_exponent_s28
);

  localparam integer FIRST_PRODUCTS = 32;
  localparam integer SECOND_PRODUCTS = 10;
  localparam integer S_DELAY = 13;
  localparam integer D_DELAY = 14;
  localparam integer A_DELAY = 13;
  localparam integer FLOAT_WIDTH = 16 + EXP_WIDTH + 1;
  localparam integer COMPLEX_WIDTH = 32 + EXP_WIDTH;
  localparam signed [EXP_WIDTH-1:0] EXP_ZERO = 0;
  localparam signed [EXP_WIDTH-1:0] EXP_ONE = 1;
  localparam signed [EXP_WIDTH-1:0] EXP_THIRTEEN = 13;
  localparam signed [EXP_WIDTH-1:0] EXP_FOURTEEN = 14;
  localparam signed [EXP_WIDTH-1:0] EXP_FIFTEEN = 15;
  localparam signed [EXP_WIDTH-1:0] EXP_SIXTEEN = 16;
  localparam signed [EXP_WIDTH-1:0] EXP_SHIFT_CAP = 31;
  localparam signed [EXP_WIDTH-1:0] EXP_ALIGN_CAP = 40;
  localparam signed [EXP_WIDTH-1:0] EXP_OUT_POINT = 11;
  localparam signed [EXP_WIDTH-1:0] EXP_RIGHT_CAP = 48;
  localparam signed [EXP_WIDTH-1:0] EXP_LEFT_CAP = 17;

  // Normalize a product of two normalized mantissas
  // Call it from continuous assignments only. The Yosys slang frontend turns the inputs of a
  // function called from more than one clocked block into conflicting registers.
  function [FLOAT_WIDTH-1:0] product_norm;
    input [33:0] product;
    input signed [EXP_WIDTH-1:0] exponent;
    begin
      if (product[31]) begin
        product_norm = {1'b0, product[31:16], exponent + EXP_SIXTEEN};
      end else if (product[30]) begin
        product_norm = {1'b0, product[30:15], exponent + EXP_FIFTEEN};
      end else begin
        product_norm = {1'b1, 16'd0, EXP_ZERO};
      end
    end
  endfunction

  // Exact products
  wire [FIRST_PRODUCTS*16-1:0] first_a;
  wire [FIRST_PRODUCTS*16-1:0] first_b;
  wire [FIRST_PRODUCTS*32-1:0] first_p;

  assign first_a = {
    hk1_im,
    hk1_re,
    hk0_im,
    hk0_re,
    hk1_im,
    hk1_re,
    hk0_im,
    hk0_re,
    ho0_im,
    ho0_re,
    ho1_im,
    ho1_re,
    ho0_im,
    ho0_re,
    ho1_im,
    ho1_re,
    ho0_im,
    ho0_re,
    hk0_im,
    hk0_re,
    ho0_im,
    ho0_re,
    hk0_im,
    hk0_re,
    ho1_im,
    ho1_re,
    ho0_im,
    ho0_re,
    hk1_im,
    hk1_re,
    hk0_im,
    hk0_re
  };
  assign first_b = {
    y1_re,
    y1_im,
    y0_re,
    y0_im,
    y1_im,
    y1_re,
    y0_im,
    y0_re,
    y1_re,
    y1_im,
    y0_re,
    y0_im,
    y1_im,
    y1_re,
    y0_im,
    y0_re,
    hk1_re,
    hk1_im,
    ho1_re,
    ho1_im,
    hk1_im,
    hk1_re,
    ho1_im,
    ho1_re,
    ho1_im,
    ho1_re,
    ho0_im,
    ho0_re,
    hk1_im,
    hk1_re,
    hk0_im,
    hk0_re
  };

  genvar product_index;
  generate
    for (
        product_index = 0; product_index < FIRST_PRODUCTS; product_index = product_index + 1
    ) begin : g_first
      snp_mul #(
          .A_WIDTH(16),
          .B_WIDTH(16)
      ) u_mul (
          .clk(clk),
          .a  (first_a[product_index*16+:16]),
          .b  (first_b[product_index*16+:16]),
          .p  (first_p[product_index*32+:32])
      );
    end
  endgenerate

  // Sum the exact terms
  wire signed [33:0] term[0:FIRST_PRODUCTS-1];
  genvar term_index;
  generate
    for (term_index = 0; term_index < FIRST_PRODUCTS; term_index = term_index + 1) begin : g_term
      assign term[term_index] = {{2{first_p[term_index*32+31]}}, first_p[term_index*32+:32]};
    end
  endgenerate

  reg [23:0] noise_s1;
  reg [23:0] noise_s2;
  reg [23:0] noise_s3;
  reg [33:0] power_k_s3;
  reg [33:0] power_w_s3;
  reg signed [33:0] det_re_s3;
  reg signed [33:0] det_im_s3;
  reg signed [33:0] u_re_s3;
  reg signed [33:0] u_im_s3;
  reg signed [33:0] z_re_s3;
  reg signed [33:0] z_im_s3;

  always @(posedge clk) begin
    noise_s1   <= noise;
    noise_s2   <= noise_s1;
    noise_s3   <= noise_s2;
    power_k_s3 <= term[0] + term[1] + term[2] + term[3];
    power_w_s3 <= term[4] + term[5] + term[6] + term[7] + {10'd0, noise_s2};
    det_re_s3  <= term[8] - term[9] - term[10] + term[11];
    det_im_s3  <= term[12] + term[13] - term[14] - term[15];
    u_re_s3    <= term[16] - term[17] - term[18] + term[19];
    u_im_s3    <= term[20] + term[21] - term[22] - term[23];
    z_re_s3    <= term[24] + term[25] + term[26] + term[27];
    z_im_s3    <= term[28] - term[29] + term[30] - term[31];
  end

  // Normalize the exact terms
  wire        [         15:0] fv_m_s5;
  wire signed [EXP_WIDTH-1:0] fv_e_s5;
  wire        [         15:0] fp_m_s5;
  wire signed [EXP_WIDTH-1:0] fp_e_s5;
  wire                        fp_zero_s5;
  wire        [         15:0] fw_m_s5;
  wire signed [EXP_WIDTH-1:0] fw_e_s5;
  wire signed [         15:0] cd_re_s5;
  wire signed [         15:0] cd_im_s5;
  wire signed [EXP_WIDTH-1:0] cd_e_s5;
  wire                        cd_zero_s5;
  wire signed [         15:0] cu_re_s5;
  wire signed [         15:0] cu_im_s5;
  wire signed [EXP_WIDTH-1:0] cu_e_s5;
  wire                        cu_zero_s5;
  wire signed [         15:0] cz_re_s5;
  wire signed [         15:0] cz_im_s5;
  wire signed [EXP_WIDTH-1:0] cz_e_s5;
  wire                        cz_zero_s5;

  snp_eq_fnorm #(
      .IN_WIDTH (24),
      .EXP_WIDTH(EXP_WIDTH)
  ) u_norm_noise (
      .clk        (clk),
      .value      (noise_s3),
      .exponent   (EXP_ZERO),
      .mantissa_s2(fv_m_s5),
      .exponent_s2(fv_e_s5),
      .zero_s2    ()
  );

  snp_eq_fnorm #(
      .IN_WIDTH (33),
      .EXP_WIDTH(EXP_WIDTH)
  ) u_norm_power (
      .clk        (clk),
      .value      (power_k_s3[32:0]),
      .exponent   (EXP_ZERO),
      .mantissa_s2(fp_m_s5),
      .exponent_s2(fp_e_s5),
      .zero_s2    (fp_zero_s5)
  );

  snp_eq_fnorm #(
      .IN_WIDTH (34),
      .EXP_WIDTH(EXP_WIDTH)
  ) u_norm_other (
      .clk        (clk),
      .value      (power_w_s3),
      .exponent   (EXP_ZERO),
      .mantissa_s2(fw_m_s5),
      .exponent_s2(fw_e_s5),
      .zero_s2    ()
  );

  snp_eq_cnorm #(
      .IN_WIDTH (34),
      .EXP_WIDTH(EXP_WIDTH)
  ) u_norm_det (
      .clk        (clk),
      .value_re   (det_re_s3),
      .value_im   (det_im_s3),
      .exponent   (EXP_ZERO),
      .re_s2      (cd_re_s5),
      .im_s2      (cd_im_s5),
      .exponent_s2(cd_e_s5),
      .zero_s2    (cd_zero_s5)
  );

  snp_eq_cnorm #(
      .IN_WIDTH (34),
      .EXP_WIDTH(EXP_WIDTH)
  ) u_norm_u (
      .clk        (clk),
      .value_re   (u_re_s3),
      .value_im   (u_im_s3),
      .exponent   (EXP_ZERO),
      .re_s2      (cu_re_s5),
      .im_s2      (cu_im_s5),
      .exponent_s2(cu_e_s5),
      .zero_s2    (cu_zero_s5)
  );

  snp_eq_cnorm #(
      .IN_WIDTH (34),
      .EXP_WIDTH(EXP_WIDTH)
  ) u_norm_z (
      .clk        (clk),
      .value_re   (z_re_s3),
      .value_im   (z_im_s3),
      .exponent   (EXP_ZERO),
      .re_s2      (cz_re_s5),
      .im_s2      (cz_im_s5),
      .exponent_s2(cz_e_s5),
      .zero_s2    (cz_zero_s5)
  );

  // Second products
  wire [SECOND_PRODUCTS*17-1:0] second_a;
  wire [SECOND_PRODUCTS*17-1:0] second_b;
  wire [SECOND_PRODUCTS*34-1:0] second_p;
  wire [                  16:0] fv_wide = {1'b0, fv_m_s5};

  assign second_a = {
    fv_wide,
    fv_wide,
    {cd_im_s5[15], cd_im_s5},
    {cd_re_s5[15], cd_re_s5},
    {cd_im_s5[15], cd_im_s5},
    {cd_re_s5[15], cd_re_s5},
    fv_wide,
    fv_wide,
    {cd_im_s5[15], cd_im_s5},
    {cd_re_s5[15], cd_re_s5}
  };
  assign second_b = {
    {cz_im_s5[15], cz_im_s5},
    {cz_re_s5[15], cz_re_s5},
    {cu_re_s5[15], cu_re_s5},
    {cu_im_s5[15], cu_im_s5},
    {cu_im_s5[15], cu_im_s5},
    {cu_re_s5[15], cu_re_s5},
    {1'b0, fw_m_s5},
    {1'b0, fp_m_s5},
    {cd_im_s5[15], cd_im_s5},
    {cd_re_s5[15], cd_re_s5}
  };

  generate
    for (
        product_index = 0; product_index < SECOND_PRODUCTS; product_index = product_index + 1
    ) begin : g_second
      snp_mul #(
          .A_WIDTH(17),
          .B_WIDTH(17)
      ) u_mul (
          .clk(clk),
          .a  (second_a[product_index*17+:17]),
          .b  (second_b[product_index*17+:17]),
          .p  (second_p[product_index*34+:34])
      );
    end
  endgenerate

  wire signed [33:0] second[0:SECOND_PRODUCTS-1];
  generate
    for (
        term_index = 0; term_index < SECOND_PRODUCTS; term_index = term_index + 1
    ) begin : g_second_term
      assign second[term_index] = second_p[term_index*34+:34];
    end
  endgenerate

  // Exponents of the second products
  reg signed [EXP_WIDTH-1:0] g_e_s6;
  reg signed [EXP_WIDTH-1:0] vp_e_s6;
  reg signed [EXP_WIDTH-1:0] s_e_s6;
  reg signed [EXP_WIDTH-1:0] a1_e_s6;
  reg signed [EXP_WIDTH-1:0] a2_e_s6;
  reg                        g_zero_s6;
  reg                        vp_zero_s6;
  reg                        a1_zero_s6;
  reg                        a2_zero_s6;
  reg signed [EXP_WIDTH-1:0] g_e_s7;
  reg signed [EXP_WIDTH-1:0] vp_e_s7;
  reg signed [EXP_WIDTH-1:0] s_e_s7;
  reg signed [EXP_WIDTH-1:0] a1_e_s7;
  reg signed [EXP_WIDTH-1:0] a2_e_s7;
  reg                        g_zero_s7;
  reg                        vp_zero_s7;
  reg                        a1_zero_s7;
  reg                        a2_zero_s7;

  always @(posedge clk) begin
    g_e_s6     <= cd_e_s5 + cd_e_s5;
    vp_e_s6    <= fv_e_s5 + fp_e_s5;
    s_e_s6     <= fv_e_s5 + fw_e_s5;
    a1_e_s6    <= cd_e_s5 + cu_e_s5;
    a2_e_s6    <= fv_e_s5 + cz_e_s5;
    g_zero_s6  <= cd_zero_s5;
    vp_zero_s6 <= fp_zero_s5;
    a1_zero_s6 <= cd_zero_s5 | cu_zero_s5;
    a2_zero_s6 <= cz_zero_s5;
    g_e_s7     <= g_e_s6;
    vp_e_s7    <= vp_e_s6;
    s_e_s7     <= s_e_s6;
    a1_e_s7    <= a1_e_s6;
    a2_e_s7    <= a2_e_s6;
    g_zero_s7  <= g_zero_s6;
    vp_zero_s7 <= vp_zero_s6;
    a1_zero_s7 <= a1_zero_s6;
    a2_zero_s7 <= a2_zero_s6;
  end

  // Form G, v P, S and the two parts of A
  wire       [           33:0] g_sum = second[0] + second[1];
  wire       [FLOAT_WIDTH-1:0] vp_norm_s7 = product_norm(second[2], vp_e_s7);
  wire       [FLOAT_WIDTH-1:0] s_norm_s7 = product_norm(second[3], s_e_s7);
  reg        [           15:0] g_m_s8;
  reg signed [  EXP_WIDTH-1:0] g_e_s8;
  reg                          g_zero_s8;
  reg        [FLOAT_WIDTH-1:0] vp_s8;
  reg        [FLOAT_WIDTH-1:0] s_s8;
  reg signed [           33:0] a1_re_s8;
  reg signed [           33:0] a1_im_s8;
  reg signed [           33:0] a2_re_s8;
  reg signed [           33:0] a2_im_s8;
  reg signed [  EXP_WIDTH-1:0] a1_e_s8;
  reg signed [  EXP_WIDTH-1:0] a2_e_s8;
  reg                          a1_zero_s8;
  reg                          a2_zero_s8;

  always @(posedge clk) begin
    if (g_sum[31]) begin
      g_m_s8 <= g_sum[31:16];
      g_e_s8 <= g_e_s7 + EXP_SIXTEEN;
    end else if (g_sum[30]) begin
      g_m_s8 <= g_sum[30:15];
      g_e_s8 <= g_e_s7 + EXP_FIFTEEN;
    end else if (g_sum[29]) begin
      g_m_s8 <= g_sum[29:14];
      g_e_s8 <= g_e_s7 + EXP_FOURTEEN;
    end else begin
      g_m_s8 <= g_sum[28:13];
      g_e_s8 <= g_e_s7 + EXP_THIRTEEN;
    end
    g_zero_s8  <= g_zero_s7;
    vp_s8      <= vp_zero_s7 ? {1'b1, 16'd0, EXP_ZERO} : vp_norm_s7;
    s_s8       <= s_norm_s7;
    a1_re_s8   <= second[4] + second[5];
    a1_im_s8   <= second[6] - second[7];
    a2_re_s8   <= second[8];
    a2_im_s8   <= second[9];
    a1_e_s8    <= a1_e_s7;
    a2_e_s8    <= a2_e_s7;
    a1_zero_s8 <= a1_zero_s7;
    a2_zero_s8 <= a2_zero_s7;
  end

  // Add G and v P
  wire [15:0] vp_m_s8 = vp_s8[EXP_WIDTH+:16];
  wire signed [EXP_WIDTH-1:0] vp_e_s8 = vp_s8[EXP_WIDTH-1:0];
  wire vp_zero_s8 = vp_s8[FLOAT_WIDTH-1];
  wire signed [   EXP_WIDTH:0] d_diff = {g_e_s8[EXP_WIDTH-1], g_e_s8} - {vp_e_s8[EXP_WIDTH-1], vp_e_s8};
  wire g_larger = !d_diff[EXP_WIDTH];
  wire [EXP_WIDTH:0] d_shift = g_larger ? d_diff : -d_diff;
  wire [4:0] d_amount = d_shift > {1'b0, EXP_SHIFT_CAP} ? 5'd31 : d_shift[4:0];
  wire [15:0] d_big = g_larger ? g_m_s8 : vp_m_s8;
  wire [15:0] d_small = g_larger ? vp_m_s8 : g_m_s8;
  wire signed [EXP_WIDTH-1:0] d_big_e = g_larger ? g_e_s8 : vp_e_s8;
  reg [16:0] d_sum_s9;
  reg signed [EXP_WIDTH-1:0] d_e_s9;
  reg d_zero_s9;

  always @(posedge clk) begin
    if (g_zero_s8) begin
      d_sum_s9 <= {1'b0, vp_m_s8};
      d_e_s9   <= vp_e_s8;
    end else if (vp_zero_s8) begin
      d_sum_s9 <= {1'b0, g_m_s8};
      d_e_s9   <= g_e_s8;
    end else begin
      d_sum_s9 <= {1'b0, d_big} + {1'b0, d_small >> d_amount};
      d_e_s9   <= d_big_e;
    end
    d_zero_s9 <= g_zero_s8 & vp_zero_s8;
  end

  // Add the two parts of A
  wire signed [  EXP_WIDTH:0] a_diff = {a1_e_s8[EXP_WIDTH-1], a1_e_s8} - {a2_e_s8[EXP_WIDTH-1], a2_e_s8};
  wire a1_larger = !a_diff[EXP_WIDTH];
  wire [EXP_WIDTH:0] a_shift = a1_larger ? a_diff : -a_diff;
  wire [5:0] a_amount = a_shift > {1'b0, EXP_ALIGN_CAP} ? 6'd40 : a_shift[5:0];
  reg signed [33:0] a_re_s9;
  reg signed [33:0] a_im_s9;
  reg signed [EXP_WIDTH-1:0] a_e_s9;

  always @(posedge clk) begin
    if (a1_zero_s8) begin
      a_re_s9 <= a2_re_s8;
      a_im_s9 <= a2_im_s8;
      a_e_s9  <= a2_e_s8;
    end else if (a2_zero_s8) begin
      a_re_s9 <= a1_re_s8;
      a_im_s9 <= a1_im_s8;
      a_e_s9  <= a1_e_s8;
    end else if (a1_larger) begin
      a_re_s9 <= a1_re_s8 + (a2_re_s8 >>> a_amount);
      a_im_s9 <= a1_im_s8 + (a2_im_s8 >>> a_amount);
      a_e_s9  <= a1_e_s8;
    end else begin
      a_re_s9 <= (a1_re_s8 >>> a_amount) + a2_re_s8;
      a_im_s9 <= (a1_im_s8 >>> a_amount) + a2_im_s8;
      a_e_s9  <= a2_e_s8;
    end
  end

  // Renormalize D
  reg [FLOAT_WIDTH-1:0] d_s10;

  always @(posedge clk) begin
    if (d_zero_s9) begin
      d_s10 <= {1'b1, 16'd0, EXP_ZERO};
    end else if (d_sum_s9[16]) begin
      d_s10 <= {1'b0, d_sum_s9[16:1], d_e_s9 + EXP_ONE};
    end else begin
      d_s10 <= {1'b0, d_sum_s9[15:0], d_e_s9};
    end
  end

  // Normalize A
  wire signed [         15:0] a_re_s11;
  wire signed [         15:0] a_im_s11;
  wire signed [EXP_WIDTH-1:0] a_e_s11;

  snp_eq_cnorm #(
      .IN_WIDTH (34),
      .EXP_WIDTH(EXP_WIDTH)
  ) u_norm_a (
      .clk        (clk),
      .value_re   (a_re_s9),
      .value_im   (a_im_s9),
      .exponent   (a_e_s9),
      .re_s2      (a_re_s11),
      .im_s2      (a_im_s11),
      .exponent_s2(a_e_s11),
      .zero_s2    ()
  );

  // Delay S, D and A to their later uses
  reg     [  FLOAT_WIDTH-1:0] s_delay     [0:S_DELAY-1];
  reg     [  FLOAT_WIDTH-1:0] d_delay     [0:D_DELAY-1];
  reg     [COMPLEX_WIDTH-1:0] a_delay     [0:A_DELAY-1];
  integer                     delay_index;

  always @(posedge clk) begin
    s_delay[0] <= s_s8;
    d_delay[0] <= d_s10;
    a_delay[0] <= {a_re_s11, a_im_s11, a_e_s11};
    for (delay_index = 1; delay_index < S_DELAY; delay_index = delay_index + 1) begin
      s_delay[delay_index] <= s_delay[delay_index-1];
    end
    for (delay_index = 1; delay_index < D_DELAY; delay_index = delay_index + 1) begin
      d_delay[delay_index] <= d_delay[delay_index-1];
    end
    for (delay_index = 1; delay_index < A_DELAY; delay_index = delay_index + 1) begin
      a_delay[delay_index] <= a_delay[delay_index-1];
    end
  end

  // S at s10 and s21, D at s21 and s24, A at s24
  wire       [  FLOAT_WIDTH-1:0] s_s10 = s_delay[1];
  wire       [  FLOAT_WIDTH-1:0] s_s21 = s_delay[12];
  wire       [  FLOAT_WIDTH-1:0] d_s21 = d_delay[10];
  wire       [  FLOAT_WIDTH-1:0] d_s24 = d_delay[13];
  wire       [COMPLEX_WIDTH-1:0] a_s24 = a_delay[12];

  // Q = D S
  wire       [             33:0] q_product_s12;
  reg signed [    EXP_WIDTH-1:0] q_e_s11;
  reg signed [    EXP_WIDTH-1:0] q_e_s12;
  reg        [  FLOAT_WIDTH-1:0] q_s13;
  wire       [  FLOAT_WIDTH-1:0] q_norm_s12 = product_norm(q_product_s12, q_e_s12);

  snp_mul #(
      .A_WIDTH(17),
      .B_WIDTH(17)
  ) u_mul_q (
      .clk(clk),
      .a  ({1'b0, d_s10[EXP_WIDTH+:16]}),
      .b  ({1'b0, s_s10[EXP_WIDTH+:16]}),
      .p  (q_product_s12)
  );

  always @(posedge clk) begin
    q_e_s11 <= d_s10[EXP_WIDTH-1:0] + s_s10[EXP_WIDTH-1:0];
    q_e_s12 <= q_e_s11;
    q_s13   <= q_norm_s12;
  end

  // R = 1 / Q
  wire        [         15:0] r_m_s21;
  wire signed [EXP_WIDTH-1:0] r_e_s21;

  snp_eq_recip #(
      .EXP_WIDTH(EXP_WIDTH)
  ) u_recip (
      .clk              (clk),
      .mantissa         (q_s13[EXP_WIDTH+:16]),
      .exponent         (q_s13[EXP_WIDTH-1:0]),
      .recip_mantissa_s8(r_m_s21),
      .recip_exponent_s8(r_e_s21)
  );

  // T = S R and B = D R
  wire       [           33:0] t_product_s23;
  wire       [           33:0] b_product_s23;
  reg signed [  EXP_WIDTH-1:0] t_e_s22;
  reg signed [  EXP_WIDTH-1:0] t_e_s23;
  reg signed [  EXP_WIDTH-1:0] b_e_s22;
  reg signed [  EXP_WIDTH-1:0] b_e_s23;
  reg        [FLOAT_WIDTH-1:0] t_s24;
  reg        [FLOAT_WIDTH-1:0] b_s24;
  wire       [FLOAT_WIDTH-1:0] t_norm_s23 = product_norm(t_product_s23, t_e_s23);
  wire       [FLOAT_WIDTH-1:0] b_norm_s23 = product_norm(b_product_s23, b_e_s23);

  snp_mul #(
      .A_WIDTH(17),
      .B_WIDTH(17)
  ) u_mul_t (
      .clk(clk),
      .a  ({1'b0, s_s21[EXP_WIDTH+:16]}),
      .b  ({1'b0, r_m_s21}),
      .p  (t_product_s23)
  );

  snp_mul #(
      .A_WIDTH(17),
      .B_WIDTH(17)
  ) u_mul_b (
      .clk(clk),
      .a  ({1'b0, d_s21[EXP_WIDTH+:16]}),
      .b  ({1'b0, r_m_s21}),
      .p  (b_product_s23)
  );

  always @(posedge clk) begin
    t_e_s22 <= s_s21[EXP_WIDTH-1:0] + r_e_s21;
    b_e_s22 <= d_s21[EXP_WIDTH-1:0] + r_e_s21;
    t_e_s23 <= t_e_s22;
    b_e_s23 <= b_e_s22;
    t_s24   <= t_norm_s23;
    b_s24   <= b_norm_s23;
  end

  // SINR = B D and x = A T
  wire        [         33:0] sinr_product_s26;
  wire signed [         33:0] x_re_product_s26;
  wire signed [         33:0] x_im_product_s26;
  wire signed [         15:0] a_re_s24 = a_s24[EXP_WIDTH+16+:16];
  wire signed [         15:0] a_im_s24 = a_s24[EXP_WIDTH+:16];
  wire signed [EXP_WIDTH-1:0] a_e_s24 = a_s24[EXP_WIDTH-1:0];
  reg signed  [EXP_WIDTH-1:0] sinr_e_s25;
  reg signed  [EXP_WIDTH-1:0] sinr_e_s26;
  reg signed  [EXP_WIDTH-1:0] x_e_s25;
  reg signed  [EXP_WIDTH-1:0] x_e_s26;

  snp_mul #(
      .A_WIDTH(17),
      .B_WIDTH(17)
  ) u_mul_sinr (
      .clk(clk),
      .a  ({1'b0, b_s24[EXP_WIDTH+:16]}),
      .b  ({1'b0, d_s24[EXP_WIDTH+:16]}),
      .p  (sinr_product_s26)
  );

  snp_mul #(
      .A_WIDTH(17),
      .B_WIDTH(17)
  ) u_mul_x_re (
      .clk(clk),
      .a  ({a_re_s24[15], a_re_s24}),
      .b  ({1'b0, t_s24[EXP_WIDTH+:16]}),
      .p  (x_re_product_s26)
  );

  snp_mul #(
      .A_WIDTH(17),
      .B_WIDTH(17)
  ) u_mul_x_im (
      .clk(clk),
      .a  ({a_im_s24[15], a_im_s24}),
      .b  ({1'b0, t_s24[EXP_WIDTH+:16]}),
      .p  (x_im_product_s26)
  );

  always @(posedge clk) begin
    sinr_e_s25 <= b_s24[EXP_WIDTH-1:0] + d_s24[EXP_WIDTH-1:0];
    sinr_e_s26 <= sinr_e_s25;
    x_e_s25    <= a_e_s24 + t_s24[EXP_WIDTH-1:0];
    x_e_s26    <= x_e_s25;
  end

  // Place x at 2048 for 1.0, first the shift
  wire signed [EXP_WIDTH-1:0] x_right = -x_e_s26 - EXP_OUT_POINT;
  wire x_round = x_right > EXP_ZERO;
  wire signed [EXP_WIDTH-1:0] x_left = -x_right;
  wire [5:0] x_right_amount = x_right > EXP_RIGHT_CAP ? 6'd47 : x_right[5:0] - 6'd1;
  wire [4:0] x_left_amount = x_left > EXP_LEFT_CAP ? 5'd17 : x_left[4:0];
  reg signed [51:0] x_re_shift_s27;
  reg signed [51:0] x_im_shift_s27;
  reg x_round_s27;
  reg [FLOAT_WIDTH-1:0] sinr_s27;
  wire [FLOAT_WIDTH-1:0] sinr_norm_s26 = product_norm(sinr_product_s26, sinr_e_s26);

  always @(posedge clk) begin
    if (x_round) begin
      x_re_shift_s27 <= $signed({{18{x_re_product_s26[33]}}, x_re_product_s26}) >>> x_right_amount;
      x_im_shift_s27 <= $signed({{18{x_im_product_s26[33]}}, x_im_product_s26}) >>> x_right_amount;
    end else begin
      x_re_shift_s27 <= $signed({{18{x_re_product_s26[33]}}, x_re_product_s26}) <<< x_left_amount;
      x_im_shift_s27 <= $signed({{18{x_im_product_s26[33]}}, x_im_product_s26}) <<< x_left_amount;
    end
    x_round_s27 <= x_round;
    sinr_s27    <= sinr_norm_s26;
  end

  // Round and saturate
  function signed [15:0] saturate16;
    input signed [51:0] value;
    begin
      if (value > 52'sd32767) begin
        saturate16 = 16'sd32767;
      end else if (value < -52'sd32768) begin
        saturate16 = -16'sd32768;
      end else begin
        saturate16 = value[15:0];
      end
    end
  endfunction

  wire signed [51:0] x_re_rounded = (x_re_shift_s27 + 52'sd1) >>> 1;
  wire signed [51:0] x_im_rounded = (x_im_shift_s27 + 52'sd1) >>> 1;

  always @(posedge clk) begin
    x_re_s28          <= saturate16(x_round_s27 ? x_re_rounded : x_re_shift_s27);
    x_im_s28          <= saturate16(x_round_s27 ? x_im_rounded : x_im_shift_s27);
    sinr_mantissa_s28 <= sinr_s27[EXP_WIDTH+:16];
    sinr_exponent_s28 <= sinr_s27[EXP_WIDTH-1:0];
  end

endmodule

// Per-layer MMSE solve

module snp_eq_solve #(
    parameter EXP_WIDTH = 10
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        test_en,
    input  wire                        seq_srst,
    input  wire        [         29:1] stage_clk,
    input  wire        [          6:0] mul_clk,
    input  wire                        valid_s10,
    input  wire                        valid_s11,
    input  wire                        valid_s13,
    input  wire                        valid_s21,
    input  wire                        valid_s24,
    input  wire                        pair_first,
    input  wire                        pair_second,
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
    output reg signed  [         15:0] x_re_s29,
    output reg signed  [         15:0] x_im_s29,
    output reg         [         15:0] sinr_mantissa_s29,
    output reg signed  [EXP_WIDTH-1:0] sinr_exponent_s29
);

  localparam integer S_DELAY = 11;
  localparam integer D_DELAY = 13;
  localparam integer A_DELAY = 11;
  localparam integer DELAY_ADDR_WIDTH = 4;
  localparam integer FLOAT_WIDTH = 16 + EXP_WIDTH;
  localparam integer COMPLEX_WIDTH = 32 + EXP_WIDTH;
  localparam signed [EXP_WIDTH-1:0] EXP_ZERO = 0;
  localparam signed [EXP_WIDTH-1:0] EXP_OUT_POINT = 11;
  localparam signed [EXP_WIDTH-1:0] EXP_RIGHT_CAP = 48;
  localparam signed [EXP_WIDTH-1:0] EXP_LEFT_CAP = 17;
  localparam integer CLIP_WIDTH = 18;
  localparam signed [CLIP_WIDTH:0] ROUND_ONE = 1;

  // Clip a shifted product to 18 bits
  function [CLIP_WIDTH-1:0] clip;
    input signed [51:0] value;
    begin
      if (value > 52'sd65535) begin
        clip = 18'h0FFFF;
      end else if (value < -52'sd65536) begin
        clip = 18'h30000;
      end else begin
        clip = value[CLIP_WIDTH-1:0];
      end
    end
  endfunction

  // Saturate a rounded value to 16 bits
  function signed [15:0] saturate16;
    input signed [CLIP_WIDTH:0] value;
    begin
      if (value > 19'sd32767) begin
        saturate16 = 16'sd32767;
      end else if (value < -19'sd32768) begin
        saturate16 = -16'sd32768;
      end else begin
        saturate16 = value[15:0];
      end
    end
  endfunction

  // Exact terms
  wire        [32:0] power_k_s5;
  wire        [33:0] power_w_s5;
  wire signed [33:0] det_re_s5;
  wire signed [33:0] det_im_s5;
  wire signed [33:0] u_re_s5;
  wire signed [33:0] u_im_s5;
  wire signed [33:0] z_re_s5;
  wire signed [33:0] z_im_s5;
  wire        [23:0] noise_s5;

  snp_eq_terms u_terms (
      .stage_clk  (stage_clk[5:1]),
      .mul_clk    (mul_clk[0]),
      .pair_first (pair_first),
      .pair_second(pair_second),
      .hk0_re     (hk0_re),
      .hk0_im     (hk0_im),
      .hk1_re     (hk1_re),
      .hk1_im     (hk1_im),
      .ho0_re     (ho0_re),
      .ho0_im     (ho0_im),
      .ho1_re     (ho1_re),
      .ho1_im     (ho1_im),
      .y0_re      (y0_re),
      .y0_im      (y0_im),
      .y1_re      (y1_re),
      .y1_im      (y1_im),
      .noise      (noise),
      .power_k_s5 (power_k_s5),
      .power_w_s5 (power_w_s5),
      .det_re_s5  (det_re_s5),
      .det_im_s5  (det_im_s5),
      .u_re_s5    (u_re_s5),
      .u_im_s5    (u_im_s5),
      .z_re_s5    (z_re_s5),
      .z_im_s5    (z_im_s5),
      .noise_s5   (noise_s5)
  );

  // S, D and A
  wire        [         15:0] s_m_s10;
  wire signed [EXP_WIDTH-1:0] s_e_s10;
  wire        [         15:0] d_m_s11;
  wire signed [EXP_WIDTH-1:0] d_e_s11;
  wire signed [         15:0] a_re_s13;
  wire signed [         15:0] a_im_s13;
  wire signed [EXP_WIDTH-1:0] a_e_s13;

  snp_eq_ratio #(
      .EXP_WIDTH(EXP_WIDTH)
  ) u_ratio (
      .stage_clk     (stage_clk[13:6]),
      .mul_clk       (mul_clk[1]),
      .power_k_s5    (power_k_s5),
      .power_w_s5    (power_w_s5),
      .det_re_s5     (det_re_s5),
      .det_im_s5     (det_im_s5),
      .u_re_s5       (u_re_s5),
      .u_im_s5       (u_im_s5),
      .z_re_s5       (z_re_s5),
      .z_im_s5       (z_im_s5),
      .noise_s5      (noise_s5),
      .s_mantissa_s10(s_m_s10),
      .s_exponent_s10(s_e_s10),
      .d_mantissa_s11(d_m_s11),
      .d_exponent_s11(d_e_s11),
      .a_re_s13      (a_re_s13),
      .a_im_s13      (a_im_s13),
      .a_exponent_s13(a_e_s13)
  );

  // Keep S, D and A for their later uses: S at s11 and s22, D at s22 and
  // s25, A at s25
  reg  [  FLOAT_WIDTH-1:0] s_s11;
  wire [  FLOAT_WIDTH-1:0] s_s22;
  wire [  FLOAT_WIDTH-1:0] d_s22;
  wire [  FLOAT_WIDTH-1:0] d_s25;
  wire [COMPLEX_WIDTH-1:0] a_s25;

  always @(posedge stage_clk[11]) begin
    s_s11 <= {s_m_s10, s_e_s10};
  end

  snp_eq_line #(
      .WIDTH     (FLOAT_WIDTH),
      .DEPTH     (S_DELAY),
      .ADDR_WIDTH(DELAY_ADDR_WIDTH)
  ) u_s_line (
      .clk            (clk),
      .rst_n          (rst_n),
      .test_en        (test_en),
      .seq_srst       (seq_srst),
      .line_write     (valid_s10),
      .line_write_data({s_m_s10, s_e_s10}),
      .line_read      (valid_s21),
      .line_tap_clk   (stage_clk[22]),
      .line_read_data (s_s22)
  );

  snp_eq_line #(
      .WIDTH     (FLOAT_WIDTH),
      .DEPTH     (D_DELAY),
      .ADDR_WIDTH(DELAY_ADDR_WIDTH),
      .TAPS      (2)
  ) u_d_line (
      .clk            (clk),
      .rst_n          (rst_n),
      .test_en        (test_en),
      .seq_srst       (seq_srst),
      .line_write     (valid_s11),
      .line_write_data({d_m_s11, d_e_s11}),
      .line_read      ({valid_s24, valid_s21}),
      .line_tap_clk   ({stage_clk[25], stage_clk[22]}),
      .line_read_data ({d_s25, d_s22})
  );

  snp_eq_line #(
      .WIDTH     (COMPLEX_WIDTH),
      .DEPTH     (A_DELAY),
      .ADDR_WIDTH(DELAY_ADDR_WIDTH)
  ) u_a_line (
      .clk            (clk),
      .rst_n          (rst_n),
      .test_en        (test_en),
      .seq_srst       (seq_srst),
      .line_write     (valid_s13),
      .line_write_data({a_re_s13, a_im_s13, a_e_s13}),
      .line_read      (valid_s24),
      .line_tap_clk   (stage_clk[25]),
      .line_read_data (a_s25)
  );

  // Q = D S
  wire        [         33:0] q_product_s13;
  reg signed  [EXP_WIDTH-1:0] q_e_s12;
  reg signed  [EXP_WIDTH-1:0] q_e_s13;
  wire        [         15:0] q_m_norm;
  wire signed [EXP_WIDTH-1:0] q_e_norm;
  reg         [         15:0] q_m_s14;
  reg signed  [EXP_WIDTH-1:0] q_e_s14;

  snp_mul #(
      .A_WIDTH(17),
      .B_WIDTH(17)
  ) u_mul_q (
      .clk(mul_clk[2]),
      .a  ({1'b0, d_m_s11}),
      .b  ({1'b0, s_s11[EXP_WIDTH+:16]}),
      .p  (q_product_s13)
  );

  snp_eq_pnorm #(
      .EXP_WIDTH(EXP_WIDTH)
  ) u_pnorm_q (
      .product        (q_product_s13),
      .exponent       (q_e_s13),
      .mantissa       (q_m_norm),
      .result_exponent(q_e_norm),
      .zero           ()
  );

  always @(posedge stage_clk[12]) begin
    q_e_s12 <= d_e_s11 + s_s11[EXP_WIDTH-1:0];
  end

  always @(posedge stage_clk[13]) begin
    q_e_s13 <= q_e_s12;
  end

  always @(posedge stage_clk[14]) begin
    q_m_s14 <= q_m_norm;
    q_e_s14 <= q_e_norm;
  end

  // R = 1 / Q
  wire        [         31:0] r_m_s22;
  wire signed [EXP_WIDTH-1:0] r_e_s22;

  snp_eq_recip #(
      .EXP_WIDTH(EXP_WIDTH),
      .COPIES   (2)
  ) u_recip (
      .stage_clk        (stage_clk[22:15]),
      .error_clk        (mul_clk[3]),
      .refine_clk       (mul_clk[4]),
      .mantissa         (q_m_s14),
      .exponent         (q_e_s14),
      .recip_mantissa_s8(r_m_s22),
      .recip_exponent_s8(r_e_s22)
  );

  // T = S R and B = D R
  wire [33:0] t_product_s24;
  wire [33:0] b_product_s24;
  reg signed [EXP_WIDTH-1:0] t_e_s23;
  reg signed [EXP_WIDTH-1:0] t_e_s24;
  reg signed [EXP_WIDTH-1:0] b_e_s23;
  reg signed [EXP_WIDTH-1:0] b_e_s24;
  wire [15:0] t_m_norm;
  wire signed [EXP_WIDTH-1:0] t_e_norm;
  wire [15:0] b_m_norm;
  wire signed [EXP_WIDTH-1:0] b_e_norm;
  reg [31:0] t_m_s25;
  reg signed [EXP_WIDTH-1:0] t_e_s25;
  reg [15:0] b_m_s25;
  reg signed [EXP_WIDTH-1:0] b_e_s25;

  snp_mul #(
      .A_WIDTH(17),
      .B_WIDTH(17)
  ) u_mul_t (
      .clk(mul_clk[5]),
      .a  ({1'b0, s_s22[EXP_WIDTH+:16]}),
      .b  ({1'b0, r_m_s22[15:0]}),
      .p  (t_product_s24)
  );

  snp_mul #(
      .A_WIDTH(17),
      .B_WIDTH(17)
  ) u_mul_b (
      .clk(mul_clk[5]),
      .a  ({1'b0, d_s22[EXP_WIDTH+:16]}),
      .b  ({1'b0, r_m_s22[31:16]}),
      .p  (b_product_s24)
  );

  snp_eq_pnorm #(
      .EXP_WIDTH(EXP_WIDTH)
  ) u_pnorm_t (
      .product        (t_product_s24),
      .exponent       (t_e_s24),
      .mantissa       (t_m_norm),
      .result_exponent(t_e_norm),
      .zero           ()
  );

  snp_eq_pnorm #(
      .EXP_WIDTH(EXP_WIDTH)
  ) u_pnorm_b (
      .product        (b_product_s24),
      .exponent       (b_e_s24),
      .mantissa       (b_m_norm),
      .result_exponent(b_e_norm),
      .zero           ()
  );

  always @(posedge stage_clk[23]) begin
    t_e_s23 <= s_s22[EXP_WIDTH-1:0] + r_e_s22;
    b_e_s23 <= d_s22[EXP_WIDTH-1:0] + r_e_s22;
  end

  always @(posedge stage_clk[24]) begin
    t_e_s24 <= t_e_s23;
    b_e_s24 <= b_e_s23;
  end

  always @(posedge stage_clk[25]) begin
    t_e_s25 <= t_e_norm;
    b_m_s25 <= b_m_norm;
    b_e_s25 <= b_e_norm;
  end

  // Keep one copy of T for each multiplier
  (* keep *)
  always @(posedge stage_clk[25]) begin
    t_m_s25 <= {t_m_norm, t_m_norm};
  end

  // SINR = B D and x = A T
  wire [33:0] sinr_product_s27;
  wire signed [33:0] x_re_product_s27;
  wire signed [33:0] x_im_product_s27;
  wire signed [15:0] a_re_s25 = a_s25[EXP_WIDTH+16+:16];
  wire signed [15:0] a_im_s25 = a_s25[EXP_WIDTH+:16];
  wire signed [EXP_WIDTH-1:0] a_e_s25 = a_s25[EXP_WIDTH-1:0];
  reg signed [EXP_WIDTH-1:0] sinr_e_s26;
  reg signed [EXP_WIDTH-1:0] sinr_e_s27;
  reg signed [EXP_WIDTH-1:0] x_e_s26;
  reg signed [EXP_WIDTH-1:0] x_e_s27;

  snp_mul #(
      .A_WIDTH(17),
      .B_WIDTH(17)
  ) u_mul_sinr (
      .clk(mul_clk[6]),
      .a  ({1'b0, b_m_s25}),
      .b  ({1'b0, d_s25[EXP_WIDTH+:16]}),
      .p  (sinr_product_s27)
  );

  snp_mul #(
      .A_WIDTH(16),
      .B_WIDTH(17)
  ) u_mul_x_re (
      .clk(mul_clk[6]),
      .a  (a_re_s25),
      .b  ({1'b0, t_m_s25[15:0]}),
      .p  (x_re_product_s27[32:0])
  );

  snp_mul #(
      .A_WIDTH(16),
      .B_WIDTH(17)
  ) u_mul_x_im (
      .clk(mul_clk[6]),
      .a  (a_im_s25),
      .b  ({1'b0, t_m_s25[31:16]}),
      .p  (x_im_product_s27[32:0])
  );

  assign x_re_product_s27[33] = x_re_product_s27[32];
  assign x_im_product_s27[33] = x_im_product_s27[32];

  always @(posedge stage_clk[26]) begin
    sinr_e_s26 <= b_e_s25 + d_s25[EXP_WIDTH-1:0];
    x_e_s26    <= a_e_s25 + t_e_s25;
  end

  always @(posedge stage_clk[27]) begin
    sinr_e_s27 <= sinr_e_s26;
    x_e_s27    <= x_e_s26;
  end

  // Place x at 2048 for 1.0, first the shift. The shifted value is clipped to
  // 18 bits, which leaves the rounded and saturated result unchanged.
  wire signed [EXP_WIDTH-1:0] x_right = -x_e_s27 - EXP_OUT_POINT;
  wire x_round = x_right > EXP_ZERO;
  wire signed [EXP_WIDTH-1:0] x_left = -x_right;
  wire [5:0] x_right_amount = x_right > EXP_RIGHT_CAP ? 6'd47 : x_right[5:0] - 6'd1;
  wire [4:0] x_left_amount = x_left > EXP_LEFT_CAP ? 5'd17 : x_left[4:0];
  wire signed [51:0] x_re_wide = {{18{x_re_product_s27[33]}}, x_re_product_s27};
  wire signed [51:0] x_im_wide = {{18{x_im_product_s27[33]}}, x_im_product_s27};
  wire signed [51:0] x_re_shifted = x_round ? x_re_wide >>> x_right_amount :
      x_re_wide <<< x_left_amount;
  wire signed [51:0] x_im_shifted = x_round ? x_im_wide >>> x_right_amount :
      x_im_wide <<< x_left_amount;
  wire [CLIP_WIDTH-1:0] x_re_clipped = clip(x_re_shifted);
  wire [CLIP_WIDTH-1:0] x_im_clipped = clip(x_im_shifted);
  wire [15:0] sinr_m_norm;
  wire signed [EXP_WIDTH-1:0] sinr_e_norm;
  reg signed [CLIP_WIDTH-1:0] x_re_shift_s28;
  reg signed [CLIP_WIDTH-1:0] x_im_shift_s28;
  reg x_round_s28;
  reg [15:0] sinr_m_s28;
  reg signed [EXP_WIDTH-1:0] sinr_e_s28;

  snp_eq_pnorm #(
      .EXP_WIDTH(EXP_WIDTH)
  ) u_pnorm_sinr (
      .product        (sinr_product_s27),
      .exponent       (sinr_e_s27),
      .mantissa       (sinr_m_norm),
      .result_exponent(sinr_e_norm),
      .zero           ()
  );

  always @(posedge stage_clk[28]) begin
    x_re_shift_s28 <= x_re_clipped;
    x_im_shift_s28 <= x_im_clipped;
    x_round_s28    <= x_round;
    sinr_m_s28     <= sinr_m_norm;
    sinr_e_s28     <= sinr_e_norm;
  end

  // Round and saturate
  wire signed [CLIP_WIDTH:0] x_re_widened = {x_re_shift_s28[CLIP_WIDTH-1], x_re_shift_s28};
  wire signed [CLIP_WIDTH:0] x_im_widened = {x_im_shift_s28[CLIP_WIDTH-1], x_im_shift_s28};
  wire signed [CLIP_WIDTH:0] x_re_rounded = x_round_s28 ? (x_re_widened + ROUND_ONE) >>> 1 :
      x_re_widened;
  wire signed [CLIP_WIDTH:0] x_im_rounded = x_round_s28 ? (x_im_widened + ROUND_ONE) >>> 1 :
      x_im_widened;
  wire signed [15:0] x_re_saturated = saturate16(x_re_rounded);
  wire signed [15:0] x_im_saturated = saturate16(x_im_rounded);

  always @(posedge stage_clk[29]) begin
    x_re_s29          <= x_re_saturated;
    x_im_s29          <= x_im_saturated;
    sinr_mantissa_s29 <= sinr_m_s28;
    sinr_exponent_s29 <= sinr_e_s28;
  end

endmodule

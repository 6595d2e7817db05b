// SSS energies and products

module snp_sss_front (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              test_en,
    input  wire              seq_srst,
    input  wire              sss_item_start,
    input  wire              sss_ret_valid,
    input  wire       [63:0] sss_ret_data,
    input  wire       [ 5:0] sss_ret_exp0,
    input  wire       [ 5:0] sss_ret_exp1,
    input  wire       [ 1:0] sss_rd_kind,
    input  wire              sss_rd_second,
    input  wire              sss_rd_last,
    input  wire              sss_rd_pss_sign,
    input  wire              sss_rd_window_clear,
    input  wire              sss_rd_window_zero,
    output reg               sss_energy_done,
    output reg               sss_product_done,
    output reg signed [ 5:0] sss_exp_ref,
    output reg        [ 4:0] sss_norm_shift,
    output reg        [41:0] sss_energy,
    output reg               sss_buf_we,
    output reg        [ 8:0] sss_buf_waddr,
    output reg        [31:0] sss_buf_wdata,
    output wire       [63:0] sss_aligned
);

  `include "snp_defs.vh"

  localparam [1:0] KIND_ENERGY = 2'd0;
  localparam [1:0] KIND_PRODUCT = 2'd1;
  localparam integer MULS = 4;
  localparam integer E_W = 40;
  localparam integer P_W = 42;
  localparam integer Q_W = 38;
  localparam integer OP_W = 20;
  localparam integer P_TERM_W = 17;
  localparam integer WINDOW = 7;
  localparam [5:0] NORM_LEAD = 6'd13;

  // Align a value of exponent ex to the reference exponent
  function [15:0] align;
    input [15:0] value;
    input [5:0] ex;
    input [5:0] ref_exp;
    reg signed [6:0] diff;
    reg signed [16:0] wide;
    reg signed [31:0] shifted;
    reg [4:0] amount;
    begin
      diff = {ref_exp[5], ref_exp} - {ex[5], ex};
      if (diff >= 7'sd16) begin
        align = 16'd0;
      end else if (diff > 7'sd0) begin
        amount = diff[4:0];
        wide   = $signed({value[15], value}) + $signed(17'sd1 <<< (amount - 5'd1));
        wide   = wide >>> amount;
        align  = wide[15:0];
      end else if (diff == 7'sd0 || value == 16'd0) begin
        align = value;
      end else if (diff <= -7'sd16) begin
        align = value[15] ? 16'h8000 : 16'h7fff;
      end else begin
        amount  = 5'd0 - diff[4:0];
        shifted = $signed({{16{value[15]}}, value}) <<< amount;
        if (shifted > 32'sd32767) align = 16'h7fff;
        else if (shifted < -32'sd32768) align = 16'h8000;
        else align = shifted[15:0];
      end
    end
  endfunction

  // Exponents of the PSS and SSS symbols
  reg [5:0] sss_exp_pss0;
  reg [5:0] sss_exp_pss1;
  reg [5:0] sss_exp_sss0;
  reg [5:0] sss_exp_sss1;

  wire sss_rd_energy = sss_ret_valid && sss_rd_kind == KIND_ENERGY;
  wire sss_rd_product = sss_ret_valid && sss_rd_kind == KIND_PRODUCT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_exp_pss0 <= 6'd0;
      sss_exp_pss1 <= 6'd0;
      sss_exp_sss0 <= 6'd0;
      sss_exp_sss1 <= 6'd0;
    end else begin
      if (sss_rd_energy && !sss_rd_second) begin
        sss_exp_pss0 <= sss_ret_exp0;
        sss_exp_pss1 <= sss_ret_exp1;
      end
      if (sss_rd_energy && sss_rd_second) begin
        sss_exp_sss0 <= sss_ret_exp0;
        sss_exp_sss1 <= sss_ret_exp1;
      end
    end
  end

  // Aligned values
  wire [ 5:0] sss_ref = sss_exp_ref;
  wire [15:0] sss_new_re0 = align(sss_ret_data[15:0], sss_ret_exp0, sss_ref);
  wire [15:0] sss_new_im0 = align(sss_ret_data[31:16], sss_ret_exp0, sss_ref);
  wire [15:0] sss_new_re1 = align(sss_ret_data[47:32], sss_ret_exp1, sss_ref);
  wire [15:0] sss_new_im1 = align(sss_ret_data[63:48], sss_ret_exp1, sss_ref);

  // PSS values with their sign, seven subcarriers of both antennas
  function [P_TERM_W-1:0] pss_term;
    input [15:0] value;
    input negate;
    begin
      pss_term = negate ? {P_TERM_W{1'b0}} - {value[15], value} : {value[15], value};
    end
  endfunction

  function [OP_W-1:0] extend_term;
    input [P_TERM_W-1:0] value;
    begin
      extend_term = {{(OP_W - P_TERM_W) {value[P_TERM_W-1]}}, value};
    end
  endfunction

  reg [P_TERM_W-1:0] sss_win_re0[0:WINDOW-1];
  reg [P_TERM_W-1:0] sss_win_im0[0:WINDOW-1];
  reg [P_TERM_W-1:0] sss_win_re1[0:WINDOW-1];
  reg [P_TERM_W-1:0] sss_win_im1[0:WINDOW-1];
  integer tap;

  // Window gate
  wire sss_window_load = sss_rd_product && (!sss_rd_second || sss_rd_window_zero);
  wire sss_window_clk;

  snp_clk_gate u_gate_window (
      .clk    (clk),
      .en     (sss_window_load),
      .test_en(test_en),
      .gclk   (sss_window_clk)
  );

  always @(posedge sss_window_clk) begin
    for (tap = 1; tap < WINDOW; tap = tap + 1) begin
      sss_win_re0[tap] <= sss_rd_window_clear ? {P_TERM_W{1'b0}} : sss_win_re0[tap-1];
      sss_win_im0[tap] <= sss_rd_window_clear ? {P_TERM_W{1'b0}} : sss_win_im0[tap-1];
      sss_win_re1[tap] <= sss_rd_window_clear ? {P_TERM_W{1'b0}} : sss_win_re1[tap-1];
      sss_win_im1[tap] <= sss_rd_window_clear ? {P_TERM_W{1'b0}} : sss_win_im1[tap-1];
    end
    if (sss_rd_second) begin
      sss_win_re0[0] <= {P_TERM_W{1'b0}};
      sss_win_im0[0] <= {P_TERM_W{1'b0}};
      sss_win_re1[0] <= {P_TERM_W{1'b0}};
      sss_win_im1[0] <= {P_TERM_W{1'b0}};
    end else begin
      sss_win_re0[0] <= pss_term(sss_new_re0, sss_rd_pss_sign);
      sss_win_im0[0] <= pss_term(sss_new_im0, sss_rd_pss_sign);
      sss_win_re1[0] <= pss_term(sss_new_re1, sss_rd_pss_sign);
      sss_win_im1[0] <= pss_term(sss_new_im1, sss_rd_pss_sign);
    end
  end

  // Channel estimate of the SSS subcarrier, the oldest tap leaves when a zero enters
  reg [OP_W-1:0] sss_h_re0;
  reg [OP_W-1:0] sss_h_im0;
  reg [OP_W-1:0] sss_h_re1;
  reg [OP_W-1:0] sss_h_im1;
  integer term;

  always @(*) begin
    sss_h_re0 = {OP_W{1'b0}};
    sss_h_im0 = {OP_W{1'b0}};
    sss_h_re1 = {OP_W{1'b0}};
    sss_h_im1 = {OP_W{1'b0}};
    for (term = 0; term < WINDOW - 1; term = term + 1) begin
      sss_h_re0 = sss_h_re0 + extend_term(sss_win_re0[term]);
      sss_h_im0 = sss_h_im0 + extend_term(sss_win_im0[term]);
      sss_h_re1 = sss_h_re1 + extend_term(sss_win_re1[term]);
      sss_h_im1 = sss_h_im1 + extend_term(sss_win_im1[term]);
    end
    if (!sss_rd_window_zero) begin
      sss_h_re0 = sss_h_re0 + extend_term(sss_win_re0[WINDOW-1]);
      sss_h_im0 = sss_h_im0 + extend_term(sss_win_im0[WINDOW-1]);
      sss_h_re1 = sss_h_re1 + extend_term(sss_win_re1[WINDOW-1]);
      sss_h_im1 = sss_h_im1 + extend_term(sss_win_im1[WINDOW-1]);
    end
  end

  // Multiplier operands
  function [OP_W-1:0] extend_value;
    input [15:0] value;
    begin
      extend_value = {{(OP_W - 16) {value[15]}}, value};
    end
  endfunction

  reg [OP_W-1:0] sss_op_a_s1[0:MULS-1];
  reg [15:0] sss_op_b_s1[0:MULS-1];
  reg sss_energy_s1;
  reg sss_product_s1;
  reg sss_cross_s1;
  reg sss_second_s1;
  reg sss_last_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_energy_s1  <= 1'b0;
      sss_product_s1 <= 1'b0;
      sss_cross_s1   <= 1'b0;
      sss_second_s1  <= 1'b0;
      sss_last_s1    <= 1'b0;
    end else begin
      sss_energy_s1  <= sss_rd_energy && !seq_srst;
      sss_product_s1 <= sss_rd_product && sss_rd_second && !seq_srst;
      sss_cross_s1   <= sss_product_s1 && !seq_srst;
      sss_second_s1  <= sss_rd_second;
      sss_last_s1    <= sss_rd_last;
    end
  end

  // Operand gates. The cross products of an SSS subcarrier take the cycle
  // after its direct products, which is never a product read because the
  // PSS and SSS reads alternate. The channel operands are held for them, and
  // the data operands swap within each antenna.
  wire sss_op_a_load = sss_rd_energy || sss_rd_product && sss_rd_second;
  wire sss_op_b_load = sss_op_a_load || sss_product_s1;
  wire sss_op_a_clk;
  wire sss_op_b_clk;

  snp_clk_gate u_gate_op_a (
      .clk    (clk),
      .en     (sss_op_a_load),
      .test_en(test_en),
      .gclk   (sss_op_a_clk)
  );

  snp_clk_gate u_gate_op_b (
      .clk    (clk),
      .en     (sss_op_b_load),
      .test_en(test_en),
      .gclk   (sss_op_b_clk)
  );

  always @(posedge sss_op_a_clk) begin
    if (sss_rd_energy) begin
      sss_op_a_s1[0] <= extend_value(sss_ret_data[15:0]);
      sss_op_a_s1[1] <= extend_value(sss_ret_data[31:16]);
      sss_op_a_s1[2] <= extend_value(sss_ret_data[47:32]);
      sss_op_a_s1[3] <= extend_value(sss_ret_data[63:48]);
    end else if (sss_rd_product && sss_rd_second) begin
      sss_op_a_s1[0] <= sss_h_re0;
      sss_op_a_s1[1] <= sss_h_im0;
      sss_op_a_s1[2] <= sss_h_re1;
      sss_op_a_s1[3] <= sss_h_im1;
    end
  end

  always @(posedge sss_op_b_clk) begin
    if (sss_rd_energy) begin
      sss_op_b_s1[0] <= sss_ret_data[15:0];
      sss_op_b_s1[1] <= sss_ret_data[31:16];
      sss_op_b_s1[2] <= sss_ret_data[47:32];
      sss_op_b_s1[3] <= sss_ret_data[63:48];
    end else if (sss_rd_product && sss_rd_second) begin
      sss_op_b_s1[0] <= sss_new_re0;
      sss_op_b_s1[1] <= sss_new_im0;
      sss_op_b_s1[2] <= sss_new_re1;
      sss_op_b_s1[3] <= sss_new_im1;
    end else if (sss_product_s1) begin
      sss_op_b_s1[0] <= sss_op_b_s1[1];
      sss_op_b_s1[1] <= sss_op_b_s1[0];
      sss_op_b_s1[2] <= sss_op_b_s1[3];
      sss_op_b_s1[3] <= sss_op_b_s1[2];
    end
  end

  // Products
  wire signed [OP_W+15:0] sss_product[0:MULS-1];
  reg sss_energy_s2;
  reg sss_energy_s3;
  reg sss_product_s2;
  reg sss_product_s3;
  reg sss_cross_s2;
  reg sss_second_s2;
  reg sss_second_s3;
  reg sss_last_s2;
  reg sss_last_s3;

  // Multiplier gate, open from the operands to the product
  wire sss_mul_load = sss_energy_s1 || sss_product_s1 || sss_cross_s1 || sss_energy_s2 ||
      sss_product_s2 || sss_cross_s2;
  wire sss_mul_clk;

  snp_clk_gate u_gate_mul (
      .clk    (clk),
      .en     (sss_mul_load),
      .test_en(test_en),
      .gclk   (sss_mul_clk)
  );

  genvar mul_index;
  generate
    for (mul_index = 0; mul_index < MULS; mul_index = mul_index + 1) begin : g_mul
      snp_mul #(
          .A_WIDTH(OP_W),
          .B_WIDTH(16)
      ) u_mul (
          .clk(sss_mul_clk),
          .a  (sss_op_a_s1[mul_index]),
          .b  (sss_op_b_s1[mul_index]),
          .p  (sss_product[mul_index])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_energy_s2  <= 1'b0;
      sss_energy_s3  <= 1'b0;
      sss_product_s2 <= 1'b0;
      sss_product_s3 <= 1'b0;
      sss_cross_s2   <= 1'b0;
      sss_second_s2  <= 1'b0;
      sss_second_s3  <= 1'b0;
      sss_last_s2    <= 1'b0;
      sss_last_s3    <= 1'b0;
    end else begin
      sss_energy_s2  <= sss_energy_s1 && !seq_srst;
      sss_energy_s3  <= sss_energy_s2 && !seq_srst;
      sss_product_s2 <= sss_product_s1 && !seq_srst;
      sss_product_s3 <= sss_product_s2 && !seq_srst;
      sss_cross_s2   <= sss_cross_s1 && !seq_srst;
      sss_second_s2  <= sss_second_s1;
      sss_second_s3  <= sss_second_s2;
      sss_last_s2    <= sss_last_s1;
      sss_last_s3    <= sss_last_s2;
    end
  end

  // Energy sums per symbol and antenna
  wire [32:0] sss_energy_ant0 = {1'b0, sss_product[0][31:0]} + {1'b0, sss_product[1][31:0]};
  wire [32:0] sss_energy_ant1 = {1'b0, sss_product[2][31:0]} + {1'b0, sss_product[3][31:0]};
  reg [E_W-1:0] sss_e_pss0;
  reg [E_W-1:0] sss_e_pss1;
  reg [E_W-1:0] sss_e_sss0;
  reg [E_W-1:0] sss_e_sss1;
  reg sss_energy_last_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_e_pss0         <= {E_W{1'b0}};
      sss_e_pss1         <= {E_W{1'b0}};
      sss_e_sss0         <= {E_W{1'b0}};
      sss_e_sss1         <= {E_W{1'b0}};
      sss_energy_last_s4 <= 1'b0;
    end else if (sss_item_start) begin
      sss_e_pss0         <= {E_W{1'b0}};
      sss_e_pss1         <= {E_W{1'b0}};
      sss_e_sss0         <= {E_W{1'b0}};
      sss_e_sss1         <= {E_W{1'b0}};
      sss_energy_last_s4 <= 1'b0;
    end else begin
      sss_energy_last_s4 <= sss_energy_s3 && sss_last_s3 && !seq_srst;
      if (sss_energy_s3 && !sss_second_s3) begin
        sss_e_pss0 <= sss_e_pss0 + {7'd0, sss_energy_ant0};
        sss_e_pss1 <= sss_e_pss1 + {7'd0, sss_energy_ant1};
      end
      if (sss_energy_s3 && sss_second_s3) begin
        sss_e_sss0 <= sss_e_sss0 + {7'd0, sss_energy_ant0};
        sss_e_sss1 <= sss_e_sss1 + {7'd0, sss_energy_ant1};
      end
    end
  end

  // Reference exponent, the largest of the four
  wire signed [5:0] sss_max_pss = $signed(
      sss_exp_pss0
  ) > $signed(
      sss_exp_pss1
  ) ? sss_exp_pss0 : sss_exp_pss1;
  wire signed [5:0] sss_max_sss = $signed(
      sss_exp_sss0
  ) > $signed(
      sss_exp_sss1
  ) ? sss_exp_sss0 : sss_exp_sss1;
  wire signed [5:0] sss_max_all = sss_max_pss > sss_max_sss ? sss_max_pss : sss_max_sss;

  // Energy term at the reference exponent, rnd(e, 2 d)
  function [E_W:0] energy_term;
    input [E_W-1:0] energy;
    input [5:0] ex;
    input [5:0] ref_exp;
    reg [  6:0] diff;
    reg [  7:0] amount;
    reg [E_W:0] wide;
    begin
      diff   = {ref_exp[5], ref_exp} - {ex[5], ex};
      amount = {diff, 1'b0};
      if (amount >= 8'd40) begin
        energy_term = {(E_W + 1) {1'b0}};
      end else if (amount == 8'd0) begin
        energy_term = {1'b0, energy};
      end else begin
        wide = {1'b0, energy} + ({{E_W{1'b0}}, 1'b1} << (amount - 8'd1));
        energy_term = wide >> amount;
      end
    end
  endfunction

  // Leading one of the energy
  function [5:0] lead_one;
    input [P_W-1:0] value;
    integer bit_index;
    begin
      lead_one = 6'd0;
      for (bit_index = 0; bit_index < P_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) lead_one = bit_index[5:0];
      end
    end
  endfunction

  reg [E_W:0] sss_term_s6[0:3];
  reg [E_W+1:0] sss_pair_s7[0:1];
  reg sss_energy_s5;
  reg sss_energy_s6;
  reg sss_energy_s7;
  reg sss_energy_s8;
  wire [5:0] sss_lead_pos = lead_one(sss_energy);

  // Reference exponent, terms, pair sums, total, then the shift, one step per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_exp_ref     <= 6'sd0;
      sss_term_s6[0]  <= {(E_W + 1) {1'b0}};
      sss_term_s6[1]  <= {(E_W + 1) {1'b0}};
      sss_term_s6[2]  <= {(E_W + 1) {1'b0}};
      sss_term_s6[3]  <= {(E_W + 1) {1'b0}};
      sss_pair_s7[0]  <= {(E_W + 2) {1'b0}};
      sss_pair_s7[1]  <= {(E_W + 2) {1'b0}};
      sss_energy_s5   <= 1'b0;
      sss_energy_s6   <= 1'b0;
      sss_energy_s7   <= 1'b0;
      sss_energy_s8   <= 1'b0;
      sss_energy      <= {P_W{1'b0}};
      sss_norm_shift  <= 5'd0;
      sss_energy_done <= 1'b0;
    end else begin
      sss_energy_s5   <= sss_energy_last_s4 && !seq_srst;
      sss_energy_s6   <= sss_energy_s5 && !seq_srst;
      sss_energy_s7   <= sss_energy_s6 && !seq_srst;
      sss_energy_s8   <= sss_energy_s7 && !seq_srst;
      sss_energy_done <= sss_energy_s8 && !seq_srst;
      if (sss_energy_last_s4) begin
        sss_exp_ref <= sss_max_all;
      end
      if (sss_energy_s5) begin
        sss_term_s6[0] <= energy_term(sss_e_pss0, sss_exp_pss0, sss_exp_ref);
        sss_term_s6[1] <= energy_term(sss_e_pss1, sss_exp_pss1, sss_exp_ref);
        sss_term_s6[2] <= energy_term(sss_e_sss0, sss_exp_sss0, sss_exp_ref);
        sss_term_s6[3] <= energy_term(sss_e_sss1, sss_exp_sss1, sss_exp_ref);
      end
      if (sss_energy_s6) begin
        sss_pair_s7[0] <= {1'b0, sss_term_s6[0]} + {1'b0, sss_term_s6[1]};
        sss_pair_s7[1] <= {1'b0, sss_term_s6[2]} + {1'b0, sss_term_s6[3]};
      end
      if (sss_energy_s7) begin
        sss_energy <= sss_pair_s7[0] + sss_pair_s7[1];
      end
      if (sss_energy_s8) begin
        sss_norm_shift <= sss_lead_pos > NORM_LEAD ? sss_lead_pos[4:0] - NORM_LEAD[4:0] : 5'd0;
      end
    end
  end

  // Products summed over the antennas
  function [Q_W-1:0] extend_product;
    input [OP_W+15:0] value;
    begin
      extend_product = {{(Q_W - OP_W - 16) {value[OP_W+15]}}, value};
    end
  endfunction

  wire signed [Q_W-1:0] sss_qa_re = extend_product(sss_product[0]) + extend_product(sss_product[1]);
  wire signed [Q_W-1:0] sss_qb_re = extend_product(sss_product[2]) + extend_product(sss_product[3]);
  wire signed [Q_W-1:0] sss_qa_im = extend_product(sss_product[0]) - extend_product(sss_product[1]);
  wire signed [Q_W-1:0] sss_qb_im = extend_product(sss_product[2]) - extend_product(sss_product[3]);

  reg signed [Q_W-1:0] sss_qa_re_s4;
  reg signed [Q_W-1:0] sss_qb_re_s4;
  reg signed [Q_W-1:0] sss_q_re_s5;
  reg signed [Q_W-1:0] sss_q_im_s5;
  reg sss_product_s5;
  reg sss_product_last_s5;
  reg sss_product_s4;
  reg sss_product_last_s4;

  // Round by the normalization shift and saturate
  function [15:0] normalize;
    input [Q_W-1:0] value;
    input [4:0] shift;
    reg signed [Q_W:0] wide;
    begin
      if (shift == 5'd0) begin
        wide = $signed({value[Q_W-1], value});
      end else begin
        wide = $signed({value[Q_W-1], value}) + $signed({{Q_W{1'b0}}, 1'b1} << (shift - 5'd1));
        wide = wide >>> shift;
      end
      if (wide > 39'sd32767) normalize = 16'h7fff;
      else if (wide < -39'sd32768) normalize = 16'h8000;
      else normalize = wide[15:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_qa_re_s4        <= {Q_W{1'b0}};
      sss_qb_re_s4        <= {Q_W{1'b0}};
      sss_q_re_s5         <= {Q_W{1'b0}};
      sss_q_im_s5         <= {Q_W{1'b0}};
      sss_product_s4      <= 1'b0;
      sss_product_last_s4 <= 1'b0;
      sss_product_s5      <= 1'b0;
      sss_product_last_s5 <= 1'b0;
      sss_buf_we          <= 1'b0;
      sss_buf_waddr       <= 9'd0;
      sss_buf_wdata       <= 32'd0;
      sss_product_done    <= 1'b0;
    end else if (sss_item_start || seq_srst) begin
      sss_product_s4   <= 1'b0;
      sss_product_s5   <= 1'b0;
      sss_buf_we       <= 1'b0;
      sss_buf_waddr    <= 9'd0;
      sss_product_done <= 1'b0;
    end else begin
      sss_product_s4      <= sss_product_s3;
      sss_product_last_s4 <= sss_last_s3;
      sss_product_s5      <= sss_product_s4;
      sss_product_last_s5 <= sss_product_last_s4;
      if (sss_product_s3) begin
        sss_qa_re_s4 <= sss_qa_re;
        sss_qb_re_s4 <= sss_qb_re;
      end

      // Add the cross products as they leave the multipliers
      if (sss_product_s4) begin
        sss_q_re_s5 <= sss_qa_re_s4 + sss_qb_re_s4;
        sss_q_im_s5 <= sss_qa_im + sss_qb_im;
      end
      sss_buf_we <= sss_product_s5;
      if (sss_buf_we) begin
        sss_buf_waddr <= sss_buf_waddr + 9'd1;
      end
      if (sss_product_s5) begin
        sss_buf_wdata <= {
          normalize(sss_q_im_s5, sss_norm_shift), normalize(sss_q_re_s5, sss_norm_shift)
        };
      end
      sss_product_done <= sss_product_s5 && sss_product_last_s5;
    end
  end

  // Aligned RE of the current return, for the DMRS metrics
  assign sss_aligned = {sss_new_im1, sss_new_re1, sss_new_im0, sss_new_re0};

endmodule

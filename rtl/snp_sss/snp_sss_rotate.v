// Window advance rotation of SSS grid reads

module snp_sss_rotate (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        seq_srst,
    input  wire        sss_rot_issue,
    input  wire        sss_rot_turn,
    input  wire [ 8:0] sss_rot_sc,
    input  wire [ 5:0] sss_rot_adv,
    input  wire        grid_sss_rvalid,
    input  wire [63:0] grid_sss_rdata,
    input  wire [ 5:0] grid_sss_rexp0,
    input  wire [ 5:0] grid_sss_rexp1,
    output reg         sss_ret_valid,
    output reg  [63:0] sss_ret_data,
    output reg  [ 5:0] sss_ret_exp0,
    output reg  [ 5:0] sss_ret_exp1
);

  localparam integer VALUE_W = 16;
  localparam integer TABLE_W = 16;
  localparam integer PRODUCT_W = VALUE_W + TABLE_W;
  localparam integer SUM_W = PRODUCT_W + 1;
  localparam integer ROUND_SHIFT = 14;

  // Stage flags
  reg issue_s1;
  reg issue_s2;
  reg phase_s3;
  reg data_s1;
  reg data_s2;
  reg data_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_s1 <= 1'b0;
      issue_s2 <= 1'b0;
      phase_s3 <= 1'b0;
      data_s1  <= 1'b0;
      data_s2  <= 1'b0;
      data_s3  <= 1'b0;
    end else begin
      issue_s1 <= sss_rot_issue && !seq_srst;
      issue_s2 <= issue_s1 && !seq_srst;
      phase_s3 <= issue_s2 && !seq_srst;
      data_s1  <= grid_sss_rvalid && !seq_srst;
      data_s2  <= data_s1 && !seq_srst;
      data_s3  <= data_s2 && !seq_srst;
    end
  end

  wire sss_rot_sc_clk;
  wire sss_rot_phase_mul_clk;
  wire sss_rot_phase_clk;
  wire sss_rot_data_clk;
  wire sss_rot_mul_clk;
  wire sss_rot_out_clk;

  snp_clk_gate u_gate_sc (
      .clk    (clk),
      .en     (sss_rot_issue),
      .test_en(test_en),
      .gclk   (sss_rot_sc_clk)
  );

  snp_clk_gate u_gate_phase_mul (
      .clk    (clk),
      .en     (issue_s1 || issue_s2),
      .test_en(test_en),
      .gclk   (sss_rot_phase_mul_clk)
  );

  snp_clk_gate u_gate_phase (
      .clk    (clk),
      .en     (phase_s3),
      .test_en(test_en),
      .gclk   (sss_rot_phase_clk)
  );

  snp_clk_gate u_gate_data (
      .clk    (clk),
      .en     (grid_sss_rvalid),
      .test_en(test_en),
      .gclk   (sss_rot_data_clk)
  );

  snp_clk_gate u_gate_mul (
      .clk    (clk),
      .en     (data_s1 || data_s2),
      .test_en(test_en),
      .gclk   (sss_rot_mul_clk)
  );

  snp_clk_gate u_gate_out (
      .clk    (clk),
      .en     (data_s3),
      .test_en(test_en),
      .gclk   (sss_rot_out_clk)
  );

  // Take the subcarrier of a rotated read, zero for an energy read
  reg [8:0] sss_rot_sc_s1;

  always @(posedge sss_rot_sc_clk) begin
    sss_rot_sc_s1 <= sss_rot_turn ? sss_rot_sc : 9'd0;
  end

  // Form the phase index k A
  wire signed [16:0] sss_rot_phase_product;

  snp_mul #(
      .A_WIDTH(10),
      .B_WIDTH(7)
  ) u_phase_mul (
      .clk(sss_rot_phase_mul_clk),
      .a  ({1'b0, sss_rot_sc_s1}),
      .b  ({1'b0, sss_rot_adv}),
      .p  (sss_rot_phase_product)
  );

  // Look up the rotation, which is ready when the read data returns
  wire [4*TABLE_W-1:0] sss_rot_cos;
  wire [4*TABLE_W-1:0] sss_rot_sin;

  snp_chest_phase #(
      .COPIES(4)
  ) u_phase (
      .clk   (sss_rot_phase_clk),
      .phase (sss_rot_phase_product[8:0]),
      .cos_s1(sss_rot_cos),
      .sin_s1(sss_rot_sin)
  );

  // Hold the read data and exponents
  reg [63:0] sss_rot_data_s1;
  reg [ 5:0] sss_rot_exp0_s1;
  reg [ 5:0] sss_rot_exp1_s1;
  reg [ 5:0] sss_rot_exp0_s2;
  reg [ 5:0] sss_rot_exp1_s2;
  reg [ 5:0] sss_rot_exp0_s3;
  reg [ 5:0] sss_rot_exp1_s3;

  always @(posedge sss_rot_data_clk) begin
    sss_rot_data_s1 <= grid_sss_rdata;
    sss_rot_exp0_s1 <= grid_sss_rexp0;
    sss_rot_exp1_s1 <= grid_sss_rexp1;
  end

  always @(posedge sss_rot_mul_clk) begin
    sss_rot_exp0_s2 <= sss_rot_exp0_s1;
    sss_rot_exp1_s2 <= sss_rot_exp1_s1;
    sss_rot_exp0_s3 <= sss_rot_exp0_s2;
    sss_rot_exp1_s3 <= sss_rot_exp1_s2;
  end

  // Rotate both antennas by exp(+j 2 pi p / 512)
  wire signed [PRODUCT_W-1:0] sss_rot_products[0:7];
  genvar antenna;
  generate
    for (antenna = 0; antenna < 2; antenna = antenna + 1) begin : g_rotate
      wire signed [VALUE_W-1:0] value_re = sss_rot_data_s1[antenna*32+:VALUE_W];
      wire signed [VALUE_W-1:0] value_im = sss_rot_data_s1[antenna*32+VALUE_W+:VALUE_W];

      snp_mul #(
          .A_WIDTH(VALUE_W),
          .B_WIDTH(TABLE_W)
      ) u_re_cos (
          .clk(sss_rot_mul_clk),
          .a  (value_re),
          .b  (sss_rot_cos[antenna*32+:TABLE_W]),
          .p  (sss_rot_products[antenna*4])
      );

      snp_mul #(
          .A_WIDTH(VALUE_W),
          .B_WIDTH(TABLE_W)
      ) u_im_sin (
          .clk(sss_rot_mul_clk),
          .a  (value_im),
          .b  (sss_rot_sin[antenna*32+:TABLE_W]),
          .p  (sss_rot_products[antenna*4+1])
      );

      snp_mul #(
          .A_WIDTH(VALUE_W),
          .B_WIDTH(TABLE_W)
      ) u_re_sin (
          .clk(sss_rot_mul_clk),
          .a  (value_re),
          .b  (sss_rot_sin[antenna*32+TABLE_W+:TABLE_W]),
          .p  (sss_rot_products[antenna*4+2])
      );

      snp_mul #(
          .A_WIDTH(VALUE_W),
          .B_WIDTH(TABLE_W)
      ) u_im_cos (
          .clk(sss_rot_mul_clk),
          .a  (value_im),
          .b  (sss_rot_cos[antenna*32+TABLE_W+:TABLE_W]),
          .p  (sss_rot_products[antenna*4+3])
      );
    end
  endgenerate

  // Round and saturate to the 16-bit grid value
  function [VALUE_W-1:0] round_value;
    input signed [PRODUCT_W-1:0] first;
    input signed [PRODUCT_W-1:0] second;
    input subtract;
    reg signed [SUM_W-1:0] sum;
    reg signed [SUM_W-1:0] rounded;
    begin
      sum = subtract ? {first[PRODUCT_W-1], first} - {second[PRODUCT_W-1], second} :
          {first[PRODUCT_W-1], first} + {second[PRODUCT_W-1], second};
      rounded = (sum + (33'sd1 <<< (ROUND_SHIFT - 1))) >>> ROUND_SHIFT;
      if (rounded > 33'sd32767) round_value = 16'h7fff;
      else if (rounded < -33'sd32768) round_value = 16'h8000;
      else round_value = rounded[VALUE_W-1:0];
    end
  endfunction

  always @(posedge sss_rot_out_clk) begin
    sss_ret_data <= {
      round_value(sss_rot_products[6], sss_rot_products[7], 1'b0),
      round_value(sss_rot_products[4], sss_rot_products[5], 1'b1),
      round_value(sss_rot_products[2], sss_rot_products[3], 1'b0),
      round_value(sss_rot_products[0], sss_rot_products[1], 1'b1)
    };
    sss_ret_exp0 <= sss_rot_exp0_s3;
    sss_ret_exp1 <= sss_rot_exp1_s3;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_ret_valid <= 1'b0;
    end else begin
      sss_ret_valid <= data_s3 && !seq_srst;
    end
  end

endmodule

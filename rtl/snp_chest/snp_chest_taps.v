// Channel estimator filter taps, restore and running mean

module snp_chest_taps (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         seq_srst,
    // One output from the sweep
    input  wire         out_valid_s1,
    input  wire [127:0] out_taps_s1,
    input  wire [  1:0] out_stream_s1,
    input  wire [  8:0] out_address_s1,
    input  wire [ 12:0] out_rom_s1,
    input  wire [  8:0] out_phase_s1,
    input  wire [ 31:0] out_old_s1,
    // Page constants
    input  wire [ 15:0] weight_new,
    input  wire [  1:0] filt_buf,
    // Estimate write
    output reg          chest_est_wr_en,
    output reg  [  1:0] chest_est_wr_buf,
    output reg  [  8:0] chest_est_wr_addr,
    output reg  [127:0] chest_est_wr_mask,
    output reg  [127:0] chest_est_wr_data
);

  localparam integer FILT_W = 20;

  // Coefficients and restore phase, both registered
  wire [63:0] coef_s2;
  snp_chest_coef u_coef (
      .clk (clk),
      .addr(out_rom_s1),
      .coef(coef_s2)
  );

  wire [31:0] restore_cos_s2;
  wire [31:0] restore_sin_s2;
  snp_chest_phase #(
      .COPIES(2)
  ) u_restore_phase (
      .clk   (clk),
      .phase (out_phase_s1),
      .cos_s1(restore_cos_s2),
      .sin_s1(restore_sin_s2)
  );

  // Carry the side fields down the pipeline
  localparam integer SIDE_W = 2 + 9 + 32;
  localparam integer PIPE = 11;
  reg [SIDE_W-1:0] side[2:PIPE];
  reg [63:0] rotation[3:6];
  reg valid_pipe[2:PIPE];
  always @(posedge clk or negedge rst_n) begin : shift_valid
    integer stage;
    if (!rst_n) begin
      for (stage = 2; stage <= PIPE; stage = stage + 1) valid_pipe[stage] <= 1'b0;
    end else begin
      valid_pipe[2] <= out_valid_s1 && !seq_srst;
      for (stage = 3; stage <= PIPE; stage = stage + 1) begin
        valid_pipe[stage] <= valid_pipe[stage-1] && !seq_srst;
      end
    end
  end

  always @(posedge clk) begin : shift_side
    integer stage;
    side[2] <= {out_stream_s1, out_address_s1, out_old_s1};
    for (stage = 3; stage <= PIPE; stage = stage + 1) side[stage] <= side[stage-1];
    rotation[3] <= {restore_sin_s2, restore_cos_s2};
    for (stage = 4; stage <= 6; stage = stage + 1) rotation[stage] <= rotation[stage-1];
  end

  reg [127:0] taps_s2;
  always @(posedge clk) begin
    taps_s2 <= out_taps_s1;
  end

  // Multiply the taps
  wire signed [31:0] tap_product[0:7];
  genvar tap_index;
  generate
    for (tap_index = 0; tap_index < 8; tap_index = tap_index + 1) begin : g_tap
      snp_mul #(
          .A_WIDTH(16),
          .B_WIDTH(16)
      ) u_tap (
          .clk(clk),
          .a  (taps_s2[(tap_index>>1)*32+(tap_index&1)*16+:16]),
          .b  (coef_s2[(tap_index>>1)*16+:16]),
          .p  (tap_product[tap_index])
      );
    end
  endgenerate

  // Sum the taps in two steps
  reg signed [32:0] tap_pair_s5[0:3];
  reg signed [FILT_W-1:0] filtered_re_s6;
  reg signed [FILT_W-1:0] filtered_im_s6;
  reg signed [33:0] tap_total_re;
  reg signed [33:0] tap_total_im;
  always @(posedge clk) begin
    tap_pair_s5[0] <= tap_product[0] + tap_product[2];
    tap_pair_s5[1] <= tap_product[4] + tap_product[6];
    tap_pair_s5[2] <= tap_product[1] + tap_product[3];
    tap_pair_s5[3] <= tap_product[5] + tap_product[7];
  end

  always @(*) begin
    tap_total_re = {tap_pair_s5[0][32], tap_pair_s5[0]} + {tap_pair_s5[1][32], tap_pair_s5[1]} +
        34'sd8192;
    tap_total_im = {tap_pair_s5[2][32], tap_pair_s5[2]} + {tap_pair_s5[3][32], tap_pair_s5[3]} +
        34'sd8192;
  end

  always @(posedge clk) begin
    filtered_re_s6 <= tap_total_re[14+:FILT_W];
    filtered_im_s6 <= tap_total_im[14+:FILT_W];
  end

  // Restore the rotation with exp(-j 2 pi p / 512)
  wire signed [15:0] cos_s6 = rotation[6][15:0];
  wire signed [15:0] cos_copy_s6 = rotation[6][31:16];
  wire signed [15:0] sin_s6 = rotation[6][47:32];
  wire signed [15:0] sin_copy_s6 = rotation[6][63:48];
  wire signed [FILT_W+15:0] restore_product[0:3];

  snp_mul #(
      .A_WIDTH(FILT_W),
      .B_WIDTH(16)
  ) u_re_cos (
      .clk(clk),
      .a  (filtered_re_s6),
      .b  (cos_s6),
      .p  (restore_product[0])
  );

  snp_mul #(
      .A_WIDTH(FILT_W),
      .B_WIDTH(16)
  ) u_im_sin (
      .clk(clk),
      .a  (filtered_im_s6),
      .b  (sin_s6),
      .p  (restore_product[1])
  );

  snp_mul #(
      .A_WIDTH(FILT_W),
      .B_WIDTH(16)
  ) u_im_cos (
      .clk(clk),
      .a  (filtered_im_s6),
      .b  (cos_copy_s6),
      .p  (restore_product[2])
  );

  snp_mul #(
      .A_WIDTH(FILT_W),
      .B_WIDTH(16)
  ) u_re_sin (
      .clk(clk),
      .a  (filtered_re_s6),
      .b  (sin_copy_s6),
      .p  (restore_product[3])
  );

  function signed [15:0] round_saturate;
    input signed [FILT_W+16:0] value;
    reg signed [FILT_W+16:0] rounded;
    begin
      rounded = (value + 37'sd8192) >>> 14;
      if (rounded > 37'sd32767) round_saturate = 16'sd32767;
      else if (rounded < -37'sd32768) round_saturate = -16'sd32768;
      else round_saturate = rounded[15:0];
    end
  endfunction

  // Form V_n e + V_p a as 16384 a + V_n (e - a), since V_p = 16384 - V_n
  wire signed [15:0] old_re_s8 = side[8][15:0];
  wire signed [15:0] old_im_s8 = side[8][31:16];
  wire signed [15:0] estimate_re = round_saturate(
      {restore_product[0][FILT_W+15], restore_product[0]} +
      {restore_product[1][FILT_W+15], restore_product[1]}
  );
  wire signed [15:0] estimate_im = round_saturate(
      {restore_product[2][FILT_W+15], restore_product[2]} -
      {restore_product[3][FILT_W+15], restore_product[3]}
  );

  reg signed [16:0] step_re_s9;
  reg signed [16:0] step_im_s9;
  always @(posedge clk) begin
    step_re_s9 <= {estimate_re[15], estimate_re} - {old_re_s8[15], old_re_s8};
    step_im_s9 <= {estimate_im[15], estimate_im} - {old_im_s8[15], old_im_s8};
  end

  // Keep one copy of the page weight for each multiplier
  reg [31:0] step_weight;
  (* keep *)
  always @(posedge clk) begin
    step_weight <= {2{weight_new}};
  end
  wire signed [32:0] mean_product[0:1];

  snp_mul #(
      .A_WIDTH(17),
      .B_WIDTH(16)
  ) u_step_re (
      .clk(clk),
      .a  (step_re_s9),
      .b  (step_weight[15:0]),
      .p  (mean_product[0])
  );

  snp_mul #(
      .A_WIDTH(17),
      .B_WIDTH(16)
  ) u_step_im (
      .clk(clk),
      .a  (step_im_s9),
      .b  (step_weight[31:16]),
      .p  (mean_product[1])
  );

  // Write the estimate
  wire [1:0] stream_s11 = side[11][SIDE_W-1-:2];
  wire [8:0] address_s11 = side[11][40:32];
  wire signed [15:0] old_re_s11 = side[11][15:0];
  wire signed [15:0] old_im_s11 = side[11][31:16];
  wire signed [FILT_W+16:0] mean_re = {{7{old_re_s11[15]}}, old_re_s11, 14'd0} +
      {{4{mean_product[0][32]}}, mean_product[0]};
  wire signed [FILT_W+16:0] mean_im = {{7{old_im_s11[15]}}, old_im_s11, 14'd0} +
      {{4{mean_product[1][32]}}, mean_product[1]};
  wire [31:0] mean_word = {round_saturate(mean_im), round_saturate(mean_re)};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chest_est_wr_en   <= 1'b0;
      chest_est_wr_buf  <= 2'd0;
      chest_est_wr_addr <= 9'd0;
      chest_est_wr_mask <= 128'd0;
      chest_est_wr_data <= 128'd0;
    end else begin
      chest_est_wr_en   <= valid_pipe[11] && !seq_srst;
      chest_est_wr_buf  <= filt_buf;
      chest_est_wr_addr <= address_s11;
      chest_est_wr_mask <= {96'd0, 32'hFFFFFFFF} << (stream_s11 * 32);
      chest_est_wr_data <= {4{mean_word}};
    end
  end

endmodule

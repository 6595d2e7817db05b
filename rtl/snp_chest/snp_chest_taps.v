// Channel estimator filter taps, restore and running mean

module snp_chest_taps (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire         seq_srst,
    // One stream pair from the sweep
    input  wire         out_valid_s1,
    input  wire [255:0] out_taps_s1,
    input  wire         out_pair_s1,
    input  wire [  8:0] out_address_s1,
    input  wire [ 12:0] out_rom_s1,
    input  wire [  8:0] out_phase_s1,
    input  wire [ 63:0] out_old_s1,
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
  localparam integer PIPE = 11;
  localparam integer LANES = 2;

  // Side fields of an output: restore phase, stream pair, address, previous mean
  localparam integer SIDE_W = 9 + 1 + 9 + 64;
  localparam integer SIDE_WORDS = 10;
  localparam integer SIDE_PTR_W = 4;
  localparam integer PHASE_LSB = 74;
  localparam integer PAIR_LSB = 73;
  localparam integer ADDRESS_LSB = 64;
  localparam integer SIDE_LAST = SIDE_WORDS - 1;

  // Stage valids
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

  // Stage clocks
  wire chest_operands_load = out_valid_s1;
  wire chest_tap_mul_load = valid_pipe[2] || valid_pipe[3];
  wire chest_pair_load = valid_pipe[4];
  wire chest_filtered_load = valid_pipe[5];
  wire chest_restore_mul_load = valid_pipe[6] || valid_pipe[7];
  wire chest_step_load = valid_pipe[8];
  wire chest_mean_mul_load = valid_pipe[9] || valid_pipe[10];
  wire chest_write_load = valid_pipe[11];
  wire chest_operands_clk;
  wire chest_tap_mul_clk;
  wire chest_pair_clk;
  wire chest_filtered_clk;
  wire chest_restore_mul_clk;
  wire chest_step_clk;
  wire chest_mean_mul_clk;
  wire chest_write_clk;

  snp_clk_gate u_gate_operands (
      .clk    (clk),
      .en     (chest_operands_load),
      .test_en(test_en),
      .gclk   (chest_operands_clk)
  );

  snp_clk_gate u_gate_tap_mul (
      .clk    (clk),
      .en     (chest_tap_mul_load),
      .test_en(test_en),
      .gclk   (chest_tap_mul_clk)
  );

  snp_clk_gate u_gate_pair (
      .clk    (clk),
      .en     (chest_pair_load),
      .test_en(test_en),
      .gclk   (chest_pair_clk)
  );

  snp_clk_gate u_gate_filtered (
      .clk    (clk),
      .en     (chest_filtered_load),
      .test_en(test_en),
      .gclk   (chest_filtered_clk)
  );

  snp_clk_gate u_gate_restore_mul (
      .clk    (clk),
      .en     (chest_restore_mul_load),
      .test_en(test_en),
      .gclk   (chest_restore_mul_clk)
  );

  snp_clk_gate u_gate_step (
      .clk    (clk),
      .en     (chest_step_load),
      .test_en(test_en),
      .gclk   (chest_step_clk)
  );

  snp_clk_gate u_gate_mean_mul (
      .clk    (clk),
      .en     (chest_mean_mul_load),
      .test_en(test_en),
      .gclk   (chest_mean_mul_clk)
  );

  snp_clk_gate u_gate_write (
      .clk    (clk),
      .en     (chest_write_load),
      .test_en(test_en),
      .gclk   (chest_write_clk)
  );

  // Side pointers: written at stage 1, read at stages 5, 8 and 11
  reg [SIDE_PTR_W-1:0] side_write;
  reg [SIDE_PTR_W-1:0] side_read5;
  reg [SIDE_PTR_W-1:0] side_read8;
  reg [SIDE_PTR_W-1:0] side_read10;
  wire side_push = out_valid_s1 && !seq_srst;

  function [SIDE_PTR_W-1:0] side_next;
    input [SIDE_PTR_W-1:0] pointer;
    begin
      side_next = pointer == SIDE_LAST[SIDE_PTR_W-1:0] ? {SIDE_PTR_W{1'b0}} : pointer + 1'b1;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_write  <= {SIDE_PTR_W{1'b0}};
      side_read5  <= {SIDE_PTR_W{1'b0}};
      side_read8  <= {SIDE_PTR_W{1'b0}};
      side_read10 <= {SIDE_PTR_W{1'b0}};
    end else if (seq_srst) begin
      side_write  <= {SIDE_PTR_W{1'b0}};
      side_read5  <= {SIDE_PTR_W{1'b0}};
      side_read8  <= {SIDE_PTR_W{1'b0}};
      side_read10 <= {SIDE_PTR_W{1'b0}};
    end else begin
      if (side_push) side_write <= side_next(side_write);
      if (valid_pipe[5]) side_read5 <= side_next(side_read5);
      if (valid_pipe[8]) side_read8 <= side_next(side_read8);
      if (valid_pipe[10]) side_read10 <= side_next(side_read10);
    end
  end

  // Side words, each on its own gate
  // Up to ten outputs are between stage 1 and stage 11, so ten words hold them.
  wire [SIDE_W-1:0] side_in = {out_phase_s1, out_pair_s1, out_address_s1, out_old_s1};
  wire [SIDE_W-1:0] side[0:SIDE_WORDS-1];
  genvar word;
  generate
    for (word = 0; word < SIDE_WORDS; word = word + 1) begin : g_side
      wire chest_side_load = side_push && side_write == word;
      wire chest_side_clk;
      reg [SIDE_W-1:0] side_word;

      snp_clk_gate u_gate_side (
          .clk    (clk),
          .en     (chest_side_load),
          .test_en(test_en),
          .gclk   (chest_side_clk)
      );

      always @(posedge chest_side_clk) begin
        side_word <= side_in;
      end

      assign side[word] = side_word;
    end
  endgenerate

  wire [8:0] phase_s5 = side[side_read5][PHASE_LSB+:9];
  wire [63:0] old_s8 = side[side_read8][63:0];
  // Register the stage 11 fields, so that no array select precedes the mean
  wire chest_side_out_clk;
  reg [PHASE_LSB-1:0] side_s11;
  snp_clk_gate u_gate_side_out (
      .clk    (clk),
      .en     (valid_pipe[10]),
      .test_en(test_en),
      .gclk   (chest_side_out_clk)
  );

  always @(posedge chest_side_out_clk) begin
    side_s11 <= side[side_read10][PHASE_LSB-1:0];
  end

  // Coefficients, both registered
  // Both lanes filter the same subcarrier, so they share one ROM read.
  wire [63:0] coef_s2;
  snp_chest_coef u_coef (
      .clk (chest_operands_clk),
      .addr(out_rom_s1),
      .coef(coef_s2)
  );

  reg [255:0] taps_s2;
  always @(posedge chest_operands_clk) begin
    taps_s2 <= out_taps_s1;
  end

  // Restore phase, looked up in the stage before its multipliers
  wire [16*2*LANES-1:0] restore_cos_s6;
  wire [16*2*LANES-1:0] restore_sin_s6;
  snp_chest_phase #(
      .COPIES(2 * LANES)
  ) u_restore_phase (
      .clk   (chest_filtered_clk),
      .phase (phase_s5),
      .cos_s1(restore_cos_s6),
      .sin_s1(restore_sin_s6)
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

  // Keep one copy of the page weight for each multiplier
  reg [16*2*LANES-1:0] step_weight;
  (* keep *)
  always @(posedge chest_step_clk) begin
    step_weight <= {(2 * LANES) {weight_new}};
  end

  // Filter, restore and average one stream in each lane
  wire [32*LANES-1:0] mean_word;
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [127:0] lane_taps_s2;
      genvar tap;
      for (tap = 0; tap < 4; tap = tap + 1) begin : g_pick
        assign lane_taps_s2[tap*32+:32] = taps_s2[tap*64+lane*32+:32];
      end

      // Multiply the taps
      wire signed [31:0] tap_product[0:7];
      genvar tap_index;
      for (tap_index = 0; tap_index < 8; tap_index = tap_index + 1) begin : g_tap
        snp_mul #(
            .A_WIDTH(16),
            .B_WIDTH(16)
        ) u_tap (
            .clk(chest_tap_mul_clk),
            .a  (lane_taps_s2[(tap_index>>1)*32+(tap_index&1)*16+:16]),
            .b  (coef_s2[(tap_index>>1)*16+:16]),
            .p  (tap_product[tap_index])
        );
      end

      // Sum the taps in two steps
      reg signed [32:0] tap_pair_s5[0:3];
      reg signed [FILT_W-1:0] filtered_re_s6;
      reg signed [FILT_W-1:0] filtered_im_s6;
      reg signed [33:0] tap_total_re;
      reg signed [33:0] tap_total_im;
      always @(posedge chest_pair_clk) begin
        tap_pair_s5[0] <= tap_product[0] + tap_product[2];
        tap_pair_s5[1] <= tap_product[4] + tap_product[6];
        tap_pair_s5[2] <= tap_product[1] + tap_product[3];
        tap_pair_s5[3] <= tap_product[5] + tap_product[7];
      end

      always @(*) begin
        tap_total_re = {tap_pair_s5[0][32], tap_pair_s5[0]} +
            {tap_pair_s5[1][32], tap_pair_s5[1]} + 34'sd8192;
        tap_total_im = {tap_pair_s5[2][32], tap_pair_s5[2]} +
            {tap_pair_s5[3][32], tap_pair_s5[3]} + 34'sd8192;
      end

      always @(posedge chest_filtered_clk) begin
        filtered_re_s6 <= tap_total_re[14+:FILT_W];
        filtered_im_s6 <= tap_total_im[14+:FILT_W];
      end

      // Restore the rotation with exp(-j 2 pi p / 512)
      wire signed [15:0] cos_s6 = restore_cos_s6[lane*32+:16];
      wire signed [15:0] cos_copy_s6 = restore_cos_s6[lane*32+16+:16];
      wire signed [15:0] sin_s6 = restore_sin_s6[lane*32+:16];
      wire signed [15:0] sin_copy_s6 = restore_sin_s6[lane*32+16+:16];
      wire signed [FILT_W+15:0] restore_product[0:3];

      snp_mul #(
          .A_WIDTH(FILT_W),
          .B_WIDTH(16)
      ) u_re_cos (
          .clk(chest_restore_mul_clk),
          .a  (filtered_re_s6),
          .b  (cos_s6),
          .p  (restore_product[0])
      );

      snp_mul #(
          .A_WIDTH(FILT_W),
          .B_WIDTH(16)
      ) u_im_sin (
          .clk(chest_restore_mul_clk),
          .a  (filtered_im_s6),
          .b  (sin_s6),
          .p  (restore_product[1])
      );

      snp_mul #(
          .A_WIDTH(FILT_W),
          .B_WIDTH(16)
      ) u_im_cos (
          .clk(chest_restore_mul_clk),
          .a  (filtered_im_s6),
          .b  (cos_copy_s6),
          .p  (restore_product[2])
      );

      snp_mul #(
          .A_WIDTH(FILT_W),
          .B_WIDTH(16)
      ) u_re_sin (
          .clk(chest_restore_mul_clk),
          .a  (filtered_re_s6),
          .b  (sin_copy_s6),
          .p  (restore_product[3])
      );

      // Form V_n e + V_p a as 16384 a + V_n (e - a), since V_p = 16384 - V_n
      wire signed [15:0] old_re_s8 = old_s8[lane*32+:16];
      wire signed [15:0] old_im_s8 = old_s8[lane*32+16+:16];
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
      always @(posedge chest_step_clk) begin
        step_re_s9 <= {estimate_re[15], estimate_re} - {old_re_s8[15], old_re_s8};
        step_im_s9 <= {estimate_im[15], estimate_im} - {old_im_s8[15], old_im_s8};
      end

      wire signed [32:0] mean_product[0:1];

      snp_mul #(
          .A_WIDTH(17),
          .B_WIDTH(16)
      ) u_step_re (
          .clk(chest_mean_mul_clk),
          .a  (step_re_s9),
          .b  (step_weight[lane*32+:16]),
          .p  (mean_product[0])
      );

      snp_mul #(
          .A_WIDTH(17),
          .B_WIDTH(16)
      ) u_step_im (
          .clk(chest_mean_mul_clk),
          .a  (step_im_s9),
          .b  (step_weight[lane*32+16+:16]),
          .p  (mean_product[1])
      );

      // Add the step to the previous mean
      wire signed [15:0] old_re_s11 = side_s11[lane*32+:16];
      wire signed [15:0] old_im_s11 = side_s11[lane*32+16+:16];
      wire signed [FILT_W+16:0] mean_re = {{7{old_re_s11[15]}}, old_re_s11, 14'd0} +
          {{4{mean_product[0][32]}}, mean_product[0]};
      wire signed [FILT_W+16:0] mean_im = {{7{old_im_s11[15]}}, old_im_s11, 14'd0} +
          {{4{mean_product[1][32]}}, mean_product[1]};
      assign mean_word[lane*32+:32] = {round_saturate(mean_im), round_saturate(mean_re)};
    end
  endgenerate

  // Write both streams of the pair
  wire pair_s11 = side_s11[PAIR_LSB];
  wire [8:0] address_s11 = side_s11[ADDRESS_LSB+:9];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chest_est_wr_en <= 1'b0;
    end else begin
      chest_est_wr_en <= valid_pipe[11] && !seq_srst;
    end
  end

  always @(posedge chest_write_clk) begin
    chest_est_wr_buf  <= filt_buf;
    chest_est_wr_addr <= address_s11;
    chest_est_wr_mask <= pair_s11 ? {{64{1'b1}}, 64'd0} : {64'd0, {64{1'b1}}};
    chest_est_wr_data <= {2{mean_word}};
  end

endmodule

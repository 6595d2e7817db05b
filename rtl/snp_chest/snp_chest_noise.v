// Channel estimator noise variance

module snp_chest_noise (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire         seq_srst,
    input  wire         chest_cmd_valid,
    input  wire         meas_final,
    input  wire         meas_layers,
    input  wire         meas_sss_gap,
    input  wire         meas_two_positions,
    input  wire [ 16:0] noise_gain,
    input  wire         chest_ls_wr_en,
    input  wire [127:0] chest_ls_wr_data,
    input  wire         word_last,
    output reg          chest_meas_done,
    output reg  [ 23:0] chest_meas_noise,
    output reg          chest_meas_noise_valid
);

  localparam integer RESIDUAL_W = 17;
  localparam integer ACC_W = 44;
  localparam [3:0] NOISE_WAIT = 4'd8;
  localparam [3:0] NOISE_LAST = 4'd15;

  reg          noise_start;
  reg  [  3:0] noise_step;
  reg          noise_running;

  // Keep the two previous final words for the residual
  reg  [127:0] previous1;
  reg  [127:0] previous2;
  reg  [  6:0] final_count;
  wire         final_word = chest_ls_wr_en && meas_final;
  wire         previous_load = final_word && !chest_cmd_valid && !seq_srst;
  wire         chest_previous_clk;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_count <= 7'd0;
    end else if (chest_cmd_valid || seq_srst) begin
      final_count <= 7'd0;
    end else if (final_word) begin
      final_count <= final_count + 7'd1;
    end
  end

  snp_clk_gate u_gate_previous (
      .clk    (clk),
      .en     (previous_load),
      .test_en(test_en),
      .gclk   (chest_previous_clk)
  );

  always @(posedge chest_previous_clk) begin
    previous1 <= chest_ls_wr_data;
    previous2 <= previous1;
  end

  // Skip the two residuals across the SSS in SSB symbol 2, centred on LS positions 11 and 12
  localparam [6:0] SSS_GAP_FIRST = 7'd12;
  localparam [6:0] SSS_GAP_LAST = 7'd13;
  localparam [6:0] SSS_GAP_SKIPPED = 7'd2;
  wire residual_skip = meas_sss_gap && (final_count == SSS_GAP_FIRST || final_count == SSS_GAP_LAST);

  // Take the difference of the two LS values when there is no interior position
  wire residual_edge = meas_two_positions && final_count == 7'd1;
  wire [127:0] residual_far = residual_edge ? chest_ls_wr_data : previous2;

  // Form the residuals
  genvar lane;
  wire chest_residual_clk;
  snp_clk_gate u_gate_residual (
      .clk    (clk),
      .en     (final_word),
      .test_en(test_en),
      .gclk   (chest_residual_clk)
  );

  reg residual_valid_s10;
  reg signed [RESIDUAL_W-1:0] residual_s10[0:7];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residual_valid_s10 <= 1'b0;
    end else begin
      residual_valid_s10 <= final_word && (final_count >= 7'd2 || residual_edge) && !residual_skip &&
          !seq_srst;
    end
  end

  generate
    for (lane = 0; lane < 8; lane = lane + 1) begin : g_residual
      wire signed [RESIDUAL_W:0] neighbour_sum =
          {{2{residual_far[lane*16+15]}}, residual_far[lane*16+:16]} +
          {{2{chest_ls_wr_data[lane*16+15]}}, chest_ls_wr_data[lane*16+:16]} + 18'sd1;

      always @(posedge chest_residual_clk) begin
        residual_s10[lane] <= {previous1[lane*16+15], previous1[lane*16+:16]} -
            neighbour_sum[RESIDUAL_W:1];
      end
    end
  endgenerate

  // Square layer 0 and then layer 1 on one set of multipliers
  // A two-layer word takes two REs, so words are at least two cycles apart,
  // and a word without layer 1 has zero residuals there and needs one pass.
  reg                         upper_pending;
  reg                         square_valid_s11;
  reg signed [RESIDUAL_W-1:0] square_in_s11    [0:3];
  reg signed [RESIDUAL_W-1:0] upper_hold       [0:3];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_pending <= 1'b0;
      square_valid_s11 <= 1'b0;
    end else begin
      upper_pending <= residual_valid_s10 && meas_layers && !seq_srst;
      square_valid_s11 <= (residual_valid_s10 || upper_pending) && !seq_srst;
    end
  end

  wire chest_square_in_clk;
  wire chest_upper_clk;
  wire chest_square_clk;

  snp_clk_gate u_gate_square_in (
      .clk    (clk),
      .en     (residual_valid_s10 || upper_pending),
      .test_en(test_en),
      .gclk   (chest_square_in_clk)
  );

  snp_clk_gate u_gate_upper (
      .clk    (clk),
      .en     (residual_valid_s10),
      .test_en(test_en),
      .gclk   (chest_upper_clk)
  );

  always @(posedge chest_square_in_clk) begin : pick_lanes
    integer quarter;
    for (quarter = 0; quarter < 4; quarter = quarter + 1) begin
      square_in_s11[quarter] <= residual_valid_s10 ? residual_s10[quarter] : upper_hold[quarter];
    end
  end

  always @(posedge chest_upper_clk) begin : hold_upper
    integer quarter;
    for (quarter = 0; quarter < 4; quarter = quarter + 1) begin
      upper_hold[quarter] <= residual_s10[quarter+4];
    end
  end

  wire signed [2*RESIDUAL_W-1:0] square[0:3];
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_square
      snp_mul #(
          .A_WIDTH(RESIDUAL_W),
          .B_WIDTH(RESIDUAL_W)
      ) u_square (
          .clk(chest_square_clk),
          .a  (square_in_s11[lane]),
          .b  (square_in_s11[lane]),
          .p  (square[lane])
      );
    end
  endgenerate

  reg residual_valid_s12;
  reg residual_valid_s13;
  wire chest_square_sum_clk;
  wire chest_residual_total_clk;
  reg residual_valid_s14;
  reg [2*RESIDUAL_W+1:0] square_sum_s14;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residual_valid_s12 <= 1'b0;
      residual_valid_s13 <= 1'b0;
      residual_valid_s14 <= 1'b0;
    end else begin
      residual_valid_s12 <= square_valid_s11 && !seq_srst;
      residual_valid_s13 <= residual_valid_s12 && !seq_srst;
      residual_valid_s14 <= residual_valid_s13 && !seq_srst;
    end
  end

  snp_clk_gate u_gate_square (
      .clk    (clk),
      .en     (square_valid_s11 || residual_valid_s12),
      .test_en(test_en),
      .gclk   (chest_square_clk)
  );

  snp_clk_gate u_gate_square_sum (
      .clk    (clk),
      .en     (residual_valid_s13),
      .test_en(test_en),
      .gclk   (chest_square_sum_clk)
  );

  // Add the four squares
  always @(posedge chest_square_sum_clk) begin
    square_sum_s14 <= {2'b00, square[0]} + {2'b00, square[1]} + {2'b00, square[2]} +
        {2'b00, square[3]};
  end

  // Accumulate over the symbol
  reg [ACC_W-1:0] residual_total;
  snp_clk_gate u_gate_residual_total (
      .clk    (clk),
      .en     (chest_cmd_valid || seq_srst || residual_valid_s14),
      .test_en(test_en),
      .gclk   (chest_residual_total_clk)
  );

  always @(posedge chest_residual_total_clk or negedge rst_n) begin
    if (!rst_n) begin
      residual_total <= {ACC_W{1'b0}};
    end else if (chest_cmd_valid || seq_srst) begin
      residual_total <= {ACC_W{1'b0}};
    end else if (residual_valid_s14) begin
      residual_total <= residual_total + {{(ACC_W - 2 * RESIDUAL_W - 2) {1'b0}}, square_sum_s14};
    end
  end

  // Scale the residual power to the noise variance
  wire [ 6:0] interior_kept = final_count >= 7'd2 ? final_count - 7'd2 : 7'd0;
  wire [ 6:0] interior_count = meas_sss_gap ? interior_kept - SSS_GAP_SKIPPED : interior_kept;
  wire [24:0] reciprocal;
  snp_chest_recip u_recip (
      .index(interior_count),
      .value(reciprocal)
  );

  // Weight the difference residual by 3/4, because it carries 4/3 of the noise of an interior one
  localparam [24:0] EDGE_WEIGHT = 25'd12582912;
  wire [24:0] residual_weight = meas_two_positions ? EDGE_WEIGHT : reciprocal;

  // Clock the noise scaling only while it runs
  wire chest_scaling_clk;
  wire chest_mean_power_clk;
  wire chest_noise_clk;
  wire mean_power_load = !noise_start && noise_running && noise_step == NOISE_WAIT;
  wire noise_load = !noise_start && noise_running && noise_step == NOISE_WAIT + 4'd3;

  snp_clk_gate u_gate_scaling (
      .clk    (clk),
      .en     (noise_start || noise_running),
      .test_en(test_en),
      .gclk   (chest_scaling_clk)
  );

  snp_clk_gate u_gate_mean_power (
      .clk    (clk),
      .en     (mean_power_load),
      .test_en(test_en),
      .gclk   (chest_mean_power_clk)
  );

  snp_clk_gate u_gate_noise (
      .clk    (clk),
      .en     (noise_load),
      .test_en(test_en),
      .gclk   (chest_noise_clk)
  );

  reg [24:0] reciprocal_q;
  always @(posedge chest_scaling_clk) begin
    reciprocal_q <= residual_weight;
  end

  // Run the mean and then the gain on one multiplier: the mean from the
  // operands of step 6, the gain from the mean power in step 9
  reg         [      36:0] mean_power;
  wire                     gain_pass = noise_running && noise_step > NOISE_WAIT;
  wire        [   ACC_W:0] scale_a = gain_pass ? {8'd0, mean_power} : {1'b0, residual_total};
  wire        [      25:0] scale_b = gain_pass ? {9'd0, noise_gain} : {1'b0, reciprocal_q};
  wire signed [ACC_W+26:0] scale_product;
  snp_mul #(
      .A_WIDTH(ACC_W + 1),
      .B_WIDTH(26)
  ) u_scale_mul (
      .clk(chest_scaling_clk),
      .a  (scale_a),
      .b  (scale_b),
      .p  (scale_product)
  );

  wire [ACC_W+26:0] mean_product = scale_product;
  wire [      55:0] noise_product = scale_product[55:0];

  // Round the mean power and the noise
  wire [ACC_W+26:0] mean_rounded = mean_product + 71'd8388608;
  wire [      55:0] noise_rounded = noise_product + 56'd8192;

  always @(posedge chest_mean_power_clk) begin
    mean_power <= mean_rounded[60:24];
  end

  always @(posedge chest_noise_clk) begin
    if (!meas_final) chest_meas_noise <= 24'd0;
    else if (noise_rounded[55:14] > 42'hFFFFFF) chest_meas_noise <= 24'hFFFFFF;
    else chest_meas_noise <= noise_rounded[37:14];
  end

  // Step through the noise scaling after the last word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_running <= 1'b0;
      noise_start <= 1'b0;
      noise_step <= 4'd0;
      chest_meas_done <= 1'b0;
      chest_meas_noise_valid <= 1'b0;
    end else if (seq_srst) begin
      noise_running <= 1'b0;
      noise_start <= 1'b0;
      chest_meas_done <= 1'b0;
      chest_meas_noise_valid <= 1'b0;
    end else begin
      noise_start <= word_last;
      chest_meas_done <= 1'b0;
      chest_meas_noise_valid <= 1'b0;
      if (noise_start) begin
        noise_running <= 1'b1;
        noise_step <= 4'd0;
      end else if (noise_running) begin
        noise_step <= noise_step + 4'd1;
        if (noise_step == NOISE_WAIT + 4'd3) begin
          chest_meas_noise_valid <= 1'b1;
        end

        // Leave the SNR class of the tracking stage time to settle
        if (noise_step == NOISE_LAST) begin
          noise_running   <= 1'b0;
          chest_meas_done <= 1'b1;
        end
      end
    end
  end

endmodule

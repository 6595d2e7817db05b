// Channel estimator rotation, despreading and LS write

module snp_chest_rotate (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire         seq_srst,
    // Job constants
    input  wire         chest_cmd_valid,
    input  wire [  5:0] meas_adv,
    input  wire [  9:0] meas_page_base,
    input  wire         meas_pdcch,
    input  wire         meas_layers,
    input  wire         meas_double,
    input  wire         meas_second,
    input  wire         meas_port_odd,
    input  wire         meas_time_negative,
    input  wire [ 15:0] meas_scale,
    // LS values of one RE
    input  wire         ls_valid_s1,
    input  wire [  1:0] ls_flags_s1,
    input  wire [  8:0] ls_sc_s1,
    input  wire [ 71:0] ls_values_s1,
    // LS buffer
    output wire         chest_ls_rd_en,
    output wire [  9:0] chest_ls_rd_addr,
    input  wire [127:0] chest_ls_rd_data,
    output reg          chest_ls_wr_en,
    output reg  [  9:0] chest_ls_wr_addr,
    output reg  [127:0] chest_ls_wr_data,
    output reg          chest_ls_wr_last
);

  localparam integer LS_W = 18;
  localparam integer ROT_W = 18;
  localparam integer SUM_W = 19;
  localparam integer DELAY = 4;

  // Stage clocks
  reg ls_valid[2:DELAY];
  reg rotate_valid_s5;
  reg rotate_valid_s6;
  reg rot_valid_s7;
  reg scale_valid_s8;
  reg scale_valid_s9;
  reg scale_valid_s10;
  reg scale_valid_s11;
  wire rot_kprime;
  wire word_make;
  wire chest_phase_mul_clk;
  wire chest_phase_clk;
  wire chest_delay2_clk;
  wire chest_delay3_clk;
  wire chest_delay4_clk;
  wire chest_rotate_mul_clk;
  wire chest_rot_clk;
  wire chest_first_clk;
  wire chest_scale_in_clk;
  wire chest_upper_clk;
  wire chest_scale_mul_clk;
  wire chest_stored9_clk;
  wire chest_stored10_clk;
  wire chest_stored11_clk;
  wire chest_lower_clk;
  wire chest_write_clk;

  snp_clk_gate u_gate_phase_mul (
      .clk    (clk),
      .en     (ls_valid_s1 || ls_valid[2]),
      .test_en(test_en),
      .gclk   (chest_phase_mul_clk)
  );

  snp_clk_gate u_gate_phase (
      .clk    (clk),
      .en     (ls_valid[3]),
      .test_en(test_en),
      .gclk   (chest_phase_clk)
  );

  snp_clk_gate u_gate_delay2 (
      .clk    (clk),
      .en     (ls_valid_s1),
      .test_en(test_en),
      .gclk   (chest_delay2_clk)
  );

  snp_clk_gate u_gate_delay3 (
      .clk    (clk),
      .en     (ls_valid[2]),
      .test_en(test_en),
      .gclk   (chest_delay3_clk)
  );

  snp_clk_gate u_gate_delay4 (
      .clk    (clk),
      .en     (ls_valid[3]),
      .test_en(test_en),
      .gclk   (chest_delay4_clk)
  );

  snp_clk_gate u_gate_rotate_mul (
      .clk    (clk),
      .en     (ls_valid[DELAY] || rotate_valid_s5),
      .test_en(test_en),
      .gclk   (chest_rotate_mul_clk)
  );

  snp_clk_gate u_gate_rot (
      .clk    (clk),
      .en     (rotate_valid_s6),
      .test_en(test_en),
      .gclk   (chest_rot_clk)
  );

  snp_clk_gate u_gate_first (
      .clk    (clk),
      .en     (rot_valid_s7 && !rot_kprime),
      .test_en(test_en),
      .gclk   (chest_first_clk)
  );

  snp_clk_gate u_gate_scale_in (
      .clk    (clk),
      .en     (word_make || scale_valid_s8),
      .test_en(test_en),
      .gclk   (chest_scale_in_clk)
  );

  snp_clk_gate u_gate_upper (
      .clk    (clk),
      .en     (word_make),
      .test_en(test_en),
      .gclk   (chest_upper_clk)
  );

  snp_clk_gate u_gate_scale_mul (
      .clk    (clk),
      .en     (scale_valid_s8 || scale_valid_s9 || scale_valid_s10),
      .test_en(test_en),
      .gclk   (chest_scale_mul_clk)
  );

  snp_clk_gate u_gate_stored9 (
      .clk    (clk),
      .en     (scale_valid_s8 && meas_second),
      .test_en(test_en),
      .gclk   (chest_stored9_clk)
  );

  snp_clk_gate u_gate_stored10 (
      .clk    (clk),
      .en     (scale_valid_s9 && meas_second),
      .test_en(test_en),
      .gclk   (chest_stored10_clk)
  );

  snp_clk_gate u_gate_stored11 (
      .clk    (clk),
      .en     (scale_valid_s10 && meas_second),
      .test_en(test_en),
      .gclk   (chest_stored11_clk)
  );

  snp_clk_gate u_gate_lower (
      .clk    (clk),
      .en     (scale_valid_s10),
      .test_en(test_en),
      .gclk   (chest_lower_clk)
  );

  snp_clk_gate u_gate_write (
      .clk    (clk),
      .en     (scale_valid_s11),
      .test_en(test_en),
      .gclk   (chest_write_clk)
  );

  // Form the rotation phase k A
  wire signed [16:0] phase_product;
  snp_mul #(
      .A_WIDTH(10),
      .B_WIDTH(7)
  ) u_phase_mul (
      .clk(chest_phase_mul_clk),
      .a  ({1'b0, ls_sc_s1}),
      .b  ({1'b0, meas_adv}),
      .p  (phase_product)
  );

  // Delay the LS values to the table output
  reg [       1:0] ls_flags_s2;
  reg [       1:0] ls_flags_s3;
  reg [       1:0] ls_flags_s4;
  reg [4*LS_W-1:0] ls_values_s2;
  reg [4*LS_W-1:0] ls_values_s3;
  reg [4*LS_W-1:0] ls_values_s4;
  always @(posedge clk or negedge rst_n) begin : delay_valid
    integer stage;
    if (!rst_n) begin
      for (stage = 2; stage <= DELAY; stage = stage + 1) begin
        ls_valid[stage] <= 1'b0;
      end
    end else begin
      ls_valid[2] <= ls_valid_s1 && !seq_srst;
      for (stage = 3; stage <= DELAY; stage = stage + 1) begin
        ls_valid[stage] <= ls_valid[stage-1] && !seq_srst;
      end
    end
  end

  always @(posedge chest_delay2_clk) begin
    ls_flags_s2  <= ls_flags_s1;
    ls_values_s2 <= ls_values_s1;
  end

  always @(posedge chest_delay3_clk) begin
    ls_flags_s3  <= ls_flags_s2;
    ls_values_s3 <= ls_values_s2;
  end

  always @(posedge chest_delay4_clk) begin
    ls_flags_s4  <= ls_flags_s3;
    ls_values_s4 <= ls_values_s3;
  end

  // Look up the rotation
  wire [63:0] rotate_cos_s4;
  wire [63:0] rotate_sin_s4;
  snp_chest_phase #(
      .COPIES(4)
  ) u_phase (
      .clk   (chest_phase_clk),
      .phase (phase_product[8:0]),
      .cos_s1(rotate_cos_s4),
      .sin_s1(rotate_sin_s4)
  );

  // Rotate both antennas by exp(+j 2 pi p / 512)
  wire signed [LS_W+15:0] rotate_products[0:7];
  genvar antenna;
  generate
    for (antenna = 0; antenna < 2; antenna = antenna + 1) begin : g_rotate
      wire signed [LS_W-1:0] value_re = ls_values_s4[antenna*2*LS_W+:LS_W];
      wire signed [LS_W-1:0] value_im = ls_values_s4[antenna*2*LS_W+LS_W+:LS_W];

      snp_mul #(
          .A_WIDTH(LS_W),
          .B_WIDTH(16)
      ) u_re_cos (
          .clk(chest_rotate_mul_clk),
          .a  (value_re),
          .b  (rotate_cos_s4[antenna*32+:16]),
          .p  (rotate_products[antenna*4])
      );

      snp_mul #(
          .A_WIDTH(LS_W),
          .B_WIDTH(16)
      ) u_im_sin (
          .clk(chest_rotate_mul_clk),
          .a  (value_im),
          .b  (rotate_sin_s4[antenna*32+:16]),
          .p  (rotate_products[antenna*4+1])
      );

      snp_mul #(
          .A_WIDTH(LS_W),
          .B_WIDTH(16)
      ) u_re_sin (
          .clk(chest_rotate_mul_clk),
          .a  (value_re),
          .b  (rotate_sin_s4[antenna*32+16+:16]),
          .p  (rotate_products[antenna*4+2])
      );

      snp_mul #(
          .A_WIDTH(LS_W),
          .B_WIDTH(16)
      ) u_im_cos (
          .clk(chest_rotate_mul_clk),
          .a  (value_im),
          .b  (rotate_cos_s4[antenna*32+16+:16]),
          .p  (rotate_products[antenna*4+3])
      );
    end
  endgenerate

  reg [1:0] rotate_flags_s5;
  reg [1:0] rotate_flags_s6;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_valid_s5 <= 1'b0;
      rotate_valid_s6 <= 1'b0;
    end else begin
      rotate_valid_s5 <= ls_valid[DELAY] && !seq_srst;
      rotate_valid_s6 <= rotate_valid_s5 && !seq_srst;
    end
  end

  always @(posedge clk) begin
    rotate_flags_s5 <= ls_flags_s4;
    rotate_flags_s6 <= rotate_flags_s5;
  end

  // Round the rotated values
  function signed [ROT_W-1:0] round14;
    input signed [LS_W+16:0] sum;
    reg signed [LS_W+16:0] rounded;
    begin
      rounded = (sum + 34'sd8192) >>> 14;
      round14 = rounded[ROT_W-1:0];
    end
  endfunction

  wire signed [ROT_W-1:0] rot0_re = round14(
      {rotate_products[0][LS_W+15], rotate_products[0]} -
      {rotate_products[1][LS_W+15], rotate_products[1]}
  );
  wire signed [ROT_W-1:0] rot0_im = round14(
      {rotate_products[2][LS_W+15], rotate_products[2]} +
      {rotate_products[3][LS_W+15], rotate_products[3]}
  );
  wire signed [ROT_W-1:0] rot1_re = round14(
      {rotate_products[4][LS_W+15], rotate_products[4]} -
      {rotate_products[5][LS_W+15], rotate_products[5]}
  );
  wire signed [ROT_W-1:0] rot1_im = round14(
      {rotate_products[6][LS_W+15], rotate_products[6]} +
      {rotate_products[7][LS_W+15], rotate_products[7]}
  );

  reg [1:0] rot_flags_s7;
  reg signed [ROT_W-1:0] rot0_re_s7;
  reg signed [ROT_W-1:0] rot0_im_s7;
  reg signed [ROT_W-1:0] rot1_re_s7;
  reg signed [ROT_W-1:0] rot1_im_s7;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_valid_s7 <= 1'b0;
    end else begin
      rot_valid_s7 <= rotate_valid_s6 && !seq_srst;
    end
  end

  always @(posedge chest_rot_clk) begin
    rot_flags_s7 <= rotate_flags_s6;
    rot0_re_s7   <= rot0_re;
    rot0_im_s7   <= rot0_im;
    rot1_re_s7   <= rot1_re;
    rot1_im_s7   <= rot1_im;
  end

  // Despread the k' pair
  assign rot_kprime = rot_flags_s7[0];
  wire                   rot_last = rot_flags_s7[1];
  reg signed [ROT_W-1:0] first0_re;
  reg signed [ROT_W-1:0] first0_im;
  reg signed [ROT_W-1:0] first1_re;
  reg signed [ROT_W-1:0] first1_im;
  always @(posedge chest_first_clk) begin
    first0_re <= rot0_re_s7;
    first0_im <= rot0_im_s7;
    first1_re <= rot1_re_s7;
    first1_im <= rot1_im_s7;
  end

  assign word_make = rot_valid_s7 && (meas_pdcch || rot_kprime);

  function signed [SUM_W-1:0] pair_sum;
    input signed [ROT_W-1:0] first;
    input signed [ROT_W-1:0] second;
    input subtract;
    begin
      pair_sum = subtract ? {first[ROT_W-1], first} - {second[ROT_W-1], second} :
          {first[ROT_W-1], first} + {second[ROT_W-1], second};
    end
  endfunction

  wire signed [SUM_W-1:0] rot_single[0:3];
  assign rot_single[0] = {rot0_re_s7[ROT_W-1], rot0_re_s7};
  assign rot_single[1] = {rot0_im_s7[ROT_W-1], rot0_im_s7};
  assign rot_single[2] = {rot1_re_s7[ROT_W-1], rot1_re_s7};
  assign rot_single[3] = {rot1_im_s7[ROT_W-1], rot1_im_s7};

  // Layer sums in the estimate word order
  wire signed [SUM_W-1:0] layer_sum[0:7];
  assign layer_sum[0] = meas_pdcch ? rot_single[0] : pair_sum(first0_re, rot0_re_s7, meas_port_odd);
  assign layer_sum[1] = meas_pdcch ? rot_single[1] : pair_sum(first0_im, rot0_im_s7, meas_port_odd);
  assign layer_sum[2] = meas_pdcch ? rot_single[2] : pair_sum(first1_re, rot1_re_s7, meas_port_odd);
  assign layer_sum[3] = meas_pdcch ? rot_single[3] : pair_sum(first1_im, rot1_im_s7, meas_port_odd);
  assign layer_sum[4] = meas_layers ? pair_sum(first0_re, rot0_re_s7, 1'b1) : {SUM_W{1'b0}};
  assign layer_sum[5] = meas_layers ? pair_sum(first0_im, rot0_im_s7, 1'b1) : {SUM_W{1'b0}};
  assign layer_sum[6] = meas_layers ? pair_sum(first1_re, rot1_re_s7, 1'b1) : {SUM_W{1'b0}};
  assign layer_sum[7] = meas_layers ? pair_sum(first1_im, rot1_im_s7, 1'b1) : {SUM_W{1'b0}};

  // Number the LS positions
  reg  [6:0] word_index;
  wire [9:0] word_address = meas_page_base + {3'd0, word_index};
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_index <= 7'd0;
    end else if (chest_cmd_valid || seq_srst) begin
      word_index <= 7'd0;
    end else if (word_make) begin
      word_index <= word_index + 7'd1;
    end
  end

  // Fetch the first symbol of a double-symbol pair
  assign chest_ls_rd_en   = word_make && meas_second;
  assign chest_ls_rd_addr = word_address;

  // Register layer 0 for the scaling, and hold layer 1 for the next cycle
  // A two-layer word takes two REs, so layer 1 can use the multipliers in
  // the cycle after layer 0. A PDCCH word or a one-layer word has no layer 1.
  reg [4*SUM_W-1:0] scale_in_s8;
  reg [4*SUM_W-1:0] upper_sum;
  always @(posedge chest_scale_in_clk) begin : register_sums
    integer quarter;
    for (quarter = 0; quarter < 4; quarter = quarter + 1) begin
      scale_in_s8[quarter*SUM_W+:SUM_W] <= word_make ? layer_sum[quarter] :
          upper_sum[quarter*SUM_W+:SUM_W];
    end
  end

  always @(posedge chest_upper_clk) begin : hold_upper
    integer quarter;
    for (quarter = 0; quarter < 4; quarter = quarter + 1) begin
      upper_sum[quarter*SUM_W+:SUM_W] <= layer_sum[quarter+4];
    end
  end

  // Copy the boost factor for each lane with each word
  reg [4*16-1:0] lane_scale;
  (* keep *)
  always @(posedge chest_upper_clk) begin
    lane_scale <= {4{meas_scale}};
  end

  // Scale by the power boost
  wire signed [SUM_W+15:0] scale_products[0:3];
  genvar lane;
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_scale
      snp_mul #(
          .A_WIDTH(SUM_W),
          .B_WIDTH(16)
      ) u_scale (
          .clk(chest_scale_mul_clk),
          .a  (scale_in_s8[lane*SUM_W+:SUM_W]),
          .b  (lane_scale[lane*16+:16]),
          .p  (scale_products[lane])
      );
    end
  endgenerate

  reg         scale_upper_s9;
  reg         scale_upper_s10;
  reg         scale_upper_s11;
  reg         scale_last_s8;
  reg         scale_last_s9;
  reg         scale_last_s10;
  reg         scale_last_s11;
  reg [  9:0] scale_address_s8;
  reg [  9:0] scale_address_s9;
  reg [  9:0] scale_address_s10;
  reg [  9:0] scale_address_s11;
  reg [127:0] stored_s9;
  reg [127:0] stored_s10;
  reg [127:0] stored_s11;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid_s8  <= 1'b0;
      scale_valid_s9  <= 1'b0;
      scale_valid_s10 <= 1'b0;
      scale_valid_s11 <= 1'b0;
      scale_upper_s9  <= 1'b0;
      scale_upper_s10 <= 1'b0;
      scale_upper_s11 <= 1'b0;
    end else begin
      scale_valid_s8  <= word_make && !seq_srst;
      scale_valid_s9  <= scale_valid_s8 && !seq_srst;
      scale_valid_s10 <= scale_valid_s9 && !seq_srst;
      scale_valid_s11 <= scale_valid_s10 && !seq_srst;
      scale_upper_s9  <= scale_valid_s8 && meas_layers && !seq_srst;
      scale_upper_s10 <= scale_upper_s9 && !seq_srst;
      scale_upper_s11 <= scale_upper_s10 && !seq_srst;
    end
  end

  always @(posedge clk) begin
    scale_last_s8 <= rot_last;
    scale_last_s9 <= scale_last_s8;
    scale_last_s10 <= scale_last_s9;
    scale_last_s11 <= scale_last_s10;
    scale_address_s8 <= word_address;
    scale_address_s9 <= scale_address_s8;
    scale_address_s10 <= scale_address_s9;
    scale_address_s11 <= scale_address_s10;
  end

  // Keep the first symbol of a pair beside its word
  always @(posedge chest_stored9_clk) begin
    stored_s9 <= chest_ls_rd_data;
  end

  always @(posedge chest_stored10_clk) begin
    stored_s10 <= stored_s9;
  end

  always @(posedge chest_stored11_clk) begin
    stored_s11 <= stored_s10;
  end

  // Round, add the first symbol and saturate
  function signed [15:0] saturate16;
    input signed [SUM_W+16:0] value;
    begin
      if (value > 36'sd32767) saturate16 = 16'sd32767;
      else if (value < -36'sd32768) saturate16 = -16'sd32768;
      else saturate16 = value[15:0];
    end
  endfunction

  function [15:0] scale_lane;
    input signed [SUM_W+15:0] product;
    input [15:0] stored;
    input pdcch;
    input double;
    input second;
    input time_negative;
    reg signed [SUM_W+16:0] product_wide;
    reg signed [SUM_W+16:0] stored_value;
    reg signed [SUM_W+16:0] single_value;
    reg signed [SUM_W+16:0] pdcch_value;
    reg signed [SUM_W+16:0] half_value;
    reg signed [SUM_W+16:0] pair_value;
    reg signed [SUM_W+16:0] scaled;
    begin
      product_wide = {product[SUM_W+15], product};
      stored_value = {{(SUM_W + 1) {stored[15]}}, stored};
      single_value = (product_wide + 36'sd32768) >>> 16;
      pdcch_value = (product_wide + 36'sd16384) >>> 15;
      half_value = (product_wide + 36'sd65536) >>> 17;
      pair_value = time_negative ? stored_value - half_value : stored_value + half_value;
      scaled = pdcch ? pdcch_value : !double ? single_value : second ? pair_value : half_value;
      scale_lane = saturate16(scaled);
    end
  endfunction

  // Copy the symbol mode for each lane of the word
  reg [15:0] lane_mode;
  (* keep *)
  always @(posedge clk) begin
    lane_mode <= {4{meas_pdcch, meas_double, meas_second, meas_time_negative}};
  end

  // Keep layer 0 for a cycle while layer 1 leaves the multipliers
  reg [63:0] lower_word;
  reg [63:0] upper_word;
  reg [63:0] lower_word_s11;
  always @(*) begin : form_words
    integer quarter;
    for (quarter = 0; quarter < 4; quarter = quarter + 1) begin
      lower_word[quarter*16+:16] = scale_lane(
        scale_products[quarter],
        stored_s10[quarter*16+:16],
        lane_mode[quarter*4+3],
        lane_mode[quarter*4+2],
        lane_mode[quarter*4+1],
        lane_mode[quarter*4]
      );
      upper_word[quarter*16+:16] = scale_lane(
        scale_products[quarter],
        stored_s11[(quarter+4)*16+:16],
        lane_mode[quarter*4+3],
        lane_mode[quarter*4+2],
        lane_mode[quarter*4+1],
        lane_mode[quarter*4]
      );
    end
  end

  always @(posedge chest_lower_clk) begin
    lower_word_s11 <= lower_word;
  end

  wire [127:0] word_value = {scale_upper_s11 ? upper_word : 64'd0, lower_word_s11};

  // Write the LS word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chest_ls_wr_en   <= 1'b0;
      chest_ls_wr_last <= 1'b0;
    end else begin
      chest_ls_wr_en   <= scale_valid_s11 && !seq_srst;
      chest_ls_wr_last <= scale_valid_s11 && scale_last_s11 && !seq_srst;
    end
  end

  always @(posedge chest_write_clk) begin
    chest_ls_wr_addr <= scale_address_s11;
    chest_ls_wr_data <= word_value;
  end

endmodule

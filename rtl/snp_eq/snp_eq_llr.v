// Max-log LLRs and beat payload

module snp_eq_llr #(
    parameter EXP_WIDTH = 10
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        test_en,
    input  wire                        seq_srst,
    input  wire        [         10:1] stage_clk,
    input  wire                        scale_clk,
    input  wire                        weight_clk,
    input  wire                        product_clk,
    input  wire                        valid_s0,
    input  wire                        valid_s8,
    input  wire signed [         15:0] x_re,
    input  wire signed [         15:0] x_im,
    input  wire        [         15:0] sinr_mantissa,
    input  wire signed [EXP_WIDTH-1:0] sinr_exponent,
    input  wire        [          1:0] modulation,
    input  wire        [          7:0] llr_scale,
    input  wire                        symbol_format,
    output reg         [         63:0] payload_s10,
    output reg         [          7:0] keep_s10
);

  `include "snp_defs.vh"

  localparam integer DELAY = 10;
  localparam integer BITS = 8;
  localparam integer CLIP_WIDTH = 9;
  localparam signed [CLIP_WIDTH:0] ROUND_ONE = 1;
  localparam signed [EXP_WIDTH-1:0] EXP_ZERO = 0;
  localparam signed [EXP_WIDTH-1:0] EXP_SINR_POINT = 6;
  localparam signed [EXP_WIDTH-1:0] EXP_LLR_POINT = 28;
  localparam signed [EXP_WIDTH-1:0] EXP_RIGHT_CAP = 48;
  localparam signed [EXP_WIDTH-1:0] EXP_LEFT_CAP = 8;

  // Level unit and weight per modulation
  localparam [10:0] LEVEL_QPSK = 11'd1448;
  localparam [10:0] LEVEL_16QAM = 11'd648;
  localparam [10:0] LEVEL_64QAM = 11'd316;
  localparam [10:0] LEVEL_256QAM = 11'd157;
  localparam [14:0] WEIGHT_QPSK = 15'd23170;
  localparam [14:0] WEIGHT_16QAM = 15'd10362;
  localparam [14:0] WEIGHT_64QAM = 15'd5056;
  localparam [14:0] WEIGHT_256QAM = 15'd2513;

  reg [14:0] weight;
  reg [10:0] level;

  always @(*) begin
    case (modulation)
      SNP_MOD_QPSK: begin
        weight = WEIGHT_QPSK;
        level  = LEVEL_QPSK;
      end
      SNP_MOD_16QAM: begin
        weight = WEIGHT_16QAM;
        level  = LEVEL_16QAM;
      end
      SNP_MOD_64QAM: begin
        weight = WEIGHT_64QAM;
        level  = LEVEL_64QAM;
      end
      default: begin
        weight = WEIGHT_256QAM;
        level  = LEVEL_256QAM;
      end
    endcase
  end

  // Register the weight, so that both multiplier inputs come from flops
  reg [14:0] weight_s1;
  reg [14:0] weight_s2;

  always @(posedge stage_clk[1]) begin
    weight_s1 <= weight;
  end

  always @(posedge stage_clk[2]) begin
    weight_s2 <= weight_s1;
  end

  // Clip a shifted product to nine bits
  function [CLIP_WIDTH-1:0] clip;
    input signed [44:0] value;
    begin
      if (value > 45'sd255) begin
        clip = 9'h0FF;
      end else if (value < -45'sd256) begin
        clip = 9'h100;
      end else begin
        clip = value[CLIP_WIDTH-1:0];
      end
    end
  endfunction

  // Clamp a rounded value to the LLR range
  function [7:0] clamp_llr;
    input signed [CLIP_WIDTH:0] value;
    begin
      if (value > 10'sd127) begin
        clamp_llr = 8'sd127;
      end else if (value < -10'sd127) begin
        clamp_llr = -8'sd127;
      end else begin
        clamp_llr = value[7:0];
      end
    end
  endfunction

  // Fold the components
  reg signed [17:0] folded_s1   [0:1];
  reg signed [17:0] bit2_s2     [0:1];
  reg signed [17:0] bit4_s3     [0:1];
  reg signed [17:0] bit6_s4     [0:1];
  reg signed [17:0] component_s4[0:1];
  reg signed [17:0] component_s3[0:1];
  reg signed [17:0] component_s2[0:1];
  reg signed [17:0] component_s1[0:1];
  reg signed [17:0] bit2_s3     [0:1];
  reg signed [17:0] bit2_s4     [0:1];
  reg signed [17:0] bit4_s4     [0:1];
  reg        [17:0] level2_s1;
  reg        [17:0] level4_s1;
  reg        [17:0] level4_s2;
  reg        [17:0] level6_s1;
  reg        [17:0] level6_s2;
  reg        [17:0] level6_s3;

  function automatic signed [17:0] magnitude;
    input signed [17:0] value;
    begin
      magnitude = value[17] ? -value : value;
    end
  endfunction

  // Carry the format and modulation to the distance stage
  reg [2:0] control_s1;
  reg [2:0] control_s2;
  reg [2:0] control_s3;
  reg [2:0] control_s4;

  always @(posedge stage_clk[1]) begin
    control_s1      <= {symbol_format, modulation};
    component_s1[0] <= {{2{x_re[15]}}, x_re};
    component_s1[1] <= {{2{x_im[15]}}, x_im};
    folded_s1[0]    <= magnitude({{2{x_re[15]}}, x_re});
    folded_s1[1]    <= magnitude({{2{x_im[15]}}, x_im});

    // Outer level first, 2L for 16QAM, 4L for 64QAM, 8L for 256QAM
    case (modulation)
      SNP_MOD_16QAM: begin
        level2_s1 <= {6'd0, level, 1'b0};
        level4_s1 <= 18'd0;
        level6_s1 <= 18'd0;
      end
      SNP_MOD_64QAM: begin
        level2_s1 <= {5'd0, level, 2'b0};
        level4_s1 <= {6'd0, level, 1'b0};
        level6_s1 <= 18'd0;
      end
      default: begin
        level2_s1 <= {4'd0, level, 3'b0};
        level4_s1 <= {5'd0, level, 2'b0};
        level6_s1 <= {6'd0, level, 1'b0};
      end
    endcase
  end

  always @(posedge stage_clk[2]) begin : fold_s2
    integer part;
    control_s2 <= control_s1;
    level4_s2  <= level4_s1;
    level6_s2  <= level6_s1;
    for (part = 0; part < 2; part = part + 1) begin
      component_s2[part] <= component_s1[part];
      bit2_s2[part]      <= $signed(level2_s1) - folded_s1[part];
    end
  end

  always @(posedge stage_clk[3]) begin : fold_s3
    integer part;
    control_s3 <= control_s2;
    level6_s3  <= level6_s2;
    for (part = 0; part < 2; part = part + 1) begin
      component_s3[part] <= component_s2[part];
      bit2_s3[part]      <= bit2_s2[part];
      bit4_s3[part]      <= $signed(level4_s2) - magnitude(bit2_s2[part]);
    end
  end

  always @(posedge stage_clk[4]) begin : fold_s4
    integer part;
    control_s4 <= control_s3;
    for (part = 0; part < 2; part = part + 1) begin
      component_s4[part] <= component_s3[part];
      bit2_s4[part]      <= bit2_s3[part];
      bit4_s4[part]      <= bit4_s3[part];
      bit6_s4[part]      <= $signed(level6_s3) - magnitude(bit4_s3[part]);
    end
  end

  // Controls and symbol payload, kept until the beat is assembled
  localparam integer LINE_WIDTH = 2 + 1 + 48;
  wire [LINE_WIDTH-1:0] line_s9;

  // Convert SINR to 6 fractional bits
  wire signed [EXP_WIDTH-1:0] sinr_point = sinr_exponent + EXP_SINR_POINT;
  wire [EXP_WIDTH-1:0] sinr_right = -sinr_point;
  wire [4:0] sinr_right_amount = sinr_right > 16 ? 5'd16 : sinr_right[4:0];
  reg [15:0] sinr_field;

  always @(*) begin
    if (sinr_mantissa == 16'd0) begin
      sinr_field = 16'd0;
    end else if (sinr_point > EXP_ZERO) begin
      sinr_field = 16'hFFFF;
    end else if (sinr_point == EXP_ZERO) begin
      sinr_field = sinr_mantissa;
    end else begin
      sinr_field = sinr_mantissa >> sinr_right_amount;
    end
  end

  snp_eq_line #(
      .WIDTH     (LINE_WIDTH),
      .DEPTH     (DELAY - 2),
      .ADDR_WIDTH(4)
  ) u_line (
      .clk            (clk),
      .rst_n          (rst_n),
      .test_en        (test_en),
      .seq_srst       (seq_srst),
      .line_write     (valid_s0),
      .line_write_data({modulation, symbol_format, sinr_field, x_im, x_re}),
      .line_read      (valid_s8),
      .line_tap_clk   (stage_clk[9]),
      .line_read_data (line_s9)
  );

  // Weight g = SINR times scale times K, with the scale applied first
  reg signed  [EXP_WIDTH-1:0] sinr_exponent_s1;
  reg signed  [EXP_WIDTH-1:0] sinr_exponent_s2;
  reg signed  [EXP_WIDTH-1:0] sinr_exponent_s3;
  reg signed  [EXP_WIDTH-1:0] sinr_exponent_s4;
  wire signed [         25:0] scaled_sinr_s2;
  wire signed [         40:0] weight_product_s4;
  wire        [  BITS*16-1:0] g_mantissa_s6;
  wire signed [EXP_WIDTH-1:0] g_exponent_s6;
  wire                        g_zero_s6;

  always @(posedge stage_clk[1]) begin
    sinr_exponent_s1 <= sinr_exponent;
  end

  always @(posedge stage_clk[2]) begin
    sinr_exponent_s2 <= sinr_exponent_s1;
  end

  always @(posedge stage_clk[3]) begin
    sinr_exponent_s3 <= sinr_exponent_s2;
  end

  always @(posedge stage_clk[4]) begin
    sinr_exponent_s4 <= sinr_exponent_s3;
  end

  snp_mul #(
      .A_WIDTH(17),
      .B_WIDTH(9)
  ) u_mul_scale (
      .clk(scale_clk),
      .a  ({1'b0, sinr_mantissa}),
      .b  ({1'b0, llr_scale}),
      .p  (scaled_sinr_s2)
  );

  snp_mul #(
      .A_WIDTH(25),
      .B_WIDTH(16)
  ) u_mul_g (
      .clk(weight_clk),
      .a  (scaled_sinr_s2[24:0]),
      .b  ({1'b0, weight_s2}),
      .p  (weight_product_s4)
  );

  snp_eq_fnorm #(
      .IN_WIDTH (40),
      .EXP_WIDTH(EXP_WIDTH),
      .COPIES   (BITS)
  ) u_norm_g (
      .clk_s1     (stage_clk[5]),
      .clk_s2     (stage_clk[6]),
      .value      (weight_product_s4[39:0]),
      .exponent   (sinr_exponent_s4),
      .mantissa_s2(g_mantissa_s6),
      .exponent_s2(g_exponent_s6),
      .zero_s2    (g_zero_s6)
  );

  // Distance terms in byte order b(0) to b(7). Every term fits in 16 signed
  // bits, so the upper bits are dropped here to narrow the multipliers.
  reg signed [15:0] distance_s5[0:BITS-1];
  reg signed [15:0] distance_s6[0:BITS-1];

  // Hold the multipliers of the bytes that the beat does not carry at zero
  reg [BITS-1:0] lane_used;

  always @(*) begin
    case (control_s4[1:0])
      SNP_MOD_QPSK: lane_used = 8'h03;
      SNP_MOD_16QAM: lane_used = 8'h0F;
      SNP_MOD_64QAM: lane_used = 8'h3F;
      default: lane_used = 8'hFF;
    endcase
    if (control_s4[2]) begin
      lane_used = 8'h00;
    end
  end

  always @(posedge stage_clk[5]) begin
    distance_s5[0] <= lane_used[0] ? component_s4[0][15:0] : 16'sd0;
    distance_s5[1] <= lane_used[1] ? component_s4[1][15:0] : 16'sd0;
    distance_s5[2] <= lane_used[2] ? bit2_s4[0][15:0] : 16'sd0;
    distance_s5[3] <= lane_used[3] ? bit2_s4[1][15:0] : 16'sd0;
    distance_s5[4] <= lane_used[4] ? bit4_s4[0][15:0] : 16'sd0;
    distance_s5[5] <= lane_used[5] ? bit4_s4[1][15:0] : 16'sd0;
    distance_s5[6] <= lane_used[6] ? bit6_s4[0][15:0] : 16'sd0;
    distance_s5[7] <= lane_used[7] ? bit6_s4[1][15:0] : 16'sd0;
  end

  always @(posedge stage_clk[6]) begin : delay_distances
    integer bit_index;
    for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin
      distance_s6[bit_index] <= distance_s5[bit_index];
    end
  end

  // Weight each distance
  wire [BITS*33-1:0] llr_product_s8;
  genvar product_index;
  generate
    for (product_index = 0; product_index < BITS; product_index = product_index + 1) begin : g_llr
      snp_mul #(
          .A_WIDTH(16),
          .B_WIDTH(17)
      ) u_mul (
          .clk(product_clk),
          .a  (distance_s6[product_index]),
          .b  ({1'b0, g_mantissa_s6[product_index*16+:16]}),
          .p  (llr_product_s8[product_index*33+:33])
      );
    end
  endgenerate

  reg signed [EXP_WIDTH-1:0] llr_right_s7;
  reg signed [EXP_WIDTH-1:0] llr_right_s8;
  reg                        g_zero_s7;
  reg                        g_zero_s8;

  always @(posedge stage_clk[7]) begin
    llr_right_s7 <= EXP_LLR_POINT - g_exponent_s6;
    g_zero_s7    <= g_zero_s6;
  end

  always @(posedge stage_clk[8]) begin
    llr_right_s8 <= llr_right_s7;
    g_zero_s8    <= g_zero_s7;
  end

  // Shift, then clip to nine bits. Clipping before the rounding step gives the
  // same byte, because both limits already round to a clamped value.
  wire llr_round = llr_right_s8 > EXP_ZERO;
  wire signed [EXP_WIDTH-1:0] llr_left = -llr_right_s8;
  wire [5:0] llr_right_amount = llr_right_s8 > EXP_RIGHT_CAP ? 6'd47 : llr_right_s8[5:0] - 6'd1;
  wire [3:0] llr_left_amount = llr_left > EXP_LEFT_CAP ? 4'd8 : llr_left[3:0];
  wire [BITS*CLIP_WIDTH-1:0] llr_clipped;
  reg [BITS*CLIP_WIDTH-1:0] llr_clipped_s9;
  wire [BITS-1:0] llr_round_s9;
  reg g_zero_s9;

  genvar lane;
  generate
    for (lane = 0; lane < BITS; lane = lane + 1) begin : g_clip
      wire signed [44:0] wide = {{12{llr_product_s8[lane*33+32]}}, llr_product_s8[lane*33+:33]};
      wire signed [44:0] shifted = llr_round ? wide >>> llr_right_amount : wide <<< llr_left_amount;
      assign llr_clipped[lane*CLIP_WIDTH+:CLIP_WIDTH] = clip(shifted);
    end
  endgenerate

  always @(posedge stage_clk[9]) begin
    llr_clipped_s9 <= llr_clipped;
    g_zero_s9      <= g_zero_s8;
  end

  // Keep one copy of the rounding flag for each byte. Each copy is its own
  // register, because synthesis folds the bits of one register together.
  generate
    for (lane = 0; lane < BITS; lane = lane + 1) begin : g_round
      reg round_s9;

      (* keep *)
      always @(posedge stage_clk[9]) begin
        round_s9 <= llr_round;
      end

      assign llr_round_s9[lane] = round_s9;
    end
  endgenerate

  // Round and clamp to the LLR range, never -128
  wire [BITS*8-1:0] llr_bytes;

  generate
    for (lane = 0; lane < BITS; lane = lane + 1) begin : g_byte
      wire signed [CLIP_WIDTH-1:0] clipped = llr_clipped_s9[lane*CLIP_WIDTH+:CLIP_WIDTH];
      wire signed [CLIP_WIDTH:0] widened = {clipped[CLIP_WIDTH-1], clipped};
      wire signed [  CLIP_WIDTH:0] rounded = llr_round_s9[lane] ? (widened + ROUND_ONE) >>> 1 :
          widened;
      assign llr_bytes[lane*8+:8] = g_zero_s9 ? 8'd0 : clamp_llr(rounded);
    end
  endgenerate

  // Assemble the beat
  wire [ 1:0] modulation_s9 = line_s9[LINE_WIDTH-1-:2];
  wire        format_s9 = line_s9[LINE_WIDTH-3];
  wire [47:0] symbol_s9 = line_s9[47:0];
  reg  [63:0] llr_payload;
  reg  [ 7:0] llr_keep;

  always @(*) begin : assemble_beat
    integer bit_index;
    case (modulation_s9)
      SNP_MOD_QPSK: llr_keep = 8'h03;
      SNP_MOD_16QAM: llr_keep = 8'h0F;
      SNP_MOD_64QAM: llr_keep = 8'h3F;
      default: llr_keep = 8'hFF;
    endcase
    for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin
      llr_payload[bit_index*8+:8] = llr_keep[bit_index] ? llr_bytes[bit_index*8+:8] : 8'd0;
    end
  end

  always @(posedge stage_clk[10]) begin
    payload_s10 <= format_s9 ? {16'd0, symbol_s9} : llr_payload;
    keep_s10    <= format_s9 ? 8'h3F : llr_keep;
  end

endmodule

// PSS correlation power per root and hypothesis

module snp_pss_power (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire         pss_clear,
    input  wire [779:0] pss_hold0,
    input  wire [779:0] pss_hold1,
    input  wire         pss_hold_valid,
    output reg          pss_power_valid,
    output reg  [  1:0] pss_power_root,
    output reg  [  2:0] pss_power_hyp,
    output reg  [ 26:0] pss_power_value,
    output reg  [ 26:0] pss_power_plain,
    output reg  [ 47:0] pss_power_prod,
    output reg          pss_power_last,
    output wire         pss_power_busy,
    output wire         pss_power_idle
);

  localparam integer C_W = 13;
  localparam integer CPAIR_W = 2 * C_W;
  localparam integer HALVES_W = 2 * CPAIR_W;
  localparam integer SUM_W = C_W + 1;
  localparam integer SQUARE_W = 2 * SUM_W;
  localparam integer CROSS_W = 2 * C_W;
  localparam integer POWER_W = 27;
  localparam integer PART_W = 24;
  localparam integer HALF_W = 29;
  localparam [3:0] PAIR_LAST = 4'd14;
  localparam integer PAIRS = 15;

  // Hypothesis of each stream slot: 0, -1, +1, -2, +2
  function [2:0] slot_hyp;
    input [2:0] slot;
    begin
      case (slot)
        3'd1: slot_hyp = 3'b111;
        3'd2: slot_hyp = 3'b001;
        3'd3: slot_hyp = 3'b110;
        3'd4: slot_hyp = 3'b010;
        default: slot_hyp = 3'b000;
      endcase
    end
  endfunction

  // Walk the 15 root and hypothesis pairs
  reg             pss_walk;
  reg [      3:0] pss_pair;
  reg [PAIRS-1:0] pss_pick;
  reg [      1:0] pss_root;
  reg [      2:0] pss_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_walk <= 1'b0;
      pss_pair <= 4'd0;
      pss_pick <= {PAIRS{1'b0}};
      pss_root <= 2'd0;
      pss_slot <= 3'd0;
    end else if (pss_clear) begin
      pss_walk <= 1'b0;
      pss_pair <= 4'd0;
      pss_pick <= {PAIRS{1'b0}};
      pss_root <= 2'd0;
      pss_slot <= 3'd0;
    end else if (pss_hold_valid) begin
      pss_walk <= 1'b1;
      pss_pair <= 4'd0;
      pss_pick <= {{(PAIRS - 1) {1'b0}}, 1'b1};
      pss_root <= 2'd0;
      pss_slot <= 3'd0;
    end else if (pss_walk) begin
      pss_walk <= pss_pair != PAIR_LAST;
      pss_pair <= pss_pair + 4'd1;
      pss_pick <= {pss_pick[PAIRS-2:0], 1'b0};
      if (pss_slot == 3'd4) begin
        pss_slot <= 3'd0;
        pss_root <= pss_root + 2'd1;
      end else begin
        pss_slot <= pss_slot + 3'd1;
      end
    end
  end

  // Register both halves of the pair for the two antennas, and their sums
  reg signed [     C_W-1:0] pss_half_s1  [0:7];
  reg signed [   SUM_W-1:0] pss_sum_s1   [0:3];
  reg        [         2:1] pss_valid_s;
  reg        [         2:0] pss_last_s;
  reg        [         1:0] pss_root_s1;
  reg        [         1:0] pss_root_s2;
  reg        [         1:0] pss_root_s3;
  reg        [         2:0] pss_slot_s1;
  reg        [         2:0] pss_slot_s2;
  reg        [         2:0] pss_slot_s3;
  reg                       pss_valid_s3;

  // Half order: antenna 0 first re, im, second re, im, then antenna 1
  reg        [HALVES_W-1:0] halves0;
  reg        [HALVES_W-1:0] halves1;
  integer                   pick;
  always @(*) begin
    halves0 = {HALVES_W{1'b0}};
    halves1 = {HALVES_W{1'b0}};
    for (pick = 0; pick < PAIRS; pick = pick + 1) begin
      halves0 = halves0 | (pss_hold0[pick*HALVES_W+:HALVES_W] & {HALVES_W{pss_pick[pick]}});
      halves1 = halves1 | (pss_hold1[pick*HALVES_W+:HALVES_W] & {HALVES_W{pss_pick[pick]}});
    end
  end
  wire signed [C_W-1:0] half_in[0:7];

  assign half_in[0] = halves0[C_W-1:0];
  assign half_in[1] = halves0[2*C_W-1:C_W];
  assign half_in[2] = halves0[3*C_W-1:2*C_W];
  assign half_in[3] = halves0[4*C_W-1:3*C_W];
  assign half_in[4] = halves1[C_W-1:0];
  assign half_in[5] = halves1[2*C_W-1:C_W];
  assign half_in[6] = halves1[3*C_W-1:2*C_W];
  assign half_in[7] = halves1[4*C_W-1:3*C_W];

  // Walk gate, open from the pick to the last product
  wire pss_walk_load = pss_walk || pss_valid_s != 2'd0;
  wire pss_walk_clk;

  snp_clk_gate u_gate_walk (
      .clk    (clk),
      .en     (pss_walk_load),
      .test_en(test_en),
      .gclk   (pss_walk_clk)
  );

  integer part;
  always @(posedge pss_walk_clk) begin
    if (pss_walk) begin
      for (part = 0; part < 8; part = part + 1) begin
        pss_half_s1[part] <= half_in[part];
      end
      pss_sum_s1[0] <= {half_in[0][C_W-1], half_in[0]} + {half_in[2][C_W-1], half_in[2]};
      pss_sum_s1[1] <= {half_in[1][C_W-1], half_in[1]} + {half_in[3][C_W-1], half_in[3]};
      pss_sum_s1[2] <= {half_in[4][C_W-1], half_in[4]} + {half_in[6][C_W-1], half_in[6]};
      pss_sum_s1[3] <= {half_in[5][C_W-1], half_in[5]} + {half_in[7][C_W-1], half_in[7]};
    end
  end

  always @(posedge clk) begin
    pss_root_s1 <= pss_root;
    pss_root_s2 <= pss_root_s1;
    pss_root_s3 <= pss_root_s2;
    pss_slot_s1 <= pss_slot;
    pss_slot_s2 <= pss_slot_s1;
    pss_slot_s3 <= pss_slot_s2;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_valid_s  <= 2'd0;
      pss_valid_s3 <= 1'b0;
      pss_last_s   <= 3'd0;
    end else if (pss_clear) begin
      pss_valid_s  <= 2'd0;
      pss_valid_s3 <= 1'b0;
      pss_last_s   <= 3'd0;
    end else begin
      pss_valid_s  <= {pss_valid_s[1], pss_walk};
      pss_valid_s3 <= pss_valid_s[2];
      pss_last_s   <= {pss_last_s[1:0], pss_walk && pss_pair == PAIR_LAST};
    end
  end

  // Square the sums and cross the halves, two stages
  wire signed [SQUARE_W-1:0] square_s3[0:3];
  wire signed [ CROSS_W-1:0] cross_s3 [0:7];

  genvar index;
  generate
    for (index = 0; index < 4; index = index + 1) begin : g_square
      snp_mul #(
          .A_WIDTH(SUM_W),
          .B_WIDTH(SUM_W)
      ) u_square (
          .clk(pss_walk_clk),
          .a  (pss_sum_s1[index]),
          .b  (pss_sum_s1[index]),
          .p  (square_s3[index])
      );
    end

    // Second half times the conjugate of the first, per antenna:
    // re = s_re f_re + s_im f_im, im = s_im f_re - s_re f_im
    for (index = 0; index < 2; index = index + 1) begin : g_cross
      snp_mul #(
          .A_WIDTH(C_W),
          .B_WIDTH(C_W)
      ) u_re_re (
          .clk(pss_walk_clk),
          .a  (pss_half_s1[4*index+2]),
          .b  (pss_half_s1[4*index]),
          .p  (cross_s3[4*index])
      );

      snp_mul #(
          .A_WIDTH(C_W),
          .B_WIDTH(C_W)
      ) u_im_im (
          .clk(pss_walk_clk),
          .a  (pss_half_s1[4*index+3]),
          .b  (pss_half_s1[4*index+1]),
          .p  (cross_s3[4*index+1])
      );

      snp_mul #(
          .A_WIDTH(C_W),
          .B_WIDTH(C_W)
      ) u_im_re (
          .clk(pss_walk_clk),
          .a  (pss_half_s1[4*index+3]),
          .b  (pss_half_s1[4*index]),
          .p  (cross_s3[4*index+2])
      );

      snp_mul #(
          .A_WIDTH(C_W),
          .B_WIDTH(C_W)
      ) u_re_im (
          .clk(pss_walk_clk),
          .a  (pss_half_s1[4*index+2]),
          .b  (pss_half_s1[4*index+1]),
          .p  (cross_s3[4*index+3])
      );
    end
  endgenerate

  // Add the four squares and the two antennas' products
  wire [POWER_W-1:0] power_sum = square_s3[0][POWER_W-1:0] + square_s3[1][POWER_W-1:0] +
      square_s3[2][POWER_W-1:0] + square_s3[3][POWER_W-1:0];
  wire signed [PART_W-1:0] cross_wide[0:7];

  generate
    for (index = 0; index < 8; index = index + 1) begin : g_wide
      assign cross_wide[index] = cross_s3[index][PART_W-1:0];
    end
  endgenerate

  wire signed [PART_W-1:0] prod_re = cross_wide[0] + cross_wide[1] + cross_wide[4] + cross_wide[5];
  wire signed [PART_W-1:0] prod_im = cross_wide[2] - cross_wide[3] + cross_wide[6] - cross_wide[7];

  // Register the sums before the half-spacing power
  reg pss_valid_s4;
  reg pss_last_s4;
  reg [1:0] pss_root_s4;
  reg [2:0] pss_hyp_s4;
  reg [POWER_W-1:0] pss_power_s4;
  reg signed [PART_W-1:0] pss_prod_re_s4;
  reg signed [PART_W-1:0] pss_prod_im_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_valid_s4   <= 1'b0;
      pss_last_s4    <= 1'b0;
      pss_root_s4    <= 2'd0;
      pss_hyp_s4     <= 3'd0;
      pss_power_s4   <= {POWER_W{1'b0}};
      pss_prod_re_s4 <= {PART_W{1'b0}};
      pss_prod_im_s4 <= {PART_W{1'b0}};
    end else begin
      pss_valid_s4 <= pss_valid_s3 && !pss_clear;
      pss_last_s4  <= pss_valid_s3 && pss_last_s[2] && !pss_clear;
      if (pss_valid_s3) begin
        pss_root_s4    <= pss_root_s3;
        pss_hyp_s4     <= slot_hyp(pss_slot_s3);
        pss_power_s4   <= power_sum;
        pss_prod_re_s4 <= prod_re;
        pss_prod_im_s4 <= prod_im;
      end
    end
  end

  // Power half a spacing off, the second half turned a quarter turn: P - 2 Dre + 2 |Dim|
  wire [PART_W-1:0] prod_im_mag = pss_prod_im_s4[PART_W-1] ? -pss_prod_im_s4 : pss_prod_im_s4;
  wire signed [HALF_W-1:0] half_power = $signed(
      {{(HALF_W - POWER_W) {1'b0}}, pss_power_s4}
  ) - $signed(
      {{(HALF_W - PART_W - 1) {pss_prod_re_s4[PART_W-1]}}, pss_prod_re_s4, 1'b0}
  ) + $signed(
      {{(HALF_W - PART_W - 1) {1'b0}}, prod_im_mag, 1'b0}
  );
  wire half_wins = half_power > $signed({{(HALF_W - POWER_W) {1'b0}}, pss_power_s4});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_power_valid <= 1'b0;
      pss_power_last  <= 1'b0;
      pss_power_root  <= 2'd0;
      pss_power_hyp   <= 3'd0;
      pss_power_value <= {POWER_W{1'b0}};
      pss_power_plain <= {POWER_W{1'b0}};
      pss_power_prod  <= {(2 * PART_W) {1'b0}};
    end else begin
      pss_power_valid <= pss_valid_s4 && !pss_clear;
      pss_power_last  <= pss_last_s4 && !pss_clear;
      if (pss_valid_s4) begin
        pss_power_root  <= pss_root_s4;
        pss_power_hyp   <= pss_hyp_s4;
        pss_power_value <= half_wins ? half_power[POWER_W-1:0] : pss_power_s4;
        pss_power_plain <= pss_power_s4;
        pss_power_prod  <= {pss_prod_im_s4, pss_prod_re_s4};
      end
    end
  end

  assign pss_power_busy = pss_walk;
  assign pss_power_idle = !pss_walk && pss_valid_s == 2'd0 && !pss_valid_s3 && !pss_valid_s4 &&
      !pss_power_valid;

endmodule

// Vectoring CORDIC

module snp_trk_cordic (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        start,
    input  wire [43:0] x,
    input  wire [43:0] y,
    output wire        busy,
    output reg         done,
    output reg  [19:0] angle
);

  `include "snp_trk_defs.vh"

  localparam integer IN_W = SNP_TRK_CP_SUM_W;
  localparam integer NORM_MSB = 22;
  localparam integer NORM_W = 24;
  localparam integer WORK_W = 26;
  localparam integer STEP_W = 5;
  localparam integer POS_W = 6;
  localparam [31:0] LAST_STEP_WORD = SNP_TRK_CORDIC_STEPS - 1;
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_WORD[STEP_W-1:0];
  localparam [SNP_TRK_ANGLE_W-1:0] HALF_TURN = 20'h80000;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_FIND = 2'd1;
  localparam [1:0] ST_SCALE = 2'd2;
  localparam [1:0] ST_STEP = 2'd3;

  reg         [                1:0] cordic_state;
  reg         [         STEP_W-1:0] cordic_step;
  reg signed  [           IN_W-1:0] cordic_in_x;
  reg signed  [           IN_W-1:0] cordic_in_y;
  reg         [          POS_W-1:0] cordic_lead;
  reg                               cordic_zero;
  reg signed  [         WORK_W-1:0] cordic_x;
  reg signed  [         WORK_W-1:0] cordic_y;
  reg         [SNP_TRK_ANGLE_W-1:0] cordic_z;
  wire        [           IN_W-1:0] cordic_mag_x;
  wire        [           IN_W-1:0] cordic_mag_y;
  wire        [           IN_W-1:0] cordic_mag;
  reg         [          POS_W-1:0] cordic_lead_find;
  reg signed  [           IN_W-1:0] cordic_scaled_x;
  reg signed  [           IN_W-1:0] cordic_scaled_y;
  wire signed [         NORM_W-1:0] cordic_norm_x;
  wire signed [         NORM_W-1:0] cordic_norm_y;
  wire signed [         WORK_W-1:0] cordic_shift_x;
  wire signed [         WORK_W-1:0] cordic_shift_y;
  reg         [SNP_TRK_ANGLE_W-1:0] cordic_atan;
  integer                           bit_index;

  // Magnitudes, with -2^43 read as 2^43
  assign cordic_mag_x = cordic_in_x[IN_W-1] ? (~cordic_in_x + 1'b1) : cordic_in_x;
  assign cordic_mag_y = cordic_in_y[IN_W-1] ? (~cordic_in_y + 1'b1) : cordic_in_y;
  assign cordic_mag   = (cordic_mag_x > cordic_mag_y) ? cordic_mag_x : cordic_mag_y;

  // Find the leading one of the larger magnitude
  always @(*) begin
    cordic_lead_find = {POS_W{1'b0}};
    for (bit_index = 0; bit_index < IN_W; bit_index = bit_index + 1) begin
      if (cordic_mag[bit_index]) cordic_lead_find = bit_index[POS_W-1:0];
    end
  end

  // Bring the leading one to bit 22
  always @(*) begin
    if (cordic_lead >= NORM_MSB[POS_W-1:0]) begin
      cordic_scaled_x = cordic_in_x >>> (cordic_lead - NORM_MSB[POS_W-1:0]);
      cordic_scaled_y = cordic_in_y >>> (cordic_lead - NORM_MSB[POS_W-1:0]);
    end else begin
      cordic_scaled_x = cordic_in_x <<< (NORM_MSB[POS_W-1:0] - cordic_lead);
      cordic_scaled_y = cordic_in_y <<< (NORM_MSB[POS_W-1:0] - cordic_lead);
    end
  end

  assign cordic_norm_x  = cordic_scaled_x[NORM_W-1:0];
  assign cordic_norm_y  = cordic_scaled_y[NORM_W-1:0];

  // Micro-rotation terms
  assign cordic_shift_x = cordic_x >>> cordic_step;
  assign cordic_shift_y = cordic_y >>> cordic_step;

  // Arctangent of 2^-i in 2^-20 turn
  always @(*) begin
    case (cordic_step)
      5'd0: cordic_atan = 20'd131072;
      5'd1: cordic_atan = 20'd77376;
      5'd2: cordic_atan = 20'd40884;
      5'd3: cordic_atan = 20'd20753;
      5'd4: cordic_atan = 20'd10417;
      5'd5: cordic_atan = 20'd5213;
      5'd6: cordic_atan = 20'd2607;
      5'd7: cordic_atan = 20'd1304;
      5'd8: cordic_atan = 20'd652;
      5'd9: cordic_atan = 20'd326;
      5'd10: cordic_atan = 20'd163;
      5'd11: cordic_atan = 20'd81;
      5'd12: cordic_atan = 20'd41;
      5'd13: cordic_atan = 20'd20;
      5'd14: cordic_atan = 20'd10;
      5'd15: cordic_atan = 20'd5;
      5'd16: cordic_atan = 20'd3;
      5'd17: cordic_atan = 20'd1;
      default: cordic_atan = 20'd0;
    endcase
  end

  // Sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_state <= ST_IDLE;
      cordic_step <= {STEP_W{1'b0}};
      done <= 1'b0;
    end else if (srst) begin
      cordic_state <= ST_IDLE;
      cordic_step <= {STEP_W{1'b0}};
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      case (cordic_state)
        ST_IDLE: begin
          if (start) cordic_state <= ST_FIND;
        end
        ST_FIND: begin
          cordic_state <= ST_SCALE;
        end
        ST_SCALE: begin
          cordic_step <= {STEP_W{1'b0}};
          if (cordic_zero) begin
            cordic_state <= ST_IDLE;
            done <= 1'b1;
          end else begin
            cordic_state <= ST_STEP;
          end
        end
        default: begin
          cordic_step <= cordic_step + 1'b1;
          if (cordic_step == LAST_STEP) begin
            cordic_state <= ST_IDLE;
            done <= 1'b1;
          end
        end
      endcase
    end
  end

  // Datapath
  always @(posedge clk) begin
    if (cordic_state == ST_IDLE && start) begin
      cordic_in_x <= x;
      cordic_in_y <= y;
    end

    if (cordic_state == ST_FIND) begin
      cordic_lead <= cordic_lead_find;
      cordic_zero <= (cordic_mag == {IN_W{1'b0}});
    end

    // Fold the left half plane onto the right with a half turn
    if (cordic_state == ST_SCALE) begin
      if (cordic_norm_x < 0) begin
        cordic_x <= -{{(WORK_W - NORM_W) {cordic_norm_x[NORM_W-1]}}, cordic_norm_x};
        cordic_y <= -{{(WORK_W - NORM_W) {cordic_norm_y[NORM_W-1]}}, cordic_norm_y};
        cordic_z <= HALF_TURN;
      end else begin
        cordic_x <= {{(WORK_W - NORM_W) {cordic_norm_x[NORM_W-1]}}, cordic_norm_x};
        cordic_y <= {{(WORK_W - NORM_W) {cordic_norm_y[NORM_W-1]}}, cordic_norm_y};
        cordic_z <= {SNP_TRK_ANGLE_W{1'b0}};
      end
    end

    if (cordic_state == ST_STEP) begin
      if (!cordic_y[WORK_W-1]) begin
        cordic_x <= cordic_x + cordic_shift_y;
        cordic_y <= cordic_y - cordic_shift_x;
        cordic_z <= cordic_z + cordic_atan;
      end else begin
        cordic_x <= cordic_x - cordic_shift_y;
        cordic_y <= cordic_y + cordic_shift_x;
        cordic_z <= cordic_z - cordic_atan;
      end
    end
  end

  // Result, zero for a zero input
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle <= {SNP_TRK_ANGLE_W{1'b0}};
    end else if (cordic_state == ST_SCALE && cordic_zero) begin
      angle <= {SNP_TRK_ANGLE_W{1'b0}};
    end else if (cordic_state == ST_STEP && cordic_step == LAST_STEP) begin
      angle <= (!cordic_y[WORK_W-1]) ? cordic_z + cordic_atan : cordic_z - cordic_atan;
    end
  end

  assign busy = (cordic_state != ST_IDLE);

endmodule

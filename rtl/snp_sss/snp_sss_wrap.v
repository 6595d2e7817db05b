// Fine CFO wrap from the PBCH DMRS phase

module snp_sss_wrap (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               test_en,
    input  wire               seq_srst,
    input  wire               sss_item_start,
    input  wire               sss_meas_done,
    input  wire signed [15:0] sss_meas_fine,
    input  wire signed [17:0] sss_meas_total,
    input  wire               sss_pair_done,
    input  wire        [41:0] sss_pair_re,
    input  wire        [41:0] sss_pair_im,
    output reg                sss_wrap_done,
    output reg signed  [15:0] sss_wrap_cfo,
    output wire               sss_wrap_busy
);

  localparam integer XY_W = 45;
  localparam signed [17:0] WRAP_HALF = 18'sd957;
  localparam signed [17:0] WRAP = 18'sd1914;
  localparam signed [12:0] COARSE_SCALE = 13'sd3827;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ROTATE = 3'd1;
  localparam [2:0] ST_SCALE = 3'd2;
  localparam [2:0] ST_DECIDE = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  // Arctangent steps in 2^-16 turns
  function [15:0] atan_step;
    input [3:0] step;
    begin
      case (step)
        4'd0: atan_step = 16'd8192;
        4'd1: atan_step = 16'd4836;
        4'd2: atan_step = 16'd2555;
        4'd3: atan_step = 16'd1297;
        4'd4: atan_step = 16'd651;
        4'd5: atan_step = 16'd326;
        4'd6: atan_step = 16'd163;
        4'd7: atan_step = 16'd81;
        4'd8: atan_step = 16'd41;
        4'd9: atan_step = 16'd20;
        4'd10: atan_step = 16'd10;
        4'd11: atan_step = 16'd5;
        4'd12: atan_step = 16'd3;
        default: atan_step = 16'd1;
      endcase
    end
  endfunction

  reg [2:0] sss_wrap_state;
  reg sss_pair_seen;
  reg sss_meas_seen;
  reg [3:0] sss_step;
  reg [1:0] sss_wait;
  reg signed [XY_W-1:0] sss_x;
  reg signed [XY_W-1:0] sss_y;
  reg [15:0] sss_z;
  reg signed [15:0] sss_fine_q;
  reg signed [17:0] sss_total_q;
  wire wrap_start = sss_wrap_state == ST_IDLE && sss_pair_seen && sss_meas_seen;

  wire signed [XY_W-1:0] pair_re = {{(XY_W - 42) {sss_pair_re[41]}}, sss_pair_re};
  wire signed [XY_W-1:0] pair_im = {{(XY_W - 42) {sss_pair_im[41]}}, sss_pair_im};
  wire signed [XY_W-1:0] x_shift = sss_x >>> sss_step;
  wire signed [XY_W-1:0] y_shift = sss_y >>> sss_step;

  // Coarse CFO of the phase, 548 samples between the symbols. The final angle is held in
  // its own register, so the multiplier inputs stay still while the CORDIC turns.
  wire signed [28:0] coarse_product;
  reg [15:0] sss_scale_angle;
  wire sss_scale_load = sss_wrap_state == ST_SCALE && sss_wait != 2'd0;
  wire sss_scale_clk;

  snp_clk_gate u_gate_scale (
      .clk    (clk),
      .en     (sss_scale_load),
      .test_en(test_en),
      .gclk   (sss_scale_clk)
  );

  snp_mul #(
      .A_WIDTH(16),
      .B_WIDTH(13)
  ) u_scale (
      .clk(sss_scale_clk),
      .a  (sss_scale_angle),
      .b  (COARSE_SCALE),
      .p  (coarse_product)
  );

  wire signed [28:0] coarse_round = coarse_product + 29'sd32768;
  wire signed [17:0] coarse = {{5{coarse_round[28]}}, coarse_round[28:16]};
  wire signed [17:0] gap = coarse - {{2{sss_fine_q[15]}}, sss_fine_q};
  wire signed [17:0] step_total = gap > WRAP_HALF ? sss_total_q + WRAP :
      gap < -WRAP_HALF ? sss_total_q - WRAP : sss_total_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_wrap_state <= ST_IDLE;
      sss_pair_seen  <= 1'b0;
      sss_meas_seen  <= 1'b0;
      sss_step       <= 4'd0;
      sss_wait       <= 2'd0;
      sss_wrap_done  <= 1'b0;
    end else if (seq_srst || sss_item_start) begin
      sss_wrap_state <= ST_IDLE;
      sss_pair_seen  <= 1'b0;
      sss_meas_seen  <= 1'b0;
      sss_wrap_done  <= 1'b0;
    end else begin
      sss_wrap_done <= 1'b0;
      if (sss_pair_done) begin
        sss_pair_seen <= 1'b1;
      end
      if (sss_meas_done) begin
        sss_meas_seen <= 1'b1;
      end
      case (sss_wrap_state)
        ST_IDLE: begin
          if (wrap_start) begin
            sss_pair_seen  <= 1'b0;
            sss_meas_seen  <= 1'b0;
            sss_step       <= 4'd0;
            sss_wrap_state <= ST_ROTATE;
          end
        end
        ST_ROTATE: begin
          sss_step <= sss_step + 4'd1;
          if (sss_step == 4'd13) begin
            sss_wait       <= 2'd0;
            sss_wrap_state <= ST_SCALE;
          end
        end
        ST_SCALE: begin
          sss_wait <= sss_wait + 2'd1;
          if (sss_wait == 2'd2) begin
            sss_wrap_state <= ST_DECIDE;
          end
        end
        ST_DECIDE: begin
          sss_wrap_state <= ST_DONE;
        end
        default: begin
          sss_wrap_done  <= 1'b1;
          sss_wrap_state <= ST_IDLE;
        end
      endcase
    end
  end

  // Vectoring CORDIC, one step a cycle, with a half turn first for x below zero

  always @(posedge clk) begin
    if (wrap_start) begin
      sss_x       <= sss_pair_re[41] ? -pair_re : pair_re;
      sss_y       <= sss_pair_re[41] ? -pair_im : pair_im;
      sss_z       <= sss_pair_re[41] ? 16'h8000 : 16'h0000;
      sss_fine_q  <= sss_meas_fine;
      sss_total_q <= sss_meas_total;
    end else if (sss_wrap_state == ST_ROTATE) begin
      if (!sss_y[XY_W-1]) begin
        sss_x <= sss_x + y_shift;
        sss_y <= sss_y - x_shift;
        sss_z <= sss_z + atan_step(sss_step);
      end else begin
        sss_x <= sss_x - y_shift;
        sss_y <= sss_y + x_shift;
        sss_z <= sss_z - atan_step(sss_step);
      end
    end
    if (sss_wrap_state == ST_SCALE && sss_wait == 2'd0) begin
      sss_scale_angle <= sss_z;
    end
    if (sss_wrap_state == ST_DECIDE) begin
      sss_wrap_cfo <= step_total > 18'sd32767 ? 16'sh7fff :
          step_total < -18'sd32768 ? 16'sh8000 : step_total[15:0];
    end
  end

  assign sss_wrap_busy = sss_wrap_state != ST_IDLE || sss_pair_seen;

endmodule

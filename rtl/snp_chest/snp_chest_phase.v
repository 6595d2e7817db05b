// Rotation phase table

module snp_chest_phase (
    input  wire              clk,
    input  wire       [ 8:0] phase,
    output reg signed [15:0] cos_s1,
    output reg signed [15:0] sin_s1
);

  localparam integer QUARTER = 128;

  wire [ 1:0] quadrant = phase[8:7];
  wire [ 7:0] near_index = {1'b0, phase[6:0]};
  wire [ 7:0] far_index = QUARTER[7:0] - near_index;
  wire [14:0] near_value;
  wire [14:0] far_value;

  snp_chest_cos u_near (
      .index(near_index),
      .value(near_value)
  );

  snp_chest_cos u_far (
      .index(far_index),
      .value(far_value)
  );

  wire signed [15:0] near_signed = {1'b0, near_value};
  wire signed [15:0] far_signed = {1'b0, far_value};

  // Fold the quarter wave into the quadrant
  always @(posedge clk) begin
    case (quadrant)
      2'd0: begin
        cos_s1 <= near_signed;
        sin_s1 <= far_signed;
      end
      2'd1: begin
        cos_s1 <= -far_signed;
        sin_s1 <= near_signed;
      end
      2'd2: begin
        cos_s1 <= -near_signed;
        sin_s1 <= -far_signed;
      end
      default: begin
        cos_s1 <= far_signed;
        sin_s1 <= -near_signed;
      end
    endcase
  end

endmodule

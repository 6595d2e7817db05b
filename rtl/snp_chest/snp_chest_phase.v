// Rotation phase table

module snp_chest_phase #(
    parameter COPIES = 1
) (
    input  wire                 clk,
    input  wire [          8:0] phase,
    output reg  [16*COPIES-1:0] cos_s1,
    output reg  [16*COPIES-1:0] sin_s1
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
  reg signed  [15:0] cos_value;
  reg signed  [15:0] sin_value;
  always @(*) begin
    case (quadrant)
      2'd0: begin
        cos_value = near_signed;
        sin_value = far_signed;
      end
      2'd1: begin
        cos_value = -far_signed;
        sin_value = near_signed;
      end
      2'd2: begin
        cos_value = -near_signed;
        sin_value = -far_signed;
      end
      default: begin
        cos_value = far_signed;
        sin_value = -near_signed;
      end
    endcase
  end

  // Keep one register copy for each multiplier that the value feeds
  (* keep *)
  always @(posedge clk) begin
    cos_s1 <= {COPIES{cos_value}};
    sin_s1 <= {COPIES{sin_value}};
  end

endmodule

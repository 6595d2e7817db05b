// PSS CFO from the segment-to-segment product

module snp_pss_cordic (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        pss_cordic_start,
    input  wire [31:0] pss_cordic_re,
    input  wire [31:0] pss_cordic_im,
    input  wire [ 1:0] pss_cordic_root,
    input  wire [ 2:0] pss_cordic_hyp,
    output reg         pss_cordic_done,
    output reg  [15:0] pss_cordic_cfo
);

  localparam integer XY_W = 20;
  localparam integer ANGLE_W = 18;
  localparam [5:0] KEEP_W = 6'd16;
  localparam [3:0] STEP_LAST = 4'd13;
  localparam signed [ANGLE_W-1:0] HALF_TURN = 18'sd32768;
  localparam signed [ANGLE_W+1:0] FRACTION_MAX = 20'sd3072;

  // Take the inputs, then find the magnitude's length, then normalize
  reg [31:0] pss_in_re;
  reg [31:0] pss_in_im;
  reg [5:0] pss_drop;
  reg pss_load1;
  reg pss_load2;
  wire [31:0] magnitude_re = pss_in_re[31] ? -pss_in_re : pss_in_re;
  wire [31:0] magnitude_im = pss_in_im[31] ? -pss_in_im : pss_in_im;
  wire [31:0] magnitude = magnitude_re > magnitude_im ? magnitude_re : magnitude_im;

  reg [5:0] length;
  integer bit_index;
  always @(*) begin
    length = 6'd0;
    for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
      if (magnitude[bit_index]) begin
        length = bit_index[5:0] + 6'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (pss_cordic_start) begin
      pss_in_re <= pss_cordic_re;
      pss_in_im <= pss_cordic_im;
    end
    if (pss_load1) begin
      pss_drop <= length > KEEP_W ? length - KEEP_W : 6'd0;
    end
  end

  wire signed [31:0] scaled_re = $signed(pss_in_re) >>> pss_drop;
  wire signed [31:0] scaled_im = $signed(pss_in_im) >>> pss_drop;
  reg signed [XY_W-1:0] start_re;
  reg signed [XY_W-1:0] start_im;
  reg pss_load3;

  always @(posedge clk) begin
    if (pss_load2) begin
      start_re <= scaled_re[XY_W-1:0];
      start_im <= scaled_im[XY_W-1:0];
    end
  end

  // Vectoring steps
  wire signed [15:0] step_angle;
  wire signed [15:0] root_offset;
  reg pss_busy;
  reg pss_finish;
  reg [3:0] pss_step;
  reg signed [XY_W-1:0] pss_x;
  reg signed [XY_W-1:0] pss_y;
  reg signed [ANGLE_W-1:0] pss_phi;
  reg [1:0] pss_root;
  reg signed [2:0] pss_hyp;

  snp_pss_atan u_atan (
      .step  (pss_step),
      .root  (pss_root),
      .angle (step_angle),
      .offset(root_offset)
  );

  wire signed [XY_W-1:0] shifted_x = pss_x >>> pss_step;
  wire signed [XY_W-1:0] shifted_y = pss_y >>> pss_step;
  wire signed [ANGLE_W-1:0] angle_wide = {{(ANGLE_W - 16) {step_angle[15]}}, step_angle};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_busy   <= 1'b0;
      pss_finish <= 1'b0;
      pss_load1  <= 1'b0;
      pss_load2  <= 1'b0;
      pss_load3  <= 1'b0;
      pss_step   <= 4'd0;
      pss_root   <= 2'd0;
      pss_hyp    <= 3'sd0;
    end else begin
      pss_finish <= pss_busy && pss_step == STEP_LAST;
      pss_load1  <= pss_cordic_start;
      pss_load2  <= pss_load1;
      pss_load3  <= pss_load2;
      if (pss_cordic_start) begin
        pss_root <= pss_cordic_root;
        pss_hyp  <= pss_cordic_hyp;
      end
      if (pss_load3) begin
        pss_busy <= 1'b1;
        pss_step <= 4'd0;
      end else if (pss_busy) begin
        pss_busy <= pss_step != STEP_LAST;
        pss_step <= pss_step + 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (pss_load3) begin
      if (start_re < 0) begin
        pss_x   <= -start_re;
        pss_y   <= -start_im;
        pss_phi <= start_im < 0 ? -HALF_TURN : HALF_TURN;
      end else begin
        pss_x   <= start_re;
        pss_y   <= start_im;
        pss_phi <= {ANGLE_W{1'b0}};
      end
    end else if (pss_busy) begin
      if (pss_y >= 0) begin
        pss_x   <= pss_x + shifted_y;
        pss_y   <= pss_y - shifted_x;
        pss_phi <= pss_phi + angle_wide;
      end else begin
        pss_x   <= pss_x - shifted_y;
        pss_y   <= pss_y + shifted_x;
        pss_phi <= pss_phi - angle_wide;
      end
    end
  end

  // Scale to 2^-12 subcarriers, remove the root offset and clamp the fraction
  wire signed [ANGLE_W+1:0] hyp_angle = {{(ANGLE_W - 13) {pss_hyp[2]}}, pss_hyp, 12'd0};
  wire signed [ANGLE_W-1:0] phi_round = (pss_phi + 18'sd4) >>> 3;
  wire signed [ANGLE_W+1:0] fraction = {{2{phi_round[ANGLE_W-1]}}, phi_round} - {{(ANGLE_W - 14) {root_offset[15]}}, root_offset};
  wire signed [ANGLE_W+1:0] fraction_clamped = fraction > FRACTION_MAX ? FRACTION_MAX : fraction < -FRACTION_MAX ? -FRACTION_MAX : fraction;
  wire signed [ANGLE_W+1:0] cfo_wide = hyp_angle + fraction_clamped;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_cordic_done <= 1'b0;
      pss_cordic_cfo  <= 16'd0;
    end else begin
      pss_cordic_done <= pss_finish;
      if (pss_finish) begin
        pss_cordic_cfo <= cfo_wide[15:0];
      end
    end
  end

endmodule

// RE walker for one channel

module snp_rs_scan (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        rs_scan_clr,
    input  wire        rs_scan_start,
    input  wire        rs_scan_go,
    input  wire [11:0] rs_scan_mask_in,
    input  wire [11:0] rs_scan_kprime_in,
    input  wire [ 4:0] rs_scan_rb_first_in,
    input  wire [ 4:0] rs_scan_rb_span_in,
    input  wire [ 3:0] rs_scan_offset_in,
    input  wire        rs_scan_gap_in,
    input  wire        rs_scan_none_in,
    input  wire        rs_scan_ready,
    output reg         rs_scan_valid,
    output reg  [ 8:0] rs_scan_sc,
    output reg         rs_scan_kprime,
    output reg         rs_scan_last,
    output reg         rs_scan_empty,
    output wire        rs_scan_advance,
    output reg         rs_scan_busy
);

  localparam integer POSITIONS = 12;
  localparam [4:0] RB_STEP = 5'd1;
  localparam [4:0] RB_GAP_STEP = 5'd13;
  localparam [4:0] RB_GAP_FROM = 5'd3;
  localparam [8:0] SC_STEP = 9'd12;
  localparam [8:0] SC_GAP_STEP = 9'd156;

  // First and last RE of an RB
  reg [3:0] rs_scan_first_in;
  reg [3:0] rs_scan_last_in;
  integer index;

  always @(*) begin
    rs_scan_first_in = 4'd0;
    rs_scan_last_in  = 4'd0;
    for (index = POSITIONS - 1; index >= 0; index = index - 1) begin
      if (rs_scan_mask_in[index]) begin
        rs_scan_first_in = index[3:0];
      end
    end
    for (index = 0; index < POSITIONS; index = index + 1) begin
      if (rs_scan_mask_in[index]) begin
        rs_scan_last_in = index[3:0];
      end
    end
  end

  // Capture the pattern
  reg  [11:0] rs_scan_mask;
  reg  [11:0] rs_scan_kprime_mask;
  reg  [ 4:0] rs_scan_span;
  reg         rs_scan_gap;
  reg         rs_scan_none;
  reg  [ 3:0] rs_scan_first;
  reg  [ 3:0] rs_scan_last_pos;
  reg  [ 8:0] rs_scan_base_first;
  wire [ 8:0] rs_scan_base_in;

  // First subcarrier, 12 RB plus the SSB offset
  assign rs_scan_base_in = {1'b0, rs_scan_rb_first_in, 3'd0} + {2'd0, rs_scan_rb_first_in, 2'd0} +
      {5'd0, rs_scan_offset_in};

  // Load the pattern at the start and its next-RE table in the cycle after,
  // each through its own gate
  reg  rs_scan_table_load;
  wire rs_scan_pattern_clk;
  wire rs_scan_table_clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_scan_table_load <= 1'b0;
    end else begin
      rs_scan_table_load <= rs_scan_start;
    end
  end

  snp_clk_gate u_gate_pattern (
      .clk    (clk),
      .en     (rs_scan_start),
      .test_en(test_en),
      .gclk   (rs_scan_pattern_clk)
  );

  snp_clk_gate u_gate_table (
      .clk    (clk),
      .en     (rs_scan_table_load),
      .test_en(test_en),
      .gclk   (rs_scan_table_clk)
  );

  always @(posedge rs_scan_pattern_clk) begin
    rs_scan_mask        <= rs_scan_mask_in;
    rs_scan_kprime_mask <= rs_scan_kprime_in;
    rs_scan_span        <= rs_scan_rb_span_in;
    rs_scan_gap         <= rs_scan_gap_in;
    rs_scan_none        <= rs_scan_none_in || rs_scan_mask_in == 12'd0;
    rs_scan_first       <= rs_scan_first_in;
    rs_scan_last_pos    <= rs_scan_last_in;
    rs_scan_base_first  <= rs_scan_base_in;
  end

  // Next RE in the same RB, from each position
  reg     [POSITIONS-1:0] rs_scan_next_has;
  reg     [          3:0] rs_scan_next_pos [0:POSITIONS-1];
  integer                 from;
  integer                 above;

  always @(posedge rs_scan_table_clk) begin
    for (from = 0; from < POSITIONS; from = from + 1) begin
      rs_scan_next_has[from] <= 1'b0;
      rs_scan_next_pos[from] <= 4'd0;
      for (above = POSITIONS - 1; above > from; above = above - 1) begin
        if (rs_scan_mask[above]) begin
          rs_scan_next_has[from] <= 1'b1;
          rs_scan_next_pos[from] <= above[3:0];
        end
      end
    end
  end

  // Current RE
  reg [3:0] rs_scan_pos;
  reg [4:0] rs_scan_rb;
  reg [8:0] rs_scan_base;

  assign rs_scan_advance = rs_scan_valid && rs_scan_ready;

  // Step to the following RE
  wire       rs_scan_at_gap = rs_scan_gap && rs_scan_rb == RB_GAP_FROM;
  wire       rs_scan_same_rb = rs_scan_next_has[rs_scan_pos];
  reg  [3:0] rs_scan_pos_next;
  reg  [4:0] rs_scan_rb_next;
  reg  [8:0] rs_scan_base_next;

  always @(*) begin
    if (rs_scan_go) begin
      rs_scan_pos_next  = rs_scan_first;
      rs_scan_rb_next   = 5'd0;
      rs_scan_base_next = rs_scan_base_first;
    end else if (rs_scan_same_rb) begin
      rs_scan_pos_next  = rs_scan_next_pos[rs_scan_pos];
      rs_scan_rb_next   = rs_scan_rb;
      rs_scan_base_next = rs_scan_base;
    end else begin
      rs_scan_pos_next  = rs_scan_first;
      rs_scan_rb_next   = rs_scan_rb + (rs_scan_at_gap ? RB_GAP_STEP : RB_STEP);
      rs_scan_base_next = rs_scan_base + (rs_scan_at_gap ? SC_GAP_STEP : SC_STEP);
    end
  end

  // Present the RE
  wire rs_scan_load = (rs_scan_go && !rs_scan_none) || (rs_scan_advance && !rs_scan_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_scan_busy   <= 1'b0;
      rs_scan_valid  <= 1'b0;
      rs_scan_empty  <= 1'b0;
      rs_scan_pos    <= 4'd0;
      rs_scan_rb     <= 5'd0;
      rs_scan_base   <= 9'd0;
      rs_scan_sc     <= 9'd0;
      rs_scan_kprime <= 1'b0;
      rs_scan_last   <= 1'b0;
    end else if (rs_scan_clr) begin
      rs_scan_busy  <= 1'b0;
      rs_scan_valid <= 1'b0;
      rs_scan_empty <= 1'b0;
    end else begin
      rs_scan_empty <= rs_scan_go && rs_scan_none;
      if (rs_scan_start) begin
        rs_scan_busy  <= 1'b1;
        rs_scan_valid <= 1'b0;
      end else if (rs_scan_go && rs_scan_none) begin
        rs_scan_busy <= 1'b0;
      end else if (rs_scan_advance && rs_scan_last) begin
        rs_scan_busy  <= 1'b0;
        rs_scan_valid <= 1'b0;
      end else if (rs_scan_load) begin
        rs_scan_valid <= 1'b1;
      end
      if (rs_scan_load && !rs_scan_start) begin
        rs_scan_pos    <= rs_scan_pos_next;
        rs_scan_rb     <= rs_scan_rb_next;
        rs_scan_base   <= rs_scan_base_next;
        rs_scan_sc     <= rs_scan_base_next + {5'd0, rs_scan_pos_next};
        rs_scan_kprime <= rs_scan_kprime_mask[rs_scan_pos_next];
        rs_scan_last   <= rs_scan_rb_next == rs_scan_span && rs_scan_pos_next == rs_scan_last_pos;
      end
    end
  end

endmodule

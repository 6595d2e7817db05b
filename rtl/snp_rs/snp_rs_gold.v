// Gold-sequence generator with jump start

module snp_rs_gold (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire         rs_gold_clr,
    input  wire         rs_gold_start,
    input  wire [191:0] rs_gold_desc,
    input  wire [  3:0] rs_gold_sym,
    input  wire [  1:0] rs_gold_ssb_symbol,
    input  wire [  9:0] rs_gold_cell_id,
    input  wire [  8:0] rs_gold_crb_offset,
    input  wire         rs_gold_advance,
    output reg          rs_gold_ready,
    output wire         rs_gold_busy,
    output wire [  1:0] rs_gold_bits
);

  `include "snp_defs.vh"

  localparam integer WORD3 = 96;
  localparam integer WORD4 = 128;
  localparam integer WORD5 = 160;
  localparam integer STATE_W = 31;
  localparam [STATE_W-1:0] X1_INIT = 31'd1;
  localparam [12:0] GOLD_NC = 13'd1600;
  localparam [3:0] STEP_FIRST = 4'd1;
  localparam [3:0] STEP_LAST = 4'd12;
  localparam [11:0] PBCH_M_SYMBOL2 = 12'd60;
  localparam [11:0] PBCH_M_SYMBOL3 = 12'd84;

  // Descriptor fields
  wire [ 1:0] rs_gold_job = rs_gold_desc[SNP_D0_TYPE_LSB+:SNP_D0_TYPE_W];
  wire [ 3:0] rs_gold_slot = rs_gold_desc[WORD3+SNP_D3_SLOT_LSB+:SNP_D3_SLOT_W];
  wire [ 4:0] rs_gold_rb_start = rs_gold_desc[WORD3+SNP_D3_RB_START_LSB+:SNP_RB_W];
  wire        rs_gold_type2 = rs_gold_desc[WORD3+SNP_D3_DMRS_TYPE_BIT];
  wire [15:0] rs_gold_nid = rs_gold_desc[WORD4+SNP_D4_NID_LSB+:SNP_D4_NID_W];
  wire        rs_gold_nscid = rs_gold_desc[WORD4+SNP_D4_NSCID_BIT];
  wire [ 1:0] rs_gold_ssb_index = rs_gold_desc[WORD5+SNP_D5_SSB_INDEX_LSB+:2];
  wire        rs_gold_half_frame = rs_gold_desc[WORD5+SNP_D5_HALF_FRAME_BIT];

  // Capture the fields
  reg         rs_gold_valid_s1;
  reg         rs_gold_pbch_s1;
  reg         rs_gold_pdcch_s1;
  reg         rs_gold_type2_s1;
  reg  [ 7:0] rs_gold_slot14_s1;
  reg  [ 7:0] rs_gold_sym1_s1;
  reg  [ 1:0] rs_gold_ssb_symbol_s1;
  reg  [15:0] rs_gold_nid_s1;
  reg         rs_gold_nscid_s1;
  reg  [ 9:0] rs_gold_crb_s1;
  reg  [ 9:0] rs_gold_cell_s1;
  reg  [ 3:0] rs_gold_ibar1_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_gold_valid_s1 <= 1'b0;
    end else if (rs_gold_clr) begin
      rs_gold_valid_s1 <= 1'b0;
    end else begin
      rs_gold_valid_s1 <= rs_gold_start;
    end
  end

  wire rs_gold_desc_load = rs_gold_start && !rs_gold_clr;
  wire rs_gold_desc_clk;

  snp_clk_gate u_gate_desc (
      .clk    (clk),
      .en     (rs_gold_desc_load),
      .test_en(test_en),
      .gclk   (rs_gold_desc_clk)
  );

  always @(posedge rs_gold_desc_clk) begin
    if (!rs_gold_clr) begin
      if (rs_gold_start) begin
        rs_gold_pbch_s1       <= rs_gold_job == SNP_JOB_SSB;
        rs_gold_pdcch_s1      <= rs_gold_job == SNP_JOB_PDCCH;
        rs_gold_type2_s1      <= rs_gold_type2;
        rs_gold_slot14_s1     <= {rs_gold_slot, 4'd0} - {3'd0, rs_gold_slot, 1'b0};
        rs_gold_sym1_s1       <= {4'd0, rs_gold_sym} + 8'd1;
        rs_gold_ssb_symbol_s1 <= rs_gold_ssb_symbol;
        rs_gold_nid_s1        <= rs_gold_nid;
        rs_gold_nscid_s1      <= rs_gold_nscid;
        rs_gold_crb_s1        <= {1'b0, rs_gold_crb_offset} + {5'd0, rs_gold_rb_start};
        rs_gold_cell_s1       <= rs_gold_cell_id;
        rs_gold_ibar1_s1      <= {1'b0, rs_gold_half_frame, rs_gold_ssb_index} + 4'd1;
      end
    end
  end

  // Multiplier operands and first sequence index
  reg        rs_gold_valid_s2;
  reg        rs_gold_pbch_s2;
  reg [ 7:0] rs_gold_mul_a_s2;
  reg [13:0] rs_gold_mul_b_s2;
  reg [16:0] rs_gold_low_s2;
  reg [11:0] rs_gold_m_s2;
  reg [11:0] rs_gold_m_pbch;

  always @(*) begin
    case (rs_gold_ssb_symbol_s1)
      2'd2: rs_gold_m_pbch = PBCH_M_SYMBOL2;
      2'd3: rs_gold_m_pbch = PBCH_M_SYMBOL3;
      default: rs_gold_m_pbch = 12'd0;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_gold_valid_s2 <= 1'b0;
    end else if (rs_gold_clr || rs_gold_start) begin
      rs_gold_valid_s2 <= 1'b0;
    end else begin
      rs_gold_valid_s2 <= rs_gold_valid_s1;
    end
  end

  wire rs_gold_operand_load = rs_gold_valid_s1 && !rs_gold_clr && !rs_gold_start;
  wire rs_gold_operand_clk;

  snp_clk_gate u_gate_operand (
      .clk    (clk),
      .en     (rs_gold_operand_load),
      .test_en(test_en),
      .gclk   (rs_gold_operand_clk)
  );

  always @(posedge rs_gold_operand_clk) begin
    if (!rs_gold_clr && !rs_gold_start) begin
      if (rs_gold_valid_s1) begin
        rs_gold_pbch_s2 <= rs_gold_pbch_s1;
        if (rs_gold_pbch_s1) begin
          rs_gold_mul_a_s2 <= {4'd0, rs_gold_ibar1_s1};
          rs_gold_mul_b_s2 <= {6'd0, rs_gold_cell_s1[9:2]} + 14'd1;
          rs_gold_low_s2   <= {7'd0, rs_gold_ibar1_s1, 4'd0, rs_gold_cell_s1[1:0]};
          rs_gold_m_s2     <= rs_gold_m_pbch;
        end else begin
          rs_gold_mul_a_s2 <= rs_gold_slot14_s1 + rs_gold_sym1_s1;
          rs_gold_mul_b_s2 <= {rs_gold_nid_s1[12:0], 1'b1};
          rs_gold_low_s2   <= {rs_gold_nid_s1, rs_gold_nscid_s1 && !rs_gold_pdcch_s1};
          if (rs_gold_pdcch_s1) begin
            rs_gold_m_s2 <= {1'b0, rs_gold_crb_s1, 1'b0} + {2'd0, rs_gold_crb_s1};
          end else if (rs_gold_type2_s1) begin
            rs_gold_m_s2 <= {rs_gold_crb_s1, 2'd0};
          end else begin
            rs_gold_m_s2 <= {rs_gold_crb_s1, 2'd0} + {1'b0, rs_gold_crb_s1, 1'b0};
          end
        end
      end
    end
  end

  // Product of the symbol and identity terms
  wire signed [23:0] rs_gold_product;
  reg                rs_gold_valid_s3;
  wire               rs_gold_mul_load = rs_gold_valid_s2 || rs_gold_valid_s3;
  wire               rs_gold_mul_clk;

  snp_clk_gate u_gate_mul (
      .clk    (clk),
      .en     (rs_gold_mul_load),
      .test_en(test_en),
      .gclk   (rs_gold_mul_clk)
  );

  snp_mul #(
      .A_WIDTH(9),
      .B_WIDTH(15)
  ) u_mul (
      .clk(rs_gold_mul_clk),
      .a  ({1'b0, rs_gold_mul_a_s2}),
      .b  ({1'b0, rs_gold_mul_b_s2}),
      .p  (rs_gold_product)
  );

  // Jump length and multiplier latency
  reg        rs_gold_valid_s4;
  reg [12:0] rs_gold_offset_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_gold_valid_s3 <= 1'b0;
      rs_gold_valid_s4 <= 1'b0;
    end else if (rs_gold_clr || rs_gold_start) begin
      rs_gold_valid_s3 <= 1'b0;
      rs_gold_valid_s4 <= 1'b0;
    end else begin
      rs_gold_valid_s3 <= rs_gold_valid_s2;
      rs_gold_valid_s4 <= rs_gold_valid_s3;
    end
  end

  always @(posedge clk) begin
    if (rs_gold_valid_s2 && !rs_gold_clr && !rs_gold_start) begin
      rs_gold_offset_s3 <= GOLD_NC + {rs_gold_m_s2, 1'b0};
    end
  end

  // Assemble c_init
  wire [STATE_W-1:0] rs_gold_init = rs_gold_pbch_s2 ?
      {9'd0, rs_gold_product[10:0], 1'b0, rs_gold_low_s2[9:0]} :
      {rs_gold_product[13:0], rs_gold_low_s2};

  // Jump by the set bits of the offset, one power of two per cycle
  wire [960:0] rs_gold_jump_x1;
  wire [960:0] rs_gold_jump_x2;
  reg [3:0] rs_gold_step;
  reg rs_gold_jumping;
  reg [STATE_W-1:0] rs_gold_x1;
  reg [STATE_W-1:0] rs_gold_x2;
  wire [STATE_W-1:0] rs_gold_x1_jumped;
  wire [STATE_W-1:0] rs_gold_x2_jumped;

  snp_rs_gold_table u_table (
      .rs_jump_step(rs_gold_step),
      .rs_jump_x1  (rs_gold_jump_x1),
      .rs_jump_x2  (rs_gold_jump_x2)
  );

  genvar row;
  generate
    for (row = 0; row < STATE_W; row = row + 1) begin : g_jump
      assign rs_gold_x1_jumped[row] = ^(rs_gold_jump_x1[STATE_W*row+:STATE_W] & rs_gold_x1);
      assign rs_gold_x2_jumped[row] = ^(rs_gold_jump_x2[STATE_W*row+:STATE_W] & rs_gold_x2);
    end
  endgenerate

  // Two sequence bits per RE
  wire [STATE_W-1:0] rs_gold_x1_stepped = {
    rs_gold_x1[4] ^ rs_gold_x1[1], rs_gold_x1[3] ^ rs_gold_x1[0], rs_gold_x1[30:2]
  };
  wire [STATE_W-1:0] rs_gold_x2_stepped = {
    rs_gold_x2[4] ^ rs_gold_x2[3] ^ rs_gold_x2[2] ^ rs_gold_x2[1],
    rs_gold_x2[3] ^ rs_gold_x2[2] ^ rs_gold_x2[1] ^ rs_gold_x2[0],
    rs_gold_x2[30:2]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_gold_step    <= 4'd0;
      rs_gold_jumping <= 1'b0;
      rs_gold_ready   <= 1'b0;
    end else if (rs_gold_clr || rs_gold_start) begin
      rs_gold_jumping <= 1'b0;
      rs_gold_ready   <= 1'b0;
    end else begin
      rs_gold_ready <= 1'b0;
      if (rs_gold_valid_s4) begin
        rs_gold_step    <= STEP_FIRST;
        rs_gold_jumping <= 1'b1;
      end else if (rs_gold_jumping) begin
        rs_gold_step <= rs_gold_step + 4'd1;
        if (rs_gold_step == STEP_LAST) begin
          rs_gold_jumping <= 1'b0;
          rs_gold_ready   <= 1'b1;
        end
      end
    end
  end

  // Clock the generators only to seed, jump or step them
  wire rs_gold_sequence_load = !rs_gold_clr && !rs_gold_start &&
      (rs_gold_valid_s4 || rs_gold_jumping || rs_gold_advance);
  wire rs_gold_sequence_clk;

  snp_clk_gate u_gate_sequence (
      .clk    (clk),
      .en     (rs_gold_sequence_load),
      .test_en(test_en),
      .gclk   (rs_gold_sequence_clk)
  );

  always @(posedge rs_gold_sequence_clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_gold_x1 <= X1_INIT;
      rs_gold_x2 <= {STATE_W{1'b0}};
    end else if (!rs_gold_clr && !rs_gold_start) begin
      if (rs_gold_valid_s4) begin
        rs_gold_x1 <= X1_INIT;
        rs_gold_x2 <= rs_gold_init;
      end else if (rs_gold_jumping) begin
        if (rs_gold_offset_s3[rs_gold_step]) begin
          rs_gold_x1 <= rs_gold_x1_jumped;
          rs_gold_x2 <= rs_gold_x2_jumped;
        end
      end else if (rs_gold_advance) begin
        rs_gold_x1 <= rs_gold_x1_stepped;
        rs_gold_x2 <= rs_gold_x2_stepped;
      end
    end
  end

  assign rs_gold_busy = rs_gold_valid_s1 || rs_gold_valid_s2 || rs_gold_valid_s3 ||
      rs_gold_valid_s4 || rs_gold_jumping || rs_gold_ready;
  assign rs_gold_bits = rs_gold_x1[1:0] ^ rs_gold_x2[1:0];

endmodule

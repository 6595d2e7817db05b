// DMRS and data pattern decode

module snp_rs_pattern (
    input  wire         rs_pat_dmrs,
    input  wire [191:0] rs_pat_desc,
    input  wire [  3:0] rs_pat_sym,
    input  wire [  1:0] rs_pat_cell_offset,
    output reg  [ 11:0] rs_pat_mask,
    output reg  [ 11:0] rs_pat_kprime,
    output wire [  4:0] rs_pat_rb_first,
    output reg  [  4:0] rs_pat_rb_span,
    output wire         rs_pat_gap,
    output reg          rs_pat_none,
    output wire [  1:0] rs_pat_ssb_symbol,
    output wire [  3:0] rs_pat_sc_offset
);

  `include "snp_defs.vh"

  localparam integer WORD3 = 96;
  localparam integer WORD4 = 128;
  localparam integer WORD5 = 160;

  // Per-RB masks, bit j for subcarrier j of the RB
  localparam [11:0] MASK_ALL = 12'hFFF;
  localparam [11:0] MASK_NONE = 12'h000;
  localparam [11:0] MASK_TYPE1_GROUP0 = 12'h555;
  localparam [11:0] MASK_TYPE1_GROUP1 = 12'hAAA;
  localparam [11:0] MASK_TYPE2_GROUP0 = 12'h0C3;
  localparam [11:0] MASK_TYPE2_GROUP1 = 12'h30C;
  localparam [11:0] MASK_TYPE2_GROUP2 = 12'hC30;
  localparam [11:0] MASK_PDCCH = 12'h222;
  localparam [11:0] MASK_PBCH = 12'h111;
  localparam [11:0] KPRIME_TYPE1 = 12'hCCC;
  localparam [11:0] KPRIME_TYPE2 = 12'hAAA;
  localparam [4:0] SSB_RB_LAST = 5'd19;
  localparam [1:0] SSB_SYMBOL_SSS = 2'd2;

  // Descriptor fields
  wire [1:0] rs_pat_job = rs_pat_desc[SNP_D0_TYPE_LSB+:SNP_D0_TYPE_W];
  wire [3:0] rs_pat_start_sym = rs_pat_desc[SNP_D0_START_SYM_LSB+:SNP_SYM_W];
  wire [3:0] rs_pat_num_sym = rs_pat_desc[SNP_D0_NUM_SYM_LSB+:SNP_SYM_W];
  wire [4:0] rs_pat_rb_num = rs_pat_desc[WORD3+SNP_D3_RB_NUM_LSB+:SNP_RB_W];
  wire rs_pat_type2 = rs_pat_desc[WORD3+SNP_D3_DMRS_TYPE_BIT];
  wire rs_pat_double = rs_pat_desc[WORD3+SNP_D3_DOUBLE_BIT];
  wire [1:0] rs_pat_nodata = rs_pat_desc[WORD3+SNP_D3_CDM_NODATA_LSB+:SNP_D3_CDM_NODATA_W];
  wire [3:0] rs_pat_port = rs_pat_desc[WORD3+SNP_D3_PORT_LSB+:SNP_D3_PORT_W];
  wire [13:0] rs_pat_dmrs_pos = rs_pat_desc[WORD4+SNP_D4_DMRS_POS_LSB+:SNP_SYMBOLS];

  assign rs_pat_rb_first = rs_pat_desc[WORD3+SNP_D3_RB_START_LSB+:SNP_RB_W];

  // The SSB sits K_SSB subcarriers above its first RB
  assign rs_pat_sc_offset = rs_pat_job == SNP_JOB_SSB ?
      rs_pat_desc[WORD5+SNP_D5_K_SSB_LSB+:SNP_D5_K_SSB_W] : 4'd0;

  // Symbol position in the job
  wire [4:0] rs_pat_job_end = {1'b0, rs_pat_start_sym} + {1'b0, rs_pat_num_sym};
  wire rs_pat_in_job = rs_pat_sym >= rs_pat_start_sym && {1'b0, rs_pat_sym} < rs_pat_job_end;
  wire [3:0] rs_pat_rel_sym = rs_pat_sym - rs_pat_start_sym;
  wire rs_pat_in_ssb = rs_pat_sym >= rs_pat_start_sym && rs_pat_rel_sym <= 4'd3;
  wire rs_pat_pbch_sym = rs_pat_in_ssb && rs_pat_rel_sym != 4'd0;
  wire [15:0] rs_pat_dmrs_all = {
    2'b00, rs_pat_dmrs_pos | (rs_pat_double ? {rs_pat_dmrs_pos[12:0], 1'b0} : 14'd0)
  };
  wire rs_pat_dmrs_sym = rs_pat_dmrs_all[rs_pat_sym];

  assign rs_pat_ssb_symbol = rs_pat_rel_sym[1:0];
  assign rs_pat_gap = rs_pat_job == SNP_JOB_SSB && rs_pat_ssb_symbol == SSB_SYMBOL_SSS;

  // CDM group of the job's ports
  reg [ 1:0] rs_pat_group;
  reg [11:0] rs_pat_group_mask;
  reg [11:0] rs_pat_nodata_mask;

  always @(*) begin
    case (rs_pat_port[3:1])
      3'd1, 3'd4: rs_pat_group = 2'd1;
      3'd2, 3'd5: rs_pat_group = 2'd2;
      default: rs_pat_group = 2'd0;
    endcase
    if (!rs_pat_type2) begin
      rs_pat_group = {1'b0, rs_pat_port[1]};
    end
  end

  always @(*) begin
    if (rs_pat_type2) begin
      case (rs_pat_group)
        2'd0: rs_pat_group_mask = MASK_TYPE2_GROUP0;
        2'd1: rs_pat_group_mask = MASK_TYPE2_GROUP1;
        default: rs_pat_group_mask = MASK_TYPE2_GROUP2;
      endcase
      case (rs_pat_nodata)
        2'd0: rs_pat_nodata_mask = MASK_NONE;
        2'd1: rs_pat_nodata_mask = MASK_TYPE2_GROUP0;
        2'd2: rs_pat_nodata_mask = MASK_TYPE2_GROUP0 | MASK_TYPE2_GROUP1;
        default: rs_pat_nodata_mask = MASK_ALL;
      endcase
    end else begin
      rs_pat_group_mask = rs_pat_group[0] ? MASK_TYPE1_GROUP1 : MASK_TYPE1_GROUP0;
      case (rs_pat_nodata)
        2'd0: rs_pat_nodata_mask = MASK_NONE;
        2'd1: rs_pat_nodata_mask = MASK_TYPE1_GROUP0;
        default: rs_pat_nodata_mask = MASK_ALL;
      endcase
    end
  end

  // PBCH DMRS offset v
  wire [11:0] rs_pat_pbch_mask = MASK_PBCH << rs_pat_cell_offset;

  // Select by channel and job type
  always @(*) begin
    rs_pat_mask    = MASK_NONE;
    rs_pat_kprime  = MASK_NONE;
    rs_pat_rb_span = rs_pat_rb_num - 5'd1;
    rs_pat_none    = 1'b1;
    case (rs_pat_job)
      SNP_JOB_PDSCH: begin
        rs_pat_none = !rs_pat_dmrs && !rs_pat_in_job;
        if (rs_pat_dmrs) begin
          rs_pat_mask   = rs_pat_group_mask;
          rs_pat_kprime = rs_pat_type2 ? KPRIME_TYPE2 : KPRIME_TYPE1;
        end else begin
          rs_pat_mask = rs_pat_dmrs_sym ? ~rs_pat_nodata_mask : MASK_ALL;
        end
      end
      SNP_JOB_PDCCH: begin
        rs_pat_none = !rs_pat_dmrs && !rs_pat_in_job;
        rs_pat_mask = rs_pat_dmrs ? MASK_PDCCH : ~MASK_PDCCH;
      end
      SNP_JOB_SSB: begin
        rs_pat_none    = !rs_pat_pbch_sym;
        rs_pat_mask    = rs_pat_dmrs ? rs_pat_pbch_mask : ~rs_pat_pbch_mask;
        rs_pat_rb_span = SSB_RB_LAST;
      end
      default: begin
        rs_pat_none = 1'b1;
      end
    endcase
  end

endmodule

// SSS item sequence and grid reads

module snp_sss_read #(
    parameter integer LEADERS  = 4,
    parameter integer LEADER_W = 11
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        test_en,
    input  wire                        seq_srst,
    input  wire                        sss_item_start,
    input  wire                        sss_item_bank,
    input  wire [                 3:0] sss_item_sym,
    input  wire [                 8:0] sss_item_sc,
    input  wire [                 1:0] sss_item_nid2,
    input  wire [                 8:0] sss_item_nid1,
    input  wire                        sss_item_search,
    input  wire [                 5:0] sss_item_adv,
    output wire                        sss_grid_req,
    output wire                        sss_grid_search,
    output wire                        sss_grid_bank,
    output reg  [                 3:0] sss_grid_sym,
    output reg  [                 8:0] sss_grid_sc,
    input  wire                        grid_sss_gnt,
    input  wire                        grid_sss_rvalid,
    input  wire [                63:0] grid_sss_rdata,
    input  wire [                 5:0] grid_sss_rexp0,
    input  wire [                 5:0] grid_sss_rexp1,
    output wire                        sss_ret_valid,
    output wire [                63:0] sss_ret_data,
    output wire [                 5:0] sss_ret_exp0,
    output wire [                 5:0] sss_ret_exp1,
    output reg  [                 1:0] sss_rd_kind,
    output reg                         sss_rd_second,
    output reg                         sss_rd_last,
    output reg  [                 1:0] sss_rd_bits,
    output reg                         sss_rd_block_first,
    output reg                         sss_rd_block_last,
    output reg                         sss_rd_hyp_last,
    output reg  [                 2:0] sss_rd_hyp,
    output reg  [                 1:0] sss_rd_leader,
    output reg                         sss_rd_outside,
    output reg                         sss_rd_window_clear,
    output reg                         sss_rd_window_zero,
    input  wire                        sss_energy_done,
    input  wire                        sss_product_done,
    input  wire                        sss_dmrs_done,
    output reg                         sss_corr_start,
    input  wire                        sss_corr_done,
    input  wire [                 8:0] sss_corr_id1,
    input  wire [                 1:0] sss_corr_shift1,
    input  wire [LEADERS*LEADER_W-1:0] sss_corr_leaders,
    output reg                         sss_meas_start,
    input  wire                        sss_meas_done,
    output reg                         sss_item_done,
    output wire                        sss_read_busy
);

  `include "snp_defs.vh"
  `include "snp_sss_tables.vh"

  localparam [3:0] PH_IDLE = 4'd0;
  localparam [3:0] PH_ENERGY = 4'd1;
  localparam [3:0] PH_ENERGY_WAIT = 4'd2;
  localparam [3:0] PH_PRODUCT = 4'd3;
  localparam [3:0] PH_PRODUCT_WAIT = 4'd4;
  localparam [3:0] PH_CORR = 4'd5;
  localparam [3:0] PH_GOLD = 4'd6;
  localparam [3:0] PH_GOLD_WAIT = 4'd7;
  localparam [3:0] PH_DMRS = 4'd8;
  localparam [3:0] PH_DMRS_WAIT = 4'd9;

  localparam [1:0] KIND_ENERGY = 2'd0;
  localparam [1:0] KIND_PRODUCT = 2'd1;
  localparam [1:0] KIND_DMRS = 2'd2;

  localparam [7:0] ENERGY_LAST = 8'd126;
  localparam [7:0] PRODUCT_LAST = 8'd129;
  localparam [7:0] PSS_LAST = 8'd126;
  localparam [7:0] WINDOW_HALF = 8'd3;
  localparam [1:0] SHIFT_FIRST = 2'd0;
  localparam [1:0] SHIFT_ZERO = 2'd1;
  localparam [1:0] SHIFT_LAST = 2'd2;
  localparam [8:0] SSS_FIRST_SC = 9'd56;
  localparam [8:0] PRODUCT_FIRST_SC = 9'd55;
  localparam [5:0] DMRS_LONG_LAST = 6'd59;
  localparam [5:0] DMRS_SHORT_LAST = 6'd23;
  localparam [5:0] DMRS_LOW_COUNT = 6'd12;
  localparam [8:0] DMRS_HIGH_OFFSET = 9'd144;
  localparam [3:0] BLOCK_LAST = 4'd11;
  localparam [2:0] HYP_LAST = 3'd7;
  localparam [1:0] SEG_LAST = 2'd2;
  localparam [1:0] LEADER_LAST = 2'd3;
  localparam [9:0] PACKED_LAST = 10'd239;
  localparam integer TAG_W = 17;
  localparam integer TAG_DELAY = 6;
  localparam [8:0] SEARCH_FIRST_SC = 9'd30;

  reg [3:0] sss_phase;
  reg sss_bank_q;
  reg [3:0] sss_sym_q;
  reg [8:0] sss_sc_q;
  reg [1:0] sss_nid2_q;
  reg [8:0] sss_nid1_q;
  reg sss_search_q;
  reg [5:0] sss_adv_q;
  reg [7:0] sss_count;
  reg sss_half;
  reg [1:0] sss_pass;
  reg [126:0] sss_pss_seq;
  reg [2:0] sss_hyp;
  reg [1:0] sss_seg;
  reg [5:0] sss_mm;
  reg [3:0] sss_block;
  reg [9:0] sss_cell;
  reg [1:0] sss_shift_q;
  reg [1:0] sss_leader;
  reg sss_meas_seen;
  reg sss_dmrs_seen;
  reg sss_gold_start;

  // Gold sequence of the PBCH DMRS
  wire sss_gold_ready;
  wire sss_gold_busy;
  wire [1:0] sss_gold_bits;
  wire sss_reading_dmrs = sss_phase == PH_DMRS;
  wire sss_gold_advance = sss_reading_dmrs && grid_sss_gnt;
  reg [191:0] sss_gold_desc;

  always @(*) begin
    sss_gold_desc = {SNP_DESC_W{1'b0}};
    sss_gold_desc[SNP_D0_TYPE_LSB+:SNP_D0_TYPE_W] = SNP_JOB_SSB;
    sss_gold_desc[5*32+SNP_D5_SSB_INDEX_LSB+:2] = sss_hyp[1:0];
    sss_gold_desc[5*32+SNP_D5_HALF_FRAME_BIT] = sss_hyp[2];
  end

  snp_rs_gold u_gold (
      .clk               (clk),
      .rst_n             (rst_n),
      .test_en           (test_en),
      .rs_gold_clr       (seq_srst),
      .rs_gold_start     (sss_gold_start),
      .rs_gold_desc      (sss_gold_desc),
      .rs_gold_sym       (4'd0),
      .rs_gold_ssb_symbol(sss_seg + 2'd1),
      .rs_gold_cell_id   (sss_cell),
      .rs_gold_crb_offset(9'd0),
      .rs_gold_advance   (sss_gold_advance),
      .rs_gold_ready     (sss_gold_ready),
      .rs_gold_busy      (sss_gold_busy),
      .rs_gold_bits      (sss_gold_bits)
  );

  // Identity and shift of the next leader
  wire [1:0] sss_leader_next = sss_leader + 2'd1;
  wire [LEADER_W-1:0] sss_next_hyp = sss_corr_leaders[LEADER_W*sss_leader_next+:LEADER_W];
  wire [8:0] sss_next_id1 = sss_next_hyp[LEADER_W-1:2];

  // PSS sign of root N_ID2, x_p(m + 43 N_ID2) in bit 0
  reg [126:0] sss_pss_init;

  always @(*) begin
    case (sss_nid2_q)
      2'd1: sss_pss_init = {SSS_SEQ_PSS[42:0], SSS_SEQ_PSS[126:43]};
      2'd2: sss_pss_init = {SSS_SEQ_PSS[85:0], SSS_SEQ_PSS[126:86]};
      default: sss_pss_init = SSS_SEQ_PSS;
    endcase
  end

  // Read address of the current phase
  wire sss_product_read = sss_half ? sss_count >= WINDOW_HALF : sss_count <= PSS_LAST;
  wire sss_reading = sss_phase == PH_ENERGY || sss_reading_dmrs ||
      (sss_phase == PH_PRODUCT && sss_product_read);
  wire [8:0] sss_product_sc = sss_sc_q + PRODUCT_FIRST_SC + {7'd0, sss_pass} +
      {1'b0, sss_count} - (sss_half ? {1'b0, WINDOW_HALF} : 9'd0);
  wire [8:0] sss_dmrs_k = (sss_seg == 2'd1 && sss_mm >= DMRS_LOW_COUNT) ?
      {1'b0, sss_mm, 2'd0} + DMRS_HIGH_OFFSET + {7'd0, sss_cell[1:0]} :
      {1'b0, sss_mm, 2'd0} + {7'd0, sss_cell[1:0]};

  // Subcarrier of a DMRS read, which can leave the packed slot of a search by one
  wire [9:0] sss_dmrs_sc = {1'b0, sss_sc_q} + {1'b0, sss_dmrs_k} + {8'd0, sss_shift_q} - 10'd1;
  wire sss_outside = sss_search_q && sss_reading_dmrs && sss_dmrs_sc > PACKED_LAST;

  always @(*) begin
    case (sss_phase)
      PH_ENERGY: begin
        sss_grid_sym = sss_sym_q + {2'd0, sss_half, 1'b0};
        sss_grid_sc  = sss_sc_q + SSS_FIRST_SC + {1'b0, sss_count};
      end
      PH_PRODUCT: begin
        sss_grid_sym = sss_sym_q + {2'd0, sss_half, 1'b0};
        sss_grid_sc  = sss_product_sc;
      end
      default: begin
        sss_grid_sym = sss_sym_q + {2'd0, sss_seg} + 4'd1;
        sss_grid_sc  = sss_outside ? 9'd0 : sss_dmrs_sc[8:0];
      end
    endcase
  end

  assign sss_grid_req    = sss_reading;
  assign sss_grid_search = sss_reading && sss_search_q;
  assign sss_grid_bank   = sss_bank_q;

  wire sss_seg_last_mm = sss_seg == 2'd1 ? sss_mm == DMRS_SHORT_LAST : sss_mm == DMRS_LONG_LAST;
  wire sss_hyp_last = sss_seg == SEG_LAST && sss_seg_last_mm;
  wire sss_pass_last = sss_phase == PH_ENERGY ? sss_half && sss_count == ENERGY_LAST :
      sss_phase == PH_PRODUCT ? sss_half && sss_count == PRODUCT_LAST &&
          (sss_pass == SHIFT_LAST || !sss_search_q) :
      sss_hyp_last && sss_hyp == HYP_LAST && (sss_leader == LEADER_LAST || !sss_search_q);

  // Phases of one item
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_phase      <= PH_IDLE;
      sss_bank_q     <= 1'b0;
      sss_sym_q      <= 4'd0;
      sss_sc_q       <= 9'd0;
      sss_nid2_q     <= 2'd0;
      sss_nid1_q     <= 9'd0;
      sss_search_q   <= 1'b0;
      sss_adv_q      <= 6'd0;
      sss_count      <= 8'd0;
      sss_half       <= 1'b0;
      sss_pass       <= 2'd0;
      sss_pss_seq    <= 127'd0;
      sss_hyp        <= 3'd0;
      sss_seg        <= 2'd0;
      sss_mm         <= 6'd0;
      sss_block      <= 4'd0;
      sss_cell       <= 10'd0;
      sss_shift_q    <= 2'd1;
      sss_leader     <= 2'd0;
      sss_meas_seen  <= 1'b0;
      sss_dmrs_seen  <= 1'b0;
      sss_gold_start <= 1'b0;
      sss_corr_start <= 1'b0;
      sss_meas_start <= 1'b0;
      sss_item_done  <= 1'b0;
    end else if (seq_srst) begin
      sss_phase      <= PH_IDLE;
      sss_gold_start <= 1'b0;
      sss_corr_start <= 1'b0;
      sss_meas_start <= 1'b0;
      sss_item_done  <= 1'b0;
    end else begin
      sss_gold_start <= 1'b0;
      sss_corr_start <= 1'b0;
      sss_meas_start <= 1'b0;
      sss_item_done  <= 1'b0;
      if (sss_meas_done) begin
        sss_meas_seen <= 1'b1;
      end
      if (sss_dmrs_done) begin
        sss_dmrs_seen <= 1'b1;
      end
      case (sss_phase)
        PH_IDLE: begin
          if (sss_item_start) begin
            sss_bank_q    <= sss_item_bank;
            sss_sym_q     <= sss_item_sym;
            sss_sc_q      <= sss_item_sc;
            sss_nid2_q    <= sss_item_nid2;
            sss_nid1_q    <= sss_item_nid1;
            sss_search_q  <= sss_item_search;
            sss_adv_q     <= sss_item_adv;
            sss_count     <= 8'd0;
            sss_half      <= 1'b0;
            sss_meas_seen <= 1'b0;
            sss_dmrs_seen <= 1'b0;
            sss_phase     <= PH_ENERGY;
          end
        end

        // PSS and SSS pairs for the energy
        PH_ENERGY: begin
          if (grid_sss_gnt) begin
            sss_half <= !sss_half;
            if (sss_half) begin
              sss_count <= sss_count + 8'd1;
            end
            if (sss_pass_last) begin
              sss_count <= 8'd0;
              sss_phase <= PH_ENERGY_WAIT;
            end
          end
        end

        PH_ENERGY_WAIT: begin
          if (sss_energy_done) begin
            sss_pass    <= sss_search_q ? SHIFT_FIRST : SHIFT_ZERO;
            sss_pss_seq <= sss_pss_init;
            sss_phase   <= PH_PRODUCT;
          end
        end

        // One pass per shift: the PSS runs three subcarriers ahead of the SSS
        PH_PRODUCT: begin
          if (grid_sss_gnt || !sss_product_read) begin
            sss_half <= !sss_half;
            if (sss_half) begin
              sss_count <= sss_count + 8'd1;
            end
            if (grid_sss_gnt && !sss_half) begin
              sss_pss_seq <= {sss_pss_seq[0], sss_pss_seq[126:1]};
            end
            if (sss_half && sss_count == PRODUCT_LAST) begin
              sss_count   <= 8'd0;
              sss_pass    <= sss_pass + 2'd1;
              sss_pss_seq <= sss_pss_init;
              if (sss_pass_last) begin
                sss_phase <= PH_PRODUCT_WAIT;
              end
            end
          end
        end

        PH_PRODUCT_WAIT: begin
          if (sss_product_done) begin
            sss_corr_start <= 1'b1;
            sss_phase      <= PH_CORR;
          end
        end

        // Best identity, then the DMRS hypotheses
        PH_CORR: begin
          if (sss_corr_done) begin
            sss_meas_start <= 1'b1;
            sss_cell <= sss_search_q ?
                {sss_corr_id1, 1'b0} + {1'b0, sss_corr_id1} + {8'd0, sss_nid2_q} :
                {sss_nid1_q, 1'b0} + {1'b0, sss_nid1_q} + {8'd0, sss_nid2_q};
            sss_shift_q <= sss_search_q ? sss_corr_shift1 : 2'd1;
            sss_leader <= 2'd0;
            sss_hyp <= 3'd0;
            sss_seg <= 2'd0;
            sss_block <= 4'd0;
            sss_phase <= PH_GOLD;
          end
        end

        PH_GOLD: begin
          sss_gold_start <= 1'b1;
          sss_mm         <= 6'd0;
          sss_phase      <= PH_GOLD_WAIT;
        end

        PH_GOLD_WAIT: begin
          if (sss_gold_ready) begin
            sss_phase <= PH_DMRS;
          end
        end

        PH_DMRS: begin
          if (grid_sss_gnt) begin
            sss_mm    <= sss_mm + 6'd1;
            sss_block <= sss_block == BLOCK_LAST ? 4'd0 : sss_block + 4'd1;
            if (sss_seg_last_mm) begin
              if (sss_seg != SEG_LAST) begin
                sss_seg   <= sss_seg + 2'd1;
                sss_phase <= PH_GOLD;
              end else if (sss_hyp != HYP_LAST) begin
                sss_seg   <= 2'd0;
                sss_hyp   <= sss_hyp + 3'd1;
                sss_block <= 4'd0;
                sss_phase <= PH_GOLD;
              end else if (sss_search_q && sss_leader != LEADER_LAST) begin
                sss_seg     <= 2'd0;
                sss_hyp     <= 3'd0;
                sss_block   <= 4'd0;
                sss_leader  <= sss_leader_next;
                sss_cell    <= {sss_next_id1, 1'b0} + {1'b0, sss_next_id1} + {8'd0, sss_nid2_q};
                sss_shift_q <= sss_next_hyp[1:0];
                sss_phase   <= PH_GOLD;
              end else begin
                sss_phase <= PH_DMRS_WAIT;
              end
            end
          end
        end

        PH_DMRS_WAIT: begin
          if ((sss_dmrs_seen || sss_dmrs_done) && (sss_meas_seen || sss_meas_done)) begin
            sss_item_done <= 1'b1;
            sss_phase     <= PH_IDLE;
          end
        end

        default: sss_phase <= PH_IDLE;
      endcase
    end
  end

  // Rotate the PSS, SSS and DMRS reads by the window advance of the item
  wire [8:0] sss_rot_sc = sss_search_q ? sss_grid_sc + SEARCH_FIRST_SC : sss_grid_sc;

  snp_sss_rotate u_rotate (
      .clk            (clk),
      .rst_n          (rst_n),
      .test_en        (test_en),
      .seq_srst       (seq_srst),
      .sss_rot_issue  (sss_reading && grid_sss_gnt),
      .sss_rot_turn   (sss_phase != PH_ENERGY),
      .sss_rot_sc     (sss_rot_sc),
      .sss_rot_adv    (sss_adv_q),
      .grid_sss_rvalid(grid_sss_rvalid),
      .grid_sss_rdata (grid_sss_rdata),
      .grid_sss_rexp0 (grid_sss_rexp0),
      .grid_sss_rexp1 (grid_sss_rexp1),
      .sss_ret_valid  (sss_ret_valid),
      .sss_ret_data   (sss_ret_data),
      .sss_ret_exp0   (sss_ret_exp0),
      .sss_ret_exp1   (sss_ret_exp1)
  );

  // Tags that return with the data three cycles after the grant and leave the rotation with it
  reg [TAG_W-1:0] sss_tag_q[1:TAG_DELAY];
  wire [1:0] sss_kind = sss_phase == PH_ENERGY ? KIND_ENERGY :
      sss_phase == PH_PRODUCT ? KIND_PRODUCT : KIND_DMRS;
  wire [1:0] sss_bits = sss_phase == PH_PRODUCT ? {1'b0, sss_pss_seq[0]} : sss_gold_bits;
  wire [TAG_W-1:0] sss_tag = {
    sss_leader,
    sss_outside,
    sss_kind,
    sss_half,
    sss_pass_last,
    sss_bits,
    sss_block == 4'd0,
    sss_block == BLOCK_LAST,
    sss_hyp_last,
    sss_hyp,
    sss_count == 8'd0,
    sss_count > PSS_LAST
  };

  always @(posedge clk or negedge rst_n) begin : tag_delay
    integer stage;
    if (!rst_n) begin
      for (stage = 1; stage <= TAG_DELAY; stage = stage + 1) begin
        sss_tag_q[stage] <= {TAG_W{1'b0}};
      end
      sss_rd_window_clear <= 1'b0;
      sss_rd_window_zero  <= 1'b0;
      sss_rd_kind         <= 2'd0;
      sss_rd_second       <= 1'b0;
      sss_rd_last         <= 1'b0;
      sss_rd_bits         <= 2'd0;
      sss_rd_block_first  <= 1'b0;
      sss_rd_block_last   <= 1'b0;
      sss_rd_hyp_last     <= 1'b0;
      sss_rd_hyp          <= 3'd0;
      sss_rd_leader       <= 2'd0;
      sss_rd_outside      <= 1'b0;
    end else begin
      sss_tag_q[1] <= sss_tag;
      for (stage = 2; stage <= TAG_DELAY; stage = stage + 1) begin
        sss_tag_q[stage] <= sss_tag_q[stage-1];
      end
      {sss_rd_leader, sss_rd_outside, sss_rd_kind, sss_rd_second, sss_rd_last, sss_rd_bits, sss_rd_block_first,
       sss_rd_block_last, sss_rd_hyp_last, sss_rd_hyp, sss_rd_window_clear,
       sss_rd_window_zero} <= sss_tag_q[TAG_DELAY];
    end
  end

  assign sss_read_busy = sss_phase != PH_IDLE || sss_gold_busy;

endmodule

// SSS requests, candidates and records

module snp_sss_ctl (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                test_en,
    input  wire                seq_srst,
    input  wire                seq_job_valid,
    input  wire        [  2:0] seq_job_ctx,
    input  wire                seq_job_bank,
    input  wire        [191:0] seq_job_desc,
    input  wire        [ 11:0] seq_slot_adv,
    input  wire                seq_search_end,
    input  wire                seq_sss_start,
    input  wire        [  1:0] seq_sss_cand,
    input  wire        [  3:0] seq_sss_gen,
    input  wire        [  1:0] seq_sss_root,
    input  wire                seq_sss_bank,
    input  wire        [  3:0] seq_sss_slot,
    input  wire        [ 31:0] seq_sss_timing,
    input  wire        [ 15:0] seq_sss_cfo,
    input  wire        [  5:0] seq_sss_adv,
    input  wire        [  9:0] cfg_cell_id,
    input  wire        [  7:0] cfg_search_margin,
    input  wire        [ 27:0] grid_written,
    output reg                 sss_item_start,
    output reg                 sss_item_bank,
    output reg         [  3:0] sss_item_sym,
    output reg         [  8:0] sss_item_sc,
    output reg         [  1:0] sss_item_nid2,
    output reg         [  8:0] sss_item_nid1,
    output reg                 sss_item_search,
    output reg         [  1:0] sss_item_cand,
    output reg                 sss_item_fresh,
    output reg         [ 15:0] sss_item_cfo,
    output reg         [  5:0] sss_item_adv,
    input  wire                sss_item_done,
    input  wire signed [ 15:0] sss_corr_m1,
    input  wire signed [ 15:0] sss_corr_m2,
    input  wire                sss_corr_found,
    input  wire        [  8:0] sss_corr_id1,
    input  wire        [  2:0] sss_dmrs_best,
    input  wire        [  2:0] sss_pbch_best,
    input  wire                sss_pbch_lead,
    input  wire        [ 26:0] sss_dmrs_metric,
    input  wire        [ 15:0] sss_meas_cfo,
    input  wire        [ 15:0] sss_meas_rsrp,
    input  wire        [ 15:0] sss_meas_sinr,
    output reg                 sss_cand_done,
    output reg         [  1:0] sss_cand_done_cand,
    output reg                 sss_lead,
    output reg                 sss_meas_valid,
    output reg         [127:0] sss_meas_data,
    output reg                 sss_job_done,
    output reg         [  2:0] sss_job_done_ctx,
    output wire                sss_search_work,
    output wire                sss_idle
);

  `include "snp_defs.vh"

  localparam integer CANDS = SNP_CANDIDATES;
  localparam integer WORD3 = 96;
  localparam integer WORD5 = 160;
  localparam [10:0] THIRD_SCALE = 11'd683;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PREP = 3'd1;
  localparam [2:0] ST_ITEM = 3'd2;
  localparam [2:0] ST_LEAD = 3'd3;
  localparam [2:0] ST_RECORDS = 3'd4;
  localparam [2:0] ST_SSB_DONE = 3'd5;
  localparam [2:0] ST_SEARCH_DONE = 3'd6;

  // Candidate starts waiting to be served
  reg [CANDS-1:0] sss_pend;
  reg [3:0] sss_pend_gen[0:CANDS-1];
  reg [1:0] sss_pend_root[0:CANDS-1];
  reg sss_pend_bank[0:CANDS-1];
  reg [3:0] sss_pend_slot[0:CANDS-1];
  reg [31:0] sss_pend_timing[0:CANDS-1];
  reg [15:0] sss_pend_cfo[0:CANDS-1];
  reg [5:0] sss_pend_adv[0:CANDS-1];

  // Results of the last burst of each candidate
  reg [CANDS-1:0] sss_served;
  reg [3:0] sss_gen[0:CANDS-1];
  reg [9:0] sss_rec_cell[0:CANDS-1];
  reg [2:0] sss_rec_ibar[0:CANDS-1];
  reg [31:0] sss_rec_timing[0:CANDS-1];
  reg [15:0] sss_rec_cfo[0:CANDS-1];
  reg [15:0] sss_rec_rsrp[0:CANDS-1];
  reg [15:0] sss_rec_sinr[0:CANDS-1];
  reg signed [15:0] sss_rec_m1[0:CANDS-1];
  reg signed [15:0] sss_rec_m2[0:CANDS-1];
  reg [CANDS-1:0] sss_rec_found;
  reg [CANDS-1:0] sss_rec_pbch_lead;

  // SSB jobs, two entries in arrival order
  reg [1:0] sss_ssb_count;
  reg sss_ssb_wr;
  reg sss_ssb_rd;
  reg [2:0] sss_ssb_ctx[0:1];
  reg sss_ssb_bank[0:1];
  reg [3:0] sss_ssb_sym[0:1];
  reg [8:0] sss_ssb_sc[0:1];
  reg [3:0] sss_ssb_expect[0:1];
  reg [3:0] sss_ssb_tag[0:1];
  reg [31:0] sss_ssb_time[0:1];

  // Search job
  reg [2:0] sss_search_ctx;
  reg [3:0] sss_search_tag;
  reg sss_end_pending;

  reg [2:0] sss_state;
  reg [2:0] sss_prep;
  reg [1:0] sss_rec_index;
  reg [9:0] sss_cell_q;

  // Descriptor fields of a dispatched job
  wire [1:0] sss_job_type = seq_job_desc[SNP_D0_TYPE_LSB+:SNP_D0_TYPE_W];
  wire [3:0] sss_job_tag = seq_job_desc[SNP_D0_TAG_LSB+:SNP_D0_TAG_W];
  wire [3:0] sss_job_sym = seq_job_desc[SNP_D0_START_SYM_LSB+:SNP_SYM_W];
  wire [4:0] sss_job_rb = seq_job_desc[WORD3+SNP_D3_RB_START_LSB+:SNP_RB_W];
  wire [3:0] sss_job_kssb = seq_job_desc[WORD5+SNP_D5_K_SSB_LSB+:SNP_D5_K_SSB_W];
  wire [2:0] sss_job_index = seq_job_desc[WORD5+SNP_D5_SSB_INDEX_LSB+:SNP_D5_SSB_INDEX_W];
  wire sss_job_half = seq_job_desc[WORD5+SNP_D5_HALF_FRAME_BIT];
  wire [31:0] sss_job_time = seq_job_desc[32+:32];
  wire sss_take_ssb = seq_job_valid && sss_job_type == SNP_JOB_SSB;
  wire sss_take_search = seq_job_valid && sss_job_type == SNP_JOB_SEARCH;

  // Head SSB job ready once its four symbols are written
  wire [27:0] sss_head_written = grid_written >> (sss_ssb_bank[sss_ssb_rd] ? 5'd14 : 5'd0);
  wire [27:0] sss_head_symbols = sss_head_written >> sss_ssb_sym[sss_ssb_rd];
  wire sss_head_ready = sss_ssb_count != 2'd0 && sss_head_symbols[3:0] == 4'hf;

  // Window advance of the head job's slot, fixed while the job holds its bank
  wire [5:0] sss_head_adv = seq_slot_adv[6*sss_ssb_bank[sss_ssb_rd]+:6];

  // Lowest pending candidate
  wire [1:0] sss_next_cand = sss_pend[0] ? 2'd0 : sss_pend[1] ? 2'd1 : sss_pend[2] ? 2'd2 : 2'd3;

  // Identity of an SSB job, N_ID1 = floor(683 N_ID / 2048)
  wire signed [21:0] sss_third_product;
  wire sss_third_clk;

  // Clock the multiplier only while an SSB job waits for its identity
  snp_clk_gate u_gate_third (
      .clk    (clk),
      .en     (sss_state == ST_PREP),
      .test_en(test_en),
      .gclk   (sss_third_clk)
  );

  snp_mul #(
      .A_WIDTH(11),
      .B_WIDTH(11)
  ) u_mul_third (
      .clk(sss_third_clk),
      .a  ({1'b0, sss_cell_q}),
      .b  (THIRD_SCALE),
      .p  (sss_third_product)
  );

  wire [8:0] sss_cell_id1 = sss_third_product[19:11];
  wire [9:0] sss_cell_three = {sss_cell_id1, 1'b0} + {1'b0, sss_cell_id1};
  wire [9:0] sss_cell_id2 = sss_cell_q - sss_cell_three;

  // Largest and second largest metric over the served candidates
  reg signed [15:0] sss_lead_m1;
  reg signed [15:0] sss_lead_m2;
  reg [1:0] sss_lead_best;
  integer cand;

  always @(*) begin
    sss_lead_m1   = -16'sd32768;
    sss_lead_best = 2'd0;
    for (cand = 0; cand < CANDS; cand = cand + 1) begin
      if (sss_served[cand] && (sss_rec_m1[cand] > sss_lead_m1 || sss_lead_m1 == -16'sd32768)) begin
        sss_lead_m1   = sss_rec_m1[cand];
        sss_lead_best = cand[1:0];
      end
    end
  end

  // Second largest, one cycle later from the registered leader
  reg [1:0] sss_best_q;
  integer other;

  always @(*) begin
    sss_lead_m2 = sss_rec_m2[sss_best_q];
    for (other = 0; other < CANDS; other = other + 1) begin
      if (sss_served[other] && other[1:0] != sss_best_q && sss_rec_m1[other] > sss_lead_m2) begin
        sss_lead_m2 = sss_rec_m1[other];
      end
    end
  end

  reg signed [15:0] sss_m1_q;
  reg signed [15:0] sss_m2_q;
  reg [9:0] sss_margin_q;
  wire signed [25:0] sss_margin_product;
  wire sss_margin_clk;

  // Clock the multiplier only during the margin test, its operands hold otherwise
  snp_clk_gate u_gate_margin (
      .clk    (clk),
      .en     (sss_state == ST_LEAD),
      .test_en(test_en),
      .gclk   (sss_margin_clk)
  );

  snp_mul #(
      .A_WIDTH(10),
      .B_WIDTH(16)
  ) u_mul_margin (
      .clk(sss_margin_clk),
      .a  (sss_margin_q),
      .b  (sss_m2_q),
      .p  (sss_margin_product)
  );

  wire signed [25:0] sss_m1_scaled = {{6{sss_m1_q[15]}}, sss_m1_q, 4'd0};
  wire sss_lead_now = cfg_search_margin != 8'd0 && sss_m1_q > 16'sd0 &&
      sss_m1_scaled >= sss_margin_product && sss_rec_pbch_lead[sss_best_q];

  // Record of a candidate or of the current SSB job
  wire [1:0] sss_ri = sss_rec_index;
  wire [26:0] sss_dmrs_shifted = {6'd0, sss_dmrs_metric[26:6]};
  wire [15:0] sss_dmrs_field = sss_dmrs_shifted > 27'd65535 ? 16'hffff : sss_dmrs_shifted[15:0];
  wire [3:0] sss_best_ibar = {1'b0, sss_dmrs_best};
  wire sss_ssb_match = sss_best_ibar == sss_ssb_expect[sss_ssb_rd];
  wire [127:0] sss_search_record = {
    sss_rec_m1[sss_ri],
    sss_rec_sinr[sss_ri],
    sss_rec_rsrp[sss_ri],
    sss_rec_cfo[sss_ri],
    sss_rec_timing[sss_ri],
    1'b1,
    1'b0,
    SNP_MEAS_SEARCH,
    sss_search_tag,
    3'd0,
    sss_rec_found[sss_ri],
    sss_gen[sss_ri],
    sss_ri,
    sss_rec_ibar[sss_ri][2],
    1'b0,
    sss_rec_ibar[sss_ri][1:0],
    sss_rec_cell[sss_ri]
  };
  wire [127:0] sss_ssb_record = {
    sss_dmrs_field,
    sss_meas_sinr,
    sss_meas_rsrp,
    sss_meas_cfo,
    sss_ssb_time[sss_ssb_rd],
    1'b1,
    1'b0,
    SNP_MEAS_SSB,
    sss_ssb_tag[sss_ssb_rd],
    3'd0,
    sss_ssb_match,
    4'd0,
    2'd0,
    sss_dmrs_best[2],
    1'b0,
    sss_dmrs_best[1:0],
    sss_cell_q
  };

  wire sss_ssb_pop = sss_state == ST_SSB_DONE;
  wire [1:0] sss_rec_last_served = sss_served[3] ? 2'd3 : sss_served[2] ? 2'd2 :
      sss_served[1] ? 2'd1 : 2'd0;

  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_pend           <= {CANDS{1'b0}};
      sss_served         <= {CANDS{1'b0}};
      sss_rec_found      <= {CANDS{1'b0}};
      sss_rec_pbch_lead  <= {CANDS{1'b0}};
      sss_ssb_count      <= 2'd0;
      sss_ssb_wr         <= 1'b0;
      sss_ssb_rd         <= 1'b0;
      sss_search_ctx     <= 3'd0;
      sss_search_tag     <= 4'd0;
      sss_end_pending    <= 1'b0;
      sss_state          <= ST_IDLE;
      sss_prep           <= 3'd0;
      sss_rec_index      <= 2'd0;
      sss_cell_q         <= 10'd0;
      sss_m1_q           <= 16'sd0;
      sss_m2_q           <= 16'sd0;
      sss_margin_q       <= 10'd16;
      sss_best_q         <= 2'd0;
      sss_item_start     <= 1'b0;
      sss_item_bank      <= 1'b0;
      sss_item_sym       <= 4'd0;
      sss_item_sc        <= 9'd0;
      sss_item_nid2      <= 2'd0;
      sss_item_nid1      <= 9'd0;
      sss_item_search    <= 1'b0;
      sss_item_cand      <= 2'd0;
      sss_item_fresh     <= 1'b0;
      sss_item_cfo       <= 16'd0;
      sss_item_adv       <= 6'd0;
      sss_cand_done      <= 1'b0;
      sss_cand_done_cand <= 2'd0;
      sss_lead           <= 1'b0;
      sss_meas_valid     <= 1'b0;
      sss_meas_data      <= 128'd0;
      sss_job_done       <= 1'b0;
      sss_job_done_ctx   <= 3'd0;
      for (entry = 0; entry < CANDS; entry = entry + 1) begin
        sss_pend_gen[entry]    <= 4'd0;
        sss_pend_root[entry]   <= 2'd0;
        sss_pend_bank[entry]   <= 1'b0;
        sss_pend_slot[entry]   <= 4'd0;
        sss_pend_timing[entry] <= 32'd0;
        sss_pend_cfo[entry]    <= 16'd0;
        sss_pend_adv[entry]    <= 6'd0;
        sss_gen[entry]         <= 4'd0;
        sss_rec_cell[entry]    <= 10'd0;
        sss_rec_ibar[entry]    <= 3'd0;
        sss_rec_timing[entry]  <= 32'd0;
        sss_rec_cfo[entry]     <= 16'd0;
        sss_rec_rsrp[entry]    <= 16'd0;
        sss_rec_sinr[entry]    <= 16'd0;
        sss_rec_m1[entry]      <= 16'sd0;
        sss_rec_m2[entry]      <= 16'sd0;
      end
      for (entry = 0; entry < 2; entry = entry + 1) begin
        sss_ssb_ctx[entry]    <= 3'd0;
        sss_ssb_bank[entry]   <= 1'b0;
        sss_ssb_sym[entry]    <= 4'd0;
        sss_ssb_sc[entry]     <= 9'd0;
        sss_ssb_expect[entry] <= 4'd0;
        sss_ssb_tag[entry]    <= 4'd0;
        sss_ssb_time[entry]   <= 32'd0;
      end
    end else if (seq_srst) begin
      sss_pend        <= {CANDS{1'b0}};
      sss_served      <= {CANDS{1'b0}};
      sss_ssb_count   <= 2'd0;
      sss_ssb_wr      <= 1'b0;
      sss_ssb_rd      <= 1'b0;
      sss_end_pending <= 1'b0;
      sss_state       <= ST_IDLE;
      sss_item_start  <= 1'b0;
      sss_cand_done   <= 1'b0;
      sss_lead        <= 1'b0;
      sss_meas_valid  <= 1'b0;
      sss_job_done    <= 1'b0;
    end else begin
      sss_item_start <= 1'b0;
      sss_cand_done  <= 1'b0;
      sss_meas_valid <= 1'b0;
      sss_job_done   <= 1'b0;

      // Take requests
      if (seq_sss_start) begin
        sss_pend[seq_sss_cand]        <= 1'b1;
        sss_pend_gen[seq_sss_cand]    <= seq_sss_gen;
        sss_pend_root[seq_sss_cand]   <= seq_sss_root;
        sss_pend_bank[seq_sss_cand]   <= seq_sss_bank;
        sss_pend_slot[seq_sss_cand]   <= seq_sss_slot;
        sss_pend_timing[seq_sss_cand] <= seq_sss_timing;
        sss_pend_cfo[seq_sss_cand]    <= seq_sss_cfo;
        sss_pend_adv[seq_sss_cand]    <= seq_sss_adv;
      end
      if (sss_take_search) begin
        sss_search_ctx <= seq_job_ctx;
        sss_search_tag <= sss_job_tag;
        sss_served     <= {CANDS{1'b0}};
        sss_lead       <= 1'b0;
      end
      if (seq_search_end) begin
        sss_end_pending <= 1'b1;
      end
      if (sss_take_ssb) begin
        sss_ssb_ctx[sss_ssb_wr] <= seq_job_ctx;
        sss_ssb_bank[sss_ssb_wr] <= seq_job_bank;
        sss_ssb_sym[sss_ssb_wr] <= sss_job_sym;
        sss_ssb_sc[sss_ssb_wr]     <= {sss_job_rb, 3'd0} + {1'b0, sss_job_rb, 2'd0} +
            {5'd0, sss_job_kssb};
        sss_ssb_expect[sss_ssb_wr] <= {1'b0, sss_job_half, 2'd0} + {1'b0, sss_job_index};
        sss_ssb_tag[sss_ssb_wr] <= sss_job_tag;
        sss_ssb_time[sss_ssb_wr] <= sss_job_time;
        sss_ssb_wr <= !sss_ssb_wr;
      end
      sss_ssb_count <= sss_ssb_count + {1'b0, sss_take_ssb} - {1'b0, sss_ssb_pop};

      case (sss_state)
        // Pick the next item: SSB jobs, candidates, then the end of a search
        ST_IDLE: begin
          if (sss_head_ready) begin
            sss_cell_q <= cfg_cell_id;
            sss_prep   <= 3'd0;
            sss_state  <= ST_PREP;
          end else if (sss_pend != {CANDS{1'b0}}) begin
            sss_item_start <= 1'b1;
            sss_item_search <= 1'b1;
            sss_item_cand <= sss_next_cand;
            sss_item_bank <= sss_pend_bank[sss_next_cand];
            sss_item_sym <= sss_pend_slot[sss_next_cand];
            sss_item_sc <= 9'd0;
            sss_item_nid2 <= sss_pend_root[sss_next_cand];
            sss_item_nid1 <= 9'd0;
            sss_item_fresh  <= !sss_served[sss_next_cand] ||
                sss_gen[sss_next_cand] != sss_pend_gen[sss_next_cand];
            sss_item_cfo <= sss_pend_cfo[sss_next_cand];
            sss_item_adv <= sss_pend_adv[sss_next_cand];
            sss_state <= ST_ITEM;
          end else if (sss_end_pending) begin
            sss_end_pending <= 1'b0;
            sss_rec_index   <= 2'd0;
            if (sss_served == {CANDS{1'b0}}) begin
              sss_job_done     <= 1'b1;
              sss_job_done_ctx <= sss_search_ctx;
            end else begin
              sss_state <= ST_RECORDS;
            end
          end
        end

        // Wait for N_ID1 of the serving cell
        ST_PREP: begin
          sss_prep <= sss_prep + 3'd1;
          if (sss_prep == 3'd2) begin
            sss_item_start  <= 1'b1;
            sss_item_search <= 1'b0;
            sss_item_cand   <= 2'd0;
            sss_item_bank   <= sss_ssb_bank[sss_ssb_rd];
            sss_item_sym    <= sss_ssb_sym[sss_ssb_rd];
            sss_item_sc     <= sss_ssb_sc[sss_ssb_rd];
            sss_item_nid2   <= sss_cell_id2[1:0];
            sss_item_nid1   <= sss_cell_id1;
            sss_item_fresh  <= 1'b1;
            sss_item_cfo    <= 16'd0;
            sss_item_adv    <= sss_head_adv;
            sss_state       <= ST_ITEM;
          end
        end

        ST_ITEM: begin
          if (sss_item_done && sss_item_search) begin
            sss_pend[sss_item_cand] <= 1'b0;
            sss_served[sss_item_cand] <= 1'b1;
            sss_gen[sss_item_cand] <= sss_pend_gen[sss_item_cand];
            sss_rec_cell[sss_item_cand]   <= {sss_corr_id1, 1'b0} + {1'b0, sss_corr_id1} +
                {8'd0, sss_item_nid2};
            sss_rec_ibar[sss_item_cand] <= sss_pbch_best;
            sss_rec_pbch_lead[sss_item_cand] <= sss_pbch_lead;
            sss_rec_timing[sss_item_cand] <= sss_pend_timing[sss_item_cand];
            sss_rec_cfo[sss_item_cand] <= sss_meas_cfo;
            sss_rec_rsrp[sss_item_cand] <= sss_meas_rsrp;
            sss_rec_sinr[sss_item_cand] <= sss_meas_sinr;
            sss_rec_m1[sss_item_cand] <= sss_corr_m1;
            sss_rec_m2[sss_item_cand] <= sss_corr_m2;
            sss_rec_found[sss_item_cand] <= sss_corr_found;
            sss_prep <= 3'd0;
            sss_state <= ST_LEAD;
          end else if (sss_item_done) begin
            sss_meas_valid <= 1'b1;
            sss_meas_data  <= sss_ssb_record;
            sss_state      <= ST_SSB_DONE;
          end
        end

        // Margin test over the candidates, then the done pulse
        ST_LEAD: begin
          sss_prep <= sss_prep + 3'd1;
          if (sss_prep == 3'd0) begin
            sss_m1_q <= sss_lead_m1;
            sss_best_q <= sss_lead_best;
            sss_margin_q <= {2'd0, cfg_search_margin} + 10'd16;
          end
          if (sss_prep == 3'd1) begin
            sss_m2_q <= sss_lead_m2;
          end
          if (sss_prep == 3'd4) begin
            sss_lead           <= sss_lead_now;
            sss_cand_done      <= 1'b1;
            sss_cand_done_cand <= sss_item_cand;
            sss_state          <= ST_IDLE;
          end
        end

        ST_SSB_DONE: begin
          sss_job_done     <= 1'b1;
          sss_job_done_ctx <= sss_ssb_ctx[sss_ssb_rd];
          sss_ssb_rd       <= !sss_ssb_rd;
          sss_state        <= ST_IDLE;
        end

        ST_SEARCH_DONE: begin
          sss_job_done     <= 1'b1;
          sss_job_done_ctx <= sss_search_ctx;
          sss_state        <= ST_IDLE;
        end

        // One search record per served candidate, then the job end
        ST_RECORDS: begin
          if (sss_served[sss_rec_index]) begin
            sss_meas_valid <= 1'b1;
            sss_meas_data  <= sss_search_record;
          end
          sss_rec_index <= sss_rec_index + 2'd1;
          if (sss_rec_index == sss_rec_last_served) begin
            sss_state <= ST_SEARCH_DONE;
          end
        end

        default: sss_state <= ST_IDLE;
      endcase
    end
  end

  // Candidate work pending or in progress
  assign sss_search_work = sss_pend != {CANDS{1'b0}} ||
      (sss_state != ST_IDLE && sss_state != ST_PREP && sss_item_search);

  // Stay awake while a pulse is out, or a stopped clock would hold it high
  assign sss_idle = sss_pend == {CANDS{1'b0}} && sss_ssb_count == 2'd0 && !sss_end_pending &&
      sss_state == ST_IDLE && !sss_cand_done && !sss_meas_valid && !sss_job_done;

endmodule

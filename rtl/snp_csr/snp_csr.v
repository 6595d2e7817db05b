// Register file

module snp_csr (
    input  wire         clk,
    input  wire         csr_gclk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire         apb_psel,
    input  wire         apb_penable,
    input  wire         apb_pwrite,
    input  wire [ 11:0] apb_paddr,
    input  wire [ 31:0] apb_pwdata,
    input  wire [  3:0] apb_pstrb,
    input  wire [  2:0] apb_pprot,
    output reg  [ 31:0] apb_prdata,
    output wire         apb_pready,
    output wire         apb_pslverr,
    output reg          irq,
    input  wire         seq_gate_csr,
    input  wire         seq_gate_core,
    input  wire         seq_commit,
    input  wire         seq_srst,
    input  wire [ 63:0] seq_count,
    input  wire         seq_busy,
    input  wire [  3:0] seq_queue_count,
    input  wire [  2:0] seq_ctx_used,
    input  wire [  1:0] seq_slots,
    input  wire         seq_event_valid,
    input  wire [  3:0] seq_event_code,
    input  wire [  3:0] seq_event_tag,
    input  wire         seq_event_irq,
    input  wire [  9:0] seq_status_set,
    input  wire         seq_push_ack,
    input  wire [  1:0] seq_push_status,
    input  wire         eq_closing,
    input  wire [  4:0] fe_gain,
    input  wire [  5:0] fe_agc_level,
    input  wire [ 13:0] seq_search_status,
    input  wire [ 31:0] seq_trk_freq,
    input  wire [ 31:0] seq_trk_sco,
    input  wire [ 15:0] seq_trk_g,
    input  wire         sss_meas_valid,
    input  wire [127:0] sss_meas_data,
    input  wire         trk_rec_valid,
    input  wire [127:0] trk_rec_data,
    input  wire         seq_asleep,
    input  wire [ 31:0] seq_drx_slept,
    output wire         csr_push_req,
    output wire [191:0] csr_push_desc,
    output wire         csr_enable,
    output reg          csr_srst_req,
    output wire [  3:0] cfg_dc_shift,
    output wire [  4:0] cfg_iq_step,
    output wire         cfg_iq_enable,
    output wire         cfg_iq_freeze,
    output wire         cfg_agc_enable,
    output wire [  4:0] cfg_agc_manual,
    output wire [  5:0] cfg_agc_target,
    output wire [  3:0] cfg_agc_hyst,
    output wire [  4:0] cfg_agc_min,
    output wire [  4:0] cfg_agc_max,
    output wire [  7:0] cfg_agc_latency,
    output wire [ 31:0] cfg_nco_inc,
    output wire [ 31:0] cfg_carrier_inc,
    output wire [  9:0] cfg_cell_id,
    output wire [  8:0] cfg_crb_offset,
    output wire [  5:0] cfg_window_adv,
    output wire [ 15:0] cfg_timing_d,
    output wire [ 63:0] cfg_origin,
    output wire [ 11:0] cfg_wake_lead,
    output wire [ 13:0] cfg_deadline,
    output wire [  1:0] cfg_ds_class,
    output wire [  1:0] cfg_snr_class,
    output wire [  7:0] cfg_llr_scale,
    output wire         cfg_gating,
    output wire [  7:0] cfg_search_threshold,
    output wire [  7:0] cfg_search_margin,
    output wire [  3:0] cfg_search_bursts,
    output wire [ 20:0] cfg_search_period,
    output wire         cfg_trk_freq,
    output wire         cfg_trk_sco,
    output wire         cfg_trk_timing,
    output wire         cfg_trk_ds_class,
    output wire         cfg_trk_record,
    output wire [ 23:0] cfg_trk_gains,
    output reg          csr_trk_clear,
    output wire         cfg_drx_enable,
    output wire [ 23:0] cfg_drx_sleep_lead,
    output wire [ 15:0] cfg_drx_lead_fe,
    output wire [ 15:0] cfg_drx_lead_fft,
    output wire [ 15:0] cfg_drx_lead_pss,
    output wire [ 15:0] cfg_drx_lead_trk
);

  `include "snp_defs.vh"
  `include "snp_regs.vh"

  localparam [31:0] CSR_WINDOW_WORD = SNP_ADV_MAX;
  localparam [31:0] CSR_DEPTH_WORD = SNP_QUEUE_DEPTH;
  localparam [5:0] CSR_WINDOW_MAX = CSR_WINDOW_WORD[5:0];
  localparam [3:0] CSR_QUEUE_FULL = CSR_DEPTH_WORD[3:0];

  // Field masks and reset values of the shadow registers
  localparam [31:0] CSR_TIMING_MASK = 32'h0000_FFFF;
  localparam [31:0] CSR_WINDOW_MASK = 32'h0000_003F;
  localparam [31:0] CSR_CELL_MASK = 32'h01FF_03FF;
  localparam [31:0] CSR_FE_CFG_MASK = 32'h0000_07FF;
  localparam [31:0] CSR_AGC_CFG_MASK = 32'h0F3F_1F01;
  localparam [31:0] CSR_AGC_LIMITS_MASK = 32'h00FF_1F1F;
  localparam [31:0] CSR_AGC_LIMITS_RESET = SNP_GAIN_MAX << SNP_AGC_MAX_LSB;
  localparam [31:0] CSR_CHEST_CFG_MASK = 32'h0000_0033;
  localparam [31:0] CSR_EQ_CFG_MASK = 32'h0000_00FF;

  // Access strobes
  wire csr_first;
  wire csr_push_first;
  wire csr_write;
  wire csr_read_first;

  // Always-clocked state
  reg [9:0] csr_status;
  reg [3:0] csr_irq_status;
  reg [31:0] csr_count_hi;
  reg csr_srst_pending;

  // Gated registers
  wire csr_enable_q;
  wire [3:0] csr_irq_mask;
  wire [31:0] csr_origin_lo;
  wire [31:0] csr_origin_hi;
  wire [31:0] csr_carrier_inc;
  wire [31:0] csr_wake_lead;
  wire [31:0] csr_deadline;
  wire csr_gating;
  wire [31:0] csr_search_cfg;
  wire [31:0] csr_search_period;
  wire [31:0] csr_trk_cfg;
  wire csr_drx_enable;
  wire [31:0] csr_drx_sleep;
  wire [31:0] csr_drx_lead0;
  wire [31:0] csr_drx_lead1;

  wire [31:0] csr_timing_pending;
  wire [31:0] csr_timing_active;
  wire [31:0] csr_window_pending;
  wire [31:0] csr_window_active;
  wire [31:0] csr_nco_pending;
  wire [31:0] csr_nco_active;
  wire [31:0] csr_cell_pending;
  wire [31:0] csr_cell_active;
  wire [31:0] csr_fe_pending;
  wire [31:0] csr_fe_active;
  wire [31:0] csr_agc_pending;
  wire [31:0] csr_agc_active;
  wire [31:0] csr_limits_pending;
  wire [31:0] csr_limits_active;
  wire [31:0] csr_chest_pending;
  wire [31:0] csr_chest_active;
  wire [31:0] csr_eq_pending;
  wire [31:0] csr_eq_active;
  wire csr_event_empty;
  wire [7:0] csr_event_word;
  wire [3:0] csr_event_count;
  wire csr_event_push;
  wire csr_event_drop;
  reg [31:0] csr_read_data;
  reg csr_mapped;

  // Measurement FIFO
  wire [5:0] csr_meas_count;
  wire [7:0] csr_meas_dropped;
  wire [127:0] csr_meas_head;
  wire csr_meas_write;
  wire csr_meas_drop;
  reg [15:0] csr_trk_error;

  // Register the word address in the setup phase, because apb_paddr fans out
  // to the whole read multiplexer. Every access has a setup cycle, and
  // apb_psel opens csr_gclk in it.
  reg [9:0] csr_word_addr;

  always @(posedge csr_gclk) begin
    if (apb_psel && !apb_penable) begin
      csr_word_addr <= apb_paddr[11:2];
    end
  end

  // Address decode
  wire csr_hit_ctrl = csr_word_addr == SNP_REG_CTRL[11:2];
  wire csr_hit_status = csr_word_addr == SNP_REG_STATUS[11:2];
  wire csr_hit_irq_status = csr_word_addr == SNP_REG_IRQ_STATUS[11:2];
  wire csr_hit_event = csr_word_addr == SNP_REG_EVENT[11:2];
  wire csr_hit_push = csr_word_addr == SNP_REG_PUSH[11:2];
  wire csr_hit_count_lo = csr_word_addr == SNP_REG_COUNT_LO[11:2];
  wire csr_hit_timing = csr_word_addr == SNP_REG_TIMING[11:2];
  wire csr_hit_window = csr_word_addr == SNP_REG_WINDOW[11:2];
  wire csr_hit_nco_inc = csr_word_addr == SNP_REG_NCO_INC[11:2];
  wire csr_hit_cell = csr_word_addr == SNP_REG_CELL[11:2];
  wire csr_hit_fe_cfg = csr_word_addr == SNP_REG_FE_CFG[11:2];
  wire csr_hit_agc_cfg = csr_word_addr == SNP_REG_AGC_CFG[11:2];
  wire csr_hit_agc_limits = csr_word_addr == SNP_REG_AGC_LIMITS[11:2];
  wire csr_hit_chest_cfg = csr_word_addr == SNP_REG_CHEST_CFG[11:2];
  wire csr_hit_eq_cfg = csr_word_addr == SNP_REG_EQ_CFG[11:2];
  wire csr_hit_trk_cfg = csr_word_addr == SNP_REG_TRK_CFG[11:2];
  wire csr_hit_meas3 = csr_word_addr == SNP_REG_MEAS3[11:2];

  // Access phase
  wire csr_srst_busy = csr_srst_pending || seq_srst || eq_closing;

  snp_csr_apb u_apb (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_pready     (apb_pready),
      .apb_pslverr    (apb_pslverr),
      .seq_gate_csr   (seq_gate_csr),
      .seq_gate_core  (seq_gate_core),
      .seq_push_ack   (seq_push_ack),
      .seq_push_status(seq_push_status),
      .csr_hit_push   (csr_hit_push),
      .csr_mapped     (csr_mapped),
      .csr_srst_busy  (csr_srst_busy),
      .csr_first      (csr_first),
      .csr_push_first (csr_push_first),
      .csr_push_req   (csr_push_req),
      .csr_write      (csr_write),
      .csr_read_first (csr_read_first)
  );

  // Read data, captured in the first cycle of the access
  always @(*) begin
    csr_mapped    = 1'b1;
    csr_read_data = 32'd0;
    case (csr_word_addr)
      SNP_REG_ID[11:2]: csr_read_data = SNP_ID_VALUE;
      SNP_REG_VERSION[11:2]: csr_read_data = SNP_VERSION_VALUE;
      SNP_REG_CTRL[11:2]: begin
        csr_read_data[SNP_CTRL_ENABLE_BIT]     = csr_enable_q;
        csr_read_data[SNP_CTRL_SOFT_RESET_BIT] = csr_srst_busy;
        csr_read_data[SNP_CTRL_BUSY_BIT]       = seq_busy || eq_closing;
      end
      SNP_REG_STATUS[11:2]: csr_read_data[SNP_STATUS_W-1:0] = csr_status;
      SNP_REG_IRQ_STATUS[11:2]: csr_read_data[SNP_IRQ_W-1:0] = csr_irq_status;
      SNP_REG_IRQ_MASK[11:2]: csr_read_data[SNP_IRQ_W-1:0] = csr_irq_mask;
      SNP_REG_QUEUE_STATUS[11:2]: begin
        csr_read_data[SNP_QS_COUNT_LSB+:4] = seq_queue_count;
        csr_read_data[SNP_QS_FULL_BIT]     = seq_queue_count == CSR_QUEUE_FULL;
        csr_read_data[SNP_QS_EMPTY_BIT]    = seq_queue_count == 4'd0;
        csr_read_data[SNP_QS_CTX_LSB+:3]   = seq_ctx_used;
        csr_read_data[SNP_QS_SLOTS_LSB+:2] = seq_slots;
      end
      SNP_REG_EVENT[11:2]: begin
        csr_read_data[SNP_EV_VALID_BIT] = !csr_event_empty;
        csr_read_data[SNP_EV_CODE_LSB+:SNP_EV_CODE_W] = csr_event_empty ? 4'd0 : csr_event_word[7:4];
        csr_read_data[SNP_EV_TAG_LSB+:SNP_D0_TAG_W] = csr_event_empty ? 4'd0 : csr_event_word[3:0];
      end
      SNP_REG_DESC0[11:2]: csr_read_data = csr_push_desc[0+:SNP_DESC_WORD_W];
      SNP_REG_DESC1[11:2]: csr_read_data = csr_push_desc[SNP_DESC_WORD_W+:SNP_DESC_WORD_W];
      SNP_REG_DESC2[11:2]: csr_read_data = csr_push_desc[2*SNP_DESC_WORD_W+:SNP_DESC_WORD_W];
      SNP_REG_DESC3[11:2]: csr_read_data = csr_push_desc[SNP_DESC_D3_LSB+:SNP_DESC_WORD_W];
      SNP_REG_DESC4[11:2]: csr_read_data = csr_push_desc[SNP_DESC_D4_LSB+:SNP_DESC_WORD_W];
      SNP_REG_DESC5[11:2]: csr_read_data = csr_push_desc[SNP_DESC_D5_LSB+:SNP_DESC_WORD_W];
      SNP_REG_PUSH[11:2]: csr_read_data = 32'd0;
      SNP_REG_COUNT_LO[11:2]: csr_read_data = seq_count[31:0];
      SNP_REG_COUNT_HI[11:2]: csr_read_data = csr_count_hi;
      SNP_REG_ORIGIN_LO[11:2]: csr_read_data = csr_origin_lo;
      SNP_REG_ORIGIN_HI[11:2]: csr_read_data = csr_origin_hi;
      SNP_REG_TIMING[11:2]: csr_read_data = csr_timing_pending;
      SNP_REG_WINDOW[11:2]: csr_read_data = csr_window_pending;
      SNP_REG_NCO_INC[11:2]: csr_read_data = csr_nco_pending;
      SNP_REG_CARRIER_INC[11:2]: csr_read_data = csr_carrier_inc;
      SNP_REG_CELL[11:2]: csr_read_data = csr_cell_pending;
      SNP_REG_FE_CFG[11:2]: csr_read_data = csr_fe_pending;
      SNP_REG_AGC_CFG[11:2]: csr_read_data = csr_agc_pending;
      SNP_REG_AGC_LIMITS[11:2]: csr_read_data = csr_limits_pending;
      SNP_REG_AGC_STATUS[11:2]: begin
        csr_read_data[SNP_AGC_GAIN_LSB+:SNP_GAIN_W]       = fe_gain;
        csr_read_data[SNP_AGC_LEVEL_LSB+:SNP_AGC_LEVEL_W] = fe_agc_level;
      end
      SNP_REG_WAKE_LEAD[11:2]: csr_read_data = csr_wake_lead;
      SNP_REG_DEADLINE[11:2]: csr_read_data = csr_deadline;
      SNP_REG_CHEST_CFG[11:2]: csr_read_data = csr_chest_pending;
      SNP_REG_EQ_CFG[11:2]: csr_read_data = csr_eq_pending;
      SNP_REG_GATE_CFG[11:2]: csr_read_data[SNP_GATE_ENABLE_BIT] = csr_gating;
      SNP_REG_SEARCH_CFG[11:2]: csr_read_data = csr_search_cfg;
      SNP_REG_SEARCH_PERIOD[11:2]: csr_read_data = csr_search_period;
      SNP_REG_SEARCH_STATUS[11:2]: csr_read_data[13:0] = seq_search_status;
      SNP_REG_TRK_CFG[11:2]: csr_read_data = csr_trk_cfg;
      SNP_REG_TRK_FREQ[11:2]: csr_read_data = seq_trk_freq;
      SNP_REG_TRK_SCO[11:2]: csr_read_data = seq_trk_sco;
      SNP_REG_TRK_TIMING[11:2]: csr_read_data = {csr_trk_error, seq_trk_g};
      SNP_REG_MEAS_STATUS[11:2]: begin
        csr_read_data[SNP_MS_COUNT_LSB+:SNP_MS_COUNT_W]     = csr_meas_count;
        csr_read_data[SNP_MS_DROPPED_LSB+:SNP_MS_DROPPED_W] = csr_meas_dropped;
      end
      SNP_REG_MEAS0[11:2]: csr_read_data = csr_meas_head[31:0];
      SNP_REG_MEAS1[11:2]: csr_read_data = csr_meas_head[63:32];
      SNP_REG_MEAS2[11:2]: csr_read_data = csr_meas_head[95:64];
      SNP_REG_MEAS3[11:2]: csr_read_data = csr_meas_head[127:96];
      SNP_REG_DRX_CFG[11:2]: csr_read_data[SNP_DRX_ENABLE_BIT] = csr_drx_enable;
      SNP_REG_DRX_SLEEP[11:2]: csr_read_data = csr_drx_sleep;
      SNP_REG_DRX_LEAD0[11:2]: csr_read_data = csr_drx_lead0;
      SNP_REG_DRX_LEAD1[11:2]: csr_read_data = csr_drx_lead1;
      SNP_REG_DRX_STATUS[11:2]: csr_read_data[SNP_DRX_ASLEEP_BIT] = seq_asleep;
      SNP_REG_DRX_SLEPT[11:2]: csr_read_data = seq_drx_slept;
      default: csr_mapped = 1'b0;
    endcase
  end

  wire csr_read_clk;

  snp_clk_gate u_gate_read (
      .clk    (clk),
      .en     (csr_first),
      .test_en(test_en),
      .gclk   (csr_read_clk)
  );

  always @(posedge csr_read_clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_prdata <= 32'd0;
    end else begin
      apb_prdata <= apb_pwrite ? 32'd0 : csr_read_data;
    end
  end

  // Snapshot the upper count on a COUNT_LO read
  wire csr_count_hi_load = csr_read_first && csr_hit_count_lo;
  wire csr_count_hi_clk;

  snp_clk_gate u_gate_count_hi (
      .clk    (clk),
      .en     (csr_count_hi_load),
      .test_en(test_en),
      .gclk   (csr_count_hi_clk)
  );

  always @(posedge csr_count_hi_clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_count_hi <= 32'd0;
    end else begin
      csr_count_hi <= seq_count[63:32];
    end
  end

  // Event FIFO
  snp_csr_event u_event (
      .clk            (clk),
      .rst_n          (rst_n),
      .test_en        (test_en),
      .cfg_gating     (csr_gating),
      .seq_event_valid(seq_event_valid),
      .seq_event_code (seq_event_code),
      .seq_event_tag  (seq_event_tag),
      .csr_event_read (csr_read_first && csr_hit_event),
      .csr_event_empty(csr_event_empty),
      .csr_event_word (csr_event_word),
      .csr_event_count(csr_event_count),
      .csr_event_push (csr_event_push),
      .csr_event_drop (csr_event_drop)
  );

  // Status and interrupt bits, a set wins over a clear in the same cycle
  wire [9:0] csr_status_set = seq_status_set |
      ({9'd0, csr_event_drop} << SNP_ST_EVENT_OVERFLOW_BIT) |
      ({9'd0, csr_meas_drop} << SNP_ST_MEAS_OVERFLOW_BIT);
  wire       csr_event_done = seq_event_valid && seq_event_irq &&
      (seq_event_code == SNP_EV_DONE || seq_event_code == SNP_EV_DONE_FLAGGED);
  wire       csr_event_reject = seq_event_valid &&
      (seq_event_code == SNP_EV_LATE || seq_event_code == SNP_EV_NO_BANK);
  wire [3:0] csr_irq_set;
  assign csr_irq_set[SNP_IRQ_JOB_DONE_BIT]   = csr_event_done;
  assign csr_irq_set[SNP_IRQ_JOB_REJECT_BIT] = csr_event_reject;
  assign csr_irq_set[SNP_IRQ_OVERRUN_BIT]    = seq_status_set[SNP_ST_FFT_OVERRUN_BIT];
  assign csr_irq_set[SNP_IRQ_MEAS_BIT]       = csr_meas_write || csr_meas_drop;
  wire [9:0] csr_status_clear = csr_write && csr_hit_status ? apb_pwdata[9:0] : 10'd0;
  wire [3:0] csr_irq_clear = csr_write && csr_hit_irq_status ? apb_pwdata[3:0] : 4'd0;

  // Clock the status bits only when one is set or cleared, or irq follows
  wire csr_irq_next = (csr_irq_status & csr_irq_mask) != 4'd0;
  wire csr_status_load = csr_status_set != 10'd0 || csr_irq_set != 4'd0 || csr_write ||
      irq != csr_irq_next;
  wire csr_status_clk;

  snp_clk_gate u_gate_status (
      .clk    (clk),
      .en     (csr_status_load),
      .test_en(test_en),
      .gclk   (csr_status_clk)
  );

  always @(posedge csr_status_clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_status     <= 10'd0;
      csr_irq_status <= 4'd0;
      irq            <= 1'b0;
    end else begin
      csr_status     <= (csr_status & ~csr_status_clear) | csr_status_set;
      csr_irq_status <= (csr_irq_status & ~csr_irq_clear) | csr_irq_set;
      irq            <= csr_irq_next;
    end
  end

  // Start a soft reset and hold its flag until the sequencer takes it
  wire csr_srst_start = csr_write && csr_hit_ctrl && apb_pstrb[0] &&
      apb_pwdata[SNP_CTRL_SOFT_RESET_BIT] && !csr_srst_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_srst_req     <= 1'b0;
      csr_srst_pending <= 1'b0;
    end else begin
      csr_srst_req <= csr_srst_start;
      if (csr_srst_start) begin
        csr_srst_pending <= 1'b1;
      end else if (seq_srst) begin
        csr_srst_pending <= 1'b0;
      end
    end
  end

  // Plain registers and descriptor staging
  snp_csr_regs u_regs (
      .csr_gclk         (csr_gclk),
      .rst_n            (rst_n),
      .test_en          (test_en),
      .seq_srst         (seq_srst),
      .csr_write        (csr_write),
      .csr_word_addr    (csr_word_addr),
      .apb_pwdata       (apb_pwdata),
      .apb_pstrb        (apb_pstrb),
      .csr_enable_q     (csr_enable_q),
      .csr_irq_mask     (csr_irq_mask),
      .csr_origin_lo    (csr_origin_lo),
      .csr_origin_hi    (csr_origin_hi),
      .csr_carrier_inc  (csr_carrier_inc),
      .csr_wake_lead    (csr_wake_lead),
      .csr_deadline     (csr_deadline),
      .csr_gating       (csr_gating),
      .csr_search_cfg   (csr_search_cfg),
      .csr_search_period(csr_search_period),
      .csr_trk_cfg      (csr_trk_cfg),
      .csr_drx_enable   (csr_drx_enable),
      .csr_drx_sleep    (csr_drx_sleep),
      .csr_drx_lead0    (csr_drx_lead0),
      .csr_drx_lead1    (csr_drx_lead1),
      .csr_push_desc    (csr_push_desc)
  );

  // Pulse the loop clear on a write of TRK_CFG.CLEAR
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_trk_clear <= 1'b0;
    end else begin
      csr_trk_clear <= csr_write && csr_hit_trk_cfg && apb_pstrb[0] &&
          apb_pwdata[SNP_TRK_CLEAR_BIT];
    end
  end

  // Keep the timing error of the last tracking record
  wire csr_trk_error_clk;

  snp_clk_gate u_gate_trk_error (
      .clk    (clk),
      .en     (trk_rec_valid),
      .test_en(test_en),
      .gclk   (csr_trk_error_clk)
  );

  always @(posedge csr_trk_error_clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_trk_error <= 16'd0;
    end else begin
      csr_trk_error <= trk_rec_data[96+:16];
    end
  end

  snp_csr_meas u_meas (
      .clk             (clk),
      .rst_n           (rst_n),
      .test_en         (test_en),
      .sss_meas_valid  (sss_meas_valid),
      .sss_meas_data   (sss_meas_data),
      .trk_rec_valid   (trk_rec_valid),
      .trk_rec_data    (trk_rec_data),
      .csr_meas_pop    (csr_read_first && csr_hit_meas3),
      .csr_meas_clear  (csr_status_clear[SNP_ST_MEAS_OVERFLOW_BIT]),
      .csr_meas_head   (csr_meas_head),
      .csr_meas_count  (csr_meas_count),
      .csr_meas_dropped(csr_meas_dropped),
      .csr_meas_write  (csr_meas_write),
      .csr_meas_drop   (csr_meas_drop)
  );

  // Shadow registers
  wire csr_direct = !csr_enable_q;

  // Clamp the window advance before it is stored
  wire [31:0] csr_window_wdata = {
    apb_pwdata[31:6], apb_pwdata[5:0] > CSR_WINDOW_MAX ? CSR_WINDOW_MAX : apb_pwdata[5:0]
  };

  snp_csr_shadow #(
      .FIELD_MASK (CSR_TIMING_MASK),
      .RESET_VALUE(32'd0)
  ) u_timing (
      .clk             (csr_gclk),
      .rst_n           (rst_n),
      .test_en         (test_en),
      .csr_write       (csr_write && csr_hit_timing),
      .csr_write_data  (apb_pwdata),
      .csr_write_strobe(apb_pstrb),
      .csr_direct      (csr_direct),
      .csr_commit      (seq_commit),
      .csr_pending     (csr_timing_pending),
      .csr_active      (csr_timing_active)
  );

  snp_csr_shadow #(
      .FIELD_MASK (CSR_WINDOW_MASK),
      .RESET_VALUE(32'd0)
  ) u_window (
      .clk             (csr_gclk),
      .rst_n           (rst_n),
      .test_en         (test_en),
      .csr_write       (csr_write && csr_hit_window),
      .csr_write_data  (csr_window_wdata),
      .csr_write_strobe(apb_pstrb),
      .csr_direct      (csr_direct),
      .csr_commit      (seq_commit),
      .csr_pending     (csr_window_pending),
      .csr_active      (csr_window_active)
  );

  snp_csr_shadow #(
      .FIELD_MASK (32'hFFFF_FFFF),
      .RESET_VALUE(32'd0)
  ) u_nco (
      .clk             (csr_gclk),
      .rst_n           (rst_n),
      .test_en         (test_en),
      .csr_write       (csr_write && csr_hit_nco_inc),
      .csr_write_data  (apb_pwdata),
      .csr_write_strobe(apb_pstrb),
      .csr_direct      (csr_direct),
      .csr_commit      (seq_commit),
      .csr_pending     (csr_nco_pending),
      .csr_active      (csr_nco_active)
  );

  snp_csr_shadow #(
      .FIELD_MASK (CSR_CELL_MASK),
      .RESET_VALUE(32'd0)
  ) u_cell (
      .clk             (csr_gclk),
      .rst_n           (rst_n),
      .test_en         (test_en),
      .csr_write       (csr_write && csr_hit_cell),
      .csr_write_data  (apb_pwdata),
      .csr_write_strobe(apb_pstrb),
      .csr_direct      (csr_direct),
      .csr_commit      (seq_commit),
      .csr_pending     (csr_cell_pending),
      .csr_active      (csr_cell_active)
  );

  snp_csr_shadow #(
      .FIELD_MASK (CSR_FE_CFG_MASK),
      .RESET_VALUE(32'd0)
  ) u_fe_cfg (
      .clk             (csr_gclk),
      .rst_n           (rst_n),
      .test_en         (test_en),
      .csr_write       (csr_write && csr_hit_fe_cfg),
      .csr_write_data  (apb_pwdata),
      .csr_write_strobe(apb_pstrb),
      .csr_direct      (csr_direct),
      .csr_commit      (seq_commit),
      .csr_pending     (csr_fe_pending),
      .csr_active      (csr_fe_active)
  );

  snp_csr_shadow #(
      .FIELD_MASK (CSR_AGC_CFG_MASK),
      .RESET_VALUE(32'd0)
  ) u_agc_cfg (
      .clk             (csr_gclk),
      .rst_n           (rst_n),
      .test_en         (test_en),
      .csr_write       (csr_write && csr_hit_agc_cfg),
      .csr_write_data  (apb_pwdata),
      .csr_write_strobe(apb_pstrb),
      .csr_direct      (csr_direct),
      .csr_commit      (seq_commit),
      .csr_pending     (csr_agc_pending),
      .csr_active      (csr_agc_active)
  );

  snp_csr_shadow #(
      .FIELD_MASK (CSR_AGC_LIMITS_MASK),
      .RESET_VALUE(CSR_AGC_LIMITS_RESET)
  ) u_agc_limits (
      .clk             (csr_gclk),
      .rst_n           (rst_n),
      .test_en         (test_en),
      .csr_write       (csr_write && csr_hit_agc_limits),
      .csr_write_data  (apb_pwdata),
      .csr_write_strobe(apb_pstrb),
      .csr_direct      (csr_direct),
      .csr_commit      (seq_commit),
      .csr_pending     (csr_limits_pending),
      .csr_active      (csr_limits_active)
  );

  snp_csr_shadow #(
      .FIELD_MASK (CSR_CHEST_CFG_MASK),
      .RESET_VALUE(32'd0)
  ) u_chest_cfg (
      .clk             (csr_gclk),
      .rst_n           (rst_n),
      .test_en         (test_en),
      .csr_write       (csr_write && csr_hit_chest_cfg),
      .csr_write_data  (apb_pwdata),
      .csr_write_strobe(apb_pstrb),
      .csr_direct      (csr_direct),
      .csr_commit      (seq_commit),
      .csr_pending     (csr_chest_pending),
      .csr_active      (csr_chest_active)
  );

  snp_csr_shadow #(
      .FIELD_MASK (CSR_EQ_CFG_MASK),
      .RESET_VALUE(32'd0)
  ) u_eq_cfg (
      .clk             (csr_gclk),
      .rst_n           (rst_n),
      .test_en         (test_en),
      .csr_write       (csr_write && csr_hit_eq_cfg),
      .csr_write_data  (apb_pwdata),
      .csr_write_strobe(apb_pstrb),
      .csr_direct      (csr_direct),
      .csr_commit      (seq_commit),
      .csr_pending     (csr_eq_pending),
      .csr_active      (csr_eq_active)
  );

  // The NCO sum in snp_seq registers its increment in the commit cycle, so
  // it takes the pending copy there to change in step with the active one.
  // A direct write, made only while the block is disabled, arrives a cycle
  // after the active copy.
  assign cfg_nco_inc          = seq_commit ? csr_nco_pending : csr_nco_active;

  // Configuration nets
  assign csr_enable           = csr_enable_q;
  assign cfg_timing_d         = csr_timing_active[15:0];
  assign cfg_window_adv       = csr_window_active[SNP_ADV_W-1:0];
  assign cfg_carrier_inc      = csr_carrier_inc;
  assign cfg_cell_id          = csr_cell_active[SNP_CELL_ID_LSB+:SNP_CELL_ID_W];
  assign cfg_crb_offset       = csr_cell_active[SNP_CELL_CRB_LSB+:SNP_CELL_CRB_W];
  assign cfg_dc_shift         = csr_fe_active[SNP_FE_DC_SHIFT_LSB+:SNP_FE_DC_SHIFT_W];
  assign cfg_iq_step          = csr_fe_active[SNP_FE_IQ_STEP_LSB+:SNP_FE_IQ_STEP_W];
  assign cfg_iq_enable        = csr_fe_active[SNP_FE_IQ_ENABLE_BIT];
  assign cfg_iq_freeze        = csr_fe_active[SNP_FE_IQ_FREEZE_BIT];
  assign cfg_agc_enable       = csr_agc_active[SNP_AGC_ENABLE_BIT];
  assign cfg_agc_manual       = csr_agc_active[SNP_AGC_MANUAL_LSB+:SNP_GAIN_W];
  assign cfg_agc_target       = csr_agc_active[SNP_AGC_TARGET_LSB+:SNP_AGC_TARGET_W];
  assign cfg_agc_hyst         = csr_agc_active[SNP_AGC_HYST_LSB+:SNP_AGC_HYST_W];
  assign cfg_agc_min          = csr_limits_active[SNP_AGC_MIN_LSB+:SNP_GAIN_W];
  assign cfg_agc_max          = csr_limits_active[SNP_AGC_MAX_LSB+:SNP_GAIN_W];
  assign cfg_agc_latency      = csr_limits_active[SNP_AGC_LATENCY_LSB+:SNP_AGC_LATENCY_W];
  assign cfg_origin           = {csr_origin_hi, csr_origin_lo};
  assign cfg_wake_lead        = csr_wake_lead[SNP_LEAD_W-1:0];
  assign cfg_deadline         = csr_deadline[SNP_DEADLINE_W-1:0];
  assign cfg_ds_class         = csr_chest_active[SNP_CHEST_DS_CLASS_LSB+:2];
  assign cfg_snr_class        = csr_chest_active[SNP_CHEST_SNR_CLASS_LSB+:2];
  assign cfg_llr_scale        = csr_eq_active[SNP_EQ_LLR_SCALE_LSB+:SNP_EQ_LLR_SCALE_W];
  assign cfg_gating           = csr_gating;
  assign cfg_search_threshold = csr_search_cfg[SNP_SEARCH_THRESHOLD_LSB+:SNP_SEARCH_THRESHOLD_W];
  assign cfg_search_margin    = csr_search_cfg[SNP_SEARCH_MARGIN_LSB+:SNP_SEARCH_MARGIN_W];
  assign cfg_search_bursts    = csr_search_cfg[SNP_SEARCH_BURSTS_LSB+:SNP_SEARCH_BURSTS_W];
  assign cfg_search_period    = csr_search_period[SNP_SEARCH_PERIOD_W-1:0];
  assign cfg_trk_freq         = csr_trk_cfg[SNP_TRK_FREQ_BIT];
  assign cfg_trk_sco          = csr_trk_cfg[SNP_TRK_SCO_BIT];
  assign cfg_trk_timing       = csr_trk_cfg[SNP_TRK_TIMING_BIT];
  assign cfg_trk_ds_class     = csr_trk_cfg[SNP_TRK_DS_CLASS_BIT];
  assign cfg_trk_record       = csr_trk_cfg[SNP_TRK_RECORD_BIT];
  assign cfg_trk_gains        = csr_trk_cfg[SNP_TRK_GAINS_LSB+:SNP_TRK_GAINS_W];
  assign cfg_drx_enable       = csr_drx_enable;
  assign cfg_drx_sleep_lead   = csr_drx_sleep[SNP_DRX_SLEEP_LEAD_W-1:0];
  assign cfg_drx_lead_fe      = csr_drx_lead0[SNP_DRX_LEAD_LOW_LSB+:SNP_DRX_LEAD_W];
  assign cfg_drx_lead_fft     = csr_drx_lead0[SNP_DRX_LEAD_HIGH_LSB+:SNP_DRX_LEAD_W];
  assign cfg_drx_lead_pss     = csr_drx_lead1[SNP_DRX_LEAD_LOW_LSB+:SNP_DRX_LEAD_W];
  assign cfg_drx_lead_trk     = csr_drx_lead1[SNP_DRX_LEAD_HIGH_LSB+:SNP_DRX_LEAD_W];

endmodule

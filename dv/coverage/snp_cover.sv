// Test plan cover points

module snp_cover (
    input logic         clk,
    input logic         rst_n,
    input logic         seq_job_valid,
    input logic         seq_job_bank,
    input logic         seq_job_late,
    input logic [191:0] seq_job_desc,
    input logic [  1:0] seq_slots,
    input logic         seq_srst,
    input logic [  9:0] seq_status_set,
    input logic         seq_event_valid,
    input logic [  3:0] seq_event_code,
    input logic         axis_tvalid,
    input logic         axis_tready,
    input logic [  3:0] axis_tid,
    input logic         fe_land,
    input logic [ 15:0] out_open,
    input logic         csr_push_first,
    input logic         csr_srst_busy,
    input logic [  3:0] csr_event_count,
    input logic         seq_search_burst,
    input logic         pss_replace,
    input logic         sss_meas_valid,
    input logic [127:0] sss_meas_data,
    input logic         trk_meas_valid,
    input logic         trk_meas_freq,
    input logic         trk_meas_sco,
    input logic         trk_meas_timing,
    input logic         csr_meas_drop
);

  `include "snp_defs.vh"
  `include "snp_regs.vh"

  localparam integer STALL_COVER = 1000;

  // Dispatched descriptor fields
  wire [ 1:0] job_type = seq_job_desc[SNP_D0_TYPE_LSB+:SNP_D0_TYPE_W];
  wire [ 3:0] job_tag = seq_job_desc[SNP_D0_TAG_LSB+:SNP_D0_TAG_W];
  wire [ 1:0] job_mod = seq_job_desc[SNP_D0_MOD_LSB+:SNP_D0_MOD_W];
  wire        job_layers = seq_job_desc[SNP_D0_LAYERS_BIT];
  wire        job_doppler = seq_job_desc[SNP_D0_DOPPLER_BIT];
  wire [ 3:0] job_start = seq_job_desc[SNP_D0_START_SYM_LSB+:4];
  wire [ 3:0] job_count = seq_job_desc[SNP_D0_NUM_SYM_LSB+:4];
  wire [63:0] job_t = seq_job_desc[32+:64];
  wire        job_dmrs_type = seq_job_desc[96+SNP_D3_DMRS_TYPE_BIT];
  wire        job_double = seq_job_desc[96+SNP_D3_DOUBLE_BIT];
  wire [13:0] job_dmrs_pos = seq_job_desc[128+SNP_D4_DMRS_POS_LSB+:14];
  wire        pdsch_go = seq_job_valid && job_type == SNP_JOB_PDSCH;

  // Count DMRS symbols inside the job
  wire [13:0] job_syms = 14'((15'd1 << job_count) - 15'd1) << job_start;
  wire [ 2:0] dmrs_positions = 3'($countones(job_dmrs_pos & job_syms));
  wire [ 3:0] dmrs_symbols = job_double ? {dmrs_positions, 1'b0} : {1'b0, dmrs_positions};

  // Remember modulation and layers per tag
  logic [2:0] tag_shape [16];
  always_ff @(posedge clk) begin
    if (seq_job_valid) tag_shape[job_tag] <= {job_mod, job_layers};
  end

  wire       beat = axis_tvalid && axis_tready;
  wire [2:0] beat_shape = tag_shape[axis_tid];

  // Track job types per slot by bank
  logic [63:0] bank_t     [2];
  logic [ 1:0] bank_pdcch;
  logic [ 1:0] bank_pdsch;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_pdcch <= 2'b00;
      bank_pdsch <= 2'b00;
    end else if (seq_job_valid) begin
      bank_t[seq_job_bank] <= job_t;
      if (bank_t[seq_job_bank] != job_t) begin
        bank_pdcch[seq_job_bank] <= job_type == SNP_JOB_PDCCH;
        bank_pdsch[seq_job_bank] <= job_type == SNP_JOB_PDSCH;
      end else begin
        bank_pdcch[seq_job_bank] <= bank_pdcch[seq_job_bank] || job_type == SNP_JOB_PDCCH;
        bank_pdsch[seq_job_bank] <= bank_pdsch[seq_job_bank] || job_type == SNP_JOB_PDSCH;
      end
    end
  end

  // Count consecutive stalled cycles
  logic [10:0] stall_cycles;
  logic        srst_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_cycles <= 11'd0;
      srst_q       <= 1'b0;
    end else begin
      srst_q <= seq_srst;
      if (axis_tvalid && !axis_tready) begin
        if (stall_cycles != 11'h7FF) stall_cycles <= stall_cycles + 11'd1;
      end else begin
        stall_cycles <= 11'd0;
      end
    end
  end

  wire srst_start = seq_srst && !srst_q;

  // Modulation and layers on output beats
  c_beat_qpsk_1 :
  cover property (@(posedge clk) disable iff (!rst_n) beat && beat_shape == {SNP_MOD_QPSK, 1'b0});
  c_beat_qpsk_2 :
  cover property (@(posedge clk) disable iff (!rst_n) beat && beat_shape == {SNP_MOD_QPSK, 1'b1});
  c_beat_16qam_1 :
  cover property (@(posedge clk) disable iff (!rst_n) beat && beat_shape == {SNP_MOD_16QAM, 1'b0});
  c_beat_16qam_2 :
  cover property (@(posedge clk) disable iff (!rst_n) beat && beat_shape == {SNP_MOD_16QAM, 1'b1});
  c_beat_64qam_1 :
  cover property (@(posedge clk) disable iff (!rst_n) beat && beat_shape == {SNP_MOD_64QAM, 1'b0});
  c_beat_64qam_2 :
  cover property (@(posedge clk) disable iff (!rst_n) beat && beat_shape == {SNP_MOD_64QAM, 1'b1});
  c_beat_256qam_1 :
  cover property (@(posedge clk) disable iff (!rst_n) beat && beat_shape == {SNP_MOD_256QAM, 1'b0});
  c_beat_256qam_2 :
  cover property (@(posedge clk) disable iff (!rst_n) beat && beat_shape == {SNP_MOD_256QAM, 1'b1});

  // DMRS patterns and Doppler classes of dispatched PDSCH jobs
  c_dmrs_type1 :
  cover property (@(posedge clk) disable iff (!rst_n) pdsch_go && !job_dmrs_type);
  c_dmrs_type2 :
  cover property (@(posedge clk) disable iff (!rst_n) pdsch_go && job_dmrs_type);
  c_dmrs_single :
  cover property (@(posedge clk) disable iff (!rst_n) pdsch_go && !job_double);
  c_dmrs_double :
  cover property (@(posedge clk) disable iff (!rst_n) pdsch_go && job_double);
  c_dmrs_symbols_1 :
  cover property (@(posedge clk) disable iff (!rst_n) pdsch_go && dmrs_symbols == 4'd1);
  c_dmrs_symbols_2 :
  cover property (@(posedge clk) disable iff (!rst_n) pdsch_go && dmrs_symbols == 4'd2);
  c_dmrs_symbols_3 :
  cover property (@(posedge clk) disable iff (!rst_n) pdsch_go && dmrs_symbols == 4'd3);
  c_dmrs_symbols_4 :
  cover property (@(posedge clk) disable iff (!rst_n) pdsch_go && dmrs_symbols == 4'd4);
  c_doppler_average :
  cover property (@(posedge clk) disable iff (!rst_n) pdsch_go && job_doppler == SNP_DOPPLER_AVERAGE);
  c_doppler_interpolate :
  cover property (@(posedge clk) disable iff (!rst_n)
      pdsch_go && job_doppler == SNP_DOPPLER_INTERPOLATE);

  // Slots and jobs
  c_pdcch_pdsch_slot :
  cover property (@(posedge clk) disable iff (!rst_n) |(bank_pdcch & bank_pdsch));
  c_late_pdsch_join :
  cover property (@(posedge clk) disable iff (!rst_n) seq_job_valid && seq_job_late);
  c_two_slots :
  cover property (@(posedge clk) disable iff (!rst_n) seq_slots[1]);

  // PUSH errors
  c_push_full :
  cover property (@(posedge clk) disable iff (!rst_n) seq_status_set[SNP_ST_PUSH_FULL_BIT]);
  c_push_malformed :
  cover property (@(posedge clk) disable iff (!rst_n) seq_status_set[SNP_ST_PUSH_MALFORMED_BIT]);
  c_push_order :
  cover property (@(posedge clk) disable iff (!rst_n) seq_status_set[SNP_ST_PUSH_ORDER_BIT]);
  c_push_soft_reset :
  cover property (@(posedge clk) disable iff (!rst_n) csr_push_first && csr_srst_busy);

  // Rejections and errors
  c_reject_late :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_event_valid && seq_event_code == SNP_EV_LATE);
  c_reject_no_bank :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_event_valid && seq_event_code == SNP_EV_NO_BANK);
  c_fft_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) seq_status_set[SNP_ST_FFT_OVERRUN_BIT]);
  c_strobe_gap :
  cover property (@(posedge clk) disable iff (!rst_n) seq_status_set[SNP_ST_STROBE_GAP_BIT]);
  c_event_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) csr_event_count == 4'(SNP_EVENT_DEPTH));

  // Soft reset, gain and back-pressure
  c_srst_open_packet :
  cover property (@(posedge clk) disable iff (!rst_n) srst_start && |out_open);
  c_srst_no_packet :
  cover property (@(posedge clk) disable iff (!rst_n) srst_start && !(|out_open));
  c_gain_landing :
  cover property (@(posedge clk) disable iff (!rst_n) fe_land);
  c_long_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) stall_cycles == 11'(STALL_COVER + 1));

  // Search, SSB jobs and tracking
  c_search_burst :
  cover property (@(posedge clk) disable iff (!rst_n) seq_search_burst);
  c_pss_replace :
  cover property (@(posedge clk) disable iff (!rst_n) pss_replace);
  c_ssb_record :
  cover property (@(posedge clk) disable iff (!rst_n)
      sss_meas_valid && sss_meas_data[SNP_MEAS_TYPE_LSB+:SNP_MEAS_TYPE_W] == SNP_MEAS_SSB);
  c_trk_report_freq :
  cover property (@(posedge clk) disable iff (!rst_n) trk_meas_valid && trk_meas_freq);
  c_trk_report_sco :
  cover property (@(posedge clk) disable iff (!rst_n) trk_meas_valid && trk_meas_sco);
  c_trk_report_timing :
  cover property (@(posedge clk) disable iff (!rst_n) trk_meas_valid && trk_meas_timing);
  c_meas_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) csr_meas_drop);

endmodule

bind snp_top snp_cover u_snp_cover (
    .clk             (clk),
    .rst_n           (top_rst_n),
    .seq_job_valid   (seq_job_valid),
    .seq_job_bank    (seq_job_bank),
    .seq_job_late    (seq_job_late),
    .seq_job_desc    (seq_job_desc),
    .seq_slots       (seq_slots),
    .seq_srst        (seq_srst),
    .seq_status_set  (seq_status_set),
    .seq_event_valid (seq_event_valid),
    .seq_event_code  (seq_event_code),
    .axis_tvalid     (axis_tvalid),
    .axis_tready     (axis_tready),
    .axis_tid        (axis_tid),
    .fe_land         (u_fe.fe_land),
    .out_open        (u_eq.u_out.out_open),
    .csr_push_first  (u_csr.csr_push_first),
    .csr_srst_busy   (u_csr.csr_srst_busy),
    .csr_event_count (u_csr.csr_event_count),
    .seq_search_burst(seq_search_burst),
    .pss_replace     (u_pss.u_table.u_merge.pss_replace),
    .sss_meas_valid  (sss_meas_valid),
    .sss_meas_data   (sss_meas_data),
    .trk_meas_valid  (trk_meas_valid),
    .trk_meas_freq   (trk_meas_freq),
    .trk_meas_sco    (trk_meas_sco),
    .trk_meas_timing (trk_meas_timing),
    .csr_meas_drop   (u_csr.csr_meas_drop)
);

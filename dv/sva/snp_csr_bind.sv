// Checker binds for the register file

bind snp_csr snp_csr_sva u_snp_csr_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .apb_psel       (apb_psel),
    .apb_penable    (apb_penable),
    .apb_pready     (apb_pready),
    .apb_pslverr    (apb_pslverr),
    .irq            (irq),
    .csr_irq_status (csr_irq_status),
    .csr_irq_mask   (csr_irq_mask),
    .csr_push_req   (csr_push_req),
    .seq_push_ack   (seq_push_ack),
    .seq_event_valid(seq_event_valid),
    .csr_event_push (csr_event_push),
    .csr_event_drop (csr_event_drop),
    .seq_srst       (seq_srst),
    .csr_srst_req   (csr_srst_req),
    .seq_gate_csr   (seq_gate_csr),
    .seq_gate_core  (seq_gate_core)
);

bind snp_csr_meas snp_csr_meas_sva u_snp_csr_meas_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .sss_meas_valid  (sss_meas_valid),
    .trk_rec_valid   (trk_rec_valid),
    .csr_trk_held    (csr_trk_held),
    .csr_meas_fill   (csr_meas_fill),
    .csr_meas_write  (csr_meas_write),
    .csr_meas_drop   (csr_meas_drop),
    .csr_meas_head_ok(csr_meas_head_ok)
);

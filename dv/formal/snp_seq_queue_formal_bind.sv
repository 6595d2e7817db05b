// Formal checker binds for the job queue

bind snp_seq_queue snp_seq_queue_sva u_snp_seq_queue_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .seq_clear        (seq_clear),
    .csr_push_req     (csr_push_req),
    .csr_push_desc    (csr_push_desc),
    .seq_queue_pop    (seq_queue_pop),
    .seq_push_ack     (seq_push_ack),
    .seq_push_status  (seq_push_status),
    .seq_late_valid   (seq_late_valid),
    .seq_head_valid   (seq_head_valid),
    .seq_head_desc    (seq_head_desc),
    .seq_queue_count  (seq_queue_count),
    .seq_queue_head   (seq_queue_head),
    .seq_queue_tail   (seq_queue_tail),
    .seq_enqueue      (seq_enqueue),
    .seq_queue_gate_en(seq_queue_gate_en),
    .seq_queue_entry  (seq_queue_entry)
);

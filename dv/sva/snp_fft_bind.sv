// Checker bind for snp_fft

bind snp_fft snp_fft_sva u_snp_fft_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .seq_srst              (seq_srst),
    .fe_buf_we             (fe_buf_we),
    .seq_buf_sleep         (seq_buf_sleep),
    .seq_fft_req_valid     (seq_fft_req_valid),
    .fft_req_ready         (fft_req_ready),
    .seq_fft_req_start     (seq_fft_req_start),
    .seq_fft_req_bank      (seq_fft_req_bank),
    .seq_fft_req_sym       (seq_fft_req_sym),
    .seq_fft_req_gain      (seq_fft_req_gain),
    .seq_fft_req_shift0    (seq_fft_req_shift0),
    .seq_fft_req_shift1    (seq_fft_req_shift1),
    .seq_fft_req_adv       (seq_fft_req_adv),
    .seq_fft_req_search    (seq_fft_req_search),
    .seq_fft_req_late      (seq_fft_req_late),
    .seq_fft_req_rot_inc   (seq_fft_req_rot_inc),
    .seq_fft_req_rot_offset(seq_fft_req_rot_offset),
    .chest_ifft_valid      (chest_ifft_valid),
    .fft_ifft_ready        (fft_ifft_ready),
    .chest_ifft_data       (chest_ifft_data),
    .chest_ifft_last       (chest_ifft_last),
    .fft_out_valid         (fft_out_valid),
    .fft_out_bin           (fft_out_bin),
    .fft_out_ant           (fft_out_ant),
    .fft_out_re            (fft_out_re),
    .fft_out_im            (fft_out_im),
    .fft_out_exp           (fft_out_exp),
    .fft_out_overrun       (fft_out_overrun),
    .fft_out_inverse       (fft_out_inverse),
    .fft_out_last          (fft_out_last),
    .fft_done_valid        (fft_done_valid),
    .fft_done_overrun      (fft_done_overrun),
    .fft_done_search       (fft_done_search),
    .fft_cp_valid          (fft_cp_valid),
    .fft_idle              (fft_idle),
    .buffer_read           (u_sched.fft_read_grant),
    .scale_push            (fft_shift_push),
    .scale_full            (u_out.out_scales_full),
    .scale_empty           (u_out.out_scales_empty),
    .scale_need            (u_out.out_emit || u_out.out_meta_pop)
);

bind snp_fft_delay snp_fft_delay_sva #(
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH),
    .BY_ROW    (BY_ROW),
    .ROWS      (ROWS),
    .ROW_WORDS (ROW_WORDS),
    .LOADS     (LOADS)
) u_snp_fft_delay_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .shift       (shift),
    .pointer     (fft_pointer),
    .row_load    (fft_row_load),
    .word_load   (fft_word_load),
    .commit      (fft_commit),
    .read_advance(fft_read_advance)
);

bind snp_fft_rotate snp_fft_rotate_sva u_snp_fft_rotate_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .srst        (srst),
    .valid       (fft_valid),
    .trivial     (fft_trivial),
    .operand_load(fft_operand_load),
    .product_load(fft_product_load),
    .bypass_load (fft_bypass_s5_load),
    .sum_load    (fft_sum_load),
    .operands    ({fft_mul_im_s2, fft_mul_re_s2}),
    .twiddles    ({fft_w_im_copy_s2, fft_w_re_copy_s2, fft_w_im_s2, fft_w_re_s2})
);

bind snp_fft_cp snp_fft_cp_sva u_snp_fft_cp_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .srst        (srst),
    .late_valid  (late_valid),
    .product_load(fft_product_load),
    .sum_load    (fft_sum_load),
    .term_valid  (cp_term_valid)
);

bind snp_fft_feed snp_fft_feed_sva u_snp_fft_feed_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .srst       (srst),
    .bound_valid(bound_valid_s2),
    .sum_load   (fft_sum_load)
);

bind snp_fft_sched snp_fft_sched_sva u_snp_fft_sched_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .srst           (srst),
    .head_complete  (fft_head_complete),
    .search_complete(fft_search_complete),
    .forward_go     (fft_forward_go),
    .search_go      (fft_search_go),
    .inverse_go     (fft_inverse_go),
    .data_age       (fft_age),
    .search_age     (fft_search_age),
    .search_late    (fft_search_late),
    .read_search    (fft_read_search),
    .window_grant   (fft_window_grant),
    .window_s1      (fft_window_s1),
    .search_s1      (fft_search_s1),
    .cp_feed        (fft_early_s1 || fft_late_s1 || fft_last_s1 || fft_mask_s1),
    .rot_valid      (fft_rot_valid),
    .inverse_take   (fft_inverse_take),
    .word_push      (u_words.push),
    .word_data      (u_words.push_data),
    .buffer_data    (fft_buf_rdata)
);

bind snp_fft_derotate snp_fft_derotate_sva u_snp_fft_derotate_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .srst        (srst),
    .head_take   (head_take),
    .phase_ready (phase_ready),
    .pop         (rot_pop),
    .operand_load(rot_operand_load),
    .mul_load    (rot_mul_load),
    .ant0_load   (rot_s3),
    .active      (busy),
    .operands    ({rot_x_re, rot_x_im, rot_cos, rot_sin})
);

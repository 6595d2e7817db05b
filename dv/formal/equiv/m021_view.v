// Estimate filter strobe and payload as snp_chest_buf sees them

module m021_view (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         seq_srst,
    input  wire         chest_page_ready,
    input  wire [  2:0] chest_page_index,
    input  wire [  2:0] chest_page_ctx,
    input  wire         chest_page_gen,
    input  wire [  3:0] chest_page_sym,
    input  wire [  3:0] chest_page_count,
    input  wire [  5:0] chest_page_adv,
    input  wire [ 23:0] chest_page_noise,
    input  wire [  5:0] chest_ctx_active,
    input  wire [  5:0] chest_ctx_gen,
    input  wire [ 11:0] chest_ctx_pattern,
    input  wire [ 11:0] chest_ctx_group,
    input  wire [ 29:0] chest_ctx_rb_start,
    input  wire [ 29:0] chest_ctx_rb_num,
    input  wire [  5:0] chest_ctx_layers,
    input  wire [  5:0] chest_ctx_doppler,
    input  wire [ 23:0] chest_ctx_class,
    input  wire [ 83:0] chest_ctx_est_mask,
    input  wire [ 83:0] chest_ctx_job_mask,
    input  wire [ 23:0] chest_ctx_last,
    input  wire         chest_meas_ls_rd_en,
    input  wire [127:0] chest_ls_rd_data,
    input  wire [  2:0] chest_buf_free,
    input  wire [ 71:0] chest_buf_noise,
    input  wire         chest_avg_gnt,
    input  wire [127:0] chest_avg_rd_data,
    output wire [  3:0] chest_est_last_user_seen
);

  wire chest_page_pop;
  wire chest_filt_ls_rd_en;
  wire [  9:0] chest_filt_ls_rd_addr;
  wire chest_avg_rd_en;
  wire [  1:0] chest_avg_rd_buf;
  wire [  8:0] chest_avg_rd_addr;
  wire chest_est_wr_en;
  wire [  1:0] chest_est_wr_buf;
  wire [  8:0] chest_est_wr_addr;
  wire [127:0] chest_est_wr_mask;
  wire [127:0] chest_est_wr_data;
  wire chest_est_alloc;
  wire [  1:0] chest_est_alloc_buf;
  wire chest_est_discard;
  wire [  2:0] chest_est_ctx;
  wire [  3:0] chest_est_sym;
  wire chest_est_first;
  wire [  1:0] chest_est_prev;
  wire [ 23:0] chest_new_noise;
  wire chest_est_hold;
  wire chest_est_release;
  wire chest_ready_set;
  wire [  2:0] chest_ready_ctx;
  wire chest_ready_gen;
  wire [ 13:0] chest_ready_mask;
  wire chest_filt_idle;


  wire [3:0] chest_est_last_user;
  wire       chest_est_done;

  snp_chest_filt u_filt (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_srst             (seq_srst),
      .chest_page_ready     (chest_page_ready),
      .chest_page_index     (chest_page_index),
      .chest_page_ctx       (chest_page_ctx),
      .chest_page_gen       (chest_page_gen),
      .chest_page_sym       (chest_page_sym),
      .chest_page_count     (chest_page_count),
      .chest_page_adv       (chest_page_adv),
      .chest_page_noise     (chest_page_noise),
      .chest_page_pop       (chest_page_pop),
      .chest_ctx_active     (chest_ctx_active),
      .chest_ctx_gen        (chest_ctx_gen),
      .chest_ctx_pattern    (chest_ctx_pattern),
      .chest_ctx_group      (chest_ctx_group),
      .chest_ctx_rb_start   (chest_ctx_rb_start),
      .chest_ctx_rb_num     (chest_ctx_rb_num),
      .chest_ctx_layers     (chest_ctx_layers),
      .chest_ctx_doppler    (chest_ctx_doppler),
      .chest_ctx_class      (chest_ctx_class),
      .chest_ctx_est_mask   (chest_ctx_est_mask),
      .chest_ctx_job_mask   (chest_ctx_job_mask),
      .chest_ctx_last       (chest_ctx_last),
      .chest_filt_ls_rd_en  (chest_filt_ls_rd_en),
      .chest_filt_ls_rd_addr(chest_filt_ls_rd_addr),
      .chest_meas_ls_rd_en  (chest_meas_ls_rd_en),
      .chest_ls_rd_data     (chest_ls_rd_data),
      .chest_buf_free       (chest_buf_free),
      .chest_buf_noise      (chest_buf_noise),
      .chest_avg_rd_en      (chest_avg_rd_en),
      .chest_avg_rd_buf     (chest_avg_rd_buf),
      .chest_avg_rd_addr    (chest_avg_rd_addr),
      .chest_avg_gnt        (chest_avg_gnt),
      .chest_avg_rd_data    (chest_avg_rd_data),
      .chest_est_wr_en      (chest_est_wr_en),
      .chest_est_wr_buf     (chest_est_wr_buf),
      .chest_est_wr_addr    (chest_est_wr_addr),
      .chest_est_wr_mask    (chest_est_wr_mask),
      .chest_est_wr_data    (chest_est_wr_data),
      .chest_est_alloc      (chest_est_alloc),
      .chest_est_alloc_buf  (chest_est_alloc_buf),
      .chest_est_done       (chest_est_done),
      .chest_est_discard    (chest_est_discard),
      .chest_est_ctx        (chest_est_ctx),
      .chest_est_sym        (chest_est_sym),
      .chest_est_first      (chest_est_first),
      .chest_est_prev       (chest_est_prev),
      .chest_est_last_user  (chest_est_last_user),
      .chest_new_noise      (chest_new_noise),
      .chest_est_hold       (chest_est_hold),
      .chest_est_release    (chest_est_release),
      .chest_ready_set      (chest_ready_set),
      .chest_ready_ctx      (chest_ready_ctx),
      .chest_ready_gen      (chest_ready_gen),
      .chest_ready_mask     (chest_ready_mask),
      .chest_filt_idle      (chest_filt_idle)
  );

  // Show the payload only with its strobe, as the buffer reads it
  assign chest_est_last_user_seen = chest_est_done ? chest_est_last_user : 4'd0;

endmodule

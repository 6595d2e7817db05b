// Estimate filter miter

module m021 (
    input wire         clk,
    input wire         rst_n,
    input wire         seq_srst,
    input wire         chest_page_ready,
    input wire [  2:0] chest_page_index,
    input wire [  2:0] chest_page_ctx,
    input wire         chest_page_gen,
    input wire [  3:0] chest_page_sym,
    input wire [  3:0] chest_page_count,
    input wire [  5:0] chest_page_adv,
    input wire [ 23:0] chest_page_noise,
    input wire [  5:0] chest_ctx_active,
    input wire [  5:0] chest_ctx_gen,
    input wire [ 11:0] chest_ctx_pattern,
    input wire [ 11:0] chest_ctx_group,
    input wire [ 29:0] chest_ctx_rb_start,
    input wire [ 29:0] chest_ctx_rb_num,
    input wire [  5:0] chest_ctx_layers,
    input wire [  5:0] chest_ctx_doppler,
    input wire [ 23:0] chest_ctx_class,
    input wire [ 83:0] chest_ctx_est_mask,
    input wire [ 83:0] chest_ctx_job_mask,
    input wire [ 23:0] chest_ctx_last,
    input wire         chest_meas_ls_rd_en,
    input wire [127:0] chest_ls_rd_data,
    input wire [  2:0] chest_buf_free,
    input wire [ 71:0] chest_buf_noise,
    input wire         chest_avg_gnt,
    input wire [127:0] chest_avg_rd_data
);

  wire trigger;
  reg  started = 1'b0;

  miter u_miter (
      .in_clk                (clk),
      .in_rst_n              (rst_n),
      .in_seq_srst           (seq_srst),
      .in_chest_page_ready   (chest_page_ready),
      .in_chest_page_index   (chest_page_index),
      .in_chest_page_ctx     (chest_page_ctx),
      .in_chest_page_gen     (chest_page_gen),
      .in_chest_page_sym     (chest_page_sym),
      .in_chest_page_count   (chest_page_count),
      .in_chest_page_adv     (chest_page_adv),
      .in_chest_page_noise   (chest_page_noise),
      .in_chest_ctx_active   (chest_ctx_active),
      .in_chest_ctx_gen      (chest_ctx_gen),
      .in_chest_ctx_pattern  (chest_ctx_pattern),
      .in_chest_ctx_group    (chest_ctx_group),
      .in_chest_ctx_rb_start (chest_ctx_rb_start),
      .in_chest_ctx_rb_num   (chest_ctx_rb_num),
      .in_chest_ctx_layers   (chest_ctx_layers),
      .in_chest_ctx_doppler  (chest_ctx_doppler),
      .in_chest_ctx_class    (chest_ctx_class),
      .in_chest_ctx_est_mask (chest_ctx_est_mask),
      .in_chest_ctx_job_mask (chest_ctx_job_mask),
      .in_chest_ctx_last     (chest_ctx_last),
      .in_chest_meas_ls_rd_en(chest_meas_ls_rd_en),
      .in_chest_ls_rd_data   (chest_ls_rd_data),
      .in_chest_buf_free     (chest_buf_free),
      .in_chest_buf_noise    (chest_buf_noise),
      .in_chest_avg_gnt      (chest_avg_gnt),
      .in_chest_avg_rd_data  (chest_avg_rd_data),
      .trigger               (trigger)
  );

  // Reset first, compare afterwards
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
    if (started) assert (!trigger);
  end

endmodule

// Tracking formal harness

module snp_trk_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_srst,
    input logic        seq_smp_boundary,
    input logic        seq_smp_restart,
    input logic [13:0] seq_slot_count,
    input logic [63:0] seq_count,
    input logic [15:0] seq_timing_d,
    input logic        seq_ram_sleep_trk,
    input logic        fft_cp_valid,
    input logic        fft_cp_bank,
    input logic [ 3:0] fft_cp_sym,
    input logic [39:0] fft_cp_re,
    input logic [39:0] fft_cp_im,
    input logic        fft_out_valid,
    input logic [ 8:0] fft_out_bin,
    input logic        fft_out_ant,
    input logic [15:0] fft_out_re,
    input logic [15:0] fft_out_im,
    input logic [ 5:0] fft_out_exp,
    input logic        fft_out_inverse,
    input logic        fft_out_last,
    input logic        chest_trk_valid,
    input logic        chest_trk_bank,
    input logic [ 3:0] chest_trk_sym,
    input logic [ 5:0] chest_trk_exp,
    input logic [31:0] chest_trk_freq_re,
    input logic [31:0] chest_trk_freq_im,
    input logic [ 3:0] chest_trk_freq_delta,
    input logic [31:0] chest_trk_time_re,
    input logic [31:0] chest_trk_time_im,
    input logic        chest_trk_time_valid,
    input logic [ 3:0] chest_trk_time_dist,
    input logic [23:0] chest_trk_noise,
    input logic [21:0] grid_trk_ramp,
    input logic        cfg_trk_freq,
    input logic        cfg_trk_sco,
    input logic        cfg_trk_timing,
    input logic        cfg_trk_ds_class,
    input logic        cfg_trk_record,
    input logic        cfg_trk_clear,
    input logic [23:0] cfg_trk_gains
);

  logic         started = 1'b0;
  logic         trk_meas_valid;
  logic [ 13:0] trk_meas_slot;
  logic         trk_meas_freq;
  logic         trk_meas_sco;
  logic         trk_meas_timing;
  logic [ 31:0] trk_freq;
  logic [ 31:0] trk_sco;
  logic [  7:0] trk_timing_step;
  logic [  1:0] trk_ds_class;
  logic         trk_rec_valid;
  logic [127:0] trk_rec_data;
  logic         trk_close_due;
  logic         trk_idle;

  // Start in reset
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  snp_trk u_trk (
      .clk                 (clk),
      .rst_n               (rst_n),
      .test_en             (1'b0),
      .seq_srst            (seq_srst),
      .seq_smp_boundary    (seq_smp_boundary),
      .seq_smp_restart     (seq_smp_restart),
      .seq_slot_count      (seq_slot_count),
      .seq_count           (seq_count),
      .seq_timing_d        (seq_timing_d),
      .seq_ram_sleep_trk   (seq_ram_sleep_trk),
      .fft_cp_valid        (fft_cp_valid),
      .fft_cp_bank         (fft_cp_bank),
      .fft_cp_sym          (fft_cp_sym),
      .fft_cp_re           (fft_cp_re),
      .fft_cp_im           (fft_cp_im),
      .fft_out_valid       (fft_out_valid),
      .fft_out_bin         (fft_out_bin),
      .fft_out_ant         (fft_out_ant),
      .fft_out_re          (fft_out_re),
      .fft_out_im          (fft_out_im),
      .fft_out_exp         (fft_out_exp),
      .fft_out_inverse     (fft_out_inverse),
      .fft_out_last        (fft_out_last),
      .chest_trk_valid     (chest_trk_valid),
      .chest_trk_bank      (chest_trk_bank),
      .chest_trk_sym       (chest_trk_sym),
      .chest_trk_exp       (chest_trk_exp),
      .chest_trk_freq_re   (chest_trk_freq_re),
      .chest_trk_freq_im   (chest_trk_freq_im),
      .chest_trk_freq_delta(chest_trk_freq_delta),
      .chest_trk_time_re   (chest_trk_time_re),
      .chest_trk_time_im   (chest_trk_time_im),
      .chest_trk_time_valid(chest_trk_time_valid),
      .chest_trk_time_dist (chest_trk_time_dist),
      .chest_trk_noise     (chest_trk_noise),
      .grid_trk_ramp       (grid_trk_ramp),
      .cfg_trk_freq        (cfg_trk_freq),
      .cfg_trk_sco         (cfg_trk_sco),
      .cfg_trk_timing      (cfg_trk_timing),
      .cfg_trk_ds_class    (cfg_trk_ds_class),
      .cfg_trk_record      (cfg_trk_record),
      .cfg_trk_clear       (cfg_trk_clear),
      .cfg_trk_gains       (cfg_trk_gains),
      .trk_meas_valid      (trk_meas_valid),
      .trk_meas_slot       (trk_meas_slot),
      .trk_meas_freq       (trk_meas_freq),
      .trk_meas_sco        (trk_meas_sco),
      .trk_meas_timing     (trk_meas_timing),
      .trk_freq            (trk_freq),
      .trk_sco             (trk_sco),
      .trk_timing_step     (trk_timing_step),
      .trk_ds_class        (trk_ds_class),
      .trk_rec_valid       (trk_rec_valid),
      .trk_rec_data        (trk_rec_data),
      .trk_close_due       (trk_close_due),
      .trk_idle            (trk_idle)
  );

endmodule

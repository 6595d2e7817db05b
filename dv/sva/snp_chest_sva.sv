// Checkers for snp_chest

module snp_chest_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_srst,
    input logic        eq_est_req,
    input logic [ 2:0] eq_est_ctx,
    input logic [ 3:0] eq_est_sym,
    input logic [ 8:0] eq_est_sc,
    input logic [83:0] chest_est_ready,
    input logic [83:0] chest_est_early,
    input logic [ 8:0] chest_est_fill,
    input logic [ 8:0] chest_est_wr_addr,
    input logic        chest_est_rvalid,
    input logic        chest_grid_req,
    input logic        grid_chest_gnt,
    input logic        grid_chest_rvalid,
    input logic        rs_dmrs_valid,
    input logic        chest_rs_ready,
    input logic        chest_est_wr_en,
    input logic [ 1:0] chest_est_wr_buf,
    input logic [ 3:0] chest_buf_valid,
    input logic [ 7:0] chest_page_valid,
    input logic [ 7:0] chest_page_done,
    input logic        chest_page_push,
    input logic [ 2:0] chest_page_write,
    input logic [ 2:0] chest_meas_page,
    input logic        chest_meas_active,
    input logic [ 7:0] chest_head_hot,
    input logic        chest_page_pop,
    input logic        chest_filt_start,
    input logic        chest_filt_drop,
    input logic        chest_filt_waiting,
    input logic        chest_meas_read,
    input logic [27:0] grid_written,
    input logic        chest_grid_bank,
    input logic [ 3:0] chest_grid_sym,
    input logic        chest_ifft_valid,
    input logic        fft_ifft_ready,
    input logic [63:0] chest_ifft_data,
    input logic        chest_ifft_last,
    input logic        chest_ifft_push,
    input logic        chest_ifft_full,
    input logic        chest_meas_done,
    input logic        chest_trk_sums_busy,
    input logic [ 2:0] chest_trk_class_step,
    input logic        chest_scale_upper,
    input logic        chest_scale_next,
    input logic        chest_square_upper,
    input logic        chest_square_next,
    input logic        chest_idle,
    input logic        chest_in_flight,
    input logic [ 6:0] chest_best_index,
    input logic [19:0] chest_best_hot,
    input logic        chest_head_ready,
    input logic [44:0] chest_head_fields,
    input logic [44:0] chest_page_fields,
    input logic [ 2:0] chest_class_step,
    input logic [23:0] chest_meas_noise,
    input logic [ 7:0] chest_power_count,
    input logic [34:0] chest_noise_total
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || seq_srst);

  // Answer every estimate read exactly five cycles later
  a_est_latency :
  assert property (eq_est_req |-> ##5 chest_est_rvalid)
  else $error("snp_chest: estimate read not answered after five cycles");

  a_est_no_extra :
  assert property (chest_est_rvalid |-> $past(eq_est_req, 5))
  else $error("snp_chest: estimate without a read");

  // Read a ready symbol, or an open one below the fill
  a_est_read_open :
  assert property (eq_est_req |-> chest_est_ready[eq_est_ctx*14+eq_est_sym] ||
      (chest_est_early[eq_est_ctx*14+eq_est_sym] && eq_est_sc < chest_est_fill))
  else $error("snp_chest: estimate read of context %0d symbol %0d subcarrier %0d before it is written",
              eq_est_ctx, eq_est_sym, eq_est_sc);

  // Grant only what was asked for, and read only written symbols
  a_grant_requested :
  assert property (grid_chest_gnt |-> chest_grid_req)
  else $error("snp_chest: grant without a request");

  a_read_written :
  assert property (chest_grid_req |-> grid_written[chest_grid_bank*14+chest_grid_sym])
  else $error("snp_chest: grid read of an unwritten symbol");

  // Expect read data exactly where a read is in flight
  a_read_data :
  assert property (grid_chest_rvalid |-> chest_meas_read)
  else $error("snp_chest: grid data with no read in flight");

  // Write a buffer that snp_eq can read only as the open estimate, above its fill
  a_write_free_buffer :
  assert property (chest_est_wr_en && chest_buf_valid[chest_est_wr_buf] |->
      chest_est_early != '0 && chest_est_wr_addr >= chest_est_fill)
  else $error("snp_chest: write into a readable estimate buffer at word %0d, fill %0d",
              chest_est_wr_addr, chest_est_fill);

  // Keep the one-hot launch copies equal to the scanner's choice
  a_best_hot :
  assert property (chest_best_hot == {14'd1 << chest_best_index[6:3], 6'd1 << chest_best_index[2:0]})
  else $error("snp_chest: one-hot copy of the best candidate differs from its index");

  // Take a free LS page, and measure only into a queued one
  a_page_push_free :
  assert property (chest_page_push |-> !chest_page_valid[chest_page_write])
  else $error("snp_chest: LS page taken twice");

  a_meas_page_valid :
  assert property (chest_meas_active |-> chest_page_valid[chest_meas_page])
  else $error("snp_chest: measurement into a page that is not queued");

  a_done_valid :
  assert property ((chest_page_done & ~chest_page_valid) == 8'd0)
  else $error("snp_chest: finished flag on a free LS page");

  // Offer a queued page, estimate it only once it is complete, and never let it wait
  a_head_page :
  assert property (chest_head_ready |-> chest_head_hot == 8'd1 << chest_head_fields[44:42] &&
      chest_page_valid[chest_head_fields[44:42]])
  else $error("snp_chest: page head is not a queued page");

  a_pop_head :
  assert property (chest_page_pop |-> chest_head_ready)
  else $error("snp_chest: LS page popped with no head");

  a_start_complete :
  assert property (chest_filt_start |-> chest_page_done[chest_head_fields[44:42]])
  else $error("snp_chest: estimate of an unfinished LS page");

  a_head_taken :
  assert property (chest_head_ready && chest_filt_waiting |-> chest_filt_start || chest_filt_drop)
  else $error("snp_chest: offered page waits at the head");

  // Take no DMRS RE while the soft reset is high
  a_srst_no_rs :
  assert property (disable iff (!rst_n) seq_srst |-> !chest_rs_ready)
  else $error("snp_chest: DMRS RE accepted during the soft reset");

  // Hold the inverse FFT input while it waits, and never overrun its FIFO
  a_ifft_stable :
  assert property (chest_ifft_valid && !fft_ifft_ready |=> chest_ifft_valid && $stable(
      chest_ifft_data
  ) && $stable(
      chest_ifft_last
  ))
  else $error("snp_chest: inverse FFT input changed while waiting");

  a_ifft_room :
  assert property (chest_ifft_push |-> !chest_ifft_full)
  else $error("snp_chest: inverse FFT output FIFO overrun");

  // Send the tracking record only after every product is summed and the class is settled
  a_trk_sums_done :
  assert property (chest_meas_done |-> !chest_trk_sums_busy && chest_trk_class_step == 3'd0)
  else $error("snp_chest: measurement done with tracking sums in flight");

  // Leave the shared multipliers free for layer 1 in the cycle after a two-layer word
  a_scale_shared :
  assert property (chest_scale_upper |-> !chest_scale_next)
  else $error("snp_chest: LS word on the scaling multipliers during a layer 1 pass");

  a_square_shared :
  assert property (chest_square_upper |-> !chest_square_next)
  else $error("snp_chest: residual on the square multipliers during a layer 1 pass");

  // Keep the unit clock running while an item is in its pipelines
  a_idle_in_flight :
  assert property (chest_in_flight |-> !chest_idle)
  else $error("snp_chest: idle with an item in flight");

  // The head fields load once per page, so they must still match the page they show
  a_head_fields :
  assert property (chest_head_ready |-> chest_head_fields == chest_page_fields)
  else $error("snp_chest: page head differs from its page");

  // The class multiplier runs only around the noise update, so check its product there
  a_class_product :
  assert property (chest_class_step[1] |->
      chest_noise_total == 35'(chest_meas_noise) * 35'(chest_power_count))
  else $error("snp_chest: SNR class compared against a stale noise product");

  c_ifft_wait :
  cover property (chest_ifft_valid && !fft_ifft_ready);

  c_rs_stall :
  cover property (rs_dmrs_valid && !chest_rs_ready);

  c_read_open :
  cover property (eq_est_req && !chest_est_ready[eq_est_ctx*14+eq_est_sym]);

endmodule

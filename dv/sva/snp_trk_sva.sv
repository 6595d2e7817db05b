// Checkers for snp_trk

module snp_trk_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         seq_srst,
    input logic         fft_cp_valid,
    input logic         fft_out_valid,
    input logic         fft_out_inverse,
    input logic         chest_trk_valid,
    input logic         cfg_trk_clear,
    input logic         trk_meas_valid,
    input logic [ 13:0] trk_meas_slot,
    input logic         trk_meas_freq,
    input logic         trk_meas_sco,
    input logic         trk_meas_timing,
    input logic [ 31:0] trk_freq,
    input logic [ 31:0] trk_sco,
    input logic [  7:0] trk_timing_step,
    input logic [  1:0] trk_ds_class,
    input logic         trk_rec_valid,
    input logic [127:0] trk_rec_data,
    input logic         trk_idle,
    input logic         profile_reading,
    input logic         close_due,
    input logic         close_busy,
    input logic         profile_done,
    input logic         profile_present,
    input logic [  7:0] profile_first,
    input logic         profile_comb6,
    input logic         seq_smp_boundary,
    input logic [ 13:0] seq_slot_count,
    input logic         slot_known,
    input logic [ 13:0] slot
);

  logic        reported;
  logic [13:0] last_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reported  <= 1'b0;
      last_slot <= '0;
    end else if (trk_meas_valid) begin
      reported  <= 1'b1;
      last_slot <= trk_meas_slot;
    end
  end

  // Known outputs
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {trk_meas_valid, trk_rec_valid, trk_idle, trk_freq, trk_sco, trk_timing_step, trk_ds_class}
  ))
  else $error("snp_trk: unknown output");

  a_report_known :
  assert property (@(posedge clk) disable iff (!rst_n) trk_meas_valid |-> !$isunknown(
      {trk_meas_slot, trk_meas_freq, trk_meas_sco, trk_meas_timing}
  ))
  else $error("snp_trk: unknown report fields");

  // At most one report per slot, in slot order
  a_one_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_meas_valid && reported |-> trk_meas_slot != last_slot)
  else $error("snp_trk: second report for slot %0d", trk_meas_slot);

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_meas_valid && reported |-> (14'(trk_meas_slot - last_slot) < 14'd8192))
  else $error("snp_trk: report for slot %0d after slot %0d", trk_meas_slot, last_slot);

  // Outputs hold between reports
  a_freq_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !trk_meas_valid && !$past(
      cfg_trk_clear
  ) && !$past(
      trk_meas_valid
  ) |-> $stable(
      trk_freq
  ) && $stable(
      trk_sco
  ))
  else $error("snp_trk: loop output changed without a report or clear");

  a_step_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !trk_meas_valid |-> $stable(
      trk_timing_step
  ) && $stable(
      trk_ds_class
  ))
  else $error("snp_trk: timing output changed without a report");

  // Records come only with reports
  a_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_rec_valid |-> trk_meas_valid && trk_rec_data[31] && trk_rec_data[29:28] == 2'd2 &&
      trk_rec_data[13:0] == trk_meas_slot && trk_rec_data[63:32] == trk_freq &&
      trk_rec_data[95:64] == trk_sco)
  else $error("snp_trk: record does not match the report");

  // Idle is low from the cycle after any input until the work is done
  a_idle_after_input :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_cp_valid || chest_trk_valid || (fft_out_valid && fft_out_inverse) || cfg_trk_clear
      |=> !trk_idle)
  else $error("snp_trk: idle right after an input");

  a_idle_report :
  assert property (@(posedge clk) disable iff (!rst_n) trk_meas_valid |-> !trk_idle)
  else $error("snp_trk: report while idle");

  // An inverse transform that cuts a profile pass short loses that profile
  c_profile_cut :
  cover property (@(posedge clk) disable iff (!rst_n)
      profile_reading && fft_out_valid && fft_out_inverse);

  // A first path lies within one period of the comb profile
  logic signed [7:0] first_delay;
  logic signed [7:0] first_low;
  logic signed [7:0] first_high;

  assign first_delay = profile_first;
  assign first_low   = profile_comb6 ? -8'sd42 : -8'sd64;
  assign first_high  = profile_comb6 ? 8'sd42 : 8'sd63;

  a_first_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      profile_done && profile_present |-> first_delay >= first_low && first_delay <= first_high)
  else $error("snp_trk: first path %0d outside the comb period", first_delay);

  // Check with +trk_every_boundary that no boundary is missed, as a closed
  // gate in DRX sleep would. A slot count that jumps is legal elsewhere.
  bit every_boundary;

  initial every_boundary = $test$plusargs("trk_every_boundary");

  a_every_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      every_boundary && seq_smp_boundary && slot_known |-> seq_slot_count == slot + 14'd1)
  else $error("snp_trk: boundary of slot %0d after slot %0d", seq_slot_count, slot);

  // A close never finds the engine busy
  a_close_free :
  assert property (@(posedge clk) disable iff (!rst_n) close_due |-> !close_busy)
  else $error("snp_trk: close due while the previous one runs");

endmodule

// Clock activity of snp_trk over a window of samples
module snp_trk_activity (
    input logic        clk,
    input logic        close_clk,
    input logic        cp_clk,
    input logic        chest_clk,
    input logic [11:0] set_clk,
    input logic [63:0] seq_count
);

  localparam int CYCLES_PER_SAMPLE = 10;

  longint start = -1;
  longint samples = 7680;
  longint unit_edges = 0;
  longint close_edges = 0;
  longint cp_edges = 0;
  longint chest_edges = 0;
  longint set_edges[12];

  // Take the window from +trk_activity=<first sample> and +trk_activity_samples=<n>
  initial begin
    void'($value$plusargs("trk_activity=%d", start));
    void'($value$plusargs("trk_activity_samples=%d", samples));
    foreach (set_edges[index]) set_edges[index] = 0;
  end

  function automatic bit in_window();
    return start >= 0 && longint'(seq_count) >= start && longint'(seq_count) < start + samples;
  endfunction

  // Count the edges of each clock inside the window
  always @(posedge clk) if (in_window()) unit_edges++;
  always @(posedge close_clk) if (in_window()) close_edges++;
  always @(posedge cp_clk) if (in_window()) cp_edges++;
  always @(posedge chest_clk) if (in_window()) chest_edges++;

  for (genvar group = 0; group < 12; group++) begin : g_group
    always @(posedge set_clk[group]) if (in_window()) set_edges[group]++;
  end

  // Report at the end of the run
  final begin
    longint cycles;
    longint set_total;
    if (start >= 0) begin
      cycles = samples * CYCLES_PER_SAMPLE;
      set_total = 0;
      foreach (set_edges[index]) set_total += set_edges[index];
      $display("trk activity: %0d cycles from sample %0d, unit %0d edges (duty %0.4f)", cycles,
               start, unit_edges, real'(unit_edges) / real'(cycles));
      $display("trk activity: close %0d, cp %0d, chest %0d, set groups %0d edges", close_edges,
               cp_edges, chest_edges, set_total);
      foreach (set_edges[index])
      $display(
          "trk activity: set %0d group %0d, %0d edges", index / 6, index % 6, set_edges[index]
      );
    end
  end

endmodule

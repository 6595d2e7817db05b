// Samples taken by snp_fe

module tb_top_take_monitor (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_smp_valid,
    input logic [63:0] seq_smp_index,
    input logic        seq_gate_fe,
    input logic        seq_smp_accept,
    input logic        seq_work_idle
);

  import tb_top_pkg::*;

  initial begin
    foreach (fe_taken_index[slot]) fe_taken_index[slot] = -1;
    foreach (work_idle_index[slot]) work_idle_index[slot] = -1;
  end

  // Record on the falling edge, so the feed at the next rising edge sees the sample.
  // A valid with the snp_fe gate closed would never reach snp_fe, so it fails the run.
  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      foreach (fe_taken_index[slot]) fe_taken_index[slot] = -1;
    end else if (seq_smp_valid === 1'b1 && seq_gate_fe === 1'b1) begin
      fe_taken_index[seq_smp_index%TakeRing] = longint'(seq_smp_index);
    end else if (seq_smp_valid === 1'b1) begin
      fe_valid_gated++;
    end
  end

  // Record whether the job units and the core were idle as each sample was offered,
  // which the model needs for the start of a DRX drain
  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      foreach (work_idle_index[slot]) work_idle_index[slot] = -1;
    end else if (seq_smp_accept === 1'b1) begin
      work_idle_index[seq_smp_index%TakeRing] = longint'(seq_smp_index);
      work_idle_flag[seq_smp_index%TakeRing]  = seq_work_idle === 1'b1;
    end
  end

endmodule

bind snp_seq tb_top_take_monitor u_tb_top_take_monitor (
    .clk           ($root.tb_top.clk),
    .rst_n         (rst_n),
    .seq_smp_valid (seq_smp_valid),
    .seq_smp_index (seq_smp_index),
    .seq_gate_fe   (seq_gate_fe),
    .seq_smp_accept(seq_smp_accept),
    .seq_work_idle (seq_job_units_idle && seq_core_idle)
);

// DRX state of each cycle
module tb_top_drx_state_monitor (
    input logic        clk,
    input logic [ 1:0] drx_state,
    input logic        seq_asleep,
    input logic [63:0] seq_count
);

  import tb_top_pkg::*;

  longint woke_at = -1;

  // Report the samples spent awake between two sleeps
  always @(negedge clk) begin
    if (seq_asleep === 1'b1 && drx_asleep_seen !== 1'b1 && woke_at >= 0)
      note($sformatf(
           "drx: asleep from sample %0d, awake %0d samples (%.3f ms) since sample %0d",
           seq_count,
           longint'(seq_count) - woke_at,
           real'(longint'(seq_count) - woke_at) / 7680.0,
           woke_at
           ));
    if (seq_asleep !== 1'b1 && drx_asleep_seen === 1'b1) woke_at = longint'(seq_count);
    drx_state_seen  = drx_state;
    drx_asleep_seen = seq_asleep;
  end

endmodule

bind snp_seq_drx tb_top_drx_state_monitor u_tb_top_drx_state_monitor (
    .clk       ($root.tb_top.clk),
    .drx_state (drx_state),
    .seq_asleep(seq_asleep),
    .seq_count (seq_count)
);

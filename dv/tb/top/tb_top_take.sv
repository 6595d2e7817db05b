// Samples taken by snp_fe

module tb_top_take_monitor (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_smp_valid,
    input logic [63:0] seq_smp_index,
    input logic        seq_gate_fe
);

  import tb_top_pkg::*;

  initial foreach (fe_taken_index[slot]) fe_taken_index[slot] = -1;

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

endmodule

bind snp_seq tb_top_take_monitor u_tb_top_take_monitor (
    .clk          ($root.tb_top.clk),
    .rst_n        (rst_n),
    .seq_smp_valid(seq_smp_valid),
    .seq_smp_index(seq_smp_index),
    .seq_gate_fe  (seq_gate_fe)
);

// DRX state of each cycle
module tb_top_drx_state_monitor (
    input logic       clk,
    input logic [1:0] drx_state,
    input logic       seq_asleep
);

  import tb_top_pkg::*;

  always @(negedge clk) begin
    drx_state_seen  = drx_state;
    drx_asleep_seen = seq_asleep;
  end

endmodule

bind snp_seq_drx tb_top_drx_state_monitor u_tb_top_drx_state_monitor (
    .clk       ($root.tb_top.clk),
    .drx_state (drx_state),
    .seq_asleep(seq_asleep)
);

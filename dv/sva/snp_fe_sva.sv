// Front-end checker

module snp_fe_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_srst,
    input logic        seq_smp_valid,
    input logic        fe_issue_s1,
    input logic        fe_buf_we,
    input logic [63:0] fe_buf_wdata,
    input logic        fe_pss_valid,
    input logic        fe_sym_valid,
    input logic [ 3:0] fe_sym_shift0,
    input logic [ 3:0] fe_sym_shift1,
    input logic [ 4:0] fe_gain,
    input logic        fe_idle,
    input logic [31:0] cfg_nco_inc,
    input logic [31:0] seq_smp_skip_phase,
    input logic        seq_gain_hold,
    input logic [31:0] fe_phase,
    input logic        fe_reset_open,
    input logic        fe_control_load,
    input logic        fe_decide_change,
    input logic [ 9:0] fe_nco_index_s2,
    input logic [15:0] fe_cos,
    input logic [15:0] fe_sin,
    input logic        fe_rot_mul_load
);

  // Count cycles since the last buffer write
  int unsigned since_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_write <= 8;
    else if (fe_buf_we) since_write <= 1;
    else if (since_write < 8) since_write <= since_write + 1;
  end

  a_one_write_per_period :
  assert property (@(posedge clk) disable iff (!rst_n) fe_buf_we |-> since_write >= 8)
  else $error("snp_fe: buffer writes closer than 8 cycles");

  a_record_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fe_sym_valid |=> !fe_sym_valid)
  else $error("snp_fe: symbol record longer than one cycle");

  a_gain_moves_on_samples :
  assert property (@(posedge clk) disable iff (!rst_n) fe_gain != $past(
      fe_gain
  ) |-> $past(
      fe_issue_s1
  ))
  else $error("snp_fe: gain word changed outside a sample");

  // A sample under the gain hold of a search is never a drive
  a_gain_hold :
  assert property (@(posedge clk) disable iff (!rst_n) seq_smp_valid && seq_gain_hold |=> ##1 $stable(
      fe_gain
  ))
  else $error("snp_fe: gain word driven at a sample under the gain hold");

  a_idle_means_empty :
  assert property (@(posedge clk) disable iff (!rst_n) fe_idle && !seq_smp_valid |=> !fe_buf_we && !fe_pss_valid && !fe_sym_valid)
  else $error("snp_fe: output while idle");

  a_busy_after_sample :
  assert property (@(posedge clk) disable iff (!rst_n) seq_smp_valid |=> !fe_idle)
  else $error("snp_fe: idle with a sample in flight");

  a_busy_on_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_buf_we || fe_pss_valid || fe_sym_valid |-> !fe_idle)
  else $error("snp_fe: idle while a write or a record is presented");

  // Phase continuity: every accepted sample steps the phase by the increment
  // in force at that sample, the new one at a boundary included, and the phase
  // never moves between samples
  a_nco_step :
  assert property (@(posedge clk) disable iff (!rst_n) fe_issue_s1 |=> fe_phase == $past(
      fe_phase
  ) + $past(
      cfg_nco_inc
  ))
  else
    $error(
        "snp_fe: phase stepped by %0h, increment in force %0h",
        fe_phase - $past(
            fe_phase
        ),
        $past(
            cfg_nco_inc
        )
    );

  // The increments of the samples not taken join the phase with the sample
  a_nco_skip :
  assert property (@(posedge clk) disable iff (!rst_n) seq_smp_valid |=> fe_phase == $past(
      fe_phase
  ) + $past(
      seq_smp_skip_phase
  ))
  else $error("snp_fe: phase did not take the increments of the samples not taken");

  a_nco_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !fe_issue_s1 && !seq_smp_valid |=> $stable(
      fe_phase
  ))
  else $error("snp_fe: phase moved without a sample");

  // The phase adder serves the sample and the step after it in turn
  a_nco_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(fe_issue_s1 && seq_smp_valid))
  else $error("snp_fe: a sample met the phase step of the one before");

  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {fe_buf_we, fe_pss_valid, fe_sym_valid, fe_gain, fe_idle}
  ))
  else $error("snp_fe: unknown control output");

  a_known_word :
  assert property (@(posedge clk) disable iff (!rst_n) fe_buf_we |-> !$isunknown(fe_buf_wdata))
  else $error("snp_fe: unknown buffer word");

  // Loop gates open in reset from the registered flag, which falls one cycle after rst_n
  a_reset_open_once :
  assert property (@(posedge clk) disable iff (!rst_n) fe_reset_open == !$past(rst_n))
  else $error("snp_fe: reset flag out of step with rst_n");

  // The control gate opens for every cycle in which its group may load
  a_control_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_smp_valid || fe_issue_s1 || seq_srst || fe_decide_change |-> fe_control_load)
  else $error("snp_fe: control gate closed on a load");

  // Check the gated oscillator table against an ungated copy wherever the derotation reads it
  logic [15:0] reference_cos;
  logic [15:0] reference_sin;

  snp_sincos u_reference (
      .clk  (clk),
      .phase(fe_nco_index_s2),
      .cos  (reference_cos),
      .sin  (reference_sin)
  );

  a_sincos_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_rot_mul_load |-> fe_cos == reference_cos && fe_sin == reference_sin)
  else $error("snp_fe: derotation read a stale oscillator value");

endmodule

// Reset copy of a front-end part
module snp_fe_reset_copy_sva (
    input logic clk,
    input logic rst_n,
    input logic part_open,
    input logic part_rst_n
);

  // The copy rises one cycle after rst_n, and the flag holds the gates open until it does
  a_copy_follows_reset :
  assert property (@(posedge clk) disable iff (!rst_n) part_rst_n == $past(rst_n))
  else $error("snp_fe: reset copy out of step with rst_n");

  a_open_while_copy_low :
  assert property (@(posedge clk) disable iff (!rst_n) !part_rst_n |-> part_open)
  else $error("snp_fe: loop gates closed while their reset copy is low");

  a_open_once :
  assert property (@(posedge clk) disable iff (!rst_n) part_open |-> !part_rst_n)
  else $error("snp_fe: loop gates held open after the reset copy rose");

endmodule

// Clock gate monitor

module tb_top_gate_monitor (
    input logic clk,
    input logic rst_n,
    input logic cfg_gating,
    input logic seq_srst,
    input logic seq_fft_req_valid,
    input logic fft_req_ready,
    input logic fft_done_valid,
    input logic fft_idle,
    input logic seq_gate_fe,
    input logic seq_gate_fft,
    input logic seq_gate_buf,
    input logic seq_gate_grid,
    input logic seq_gate_rs,
    input logic seq_gate_chest,
    input logic seq_gate_eq,
    input logic seq_gate_csr,
    input logic seq_buf_sleep
);

  import tb_top_pkg::*;

  logic [7:0] gates;
  logic [7:0] gates_q;
  logic       gating_q;
  logic       sleep_q;
  int         held;

  assign gates = {
    seq_gate_csr,
    seq_gate_eq,
    seq_gate_chest,
    seq_gate_rs,
    seq_gate_grid,
    seq_gate_buf,
    seq_gate_fft,
    seq_gate_fe
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gates_q  <= '1;
      gating_q <= 1'b0;
      sleep_q  <= 1'b0;
      held     <= 0;
    end else begin
      // Count closed cycles and wakes per gate
      for (int unit = 0; unit < 8; unit++) begin
        if (cfg_gating && !gates[unit]) gate_closed[unit]++;
        if (cfg_gating && gates[unit] && !gates_q[unit]) gate_wakes[unit]++;
      end
      if (seq_buf_sleep && !sleep_q) buf_sleeps++;

      // A request taken by the FFT is held there until its completion
      if (held > 0 || seq_fft_req_valid) begin
        if (held > 0) fft_held_cycles++;
        if (held > 0 && fft_idle) fft_idle_held_cycles++;
        if (!seq_gate_fft || !seq_gate_buf)
          fail($sformatf(
               "gate: FFT %0d, buffer %0d, fft_idle %0d with %0d requests inside the FFT",
               seq_gate_fft,
               seq_gate_buf,
               fft_idle,
               held
               ));
        if (held > 0 && seq_buf_sleep) fail("gate: input buffer asleep with a request in the FFT");
        if (held > 0 && !seq_gate_rs && !seq_gate_chest && !seq_gate_eq) fft_alone_cycles++;
        if (held > 0 && cfg_gating && !gating_q) gating_rises_busy++;
        if (held > 0 && !cfg_gating && gating_q) gating_falls_busy++;
      end

      if (seq_srst) held <= 0;
      else held <= held + int'(seq_fft_req_valid && fft_req_ready) - int'(fft_done_valid);
      gate_state = gates;
      gates_q  <= gates;
      gating_q <= cfg_gating;
      sleep_q  <= seq_buf_sleep;
    end
  end

endmodule

bind snp_seq tb_top_gate_monitor u_tb_top_gate_monitor (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_gating       (cfg_gating),
    .seq_srst         (seq_srst),
    .seq_fft_req_valid(seq_fft_req_valid),
    .fft_req_ready    (fft_req_ready),
    .fft_done_valid   (fft_done_valid),
    .fft_idle         (fft_idle),
    .seq_gate_fe      (seq_gate_fe),
    .seq_gate_fft     (seq_gate_fft),
    .seq_gate_buf     (seq_gate_buf),
    .seq_gate_grid    (seq_gate_grid),
    .seq_gate_rs      (seq_gate_rs),
    .seq_gate_chest   (seq_gate_chest),
    .seq_gate_eq      (seq_gate_eq),
    .seq_gate_csr     (seq_gate_csr),
    .seq_buf_sleep    (seq_buf_sleep)
);

// Reference-signal streams against rs_idle, on the free-running clock
module tb_top_rs_monitor (
    input logic clk,
    input logic rst_n,
    input logic rs_dmrs_valid,
    input logic rs_data_valid,
    input logic rs_idle
);

  import tb_top_pkg::*;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && rs_idle && (rs_dmrs_valid || rs_data_valid)) begin
      if (rs_idle_open_cycles == 0)
        fail($sformatf(
             "gate: rs_idle high with a stream open (DMRS %0d, data %0d)",
             rs_dmrs_valid,
             rs_data_valid
             ));
      rs_idle_open_cycles++;
    end
  end

endmodule

bind snp_rs tb_top_rs_monitor u_tb_top_rs_monitor (
    .clk          ($root.tb_top.clk),
    .rst_n        (rst_n),
    .rs_dmrs_valid(rs_dmrs_valid),
    .rs_data_valid(rs_data_valid),
    .rs_idle      (rs_idle)
);

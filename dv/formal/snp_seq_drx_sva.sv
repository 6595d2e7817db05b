// DRX sleep checkers

module snp_seq_drx_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        cfg_gating,
    input logic        cfg_drx_enable,
    input logic        csr_push_req,
    input logic        seq_srst_busy,
    input logic        seq_units_idle,
    input logic        seq_job_units_idle,
    input logic        seq_core_idle,
    input logic        seq_smp_valid,
    input logic [ 1:0] drx_state,
    input logic        seq_asleep,
    input logic        seq_drx_drain,
    input logic        seq_drx_hold_fe,
    input logic        seq_drx_hold_pss,
    input logic        seq_drx_hold_trk,
    input logic        seq_drx_open_fft,
    input logic [31:0] seq_drx_slept
);

  localparam logic [1:0] AWAKE = 2'd0;
  localparam logic [1:0] DRAIN = 2'd3;

  logic        asleep_q;
  logic        allowed_q;
  logic        entry_q;
  logic        drain_entry_q;
  logic        awake_q;
  logic        push_q;
  logic        sample_q;
  logic [31:0] slept_q;

  // Keep the previous cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asleep_q  <= 1'b0;
      allowed_q <= 1'b0;
      entry_q   <= 1'b0;
      drain_entry_q <= 1'b0;
      awake_q   <= 1'b1;
      push_q    <= 1'b0;
      sample_q  <= 1'b0;
      slept_q   <= 32'd0;
    end else begin
      asleep_q  <= seq_asleep;
      allowed_q <= cfg_drx_enable && cfg_gating && !seq_srst_busy;
      entry_q   <= seq_units_idle && seq_core_idle && !csr_push_req;
      drain_entry_q <= seq_job_units_idle && seq_core_idle && !csr_push_req;
      awake_q   <= drx_state == AWAKE;
      push_q    <= csr_push_req;
      sample_q  <= seq_smp_valid;
      slept_q   <= seq_drx_slept;
    end
  end

  wire held = seq_drx_hold_fe || seq_drx_hold_pss || seq_drx_hold_trk || seq_drx_open_fft;
  wire entered = seq_asleep && !asleep_q;
  wire slept_moved = seq_drx_slept != slept_q;
  wire slept_step = seq_drx_slept == slept_q + 32'd1;
  wire drain_started = drx_state == DRAIN && awake_q;
  wire drain_held = seq_drx_hold_fe && seq_drx_hold_pss && seq_drx_hold_trk;

`ifdef FORMAL
  a_drx_allowed :
  assert property (@(posedge clk) !rst_n || !seq_asleep || allowed_q);

  a_drx_entry :
  assert property (@(posedge clk) !rst_n || !entered || entry_q);

  a_drx_push_wakes :
  assert property (@(posedge clk) !rst_n || !push_q || !seq_asleep);

  a_drx_drain_entry :
  assert property (@(posedge clk) !rst_n || !drain_started || drain_entry_q && allowed_q);

  a_drx_drain_hold :
  assert property (@(posedge clk) !rst_n || !seq_drx_drain || drain_held && drx_state == DRAIN);

  a_drx_hold_state :
  assert property (@(posedge clk) !rst_n || !held || drx_state != AWAKE);

  a_drx_slept_count :
  assert property (@(posedge clk) !rst_n || !slept_moved || asleep_q && sample_q && slept_step);

  a_drx_slept_saturate :
  assert property (@(posedge clk) !rst_n || slept_q != 32'hFFFF_FFFF || !slept_moved);
`else
  a_drx_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) seq_asleep |-> allowed_q)
  else $error("snp_seq_drx: asleep without DRX_CFG.ENABLE and GATE_CFG.GATING");

  a_drx_entry :
  assert property (@(posedge clk) disable iff (!rst_n) entered |-> entry_q)
  else $error("snp_seq_drx: fell asleep with a unit busy, work in flight or a push");

  a_drx_push_wakes :
  assert property (@(posedge clk) disable iff (!rst_n) push_q |-> !seq_asleep)
  else $error("snp_seq_drx: still asleep after a push");

  a_drx_drain_entry :
  assert property (@(posedge clk) disable iff (!rst_n) drain_started |-> drain_entry_q && allowed_q)
  else $error("snp_seq_drx: started the drain with a unit busy, work in flight or a push");

  a_drx_drain_hold :
  assert property (@(posedge clk) disable iff (!rst_n) seq_drx_drain |->
      drain_held && drx_state == DRAIN)
  else $error("snp_seq_drx: a fed unit not held during the drain");

  a_drx_hold_state :
  assert property (@(posedge clk) disable iff (!rst_n) held |-> drx_state != AWAKE)
  else $error("snp_seq_drx: a unit held or opened by its lead while awake");

  a_drx_slept_count :
  assert property (@(posedge clk) disable iff (!rst_n) slept_moved |->
      asleep_q && sample_q && slept_step)
  else $error("snp_seq_drx: DRX_SLEPT moved without a sample asleep");

  a_drx_slept_saturate :
  assert property (@(posedge clk) disable iff (!rst_n) slept_q == 32'hFFFF_FFFF |-> !slept_moved)
  else $error("snp_seq_drx: DRX_SLEPT wrapped");
`endif

endmodule

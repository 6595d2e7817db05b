// Sequencer clock gates and RAM sleep

module snp_seq_gate (
    clk,
    rst_n,
    cfg_gating,
    seq_srst_busy,
    apb_psel,
    csr_push_req,
    seq_queue_pop,
    seq_commit,
    seq_smp_valid,
    seq_smp_boundary,
    seq_fft_req_valid,
    seq_job_valid,
    seq_bank_alloc,
    seq_bank_release,
    seq_grid_ramp_valid,
    seq_drx_open_fft,
    seq_drx_hold_pss,
    seq_drx_hold_trk,
    seq_search_run,
    seq_search_end,
    seq_search_active,
    seq_sss_start,
    seq_core_idle,
    seq_asleep,
    seq_queue_count,
    seq_requests_pending,
    seq_slots,
    seq_ctx_used,
    fe_idle,
    fe_buf_we,
    fe_pss_valid,
    fft_idle,
    fft_out_valid,
    fft_out_inverse,
    fft_cp_valid,
    chest_ifft_valid,
    grid_idle,
    chest_grid_req,
    eq_grid_req,
    sss_grid_req,
    rs_idle,
    chest_rs_start,
    eq_rs_start,
    chest_idle,
    eq_est_req,
    eq_sym_done,
    eq_job_done,
    eq_idle,
    pss_idle,
    sss_idle,
    sss_job_done,
    trk_idle,
    chest_trk_valid,
    csr_trk_clear,
    seq_gate_fe,
    seq_gate_fft,
    seq_gate_buf,
    seq_gate_grid,
    seq_gate_rs,
    seq_gate_chest,
    seq_gate_eq,
    seq_gate_csr,
    seq_gate_pss,
    seq_gate_sss,
    seq_gate_trk,
    seq_gate_core,
    seq_buf_sleep,
    seq_ram_sleep
);

  `include "snp_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cfg_gating;
  input wire seq_srst_busy;
  input wire apb_psel;
  input wire csr_push_req;
  input wire seq_queue_pop;
  input wire seq_commit;
  input wire seq_smp_valid;
  input wire seq_smp_boundary;
  input wire seq_fft_req_valid;
  input wire seq_job_valid;
  input wire seq_bank_alloc;
  input wire seq_bank_release;
  input wire seq_grid_ramp_valid;
  input wire seq_drx_open_fft;
  input wire seq_drx_hold_pss;
  input wire seq_drx_hold_trk;
  input wire seq_search_run;
  input wire seq_search_end;
  input wire seq_search_active;
  input wire seq_sss_start;
  input wire seq_core_idle;
  input wire seq_asleep;
  input wire [3:0] seq_queue_count;
  input wire seq_requests_pending;
  input wire [1:0] seq_slots;
  input wire [2:0] seq_ctx_used;
  input wire fe_idle;
  input wire fe_buf_we;
  input wire fe_pss_valid;
  input wire fft_idle;
  input wire fft_out_valid;
  input wire fft_out_inverse;
  input wire fft_cp_valid;
  input wire chest_ifft_valid;
  input wire grid_idle;
  input wire chest_grid_req;
  input wire eq_grid_req;
  input wire sss_grid_req;
  input wire rs_idle;
  input wire chest_rs_start;
  input wire eq_rs_start;
  input wire chest_idle;
  input wire eq_est_req;
  input wire eq_sym_done;
  input wire eq_job_done;
  input wire eq_idle;
  input wire pss_idle;
  input wire sss_idle;
  input wire sss_job_done;
  input wire trk_idle;
  input wire chest_trk_valid;
  input wire csr_trk_clear;
  output wire seq_gate_fe;
  output wire seq_gate_fft;
  output wire seq_gate_buf;
  output wire seq_gate_grid;
  output wire seq_gate_rs;
  output wire seq_gate_chest;
  output wire seq_gate_eq;
  output wire seq_gate_csr;
  output wire seq_gate_pss;
  output wire seq_gate_sss;
  output wire seq_gate_trk;
  output wire seq_gate_core;
  output wire seq_buf_sleep;
  output wire [SNP_RAM_GROUPS-1:0] seq_ram_sleep;

  reg  seq_buf_sleep_q;

  // Open every gate while gating is off or around the soft reset
  wire seq_open_all = !cfg_gating || seq_srst_busy;

  // Open each gate for work in the unit or a request headed for it. Samples,
  // search taps and boundaries are not requests while the block sleeps or
  // while the unit waits for its lead.
  assign seq_gate_fe = seq_open_all || seq_smp_valid || !fe_idle;
  assign seq_gate_fft = seq_open_all || seq_fft_req_valid || chest_ifft_valid || !fft_idle ||
      seq_drx_open_fft;
  assign seq_gate_buf = seq_gate_fft || fe_buf_we;
  assign seq_gate_grid = seq_open_all || !grid_idle || fft_out_valid || chest_grid_req ||
      eq_grid_req || sss_grid_req || seq_bank_alloc || seq_bank_release || seq_grid_ramp_valid;
  assign seq_gate_rs = seq_open_all || !rs_idle || chest_rs_start || eq_rs_start;
  assign seq_gate_chest = seq_open_all || !chest_idle || seq_job_valid || eq_est_req ||
      eq_sym_done || eq_job_done;
  assign seq_gate_eq = seq_open_all || !eq_idle || seq_job_valid;
  assign seq_gate_csr = seq_open_all || apb_psel || seq_commit;

  // snp_pss runs every cycle of a search, from its decimated-sample FIFO
  assign seq_gate_pss = seq_open_all || !pss_idle || seq_search_run || seq_search_end ||
      fe_pss_valid && !seq_drx_hold_pss;
  assign seq_gate_sss = seq_open_all || !sss_idle || seq_job_valid || seq_sss_start ||
      seq_search_end;
  assign seq_gate_trk = seq_open_all || !trk_idle || seq_smp_boundary && !seq_drx_hold_trk ||
      fft_cp_valid || fft_out_valid && fft_out_inverse || chest_trk_valid || csr_trk_clear;

  // Keep the queue, dispatch, slots and search running for a few cycles
  // after their last work, so that the event, status and push answers they
  // register on the way out still get their clock edge. A pop in DRX sleep
  // counts as work, because its rejection event needs the edge after it.
  localparam [1:0] SEQ_CORE_TAIL = 2'd3;
  reg  [1:0] seq_core_tail;
  wire       seq_core_work = !seq_core_idle || seq_queue_count != 4'd0 && !seq_asleep;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_core_tail <= SEQ_CORE_TAIL;
    end else if (seq_open_all || apb_psel || csr_push_req || seq_queue_pop || seq_core_work ||
                 eq_job_done || sss_job_done) begin
      seq_core_tail <= SEQ_CORE_TAIL;
    end else if (seq_core_tail != 2'd0) begin
      seq_core_tail <= seq_core_tail - 2'd1;
    end
  end

  // A push request always comes inside an access, so apb_psel covers it,
  // and snp_csr waits for this enable before it requests one.
  assign seq_gate_core = seq_open_all || apb_psel || seq_core_work || eq_job_done ||
      sss_job_done || seq_core_tail != 2'd0;

  // Sleep the input buffer while no slot can need its samples
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_buf_sleep_q <= 1'b0;
    end else begin
      seq_buf_sleep_q <= !seq_open_all && !seq_requests_pending && fft_idle;
    end
  end

  // Sleep every other RAM group while its unit has no job that can use it
  reg [SNP_RAM_GROUPS-1:1] seq_ram_sleep_q;
  wire seq_no_slot = seq_slots == 2'd0 && !seq_search_active;
  wire seq_no_ctx = seq_ctx_used == 3'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_ram_sleep_q <= {(SNP_RAM_GROUPS - 1) {1'b0}};
    end else begin
      seq_ram_sleep_q[SNP_RAM_GRID] <= !seq_open_all && seq_no_slot && grid_idle;
      seq_ram_sleep_q[SNP_RAM_CHEST] <= !seq_open_all && seq_no_slot && seq_no_ctx && chest_idle;
      seq_ram_sleep_q[SNP_RAM_EQ] <= !seq_open_all && seq_no_slot && seq_no_ctx && eq_idle;
      seq_ram_sleep_q[SNP_RAM_PSS]   <= !seq_open_all && !seq_search_active && !seq_search_run &&
          pss_idle;
      seq_ram_sleep_q[SNP_RAM_SSS] <= !seq_open_all && seq_no_slot && seq_no_ctx && sss_idle;
      seq_ram_sleep_q[SNP_RAM_TRK] <= !seq_open_all && seq_no_slot && trk_idle;
    end
  end

  assign seq_buf_sleep = seq_buf_sleep_q;
  assign seq_ram_sleep = {seq_ram_sleep_q, seq_buf_sleep_q};

endmodule

// Data-RE scanner

module snp_eq_scan (
    clk,
    rst_n,
    test_en,
    seq_srst,
    seq_job_valid,
    seq_job_ctx,
    seq_job_bank,
    seq_job_late,
    seq_job_desc,
    grid_written,
    chest_est_ready,
    chest_est_early,
    chest_est_fill,
    scan_est_return,
    eq_grid_req,
    eq_grid_bank,
    eq_grid_sym,
    eq_grid_sc,
    grid_eq_gnt,
    eq_rs_start,
    eq_rs_desc,
    eq_rs_sym,
    rs_data_valid,
    eq_rs_ready,
    rs_data_sc,
    rs_data_last,
    rs_data_empty,
    eq_sym_done,
    eq_sym_done_ctx,
    eq_sym_done_sym,
    scan_credit_ok,
    scan_issue,
    scan_ctx,
    scan_issue_last,
    scan_two_layers,
    scan_modulation,
    scan_format,
    scan_tag,
    scan_nodata_done,
    scan_nodata_ctx,
    scan_idle
);

  `include "snp_defs.vh"

  localparam integer WRITTEN_FLAGS = SNP_BANKS * SNP_SYMBOLS;
  localparam integer READY_FLAGS = SNP_JOB_CTX * SNP_SYMBOLS;

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire seq_srst;
  input wire seq_job_valid;
  input wire [SNP_JOB_CTX_W-1:0] seq_job_ctx;
  input wire seq_job_bank;
  input wire seq_job_late;
  input wire [SNP_DESC_W-1:0] seq_job_desc;
  input wire [WRITTEN_FLAGS-1:0] grid_written;
  input wire [READY_FLAGS-1:0] chest_est_ready;
  input wire [READY_FLAGS-1:0] chest_est_early;
  input wire [SNP_SC_W-1:0] chest_est_fill;
  input wire scan_est_return;
  output wire eq_grid_req;
  output reg eq_grid_bank;
  output reg [SNP_SYM_W-1:0] eq_grid_sym;
  output wire [SNP_SC_W-1:0] eq_grid_sc;
  input wire grid_eq_gnt;
  output reg eq_rs_start;
  output reg [SNP_DESC_W-1:0] eq_rs_desc;
  output reg [SNP_SYM_W-1:0] eq_rs_sym;
  input wire rs_data_valid;
  output wire eq_rs_ready;
  input wire [SNP_SC_W-1:0] rs_data_sc;
  input wire rs_data_last;
  input wire rs_data_empty;
  output reg eq_sym_done;
  output reg [SNP_JOB_CTX_W-1:0] eq_sym_done_ctx;
  output reg [SNP_SYM_W-1:0] eq_sym_done_sym;
  input wire scan_credit_ok;
  output wire scan_issue;
  output reg [SNP_JOB_CTX_W-1:0] scan_ctx;
  output wire scan_issue_last;
  output wire scan_two_layers;
  output wire [SNP_D0_MOD_W-1:0] scan_modulation;
  output wire scan_format;
  output wire [SNP_D0_TAG_W-1:0] scan_tag;
  output reg scan_nodata_done;
  output reg [SNP_JOB_CTX_W-1:0] scan_nodata_ctx;
  output wire scan_idle;

  localparam integer CTX = SNP_JOB_CTX;
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_START = 2'd1;
  localparam [1:0] STATE_STREAM = 2'd2;
  localparam [1:0] STATE_DRAIN = 2'd3;

  // Job table
  reg [CTX-1:0] scan_active;
  reg [CTX-1:0] scan_late;
  reg [CTX-1:0] scan_bank;
  reg [CTX-1:0] scan_has_data;
  reg [CTX-1:0] scan_older[0:CTX-1];
  reg [3:0] scan_sym[0:CTX-1];
  reg [3:0] scan_end_sym[0:CTX-1];
  reg [3:0] scan_last_data_sym[0:CTX-1];
  wire [CTX*SNP_DESC_W-1:0] scan_desc;

  // Data symbols of the dispatched job
  wire [31:0] desc_word0 = seq_job_desc[31:0];
  wire [31:0] desc_word3 = seq_job_desc[127:96];
  wire [31:0] desc_word4 = seq_job_desc[159:128];
  wire [3:0] desc_start = desc_word0[SNP_D0_START_SYM_LSB+:4];
  wire [3:0] desc_count = desc_word0[SNP_D0_NUM_SYM_LSB+:4];
  wire [3:0] desc_end = desc_start + desc_count - 4'd1;
  wire desc_pdsch = desc_word0[SNP_D0_TYPE_LSB+:SNP_D0_TYPE_W] == SNP_JOB_PDSCH;
  wire desc_search = desc_word0[SNP_D0_TYPE_LSB+:SNP_D0_TYPE_W] == SNP_JOB_SEARCH;
  wire [13:0] desc_dmrs_pos = desc_word4[SNP_D4_DMRS_POS_LSB+:14];
  wire desc_double = desc_word3[SNP_D3_DOUBLE_BIT];
  wire desc_type2 = desc_word3[SNP_D3_DMRS_TYPE_BIT];
  wire [1:0] desc_nodata = desc_word3[SNP_D3_CDM_NODATA_LSB+:SNP_D3_CDM_NODATA_W];
  wire desc_full_cdm = desc_type2 ? desc_nodata == 2'd3 : desc_nodata >= 2'd2;
  wire [13:0] desc_dmrs_all = desc_dmrs_pos | (desc_double ? {desc_dmrs_pos[12:0], 1'b0} : 14'd0);
  reg [13:0] desc_data_mask;
  reg [3:0] desc_last_data;
  integer sym_index;

  always @(*) begin
    desc_last_data = 4'd0;
    for (sym_index = 0; sym_index < SNP_SYMBOLS; sym_index = sym_index + 1) begin
      desc_data_mask[sym_index] = sym_index[3:0] >= desc_start && sym_index[3:0] <= desc_end &&
          !(desc_pdsch && desc_full_cdm && desc_dmrs_all[sym_index]);
      if (desc_data_mask[sym_index]) begin
        desc_last_data = sym_index[3:0];
      end
    end
  end

  // Pick the next (job, symbol)
  reg [CTX-1:0] pick_oldest;
  reg [CTX-1:0] pick_slot;
  reg [CTX-1:0] pick_normal;
  reg [CTX-1:0] pick_late;
  reg [CTX-1:0] pick_ready;
  reg           pick_bank;
  reg           pick_valid;
  reg [    2:0] pick_ctx;
  reg [    4:0] grid_index;
  reg [    6:0] est_index;

  always @(*) begin : pick_next
    integer base_index;
    integer job;
    integer other;
    pick_bank = 1'b0;
    for (job = 0; job < CTX; job = job + 1) begin
      pick_oldest[job] = scan_active[job] && !scan_late[job];
      pick_late[job]   = scan_active[job] && scan_late[job];
      for (other = 0; other < CTX; other = other + 1) begin
        if (other != job && scan_active[other] && !scan_late[other] && scan_older[other][job]) begin
          pick_oldest[job] = 1'b0;
        end
        if (other != job && scan_active[other] && scan_late[other] && scan_older[other][job]) begin
          pick_late[job] = 1'b0;
        end
      end
      if (pick_oldest[job]) begin
        pick_bank = scan_bank[job];
      end
      base_index = job * SNP_SYMBOLS;
      grid_index = {1'b0, scan_sym[job]} + (scan_bank[job] ? 5'd14 : 5'd0);
      est_index = base_index[6:0] + {3'd0, scan_sym[job]};
      pick_ready[job] = grid_written[grid_index] &&
          (chest_est_ready[est_index] || chest_est_early[est_index]);
    end
    for (job = 0; job < CTX; job = job + 1) begin
      pick_slot[job] = scan_active[job] && !scan_late[job] && scan_bank[job] == pick_bank;
    end
    for (job = 0; job < CTX; job = job + 1) begin
      pick_normal[job] = pick_slot[job];
      for (other = 0; other < CTX; other = other + 1) begin
        if (other != job && pick_slot[other] && (scan_sym[other] < scan_sym[job] ||
            (scan_sym[other] == scan_sym[job] && scan_older[other][job]))) begin
          pick_normal[job] = 1'b0;
        end
      end
    end
    pick_valid = 1'b0;
    pick_ctx   = 3'd0;
    for (job = CTX - 1; job >= 0; job = job - 1) begin
      if (pick_normal[job] && pick_ready[job]) begin
        pick_valid = 1'b1;
        pick_ctx   = job[2:0];
      end
    end
    for (job = CTX - 1; job >= 0; job = job - 1) begin
      if (pick_late[job] && pick_ready[job]) begin
        pick_valid = 1'b1;
        pick_ctx   = job[2:0];
      end
    end
  end

  // Estimate subcarriers open to the symbol
  // A symbol may start on an estimate that snp_chest still writes, and then
  // reads only below chest_est_fill. The bound is registered, so it lags the
  // flags by a cycle and never runs ahead of the written words.
  wire [6:0] current_index = {1'b0, scan_ctx, 3'd0} + {2'd0, scan_ctx, 2'd0} +
      {3'd0, scan_ctx, 1'b0} + {3'd0, eq_grid_sym};
  reg scan_est_full;
  reg [SNP_SC_W-1:0] scan_est_fill;
  wire scan_est_covers = scan_est_full || rs_data_sc < scan_est_fill;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_est_full <= 1'b0;
      scan_est_fill <= {SNP_SC_W{1'b0}};
    end else begin
      scan_est_full <= chest_est_ready[current_index];
      scan_est_fill <= chest_est_early[current_index] ? chest_est_fill : {SNP_SC_W{1'b0}};
    end
  end

  // Symbol state machine
  reg [1:0] scan_state;
  reg scan_pace;
  reg [3:0] scan_outstanding;
  reg [1:0] scan_current_mod;
  reg scan_current_two;
  reg scan_current_format;
  reg [3:0] scan_current_tag;
  reg scan_current_last_sym;
  wire scan_grant = eq_grid_req && grid_eq_gnt;
  wire       scan_sym_end = ((scan_state == STATE_START || scan_state == STATE_STREAM) &&
      rs_data_empty) ||
      (scan_state == STATE_DRAIN && scan_outstanding == 4'd0);
  // Count returns from the issue pipeline rather than chest_est_rvalid, because a read granted
  // just before the soft reset can still be answered after it.
  wire [3:0] scan_outstanding_next = scan_outstanding + {3'd0, scan_grant} -
      {3'd0, scan_est_return};

  assign eq_grid_req = scan_state == STATE_STREAM && rs_data_valid && scan_credit_ok && !scan_pace &&
      scan_est_covers && !seq_srst;
  assign eq_rs_ready = scan_grant;
  assign eq_grid_sc = rs_data_sc;
  assign scan_issue = scan_grant;
  assign scan_issue_last = scan_current_last_sym && rs_data_last;
  assign scan_two_layers = scan_current_two;
  assign scan_modulation = scan_current_mod;
  assign scan_format = scan_current_format;
  assign scan_tag = scan_current_tag;
  // Sleep between symbols. A ready (job, symbol) is a pending request, so it
  // drops scan_idle and opens the unit gate from the flags alone.
  assign scan_idle = scan_state == STATE_IDLE && !pick_valid && scan_outstanding == 4'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_state       <= STATE_IDLE;
      scan_pace        <= 1'b0;
      scan_outstanding <= 4'd0;
      eq_rs_start      <= 1'b0;
      eq_sym_done      <= 1'b0;
      scan_nodata_done <= 1'b0;
      scan_active      <= {CTX{1'b0}};
    end else if (seq_srst) begin
      scan_state       <= STATE_IDLE;
      scan_pace        <= 1'b0;
      scan_outstanding <= 4'd0;
      eq_rs_start      <= 1'b0;
      eq_sym_done      <= 1'b0;
      scan_nodata_done <= 1'b0;
      scan_active      <= {CTX{1'b0}};
    end else begin
      eq_rs_start      <= 1'b0;
      eq_sym_done      <= 1'b0;
      scan_nodata_done <= 1'b0;
      scan_pace        <= scan_grant && scan_current_two;
      scan_outstanding <= scan_outstanding_next;

      // Take a dispatched job, but no search, which has no beats
      if (seq_job_valid && !desc_search) begin
        scan_active[seq_job_ctx] <= 1'b1;
      end

      case (scan_state)
        STATE_IDLE: begin
          if (pick_valid) begin
            eq_rs_start <= 1'b1;
            scan_state  <= STATE_START;
          end
        end
        STATE_START: begin
          scan_state <= STATE_STREAM;
        end
        STATE_STREAM: begin
          if (scan_grant && rs_data_last) begin
            scan_state <= STATE_DRAIN;
          end
        end
        default: ;
      endcase

      // Close the symbol and step the job
      if (scan_sym_end) begin
        scan_state  <= STATE_IDLE;
        eq_sym_done <= 1'b1;
        if (scan_sym[scan_ctx] == scan_end_sym[scan_ctx]) begin
          scan_active[scan_ctx] <= 1'b0;
          scan_nodata_done      <= !scan_has_data[scan_ctx];
        end
      end
    end
  end

  // Context and symbol of the symbol and of its completions
  always @(posedge clk) begin
    if (scan_state == STATE_IDLE && pick_valid) begin
      scan_ctx <= pick_ctx;
    end
    if (scan_sym_end) begin
      eq_sym_done_ctx <= scan_ctx;
      eq_sym_done_sym <= scan_sym[scan_ctx];
      scan_nodata_ctx <= scan_ctx;
    end
  end

  // Job table contents
  always @(posedge clk or negedge rst_n) begin : update_jobs
    integer job;
    if (!rst_n) begin
      for (job = 0; job < CTX; job = job + 1) begin
        scan_sym[job]   <= 4'd0;
        scan_older[job] <= {CTX{1'b0}};
      end
    end else begin
      if (scan_sym_end && !seq_srst) begin
        scan_sym[scan_ctx] <= scan_sym[scan_ctx] + 4'd1;
      end
      if (seq_job_valid) begin
        scan_sym[seq_job_ctx] <= desc_start;
        for (job = 0; job < CTX; job = job + 1) begin
          scan_older[job][seq_job_ctx] <= scan_active[job] && job[2:0] != seq_job_ctx;
          scan_older[seq_job_ctx][job] <= 1'b0;
        end
      end
    end
  end

  // Stop a job with data at its last data symbol, because eq_job_done on its
  // last beat closes the context in snp_chest and a later empty symbol would
  // never become ready.
  always @(posedge clk) begin
    if (seq_job_valid) begin
      scan_end_sym[seq_job_ctx]       <= |desc_data_mask ? desc_last_data : desc_end;
      scan_last_data_sym[seq_job_ctx] <= desc_last_data;
      scan_late[seq_job_ctx]          <= seq_job_late;
      scan_bank[seq_job_ctx]          <= seq_job_bank;
      scan_has_data[seq_job_ctx]      <= |desc_data_mask;
    end
  end

  // Descriptors, one gated word per context
  genvar context_index;
  generate
    for (context_index = 0; context_index < CTX; context_index = context_index + 1) begin : g_desc
      wire                  scan_desc_load = seq_job_valid && seq_job_ctx == context_index;
      wire                  scan_desc_clk;
      reg  [SNP_DESC_W-1:0] scan_desc_word;

      snp_clk_gate u_gate_desc (
          .clk    (clk),
          .en     (scan_desc_load),
          .test_en(test_en),
          .gclk   (scan_desc_clk)
      );

      always @(posedge scan_desc_clk) begin
        scan_desc_word <= seq_job_desc;
      end

      assign scan_desc[context_index*SNP_DESC_W+:SNP_DESC_W] = scan_desc_word;
    end
  endgenerate

  // Latch the fields of the picked (job, symbol)
  wire [SNP_DESC_W-1:0] pick_desc = scan_desc[pick_ctx*SNP_DESC_W+:SNP_DESC_W];
  wire [31:0] pick_word0 = pick_desc[31:0];
  wire scan_pick_load = scan_state == STATE_IDLE && pick_valid;
  wire scan_pick_clk;

  // PBCH is one layer of QPSK whatever MOD and LAYERS say
  wire pick_ssb = pick_word0[SNP_D0_TYPE_LSB+:SNP_D0_TYPE_W] == SNP_JOB_SSB;
  wire [1:0] pick_mod = pick_ssb ? 2'd0 : pick_word0[SNP_D0_MOD_LSB+:SNP_D0_MOD_W];
  wire pick_two = !pick_ssb && pick_word0[SNP_D0_LAYERS_BIT];

  snp_clk_gate u_gate_pick (
      .clk    (clk),
      .en     (scan_pick_load),
      .test_en(test_en),
      .gclk   (scan_pick_clk)
  );

  always @(posedge scan_pick_clk) begin
    eq_rs_desc            <= pick_desc;
    eq_rs_sym             <= scan_sym[pick_ctx];
    eq_grid_bank          <= scan_bank[pick_ctx];
    eq_grid_sym           <= scan_sym[pick_ctx];
    scan_current_mod      <= pick_mod;
    scan_current_two      <= pick_two;
    scan_current_format   <= pick_word0[SNP_D0_FORMAT_BIT];
    scan_current_tag      <= pick_word0[SNP_D0_TAG_LSB+:SNP_D0_TAG_W];
    scan_current_last_sym <= scan_sym[pick_ctx] == scan_last_data_sym[pick_ctx];
  end

endmodule

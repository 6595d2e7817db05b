// Sequencer job contexts and events

module snp_seq_ctx (
    clk,
    rst_n,
    seq_srst,
    seq_dispatch,
    seq_late_go,
    seq_search_go,
    seq_dispatch_bank,
    seq_head_desc,
    seq_late_pending_bank,
    seq_late_pending_desc,
    seq_late_reject,
    seq_no_bank_reject,
    seq_late_drop,
    eq_job_done,
    eq_job_done_ctx,
    eq_job_done_flagged,
    sss_job_done,
    sss_job_done_ctx,
    seq_search_sss_take,
    seq_search_done,
    seq_search_ctx,
    seq_free_ctx,
    seq_ctx_available,
    seq_done_busy,
    seq_done_in_slot,
    seq_done_bank,
    seq_ctx_any,
    seq_ctx_used,
    seq_event_valid,
    seq_event_code,
    seq_event_tag,
    seq_event_irq,
    seq_job_late_set,
    seq_job_no_bank_set
);

  `include "snp_defs.vh"
  `include "snp_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire seq_srst;
  input wire seq_dispatch;
  input wire seq_late_go;
  input wire seq_search_go;
  input wire seq_dispatch_bank;
  input wire [SNP_DESC_W-1:0] seq_head_desc;
  input wire seq_late_pending_bank;
  input wire [SNP_DESC_W-1:0] seq_late_pending_desc;
  input wire seq_late_reject;
  input wire seq_no_bank_reject;
  input wire seq_late_drop;
  input wire eq_job_done;
  input wire [2:0] eq_job_done_ctx;
  input wire eq_job_done_flagged;
  input wire sss_job_done;
  input wire [2:0] sss_job_done_ctx;
  input wire seq_search_sss_take;
  input wire seq_search_done;
  input wire [2:0] seq_search_ctx;
  output reg [2:0] seq_free_ctx;
  output reg seq_ctx_available;
  output wire seq_done_busy;
  output wire seq_done_in_slot;
  output wire seq_done_bank;
  output wire seq_ctx_any;
  output reg [2:0] seq_ctx_used;
  output reg seq_event_valid;
  output reg [3:0] seq_event_code;
  output reg [3:0] seq_event_tag;
  output reg seq_event_irq;
  output reg seq_job_late_set;
  output reg seq_job_no_bank_set;

  // Job contexts
  reg [5:0] seq_ctx_valid;
  reg [5:0] seq_ctx_bank;
  reg [5:0] seq_ctx_irq;
  reg [3:0] seq_ctx_tag[0:SNP_JOB_CTX-1];
  reg [5:0] seq_ctx_search;
  reg [5:0] seq_ctx_ssb;
  reg [5:0] seq_ctx_half;
  reg [5:0] seq_ctx_flagged;

  // Finished SSB jobs and searches waiting behind a finished snp_eq job
  reg seq_sss_done_q;
  reg [2:0] seq_sss_done_ctx_q;
  reg seq_srch_done_q;
  reg [2:0] seq_srch_done_ctx_q;


  // Head fields
  wire [1:0] seq_head_type = seq_head_desc[SNP_D0_TYPE_LSB+:SNP_D0_TYPE_W];
  wire [3:0] seq_head_tag = seq_head_desc[SNP_D0_TAG_LSB+:SNP_D0_TAG_W];
  wire [3:0] seq_late_tag = seq_late_pending_desc[SNP_D0_TAG_LSB+:SNP_D0_TAG_W];

  // Lowest free context
  always @(*) begin : find_free_ctx
    integer index;
    seq_free_ctx      = 3'd0;
    seq_ctx_available = 1'b0;
    for (index = SNP_JOB_CTX - 1; index >= 0; index = index - 1) begin
      if (!seq_ctx_valid[index]) begin
        seq_free_ctx      = index[2:0];
        seq_ctx_available = 1'b1;
      end
    end
  end

  // One finished job per cycle: snp_eq, then a held SSB job, then a held search
  wire seq_done_eq = eq_job_done;
  wire seq_done_sss = !eq_job_done && seq_sss_done_q;
  wire seq_done_srch = !eq_job_done && !seq_sss_done_q && seq_srch_done_q;
  assign seq_done_busy = eq_job_done || seq_sss_done_q || seq_srch_done_q;
  wire [2:0] seq_done_ctx = seq_done_eq ? eq_job_done_ctx :
      seq_done_sss ? seq_sss_done_ctx_q : seq_srch_done_ctx_q;
  wire seq_done_flagged = (seq_done_eq && eq_job_done_flagged) || seq_ctx_flagged[seq_done_ctx];

  // Track job contexts
  wire seq_take_ctx = seq_dispatch || seq_late_go;
  // An SSB job ends with the later of its record and its last beat
  wire seq_done_first_half = seq_done_busy && seq_ctx_valid[seq_done_ctx] &&
      seq_ctx_ssb[seq_done_ctx] && !seq_ctx_half[seq_done_ctx];
  wire seq_done = seq_done_busy && seq_ctx_valid[seq_done_ctx] && !seq_done_first_half;
  assign seq_done_bank = seq_ctx_bank[seq_done_ctx];
  assign seq_done_in_slot = seq_done && !seq_ctx_search[seq_done_ctx];
  wire [5:0] seq_ctx_next = (seq_ctx_valid & ~({5'd0, seq_done} << seq_done_ctx)) |
      ({5'd0, seq_take_ctx} << seq_free_ctx);
  reg [2:0] seq_ctx_count;
  always @(*) begin : count_ctx
    integer index;
    seq_ctx_count = 3'd0;
    for (index = 0; index < SNP_JOB_CTX; index = index + 1) begin
      seq_ctx_count = seq_ctx_count + {2'd0, seq_ctx_next[index]};
    end
  end

  always @(posedge clk or negedge rst_n) begin : update_ctx
    integer index;
    if (!rst_n) begin
      seq_ctx_valid <= 6'd0;
      seq_ctx_bank <= 6'd0;
      seq_ctx_irq <= 6'd0;
      seq_ctx_used <= 3'd0;
      seq_ctx_search <= 6'd0;
      seq_ctx_ssb <= 6'd0;
      seq_ctx_half <= 6'd0;
      seq_ctx_flagged <= 6'd0;
      for (index = 0; index < SNP_JOB_CTX; index = index + 1) begin
        seq_ctx_tag[index] <= 4'd0;
      end
    end else if (seq_srst) begin
      seq_ctx_valid <= 6'd0;
      seq_ctx_used  <= 3'd0;
      seq_ctx_half  <= 6'd0;
    end else begin
      seq_ctx_valid <= seq_ctx_next;
      seq_ctx_used  <= seq_ctx_count;
      if (seq_done_first_half) begin
        seq_ctx_half[seq_done_ctx] <= 1'b1;
        seq_ctx_flagged[seq_done_ctx] <= seq_done_eq && eq_job_done_flagged;
      end
      if (seq_take_ctx) begin
        seq_ctx_half[seq_free_ctx] <= 1'b0;
        seq_ctx_flagged[seq_free_ctx] <= 1'b0;
      end
      if (seq_dispatch) begin
        seq_ctx_ssb[seq_free_ctx] <= seq_head_type == SNP_JOB_SSB;
        seq_ctx_search[seq_free_ctx] <= seq_search_go;
        seq_ctx_bank[seq_free_ctx] <= seq_dispatch_bank;
        seq_ctx_irq[seq_free_ctx] <= seq_head_desc[SNP_D0_IRQ_BIT];
        seq_ctx_tag[seq_free_ctx] <= seq_head_tag;
      end else if (seq_late_go) begin
        seq_ctx_ssb[seq_free_ctx] <= 1'b0;
        seq_ctx_search[seq_free_ctx] <= 1'b0;
        seq_ctx_bank[seq_free_ctx] <= seq_late_pending_bank;
        seq_ctx_irq[seq_free_ctx] <= seq_late_pending_desc[SNP_D0_IRQ_BIT];
        seq_ctx_tag[seq_free_ctx] <= seq_late_tag;
      end
    end
  end

  // Hold finished SSB jobs and searches until the event path is free
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_sss_done_q      <= 1'b0;
      seq_sss_done_ctx_q  <= 3'd0;
      seq_srch_done_q     <= 1'b0;
      seq_srch_done_ctx_q <= 3'd0;
    end else if (seq_srst) begin
      seq_sss_done_q  <= 1'b0;
      seq_srch_done_q <= 1'b0;
    end else begin
      if (sss_job_done && !seq_search_sss_take) begin
        seq_sss_done_q     <= 1'b1;
        seq_sss_done_ctx_q <= sss_job_done_ctx;
      end else if (seq_done_sss) begin
        seq_sss_done_q <= 1'b0;
      end
      if (seq_search_done) begin
        seq_srch_done_q     <= 1'b1;
        seq_srch_done_ctx_q <= seq_search_ctx;
      end else if (seq_done_srch) begin
        seq_srch_done_q <= 1'b0;
      end
    end
  end

  // Write events, a finished job ahead of a rejection
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_event_valid     <= 1'b0;
      seq_event_code      <= SNP_EV_DONE;
      seq_event_tag       <= 4'd0;
      seq_event_irq       <= 1'b0;
      seq_job_late_set    <= 1'b0;
      seq_job_no_bank_set <= 1'b0;
    end else begin
      seq_event_valid     <= seq_done || seq_late_reject || seq_no_bank_reject || seq_late_drop;
      seq_job_late_set    <= seq_late_reject;
      seq_job_no_bank_set <= seq_no_bank_reject || seq_late_drop;
      if (seq_done) begin
        seq_event_code <= seq_done_flagged ? SNP_EV_DONE_FLAGGED : SNP_EV_DONE;
        seq_event_tag  <= seq_ctx_tag[seq_done_ctx];
        seq_event_irq  <= seq_ctx_irq[seq_done_ctx] || seq_done_flagged;
      end else if (seq_late_reject) begin
        seq_event_code <= SNP_EV_LATE;
        seq_event_tag  <= seq_head_tag;
        seq_event_irq  <= 1'b1;
      end else if (seq_no_bank_reject) begin
        seq_event_code <= SNP_EV_NO_BANK;
        seq_event_tag  <= seq_head_tag;
        seq_event_irq  <= 1'b1;
      end else if (seq_late_drop) begin
        seq_event_code <= SNP_EV_NO_BANK;
        seq_event_tag  <= seq_late_tag;
        seq_event_irq  <= 1'b1;
      end
    end
  end

  assign seq_ctx_any = seq_ctx_valid != 6'd0;

endmodule

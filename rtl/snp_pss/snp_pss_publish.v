// PSS candidate table publication

module snp_pss_publish (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        pss_clear,
    input  wire        pss_table_clear,
    input  wire        pss_merging,
    input  wire        pss_merge_done,
    input  wire [ 3:0] seq_cand_lock,
    input  wire [ 3:0] pss_valid,
    input  wire [75:0] pss_pos,
    input  wire [ 7:0] pss_root,
    input  wire [63:0] pss_cfo,
    input  wire [63:0] pss_metric,
    input  wire [15:0] pss_gen,
    input  wire [ 1:0] pss_best_entry,
    output reg  [ 3:0] pss_cand_valid,
    output reg  [83:0] pss_cand_timing,
    output reg  [ 7:0] pss_cand_root,
    output reg  [63:0] pss_cand_cfo,
    output reg  [63:0] pss_cand_metric,
    output reg  [15:0] pss_cand_gen,
    output reg  [ 3:0] pss_cand_fresh,
    output reg  [ 1:0] pss_best,
    output reg         pss_period_done,
    output wire        pss_publish_idle
);

  localparam integer ENTRIES = 4;
  localparam integer INDEX_W = 19;
  localparam integer TIMING_W = 21;
  localparam integer METRIC_W = 16;
  localparam integer CFO_W = 16;
  localparam integer GEN_W = 4;
  localparam [TIMING_W-1:0] TIMING_BACK = 21'd525;

  wire merging = pss_merging;

  // Publish each entry while its lock is low
  reg [ENTRIES-1:0] pss_stale;
  integer pub;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_cand_valid  <= {ENTRIES{1'b0}};
      pss_cand_timing <= {(ENTRIES * TIMING_W) {1'b0}};
      pss_cand_root   <= {(ENTRIES * 2) {1'b0}};
      pss_cand_cfo    <= {(ENTRIES * CFO_W) {1'b0}};
      pss_cand_metric <= {(ENTRIES * METRIC_W) {1'b0}};
      pss_cand_gen    <= {(ENTRIES * GEN_W) {1'b0}};
      pss_best        <= 2'd0;
      pss_stale       <= {ENTRIES{1'b0}};
      pss_cand_fresh  <= {ENTRIES{1'b0}};
      pss_period_done <= 1'b0;
    end else if (pss_clear && pss_table_clear) begin
      pss_cand_valid  <= {ENTRIES{1'b0}};
      pss_best        <= 2'd0;
      pss_stale       <= {ENTRIES{1'b0}};
      pss_cand_fresh  <= {ENTRIES{1'b0}};
      pss_period_done <= 1'b0;
    end else begin
      pss_period_done <= pss_merge_done;
      for (pub = 0; pub < ENTRIES; pub = pub + 1) begin
        if (merging) begin
          pss_stale[pub] <= 1'b1;
        end else if (!seq_cand_lock[pub]) begin
          pss_stale[pub] <= 1'b0;
        end
        // Mark the cycle after a load that can change the fields
        pss_cand_fresh[pub] <= !seq_cand_lock[pub] && (pss_merge_done || pss_stale[pub] && !merging);
        if (!seq_cand_lock[pub] && (!merging || pss_merge_done)) begin
          pss_cand_valid[pub] <= pss_valid[pub];
          pss_cand_timing[pub*TIMING_W+:TIMING_W] <= {pss_pos[pub*INDEX_W+:INDEX_W], 2'b00} - TIMING_BACK;
          pss_cand_root[pub*2+:2] <= pss_root[pub*2+:2];
          pss_cand_cfo[pub*CFO_W+:CFO_W] <= pss_cfo[pub*CFO_W+:CFO_W];
          pss_cand_metric[pub*METRIC_W+:METRIC_W] <= pss_metric[pub*METRIC_W+:METRIC_W];
          pss_cand_gen[pub*GEN_W+:GEN_W] <= pss_gen[pub*GEN_W+:GEN_W];
        end
      end
      if (seq_cand_lock == {ENTRIES{1'b0}} && (!merging || pss_merge_done)) begin
        pss_best <= pss_best_entry;
      end
    end
  end

  assign pss_publish_idle = pss_stale == {ENTRIES{1'b0}} && !pss_period_done;

endmodule

// PSS checker

module snp_pss_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_srst,
    input logic        seq_search_run,
    input logic        seq_smp_valid,
    input logic        fe_pss_valid,
    input logic [ 3:0] seq_cand_lock,
    input logic        tap_drop,
    input logic        dec_drop,
    input logic        hold0_write,
    input logic        hold1_write,
    input logic        walk,
    input logic [ 3:0] walk_pair,
    input logic        merging,
    input logic        table_clear,
    input logic        merge_insert,
    input logic        merge_free,
    input logic [ 1:0] merge_target,
    input logic [15:0] work_gen,
    input logic        challenger_insert,
    input logic [ 3:0] measure_match,
    input logic        merge_best,
    input logic [ 3:0] work_valid,
    input logic [ 1:0] best_entry,
    input logic        track_event,
    input logic        track_walking,
    input logic [18:0] track_newest,
    input logic [ 3:0] pss_cand_valid,
    input logic [83:0] pss_cand_timing,
    input logic [ 7:0] pss_cand_root,
    input logic [63:0] pss_cand_cfo,
    input logic [63:0] pss_cand_metric,
    input logic [15:0] pss_cand_gen,
    input logic        pss_period_done,
    input logic        pss_idle,
    input logic        half_valid,
    input logic [28:0] half_power
);

  // The burst mark is placed on the tap that comes 10 cycles after its sample
  a_tap_latency :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      seq_search_run && seq_smp_valid |-> ##10 fe_pss_valid)
  else $error("snp_pss: search tap not 10 cycles after its sample");

  a_no_tap_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !tap_drop)
  else $error("snp_pss: tap queue overflow");

  a_no_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !dec_drop)
  else $error("snp_pss: decimated-sample FIFO overflow");

  // The power walk reads antenna 0 until its fifteenth pair and antenna 1 throughout
  a_hold0_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) hold0_write && walk |-> walk_pair == 4'd14)
  else $error("snp_pss: antenna 0 results rewritten while the power walk reads them");

  a_hold1_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) hold1_write |-> !walk)
  else $error("snp_pss: antenna 1 results rewritten while the power walk reads them");

  // Nothing of the new period reaches the table before the merge ends
  a_merge_alone :
  assert property (@(posedge clk) disable iff (!rst_n) merging |-> !challenger_insert && measure_match == 4'd0)
  else $error("snp_pss: peak or measurement during a merge");

  // Published fields of a locked entry hold
  genvar entry;
  generate
    for (entry = 0; entry < 4; entry++) begin : g_entry
      a_locked_stable :
      assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
          seq_cand_lock[entry] |=> $stable(
          {
            pss_cand_valid[entry],
            pss_cand_timing[entry*21+:21],
            pss_cand_root[entry*2+:2],
            pss_cand_cfo[entry*16+:16],
            pss_cand_metric[entry*16+:16],
            pss_cand_gen[entry*4+:4]
          }
      ))
      else $error("snp_pss: locked entry %0d changed", entry);

      // A generation moves only by one, and only when the merge replaces a valid entry
      a_generation_on_replacement :
      assert property (@(posedge clk) disable iff (!rst_n) !$past(
          table_clear
      ) && work_gen[entry*4+:4] != $past(
          work_gen[entry*4+:4]
      ) |-> work_gen[entry*4+:4] == $past(
          work_gen[entry*4+:4]
      ) + 4'd1 && $past(
          merge_insert && !merge_free && merge_target == entry
      ))
      else $error("snp_pss: generation of entry %0d moved without a replacement", entry);
    end
  endgenerate

  // The walk of a position ends before the next, and no merge is running when it finds entries
  a_walk_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) track_event |-> !track_walking)
  else $error("snp_pss: track walk still running at the next position");

  a_merge_before_walk :
  assert property (@(posedge clk) disable iff (!rst_n) track_walking && track_newest >= 19'd134 |-> !merging)
  else $error("snp_pss: merge still running when the track list is walked");

  a_best_valid :
  assert property (@(posedge clk) disable iff (!rst_n) merge_best && work_valid != 4'd0 |-> work_valid[best_entry])
  else $error("snp_pss: best entry is not valid");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pss_period_done |=> !pss_period_done)
  else $error("snp_pss: period done longer than one cycle");

  a_busy_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) seq_search_run |=> !pss_idle)
  else $error("snp_pss: idle during a search");

  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pss_cand_valid, pss_period_done, pss_idle}
  ))
  else $error("snp_pss: unknown control output");

  // The half-spacing power is never negative and fits the 27-bit power
  a_half_power_range :
  assert property (@(posedge clk) disable iff (!rst_n) half_valid |-> half_power[28:27] == 2'b00)
  else $error("snp_pss: half-spacing power out of range");

endmodule

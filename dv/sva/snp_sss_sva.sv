// SSS checker

module snp_sss_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         seq_srst,
    input logic         seq_search_run,
    input logic         seq_sss_start,
    input logic [  1:0] seq_sss_cand,
    input logic [ 27:0] grid_written,
    input logic         sss_grid_req,
    input logic         sss_grid_search,
    input logic         sss_grid_bank,
    input logic [  3:0] sss_grid_sym,
    input logic [  8:0] sss_grid_sc,
    input logic         grid_sss_gnt,
    input logic         sss_cand_done,
    input logic [  1:0] sss_cand_done_cand,
    input logic         sss_meas_valid,
    input logic [127:0] sss_meas_data,
    input logic         sss_job_done,
    input logic         sss_idle,
    input logic         sss_store_en,
    input logic         seq_job_valid,
    input logic [  1:0] seq_job_type,
    input logic [  1:0] sss_ssb_count,
    input logic         sss_ssb_pop,
    input logic         corr_start,
    input logic         corr_search,
    input logic         corr_fresh,
    input logic [  1:0] corr_cand,
    input logic [ 15:0] corr_bursts,
    input logic [ 31:0] pbch_valid,
    input logic [ 10:0] pbch_hyp          [32],
    input logic         pbch_store_en,
    input logic         pbch_search
);

  localparam int SC_LIMIT = 300;
  localparam int BANK_SYMBOLS = 14;
  localparam int SLOT_LIMIT = 240;

  // Starts still waiting for their done pulse
  logic [3:0] outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding <= '0;
    else if (seq_srst) outstanding <= '0;
    else begin
      if (sss_cand_done) outstanding[sss_cand_done_cand] <= 1'b0;
      if (seq_sss_start) outstanding[seq_sss_cand] <= 1'b1;
    end
  end

  // Reads only of written symbols inside the carrier, or inside a packed search slot
  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      sss_grid_req && !sss_grid_search |-> grid_written[BANK_SYMBOLS * int'(sss_grid_bank) + int'(sss_grid_sym)])
  else
    $error(
        "snp_sss: read of bank %0d symbol %0d before it is written", sss_grid_bank, sss_grid_sym
    );

  a_read_carrier :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      sss_grid_req |-> sss_grid_search ? int'(sss_grid_sc) < SLOT_LIMIT :
      int'(sss_grid_sc) < SC_LIMIT && int'(sss_grid_sym) < BANK_SYMBOLS)
  else
    $error("snp_sss: read outside the grid, symbol %0d subcarrier %0d", sss_grid_sym, sss_grid_sc);

  // A refused read stays presented with the same address
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      sss_grid_req && !grid_sss_gnt |=> sss_grid_req && $stable(
      {sss_grid_bank, sss_grid_search, sss_grid_sym, sss_grid_sc}
  ))
  else $error("snp_sss: refused read withdrawn or changed");

  // One done pulse per start
  a_start_once :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      seq_sss_start |-> !outstanding[seq_sss_cand])
  else $error("snp_sss: candidate %0d started again before its done", seq_sss_cand);

  a_done_started :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      sss_cand_done |-> outstanding[sss_cand_done_cand])
  else $error("snp_sss: done for candidate %0d without a start", sss_cand_done_cand);

  // Records carry the valid bit and a search or SSB type, one per cycle
  a_record_word0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      sss_meas_valid |-> sss_meas_data[31] && !sss_meas_data[30] && !sss_meas_data[29])
  else $error("snp_sss: record word 0 malformed, %h", sss_meas_data[31:0]);

  a_record_known :
  assert property (@(posedge clk) disable iff (!rst_n) sss_meas_valid |-> !$isunknown(
      sss_meas_data
  ))
  else $error("snp_sss: record with unknown bits");

  a_job_after_records :
  assert property (@(posedge clk) disable iff (!rst_n) sss_job_done |-> !sss_meas_valid)
  else $error("snp_sss: job done in a record cycle");

  a_no_output_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_srst |=> !sss_meas_valid && !sss_job_done && !sss_cand_done)
  else $error("snp_sss: output during soft reset");

  // The metric store is used only during a search or for its last candidates
  a_store_search :
  assert property (@(posedge clk) disable iff (!rst_n)
      sss_store_en |-> seq_search_run || outstanding != '0)
  else $error("snp_sss: metric store access outside a search");

  // At most two SSB jobs wait, one per slot in flight
  a_ssb_room :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      seq_job_valid && seq_job_type == 2'd1 |-> sss_ssb_count < 2'd2 || sss_ssb_pop)
  else $error("snp_sss: third SSB job while two wait");

  // Idle only with nothing outstanding
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      sss_idle |-> outstanding == '0 && !sss_grid_req)
  else $error("snp_sss: idle with work outstanding");

  // A burst that adds to the stored metrics follows one that counted
  a_burst_count :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      corr_start && corr_search && !corr_fresh |-> corr_bursts[4*corr_cand+:4] != 4'd0)
  else $error("snp_sss: metrics summed for a candidate with no counted burst");

  // Two valid PBCH entries of one candidate never hold the same hypothesis
  logic pbch_duplicate;

  always_comb begin
    pbch_duplicate = 1'b0;
    for (int first = 0; first < 32; first++) begin
      for (int second = first + 1; second < 32; second++) begin
        if (first / 8 == second / 8 && pbch_valid[first] && pbch_valid[second] &&
            pbch_hyp[first] == pbch_hyp[second])
          pbch_duplicate = 1'b1;
      end
    end
  end

  a_pbch_unique :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst) !pbch_duplicate)
  else $error("snp_sss: two PBCH entries of one candidate hold the same hypothesis");

  // The PBCH sums are touched by search items only
  a_pbch_search :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst) pbch_store_en |-> pbch_search)
  else $error("snp_sss: PBCH store access outside a search item");

endmodule

// Grid checker

module snp_grid_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_srst,
    input logic        fft_out_valid,
    input logic        fft_out_ant,
    input logic [ 8:0] fft_out_bin,
    input logic        fft_out_inverse,
    input logic        chest_grid_req,
    input logic        chest_grid_bank,
    input logic [ 3:0] chest_grid_sym,
    input logic        sss_grid_req,
    input logic        sss_grid_bank,
    input logic [ 3:0] sss_grid_sym,
    input logic        sss_grid_search,
    input logic [ 8:0] sss_grid_sc,
    input logic        eq_grid_req,
    input logic        eq_grid_bank,
    input logic [ 3:0] eq_grid_sym,
    input logic        grid_chest_gnt,
    input logic        grid_sss_gnt,
    input logic        grid_eq_gnt,
    input logic        grid_chest_rvalid,
    input logic        grid_sss_rvalid,
    input logic        grid_eq_rvalid,
    input logic [27:0] grid_written,
    input logic [31:0] grid_search_written,
    input logic        fft_out_search,
    input logic        grid_idle,
    input logic        fft_out_last,
    input logic        fft_out_bank,
    input logic [ 3:0] fft_out_sym,
    input logic        seq_grid_ramp_valid,
    input logic        seq_grid_ramp_bank,
    input logic [ 3:0] seq_grid_ramp_sym
);

  function automatic int macro_of(logic bank, logic [3:0] sym);
    return 5 * bank + sym % 5;
  endfunction

  // FFT side: antenna 1 of a bin follows antenna 0 of the same bin
  logic       last_ant0;
  logic [8:0] last_bin;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_ant0 <= 1'b0;
      last_bin  <= '0;
    end else if (seq_srst) begin
      last_ant0 <= 1'b0;
    end else if (fft_out_valid && !fft_out_inverse) begin
      last_ant0 <= !fft_out_ant;
      last_bin  <= fft_out_bin;
    end
  end

  a_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      fft_out_valid && !fft_out_inverse |-> (fft_out_ant == last_ant0) && (!fft_out_ant || fft_out_bin == last_bin))
  else $error("snp_grid: FFT output out of antenna order");

  a_grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!grid_chest_gnt || chest_grid_req) && (!grid_sss_gnt || sss_grid_req) && (!grid_eq_gnt || eq_grid_req))
  else $error("snp_grid: grant without a request");

  a_one_grant_per_macro :
  assert property (@(posedge clk) disable iff (!rst_n) !(grid_chest_gnt && grid_sss_gnt && macro_of(
      chest_grid_bank, chest_grid_sym
  ) == macro_of(
      sss_grid_bank, sss_grid_sym
  )) && !(grid_chest_gnt && grid_eq_gnt && macro_of(
      chest_grid_bank, chest_grid_sym
  ) == macro_of(
      eq_grid_bank, eq_grid_sym
  )) && !(grid_sss_gnt && grid_eq_gnt && macro_of(
      sss_grid_bank, sss_grid_sym
  ) == macro_of(
      eq_grid_bank, eq_grid_sym
  )))
  else $error("snp_grid: two grants on one macro");

  a_chest_latency :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst) grid_chest_gnt |-> ##3 grid_chest_rvalid)
  else $error("snp_grid: chest data not three cycles after its grant");

  a_sss_latency :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst) grid_sss_gnt |-> ##3 grid_sss_rvalid)
  else $error("snp_grid: sss data not three cycles after its grant");

  a_eq_latency :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst) grid_eq_gnt |-> ##3 grid_eq_rvalid)
  else $error("snp_grid: eq data not three cycles after its grant");

  a_chest_no_stray_data :
  assert property (@(posedge clk) disable iff (!rst_n) grid_chest_rvalid |-> $past(
      grid_chest_gnt, 3
  ))
  else $error("snp_grid: chest data without a grant");

  a_sss_no_stray_data :
  assert property (@(posedge clk) disable iff (!rst_n) grid_sss_rvalid |-> $past(grid_sss_gnt, 3))
  else $error("snp_grid: sss data without a grant");

  a_eq_no_stray_data :
  assert property (@(posedge clk) disable iff (!rst_n) grid_eq_rvalid |-> $past(grid_eq_gnt, 3))
  else $error("snp_grid: eq data without a grant");

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!grid_chest_gnt || grid_written[14*chest_grid_bank+chest_grid_sym]) &&
      (!grid_sss_gnt || (sss_grid_search ? grid_search_written[16*sss_grid_bank+sss_grid_sym] :
                         grid_written[14*sss_grid_bank+sss_grid_sym])) &&
      (!grid_eq_gnt || grid_written[14*eq_grid_bank+eq_grid_sym]))
  else $error("snp_grid: read of a symbol not yet written");

  a_no_grant_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) seq_srst |-> !grid_chest_gnt && !grid_sss_gnt && !grid_eq_gnt)
  else $error("snp_grid: grant during the soft reset");

  a_busy_on_input :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst) fft_out_valid && !fft_out_inverse |=> !grid_idle)
  else $error("snp_grid: idle with a bin inside");

  a_busy_on_read :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      grid_chest_gnt || grid_sss_gnt || grid_eq_gnt |=> !grid_idle [* 3])
  else $error("snp_grid: idle with a read inside");

  a_busy_on_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      grid_chest_rvalid || grid_sss_rvalid || grid_eq_rvalid |-> !grid_idle)
  else $error("snp_grid: idle while read data is presented");

  // Ramp table: a bin reads the word of its symbol in the cycle after it
  // arrives, so the word must not be written from the cycle after the
  // first bin of a transform to its last bin. A transform cut by the soft
  // reset never sends its last bin, so the soft reset ends the window.
  logic       ramp_busy;
  logic       ramp_bank;
  logic [3:0] ramp_sym;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ramp_busy <= 1'b0;
    end else if (seq_srst) begin
      ramp_busy <= 1'b0;
    end else if (fft_out_valid && !fft_out_inverse) begin
      ramp_busy <= !fft_out_last && !fft_out_search;
      ramp_bank <= fft_out_bank;
      ramp_sym  <= fft_out_sym;
    end
  end

  a_ramp_stable :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      seq_grid_ramp_valid && ramp_busy |-> {seq_grid_ramp_bank, seq_grid_ramp_sym} != {ramp_bank, ramp_sym})
  else
    $error(
        "snp_grid: ramp of bank %0d symbol %0d written while its bins pass", ramp_bank, ramp_sym
    );

  a_ramp_known :
  assert property (@(posedge clk) disable iff (!rst_n) seq_grid_ramp_valid |-> !$isunknown(
      {seq_grid_ramp_bank, seq_grid_ramp_sym}
  ))
  else $error("snp_grid: ramp write with an unknown bank or symbol");

  // A search slot holds 240 subcarriers and a search read names one of them
  a_search_read_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      sss_grid_req && sss_grid_search |-> sss_grid_sc < 9'd240)
  else $error("snp_grid: search read past subcarrier 239");

  a_search_flag_stable :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      fft_out_valid && !fft_out_last |=> !fft_out_valid || fft_out_inverse ||
      fft_out_search == $past(
      fft_out_search
  ))
  else $error("snp_grid: search flag changed inside a transform");

  a_known_grants :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {grid_chest_gnt, grid_sss_gnt, grid_eq_gnt, grid_idle}
  ))
  else $error("snp_grid: unknown grant or idle");

endmodule

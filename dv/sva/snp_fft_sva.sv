// Checkers for snp_fft

module snp_fft_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_srst,
    input logic        fe_buf_we,
    input logic        seq_buf_sleep,
    input logic        seq_fft_req_valid,
    input logic        fft_req_ready,
    input logic [15:0] seq_fft_req_start,
    input logic        seq_fft_req_bank,
    input logic [ 3:0] seq_fft_req_sym,
    input logic [ 4:0] seq_fft_req_gain,
    input logic [ 3:0] seq_fft_req_shift0,
    input logic [ 3:0] seq_fft_req_shift1,
    input logic [ 5:0] seq_fft_req_adv,
    input logic        seq_fft_req_search,
    input logic        seq_fft_req_late,
    input logic [31:0] seq_fft_req_rot_inc,
    input logic [11:0] seq_fft_req_rot_offset,
    input logic        chest_ifft_valid,
    input logic        fft_ifft_ready,
    input logic [63:0] chest_ifft_data,
    input logic        chest_ifft_last,
    input logic        fft_out_valid,
    input logic [ 8:0] fft_out_bin,
    input logic        fft_out_ant,
    input logic [15:0] fft_out_re,
    input logic [15:0] fft_out_im,
    input logic [ 5:0] fft_out_exp,
    input logic        fft_out_overrun,
    input logic        fft_out_inverse,
    input logic        fft_out_last,
    input logic        fft_done_valid,
    input logic        fft_done_overrun,
    input logic        fft_done_search,
    input logic        fft_cp_valid,
    input logic        fft_idle,
    input logic        buffer_read,
    input logic        scale_push,
    input logic        scale_full,
    input logic        scale_empty,
    input logic        scale_need
);

  logic       expect_second;
  logic [8:0] first_bin;
  logic [9:0] outputs_in_frame;
  logic [8:0] inverse_words;
  logic [4:0] forward_open;
  logic [1:0] inverse_open;
  logic       forward_take;
  logic       inverse_first;
  logic       inverse_end;

  assign forward_take  = seq_fft_req_valid && fft_req_ready;
  assign inverse_first = chest_ifft_valid && fft_ifft_ready && inverse_words == 9'd0;
  assign inverse_end   = fft_out_valid && fft_out_inverse && fft_out_last;

  // Count requests between their accept and their last output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_open <= 5'd0;
      inverse_open <= 2'd0;
    end else if (seq_srst) begin
      forward_open <= 5'd0;
      inverse_open <= 2'd0;
    end else begin
      forward_open <= forward_open + 5'(forward_take) - 5'(fft_done_valid);
      inverse_open <= inverse_open + 2'(inverse_first) - 2'(inverse_end);
    end
  end

  // Track the antenna pair, the frame length and the inverse stream length
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_second <= 1'b0;
      first_bin <= 9'd0;
      outputs_in_frame <= 10'd0;
      inverse_words <= 9'd0;
    end else if (seq_srst) begin
      expect_second <= 1'b0;
      outputs_in_frame <= 10'd0;
      inverse_words <= 9'd0;
    end else begin
      if (fft_out_valid) begin
        expect_second <= !fft_out_ant;
        first_bin <= fft_out_bin;
        outputs_in_frame <= fft_out_last ? 10'd0 : outputs_in_frame + 10'd1;
      end
      if (chest_ifft_valid && fft_ifft_ready) begin
        inverse_words <= inverse_words + 9'd1;
      end
    end
  end

  // Sum the pauses of snp_chest inside an inverse stream
  int unsigned inverse_pause;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inverse_pause <= 0;
    end else if (seq_srst || (chest_ifft_valid && fft_ifft_ready && inverse_words == 9'd511)) begin
      inverse_pause <= 0;
    end else if (inverse_words != 9'd0 && !chest_ifft_valid) begin
      inverse_pause <= inverse_pause + 1;
    end
  end

  a_inverse_pause :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst) inverse_pause <= 4096)
  else $error("snp_fft: inverse stream paused for more than 4,096 cycles");

  // Requests
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      seq_fft_req_valid && !fft_req_ready |=> seq_fft_req_valid
      && $stable(
      {seq_fft_req_start, seq_fft_req_bank, seq_fft_req_sym, seq_fft_req_gain,
                  seq_fft_req_shift0, seq_fft_req_shift1, seq_fft_req_adv, seq_fft_req_search,
                  seq_fft_req_late, seq_fft_req_rot_inc, seq_fft_req_rot_offset}
  ))
  else $error("snp_fft: request withdrawn or changed while waiting");

  a_inverse_stable :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      chest_ifft_valid && !fft_ifft_ready |=> chest_ifft_valid
      && $stable(
      {chest_ifft_data, chest_ifft_last}
  ))
  else $error("snp_fft: inverse word withdrawn or changed while waiting");

  a_no_ready_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) seq_srst |-> !fft_req_ready && !fft_ifft_ready)
  else $error("snp_fft: ready during the soft reset");

  a_inverse_last :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      chest_ifft_valid && fft_ifft_ready |-> chest_ifft_last == (inverse_words == 9'd511))
  else $error("snp_fft: inverse last flag not on word 512");

  // Input buffer
  a_buffer_write_wins :
  assert property (@(posedge clk) disable iff (!rst_n) fe_buf_we |-> !buffer_read)
  else $error("snp_fft: buffer read in a write cycle");

  a_buffer_awake :
  assert property (@(posedge clk) disable iff (!rst_n) seq_buf_sleep |-> !buffer_read)
  else $error("snp_fft: buffer read while asleep");

  // Output order and content
  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) fft_out_valid |-> !$isunknown(
      {
        fft_out_bin,
        fft_out_ant,
        fft_out_re,
        fft_out_im,
        fft_out_exp,
        fft_out_overrun,
        fft_out_inverse,
        fft_out_last
      }
  ))
  else $error("snp_fft: unknown output");

  a_antenna_pair :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      fft_out_valid |-> fft_out_ant == expect_second && (!expect_second || fft_out_bin == first_bin))
  else $error("snp_fft: antenna 1 of bin %0d does not follow antenna 0", first_bin);

  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      fft_out_valid |-> fft_out_last == (outputs_in_frame == 10'd1023))
  else $error("snp_fft: frame of other than 1024 outputs");

  a_overrun_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_out_valid && fft_out_overrun |-> fft_out_re == 16'd0 && fft_out_im == 16'd0)
  else $error("snp_fft: overrun output not zero");

  a_inverse_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_out_valid && fft_out_inverse |-> fft_out_exp >= 6'd5 && fft_out_exp <= 6'd10 && !fft_out_overrun)
  else $error("snp_fft: inverse output with an input shift or an overrun");

  // Output shift rule keeps every bin below the saturation margin
  a_output_margin :
  assert property (@(posedge clk) disable iff (!rst_n) fft_out_valid |-> $signed(
      fft_out_re
  ) * $signed(
      fft_out_re
  ) + $signed(
      fft_out_im
  ) * $signed(
      fft_out_im
  ) < 32743 * 32743)
  else
    $error(
        "snp_fft: output (%0d, %0d) at the saturation margin",
        $signed(
            fft_out_re
        ),
        $signed(
            fft_out_im
        )
    );

  // Output shift queue
  a_scale_room :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst) scale_push |-> !scale_full)
  else $error("snp_fft: output shift pushed into a full queue");

  a_scale_ready :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst) scale_need |-> !scale_empty)
  else $error("snp_fft: output shift needed before its frame's bound is complete");

  // Completion
  a_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      fft_out_valid && fft_out_last && !fft_out_inverse |=> fft_done_valid)
  else $error("snp_fft: no completion after the last output");

  a_done_only_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst) fft_done_valid |-> $past(
      fft_out_valid && fft_out_last && !fft_out_inverse
  ))
  else $error("snp_fft: completion without a last output");

  a_cp_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_cp_valid |-> fft_done_valid && !fft_done_overrun && !fft_done_search)
  else $error("snp_fft: CP result outside a data completion without overrun");

  a_cp_on_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_done_valid && !fft_done_overrun && !fft_done_search |-> fft_cp_valid)
  else $error("snp_fft: completion without its CP result");

  // Idle
  a_idle_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) forward_take |=> !fft_idle)
  else $error("snp_fft: idle in the cycle after a request was taken");

  a_idle_after_inverse :
  assert property (@(posedge clk) disable iff (!rst_n)
      chest_ifft_valid && fft_ifft_ready |=> !fft_idle)
  else $error("snp_fft: idle in the cycle after an inverse word was taken");

  a_idle_until_done :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      forward_open != 5'd0 || inverse_open != 2'd0 |-> !fft_idle)
  else
    $error(
        "snp_fft: idle with %0d forward and %0d inverse requests inside", forward_open, inverse_open
    );

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_idle |-> !fft_out_valid && !fft_done_valid && !buffer_read)
  else $error("snp_fft: activity while idle");

endmodule

module snp_fft_delay_sva #(
    parameter DEPTH = 512,
    parameter ADDR_WIDTH = 9,
    parameter BY_ROW = 1,
    parameter ROWS = 32,
    parameter ROW_WORDS = 16,
    parameter LOADS = 15
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  shift,
    input logic [ADDR_WIDTH-1:0] pointer,
    input logic [      ROWS-1:0] row_load,
    input logic [     LOADS-1:0] word_load,
    input logic                  commit,
    input logic                  read_advance
);

  int column;
  int row;

  assign column = int'(pointer) % ROW_WORDS;
  assign row = int'(pointer) / ROW_WORDS;

  a_one_gate :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(word_load) && $onehot0(row_load))
  else $error("snp_fft_delay: more than one word or row gate open");

  if (BY_ROW) begin : g_by_row
    // Stage every word but the last of a row
    a_stage_gate_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        shift && column != ROW_WORDS - 1 |-> word_load[column] && !commit && row_load == '0)
    else $error("snp_fft_delay: gate of the staged word %0d closed", column);

    // Write the row with its last word, and only then
    a_row_gate_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        shift && column == ROW_WORDS - 1 |-> commit && row_load[row] && word_load == '0)
    else $error("snp_fft_delay: gate of the written row %0d closed", row);

    a_row_at_row_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_load != '0 |-> shift && column == ROW_WORDS - 1)
    else $error("snp_fft_delay: row written before its last word");

    // Move the read select to the next row as the read enters it
    a_read_at_boundary :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_advance == (shift && column == ROW_WORDS - 2))
    else $error("snp_fft_delay: read row advanced away from a row boundary");

    a_read_away_from_write :
    assert property (@(posedge clk) disable iff (!rst_n) !(read_advance && commit))
    else $error("snp_fft_delay: read row advanced in a row write");
  end else begin : g_by_word
    a_word_gate_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        shift |-> word_load[pointer] && row_load[row])
    else $error("snp_fft_delay: gate of the written word closed");

    // Open a word gate only under the open gate of its row
    for (genvar word = 0; word < DEPTH; word++) begin : g_word
      a_word_under_row :
      assert property (@(posedge clk) disable iff (!rst_n) word_load[word] |-> row_load[word/ROW_WORDS])
      else $error("snp_fft_delay: word %0d gate open under a closed row", word);
    end
  end

endmodule

module snp_fft_rotate_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        srst,
    input logic [ 5:0] valid,
    input logic [ 5:0] trivial,
    input logic        operand_load,
    input logic        product_load,
    input logic        bypass_load,
    input logic        sum_load,
    input logic [41:0] operands,
    input logic [63:0] twiddles
);

  // Keep the multiplier clock open for both stages of a real rotation
  a_product_gate :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      operand_load |=> product_load ##1 product_load)
  else $error("snp_fft_rotate: multiplier gate closed on a real rotation");

  // The last stage takes data that its gate loaded in the cycle before
  a_sum_fresh :
  assert property (@(posedge clk) disable iff (!rst_n || srst) valid[4] && !trivial[4] |-> $past(
      sum_load
  ))
  else $error("snp_fft_rotate: product sum not loaded for a real rotation");

  a_bypass_fresh :
  assert property (@(posedge clk) disable iff (!rst_n || srst) valid[4] && trivial[4] |-> $past(
      bypass_load
  ))
  else $error("snp_fft_rotate: bypass data not loaded for a trivial twiddle");

  // Hold the operands of an idle multiplier
  a_operands_held :
  assert property (@(posedge clk) disable iff (!rst_n) !operand_load |=> $stable(
      {operands, twiddles}
  ))
  else $error("snp_fft_rotate: multiplier operands moved without a rotation");

  // Load the twiddle copies of the cross products with the twiddles
  a_twiddle_copies :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      operand_load
  ) |-> twiddles[63:32] == twiddles[31:0])
  else $error("snp_fft_rotate: twiddle copy differs from its twiddle");

endmodule

module snp_fft_cp_sva (
    input logic clk,
    input logic rst_n,
    input logic srst,
    input logic late_valid,
    input logic product_load,
    input logic sum_load,
    input logic term_valid
);

  // Keep the multiplier clock open for both antennas and both stages
  a_product_gate :
  assert property (@(posedge clk) disable iff (!rst_n || srst) late_valid |=> product_load [* 3])
  else $error("snp_fft_cp: multiplier gate closed on a correlation");

  a_sum_gate :
  assert property (@(posedge clk) disable iff (!rst_n) term_valid || srst |-> sum_load)
  else $error("snp_fft_cp: sum gate closed on a term or a soft reset");

endmodule

module snp_fft_feed_sva (
    input logic clk,
    input logic rst_n,
    input logic srst,
    input logic bound_valid,
    input logic sum_load
);

  a_sum_gate :
  assert property (@(posedge clk) disable iff (!rst_n) bound_valid || srst |-> sum_load)
  else $error("snp_fft_feed: bound gate closed on a token or a soft reset");

endmodule

module snp_fft_sched_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        srst,
    input logic        head_complete,
    input logic        search_complete,
    input logic        forward_go,
    input logic        search_go,
    input logic        inverse_go,
    input logic [15:0] data_age,
    input logic [15:0] search_age,
    input logic        search_late,
    input logic        read_search,
    input logic        window_grant,
    input logic        window_s1,
    input logic        search_s1,
    input logic        cp_feed,
    input logic        rot_valid,
    input logic        inverse_take,
    input logic        word_push,
    input logic [63:0] word_data,
    input logic [63:0] buffer_data
);

  // Data and SSB windows first, then search windows, then inverse streams
  a_priority :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      (search_go |-> !head_complete) and (inverse_go |-> !head_complete && !search_complete))
  else $error("snp_fft_sched: a start passed over a waiting request of higher priority");

  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {forward_go, search_go, inverse_go}
  ))
  else $error("snp_fft_sched: two starts in one cycle");

  // Ages at a start stay far from the wrap of the 16-bit age
  a_data_age :
  assert property (@(posedge clk) disable iff (!rst_n || srst) forward_go |-> data_age < 16'd16384)
  else $error("snp_fft_sched: data request started at age %0d", data_age);

  a_search_age :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      search_go && !search_late |-> search_age < 16'd16384)
  else $error("snp_fft_sched: search request without the late flag started at age %0d", search_age);

  // Words of other requests reach the queue exactly as read
  a_plain_unrotated :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      window_s1 |-> word_push && word_data == buffer_data && !rot_valid && !search_s1)
  else $error("snp_fft_sched: word of a non-search window changed on its way to the queue");

  // Search words reach the queue through the derotator only, and feed no correlation
  a_search_through_rotator :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      (window_grant && read_search |=> search_s1 && !window_s1) and (search_s1 |-> !cp_feed))
  else $error("snp_fft_sched: search word on the plain path or into the correlator");

  a_rotator_alone :
  assert property (@(posedge clk) disable iff (!rst_n || srst) rot_valid |-> !inverse_take)
  else $error("snp_fft_sched: derotated word and inverse word in one cycle");

endmodule

module snp_fft_derotate_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        srst,
    input logic        head_take,
    input logic        phase_ready,
    input logic        pop,
    input logic        operand_load,
    input logic        mul_load,
    input logic        ant0_load,
    input logic        active,
    input logic [63:0] operands
);

  // The start phase is formed before the request starts, once
  a_phase_before_take :
  assert property (@(posedge clk) disable iff (!rst_n || srst) head_take |-> phase_ready)
  else $error("snp_fft_derotate: request started before its start phase was formed");

  // Both multiplier stages of both antennas
  a_mul_gate :
  assert property (@(posedge clk) disable iff (!rst_n || srst) pop |=> mul_load [* 3])
  else $error("snp_fft_derotate: multiplier gate closed on a word");

  // Clock only while a search word is inside
  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !active |-> !pop && !operand_load && !mul_load && !ant0_load)
  else $error("snp_fft_derotate: gate open with no search word inside");

  // Hold the operands and the table output of an idle multiplier
  a_operands_held :
  assert property (@(posedge clk) disable iff (!rst_n) !operand_load && !pop |=> $stable(operands))
  else $error("snp_fft_derotate: multiplier operands moved without a word");

endmodule

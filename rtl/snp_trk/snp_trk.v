// Tracking loops

module snp_trk (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         seq_srst,
    input  wire         seq_smp_boundary,
    input  wire [ 13:0] seq_slot_count,
    input  wire [ 63:0] seq_count,
    input  wire [ 15:0] seq_timing_d,
    input  wire         seq_ram_sleep_trk,
    input  wire         fft_cp_valid,
    input  wire         fft_cp_bank,
    input  wire [  3:0] fft_cp_sym,
    input  wire [ 39:0] fft_cp_re,
    input  wire [ 39:0] fft_cp_im,
    input  wire         fft_out_valid,
    input  wire [  8:0] fft_out_bin,
    input  wire         fft_out_ant,
    input  wire [ 15:0] fft_out_re,
    input  wire [ 15:0] fft_out_im,
    input  wire [  5:0] fft_out_exp,
    input  wire         fft_out_inverse,
    input  wire         fft_out_last,
    input  wire         chest_trk_valid,
    input  wire         chest_trk_bank,
    input  wire [  3:0] chest_trk_sym,
    input  wire [  5:0] chest_trk_exp,
    input  wire [ 31:0] chest_trk_freq_re,
    input  wire [ 31:0] chest_trk_freq_im,
    input  wire [  3:0] chest_trk_freq_delta,
    input  wire [ 31:0] chest_trk_time_re,
    input  wire [ 31:0] chest_trk_time_im,
    input  wire         chest_trk_time_valid,
    input  wire [  3:0] chest_trk_time_dist,
    input  wire [ 23:0] chest_trk_noise,
    input  wire [ 21:0] grid_trk_ramp,
    input  wire         cfg_trk_freq,
    input  wire         cfg_trk_sco,
    input  wire         cfg_trk_timing,
    input  wire         cfg_trk_ds_class,
    input  wire         cfg_trk_record,
    input  wire         cfg_trk_clear,
    input  wire [ 23:0] cfg_trk_gains,
    output wire         trk_meas_valid,
    output wire [ 13:0] trk_meas_slot,
    output wire         trk_meas_freq,
    output wire         trk_meas_sco,
    output wire         trk_meas_timing,
    output wire [ 31:0] trk_freq,
    output wire [ 31:0] trk_sco,
    output wire [  7:0] trk_timing_step,
    output wire [  1:0] trk_ds_class,
    output wire         trk_rec_valid,
    output wire [127:0] trk_rec_data,
    output reg          trk_idle
);

  `include "snp_defs.vh"
  `include "snp_trk_defs.vh"

  localparam integer SLOT_W = SNP_SLOT_COUNT_W;
  localparam integer CP_W = SNP_TRK_CP_SUM_W;
  localparam integer SLOPE_W = SNP_TRK_FREQ_SUM_W;
  localparam integer CHEST_W = SNP_TRK_CHEST_W;
  localparam integer D_W = SNP_TRK_D_W;
  localparam integer TIME_W = 16;
  localparam [31:0] CLOSE_WORD = SNP_TRK_CLOSE_SAMPLES;
  localparam [31:0] MARGIN_WORD = SNP_TRK_ATTRIB_MARGIN;
  localparam [TIME_W-1:0] CLOSE_TIME = CLOSE_WORD[TIME_W-1:0];
  localparam [TIME_W-1:0] MARGIN = MARGIN_WORD[TIME_W-1:0];
  localparam [SLOT_W-1:0] SLOT_ONE = 1;

  // Earliest time into its slot at which a window of symbol l is complete
  function [TIME_W-1:0] late_time;
    input [3:0] sym;
    reg [TIME_W-1:0] start;
    begin
      case (sym)
        4'd0: start = 16'd40;
        4'd1: start = 16'd588;
        4'd2: start = 16'd1136;
        4'd3: start = 16'd1684;
        4'd4: start = 16'd2232;
        4'd5: start = 16'd2780;
        4'd6: start = 16'd3328;
        4'd7: start = 16'd3880;
        4'd8: start = 16'd4428;
        4'd9: start = 16'd4976;
        4'd10: start = 16'd5524;
        4'd11: start = 16'd6072;
        4'd12: start = 16'd6620;
        default: start = 16'd7168;
      endcase
      late_time = start + MARGIN;
    end
  endfunction

  // Slot reference
  reg                   trk_slot_known;
  reg     [ SLOT_W-1:0] trk_slot;
  reg     [ TIME_W-1:0] trk_boundary_count;
  reg     [    D_W-1:0] trk_d_cur;
  reg     [    D_W-1:0] trk_d_prev;
  reg     [ TIME_W-1:0] trk_time;
  wire    [ TIME_W-1:0] trk_time_next;
  wire    [ SLOT_W-1:0] trk_slot_prev;

  // Registered inputs
  reg                   cp_valid_s1;
  reg                   cp_bank_s1;
  reg     [       39:0] cp_re_s1;
  reg     [       39:0] cp_im_s1;
  reg                   chest_valid_s1;
  reg                   chest_bank_s1;
  reg     [        3:0] chest_sym_s1;
  reg     [CHEST_W-1:0] chest_freq_re_s1;
  reg     [CHEST_W-1:0] chest_freq_im_s1;
  reg     [        3:0] chest_delta_s1;
  reg     [CHEST_W-1:0] chest_time_re_s1;
  reg     [CHEST_W-1:0] chest_time_im_s1;
  reg                   chest_time_valid_s1;
  reg     [        3:0] chest_dist_s1;
  reg     [       21:0] chest_ramp_s1;

  // Bank marks and the slot of the latest DMRS record
  reg     [        1:0] bank_known;
  reg     [ SLOT_W-1:0] bank_slot0;
  reg     [ SLOT_W-1:0] bank_slot1;
  reg                   chest_slot_known;
  reg     [ SLOT_W-1:0] chest_slot;
  reg                   prof_slot_known;
  reg     [ SLOT_W-1:0] prof_slot;
  reg                   chest_comb6;
  reg                   prof_comb6;

  // Measurement sets, indexed by slot parity
  reg     [        1:0] set_open;
  reg     [        1:0] set_done;
  reg     [ SLOT_W-1:0] set_slot            [0:1];
  reg     [    D_W-1:0] set_d               [0:1];
  reg     [        1:0] set_cp;
  reg     [   CP_W-1:0] set_cp_re           [0:1];
  reg     [   CP_W-1:0] set_cp_im           [0:1];
  reg     [        1:0] set_slope;
  reg     [SLOPE_W-1:0] set_slope_re        [0:1];
  reg     [SLOPE_W-1:0] set_slope_im        [0:1];
  reg     [        3:0] set_delta           [0:1];
  reg     [       21:0] set_ramp            [0:1];
  reg     [       21:0] set_ramp_last       [0:1];
  reg     [        1:0] set_phase;
  reg     [CHEST_W-1:0] set_phase_re        [0:1];
  reg     [CHEST_W-1:0] set_phase_im        [0:1];
  reg     [        3:0] set_phase_sym       [0:1];
  reg     [        3:0] set_phase_dist      [0:1];
  reg     [        1:0] set_prof;
  reg     [        7:0] set_prof_first      [0:1];
  reg     [        8:0] set_prof_spread     [0:1];
  reg     [        1:0] set_prof_class      [0:1];

  // Close control
  reg                   close_start;
  reg                   close_set;
  wire                  close_busy;
  wire                  close_due;

  // Attribution of this cycle's inputs
  reg     [ SLOT_W-1:0] cp_slot;
  wire    [ SLOT_W-1:0] cp_slot_next;
  wire                  cp_take;
  wire                  cp_set;
  wire    [ SLOT_W-1:0] chest_in_slot;
  wire                  chest_in_known;
  wire                  chest_take;
  wire                  chest_set;
  wire                  prof_take;
  wire                  prof_set;
  wire                  inverse_valid;
  wire                  prof_first_out;
  wire                  prof_result_valid;
  wire                  prof_result_present;
  wire    [        7:0] prof_result_first;
  wire    [        8:0] prof_result_spread;
  wire    [        1:0] prof_result_class;
  wire                  prof_busy;
  reg     [        1:0] set_opening;
  integer               open_index;
  integer               flag_index;
  integer               state_index;
  integer               data_index;

  // Set accepts slot s when s is the current or previous slot and not closed
  function accept;
    input known;
    input [SLOT_W-1:0] s;
    input [SLOT_W-1:0] current;
    input open;
    input done;
    input [SLOT_W-1:0] held;
    begin
      accept = known && (s == current || s == current - SLOT_ONE) && !done && (!open || held == s);
    end
  endfunction

  // Keep the time into the slot in a register, zero in the cycle after a
  // boundary, so that it always agrees with the registered slot count
  assign trk_time_next = seq_count[15:0] - trk_boundary_count;
  assign trk_slot_prev = trk_slot - SLOT_ONE;

  // Register the measurement inputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_valid_s1 <= 1'b0;
      chest_valid_s1 <= 1'b0;
    end else if (seq_srst) begin
      cp_valid_s1 <= 1'b0;
      chest_valid_s1 <= 1'b0;
    end else begin
      cp_valid_s1 <= fft_cp_valid;
      chest_valid_s1 <= chest_trk_valid;
    end
  end

  always @(posedge clk) begin
    if (fft_cp_valid) begin
      cp_slot <= cp_slot_next;
      cp_bank_s1 <= fft_cp_bank;
      cp_re_s1 <= fft_cp_re;
      cp_im_s1 <= fft_cp_im;
    end
    if (chest_trk_valid) begin
      chest_bank_s1 <= chest_trk_bank;
      chest_sym_s1 <= chest_trk_sym;
      chest_freq_re_s1 <= chest_trk_freq_re;
      chest_freq_im_s1 <= chest_trk_freq_im;
      chest_delta_s1 <= chest_trk_freq_delta;
      chest_time_re_s1 <= chest_trk_time_re;
      chest_time_im_s1 <= chest_trk_time_im;
      chest_time_valid_s1 <= chest_trk_time_valid;
      chest_dist_s1 <= chest_trk_time_dist;
      chest_ramp_s1 <= grid_trk_ramp;
    end
  end

  // Attribute each input to a slot and a set
  assign cp_slot_next = (trk_time >= late_time(fft_cp_sym)) ? trk_slot : trk_slot_prev;
  assign cp_set = cp_slot[0];
  assign cp_take = cp_valid_s1 && accept(
      trk_slot_known, cp_slot, trk_slot, set_open[cp_set], set_done[cp_set], set_slot[cp_set]
  );

  assign chest_in_known = bank_known[chest_bank_s1];
  assign chest_in_slot = chest_bank_s1 ? bank_slot1 : bank_slot0;
  assign chest_set = chest_in_slot[0];
  assign chest_take = chest_valid_s1 && chest_in_known && accept(
      trk_slot_known,
      chest_in_slot,
      trk_slot,
      set_open[chest_set],
      set_done[chest_set],
      set_slot[chest_set]
  );

  assign prof_set = prof_slot[0];
  assign prof_take = prof_result_valid && prof_slot_known && accept(
      trk_slot_known,
      prof_slot,
      trk_slot,
      set_open[prof_set],
      set_done[prof_set],
      set_slot[prof_set]
  );

  // Slot reference, bank marks and record slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_slot_known <= 1'b0;
      trk_slot <= {SLOT_W{1'b0}};
      trk_boundary_count <= {TIME_W{1'b0}};
      trk_time <= {TIME_W{1'b0}};
      trk_d_cur <= {D_W{1'b0}};
      trk_d_prev <= {D_W{1'b0}};
      bank_known <= 2'b00;
      bank_slot0 <= {SLOT_W{1'b0}};
      bank_slot1 <= {SLOT_W{1'b0}};
      chest_slot_known <= 1'b0;
      chest_slot <= {SLOT_W{1'b0}};
      prof_slot_known <= 1'b0;
      prof_slot <= {SLOT_W{1'b0}};
      chest_comb6 <= 1'b0;
      prof_comb6 <= 1'b0;
    end else begin
      trk_time <= seq_smp_boundary ? {TIME_W{1'b0}} : trk_time_next;
      if (seq_smp_boundary) begin
        trk_slot_known <= 1'b1;
        trk_slot <= seq_slot_count;
        trk_boundary_count <= seq_count[15:0];
        trk_d_prev <= trk_d_cur;
        trk_d_cur <= seq_timing_d;
      end

      if (seq_srst) begin
        bank_known <= 2'b00;
        chest_slot_known <= 1'b0;
        prof_slot_known <= 1'b0;
      end else begin
        if (cp_valid_s1 && trk_slot_known) begin
          bank_known[cp_bank_s1] <= 1'b1;
          if (cp_bank_s1) bank_slot1 <= cp_slot;
          else bank_slot0 <= cp_slot;
        end
        if (chest_valid_s1 && chest_in_known) begin
          chest_slot_known <= 1'b1;
          chest_slot <= chest_in_slot;
          chest_comb6 <= (chest_delta_s1 == SNP_TRK_COMB6_DELTA[3:0]);
        end
        if (prof_first_out) begin
          prof_slot_known <= chest_slot_known;
          prof_slot <= chest_slot;
          prof_comb6 <= chest_comb6;
        end
      end
    end
  end

  // Sets that this cycle's inputs open
  always @(*) begin
    for (open_index = 0; open_index < 2; open_index = open_index + 1) begin
      set_opening[open_index] = !set_open[open_index] && ((cp_take && cp_set == open_index[0]) ||
                                        (chest_take && chest_set == open_index[0]) ||
                                        (prof_take && prof_set == open_index[0]));
    end
  end

  // Close the previous slot 4,096 samples into the current one
  assign close_due = trk_slot_known && !set_done[trk_slot_prev[0]] && trk_time >= CLOSE_TIME;

  // Set flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_open <= 2'b00;
      set_done <= 2'b00;
      close_start <= 1'b0;
      close_set <= 1'b0;
    end else if (seq_srst) begin
      set_open <= 2'b00;
      set_done <= 2'b00;
      close_start <= 1'b0;
    end else begin
      close_start <= 1'b0;
      for (flag_index = 0; flag_index < 2; flag_index = flag_index + 1) begin
        if (set_opening[flag_index]) set_open[flag_index] <= 1'b1;
      end

      if (close_due) begin
        set_done[trk_slot_prev[0]] <= 1'b1;
        if (set_open[trk_slot_prev[0]]) begin
          set_open[trk_slot_prev[0]] <= 1'b0;
          close_start <= 1'b1;
          close_set <= trk_slot_prev[0];
        end
      end

      // A new slot frees its set, and a jump in the count frees both
      if (seq_smp_boundary) begin
        set_open[seq_slot_count[0]] <= 1'b0;
        set_done[seq_slot_count[0]] <= 1'b0;
        if (!trk_slot_known || seq_slot_count != trk_slot + SLOT_ONE) begin
          set_open <= 2'b00;
          set_done <= 2'b00;
        end
      end
    end
  end

  // Set contents
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_cp <= 2'b00;
      set_slope <= 2'b00;
      set_phase <= 2'b00;
      set_prof <= 2'b00;
    end else if (seq_srst) begin
      set_cp <= 2'b00;
      set_slope <= 2'b00;
      set_phase <= 2'b00;
      set_prof <= 2'b00;
    end else begin
      for (state_index = 0; state_index < 2; state_index = state_index + 1) begin
        if (set_opening[state_index]) begin
          set_cp[state_index] <= cp_take && cp_set == state_index[0];
          set_slope[state_index] <= chest_take && chest_set == state_index[0];
          set_phase[state_index] <= chest_take && chest_set == state_index[0] && chest_time_valid_s1;
          set_prof[state_index] <= prof_take && prof_set == state_index[0] && prof_result_present;
        end else begin
          if (cp_take && cp_set == state_index[0]) set_cp[state_index] <= 1'b1;
          if (chest_take && chest_set == state_index[0]) set_slope[state_index] <= 1'b1;
          if (chest_take && chest_set == state_index[0] && chest_time_valid_s1)
            set_phase[state_index] <= 1'b1;
          if (prof_take && prof_set == state_index[0]) set_prof[state_index] <= prof_result_present;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (data_index = 0; data_index < 2; data_index = data_index + 1) begin
      if (set_opening[data_index]) begin
        set_slot[data_index] <= (cp_take && cp_set == data_index[0]) ? cp_slot :
            (chest_take && chest_set == data_index[0]) ? chest_in_slot : prof_slot;
        set_d[data_index] <= (((cp_take && cp_set == data_index[0]) ? cp_slot :
            (chest_take && chest_set == data_index[0]) ? chest_in_slot : prof_slot) == trk_slot) ?
            trk_d_cur : trk_d_prev;
      end

      // Cyclic-prefix sums
      if (cp_take && cp_set == data_index[0]) begin
        if (set_opening[data_index] || !set_cp[data_index]) begin
          set_cp_re[data_index] <= {{(CP_W - 40) {cp_re_s1[39]}}, cp_re_s1};
          set_cp_im[data_index] <= {{(CP_W - 40) {cp_im_s1[39]}}, cp_im_s1};
        end else begin
          set_cp_re[data_index] <= set_cp_re[data_index] + {{(CP_W - 40) {cp_re_s1[39]}}, cp_re_s1};
          set_cp_im[data_index] <= set_cp_im[data_index] + {{(CP_W - 40) {cp_im_s1[39]}}, cp_im_s1};
        end
      end

      // Phase slope sums, with the delta of the first record
      if (chest_take && chest_set == data_index[0]) begin
        if (set_opening[data_index] || !set_slope[data_index]) begin
          set_slope_re[data_index] <= {
            {(SLOPE_W - CHEST_W) {chest_freq_re_s1[CHEST_W-1]}}, chest_freq_re_s1
          };
          set_slope_im[data_index] <= {
            {(SLOPE_W - CHEST_W) {chest_freq_im_s1[CHEST_W-1]}}, chest_freq_im_s1
          };
          set_delta[data_index] <= chest_delta_s1;
          set_ramp[data_index] <= chest_ramp_s1;
        end else begin
          set_slope_re[data_index] <= set_slope_re[data_index] +
              {{(SLOPE_W - CHEST_W) {chest_freq_re_s1[CHEST_W-1]}}, chest_freq_re_s1};
          set_slope_im[data_index] <= set_slope_im[data_index] +
              {{(SLOPE_W - CHEST_W) {chest_freq_im_s1[CHEST_W-1]}}, chest_freq_im_s1};
        end
        set_ramp_last[data_index] <= chest_ramp_s1;

        // Keep the phase record with the largest distance, the first on a tie
        if (chest_time_valid_s1 && (set_opening[data_index] || !set_phase[data_index] ||
                                    chest_dist_s1 > set_phase_dist[data_index])) begin
          set_phase_re[data_index]   <= chest_time_re_s1;
          set_phase_im[data_index]   <= chest_time_im_s1;
          set_phase_sym[data_index]  <= chest_sym_s1;
          set_phase_dist[data_index] <= chest_dist_s1;
        end
      end

      // Delay profile, the last one of the slot
      if (prof_take && prof_set == data_index[0]) begin
        set_prof_first[data_index]  <= prof_result_first;
        set_prof_spread[data_index] <= prof_result_spread;
        set_prof_class[data_index]  <= prof_result_class;
      end
    end
  end

  // Delay profile
  assign inverse_valid = fft_out_valid && fft_out_inverse;

  snp_trk_profile u_profile (
      .clk           (clk),
      .rst_n         (rst_n),
      .srst          (seq_srst),
      .ram_sleep_req (seq_ram_sleep_trk),
      .thr_shift     ({1'b0, cfg_trk_gains[SNP_TRK_THR_LSB+:SNP_TRK_THR_W]}),
      .comb6         (prof_comb6),
      .in_valid      (inverse_valid),
      .in_bin        (fft_out_bin),
      .in_ant        (fft_out_ant),
      .in_re         (fft_out_re),
      .in_im         (fft_out_im),
      .in_last       (fft_out_last),
      .frame_first   (prof_first_out),
      .result_valid  (prof_result_valid),
      .result_present(prof_result_present),
      .result_first  (prof_result_first),
      .result_spread (prof_result_spread),
      .result_class  (prof_result_class),
      .busy          (prof_busy)
  );

  // Close engine and loops
  snp_trk_close u_close (
      .clk            (clk),
      .rst_n          (rst_n),
      .srst           (seq_srst),
      .boundary       (seq_smp_boundary),
      .clear          (cfg_trk_clear),
      .start          (close_start),
      .slot           (set_slot[close_set]),
      .cfg_freq       (cfg_trk_freq),
      .cfg_sco        (cfg_trk_sco),
      .cfg_timing     (cfg_trk_timing),
      .cfg_ds_class   (cfg_trk_ds_class),
      .cfg_record     (cfg_trk_record),
      .cfg_gains      (cfg_trk_gains),
      .cp_present     (set_cp[close_set]),
      .cp_re          (set_cp_re[close_set]),
      .cp_im          (set_cp_im[close_set]),
      .slope_present  (set_slope[close_set]),
      .slope_re       (set_slope_re[close_set]),
      .slope_im       (set_slope_im[close_set]),
      .slope_delta    (set_delta[close_set]),
      .slope_ramp     (set_ramp[close_set]),
      .slope_ramp_last(set_ramp_last[close_set]),
      .phase_present  (set_phase[close_set]),
      .phase_re       (set_phase_re[close_set]),
      .phase_im       (set_phase_im[close_set]),
      .phase_sym      (set_phase_sym[close_set]),
      .phase_dist     (set_phase_dist[close_set]),
      .prof_present   (set_prof[close_set]),
      .prof_first     (set_prof_first[close_set]),
      .prof_spread    (set_prof_spread[close_set]),
      .prof_class     (set_prof_class[close_set]),
      .d_slot         (set_d[close_set]),
      .d_next         (seq_timing_d),
      .busy           (close_busy),
      .trk_meas_valid (trk_meas_valid),
      .trk_meas_slot  (trk_meas_slot),
      .trk_meas_freq  (trk_meas_freq),
      .trk_meas_sco   (trk_meas_sco),
      .trk_meas_timing(trk_meas_timing),
      .trk_freq       (trk_freq),
      .trk_sco        (trk_sco),
      .trk_timing_step(trk_timing_step),
      .trk_ds_class   (trk_ds_class),
      .trk_rec_valid  (trk_rec_valid),
      .trk_rec_data   (trk_rec_data)
  );

  // Idle once nothing is open, running or arriving
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_idle <= 1'b1;
    end else begin
      trk_idle <= !(fft_cp_valid || chest_trk_valid || inverse_valid || cfg_trk_clear ||
                    cp_valid_s1 || chest_valid_s1 || (|set_open) || close_start ||
                    close_busy || prof_busy);
    end
  end

endmodule

// Tracking loops

module snp_trk (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire         seq_srst,
    input  wire         seq_smp_boundary,
    input  wire         seq_smp_restart,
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
    output wire         trk_close_due,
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
  reg                   trk_slot_restart;
  reg     [ TIME_W-1:0] trk_boundary_count;
  reg     [    D_W-1:0] trk_d_cur;
  reg     [    D_W-1:0] trk_d_prev;
  wire    [ TIME_W-1:0] trk_time;
  wire                  trk_late;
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
  wire    [ SLOT_W-1:0] set_slot            [0:1];
  wire    [    D_W-1:0] set_d               [0:1];
  reg     [        1:0] set_cp;
  wire    [   CP_W-1:0] set_cp_re           [0:1];
  wire    [   CP_W-1:0] set_cp_im           [0:1];
  reg     [        1:0] set_slope;
  wire    [SLOPE_W-1:0] set_slope_re        [0:1];
  wire    [SLOPE_W-1:0] set_slope_im        [0:1];
  wire    [        3:0] set_delta           [0:1];
  wire    [       21:0] set_ramp            [0:1];
  wire    [       21:0] set_ramp_last       [0:1];
  reg     [        1:0] set_phase;
  wire    [CHEST_W-1:0] set_phase_re        [0:1];
  wire    [CHEST_W-1:0] set_phase_im        [0:1];
  wire    [        3:0] set_phase_sym       [0:1];
  wire    [        3:0] set_phase_dist      [0:1];
  reg     [        1:0] set_prof;
  wire    [        7:0] set_prof_first      [0:1];
  wire    [        8:0] set_prof_spread     [0:1];
  wire    [        1:0] set_prof_class      [0:1];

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

  // Set accepts slot s when s is the current or previous slot and not closed.
  // The previous slot also counts as closed from its close time on, because
  // its done flag is not set while the unit's gate is closed.
  function accept;
    input known;
    input [SLOT_W-1:0] s;
    input [SLOT_W-1:0] current;
    input late;
    input open;
    input done;
    input [SLOT_W-1:0] held;
    begin
      accept = known && (s == current || s == current - SLOT_ONE && !late) && !done &&
          (!open || held == s);
    end
  endfunction

  // Take the time into the slot from the live sample count. A registered copy
  // would go stale while the unit's gate is closed, and the first input after
  // a gap would then be attributed with an old time.
  assign trk_time = seq_count[15:0] - trk_boundary_count;
  assign trk_late = trk_time >= CLOSE_TIME;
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

  // Clock each input register group only with its input
  wire trk_cp_load = fft_cp_valid;
  wire trk_cp_clk;
  wire trk_chest_load = chest_trk_valid;
  wire trk_chest_clk;

  snp_clk_gate u_gate_cp (
      .clk    (clk),
      .en     (trk_cp_load),
      .test_en(test_en),
      .gclk   (trk_cp_clk)
  );

  snp_clk_gate u_gate_chest (
      .clk    (clk),
      .en     (trk_chest_load),
      .test_en(test_en),
      .gclk   (trk_chest_clk)
  );

  always @(posedge trk_cp_clk) begin
    cp_slot <= cp_slot_next;
    cp_bank_s1 <= fft_cp_bank;
    cp_re_s1 <= fft_cp_re;
    cp_im_s1 <= fft_cp_im;
  end

  always @(posedge trk_chest_clk) begin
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

  // Attribute each input to a slot and a set
  assign cp_slot_next = (trk_time >= late_time(fft_cp_sym)) ? trk_slot : trk_slot_prev;
  assign cp_set = cp_slot[0];
  assign cp_take = cp_valid_s1 && accept(
      trk_slot_known,
      cp_slot,
      trk_slot,
      trk_late,
      set_open[cp_set],
      set_done[cp_set],
      set_slot[cp_set]
  );

  assign chest_in_known = bank_known[chest_bank_s1];
  assign chest_in_slot = chest_bank_s1 ? bank_slot1 : bank_slot0;
  assign chest_set = chest_in_slot[0];
  assign chest_take = chest_valid_s1 && chest_in_known && accept(
      trk_slot_known,
      chest_in_slot,
      trk_slot,
      trk_late,
      set_open[chest_set],
      set_done[chest_set],
      set_slot[chest_set]
  );

  assign prof_set = prof_slot[0];
  assign prof_take = prof_result_valid && prof_slot_known && accept(
      trk_slot_known,
      prof_slot,
      trk_slot,
      trk_late,
      set_open[prof_set],
      set_done[prof_set],
      set_slot[prof_set]
  );

  // Slot reference, bank marks and record slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_slot_known <= 1'b0;
      trk_slot <= {SLOT_W{1'b0}};
      trk_slot_restart <= 1'b0;
      trk_boundary_count <= {TIME_W{1'b0}};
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
      if (seq_smp_boundary) begin
        trk_slot_known <= 1'b1;
        trk_slot <= seq_slot_count;
        trk_slot_restart <= seq_smp_restart;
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
  assign close_due = trk_slot_known && !set_done[trk_slot_prev[0]] && trk_late;

  // Open the unit gate at the close time. An open set is not work in flight,
  // so the unit is idle while it waits for its close.
  assign trk_close_due = close_due;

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

  // Set contents, each group of each set on its own gate
  genvar set_index;
  generate
    for (set_index = 0; set_index < 2; set_index = set_index + 1) begin : g_set
      wire set_cp_hit = cp_take && cp_set == set_index;
      wire set_chest_hit = chest_take && chest_set == set_index;
      wire set_first_slope = set_opening[set_index] || !set_slope[set_index];
      wire trk_head_load = set_opening[set_index];
      wire trk_sum_cp_load = set_cp_hit;
      wire trk_sum_slope_load = set_chest_hit;
      wire trk_slope_first_load = set_chest_hit && set_first_slope;
      wire trk_phase_load = set_chest_hit && chest_time_valid_s1 && (set_opening[set_index] ||
          !set_phase[set_index] || chest_dist_s1 > set_phase_dist[set_index]);
      wire trk_prof_load = prof_take && prof_set == set_index;
      wire trk_head_clk;
      wire trk_sum_cp_clk;
      wire trk_sum_slope_clk;
      wire trk_slope_first_clk;
      wire trk_phase_clk;
      wire trk_prof_clk;
      wire [SLOT_W-1:0] head_slot = set_cp_hit ? cp_slot : set_chest_hit ? chest_in_slot : prof_slot;
      reg [SLOT_W-1:0] slot_q;
      reg [D_W-1:0] d_q;
      reg [CP_W-1:0] cp_re_q;
      reg [CP_W-1:0] cp_im_q;
      reg [SLOPE_W-1:0] slope_re_q;
      reg [SLOPE_W-1:0] slope_im_q;
      reg [21:0] ramp_last_q;
      reg [3:0] delta_q;
      reg [21:0] ramp_q;
      reg [CHEST_W-1:0] phase_re_q;
      reg [CHEST_W-1:0] phase_im_q;
      reg [3:0] phase_sym_q;
      reg [3:0] phase_dist_q;
      reg [7:0] prof_first_q;
      reg [8:0] prof_spread_q;
      reg [1:0] prof_class_q;

      snp_clk_gate u_gate_head (
          .clk    (clk),
          .en     (trk_head_load),
          .test_en(test_en),
          .gclk   (trk_head_clk)
      );

      snp_clk_gate u_gate_sum_cp (
          .clk    (clk),
          .en     (trk_sum_cp_load),
          .test_en(test_en),
          .gclk   (trk_sum_cp_clk)
      );

      snp_clk_gate u_gate_sum_slope (
          .clk    (clk),
          .en     (trk_sum_slope_load),
          .test_en(test_en),
          .gclk   (trk_sum_slope_clk)
      );

      snp_clk_gate u_gate_slope_first (
          .clk    (clk),
          .en     (trk_slope_first_load),
          .test_en(test_en),
          .gclk   (trk_slope_first_clk)
      );

      snp_clk_gate u_gate_phase (
          .clk    (clk),
          .en     (trk_phase_load),
          .test_en(test_en),
          .gclk   (trk_phase_clk)
      );

      snp_clk_gate u_gate_prof (
          .clk    (clk),
          .en     (trk_prof_load),
          .test_en(test_en),
          .gclk   (trk_prof_clk)
      );

      // Slot and D of the set
      always @(posedge trk_head_clk) begin
        slot_q <= head_slot;
        d_q <= head_slot == trk_slot ? trk_d_cur : trk_d_prev;
      end

      // Cyclic-prefix sums
      always @(posedge trk_sum_cp_clk) begin
        if (set_opening[set_index] || !set_cp[set_index]) begin
          cp_re_q <= {{(CP_W - 40) {cp_re_s1[39]}}, cp_re_s1};
          cp_im_q <= {{(CP_W - 40) {cp_im_s1[39]}}, cp_im_s1};
        end else begin
          cp_re_q <= cp_re_q + {{(CP_W - 40) {cp_re_s1[39]}}, cp_re_s1};
          cp_im_q <= cp_im_q + {{(CP_W - 40) {cp_im_s1[39]}}, cp_im_s1};
        end
      end

      // Phase slope sums and the ramp of the last record
      always @(posedge trk_sum_slope_clk) begin
        if (set_first_slope) begin
          slope_re_q <= {{(SLOPE_W - CHEST_W) {chest_freq_re_s1[CHEST_W-1]}}, chest_freq_re_s1};
          slope_im_q <= {{(SLOPE_W - CHEST_W) {chest_freq_im_s1[CHEST_W-1]}}, chest_freq_im_s1};
        end else begin
          slope_re_q <= slope_re_q +
              {{(SLOPE_W - CHEST_W) {chest_freq_re_s1[CHEST_W-1]}}, chest_freq_re_s1};
          slope_im_q <= slope_im_q +
              {{(SLOPE_W - CHEST_W) {chest_freq_im_s1[CHEST_W-1]}}, chest_freq_im_s1};
        end
        ramp_last_q <= chest_ramp_s1;
      end

      // Delta and ramp of the first record
      always @(posedge trk_slope_first_clk) begin
        delta_q <= chest_delta_s1;
        ramp_q  <= chest_ramp_s1;
      end

      // Phase record with the largest distance, the first on a tie
      always @(posedge trk_phase_clk) begin
        phase_re_q   <= chest_time_re_s1;
        phase_im_q   <= chest_time_im_s1;
        phase_sym_q  <= chest_sym_s1;
        phase_dist_q <= chest_dist_s1;
      end

      // Delay profile, the last one of the slot
      always @(posedge trk_prof_clk) begin
        prof_first_q  <= prof_result_first;
        prof_spread_q <= prof_result_spread;
        prof_class_q  <= prof_result_class;
      end

      assign set_slot[set_index] = slot_q;
      assign set_d[set_index] = d_q;
      assign set_cp_re[set_index] = cp_re_q;
      assign set_cp_im[set_index] = cp_im_q;
      assign set_slope_re[set_index] = slope_re_q;
      assign set_slope_im[set_index] = slope_im_q;
      assign set_ramp_last[set_index] = ramp_last_q;
      assign set_delta[set_index] = delta_q;
      assign set_ramp[set_index] = ramp_q;
      assign set_phase_re[set_index] = phase_re_q;
      assign set_phase_im[set_index] = phase_im_q;
      assign set_phase_sym[set_index] = phase_sym_q;
      assign set_phase_dist[set_index] = phase_dist_q;
      assign set_prof_first[set_index] = prof_first_q;
      assign set_prof_spread[set_index] = prof_spread_q;
      assign set_prof_class[set_index] = prof_class_q;
    end
  endgenerate

  // Delay profile
  assign inverse_valid = fft_out_valid && fft_out_inverse;

  snp_trk_profile u_profile (
      .clk           (clk),
      .rst_n         (rst_n),
      .test_en       (test_en),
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
      .test_en        (test_en),
      .srst           (seq_srst),
      .boundary       (seq_smp_boundary),
      .clear          (cfg_trk_clear),
      .start          (close_start),
      .slot           (set_slot[close_set]),
      .slot_restart   (trk_slot_restart),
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

  // Idle once nothing is arriving, starting or running
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_idle <= 1'b1;
    end else begin
      trk_idle <= !(fft_cp_valid || chest_trk_valid || inverse_valid || cfg_trk_clear ||
                    cp_valid_s1 || chest_valid_s1 || trk_close_due || close_start ||
                    close_busy || prof_busy);
    end
  end

endmodule

// PSS correlator bank

module snp_pss_corr (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire         pss_clear,
    input  wire         pss_dec_valid,
    input  wire [ 12:0] pss_dec_data,
    output wire         pss_dec_pop,
    output reg  [779:0] pss_hold0,
    output reg  [779:0] pss_hold1,
    output reg          pss_hold_valid,
    output reg  [ 18:0] pss_pos_index,
    output reg          pss_pos_first,
    output reg  [ 14:0] pss_pos_energy,
    output wire         pss_corr_idle
);

  localparam integer WINDOW = 128;
  localparam integer WINDOW_IW = 7;
  localparam integer COLUMNS = 8;
  localparam integer COLUMN_IW = 3;
  localparam integer ROOTS = 3;
  localparam integer HYPS = 5;
  localparam integer CODES_W = 12;
  localparam integer SEG_W = 8;
  localparam integer COEF_W = 10;
  localparam integer ROT_W = SEG_W + COEF_W;
  localparam integer ACC_W = 22;
  localparam integer C_W = 13;
  localparam integer CPAIR_W = 2 * C_W;
  localparam integer HALVES_W = 2 * CPAIR_W;
  localparam integer INDEX_W = 19;
  localparam integer ENERGY_W = 15;
  localparam [ENERGY_W-1:0] ENERGY_CLEAR = 15'd512;
  localparam [4:0] STEP_LAST = 5'd31;
  localparam [3:0] SEG_LAST = 4'd15;
  localparam [3:0] SEG_HALF_LAST = 4'd7;
  localparam integer SEGMENTS = 16;

  // Level squares of one 3-bit code
  function [5:0] code_square;
    input [2:0] code;
    begin
      case (code)
        3'd0, 3'd7: code_square = 6'd1;
        3'd1, 3'd6: code_square = 6'd9;
        3'd2, 3'd5: code_square = 6'd25;
        default: code_square = 6'd49;
      endcase
    end
  endfunction

  function [7:0] sample_energy;
    input [CODES_W-1:0] codes;
    begin
      sample_energy = {2'd0, code_square(codes[2:0])} + {2'd0, code_square(codes[5:3])} +
          {2'd0, code_square(codes[8:6])} + {2'd0, code_square(codes[11:9])};
    end
  endfunction

  // Rotation factor round(256 cos(2 pi p / 16))
  function signed [COEF_W-1:0] cos16;
    input [3:0] phase;
    begin
      case (phase)
        4'd0: cos16 = 10'sd256;
        4'd1, 4'd15: cos16 = 10'sd237;
        4'd2, 4'd14: cos16 = 10'sd181;
        4'd3, 4'd13: cos16 = 10'sd98;
        4'd4, 4'd12: cos16 = 10'sd0;
        4'd5, 4'd11: cos16 = -10'sd98;
        4'd6, 4'd10: cos16 = -10'sd181;
        4'd7, 4'd9: cos16 = -10'sd237;
        default: cos16 = -10'sd256;
      endcase
    end
  endfunction

  // Window and its energy
  wire [WINDOW*CODES_W-1:0] window_words;
  reg [ENERGY_W-1:0] pss_energy;
  reg pss_run;
  reg [4:0] pss_step;
  reg [SEGMENTS-1:0] pss_pick;
  reg [INDEX_W-1:0] pss_index;
  reg pss_first;

  assign pss_dec_pop = pss_dec_valid && !pss_clear && (!pss_run || pss_step == STEP_LAST);

  wire [CODES_W-1:0] new_codes = pss_dec_data[CODES_W-1:0];
  wire new_first = pss_dec_data[CODES_W];
  wire [ENERGY_W-1:0] energy_in = {7'd0, sample_energy(new_codes)};

  // Word of the oldest sample, the next to be written
  reg [WINDOW_IW-1:0] pss_oldest;
  wire [WINDOW_IW-1:0] oldest_next = pss_oldest + 1'b1;
  wire [ENERGY_W-1:0] energy_out = {7'd0, sample_energy(window_words[pss_oldest*CODES_W+:CODES_W])};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_oldest <= {WINDOW_IW{1'b0}};
    end else if (pss_dec_pop) begin
      pss_oldest <= oldest_next;
    end
  end

  // One gate per window word. A cleared window stays clear, so the clear loads it only once
  // after it has taken a sample.
  reg  pss_window_dirty;
  wire window_wipe = pss_clear && pss_window_dirty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_window_dirty <= 1'b1;
    end else if (pss_dec_pop) begin
      pss_window_dirty <= 1'b1;
    end else if (pss_clear) begin
      pss_window_dirty <= 1'b0;
    end
  end

  genvar word;
  generate
    for (word = 0; word < WINDOW; word = word + 1) begin : g_window
      localparam [WINDOW_IW-1:0] WORD = word;
      wire pss_window_load = pss_dec_pop && pss_oldest == WORD || window_wipe;
      wire pss_window_clk;
      reg [CODES_W-1:0] pss_window_word;

      snp_clk_gate u_gate_window (
          .clk    (clk),
          .en     (pss_window_load),
          .test_en(test_en),
          .gclk   (pss_window_clk)
      );

      always @(posedge pss_window_clk) begin
        pss_window_word <= pss_clear ? {CODES_W{1'b0}} : new_codes;
      end

      assign window_words[word*CODES_W+:CODES_W] = pss_window_word;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_energy <= ENERGY_CLEAR;
      pss_run    <= 1'b0;
      pss_step   <= 5'd0;
      pss_pick   <= {SEGMENTS{1'b0}};
      pss_index  <= {INDEX_W{1'b0}};
      pss_first  <= 1'b0;
    end else if (pss_clear) begin
      pss_energy <= ENERGY_CLEAR;
      pss_run    <= 1'b0;
      pss_step   <= 5'd0;
      pss_pick   <= {SEGMENTS{1'b0}};
      pss_index  <= {INDEX_W{1'b0}};
      pss_first  <= 1'b0;
    end else if (pss_dec_pop) begin
      pss_energy <= pss_energy + energy_in - energy_out;
      pss_run    <= 1'b1;
      pss_step   <= 5'd0;
      pss_pick   <= {{(SEGMENTS - 1) {1'b0}}, 1'b1} << oldest_next[WINDOW_IW-1:COLUMN_IW];
      pss_index  <= new_first ? {INDEX_W{1'b0}} : pss_index + 1'b1;
      pss_first  <= new_first;
    end else if (pss_run) begin
      pss_run  <= pss_step != STEP_LAST;
      pss_step <= pss_step + 5'd1;
      pss_pick <= {pss_pick[SEGMENTS-2:0], pss_pick[SEGMENTS-1]};
    end
  end

  // Pick the segment of this step
  wire                 step_antenna = pss_step[4];
  wire [          3:0] step_segment = pss_step[3:0];
  wire [          5:0] segment_codes                                                 [        0:7];

  // Select each column with the one-hot segment pick, to keep the select fanout low. Logical
  // sample 8 s + t lies in column (oldest + t) mod 8, one row further on where that wraps.
  wire [COLUMN_IW-1:0] column_first = pss_oldest[COLUMN_IW-1:0];
  wire [ SEGMENTS-1:0] pick_wrapped = {pss_pick[SEGMENTS-2:0], pss_pick[SEGMENTS-1]};
  wire [  COLUMNS-1:0] column_wraps = ~({COLUMNS{1'b1}} << column_first);
  wire [  CODES_W-1:0] column_codes                                                  [0:COLUMNS-1];

  genvar column;
  generate
    for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
      wire [SEGMENTS-1:0] column_pick = column_wraps[column] ? pick_wrapped : pss_pick;
      reg [CODES_W-1:0] codes;
      integer pick;
      always @(*) begin
        codes = {CODES_W{1'b0}};
        for (pick = 0; pick < SEGMENTS; pick = pick + 1) begin
          codes = codes | (window_words[(COLUMNS*pick+column)*CODES_W+:CODES_W] & {CODES_W{column_pick[pick]}});
        end
      end
      assign column_codes[column] = codes;
    end
  endgenerate

  genvar tap;
  generate
    for (tap = 0; tap < COLUMNS; tap = tap + 1) begin : g_tap
      localparam [COLUMN_IW-1:0] TAP = tap;
      wire [CODES_W-1:0] codes = column_codes[column_first+TAP];
      assign segment_codes[tap] = step_antenna ? codes[11:6] : codes[5:0];
    end
  endgenerate

  // Stage flags
  reg [3:1] pss_valid_s;
  reg [3:0] pss_segment_s1;
  reg [3:0] pss_segment_s2;
  reg [3:0] pss_segment_s3;
  reg [3:1] pss_antenna_s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_valid_s    <= 3'd0;
      pss_segment_s1 <= 4'd0;
      pss_segment_s2 <= 4'd0;
      pss_segment_s3 <= 4'd0;
      pss_antenna_s  <= 3'd0;
    end else if (pss_clear) begin
      pss_valid_s <= 3'd0;
    end else begin
      pss_valid_s    <= {pss_valid_s[2:1], pss_run};
      pss_segment_s1 <= step_segment;
      pss_segment_s2 <= pss_segment_s1;
      pss_segment_s3 <= pss_segment_s2;
      pss_antenna_s  <= {pss_antenna_s[2:1], step_antenna};
    end
  end

  // Rotation gate, open from the first step to the last product
  wire pss_rotate_load = pss_run || pss_valid_s != 3'd0;
  wire pss_rotate_clk;

  snp_clk_gate u_gate_rotate (
      .clk    (clk),
      .en     (pss_rotate_load),
      .test_en(test_en),
      .gclk   (pss_rotate_clk)
  );

  // Rotation factors of the segment, registered beside its sums
  reg signed [COEF_W-1:0] cos_one;
  reg signed [COEF_W-1:0] sin_one;
  reg signed [COEF_W-1:0] cos_two;
  reg signed [COEF_W-1:0] sin_two;

  always @(posedge pss_rotate_clk) begin
    cos_one <= cos16(step_segment);
    sin_one <= cos16(step_segment - 4'd4);
    cos_two <= cos16({step_segment[2:0], 1'b0});
    sin_two <= cos16({step_segment[2:0], 1'b0} - 4'd4);
  end

  // Per root: segment sum, rotations, products and accumulation
  reg signed [ACC_W-1:0] pss_acc_re[0:ROOTS-1][0:HYPS-1];
  reg signed [ACC_W-1:0] pss_acc_im[0:ROOTS-1][0:HYPS-1];
  reg [CPAIR_W-1:0] pss_first_half[0:ROOTS-1][0:HYPS-1];
  wire [CPAIR_W-1:0] rounded[0:ROOTS-1][0:HYPS-1];

  // Segment sum and half sum gates
  wire pss_acc_load = pss_valid_s[3];
  wire pss_half_load = pss_valid_s[3] && pss_segment_s3 == SEG_HALF_LAST;
  wire pss_acc_clk;
  wire pss_half_clk;

  snp_clk_gate u_gate_acc (
      .clk    (clk),
      .en     (pss_acc_load),
      .test_en(test_en),
      .gclk   (pss_acc_clk)
  );

  snp_clk_gate u_gate_half (
      .clk    (clk),
      .en     (pss_half_load),
      .test_en(test_en),
      .gclk   (pss_half_clk)
  );

  genvar root;
  genvar hyp;
  generate
    for (root = 0; root < ROOTS; root = root + 1) begin : g_root
      wire [15:0] signs;
      reg signed [SEG_W-1:0] sum_re;
      reg signed [SEG_W-1:0] sum_im;
      reg signed [SEG_W-1:0] seg_re_s1;
      reg signed [SEG_W-1:0] seg_im_s1;
      reg signed [SEG_W-1:0] seg_re_s2;
      reg signed [SEG_W-1:0] seg_im_s2;
      reg signed [SEG_W-1:0] seg_re_s3;
      reg signed [SEG_W-1:0] seg_im_s3;
      wire signed [ROT_W-1:0] one_a_s3;
      wire signed [ROT_W-1:0] one_b_s3;
      wire signed [ROT_W-1:0] one_c_s3;
      wire signed [ROT_W-1:0] one_d_s3;
      wire signed [ROT_W-1:0] two_a_s3;
      wire signed [ROT_W-1:0] two_b_s3;
      wire signed [ROT_W-1:0] two_c_s3;
      wire signed [ROT_W-1:0] two_d_s3;
      wire signed [ACC_W-1:0] term_re[0:HYPS-1];
      wire signed [ACC_W-1:0] term_im[0:HYPS-1];
      wire signed [ACC_W-1:0] total_re[0:HYPS-1];
      wire signed [ACC_W-1:0] total_im[0:HYPS-1];

      snp_pss_ref u_ref (
          .root   (root[1:0]),
          .segment(step_segment),
          .signs  (signs)
      );

      // Sign-flip the 16 terms of each part, then add them in a balanced tree
      wire signed [SEG_W-1:0] term_re_tap[0:15];
      wire signed [SEG_W-1:0] term_im_tap[0:15];
      wire signed [SEG_W-1:0] tree_re[0:14];
      wire signed [SEG_W-1:0] tree_im[0:14];

      for (tap = 0; tap < 8; tap = tap + 1) begin : g_term
        wire signed [4:0] level_re = {segment_codes[tap][2], segment_codes[tap][2:0], 1'b1};
        wire signed [4:0] level_im = {segment_codes[tap][5], segment_codes[tap][5:3], 1'b1};
        wire signed [4:0] re_by_re = signs[2*tap] ? -level_re : level_re;
        wire signed [4:0] im_by_im = signs[2*tap+1] ? -level_im : level_im;
        wire signed [4:0] im_by_re = signs[2*tap] ? -level_im : level_im;
        wire signed [4:0] re_by_im = signs[2*tap+1] ? level_re : -level_re;
        assign term_re_tap[2*tap]   = {{(SEG_W - 5) {re_by_re[4]}}, re_by_re};
        assign term_re_tap[2*tap+1] = {{(SEG_W - 5) {im_by_im[4]}}, im_by_im};
        assign term_im_tap[2*tap]   = {{(SEG_W - 5) {im_by_re[4]}}, im_by_re};
        assign term_im_tap[2*tap+1] = {{(SEG_W - 5) {re_by_im[4]}}, re_by_im};
      end

      for (tap = 0; tap < 8; tap = tap + 1) begin : g_tree_leaf
        assign tree_re[tap] = term_re_tap[2*tap] + term_re_tap[2*tap+1];
        assign tree_im[tap] = term_im_tap[2*tap] + term_im_tap[2*tap+1];
      end

      for (tap = 0; tap < 7; tap = tap + 1) begin : g_tree_node
        assign tree_re[8+tap] = tree_re[2*tap] + tree_re[2*tap+1];
        assign tree_im[8+tap] = tree_im[2*tap] + tree_im[2*tap+1];
      end

      always @(*) begin
        sum_re = tree_re[14];
        sum_im = tree_im[14];
      end

      always @(posedge pss_rotate_clk) begin
        seg_re_s1 <= sum_re;
        seg_im_s1 <= sum_im;
        seg_re_s2 <= seg_re_s1;
        seg_im_s2 <= seg_im_s1;
        seg_re_s3 <= seg_re_s2;
        seg_im_s3 <= seg_im_s2;
      end

      // Rotation products for hypotheses 1 and 2, shared with -1 and -2
      snp_mul #(
          .A_WIDTH(SEG_W),
          .B_WIDTH(COEF_W)
      ) u_one_a (
          .clk(pss_rotate_clk),
          .a  (seg_re_s1),
          .b  (cos_one),
          .p  (one_a_s3)
      );

      snp_mul #(
          .A_WIDTH(SEG_W),
          .B_WIDTH(COEF_W)
      ) u_one_b (
          .clk(pss_rotate_clk),
          .a  (seg_im_s1),
          .b  (sin_one),
          .p  (one_b_s3)
      );

      snp_mul #(
          .A_WIDTH(SEG_W),
          .B_WIDTH(COEF_W)
      ) u_one_c (
          .clk(pss_rotate_clk),
          .a  (seg_im_s1),
          .b  (cos_one),
          .p  (one_c_s3)
      );

      snp_mul #(
          .A_WIDTH(SEG_W),
          .B_WIDTH(COEF_W)
      ) u_one_d (
          .clk(pss_rotate_clk),
          .a  (seg_re_s1),
          .b  (sin_one),
          .p  (one_d_s3)
      );

      snp_mul #(
          .A_WIDTH(SEG_W),
          .B_WIDTH(COEF_W)
      ) u_two_a (
          .clk(pss_rotate_clk),
          .a  (seg_re_s1),
          .b  (cos_two),
          .p  (two_a_s3)
      );

      snp_mul #(
          .A_WIDTH(SEG_W),
          .B_WIDTH(COEF_W)
      ) u_two_b (
          .clk(pss_rotate_clk),
          .a  (seg_im_s1),
          .b  (sin_two),
          .p  (two_b_s3)
      );

      snp_mul #(
          .A_WIDTH(SEG_W),
          .B_WIDTH(COEF_W)
      ) u_two_c (
          .clk(pss_rotate_clk),
          .a  (seg_im_s1),
          .b  (cos_two),
          .p  (two_c_s3)
      );

      snp_mul #(
          .A_WIDTH(SEG_W),
          .B_WIDTH(COEF_W)
      ) u_two_d (
          .clk(pss_rotate_clk),
          .a  (seg_re_s1),
          .b  (sin_two),
          .p  (two_d_s3)
      );

      // Terms in stream order: 0, -1, +1, -2, +2
      assign term_re[0] = {{(ACC_W - SEG_W - 8) {seg_re_s3[SEG_W-1]}}, seg_re_s3, 8'd0};
      assign term_im[0] = {{(ACC_W - SEG_W - 8) {seg_im_s3[SEG_W-1]}}, seg_im_s3, 8'd0};
      assign term_re[1] = {{(ACC_W - ROT_W) {one_a_s3[ROT_W-1]}}, one_a_s3} - {{(ACC_W - ROT_W) {one_b_s3[ROT_W-1]}}, one_b_s3};
      assign term_im[1] = {{(ACC_W - ROT_W) {one_c_s3[ROT_W-1]}}, one_c_s3} + {{(ACC_W - ROT_W) {one_d_s3[ROT_W-1]}}, one_d_s3};
      assign term_re[2] = {{(ACC_W - ROT_W) {one_a_s3[ROT_W-1]}}, one_a_s3} + {{(ACC_W - ROT_W) {one_b_s3[ROT_W-1]}}, one_b_s3};
      assign term_im[2] = {{(ACC_W - ROT_W) {one_c_s3[ROT_W-1]}}, one_c_s3} - {{(ACC_W - ROT_W) {one_d_s3[ROT_W-1]}}, one_d_s3};
      assign term_re[3] = {{(ACC_W - ROT_W) {two_a_s3[ROT_W-1]}}, two_a_s3} - {{(ACC_W - ROT_W) {two_b_s3[ROT_W-1]}}, two_b_s3};
      assign term_im[3] = {{(ACC_W - ROT_W) {two_c_s3[ROT_W-1]}}, two_c_s3} + {{(ACC_W - ROT_W) {two_d_s3[ROT_W-1]}}, two_d_s3};
      assign term_re[4] = {{(ACC_W - ROT_W) {two_a_s3[ROT_W-1]}}, two_a_s3} + {{(ACC_W - ROT_W) {two_b_s3[ROT_W-1]}}, two_b_s3};
      assign term_im[4] = {{(ACC_W - ROT_W) {two_c_s3[ROT_W-1]}}, two_c_s3} - {{(ACC_W - ROT_W) {two_d_s3[ROT_W-1]}}, two_d_s3};

      for (hyp = 0; hyp < HYPS; hyp = hyp + 1) begin : g_hyp
        wire signed [ACC_W-1:0] base_re = pss_segment_s3[2:0] == 3'd0 ? {ACC_W{1'b0}} : pss_acc_re[root][hyp];
        wire signed [ACC_W-1:0] base_im = pss_segment_s3[2:0] == 3'd0 ? {ACC_W{1'b0}} : pss_acc_im[root][hyp];
        wire signed [ACC_W-1:0] round_re;
        wire signed [ACC_W-1:0] round_im;
        assign total_re[hyp] = base_re + term_re[hyp];
        assign total_im[hyp] = base_im + term_im[hyp];
        assign round_re = (total_re[hyp] + 22'sd128) >>> 8;
        assign round_im = (total_im[hyp] + 22'sd128) >>> 8;
        assign rounded[root][hyp] = {round_im[C_W-1:0], round_re[C_W-1:0]};

        always @(posedge pss_acc_clk) begin
          if (pss_valid_s[3]) begin
            pss_acc_re[root][hyp] <= total_re[hyp];
            pss_acc_im[root][hyp] <= total_im[hyp];
          end
        end

        always @(posedge pss_half_clk) begin
          if (pss_valid_s[3] && pss_segment_s3 == SEG_HALF_LAST) begin
            pss_first_half[root][hyp] <= rounded[root][hyp];
          end
        end
      end

    end
  endgenerate

  // Hold both half sums of each antenna, and the position with the second
  wire antenna_done = pss_valid_s[3] && pss_segment_s3 == SEG_LAST;
  reg [INDEX_W-1:0] pss_out_index;
  reg pss_out_first;
  reg [ENERGY_W-1:0] pss_out_energy;

  // Position, hold and output gates
  wire pss_out_load = pss_run && pss_step == STEP_LAST;
  wire pss_hold0_load = antenna_done && !pss_antenna_s[3];
  wire pss_hold1_load = antenna_done && pss_antenna_s[3];
  wire pss_out_clk;
  wire pss_hold0_clk;
  wire pss_hold1_clk;

  snp_clk_gate u_gate_out (
      .clk    (clk),
      .en     (pss_out_load),
      .test_en(test_en),
      .gclk   (pss_out_clk)
  );

  snp_clk_gate u_gate_hold0 (
      .clk    (clk),
      .en     (pss_hold0_load),
      .test_en(test_en),
      .gclk   (pss_hold0_clk)
  );

  snp_clk_gate u_gate_hold1 (
      .clk    (clk),
      .en     (pss_hold1_load),
      .test_en(test_en),
      .gclk   (pss_hold1_clk)
  );

  always @(posedge pss_out_clk) begin
    if (pss_run && pss_step == STEP_LAST) begin
      pss_out_index  <= pss_index;
      pss_out_first  <= pss_first;
      pss_out_energy <= pss_energy;
    end
  end

  integer r;
  integer h;
  always @(posedge pss_hold0_clk) begin
    if (pss_hold0_load) begin
      for (r = 0; r < ROOTS; r = r + 1) begin
        for (h = 0; h < HYPS; h = h + 1) begin
          pss_hold0[(r*HYPS+h)*HALVES_W+:HALVES_W] <= {rounded[r][h], pss_first_half[r][h]};
        end
      end
    end
  end

  integer hold_root;
  integer hold_hyp;
  always @(posedge pss_hold1_clk) begin
    if (pss_hold1_load) begin
      for (hold_root = 0; hold_root < ROOTS; hold_root = hold_root + 1) begin
        for (hold_hyp = 0; hold_hyp < HYPS; hold_hyp = hold_hyp + 1) begin
          pss_hold1[(hold_root*HYPS+hold_hyp)*HALVES_W+:HALVES_W] <= {
            rounded[hold_root][hold_hyp], pss_first_half[hold_root][hold_hyp]
          };
        end
      end
      pss_pos_index  <= pss_out_index;
      pss_pos_first  <= pss_out_first;
      pss_pos_energy <= pss_out_energy;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_hold_valid <= 1'b0;
    end else begin
      pss_hold_valid <= antenna_done && pss_antenna_s[3] && !pss_clear;
    end
  end

  assign pss_corr_idle = !pss_run && pss_valid_s == 3'd0 && !pss_hold_valid;

endmodule

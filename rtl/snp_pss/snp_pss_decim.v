// PSS decimation filter and quantizer

module snp_pss_decim (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        pss_clear,
    input  wire        pss_tap_valid,
    input  wire [63:0] pss_tap_data,
    input  wire        pss_tap_mark,
    input  wire        pss_tap_first,
    input  wire        pss_dec_pop,
    output wire        pss_dec_valid,
    output wire [12:0] pss_dec_data,
    output wire [ 2:0] pss_dec_count,
    output wire        pss_tap_drop,
    output wire        pss_dec_drop,
    output wire        pss_decim_idle
);

  `include "snp_defs.vh"

  localparam integer LINE = 41;
  localparam integer LINE_IW = 6;
  localparam [LINE_IW-1:0] LINE_LAST = 6'd40;
  localparam integer SUM_W = 17;
  localparam integer TAP_W = 16;
  localparam integer PRODUCT_W = SUM_W + TAP_W;
  localparam integer ACC_W = 38;
  localparam integer ROUND_SHIFT = 15;
  localparam integer BLOCK_W = 24;
  localparam integer CODE_W = 3;
  localparam integer QUEUE_W = 66;
  localparam [5:0] BLOCK_LAST = 6'd63;
  localparam [4:0] PAIR_LAST = 5'd20;
  localparam [1:0] GROUP_LAST = 2'd3;
  localparam integer COMPONENTS = 4;

  // Tap queue, drained while the filter line is free
  wire        queue_full;
  wire        queue_empty;
  wire [65:0] queue_data;
  wire [ 2:0] queue_count;
  wire        line_shift;

  snp_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(4),
      .COUNT_WIDTH(3)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_en  (test_en),
      .clr      (pss_clear),
      .push     (pss_tap_valid),
      .push_data({pss_tap_first, pss_tap_mark, pss_tap_data}),
      .full     (queue_full),
      .pop      (line_shift),
      .pop_data (queue_data),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  assign pss_tap_drop = pss_tap_valid && queue_full;

  // Filter line and group position
  wire [LINE*SNP_PAIR_W-1:0] line_words;
  reg pss_running;
  reg [1:0] pss_group;
  reg pss_group_new;
  reg pss_mac_busy;
  reg [4:0] pss_pair;
  wire queue_mark = queue_data[SNP_PAIR_W];
  wire queue_first = queue_data[SNP_PAIR_W+1];
  wire mac_start = line_shift && pss_running && !queue_mark && pss_group == GROUP_LAST;

  assign line_shift = !queue_empty && !pss_mac_busy && !pss_clear;

  // Write pointer of the filter line, the word of the oldest sample
  reg [LINE_IW-1:0] pss_write;
  wire [LINE_IW-1:0] write_next = pss_write == LINE_LAST ? {LINE_IW{1'b0}} : pss_write + 1'b1;
  wire line_restart = line_shift && queue_mark && queue_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_write <= {LINE_IW{1'b0}};
    end else if (line_shift) begin
      pss_write <= write_next;
    end
  end

  // One gate per line word. The first sample of a search clears the other words.
  genvar word;
  generate
    for (word = 0; word < LINE; word = word + 1) begin : g_line
      localparam [LINE_IW-1:0] WORD = word;
      wire pss_line_load = line_shift && (pss_write == WORD || line_restart);
      wire pss_line_clk;
      reg [SNP_PAIR_W-1:0] pss_line_word;

      snp_clk_gate u_gate_line (
          .clk    (clk),
          .en     (pss_line_load),
          .test_en(test_en),
          .gclk   (pss_line_clk)
      );

      always @(posedge pss_line_clk) begin
        pss_line_word <= pss_write == WORD ? queue_data[SNP_PAIR_W-1:0] : {SNP_PAIR_W{1'b0}};
      end

      assign line_words[word*SNP_PAIR_W+:SNP_PAIR_W] = pss_line_word;
    end
  endgenerate

  // Words of the pair in the MAC, the newest going back and the oldest going forward
  reg [LINE_IW-1:0] pss_near;
  reg [LINE_IW-1:0] pss_far;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_near <= {LINE_IW{1'b0}};
      pss_far  <= {LINE_IW{1'b0}};
    end else if (mac_start) begin
      pss_near <= pss_write;
      pss_far  <= write_next;
    end else if (pss_mac_busy) begin
      pss_near <= pss_near == {LINE_IW{1'b0}} ? LINE_LAST : pss_near - 1'b1;
      pss_far  <= pss_far == LINE_LAST ? {LINE_IW{1'b0}} : pss_far + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_running   <= 1'b0;
      pss_group     <= 2'd0;
      pss_group_new <= 1'b0;
      pss_mac_busy  <= 1'b0;
      pss_pair      <= 5'd0;
    end else if (pss_clear) begin
      pss_running   <= 1'b0;
      pss_group     <= 2'd0;
      pss_group_new <= 1'b0;
      pss_mac_busy  <= 1'b0;
      pss_pair      <= 5'd0;
    end else begin
      if (line_shift && queue_mark) begin
        pss_running   <= 1'b1;
        pss_group     <= 2'd1;
        pss_group_new <= 1'b1;
      end else if (line_shift && pss_running) begin
        pss_group <= pss_group + 2'd1;
      end
      if (mac_start) begin
        pss_mac_busy <= 1'b1;
        pss_pair     <= 5'd0;
      end else if (pss_mac_busy) begin
        if (pss_pair == PAIR_LAST) begin
          pss_mac_busy  <= 1'b0;
          pss_group_new <= 1'b0;
        end
        pss_pair <= pss_pair + 5'd1;
      end
    end
  end

  // Pre-add the symmetric pair of each component
  wire       [     TAP_W-1:0] tap_value;
  reg signed [     SUM_W-1:0] pss_sum_s1         [0:COMPONENTS-1];
  reg signed [     TAP_W-1:0] pss_tap_s1;
  reg                         pss_issue_s1;
  reg                         pss_issue_first_s1;
  reg                         pss_issue_last_s1;
  reg                         pss_issue_new_s1;

  // Select the pair through decoded pointers, to keep the select fanout low
  reg        [SNP_PAIR_W-1:0] near_word;
  reg        [SNP_PAIR_W-1:0] far_word;
  integer                     pick;
  always @(*) begin
    near_word = {SNP_PAIR_W{1'b0}};
    far_word  = {SNP_PAIR_W{1'b0}};
    for (pick = 0; pick < LINE; pick = pick + 1) begin
      near_word = near_word | (line_words[pick*SNP_PAIR_W+:SNP_PAIR_W] & {SNP_PAIR_W{pss_near == pick[LINE_IW-1:0]}});
      far_word = far_word |
          (line_words[pick*SNP_PAIR_W+:SNP_PAIR_W] & {SNP_PAIR_W{pss_far == pick[LINE_IW-1:0] && pss_pair != PAIR_LAST}});
    end
  end

  snp_pss_taps u_taps (
      .index(pss_pair),
      .tap  (tap_value)
  );

  // Pre-add and multiplier gate, open from the issue to the product
  wire pss_mac_load;
  wire pss_mac_clk;

  snp_clk_gate u_gate_mac (
      .clk    (clk),
      .en     (pss_mac_load),
      .test_en(test_en),
      .gclk   (pss_mac_clk)
  );

  genvar component;
  generate
    for (component = 0; component < COMPONENTS; component = component + 1) begin : g_pre
      wire signed [SNP_SAMPLE_W-1:0] near_value = near_word[component*SNP_SAMPLE_W+:SNP_SAMPLE_W];
      wire signed [SNP_SAMPLE_W-1:0] far_used = far_word[component*SNP_SAMPLE_W+:SNP_SAMPLE_W];
      always @(posedge pss_mac_clk) begin
        if (pss_mac_busy) begin
          pss_sum_s1[component] <= {near_value[SNP_SAMPLE_W-1], near_value} + {far_used[SNP_SAMPLE_W-1], far_used};
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_issue_s1       <= 1'b0;
      pss_issue_first_s1 <= 1'b0;
      pss_issue_last_s1  <= 1'b0;
      pss_issue_new_s1   <= 1'b0;
    end else begin
      pss_issue_s1       <= pss_mac_busy && !pss_clear;
      pss_issue_first_s1 <= pss_pair == 5'd0;
      pss_issue_last_s1  <= pss_pair == PAIR_LAST;
      pss_issue_new_s1   <= pss_group_new;
    end
  end

  always @(posedge pss_mac_clk) begin
    if (pss_mac_busy) begin
      pss_tap_s1 <= tap_value;
    end
  end

  // Multiply, two stages, then accumulate
  wire signed [PRODUCT_W-1:0] product_s3  [0:COMPONENTS-1];
  reg         [          2:1] pss_issue_s;
  reg         [          2:1] pss_first_s;
  reg         [          2:1] pss_last_s;
  reg         [          2:1] pss_new_s;

  generate
    for (component = 0; component < COMPONENTS; component = component + 1) begin : g_mul
      snp_mul #(
          .A_WIDTH(SUM_W),
          .B_WIDTH(TAP_W)
      ) u_mul (
          .clk(pss_mac_clk),
          .a  (pss_sum_s1[component]),
          .b  (pss_tap_s1),
          .p  (product_s3[component])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_issue_s <= 2'd0;
      pss_first_s <= 2'd0;
      pss_last_s  <= 2'd0;
      pss_new_s   <= 2'd0;
    end else if (pss_clear) begin
      pss_issue_s <= 2'd0;
      pss_first_s <= 2'd0;
      pss_last_s  <= 2'd0;
      pss_new_s   <= 2'd0;
    end else begin
      pss_issue_s <= {pss_issue_s[1], pss_issue_s1};
      pss_first_s <= {pss_first_s[1], pss_issue_first_s1};
      pss_last_s  <= {pss_last_s[1], pss_issue_last_s1};
      pss_new_s   <= {pss_new_s[1], pss_issue_new_s1};
    end
  end

  assign pss_mac_load = pss_mac_busy || pss_issue_s1 || pss_issue_s[1];

  reg signed [ACC_W-1:0] pss_acc                       [0:COMPONENTS-1];
  reg                    pss_out_valid;
  reg                    pss_out_new;

  // Accumulator gate
  wire                   pss_fir_load = pss_issue_s[2];
  wire                   pss_fir_clk;

  snp_clk_gate u_gate_fir (
      .clk    (clk),
      .en     (pss_fir_load),
      .test_en(test_en),
      .gclk   (pss_fir_clk)
  );

  generate
    for (component = 0; component < COMPONENTS; component = component + 1) begin : g_acc
      wire signed [ACC_W-1:0] product_wide = {
        {(ACC_W - PRODUCT_W) {product_s3[component][PRODUCT_W-1]}}, product_s3[component]
      };
      always @(posedge pss_fir_clk) begin
        if (pss_issue_s[2]) begin
          pss_acc[component] <= pss_first_s[2] ? product_wide : pss_acc[component] + product_wide;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_out_valid <= 1'b0;
      pss_out_new   <= 1'b0;
    end else begin
      pss_out_valid <= pss_issue_s[2] && pss_last_s[2] && !pss_clear;
      pss_out_new   <= pss_new_s[2];
    end
  end

  // Round, saturate and quantize
  reg [BLOCK_W-1:0] pss_block_sum;
  reg [        5:0] pss_block_count;
  reg [        3:0] pss_shift;

  function signed [SNP_SAMPLE_W-1:0] round_sat;
    input signed [ACC_W-1:0] value;
    reg signed [ACC_W-1:0] rounded;
    begin
      rounded = (value + (1 <<< (ROUND_SHIFT - 1))) >>> ROUND_SHIFT;
      if (rounded > 32767) round_sat = 16'sd32767;
      else if (rounded < -32768) round_sat = -16'sd32768;
      else round_sat = rounded[SNP_SAMPLE_W-1:0];
    end
  endfunction

  function [CODE_W-1:0] quantize;
    input signed [SNP_SAMPLE_W-1:0] value;
    input [3:0] shift;
    reg signed [SNP_SAMPLE_W-1:0] shifted;
    begin
      shifted = value >>> shift;
      if (shifted > 3) quantize = 3'd3;
      else if (shifted < -4) quantize = 3'd4;
      else quantize = shifted[CODE_W-1:0];
    end
  endfunction

  function [BLOCK_W-1:0] magnitude;
    input signed [SNP_SAMPLE_W-1:0] value;
    begin
      magnitude = value[SNP_SAMPLE_W-1] ? {{(BLOCK_W - SNP_SAMPLE_W) {1'b0}}, -value} : {{(BLOCK_W - SNP_SAMPLE_W) {1'b0}}, value};
    end
  endfunction

  // Shift for the next block from the leading one of the block sum
  function [3:0] next_shift;
    input [BLOCK_W-1:0] sum;
    integer bit_index;
    begin
      next_shift = 4'd0;
      for (bit_index = 8; bit_index < BLOCK_W; bit_index = bit_index + 1) begin
        if (sum[bit_index]) begin
          next_shift = bit_index[3:0] - 4'd8;
        end
      end
    end
  endfunction

  wire signed [SNP_SAMPLE_W-1:0] y_value                         [0:COMPONENTS-1];
  wire        [     BLOCK_W-1:0] y_abs                           [0:COMPONENTS-1];
  wire        [      CODE_W-1:0] y_code                          [0:COMPONENTS-1];

  reg signed  [SNP_SAMPLE_W-1:0] pss_y_s5                        [0:COMPONENTS-1];
  reg                            pss_y_valid_s5;
  reg                            pss_y_new_s5;
  reg         [     BLOCK_W-1:0] pss_abs_s6;
  reg                            pss_abs_valid_s6;
  reg                            pss_abs_new_s6;

  // Decimated sample gate
  wire                           pss_sample_load = pss_out_valid;
  wire                           pss_sample_clk;

  snp_clk_gate u_gate_sample (
      .clk    (clk),
      .en     (pss_sample_load),
      .test_en(test_en),
      .gclk   (pss_sample_clk)
  );

  // Register the decimated sample, then its magnitude sum
  generate
    for (component = 0; component < COMPONENTS; component = component + 1) begin : g_quant
      assign y_value[component] = round_sat(pss_acc[component]);
      assign y_abs[component]   = magnitude(pss_y_s5[component]);
      assign y_code[component]  = quantize(pss_y_s5[component], pss_shift);

      always @(posedge pss_sample_clk) begin
        if (pss_out_valid) begin
          pss_y_s5[component] <= y_value[component];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_y_valid_s5   <= 1'b0;
      pss_y_new_s5     <= 1'b0;
      pss_abs_valid_s6 <= 1'b0;
      pss_abs_new_s6   <= 1'b0;
      pss_abs_s6       <= {BLOCK_W{1'b0}};
    end else begin
      pss_y_valid_s5   <= pss_out_valid && !pss_clear;
      pss_y_new_s5     <= pss_out_new;
      pss_abs_valid_s6 <= pss_y_valid_s5 && !pss_clear;
      pss_abs_new_s6   <= pss_y_new_s5;
      if (pss_y_valid_s5) begin
        pss_abs_s6 <= y_abs[0] + y_abs[1] + y_abs[2] + y_abs[3];
      end
    end
  end

  wire [BLOCK_W-1:0] block_base = pss_abs_new_s6 ? {BLOCK_W{1'b0}} : pss_block_sum;
  wire [        5:0] count_base = pss_abs_new_s6 ? 6'd0 : pss_block_count;
  wire [BLOCK_W-1:0] block_next = block_base + pss_abs_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_block_sum   <= {BLOCK_W{1'b0}};
      pss_block_count <= 6'd0;
      pss_shift       <= 4'd0;
    end else if (pss_clear) begin
      pss_block_sum   <= {BLOCK_W{1'b0}};
      pss_block_count <= 6'd0;
      pss_shift       <= 4'd0;
    end else if (pss_abs_valid_s6) begin
      if (count_base == BLOCK_LAST) begin
        pss_block_sum   <= {BLOCK_W{1'b0}};
        pss_block_count <= 6'd0;
        pss_shift       <= next_shift(block_next);
      end else begin
        pss_block_sum   <= block_next;
        pss_block_count <= count_base + 6'd1;
      end
    end
  end

  // Decimated-sample FIFO
  wire fifo_full;
  wire fifo_empty;

  snp_fifo #(
      .WIDTH(13),
      .DEPTH(4),
      .COUNT_WIDTH(3)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_en  (test_en),
      .clr      (pss_clear),
      .push     (pss_y_valid_s5),
      .push_data({pss_y_new_s5, y_code[3], y_code[2], y_code[1], y_code[0]}),
      .full     (fifo_full),
      .pop      (pss_dec_pop),
      .pop_data (pss_dec_data),
      .empty    (fifo_empty),
      .count    (pss_dec_count)
  );

  assign pss_dec_valid = !fifo_empty;
  assign pss_dec_drop = pss_y_valid_s5 && fifo_full;
  assign pss_decim_idle = queue_empty && !pss_mac_busy && pss_issue_s1 == 1'b0 && pss_issue_s == 2'd0 && !pss_out_valid &&
      !pss_y_valid_s5 && !pss_abs_valid_s6 && fifo_empty;

endmodule

// Channel estimator tracking measurements

module snp_chest_trk (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire         seq_srst,
    input  wire         chest_ram_sleep,
    // Symbol command
    input  wire         chest_cmd_valid,
    input  wire [  3:0] chest_cmd_sym,
    input  wire         chest_cmd_second,
    input  wire         chest_cmd_first,
    input  wire         chest_cmd_bank,
    input  wire [191:0] chest_cmd_desc,
    // LS values before the rotation
    input  wire         ls_valid_s1,
    input  wire [ 71:0] ls_values_s1,
    // End of the measurement
    input  wire [  5:0] chest_meas_ref_exp,
    input  wire         chest_meas_noise_valid,
    input  wire         chest_meas_done,
    input  wire [ 23:0] chest_meas_noise,
    // Record to snp_trk
    output reg          chest_trk_valid,
    output reg          chest_trk_bank,
    output reg  [  3:0] chest_trk_sym,
    output reg  [  5:0] chest_trk_exp,
    output reg  [ 31:0] chest_trk_freq_re,
    output reg  [ 31:0] chest_trk_freq_im,
    output reg  [  3:0] chest_trk_freq_delta,
    output reg  [ 31:0] chest_trk_time_re,
    output reg  [ 31:0] chest_trk_time_im,
    output reg          chest_trk_time_valid,
    output reg  [  3:0] chest_trk_time_dist,
    output reg  [ 23:0] chest_trk_noise,
    // SNR class of the symbol's job
    output reg  [  1:0] chest_trk_snr_class,
    output wire         chest_trk_busy
);

  `include "snp_defs.vh"

  localparam integer LS_W = 18;
  localparam integer VALUE_W = 16;
  localparam integer TERM_W = 34;
  localparam integer ACC_W = 44;
  localparam integer RE_MAX = 150;
  localparam integer PREV_DEPTH = 2 * RE_MAX;
  localparam integer PREV_ADDR_W = 9;
  localparam integer COUNT_W = 8;

  // Decode the command
  wire       cmd_pdcch = chest_cmd_desc[SNP_D0_TYPE_LSB+:SNP_D0_TYPE_W] == SNP_JOB_PDCCH;
  wire [3:0] cmd_port = chest_cmd_desc[96+SNP_D3_PORT_LSB+:SNP_D3_PORT_W];
  wire       cmd_type2 = chest_cmd_desc[96+SNP_D3_DMRS_TYPE_BIT];
  wire       cmd_double = chest_cmd_desc[96+SNP_D3_DOUBLE_BIT] && !cmd_pdcch;
  wire       cmd_time_negative = cmd_type2 ? cmd_port >= 4'd6 : cmd_port >= 4'd4;

  reg        trk_active;
  reg        trk_bank;
  reg  [3:0] trk_sym;
  reg        trk_type2;
  reg        trk_negate;
  reg        trk_first;
  reg        trk_has_prev;
  reg  [3:0] trk_prev_sym;
  reg  [1:0] prev_valid;
  reg  [3:0] prev_sym                                                                    [0:1];

  // Open a symbol
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_active <= 1'b0;
      trk_bank <= 1'b0;
      trk_sym <= 4'd0;
      trk_type2 <= 1'b0;
      trk_negate <= 1'b0;
      trk_first <= 1'b0;
      trk_has_prev <= 1'b0;
      trk_prev_sym <= 4'd0;
      prev_valid <= 2'd0;
      prev_sym[0] <= 4'd0;
      prev_sym[1] <= 4'd0;
    end else if (seq_srst) begin
      trk_active <= 1'b0;
      prev_valid <= 2'd0;
    end else begin
      if (chest_cmd_valid) begin
        trk_active <= !cmd_pdcch;
        trk_bank <= chest_cmd_bank;
        trk_sym <= chest_cmd_sym;
        trk_type2 <= cmd_type2;
        trk_negate <= chest_cmd_second && cmd_double && cmd_time_negative;
        trk_first <= chest_cmd_first;
        trk_has_prev <= !chest_cmd_first && prev_valid[chest_cmd_bank];
        trk_prev_sym <= prev_sym[chest_cmd_bank];
      end

      // Remember the symbol for the next one of the job
      if (chest_meas_done && trk_active) begin
        prev_valid[trk_bank] <= 1'b1;
        prev_sym[trk_bank]   <= trk_sym;
      end
    end
  end

  // Apply the time weight and scale to 16 bits
  function [VALUE_W-1:0] scale_value;
    input [LS_W-1:0] value;
    input negate;
    reg signed [LS_W:0] weighted;
    reg signed [LS_W:0] rounded;
    begin
      weighted = negate ? -$signed({value[LS_W-1], value}) : $signed({value[LS_W-1], value});
      rounded  = (weighted + 19'sd2) >>> 2;
      if (rounded > 19'sd32767) scale_value = 16'h7FFF;
      else if (rounded < -19'sd32768) scale_value = 16'h8000;
      else scale_value = rounded[VALUE_W-1:0];
    end
  endfunction

  // Number the REs of the symbol
  reg [COUNT_W-1:0] re_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_index <= {COUNT_W{1'b0}};
    end else if (chest_cmd_valid || seq_srst) begin
      re_index <= {COUNT_W{1'b0}};
    end else if (ls_valid_s1 && trk_active) begin
      re_index <= re_index + 1'b1;
    end
  end

  reg [2:0] class_step;

  // Read the previous symbol of the job
  wire take_s1 = ls_valid_s1 && trk_active;
  wire [PREV_ADDR_W-1:0] prev_address = (trk_bank ? RE_MAX[PREV_ADDR_W-1:0] : {PREV_ADDR_W{1'b0}}) +
      {{(PREV_ADDR_W - COUNT_W) {1'b0}}, re_index};
  wire [4*VALUE_W-1:0] prev_data;

  reg take_s2;
  reg take_s3;
  reg take_s4;
  reg take_s5;
  reg [PREV_ADDR_W-1:0] address_s2;
  reg [COUNT_W-1:0] index_s2;
  reg [4*VALUE_W-1:0] value_s2;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_s2 <= 1'b0;
    end else begin
      take_s2 <= take_s1 && !seq_srst;
    end
  end

  // Stage clocks
  wire chest_value_clk;
  wire chest_history_clk;
  wire chest_operand_clk;
  wire chest_product_clk;
  wire chest_term_clk;
  wire chest_class_mul_clk;

  snp_clk_gate u_gate_value (
      .clk    (clk),
      .en     (take_s1),
      .test_en(test_en),
      .gclk   (chest_value_clk)
  );

  snp_clk_gate u_gate_history (
      .clk    (clk),
      .en     (take_s2),
      .test_en(test_en),
      .gclk   (chest_history_clk)
  );

  // The operands load with the history, from the values before its shift
  assign chest_operand_clk = chest_history_clk;

  snp_clk_gate u_gate_product (
      .clk    (clk),
      .en     (take_s3 || take_s4),
      .test_en(test_en),
      .gclk   (chest_product_clk)
  );

  snp_clk_gate u_gate_term (
      .clk    (clk),
      .en     (take_s5),
      .test_en(test_en),
      .gclk   (chest_term_clk)
  );

  snp_clk_gate u_gate_class_mul (
      .clk    (clk),
      .en     (chest_meas_noise_valid || class_step[0]),
      .test_en(test_en),
      .gclk   (chest_class_mul_clk)
  );

  always @(posedge chest_value_clk) begin : scale_values
    integer part;
    address_s2 <= prev_address;
    index_s2   <= re_index;
    for (part = 0; part < 4; part = part + 1) begin
      value_s2[part*VALUE_W+:VALUE_W] <= scale_value(ls_values_s1[part*LS_W+:LS_W], trk_negate);
    end
  end

  // Keep this symbol for the next one
  snp_ram_2p #(
      .DEPTH     (PREV_DEPTH),
      .WIDTH     (4 * VALUE_W),
      .ADDR_WIDTH(PREV_ADDR_W)
  ) u_prev_ram (
      .clk    (clk),
      .test_en(test_en),
      .sleep  (chest_ram_sleep),
      .wr_en  (take_s2),
      .wr_addr(address_s2),
      .wr_mask({4 * VALUE_W{1'b1}}),
      .wr_data(value_s2),
      .rd_en  (take_s1 && trk_has_prev),
      .rd_addr(prev_address),
      .rd_data(prev_data)
  );

  // Keep the partner two REs back for the frequency term
  reg [4*VALUE_W-1:0] history1;
  reg [4*VALUE_W-1:0] history2;
  reg freq_s3;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_s3 <= 1'b0;
      freq_s3 <= 1'b0;
    end else begin
      take_s3 <= take_s2 && !seq_srst;
      freq_s3 <= take_s2 && index_s2 >= 2 && !seq_srst;
    end
  end

  always @(posedge chest_history_clk) begin
    history1 <= value_s2;
    history2 <= history1;
  end

  // Form conj(a) b for both antennas
  wire signed [2*VALUE_W-1:0] product[0:15];
  genvar term;
  generate
    for (term = 0; term < 16; term = term + 1) begin : g_product
      // Term bits: kind (frequency, time), antenna, a part, b part
      localparam integer KIND = term >> 3;
      localparam integer ANTENNA = (term >> 2) & 1;
      localparam integer A_PART = (term >> 1) & 1;
      localparam integer B_PART = term & 1;
      localparam integer A_LSB = (2 * ANTENNA + A_PART) * VALUE_W;
      localparam integer B_LSB = (2 * ANTENNA + B_PART) * VALUE_W;
      reg [VALUE_W-1:0] a_value;
      reg [VALUE_W-1:0] b_value;

      // Register the operands of each multiplier on their own
      (* keep *)
      always @(posedge chest_operand_clk) begin
        if (KIND == 0) a_value <= history2[A_LSB+:VALUE_W];
        else a_value <= trk_has_prev ? prev_data[A_LSB+:VALUE_W] : value_s2[A_LSB+:VALUE_W];
        b_value <= value_s2[B_LSB+:VALUE_W];
      end

      snp_mul #(
          .A_WIDTH(VALUE_W),
          .B_WIDTH(VALUE_W)
      ) u_mul (
          .clk(chest_product_clk),
          .a  (a_value),
          .b  (b_value),
          .p  (product[term])
      );
    end
  endgenerate

  reg freq_s4;
  reg freq_s5;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_s4 <= 1'b0;
      take_s5 <= 1'b0;
      freq_s4 <= 1'b0;
      freq_s5 <= 1'b0;
    end else begin
      take_s4 <= take_s3 && !seq_srst;
      take_s5 <= take_s4 && !seq_srst;
      freq_s4 <= freq_s3 && !seq_srst;
      freq_s5 <= freq_s4 && !seq_srst;
    end
  end

  function signed [TERM_W-1:0] widen;
    input signed [2*VALUE_W-1:0] value;
    begin
      widen = {{(TERM_W - 2 * VALUE_W) {value[2*VALUE_W-1]}}, value};
    end
  endfunction

  // Real part re re + im im, imaginary part re im - im re, summed over the antennas
  function signed [TERM_W-1:0] term_sum;
    input signed [2*VALUE_W-1:0] first;
    input signed [2*VALUE_W-1:0] second;
    input signed [2*VALUE_W-1:0] third;
    input signed [2*VALUE_W-1:0] fourth;
    input subtract;
    reg signed [TERM_W-1:0] antenna0;
    reg signed [TERM_W-1:0] antenna1;
    begin
      antenna0 = subtract ? widen(first) - widen(second) : widen(first) + widen(second);
      antenna1 = subtract ? widen(third) - widen(fourth) : widen(third) + widen(fourth);
      term_sum = antenna0 + antenna1;
    end
  endfunction

  reg take_s6;
  reg freq_s6;
  reg signed [TERM_W-1:0] freq_re_s6;
  reg signed [TERM_W-1:0] freq_im_s6;
  reg signed [TERM_W-1:0] time_re_s6;
  reg signed [TERM_W-1:0] time_im_s6;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_s6 <= 1'b0;
      freq_s6 <= 1'b0;
    end else begin
      take_s6 <= take_s5 && !seq_srst;
      freq_s6 <= freq_s5 && !seq_srst;
    end
  end

  always @(posedge chest_term_clk) begin
    freq_re_s6 <= term_sum(product[0], product[3], product[4], product[7], 1'b0);
    freq_im_s6 <= term_sum(product[1], product[2], product[5], product[6], 1'b1);
    time_re_s6 <= term_sum(product[8], product[11], product[12], product[15], 1'b0);
    time_im_s6 <= term_sum(product[9], product[10], product[13], product[14], 1'b1);
  end

  // Accumulate over the symbol, and the power of the job's first symbol
  reg signed [  ACC_W-1:0] freq_re_total;
  reg signed [  ACC_W-1:0] freq_im_total;
  reg signed [  ACC_W-1:0] time_re_total;
  reg signed [  ACC_W-1:0] time_im_total;
  reg        [  ACC_W-1:0] power_total;
  reg        [COUNT_W-1:0] power_count;
  wire                     chest_total_clk;

  snp_clk_gate u_gate_total (
      .clk    (clk),
      .en     (seq_srst || chest_cmd_valid || take_s6),
      .test_en(test_en),
      .gclk   (chest_total_clk)
  );

  always @(posedge chest_total_clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_re_total <= {ACC_W{1'b0}};
      freq_im_total <= {ACC_W{1'b0}};
      time_re_total <= {ACC_W{1'b0}};
      time_im_total <= {ACC_W{1'b0}};
      power_total   <= {ACC_W{1'b0}};
      power_count   <= {COUNT_W{1'b0}};
    end else if (seq_srst) begin
      freq_re_total <= {ACC_W{1'b0}};
      freq_im_total <= {ACC_W{1'b0}};
      time_re_total <= {ACC_W{1'b0}};
      time_im_total <= {ACC_W{1'b0}};
      power_total   <= {ACC_W{1'b0}};
      power_count   <= {COUNT_W{1'b0}};
    end else if (chest_cmd_valid) begin
      freq_re_total <= {ACC_W{1'b0}};
      freq_im_total <= {ACC_W{1'b0}};
      time_re_total <= {ACC_W{1'b0}};
      time_im_total <= {ACC_W{1'b0}};
      if (chest_cmd_first) begin
        power_total <= {ACC_W{1'b0}};
        power_count <= {COUNT_W{1'b0}};
      end
    end else if (take_s6) begin
      if (freq_s6) begin
        freq_re_total <= freq_re_total + {{(ACC_W - TERM_W) {freq_re_s6[TERM_W-1]}}, freq_re_s6};
        freq_im_total <= freq_im_total + {{(ACC_W - TERM_W) {freq_im_s6[TERM_W-1]}}, freq_im_s6};
      end
      time_re_total <= time_re_total + {{(ACC_W - TERM_W) {time_re_s6[TERM_W-1]}}, time_re_s6};
      time_im_total <= time_im_total + {{(ACC_W - TERM_W) {time_im_s6[TERM_W-1]}}, time_im_s6};
      if (trk_first) begin
        power_total <= power_total + {{(ACC_W - TERM_W) {time_re_s6[TERM_W-1]}}, time_re_s6};
        power_count <= power_count + 1'b1;
      end
    end
  end

  // Compare the power with the noise of the RE count
  wire signed [34:0] noise_total;
  snp_mul #(
      .A_WIDTH(25),
      .B_WIDTH(10)
  ) u_noise_mul (
      .clk(chest_class_mul_clk),
      .a  ({1'b0, chest_meas_noise}),
      .b  ({2'b00, power_count}),
      .p  (noise_total)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_step <= 3'd0;
      chest_trk_snr_class <= 2'd0;
    end else if (seq_srst) begin
      class_step <= 3'd0;
    end else begin
      class_step <= {class_step[1:0], chest_meas_noise_valid};
      if (class_step[1]) begin
        chest_trk_snr_class <= {1'b0, power_total >= {9'd0, noise_total}} +
            {1'b0, power_total >= {7'd0, noise_total, 2'b00}} +
            {1'b0, power_total >= {5'd0, noise_total, 4'b0000}};
      end
    end
  end

  // Round and saturate a sum to 32 bits
  function [31:0] round_saturate;
    input signed [ACC_W-1:0] value;
    reg signed [ACC_W-1:0] rounded;
    begin
      rounded = (value + 44'sd128) >>> 8;
      if (rounded > 44'sd2147483647) round_saturate = 32'h7FFFFFFF;
      else if (rounded < -44'sd2147483648) round_saturate = 32'h80000000;
      else round_saturate = rounded[31:0];
    end
  endfunction

  // Send the record
  wire record_load = chest_meas_done && trk_active;
  wire chest_record_clk;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chest_trk_valid <= 1'b0;
    end else begin
      chest_trk_valid <= record_load && !seq_srst;
    end
  end

  snp_clk_gate u_gate_record (
      .clk    (clk),
      .en     (record_load),
      .test_en(test_en),
      .gclk   (chest_record_clk)
  );

  always @(posedge chest_record_clk) begin
    chest_trk_bank <= trk_bank;
    chest_trk_sym <= trk_sym;
    chest_trk_exp <= chest_meas_ref_exp;
    chest_trk_freq_re <= round_saturate(freq_re_total);
    chest_trk_freq_im <= round_saturate(freq_im_total);
    chest_trk_freq_delta <= trk_type2 ? 4'd6 : 4'd4;
    chest_trk_time_re <= trk_has_prev ? round_saturate(time_re_total) : 32'd0;
    chest_trk_time_im <= trk_has_prev ? round_saturate(time_im_total) : 32'd0;
    chest_trk_time_valid <= trk_has_prev;
    chest_trk_time_dist <= trk_has_prev ? trk_sym - trk_prev_sym : 4'd0;
    chest_trk_noise <= chest_meas_noise;
  end

  assign chest_trk_busy = take_s2 || take_s3 || take_s4 || take_s5 || take_s6 ||
      class_step != 3'd0 || chest_trk_valid;

endmodule

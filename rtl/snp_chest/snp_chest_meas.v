// Channel estimator measurement stage

module snp_chest_meas (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire         seq_srst,
    // Symbol command
    input  wire         chest_cmd_valid,
    input  wire [  3:0] chest_cmd_sym,
    input  wire         chest_cmd_second,
    input  wire         chest_cmd_final,
    input  wire         chest_cmd_first,
    input  wire [  2:0] chest_cmd_page,
    input  wire         chest_cmd_bank,
    input  wire [  5:0] chest_cmd_adv,
    input  wire [  5:0] chest_cmd_exp,
    input  wire [191:0] chest_cmd_desc,
    output reg          chest_meas_busy,
    output reg          chest_meas_exp_valid,
    output reg  [  5:0] chest_meas_exp,
    output wire         chest_meas_done,
    output wire [ 23:0] chest_meas_noise,
    output wire         chest_meas_noise_valid,
    output wire [  5:0] chest_meas_ref_exp,
    // LS values before the rotation
    output reg          ls_valid_s1,
    output reg  [ 71:0] ls_values_s1,
    // DMRS stream
    output reg          chest_rs_start,
    output wire [191:0] chest_rs_desc,
    output wire [  3:0] chest_rs_sym,
    output wire         chest_rs_second,
    input  wire         rs_dmrs_valid,
    output wire         chest_rs_ready,
    input  wire [  8:0] rs_dmrs_sc,
    input  wire [  1:0] rs_dmrs_ref,
    input  wire         rs_dmrs_kprime,
    input  wire         rs_dmrs_last,
    // Grid read port
    output wire         chest_grid_req,
    output wire         chest_grid_bank,
    output wire [  3:0] chest_grid_sym,
    output wire [  8:0] chest_grid_sc,
    input  wire         grid_chest_gnt,
    input  wire         grid_chest_rvalid,
    input  wire [ 63:0] grid_chest_rdata,
    input  wire [  5:0] grid_chest_rexp0,
    input  wire [  5:0] grid_chest_rexp1,
    // LS buffer
    output wire         chest_ls_wr_en,
    output wire [  9:0] chest_ls_wr_addr,
    output wire [127:0] chest_ls_wr_data,
    output wire         chest_ls_rd_en,
    output wire [  9:0] chest_ls_rd_addr,
    input  wire [127:0] chest_ls_rd_data
);

  `include "snp_defs.vh"

  localparam integer ENTRY_W = 13;
  localparam integer LS_W = 18;
  localparam [15:0] SCALE_G1 = 16'd23170;
  localparam [15:0] SCALE_G2 = 16'd16384;
  localparam [15:0] SCALE_G3 = 16'd13377;

  // Decode the job constants of the command, PBCH as PDCCH with one LS value per RE
  wire [1:0] cmd_type = chest_cmd_desc[SNP_D0_TYPE_LSB+:SNP_D0_TYPE_W];
  wire cmd_pdcch = cmd_type == SNP_JOB_PDCCH || cmd_type == SNP_JOB_SSB;
  wire [3:0] cmd_start = chest_cmd_desc[SNP_D0_START_SYM_LSB+:SNP_SYM_W];
  wire cmd_sss_gap = cmd_type == SNP_JOB_SSB && chest_cmd_sym == cmd_start + 4'd2;
  wire cmd_layers = chest_cmd_desc[SNP_D0_LAYERS_BIT] && !cmd_pdcch;
  wire [3:0] cmd_port = chest_cmd_desc[96+SNP_D3_PORT_LSB+:SNP_D3_PORT_W];
  wire cmd_type2 = chest_cmd_desc[96+SNP_D3_DMRS_TYPE_BIT];
  wire cmd_double = chest_cmd_desc[96+SNP_D3_DOUBLE_BIT] && !cmd_pdcch;
  wire [1:0] cmd_groups = chest_cmd_desc[96+SNP_D3_CDM_NODATA_LSB+:SNP_D3_CDM_NODATA_W];
  wire [4:0] cmd_rb_num = chest_cmd_desc[96+SNP_D3_RB_NUM_LSB+:SNP_RB_W];
  wire cmd_two_positions = cmd_type2 && !cmd_pdcch && cmd_rb_num == 5'd1;
  wire cmd_time_negative = cmd_type2 ? cmd_port >= 4'd6 : cmd_port >= 4'd4;
  wire [15:0] cmd_scale = cmd_pdcch ? SCALE_G1 :
      cmd_groups == 2'd3 ? SCALE_G3 : cmd_groups == 2'd2 ? SCALE_G2 : SCALE_G1;

  // Noise gain 2 n g / (3 T) with 14 fractional bits
  reg [16:0] cmd_noise_gain;
  always @(*) begin
    case ({
      cmd_pdcch, cmd_double, cmd_layers, cmd_groups
    })
      5'b1_0_0_01, 5'b1_0_0_10, 5'b1_0_0_11, 5'b1_0_0_00: cmd_noise_gain = 17'd5461;
      5'b0_0_0_01: cmd_noise_gain = 17'd10923;
      5'b0_0_0_10: cmd_noise_gain = 17'd21845;
      5'b0_0_0_11: cmd_noise_gain = 17'd32768;
      5'b0_0_1_01: cmd_noise_gain = 17'd5461;
      5'b0_0_1_10: cmd_noise_gain = 17'd10923;
      5'b0_0_1_11: cmd_noise_gain = 17'd16384;
      5'b0_1_0_01: cmd_noise_gain = 17'd21845;
      5'b0_1_0_10: cmd_noise_gain = 17'd43691;
      5'b0_1_0_11: cmd_noise_gain = 17'd65536;
      5'b0_1_1_01: cmd_noise_gain = 17'd10923;
      5'b0_1_1_10: cmd_noise_gain = 17'd21845;
      5'b0_1_1_11: cmd_noise_gain = 17'd32768;
      default: cmd_noise_gain = 17'd0;
    endcase
  end

  // Command fields
  reg [3:0] meas_sym;
  reg meas_second;
  reg meas_final;
  reg meas_bank;
  reg [5:0] meas_adv;
  reg [5:0] meas_exp;
  reg meas_first;
  reg [9:0] meas_page_base;
  reg meas_accepting;
  reg meas_pdcch;
  reg meas_layers;
  reg meas_double;
  reg meas_port_odd;
  reg meas_time_negative;
  reg [15:0] meas_scale;
  reg [16:0] noise_gain;
  reg meas_sss_gap;
  reg meas_two_positions;

  // The command descriptor holds still until the measurement is done
  assign chest_rs_desc   = chest_cmd_desc;
  assign chest_meas_ref_exp = meas_exp;
  assign chest_rs_sym    = meas_sym;
  assign chest_rs_second = meas_second;

  // Accept the command
  wire [9:0] cmd_page_base = {1'b0, chest_cmd_page, 6'd0} + {4'd0, chest_cmd_page, 3'd0} +
      {6'd0, chest_cmd_page, 1'b0} + {7'd0, chest_cmd_page};
  wire chest_fields_clk;
  snp_clk_gate u_gate_fields (
      .clk    (clk),
      .en     (chest_cmd_valid),
      .test_en(test_en),
      .gclk   (chest_fields_clk)
  );

  always @(posedge chest_fields_clk) begin
    meas_sym <= chest_cmd_sym;
    meas_second <= chest_cmd_second;
    meas_final <= chest_cmd_final;
    meas_bank <= chest_cmd_bank;
    meas_adv <= chest_cmd_adv;
    meas_page_base <= cmd_page_base;
    meas_pdcch <= cmd_pdcch;
    meas_layers <= cmd_layers;
    meas_double <= cmd_double;
    meas_port_odd <= cmd_port[0];
    meas_time_negative <= cmd_time_negative;
    meas_scale <= cmd_scale;
    noise_gain <= cmd_noise_gain;
    meas_sss_gap <= cmd_sss_gap;
    meas_two_positions <= cmd_two_positions;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chest_meas_busy <= 1'b0;
      chest_rs_start  <= 1'b0;
      meas_accepting  <= 1'b0;
    end else if (seq_srst) begin
      chest_meas_busy <= 1'b0;
      chest_rs_start  <= 1'b0;
      meas_accepting  <= 1'b0;
    end else begin
      chest_rs_start <= chest_cmd_valid;
      if (chest_cmd_valid) begin
        chest_meas_busy <= 1'b1;
        meas_accepting  <= 1'b1;
      end else if (chest_meas_done) begin
        chest_meas_busy <= 1'b0;
      end
      if (rs_dmrs_valid && chest_rs_ready && rs_dmrs_last) begin
        meas_accepting <= 1'b0;
      end
    end
  end

  // Queue the DMRS REs
  wire               entry_full;
  wire               entry_empty;
  wire [ENTRY_W-1:0] entry_head;
  wire [        2:0] entry_count;
  wire               entry_pop = chest_grid_req && grid_chest_gnt;

  assign chest_rs_ready = meas_accepting && !entry_full && !chest_rs_start && !seq_srst;

  snp_fifo #(
      .WIDTH      (ENTRY_W),
      .DEPTH      (4),
      .COUNT_WIDTH(3)
  ) u_entry (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_en  (test_en),
      .clr      (seq_srst),
      .push     (rs_dmrs_valid && chest_rs_ready),
      .push_data({rs_dmrs_last, rs_dmrs_kprime, rs_dmrs_ref, rs_dmrs_sc}),
      .full     (entry_full),
      .pop      (entry_pop),
      .pop_data (entry_head),
      .empty    (entry_empty),
      .count    (entry_count)
  );

  // Read the grid
  assign chest_grid_req  = !entry_empty;
  assign chest_grid_bank = meas_bank;
  assign chest_grid_sym  = meas_sym;
  assign chest_grid_sc   = entry_head[8:0];

  // Carry the RE fields to the read data
  reg               read_valid_s1;
  reg               read_valid_s2;
  reg               read_valid_s3;
  reg [ENTRY_W-1:0] read_entry_s1;
  reg [ENTRY_W-1:0] read_entry_s2;
  reg [ENTRY_W-1:0] read_entry_s3;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      read_valid_s2 <= 1'b0;
      read_valid_s3 <= 1'b0;
    end else begin
      read_valid_s1 <= entry_pop && !seq_srst;
      read_valid_s2 <= read_valid_s1 && !seq_srst;
      read_valid_s3 <= read_valid_s2 && !seq_srst;
    end
  end

  always @(posedge clk) begin
    read_entry_s1 <= entry_head;
    read_entry_s2 <= read_entry_s1;
    read_entry_s3 <= read_entry_s2;
  end

  // Align one component to the reference exponent
  function signed [15:0] align;
    input signed [15:0] value;
    input signed [6:0] difference;
    reg signed [31:0] widened;
    reg signed [31:0] shifted;
    reg [4:0] amount;
    begin
      widened = {{16{value[15]}}, value};
      if (difference > 7'sd0) begin
        amount  = difference > 7'sd16 ? 5'd16 : difference[4:0];
        shifted = widened <<< amount;
        if (shifted > 32'sd32767) align = 16'sd32767;
        else if (shifted < -32'sd32768) align = -16'sd32768;
        else align = shifted[15:0];
      end else if (difference < -7'sd15) begin
        align = 16'sd0;
      end else if (difference == 7'sd0) begin
        align = value;
      end else begin
        amount  = -difference[4:0];
        shifted = (widened + (32'sd1 <<< (amount - 5'd1))) >>> amount;
        align   = shifted[15:0];
      end
    end
  endfunction

  // Pick the reference exponent
  wire signed [5:0] rexp0 = grid_chest_rexp0;
  wire signed [5:0] rexp1 = grid_chest_rexp1;
  wire signed [5:0] larger_exp = rexp0 > rexp1 ? rexp0 : rexp1;
  wire signed [5:0] stored_exp = meas_exp;
  wire signed [5:0] reference_exp = meas_first ? larger_exp : stored_exp;
  wire signed [6:0] difference0 = {rexp0[5], rexp0} - {reference_exp[5], reference_exp};
  wire signed [6:0] difference1 = {rexp1[5], rexp1} - {reference_exp[5], reference_exp};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_exp <= 6'd0;
      meas_first <= 1'b0;
      chest_meas_exp_valid <= 1'b0;
      chest_meas_exp <= 6'd0;
    end else begin
      chest_meas_exp_valid <= 1'b0;
      if (chest_cmd_valid) begin
        meas_exp   <= chest_cmd_exp;
        meas_first <= chest_cmd_first;
      end else if (grid_chest_rvalid && read_valid_s3 && meas_first) begin
        meas_exp <= larger_exp;
        meas_first <= 1'b0;
        chest_meas_exp_valid <= 1'b1;
        chest_meas_exp <= larger_exp;
      end
    end
  end

  // Register the read data and the exponent differences
  reg                      align_valid;
  reg                      aligned_valid;
  reg        [ENTRY_W-1:0] align_entry;
  reg        [       63:0] align_data;
  reg signed [        6:0] align_difference0;
  reg signed [        6:0] align_difference1;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_valid <= 1'b0;
    end else begin
      align_valid <= grid_chest_rvalid && read_valid_s3 && !seq_srst;
    end
  end

  wire align_load = grid_chest_rvalid && read_valid_s3;
  wire chest_align_clk;
  wire chest_aligned_clk;
  wire chest_ls_clk;

  snp_clk_gate u_gate_align (
      .clk    (clk),
      .en     (align_load),
      .test_en(test_en),
      .gclk   (chest_align_clk)
  );

  snp_clk_gate u_gate_aligned (
      .clk    (clk),
      .en     (align_valid),
      .test_en(test_en),
      .gclk   (chest_aligned_clk)
  );

  snp_clk_gate u_gate_ls (
      .clk    (clk),
      .en     (aligned_valid),
      .test_en(test_en),
      .gclk   (chest_ls_clk)
  );

  always @(posedge chest_align_clk) begin
    align_entry <= read_entry_s3;
    align_data <= grid_chest_rdata;
    align_difference0 <= difference0;
    align_difference1 <= difference1;
  end

  // Align the four components
  wire signed [15:0] aligned0_re = align(align_data[SNP_PAIR_A0_I_LSB+:16], align_difference0);
  wire signed [15:0] aligned0_im = align(align_data[SNP_PAIR_A0_Q_LSB+:16], align_difference0);
  wire signed [15:0] aligned1_re = align(align_data[SNP_PAIR_A1_I_LSB+:16], align_difference1);
  wire signed [15:0] aligned1_im = align(align_data[SNP_PAIR_A1_Q_LSB+:16], align_difference1);

  reg [ENTRY_W-1:0] aligned_entry;
  reg signed [15:0] aligned0_re_q;
  reg signed [15:0] aligned0_im_q;
  reg signed [15:0] aligned1_re_q;
  reg signed [15:0] aligned1_im_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aligned_valid <= 1'b0;
    end else begin
      aligned_valid <= align_valid && !seq_srst;
    end
  end

  always @(posedge chest_aligned_clk) begin
    aligned_entry <= align_entry;
    aligned0_re_q <= aligned0_re;
    aligned0_im_q <= aligned0_im;
    aligned1_re_q <= aligned1_re;
    aligned1_im_q <= aligned1_im;
  end

  // Multiply by the conjugate reference
  function signed [16:0] signed_term;
    input signed [15:0] value;
    input negative;
    begin
      signed_term = negative ? -{value[15], value} : {value[15], value};
    end
  endfunction

  wire ref_re_negative = aligned_entry[9];
  wire ref_im_negative = aligned_entry[10];
  wire signed [LS_W-1:0] ls0_re = signed_term(
      aligned0_re_q, ref_re_negative
  ) + signed_term(
      aligned0_im_q, ref_im_negative
  );
  wire signed [LS_W-1:0] ls0_im = signed_term(
      aligned0_im_q, ref_re_negative
  ) - signed_term(
      aligned0_re_q, ref_im_negative
  );
  wire signed [LS_W-1:0] ls1_re = signed_term(
      aligned1_re_q, ref_re_negative
  ) + signed_term(
      aligned1_im_q, ref_im_negative
  );
  wire signed [LS_W-1:0] ls1_im = signed_term(
      aligned1_im_q, ref_re_negative
  ) - signed_term(
      aligned1_re_q, ref_im_negative
  );

  reg [1:0] ls_flags_s1;
  reg [8:0] ls_sc_s1;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_valid_s1 <= 1'b0;
    end else begin
      ls_valid_s1 <= aligned_valid && !seq_srst;
    end
  end

  always @(posedge chest_ls_clk) begin
    ls_flags_s1  <= aligned_entry[ENTRY_W-1-:2];
    ls_sc_s1     <= aligned_entry[8:0];
    ls_values_s1 <= {ls1_im, ls1_re, ls0_im, ls0_re};
  end

  // Rotate, despread, scale and write
  wire word_last;
  snp_chest_rotate u_rotate (
      .clk               (clk),
      .rst_n             (rst_n),
      .test_en           (test_en),
      .seq_srst          (seq_srst),
      .chest_cmd_valid   (chest_cmd_valid),
      .meas_adv          (meas_adv),
      .meas_page_base    (meas_page_base),
      .meas_pdcch        (meas_pdcch),
      .meas_layers       (meas_layers),
      .meas_double       (meas_double),
      .meas_second       (meas_second),
      .meas_port_odd     (meas_port_odd),
      .meas_time_negative(meas_time_negative),
      .meas_scale        (meas_scale),
      .ls_valid_s1       (ls_valid_s1),
      .ls_flags_s1       (ls_flags_s1),
      .ls_sc_s1          (ls_sc_s1),
      .ls_values_s1      (ls_values_s1),
      .chest_ls_rd_en    (chest_ls_rd_en),
      .chest_ls_rd_addr  (chest_ls_rd_addr),
      .chest_ls_rd_data  (chest_ls_rd_data),
      .chest_ls_wr_en    (chest_ls_wr_en),
      .chest_ls_wr_addr  (chest_ls_wr_addr),
      .chest_ls_wr_data  (chest_ls_wr_data),
      .chest_ls_wr_last  (word_last)
  );

  // Sum the residuals and scale them to the noise variance
  snp_chest_noise u_noise (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .test_en               (test_en),
      .seq_srst              (seq_srst),
      .chest_cmd_valid       (chest_cmd_valid),
      .meas_final            (meas_final),
      .meas_layers           (meas_layers),
      .meas_sss_gap          (meas_sss_gap),
      .meas_two_positions    (meas_two_positions),
      .noise_gain            (noise_gain),
      .chest_ls_wr_en        (chest_ls_wr_en),
      .chest_ls_wr_data      (chest_ls_wr_data),
      .word_last             (word_last),
      .chest_meas_done       (chest_meas_done),
      .chest_meas_noise      (chest_meas_noise),
      .chest_meas_noise_valid(chest_meas_noise_valid)
  );

endmodule

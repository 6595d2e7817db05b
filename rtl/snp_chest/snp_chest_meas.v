// Channel estimator measurement stage

module snp_chest_meas (
    input  wire         clk,
    input  wire         rst_n,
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
    output reg          chest_meas_done,
    output reg  [ 23:0] chest_meas_noise,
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
    output reg          chest_ls_wr_en,
    output reg  [  9:0] chest_ls_wr_addr,
    output reg  [127:0] chest_ls_wr_data,
    output wire         chest_ls_rd_en,
    output wire [  9:0] chest_ls_rd_addr,
    input  wire [127:0] chest_ls_rd_data
);

  `include "snp_defs.vh"

  localparam integer ENTRY_W = 13;
  localparam integer LS_W = 18;
  localparam integer RESIDUAL_W = 17;
  localparam integer ROT_W = 18;
  localparam integer SUM_W = 19;
  localparam integer ACC_W = 44;
  localparam signed [15:0] SCALE_G1 = 16'sd23170;
  localparam signed [15:0] SCALE_G2 = 16'sd16384;
  localparam signed [15:0] SCALE_G3 = 16'sd13377;
  localparam [3:0] NOISE_WAIT = 4'd8;

  // Command fields
  reg [191:0] meas_desc;
  reg [3:0] meas_sym;
  reg meas_second;
  reg meas_final;
  reg meas_bank;
  reg [5:0] meas_adv;
  reg [5:0] meas_exp;
  reg meas_first;
  reg [9:0] meas_page_base;
  reg meas_accepting;

  wire meas_pdcch = meas_desc[SNP_D0_TYPE_LSB+:SNP_D0_TYPE_W] == SNP_JOB_PDCCH;
  wire meas_layers = meas_desc[SNP_D0_LAYERS_BIT] && !meas_pdcch;
  wire [3:0] meas_port = meas_desc[96+SNP_D3_PORT_LSB+:SNP_D3_PORT_W];
  wire meas_type2 = meas_desc[96+SNP_D3_DMRS_TYPE_BIT];
  wire meas_double = meas_desc[96+SNP_D3_DOUBLE_BIT] && !meas_pdcch;
  wire [1:0] meas_groups = meas_desc[96+SNP_D3_CDM_NODATA_LSB+:SNP_D3_CDM_NODATA_W];
  wire meas_time_negative = meas_type2 ? meas_port >= 4'd6 : meas_port >= 4'd4;
  wire signed [15:0] meas_scale = meas_pdcch ? SCALE_G1 :
      meas_groups == 2'd3 ? SCALE_G3 : meas_groups == 2'd2 ? SCALE_G2 : SCALE_G1;

  assign chest_rs_desc   = meas_desc;
  assign chest_rs_sym    = meas_sym;
  assign chest_rs_second = meas_second;

  // Accept the command
  wire [9:0] cmd_page_base = {1'b0, chest_cmd_page, 6'd0} + {4'd0, chest_cmd_page, 3'd0} +
      {6'd0, chest_cmd_page, 1'b0} + {7'd0, chest_cmd_page};
  reg noise_start;
  reg [3:0] noise_step;
  reg noise_running;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_desc <= 192'd0;
      meas_sym <= 4'd0;
      meas_second <= 1'b0;
      meas_final <= 1'b0;
      meas_bank <= 1'b0;
      meas_adv <= 6'd0;
      meas_page_base <= 10'd0;
      chest_meas_busy <= 1'b0;
      chest_rs_start <= 1'b0;
      meas_accepting <= 1'b0;
    end else if (seq_srst) begin
      chest_meas_busy <= 1'b0;
      chest_rs_start  <= 1'b0;
      meas_accepting  <= 1'b0;
    end else begin
      chest_rs_start <= chest_cmd_valid;
      if (chest_cmd_valid) begin
        meas_desc <= chest_cmd_desc;
        meas_sym <= chest_cmd_sym;
        meas_second <= chest_cmd_second;
        meas_final <= chest_cmd_final;
        meas_bank <= chest_cmd_bank;
        meas_adv <= chest_cmd_adv;
        meas_page_base <= cmd_page_base;
        chest_meas_busy <= 1'b1;
        meas_accepting <= 1'b1;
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

  // Align and multiply by the conjugate reference
  wire signed [15:0] aligned0_re = align(grid_chest_rdata[SNP_PAIR_A0_I_LSB+:16], difference0);
  wire signed [15:0] aligned0_im = align(grid_chest_rdata[SNP_PAIR_A0_Q_LSB+:16], difference0);
  wire signed [15:0] aligned1_re = align(grid_chest_rdata[SNP_PAIR_A1_I_LSB+:16], difference1);
  wire signed [15:0] aligned1_im = align(grid_chest_rdata[SNP_PAIR_A1_Q_LSB+:16], difference1);
  wire ref_re_negative = read_entry_s3[9];
  wire ref_im_negative = read_entry_s3[10];

  function signed [16:0] signed_term;
    input signed [15:0] value;
    input negative;
    begin
      signed_term = negative ? -{value[15], value} : {value[15], value};
    end
  endfunction

  reg                   ls_valid_s1;
  reg        [     1:0] ls_flags_s1;
  reg signed [LS_W-1:0] ls0_re_s1;
  reg signed [LS_W-1:0] ls0_im_s1;
  reg signed [LS_W-1:0] ls1_re_s1;
  reg signed [LS_W-1:0] ls1_im_s1;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_valid_s1 <= 1'b0;
    end else begin
      ls_valid_s1 <= grid_chest_rvalid && read_valid_s3 && !seq_srst;
    end
  end

  always @(posedge clk) begin
    ls_flags_s1 <= read_entry_s3[ENTRY_W-1-:2];
    ls0_re_s1 <= signed_term(
        aligned0_re, ref_re_negative
    ) + signed_term(
        aligned0_im, ref_im_negative
    );
    ls0_im_s1 <= signed_term(
        aligned0_im, ref_re_negative
    ) - signed_term(
        aligned0_re, ref_im_negative
    );
    ls1_re_s1 <= signed_term(
        aligned1_re, ref_re_negative
    ) + signed_term(
        aligned1_im, ref_im_negative
    );
    ls1_im_s1 <= signed_term(
        aligned1_im, ref_re_negative
    ) - signed_term(
        aligned1_re, ref_im_negative
    );
  end

  // Form the rotation phase k A
  wire signed [16:0] phase_product;
  snp_mul #(
      .A_WIDTH(10),
      .B_WIDTH(7)
  ) u_phase_mul (
      .clk(clk),
      .a  ({1'b0, read_entry_s3[8:0]}),
      .b  ({1'b0, meas_adv}),
      .p  (phase_product)
  );

  reg              ls_valid_s2;
  reg [       1:0] ls_flags_s2;
  reg [4*LS_W-1:0] ls_values_s2;
  reg              ls_valid_s3;
  reg [       1:0] ls_flags_s3;
  reg [4*LS_W-1:0] ls_values_s3;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_valid_s2 <= 1'b0;
      ls_valid_s3 <= 1'b0;
    end else begin
      ls_valid_s2 <= ls_valid_s1 && !seq_srst;
      ls_valid_s3 <= ls_valid_s2 && !seq_srst;
    end
  end

  always @(posedge clk) begin
    ls_flags_s2  <= ls_flags_s1;
    ls_values_s2 <= {ls1_im_s1, ls1_re_s1, ls0_im_s1, ls0_re_s1};
    ls_flags_s3  <= ls_flags_s2;
    ls_values_s3 <= ls_values_s2;
  end

  // Look up the rotation
  wire signed [15:0] rotate_cos_s3;
  wire signed [15:0] rotate_sin_s3;
  snp_chest_phase u_phase (
      .clk   (clk),
      .phase (phase_product[8:0]),
      .cos_s1(rotate_cos_s3),
      .sin_s1(rotate_sin_s3)
  );

  // Rotate both antennas by exp(+j 2 pi p / 512)
  wire signed [LS_W+15:0] rotate_products[0:7];
  genvar antenna;
  generate
    for (antenna = 0; antenna < 2; antenna = antenna + 1) begin : g_rotate
      wire signed [LS_W-1:0] value_re = ls_values_s3[antenna*2*LS_W+:LS_W];
      wire signed [LS_W-1:0] value_im = ls_values_s3[antenna*2*LS_W+LS_W+:LS_W];

      snp_mul #(
          .A_WIDTH(LS_W),
          .B_WIDTH(16)
      ) u_re_cos (
          .clk(clk),
          .a  (value_re),
          .b  (rotate_cos_s3),
          .p  (rotate_products[antenna*4])
      );

      snp_mul #(
          .A_WIDTH(LS_W),
          .B_WIDTH(16)
      ) u_im_sin (
          .clk(clk),
          .a  (value_im),
          .b  (rotate_sin_s3),
          .p  (rotate_products[antenna*4+1])
      );

      snp_mul #(
          .A_WIDTH(LS_W),
          .B_WIDTH(16)
      ) u_re_sin (
          .clk(clk),
          .a  (value_re),
          .b  (rotate_sin_s3),
          .p  (rotate_products[antenna*4+2])
      );

      snp_mul #(
          .A_WIDTH(LS_W),
          .B_WIDTH(16)
      ) u_im_cos (
          .clk(clk),
          .a  (value_im),
          .b  (rotate_cos_s3),
          .p  (rotate_products[antenna*4+3])
      );
    end
  endgenerate

  reg       rotate_valid_s4;
  reg       rotate_valid_s5;
  reg [1:0] rotate_flags_s4;
  reg [1:0] rotate_flags_s5;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_valid_s4 <= 1'b0;
      rotate_valid_s5 <= 1'b0;
    end else begin
      rotate_valid_s4 <= ls_valid_s3 && !seq_srst;
      rotate_valid_s5 <= rotate_valid_s4 && !seq_srst;
    end
  end

  always @(posedge clk) begin
    rotate_flags_s4 <= ls_flags_s3;
    rotate_flags_s5 <= rotate_flags_s4;
  end

  // Round the rotated values
  function signed [ROT_W-1:0] round14;
    input signed [LS_W+16:0] sum;
    reg signed [LS_W+16:0] rounded;
    begin
      rounded = (sum + 34'sd8192) >>> 14;
      round14 = rounded[ROT_W-1:0];
    end
  endfunction

  reg                    rot_valid_s6;
  reg        [      1:0] rot_flags_s6;
  reg signed [ROT_W-1:0] rot0_re_s6;
  reg signed [ROT_W-1:0] rot0_im_s6;
  reg signed [ROT_W-1:0] rot1_re_s6;
  reg signed [ROT_W-1:0] rot1_im_s6;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_valid_s6 <= 1'b0;
    end else begin
      rot_valid_s6 <= rotate_valid_s5 && !seq_srst;
    end
  end

  always @(posedge clk) begin
    rot_flags_s6 <= rotate_flags_s5;
    rot0_re_s6 <= round14(
        {rotate_products[0][LS_W+15], rotate_products[0]} -
                          {rotate_products[1][LS_W+15], rotate_products[1]}
    );
    rot0_im_s6 <= round14(
        {rotate_products[2][LS_W+15], rotate_products[2]} +
                          {rotate_products[3][LS_W+15], rotate_products[3]}
    );
    rot1_re_s6 <= round14(
        {rotate_products[4][LS_W+15], rotate_products[4]} -
                          {rotate_products[5][LS_W+15], rotate_products[5]}
    );
    rot1_im_s6 <= round14(
        {rotate_products[6][LS_W+15], rotate_products[6]} +
                          {rotate_products[7][LS_W+15], rotate_products[7]}
    );
  end

  // Despread the k' pair
  wire rot_kprime = rot_flags_s6[0];
  wire rot_last = rot_flags_s6[1];
  reg signed [ROT_W-1:0] first0_re;
  reg signed [ROT_W-1:0] first0_im;
  reg signed [ROT_W-1:0] first1_re;
  reg signed [ROT_W-1:0] first1_im;
  always @(posedge clk) begin
    if (rot_valid_s6 && !rot_kprime) begin
      first0_re <= rot0_re_s6;
      first0_im <= rot0_im_s6;
      first1_re <= rot1_re_s6;
      first1_im <= rot1_im_s6;
    end
  end

  wire word_make = rot_valid_s6 && (meas_pdcch || rot_kprime);
  wire port_odd = meas_port[0];

  function signed [SUM_W-1:0] pair_sum;
    input signed [ROT_W-1:0] first;
    input signed [ROT_W-1:0] second;
    input subtract;
    begin
      pair_sum = subtract ? {first[ROT_W-1], first} - {second[ROT_W-1], second} :
          {first[ROT_W-1], first} + {second[ROT_W-1], second};
    end
  endfunction

  wire signed [SUM_W-1:0] rot_single[0:3];
  assign rot_single[0] = {rot0_re_s6[ROT_W-1], rot0_re_s6};
  assign rot_single[1] = {rot0_im_s6[ROT_W-1], rot0_im_s6};
  assign rot_single[2] = {rot1_re_s6[ROT_W-1], rot1_re_s6};
  assign rot_single[3] = {rot1_im_s6[ROT_W-1], rot1_im_s6};

  // Layer sums in the estimate word order
  wire signed [SUM_W-1:0] layer_sum[0:7];
  assign layer_sum[0] = meas_pdcch ? rot_single[0] : pair_sum(first0_re, rot0_re_s6, port_odd);
  assign layer_sum[1] = meas_pdcch ? rot_single[1] : pair_sum(first0_im, rot0_im_s6, port_odd);
  assign layer_sum[2] = meas_pdcch ? rot_single[2] : pair_sum(first1_re, rot1_re_s6, port_odd);
  assign layer_sum[3] = meas_pdcch ? rot_single[3] : pair_sum(first1_im, rot1_im_s6, port_odd);
  assign layer_sum[4] = meas_layers ? pair_sum(first0_re, rot0_re_s6, 1'b1) : {SUM_W{1'b0}};
  assign layer_sum[5] = meas_layers ? pair_sum(first0_im, rot0_im_s6, 1'b1) : {SUM_W{1'b0}};
  assign layer_sum[6] = meas_layers ? pair_sum(first1_re, rot1_re_s6, 1'b1) : {SUM_W{1'b0}};
  assign layer_sum[7] = meas_layers ? pair_sum(first1_im, rot1_im_s6, 1'b1) : {SUM_W{1'b0}};

  // Number the LS positions
  reg  [6:0] word_index;
  wire [9:0] word_address = meas_page_base + {3'd0, word_index};
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_index <= 7'd0;
    end else if (chest_cmd_valid || seq_srst) begin
      word_index <= 7'd0;
    end else if (word_make) begin
      word_index <= word_index + 7'd1;
    end
  end

  // Fetch the first symbol of a double-symbol pair
  assign chest_ls_rd_en   = word_make && meas_second;
  assign chest_ls_rd_addr = word_address;

  // Scale by the power boost
  wire signed [SUM_W+15:0] scale_products[0:7];
  genvar lane;
  generate
    for (lane = 0; lane < 8; lane = lane + 1) begin : g_scale
      snp_mul #(
          .A_WIDTH(SUM_W),
          .B_WIDTH(16)
      ) u_scale (
          .clk(clk),
          .a  (layer_sum[lane]),
          .b  (meas_scale),
          .p  (scale_products[lane])
      );
    end
  endgenerate

  reg         scale_valid_s7;
  reg         scale_valid_s8;
  reg         scale_last_s7;
  reg         scale_last_s8;
  reg [  9:0] scale_address_s7;
  reg [  9:0] scale_address_s8;
  reg [127:0] stored_s8;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid_s7 <= 1'b0;
      scale_valid_s8 <= 1'b0;
    end else begin
      scale_valid_s7 <= word_make && !seq_srst;
      scale_valid_s8 <= scale_valid_s7 && !seq_srst;
    end
  end

  always @(posedge clk) begin
    scale_last_s7 <= rot_last;
    scale_last_s8 <= scale_last_s7;
    scale_address_s7 <= word_address;
    scale_address_s8 <= scale_address_s7;
    stored_s8 <= chest_ls_rd_data;
  end

  // Round, add the first symbol and saturate
  function signed [15:0] saturate16;
    input signed [SUM_W+16:0] value;
    begin
      if (value > 36'sd32767) saturate16 = 16'sd32767;
      else if (value < -36'sd32768) saturate16 = -16'sd32768;
      else saturate16 = value[15:0];
    end
  endfunction

  reg [127:0] word_value;
  reg signed [SUM_W+16:0] product_wide;
  reg signed [SUM_W+16:0] scaled;
  reg signed [SUM_W+16:0] stored_value;
  integer component;
  always @(*) begin
    for (component = 0; component < 8; component = component + 1) begin
      product_wide = {scale_products[component][SUM_W+15], scale_products[component]};
      stored_value = {{(SUM_W + 1) {stored_s8[component*16+15]}}, stored_s8[component*16+:16]};
      if (meas_pdcch) begin
        scaled = (product_wide + 36'sd16384) >>> 15;
      end else if (!meas_double) begin
        scaled = (product_wide + 36'sd32768) >>> 16;
      end else begin
        scaled = (product_wide + 36'sd65536) >>> 17;
        if (meas_second) begin
          scaled = meas_time_negative ? stored_value - scaled : stored_value + scaled;
        end
      end
      word_value[component*16+:16] = saturate16(scaled);
    end
  end

  // Write the LS word
  reg word_last_s9;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chest_ls_wr_en <= 1'b0;
      chest_ls_wr_addr <= 10'd0;
      chest_ls_wr_data <= 128'd0;
      word_last_s9 <= 1'b0;
    end else begin
      chest_ls_wr_en <= scale_valid_s8 && !seq_srst;
      chest_ls_wr_addr <= scale_address_s8;
      chest_ls_wr_data <= word_value;
      word_last_s9 <= scale_valid_s8 && scale_last_s8 && !seq_srst;
    end
  end

  // Keep the two previous final words for the residual
  reg  [127:0] previous1;
  reg  [127:0] previous2;
  reg  [  6:0] final_count;
  wire         final_word = chest_ls_wr_en && meas_final;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous1   <= 128'd0;
      previous2   <= 128'd0;
      final_count <= 7'd0;
    end else if (chest_cmd_valid || seq_srst) begin
      final_count <= 7'd0;
    end else if (final_word) begin
      previous1   <= chest_ls_wr_data;
      previous2   <= previous1;
      final_count <= final_count + 7'd1;
    end
  end

  // Form the residuals
  reg residual_valid_s10;
  reg signed [RESIDUAL_W-1:0] residual_s10[0:7];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residual_valid_s10 <= 1'b0;
    end else begin
      residual_valid_s10 <= final_word && final_count >= 7'd2 && !seq_srst;
    end
  end

  generate
    for (lane = 0; lane < 8; lane = lane + 1) begin : g_residual
      wire signed [RESIDUAL_W:0] neighbour_sum =
          {{2{previous2[lane*16+15]}}, previous2[lane*16+:16]} +
          {{2{chest_ls_wr_data[lane*16+15]}}, chest_ls_wr_data[lane*16+:16]} + 18'sd1;

      always @(posedge clk) begin
        residual_s10[lane] <= {previous1[lane*16+15], previous1[lane*16+:16]} -
            neighbour_sum[RESIDUAL_W:1];
      end
    end
  endgenerate

  // Square the residuals
  wire signed [2*RESIDUAL_W-1:0] square[0:7];
  generate
    for (lane = 0; lane < 8; lane = lane + 1) begin : g_square
      snp_mul #(
          .A_WIDTH(RESIDUAL_W),
          .B_WIDTH(RESIDUAL_W)
      ) u_square (
          .clk(clk),
          .a  (residual_s10[lane]),
          .b  (residual_s10[lane]),
          .p  (square[lane])
      );
    end
  endgenerate

  reg residual_valid_s11;
  reg residual_valid_s12;
  reg residual_valid_s13;
  reg residual_valid_s14;
  reg [2*RESIDUAL_W:0] square_pair_s13[0:3];
  reg [2*RESIDUAL_W+1:0] square_quad_s14[0:1];
  reg [ACC_W-1:0] residual_total;
  integer pair;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residual_valid_s11 <= 1'b0;
      residual_valid_s12 <= 1'b0;
      residual_valid_s13 <= 1'b0;
      residual_valid_s14 <= 1'b0;
    end else begin
      residual_valid_s11 <= residual_valid_s10 && !seq_srst;
      residual_valid_s12 <= residual_valid_s11 && !seq_srst;
      residual_valid_s13 <= residual_valid_s12 && !seq_srst;
      residual_valid_s14 <= residual_valid_s13 && !seq_srst;
    end
  end

  // Add the squares in a tree
  always @(posedge clk) begin
    for (pair = 0; pair < 4; pair = pair + 1) begin
      square_pair_s13[pair] <= {1'b0, square[2*pair]} + {1'b0, square[2*pair+1]};
    end
    for (pair = 0; pair < 2; pair = pair + 1) begin
      square_quad_s14[pair] <= {1'b0, square_pair_s13[2*pair]} + {1'b0, square_pair_s13[2*pair+1]};
    end
  end

  // Accumulate over the symbol
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residual_total <= {ACC_W{1'b0}};
    end else if (chest_cmd_valid || seq_srst) begin
      residual_total <= {ACC_W{1'b0}};
    end else if (residual_valid_s14) begin
      residual_total <= residual_total +
          {{(ACC_W - 2 * RESIDUAL_W - 2) {1'b0}}, square_quad_s14[0]} +
          {{(ACC_W - 2 * RESIDUAL_W - 2) {1'b0}}, square_quad_s14[1]};
    end
  end

  // Scale the residual power to the noise variance
  wire [ 6:0] interior_count = final_count >= 7'd2 ? final_count - 7'd2 : 7'd0;
  wire [24:0] reciprocal;
  snp_chest_recip u_recip (
      .index(interior_count),
      .value(reciprocal)
  );

  wire signed [ACC_W+26:0] mean_product;
  snp_mul #(
      .A_WIDTH(ACC_W + 1),
      .B_WIDTH(26)
  ) u_mean_mul (
      .clk(clk),
      .a  ({1'b0, residual_total}),
      .b  ({1'b0, reciprocal}),
      .p  (mean_product)
  );

  // Noise gain 2 n g / (3 T) with 14 fractional bits
  reg [16:0] noise_gain;
  always @(*) begin
    case ({
      meas_pdcch, meas_double, meas_layers, meas_groups
    })
      5'b1_0_0_01, 5'b1_0_0_10, 5'b1_0_0_11, 5'b1_0_0_00: noise_gain = 17'd5461;
      5'b0_0_0_01: noise_gain = 17'd10923;
      5'b0_0_0_10: noise_gain = 17'd21845;
      5'b0_0_0_11: noise_gain = 17'd32768;
      5'b0_0_1_01: noise_gain = 17'd5461;
      5'b0_0_1_10: noise_gain = 17'd10923;
      5'b0_0_1_11: noise_gain = 17'd16384;
      5'b0_1_0_01: noise_gain = 17'd21845;
      5'b0_1_0_10: noise_gain = 17'd43691;
      5'b0_1_0_11: noise_gain = 17'd65536;
      5'b0_1_1_01: noise_gain = 17'd10923;
      5'b0_1_1_10: noise_gain = 17'd21845;
      5'b0_1_1_11: noise_gain = 17'd32768;
      default: noise_gain = 17'd0;
    endcase
  end

  reg [36:0] mean_power;
  wire signed [55:0] noise_product;
  snp_mul #(
      .A_WIDTH(38),
      .B_WIDTH(18)
  ) u_noise_mul (
      .clk(clk),
      .a  ({1'b0, mean_power}),
      .b  ({1'b0, noise_gain}),
      .p  (noise_product)
  );

  // Step through the noise scaling after the last word
  wire [ACC_W+26:0] mean_rounded = mean_product + 71'd8388608;
  wire [55:0] noise_rounded = noise_product + 56'd8192;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_running <= 1'b0;
      noise_start <= 1'b0;
      noise_step <= 4'd0;
      mean_power <= 37'd0;
      chest_meas_done <= 1'b0;
      chest_meas_noise <= 24'd0;
    end else if (seq_srst) begin
      noise_running <= 1'b0;
      noise_start <= 1'b0;
      chest_meas_done <= 1'b0;
    end else begin
      noise_start <= word_last_s9;
      chest_meas_done <= 1'b0;
      if (noise_start) begin
        noise_running <= 1'b1;
        noise_step <= 4'd0;
      end else if (noise_running) begin
        noise_step <= noise_step + 4'd1;
        if (noise_step == NOISE_WAIT) begin
          mean_power <= mean_rounded[60:24];
        end
        if (noise_step == NOISE_WAIT + 4'd3) begin
          noise_running   <= 1'b0;
          chest_meas_done <= 1'b1;
          if (!meas_final) chest_meas_noise <= 24'd0;
          else if (noise_rounded[55:14] > 42'hFFFFFF) chest_meas_noise <= 24'hFFFFFF;
          else chest_meas_noise <= noise_rounded[37:14];
        end
      end
    end
  end

endmodule

// PBCH DMRS hypothesis metrics

module snp_sss_dmrs (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        seq_srst,
    input  wire        sss_item_start,
    input  wire        sss_ret_valid,
    input  wire [ 1:0] sss_rd_kind,
    input  wire        sss_rd_last,
    input  wire [ 1:0] sss_rd_bits,
    input  wire        sss_rd_block_first,
    input  wire        sss_rd_block_last,
    input  wire        sss_rd_hyp_last,
    input  wire [ 2:0] sss_rd_hyp,
    input  wire [ 1:0] sss_rd_leader,
    input  wire        sss_rd_outside,
    input  wire [63:0] sss_aligned,
    output reg         sss_dmrs_done,
    output reg  [ 2:0] sss_dmrs_best,
    output reg  [26:0] sss_dmrs_metric,
    output reg         sss_pair_done,
    output reg  [41:0] sss_pair_re,
    output reg  [41:0] sss_pair_im,
    output reg         sss_hyp_valid,
    output reg  [ 2:0] sss_hyp_ibar,
    output reg  [ 1:0] sss_hyp_leader,
    output reg  [26:0] sss_hyp_d,
    output wire [41:0] sss_hyp_q_re,
    output wire [41:0] sss_hyp_q_im
);

  localparam [1:0] KIND_DMRS = 2'd2;
  localparam integer T_W = 17;
  localparam integer B_W = 21;
  localparam integer D_W = 27;
  localparam integer P_W = 2 * T_W;
  localparam integer PAIR_W = 42;
  localparam integer EDGE = 24;

  wire sss_rd_dmrs = sss_ret_valid && sss_rd_kind == KIND_DMRS;
  wire [15:0] sss_new_re0 = sss_aligned[15:0];
  wire [15:0] sss_new_im0 = sss_aligned[31:16];
  wire [15:0] sss_new_re1 = sss_aligned[47:32];
  wire [15:0] sss_new_im1 = sss_aligned[63:48];

  // Aligned REs
  reg sss_dmrs_s1;
  reg [1:0] sss_bits_s1;
  reg [3:0] sss_flags_s1;
  reg [2:0] sss_hyp_s1;
  reg [1:0] sss_leader_s1;
  reg [15:0] sss_y_s1[0:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_dmrs_s1 <= 1'b0;
      sss_bits_s1 <= 2'd0;
      sss_flags_s1 <= 4'd0;
      sss_hyp_s1 <= 3'd0;
      sss_leader_s1 <= 2'd0;
      sss_y_s1[0] <= 16'd0;
      sss_y_s1[1] <= 16'd0;
      sss_y_s1[2] <= 16'd0;
      sss_y_s1[3] <= 16'd0;
    end else begin
      sss_dmrs_s1 <= sss_rd_dmrs && !seq_srst;
      if (sss_rd_dmrs) begin
        sss_bits_s1 <= sss_rd_bits;
        sss_flags_s1 <= {sss_rd_block_first, sss_rd_block_last, sss_rd_hyp_last, sss_rd_last};
        sss_hyp_s1 <= sss_rd_hyp;
        sss_leader_s1 <= sss_rd_leader;
        // A search read past the edge of its packed slot counts as zero
        sss_y_s1[0] <= sss_rd_outside ? 16'd0 : sss_new_re0;
        sss_y_s1[1] <= sss_rd_outside ? 16'd0 : sss_new_im0;
        sss_y_s1[2] <= sss_rd_outside ? 16'd0 : sss_new_re1;
        sss_y_s1[3] <= sss_rd_outside ? 16'd0 : sss_new_im1;
      end
    end
  end

  // Despread without the 1/sqrt(2)
  function [T_W-1:0] signed_term;
    input [15:0] value;
    input negate;
    begin
      signed_term = negate ? {T_W{1'b0}} - {value[15], value} : {value[15], value};
    end
  endfunction

  reg sss_dmrs_s2;
  reg [3:0] sss_flags_s2;
  reg [2:0] sss_hyp_s2;
  reg [1:0] sss_leader_s2;
  reg [T_W-1:0] sss_t_s2[0:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_dmrs_s2 <= 1'b0;
      sss_flags_s2 <= 4'd0;
      sss_hyp_s2 <= 3'd0;
      sss_leader_s2 <= 2'd0;
      sss_t_s2[0] <= {T_W{1'b0}};
      sss_t_s2[1] <= {T_W{1'b0}};
      sss_t_s2[2] <= {T_W{1'b0}};
      sss_t_s2[3] <= {T_W{1'b0}};
    end else begin
      sss_dmrs_s2 <= sss_dmrs_s1 && !seq_srst;
      if (sss_dmrs_s1) begin
        sss_flags_s2 <= sss_flags_s1;
        sss_hyp_s2 <= sss_hyp_s1;
        sss_leader_s2 <= sss_leader_s1;
        sss_t_s2[0] <= signed_term(
            sss_y_s1[0], sss_bits_s1[0]
        ) + signed_term(
            sss_y_s1[1], sss_bits_s1[1]
        );
        sss_t_s2[1] <= signed_term(
            sss_y_s1[1], sss_bits_s1[0]
        ) - signed_term(
            sss_y_s1[0], sss_bits_s1[1]
        );
        sss_t_s2[2] <= signed_term(
            sss_y_s1[2], sss_bits_s1[0]
        ) + signed_term(
            sss_y_s1[3], sss_bits_s1[1]
        );
        sss_t_s2[3] <= signed_term(
            sss_y_s1[3], sss_bits_s1[0]
        ) - signed_term(
            sss_y_s1[2], sss_bits_s1[1]
        );
      end
    end
  end

  // Block sums
  reg [B_W-1:0] sss_block[0:3];
  reg sss_block_done_s3;
  reg sss_hyp_done_s3;
  reg sss_all_done_s3;
  reg [2:0] sss_hyp_s3;
  reg [1:0] sss_leader_s3;
  integer lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (lane = 0; lane < 4; lane = lane + 1) begin
        sss_block[lane] <= {B_W{1'b0}};
      end
      sss_block_done_s3 <= 1'b0;
      sss_hyp_done_s3   <= 1'b0;
      sss_all_done_s3   <= 1'b0;
      sss_hyp_s3        <= 3'd0;
      sss_leader_s3     <= 2'd0;
    end else begin
      sss_block_done_s3 <= sss_dmrs_s2 && sss_flags_s2[2] && !seq_srst;
      sss_hyp_done_s3   <= sss_dmrs_s2 && sss_flags_s2[1] && !seq_srst;
      sss_all_done_s3   <= sss_dmrs_s2 && sss_flags_s2[0] && !seq_srst;
      if (sss_dmrs_s2) begin
        sss_hyp_s3 <= sss_hyp_s2;
        sss_leader_s3 <= sss_leader_s2;
        for (lane = 0; lane < 4; lane = lane + 1) begin
          sss_block[lane] <= (sss_flags_s2[3] ? {B_W{1'b0}} : sss_block[lane]) +
              {{(B_W - T_W) {sss_t_s2[lane][T_W-1]}}, sss_t_s2[lane]};
        end
      end
    end
  end

  // Block magnitudes into the hypothesis metric
  function [B_W-1:0] magnitude;
    input [B_W-1:0] value;
    begin
      magnitude = value[B_W-1] ? {B_W{1'b0}} - value : value;
    end
  endfunction

  wire [D_W-1:0] sss_block_mag = {6'd0, magnitude(
      sss_block[0]
  )} + {6'd0, magnitude(
      sss_block[1]
  )} + {6'd0, magnitude(
      sss_block[2]
  )} + {6'd0, magnitude(
      sss_block[3]
  )};
  reg [D_W-1:0] sss_dmrs_sum;
  reg sss_best_taken;
  reg sss_hyp_done_s4;
  reg sss_all_done_s4;
  reg [2:0] sss_hyp_s4;
  reg [1:0] sss_leader_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_dmrs_sum    <= {D_W{1'b0}};
      sss_leader_s4   <= 2'd0;
      sss_hyp_done_s4 <= 1'b0;
      sss_all_done_s4 <= 1'b0;
      sss_hyp_s4      <= 3'd0;
      sss_dmrs_best   <= 3'd0;
      sss_dmrs_metric <= {D_W{1'b0}};
      sss_dmrs_done   <= 1'b0;
      sss_best_taken  <= 1'b0;
    end else if (sss_item_start || seq_srst) begin
      sss_dmrs_sum    <= {D_W{1'b0}};
      sss_hyp_done_s4 <= 1'b0;
      sss_all_done_s4 <= 1'b0;
      sss_dmrs_done   <= 1'b0;
      sss_best_taken  <= 1'b0;
    end else begin
      sss_hyp_done_s4 <= sss_hyp_done_s3;
      sss_all_done_s4 <= sss_all_done_s3;
      sss_hyp_s4      <= sss_hyp_s3;
      sss_leader_s4   <= sss_leader_s3;
      sss_dmrs_done   <= sss_all_done_s4;
      sss_best_taken  <= sss_hyp_done_s4 && (sss_hyp_s4 == 3'd0 || sss_dmrs_sum > sss_dmrs_metric);
      if (sss_hyp_done_s4) begin
        sss_dmrs_sum <= {D_W{1'b0}};
        if (sss_hyp_s4 == 3'd0 || sss_dmrs_sum > sss_dmrs_metric) begin
          sss_dmrs_best   <= sss_hyp_s4;
          sss_dmrs_metric <= sss_dmrs_sum;
        end
      end else if (sss_block_done_s3) begin
        sss_dmrs_sum <= sss_dmrs_sum + sss_block_mag;
      end
    end
  end

  // Position of each RE in its hypothesis, 0 to 143 in read order
  reg [7:0] sss_m_count;
  reg [7:0] sss_m_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_m_count <= 8'd0;
    end else if (sss_item_start || seq_srst) begin
      sss_m_count <= 8'd0;
    end else if (sss_dmrs_s1) begin
      sss_m_count <= sss_flags_s1[1] ? 8'd0 : sss_m_count + 8'd1;
    end
  end

  always @(posedge clk) begin
    if (sss_dmrs_s1) begin
      sss_m_s2 <= sss_m_count;
    end
  end

  // Edge REs of PBCH symbols 1 and 2 wait for the same subcarrier one symbol later
  wire edge_keep = sss_m_s2 < 8'd12 || (sss_m_s2 >= 8'd48 && sss_m_s2 < 8'd84);
  wire edge_pair = (sss_m_s2 >= 8'd60 && sss_m_s2 < 8'd96) || sss_m_s2 >= 8'd132;
  wire [7:0] edge_index = sss_m_s2 < 8'd12 ? sss_m_s2 : sss_m_s2 < 8'd60 ? sss_m_s2 - 8'd36 :
      sss_m_s2 < 8'd84 ? sss_m_s2 - 8'd60 : sss_m_s2 < 8'd96 ? sss_m_s2 - 8'd84 : sss_m_s2 - 8'd120;

  wire [4*T_W-1:0] edge_words[0:EDGE-1];
  genvar word;
  generate
    for (word = 0; word < EDGE; word = word + 1) begin : g_edge
      wire sss_edge_load = sss_dmrs_s2 && edge_keep && edge_index == word;
      wire sss_edge_clk;
      reg [4*T_W-1:0] sss_edge_word;

      snp_clk_gate u_gate_edge (
          .clk    (clk),
          .en     (sss_edge_load),
          .test_en(test_en),
          .gclk   (sss_edge_clk)
      );

      always @(posedge sss_edge_clk) begin
        sss_edge_word <= {sss_t_s2[3], sss_t_s2[2], sss_t_s2[1], sss_t_s2[0]};
      end

      assign edge_words[word] = sss_edge_word;
    end
  endgenerate

  wire [4*T_W-1:0] edge_early = edge_words[edge_index[4:0]];

  // Later RE times the conjugate of the earlier one, both antennas
  wire [P_W-1:0] product[0:7];
  reg sss_pair_s3;
  wire sss_pair_mul_load = sss_dmrs_s2 && edge_pair || sss_pair_s3;
  wire sss_pair_mul_clk;

  snp_clk_gate u_gate_pair_mul (
      .clk    (clk),
      .en     (sss_pair_mul_load),
      .test_en(test_en),
      .gclk   (sss_pair_mul_clk)
  );
  genvar lane_pair;
  generate
    for (lane_pair = 0; lane_pair < 2; lane_pair = lane_pair + 1) begin : g_pair
      snp_mul #(
          .A_WIDTH(T_W),
          .B_WIDTH(T_W)
      ) u_re_re (
          .clk(sss_pair_mul_clk),
          .a  (sss_t_s2[2*lane_pair]),
          .b  (edge_early[2*lane_pair*T_W+:T_W]),
          .p  (product[4*lane_pair])
      );

      snp_mul #(
          .A_WIDTH(T_W),
          .B_WIDTH(T_W)
      ) u_im_im (
          .clk(sss_pair_mul_clk),
          .a  (sss_t_s2[2*lane_pair+1]),
          .b  (edge_early[(2*lane_pair+1)*T_W+:T_W]),
          .p  (product[4*lane_pair+1])
      );

      snp_mul #(
          .A_WIDTH(T_W),
          .B_WIDTH(T_W)
      ) u_im_re (
          .clk(sss_pair_mul_clk),
          .a  (sss_t_s2[2*lane_pair+1]),
          .b  (edge_early[2*lane_pair*T_W+:T_W]),
          .p  (product[4*lane_pair+2])
      );

      snp_mul #(
          .A_WIDTH(T_W),
          .B_WIDTH(T_W)
      ) u_re_im (
          .clk(sss_pair_mul_clk),
          .a  (sss_t_s2[2*lane_pair]),
          .b  (edge_early[(2*lane_pair+1)*T_W+:T_W]),
          .p  (product[4*lane_pair+3])
      );
    end
  endgenerate

  // Sum the products of a hypothesis
  reg sss_pair_s4;
  reg sss_pair_first_s3;
  reg sss_pair_first_s4;
  reg sss_pair_last_s3;
  reg sss_pair_last_s4;
  reg sss_pair_end_s5;
  reg [PAIR_W-1:0] sss_pair_acc_re;
  reg [PAIR_W-1:0] sss_pair_acc_im;

  function [PAIR_W-1:0] widen;
    input [P_W-1:0] value;
    begin
      widen = {{(PAIR_W - P_W) {value[P_W-1]}}, value};
    end
  endfunction

  wire [PAIR_W-1:0] pair_re = widen(
      product[0]
  ) + widen(
      product[1]
  ) + widen(
      product[4]
  ) + widen(
      product[5]
  );
  wire [PAIR_W-1:0] pair_im = widen(
      product[2]
  ) - widen(
      product[3]
  ) + widen(
      product[6]
  ) - widen(
      product[7]
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_pair_s3       <= 1'b0;
      sss_pair_s4       <= 1'b0;
      sss_pair_first_s3 <= 1'b0;
      sss_pair_first_s4 <= 1'b0;
      sss_pair_last_s3  <= 1'b0;
      sss_pair_last_s4  <= 1'b0;
      sss_pair_end_s5   <= 1'b0;
      sss_pair_done     <= 1'b0;
    end else if (sss_item_start || seq_srst) begin
      sss_pair_s3     <= 1'b0;
      sss_pair_s4     <= 1'b0;
      sss_pair_end_s5 <= 1'b0;
      sss_pair_done   <= 1'b0;
    end else begin
      sss_pair_s3       <= sss_dmrs_s2 && edge_pair;
      sss_pair_s4       <= sss_pair_s3;
      sss_pair_first_s3 <= sss_m_s2 == 8'd60;
      sss_pair_first_s4 <= sss_pair_first_s3;
      sss_pair_last_s3  <= sss_flags_s2[1];
      sss_pair_last_s4  <= sss_pair_last_s3;
      sss_pair_end_s5   <= sss_pair_s4 && sss_pair_last_s4;
      sss_pair_done     <= sss_dmrs_done;
    end
  end

  always @(posedge clk) begin
    if (sss_pair_s4) begin
      sss_pair_acc_re <= (sss_pair_first_s4 ? {PAIR_W{1'b0}} : sss_pair_acc_re) + pair_re;
      sss_pair_acc_im <= (sss_pair_first_s4 ? {PAIR_W{1'b0}} : sss_pair_acc_im) + pair_im;
    end
    if (sss_pair_end_s5 && sss_best_taken) begin
      sss_pair_re <= sss_pair_acc_re;
      sss_pair_im <= sss_pair_acc_im;
    end
  end

  // Metric and pair sum of every hypothesis, the pair sum is complete one cycle after the metric
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_hyp_valid <= 1'b0;
    end else begin
      sss_hyp_valid <= sss_hyp_done_s4 && !sss_item_start && !seq_srst;
    end
  end

  always @(posedge clk) begin
    if (sss_hyp_done_s4) begin
      sss_hyp_ibar   <= sss_hyp_s4;
      sss_hyp_leader <= sss_leader_s4;
      sss_hyp_d      <= sss_dmrs_sum;
    end
  end

  assign sss_hyp_q_re = sss_pair_acc_re;
  assign sss_hyp_q_im = sss_pair_acc_im;

endmodule

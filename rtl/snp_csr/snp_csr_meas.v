// Measurement FIFO

module snp_csr_meas (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire         sss_meas_valid,
    input  wire [127:0] sss_meas_data,
    input  wire         trk_rec_valid,
    input  wire [127:0] trk_rec_data,
    input  wire         csr_meas_pop,
    input  wire         csr_meas_clear,
    output wire [127:0] csr_meas_head,
    output wire [  5:0] csr_meas_count,
    output reg  [  7:0] csr_meas_dropped,
    output wire         csr_meas_write,
    output wire         csr_meas_drop
);

  `include "snp_defs.vh"

  localparam integer ADDR_W = 5;
  localparam [31:0] DEPTH_WORD = SNP_MEAS_DEPTH;
  localparam [5:0] FULL = DEPTH_WORD[5:0];
  localparam [7:0] DROPPED_MAX = 8'hFF;

  reg [ADDR_W-1:0] csr_meas_rd_ptr;
  reg [ADDR_W-1:0] csr_meas_wr_ptr;
  reg [5:0] csr_meas_fill;
  reg csr_meas_head_ok;
  reg csr_trk_held;
  reg [127:0] csr_trk_hold;
  wire [SNP_MEAS_W-1:0] csr_meas_word[0:SNP_MEAS_DEPTH-1];

  // Pick the record to write, snp_sss first and a held tracking record next
  wire csr_meas_offer = sss_meas_valid || csr_trk_held || trk_rec_valid;
  wire [     127:0] csr_meas_wdata = sss_meas_valid ? sss_meas_data :
      csr_trk_held ? csr_trk_hold : trk_rec_data;
  wire csr_trk_wait = trk_rec_valid && (sss_meas_valid || csr_trk_held);

  // Pop only a record that the RAM has already returned
  wire csr_pop = csr_meas_pop && csr_meas_head_ok;
  wire csr_room = csr_meas_fill != FULL || csr_pop;
  assign csr_meas_write = csr_meas_offer && csr_room;
  assign csr_meas_drop  = csr_meas_offer && !csr_room;

  // Hold a tracking record that meets another write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_trk_held <= 1'b0;
    end else begin
      if (csr_trk_wait) begin
        csr_trk_held <= 1'b1;
      end else if (!sss_meas_valid) begin
        csr_trk_held <= 1'b0;
      end
    end
  end

  wire csr_hold_clk;

  snp_clk_gate u_gate_hold (
      .clk    (clk),
      .en     (csr_trk_wait),
      .test_en(test_en),
      .gclk   (csr_hold_clk)
  );

  always @(posedge csr_hold_clk) begin
    csr_trk_hold <= trk_rec_data;
  end

  // Pointers and fill level
  wire [ADDR_W-1:0] csr_rd_ptr_next = csr_meas_rd_ptr + {{(ADDR_W - 1) {1'b0}}, csr_pop};
  wire [5:0] csr_stored = csr_meas_fill - {5'd0, csr_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_meas_rd_ptr  <= {ADDR_W{1'b0}};
      csr_meas_wr_ptr  <= {ADDR_W{1'b0}};
      csr_meas_fill    <= 6'd0;
      csr_meas_head_ok <= 1'b0;
    end else begin
      csr_meas_rd_ptr <= csr_rd_ptr_next;
      if (csr_meas_write) begin
        csr_meas_wr_ptr <= csr_meas_wr_ptr + {{(ADDR_W - 1) {1'b0}}, 1'b1};
      end
      csr_meas_fill <= csr_stored + {5'd0, csr_meas_write};

      // The RAM returns the head one cycle after the read, so a record shows
      // one cycle after it is written
      csr_meas_head_ok <= csr_stored != 6'd0;
    end
  end

  // Count dropped records until STATUS.MEAS_OVERFLOW is cleared
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_meas_dropped <= 8'd0;
    end else if (csr_meas_clear) begin
      csr_meas_dropped <= {7'd0, csr_meas_drop};
    end else if (csr_meas_drop && csr_meas_dropped != DROPPED_MAX) begin
      csr_meas_dropped <= csr_meas_dropped + 8'd1;
    end
  end

  // Store each record behind the gate of its word
  genvar word;
  generate
    for (word = 0; word < SNP_MEAS_DEPTH; word = word + 1) begin : g_word
      localparam [ADDR_W-1:0] WORD = word;
      wire                  csr_word_clk;
      reg  [SNP_MEAS_W-1:0] csr_word_q;

      snp_clk_gate u_gate_word (
          .clk    (clk),
          .en     (csr_meas_write && csr_meas_wr_ptr == WORD),
          .test_en(test_en),
          .gclk   (csr_word_clk)
      );

      always @(posedge csr_word_clk) begin
        csr_word_q <= csr_meas_wdata;
      end

      assign csr_meas_word[word] = csr_word_q;
    end
  endgenerate

  // A record shows from the cycle after its write, as csr_meas_head_ok says
  assign csr_meas_head  = csr_meas_head_ok ? csr_meas_word[csr_meas_rd_ptr] : 128'd0;
  assign csr_meas_count = csr_meas_fill;

endmodule

// PSS track list and order list storage

module snp_pss_list (
    clk,
    test_en,
    pss_track_load,
    pss_track_write,
    pss_order_load,
    pss_order_write,
    pss_port_a_slot,
    pss_port_b_slot,
    pss_port_a,
    pss_port_b,
    pss_order_words
);

  `include "snp_pss_defs.vh"

  input wire clk;
  input wire test_en;
  input wire [SNP_PSS_TRACKS-1:0] pss_track_load;
  input wire [SNP_PSS_TRACK_W-1:0] pss_track_write;
  input wire [SNP_PSS_TRACKS-1:0] pss_order_load;
  input wire [SNP_PSS_ORDER_W-1:0] pss_order_write;
  input wire [SNP_PSS_TRACK_IW-1:0] pss_port_a_slot;
  input wire [SNP_PSS_TRACK_IW-1:0] pss_port_b_slot;
  output wire [SNP_PSS_TRACK_W-1:0] pss_port_a;
  output wire [SNP_PSS_TRACK_W-1:0] pss_port_b;
  output wire [SNP_PSS_ORDER_W-1:0] pss_order_words;

  localparam integer TRACKS = SNP_PSS_TRACKS;
  localparam integer TRACK_IW = SNP_PSS_TRACK_IW;
  localparam integer TRACK_W = SNP_PSS_TRACK_W;

  wire [TRACKS*TRACK_W-1:0] track_words;

  // One gated word per entry and per order position
  genvar track;
  generate
    for (track = 0; track < TRACKS; track = track + 1) begin : g_track
      wire                pss_track_clk;
      reg  [ TRACK_W-1:0] pss_track_word;
      wire                pss_order_clk;
      reg  [TRACK_IW-1:0] pss_order_word;

      snp_clk_gate u_gate_track (
          .clk    (clk),
          .en     (pss_track_load[track]),
          .test_en(test_en),
          .gclk   (pss_track_clk)
      );

      always @(posedge pss_track_clk) begin
        pss_track_word <= pss_track_write;
      end

      snp_clk_gate u_gate_order (
          .clk    (clk),
          .en     (pss_order_load[track]),
          .test_en(test_en),
          .gclk   (pss_order_clk)
      );

      always @(posedge pss_order_clk) begin
        pss_order_word <= pss_order_write[track*TRACK_IW+:TRACK_IW];
      end

      assign track_words[track*TRACK_W+:TRACK_W] = pss_track_word;
      assign pss_order_words[track*TRACK_IW+:TRACK_IW] = pss_order_word;
    end
  endgenerate

  // Read ports A (walks and scans) and B (read-modify-write)
  assign pss_port_a = track_words[pss_port_a_slot*TRACK_W+:TRACK_W];
  assign pss_port_b = track_words[pss_port_b_slot*TRACK_W+:TRACK_W];

endmodule

// PSS track list and order list storage

module snp_pss_list (
    input  wire         clk,
    input  wire [ 31:0] pss_track_load,
    input  wire [167:0] pss_track_write,
    input  wire [ 31:0] pss_order_load,
    input  wire [159:0] pss_order_write,
    input  wire [  4:0] pss_port_a_slot,
    input  wire [  4:0] pss_port_b_slot,
    output wire [167:0] pss_port_a,
    output wire [167:0] pss_port_b,
    output wire [159:0] pss_order_words
);

  localparam integer TRACKS = 32;
  localparam integer TRACK_IW = 5;
  localparam integer TRACK_W = 168;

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
          .test_en(1'b0),
          .gclk   (pss_track_clk)
      );

      always @(posedge pss_track_clk) begin
        pss_track_word <= pss_track_write;
      end

      snp_clk_gate u_gate_order (
          .clk    (clk),
          .en     (pss_order_load[track]),
          .test_en(1'b0),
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

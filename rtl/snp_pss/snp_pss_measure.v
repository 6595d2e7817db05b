// PSS track list walk and entry measurement

module snp_pss_measure (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         pss_clear,
    input  wire         pss_period_end,
    input  wire         pss_event,
    input  wire         pss_merging,
    input  wire [  5:0] pss_fill,
    input  wire [159:0] pss_order_words,
    input  wire [ 18:0] pss_entry_pos,
    input  wire [  1:0] pss_entry_root,
    input  wire         pss_entry_odd,
    input  wire [ 18:0] pss_newest,
    input  wire [404:0] pss_window_power,
    input  wire [ 44:0] pss_window_hyp,
    input  wire [719:0] pss_window_prod,
    input  wire [ 74:0] pss_window_energy,
    output reg          pss_walking,
    output wire [  4:0] pss_walk_slot,
    output reg          pss_walk_done,
    output reg  [  2:0] pss_last_valid,
    output reg  [ 56:0] pss_last_pos,
    output reg          pss_u1_valid,
    output reg          pss_u2_valid,
    output reg  [  4:0] pss_u2_slot,
    output reg  [ 26:0] pss_u2_power,
    output reg  [ 14:0] pss_u2_energy,
    output reg  [ 23:0] pss_u2_re,
    output reg  [ 23:0] pss_u2_im,
    output reg  [  2:0] pss_u2_offset
);

  localparam integer TRACK_IW = 5;
  localparam integer WINDOW = 5;
  localparam integer INDEX_W = 19;
  localparam integer POWER_W = 27;
  localparam integer ENERGY_W = 15;
  localparam integer PROD_W = 48;
  localparam integer PART_W = 24;
  localparam [INDEX_W-1:0] FIRST_POSITION = 19'd132;
  localparam [INDEX_W-1:0] REACH = 19'd2;

  // Walk pointer, advanced over the entries of each position
  reg [TRACK_IW:0] pss_ptr;
  wire [INDEX_W-1:0] center = pss_newest - REACH;
  wire walk_listed = pss_walking && !pss_merging && pss_ptr < pss_fill;
  wire walk_take = walk_listed && pss_entry_pos == center;
  wire walk_skip = walk_listed && pss_entry_pos < center;

  assign pss_walk_slot = pss_order_words[pss_ptr[TRACK_IW-1:0]*TRACK_IW+:TRACK_IW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_walking    <= 1'b0;
      pss_walk_done  <= 1'b0;
      pss_ptr        <= {(TRACK_IW + 1) {1'b0}};
      pss_last_valid <= 3'd0;
    end else if (pss_clear) begin
      pss_walking    <= 1'b0;
      pss_walk_done  <= 1'b0;
      pss_ptr        <= {(TRACK_IW + 1) {1'b0}};
      pss_last_valid <= 3'd0;
    end else if (pss_period_end) begin
      // The first position of a period lies before every listed entry
      pss_ptr        <= {(TRACK_IW + 1) {1'b0}};
      pss_last_valid <= 3'd0;
      pss_walk_done  <= pss_walking;
      pss_walking    <= 1'b0;
    end else begin
      pss_walk_done <= 1'b0;
      if (pss_event) begin
        pss_walking <= 1'b1;
      end else if (pss_walking) begin
        if (walk_take || walk_skip) begin
          pss_ptr <= pss_ptr + 1'b1;
        end else begin
          pss_walking   <= 1'b0;
          pss_walk_done <= 1'b1;
        end
        if (walk_take) begin
          pss_last_valid[pss_entry_root] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (walk_take) begin
      pss_last_pos[pss_entry_root*INDEX_W+:INDEX_W] <= pss_entry_pos;
    end
  end


  // Update stage 1: the entry to measure
  reg [TRACK_IW-1:0] pss_u1_slot;
  reg [1:0] pss_u1_root;
  reg pss_u1_odd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_u1_valid <= 1'b0;
    end else begin
      pss_u1_valid <= walk_take && !pss_clear;
    end
  end

  always @(posedge clk) begin
    if (walk_take) begin
      pss_u1_slot <= pss_walk_slot;
      pss_u1_root <= pss_entry_root;
      pss_u1_odd  <= pss_entry_odd;
    end
  end

  // Largest power of the root over the window, the earliest position of equal powers
  reg [POWER_W-1:0] window_best;
  reg [2:0] window_slot;
  reg window_found;
  integer scan_slot;
  always @(*) begin
    window_best  = {POWER_W{1'b0}};
    window_slot  = 3'd0;
    window_found = 1'b0;
    for (scan_slot = WINDOW - 1; scan_slot >= 0; scan_slot = scan_slot - 1) begin
      if (pss_newest - scan_slot[INDEX_W-1:0] >= FIRST_POSITION &&
          (!window_found || pss_window_power[(pss_u1_root*WINDOW+scan_slot)*POWER_W+:POWER_W] > window_best)) begin
        window_found = 1'b1;
        window_best  = pss_window_power[(pss_u1_root*WINDOW+scan_slot)*POWER_W+:POWER_W];
        window_slot  = scan_slot[2:0];
      end
    end
  end

  wire [3:0] window_index = {2'd0, pss_u1_root} * 4'd5 + {1'd0, window_slot};
  wire window_odd = pss_window_hyp[window_index*3];
  wire [PROD_W-1:0] window_prod = pss_window_prod[window_index*PROD_W+:PROD_W];
  wire [ENERGY_W-1:0] window_energy = pss_window_energy[window_slot*ENERGY_W+:ENERGY_W];

  // A neighbouring hypothesis sees the residual half a turn away
  wire flip = window_odd ^ pss_u1_odd;
  wire [PART_W-1:0] window_re = flip ? -window_prod[PART_W-1:0] : window_prod[PART_W-1:0];
  wire [PART_W-1:0] window_im = flip ? -window_prod[PROD_W-1:PART_W] : window_prod[PROD_W-1:PART_W];

  // Update stage 2: add to the entry

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_u2_valid <= 1'b0;
    end else begin
      pss_u2_valid <= pss_u1_valid && !pss_clear;
    end
  end

  always @(posedge clk) begin
    if (pss_u1_valid) begin
      pss_u2_slot   <= pss_u1_slot;
      pss_u2_power  <= window_best;
      pss_u2_energy <= window_energy;
      pss_u2_re     <= window_re;
      pss_u2_im     <= window_im;
      pss_u2_offset <= 3'd2 - window_slot;
    end
  end


endmodule

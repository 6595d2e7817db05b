// PSS track list walk and entry measurement

module snp_pss_measure (
    clk,
    rst_n,
    test_en,
    pss_clear,
    pss_period_end,
    pss_event,
    pss_merging,
    pss_fill,
    pss_free,
    pss_order_words,
    pss_entry_pos,
    pss_entry_root,
    pss_entry_odd,
    pss_entry_reach,
    pss_newest,
    pss_window_power,
    pss_window_hyp,
    pss_window_prod,
    pss_window_energy,
    pss_walking,
    pss_walk_slot,
    pss_walk_done,
    pss_last_valid,
    pss_last_pos,
    pss_u1_valid,
    pss_u2_valid,
    pss_u2_slot,
    pss_u2_power,
    pss_u2_energy,
    pss_u2_re,
    pss_u2_im,
    pss_u2_offset
);

  `include "snp_pss_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire pss_clear;
  input wire pss_period_end;
  input wire pss_event;
  input wire pss_merging;
  input wire [SNP_PSS_TRACK_IW:0] pss_fill;
  input wire [SNP_PSS_TRACKS-1:0] pss_free;
  input wire [SNP_PSS_ORDER_W-1:0] pss_order_words;
  input wire [SNP_PSS_INDEX_W-1:0] pss_entry_pos;
  input wire [SNP_PSS_ROOT_W-1:0] pss_entry_root;
  input wire pss_entry_odd;
  input wire [SNP_PSS_REACH_W-1:0] pss_entry_reach;
  input wire [SNP_PSS_INDEX_W-1:0] pss_newest;
  input wire [SNP_PSS_WINDOW_POWER_W-1:0] pss_window_power;
  input wire [SNP_PSS_WINDOW_HYP_W-1:0] pss_window_hyp;
  input wire [SNP_PSS_WINDOW_PROD_W-1:0] pss_window_prod;
  input wire [SNP_PSS_WINDOW_ENERGY_W-1:0] pss_window_energy;
  output reg pss_walking;
  output wire [SNP_PSS_TRACK_IW-1:0] pss_walk_slot;
  output reg pss_walk_done;
  output reg [SNP_PSS_ROOTS-1:0] pss_last_valid;
  output reg [SNP_PSS_LAST_POS_W-1:0] pss_last_pos;
  output reg pss_u1_valid;
  output reg pss_u2_valid;
  output reg [SNP_PSS_TRACK_IW-1:0] pss_u2_slot;
  output reg [SNP_PSS_POWER_W-1:0] pss_u2_power;
  output reg [SNP_PSS_ENERGY_W-1:0] pss_u2_energy;
  output reg [SNP_PSS_PART_W-1:0] pss_u2_re;
  output reg [SNP_PSS_PART_W-1:0] pss_u2_im;
  output reg [SNP_PSS_OFFSET_W-1:0] pss_u2_offset;

  localparam integer INDEX_W = SNP_PSS_INDEX_W;
  localparam integer TRACK_IW = SNP_PSS_TRACK_IW;
  localparam integer WINDOW = SNP_PSS_WINDOW;
  localparam integer POWER_W = SNP_PSS_POWER_W;
  localparam integer PART_W = SNP_PSS_PART_W;

  // Walk pointer, advanced over the entries of each position
  reg [TRACK_IW:0] pss_ptr;
  wire [INDEX_W-1:0] center = pss_newest - SNP_PSS_REACH;
  wire walk_listed = pss_walking && !pss_merging && pss_ptr < pss_fill;
  wire walk_free = pss_free[pss_walk_slot];
  wire walk_take = walk_listed && !walk_free && pss_entry_pos == center;
  wire walk_skip = walk_listed && (walk_free || pss_entry_pos < center);

  assign pss_walk_slot = pss_order_words[pss_ptr[TRACK_IW-1:0]*TRACK_IW+:TRACK_IW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_walking    <= 1'b0;
      pss_walk_done  <= 1'b0;
      pss_ptr        <= {(TRACK_IW + 1) {1'b0}};
      pss_last_valid <= {SNP_PSS_ROOTS{1'b0}};
    end else if (pss_clear) begin
      pss_walking    <= 1'b0;
      pss_walk_done  <= 1'b0;
      pss_ptr        <= {(TRACK_IW + 1) {1'b0}};
      pss_last_valid <= {SNP_PSS_ROOTS{1'b0}};
    end else if (pss_period_end) begin
      // The first position of a period lies before every listed entry
      pss_ptr        <= {(TRACK_IW + 1) {1'b0}};
      pss_last_valid <= {SNP_PSS_ROOTS{1'b0}};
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
  reg [SNP_PSS_ROOT_W-1:0] pss_u1_root;
  reg pss_u1_odd;
  reg pss_u1_after;
  reg [SNP_PSS_REACH_W-1:0] pss_u1_reach;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_u1_valid <= 1'b0;
    end else begin
      pss_u1_valid <= walk_take && !pss_clear;
    end
  end

  always @(posedge clk) begin
    if (walk_take) begin
      pss_u1_slot  <= pss_walk_slot;
      pss_u1_root  <= pss_entry_root;
      pss_u1_odd   <= pss_entry_odd;
      pss_u1_after <= pss_last_valid[pss_entry_root];
      pss_u1_reach <= pss_entry_reach;
    end
  end

  // Position each root's last entry moved to in this period, one gate for the group
  reg [INDEX_W-1:0] pss_moved[0:SNP_PSS_ROOTS-1];
  wire [INDEX_W-1:0] moved_low = pss_moved[pss_u1_root] + SNP_PSS_CLEARANCE;
  wire pss_moved_clk;

  snp_clk_gate u_gate_moved (
      .clk    (clk),
      .en     (pss_u1_valid),
      .test_en(test_en),
      .gclk   (pss_moved_clk)
  );

  // Largest power of the root over the cut window, the earliest position of equal powers
  reg [POWER_W-1:0] window_best;
  reg [SNP_PSS_WINDOW_SLOT_W-1:0] window_slot;
  reg window_found;
  reg window_inside;
  integer scan_slot;
  always @(*) begin
    window_best  = {POWER_W{1'b0}};
    window_slot  = {SNP_PSS_WINDOW_SLOT_W{1'b0}};
    window_found = 1'b0;
    for (scan_slot = WINDOW - 1; scan_slot >= 0; scan_slot = scan_slot - 1) begin
      window_inside = pss_newest - scan_slot[INDEX_W-1:0] >= SNP_PSS_FIRST_POSITION &&
          (!pss_u1_after || pss_newest - scan_slot[INDEX_W-1:0] >= moved_low) &&
          scan_slot[SNP_PSS_REACH_W:0] >= 3'd2 - {1'b0, pss_u1_reach};
      if (window_inside &&
          (!window_found || pss_window_power[(pss_u1_root*WINDOW+scan_slot)*POWER_W+:POWER_W] > window_best)) begin
        window_found = 1'b1;
        window_best  = pss_window_power[(pss_u1_root*WINDOW+scan_slot)*POWER_W+:POWER_W];
        window_slot  = scan_slot[SNP_PSS_WINDOW_SLOT_W-1:0];
      end
    end
  end

  always @(posedge pss_moved_clk) begin
    pss_moved[pss_u1_root] <= pss_newest - (window_found ? {{(INDEX_W - SNP_PSS_WINDOW_SLOT_W) {1'b0}}, window_slot} : SNP_PSS_REACH);
  end

  wire [3:0] window_index = {2'd0, pss_u1_root} * 4'd5 + {1'd0, window_slot};
  wire window_odd = pss_window_hyp[window_index*SNP_PSS_HYP_W];
  wire [SNP_PSS_PROD_W-1:0] window_prod = pss_window_prod[window_index*SNP_PSS_PROD_W+:SNP_PSS_PROD_W];
  wire [SNP_PSS_ENERGY_W-1:0] window_energy = pss_window_energy[window_slot*SNP_PSS_ENERGY_W+:SNP_PSS_ENERGY_W];

  // A neighbouring hypothesis sees the residual half a turn away
  wire flip = window_odd ^ pss_u1_odd;
  wire [PART_W-1:0] window_re = flip ? -window_prod[PART_W-1:0] : window_prod[PART_W-1:0];
  wire [PART_W-1:0] window_im = flip ? -window_prod[SNP_PSS_PROD_W-1:PART_W] : window_prod[SNP_PSS_PROD_W-1:PART_W];

  // Update stage 2: add to the entry, unless its cut window lies before the first position
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_u2_valid <= 1'b0;
    end else begin
      pss_u2_valid <= pss_u1_valid && window_found && !pss_clear;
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

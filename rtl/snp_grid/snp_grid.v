// Resource grid buffer

module snp_grid (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        seq_srst,
    input  wire [31:0] cfg_carrier_inc,
    input  wire        seq_gating,
    input  wire        seq_ram_sleep_grid,
    input  wire        fft_out_valid,
    input  wire [ 8:0] fft_out_bin,
    input  wire        fft_out_ant,
    input  wire [15:0] fft_out_re,
    input  wire [15:0] fft_out_im,
    input  wire [ 5:0] fft_out_exp,
    input  wire        fft_out_bank,
    input  wire [ 3:0] fft_out_sym,
    input  wire [ 4:0] fft_out_gain,
    input  wire        fft_out_overrun,
    input  wire        fft_out_inverse,
    input  wire        fft_out_search,
    input  wire        fft_out_last,
    input  wire        seq_bank_alloc,
    input  wire        seq_bank_alloc_id,
    input  wire        seq_bank_release,
    input  wire        seq_bank_release_id,
    input  wire        seq_grid_ramp_valid,
    input  wire        seq_grid_ramp_bank,
    input  wire [ 3:0] seq_grid_ramp_sym,
    input  wire [21:0] seq_grid_ramp_delay,
    input  wire        chest_trk_bank,
    input  wire [ 3:0] chest_trk_sym,
    output wire [21:0] grid_trk_ramp,
    output reg  [27:0] grid_written,
    output reg  [27:0] grid_overrun,
    output reg  [31:0] grid_search_written,
    output wire        grid_idle,
    input  wire        chest_grid_req,
    input  wire        chest_grid_bank,
    input  wire [ 3:0] chest_grid_sym,
    input  wire [ 8:0] chest_grid_sc,
    output wire        grid_chest_gnt,
    output wire        grid_chest_rvalid,
    output wire [63:0] grid_chest_rdata,
    output wire [ 5:0] grid_chest_rexp0,
    output wire [ 5:0] grid_chest_rexp1,
    output wire        grid_chest_rflag,
    input  wire        sss_grid_req,
    input  wire        sss_grid_bank,
    input  wire [ 3:0] sss_grid_sym,
    input  wire [ 8:0] sss_grid_sc,
    input  wire        sss_grid_search,
    output wire        grid_sss_gnt,
    output wire        grid_sss_rvalid,
    output wire [63:0] grid_sss_rdata,
    output wire [ 5:0] grid_sss_rexp0,
    output wire [ 5:0] grid_sss_rexp1,
    output wire        grid_sss_rflag,
    input  wire        eq_grid_req,
    input  wire        eq_grid_bank,
    input  wire [ 3:0] eq_grid_sym,
    input  wire [ 8:0] eq_grid_sc,
    output wire        grid_eq_gnt,
    output wire        grid_eq_rvalid,
    output wire [63:0] grid_eq_rdata,
    output wire [ 5:0] grid_eq_rexp0,
    output wire [ 5:0] grid_eq_rexp1,
    output wire        grid_eq_rflag
);

  `include "snp_defs.vh"
  `include "snp_grid_map.vh"

  localparam integer MACROS = SNP_BANKS * SNP_GRID_MACROS;
  localparam integer SYM_SLOTS = SNP_BANKS * SNP_SYMBOLS;
  localparam integer EXP_PAIR_W = 2 * SNP_EXP_W;
  localparam integer SEARCH_FLAGS = SNP_BANKS * SNP_GRID_SEARCH_SLOTS;

  // Write pipeline
  wire        grid_wnext_valid;
  wire        grid_wnext_bank;
  wire [ 2:0] grid_wnext_macro;
  wire        grid_wfirst_valid;
  wire        grid_wfirst_bank;
  wire [ 3:0] grid_wfirst_sym;
  wire        grid_wfirst_search;
  wire        grid_wr_valid;
  wire        grid_wr_bank;
  wire [ 2:0] grid_wr_macro;
  wire [ 9:0] grid_wr_row;
  wire [63:0] grid_wr_data;
  wire        grid_wr_done;
  wire        grid_wr_done_bank;
  wire [ 3:0] grid_wr_done_sym;
  wire [ 5:0] grid_wr_done_exp0;
  wire [ 5:0] grid_wr_done_exp1;
  wire        grid_wr_done_overrun;
  wire        grid_wr_done_search;
  wire        grid_write_busy;
  wire        grid_ramp_bank;
  wire [ 3:0] grid_ramp_sym;
  wire [21:0] grid_ramp_delay;

  snp_grid_ramp u_ramp (
      .clk                (clk),
      .test_en            (test_en),
      .seq_grid_ramp_valid(seq_grid_ramp_valid),
      .seq_grid_ramp_bank (seq_grid_ramp_bank),
      .seq_grid_ramp_sym  (seq_grid_ramp_sym),
      .seq_grid_ramp_delay(seq_grid_ramp_delay),
      .grid_ramp_bank     (grid_ramp_bank),
      .grid_ramp_sym      (grid_ramp_sym),
      .grid_ramp_delay    (grid_ramp_delay),
      .chest_trk_bank     (chest_trk_bank),
      .chest_trk_sym      (chest_trk_sym),
      .grid_trk_ramp      (grid_trk_ramp)
  );

  // Clock the write side while a bin is inside
  wire grid_write_load = fft_out_valid || grid_write_busy || seq_srst;
  wire grid_write_clk;

  snp_clk_gate u_gate_write (
      .clk    (clk),
      .en     (grid_write_load),
      .test_en(test_en),
      .gclk   (grid_write_clk)
  );

  snp_grid_write u_write (
      .clk                 (grid_write_clk),
      .rst_n               (rst_n),
      .test_en             (test_en),
      .seq_srst            (seq_srst),
      .cfg_carrier_inc     (cfg_carrier_inc),
      .fft_out_valid       (fft_out_valid),
      .fft_out_bin         (fft_out_bin),
      .fft_out_ant         (fft_out_ant),
      .fft_out_re          (fft_out_re),
      .fft_out_im          (fft_out_im),
      .fft_out_exp         (fft_out_exp),
      .fft_out_bank        (fft_out_bank),
      .fft_out_sym         (fft_out_sym),
      .fft_out_gain        (fft_out_gain),
      .fft_out_overrun     (fft_out_overrun),
      .fft_out_inverse     (fft_out_inverse),
      .fft_out_search      (fft_out_search),
      .fft_out_last        (fft_out_last),
      .grid_ramp_delay     (grid_ramp_delay),
      .grid_ramp_bank      (grid_ramp_bank),
      .grid_ramp_sym       (grid_ramp_sym),
      .grid_wnext_valid    (grid_wnext_valid),
      .grid_wnext_bank     (grid_wnext_bank),
      .grid_wnext_macro    (grid_wnext_macro),
      .grid_wfirst_valid   (grid_wfirst_valid),
      .grid_wfirst_bank    (grid_wfirst_bank),
      .grid_wfirst_sym     (grid_wfirst_sym),
      .grid_wfirst_search  (grid_wfirst_search),
      .grid_wr_valid       (grid_wr_valid),
      .grid_wr_bank        (grid_wr_bank),
      .grid_wr_macro       (grid_wr_macro),
      .grid_wr_row         (grid_wr_row),
      .grid_wr_data        (grid_wr_data),
      .grid_wr_done        (grid_wr_done),
      .grid_wr_done_bank   (grid_wr_done_bank),
      .grid_wr_done_sym    (grid_wr_done_sym),
      .grid_wr_done_exp0   (grid_wr_done_exp0),
      .grid_wr_done_exp1   (grid_wr_done_exp1),
      .grid_wr_done_overrun(grid_wr_done_overrun),
      .grid_wr_done_search (grid_wr_done_search),
      .grid_write_busy     (grid_write_busy)
  );

  // Bank ownership and sleep
  reg     [SNP_BANKS-1:0] grid_allocated;
  reg     [SNP_BANKS-1:0] grid_sleep;
  reg     [SNP_BANKS-1:0] grid_allocated_next;
  integer                 bank;

  always @(*) begin
    grid_allocated_next = grid_allocated;
    if (seq_bank_release) begin
      grid_allocated_next[seq_bank_release_id] = 1'b0;
    end
    if (seq_bank_alloc) begin
      grid_allocated_next[seq_bank_alloc_id] = 1'b1;
    end
    if (seq_srst) begin
      grid_allocated_next = {SNP_BANKS{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_allocated <= {SNP_BANKS{1'b0}};
      grid_sleep     <= {SNP_BANKS{1'b1}};
    end else begin
      grid_allocated <= grid_allocated_next;
      for (bank = 0; bank < SNP_BANKS; bank = bank + 1) begin
        grid_sleep[bank] <= seq_gating && !grid_allocated_next[bank];
      end
    end
  end

  // Written and overrun flags and exponents beside the banks
  wire [          4:0] grid_done_slot = grid_wr_done_bank ? {1'b0, grid_wr_done_sym} + 5'd14 : {1'b0, grid_wr_done_sym};
  wire [          4:0] grid_first_slot = grid_wfirst_bank ? {1'b0, grid_wfirst_sym} + 5'd14 : {1'b0, grid_wfirst_sym};
  integer slot;

  // Clock the flags only when one changes
  wire grid_flags_load = seq_bank_alloc || grid_wr_done && !grid_wr_done_search ||
      grid_wfirst_valid && !grid_wfirst_search || seq_srst;
  wire grid_flags_clk;

  snp_clk_gate u_gate_flags (
      .clk    (clk),
      .en     (grid_flags_load),
      .test_en(test_en),
      .gclk   (grid_flags_clk)
  );

  always @(posedge grid_flags_clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_written <= {SYM_SLOTS{1'b0}};
      grid_overrun <= {SYM_SLOTS{1'b0}};
    end else if (seq_srst) begin
      grid_written <= {SYM_SLOTS{1'b0}};
      grid_overrun <= {SYM_SLOTS{1'b0}};
    end else begin
      if (seq_bank_alloc) begin
        for (slot = 0; slot < SNP_SYMBOLS; slot = slot + 1) begin
          grid_written[seq_bank_alloc_id*SNP_SYMBOLS+slot] <= 1'b0;
          grid_overrun[seq_bank_alloc_id*SNP_SYMBOLS+slot] <= 1'b0;
        end
      end
      if (grid_wr_done && !grid_wr_done_search) begin
        grid_written[grid_done_slot] <= 1'b1;
        grid_overrun[grid_done_slot] <= grid_wr_done_overrun;
      end

      // A new transform of a symbol slot re-arms its flag before its first write.
      // A done of the previous transform in the same cycle loses.
      if (grid_wfirst_valid && !grid_wfirst_search) begin
        grid_written[grid_first_slot] <= 1'b0;
      end
    end
  end

  // Written and overrun flags of the search slots, bit 16 b + s for slot s of bank b
  wire [4:0] grid_search_done_slot = {grid_wr_done_bank, grid_wr_done_sym};
  wire [4:0] grid_search_first_slot = {grid_wfirst_bank, grid_wfirst_sym};
  reg [SEARCH_FLAGS-1:0] grid_search_overrun;
  integer flag;
  wire grid_search_flags_load = seq_bank_alloc || grid_wr_done && grid_wr_done_search ||
      grid_wfirst_valid && grid_wfirst_search || seq_srst;
  wire grid_search_flags_clk;

  snp_clk_gate u_gate_search_flags (
      .clk    (clk),
      .en     (grid_search_flags_load),
      .test_en(test_en),
      .gclk   (grid_search_flags_clk)
  );

  always @(posedge grid_search_flags_clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_search_written <= {SEARCH_FLAGS{1'b0}};
      grid_search_overrun <= {SEARCH_FLAGS{1'b0}};
    end else if (seq_srst) begin
      grid_search_written <= {SEARCH_FLAGS{1'b0}};
      grid_search_overrun <= {SEARCH_FLAGS{1'b0}};
    end else begin
      if (seq_bank_alloc) begin
        for (flag = 0; flag < SNP_GRID_SEARCH_SLOTS; flag = flag + 1) begin
          grid_search_written[seq_bank_alloc_id*SNP_GRID_SEARCH_SLOTS+flag] <= 1'b0;
          grid_search_overrun[seq_bank_alloc_id*SNP_GRID_SEARCH_SLOTS+flag] <= 1'b0;
        end
      end
      if (grid_wr_done && grid_wr_done_search) begin
        grid_search_written[grid_search_done_slot] <= 1'b1;
        grid_search_overrun[grid_search_done_slot] <= grid_wr_done_overrun;
      end
      if (grid_wfirst_valid && grid_wfirst_search) begin
        grid_search_written[grid_search_first_slot] <= 1'b0;
      end
    end
  end

  wire [SYM_SLOTS*EXP_PAIR_W-1:0] grid_exp_flat;
  genvar flat_slot;

  // Clock only the exponent word that a transform completes
  generate
    for (flat_slot = 0; flat_slot < SYM_SLOTS; flat_slot = flat_slot + 1) begin : g_exp
      wire grid_exp_load = grid_wr_done && !grid_wr_done_search && !seq_srst &&
          {27'd0, grid_done_slot} == flat_slot;
      wire grid_exp_clk;
      reg [EXP_PAIR_W-1:0] grid_exp_word;

      snp_clk_gate u_gate_exp (
          .clk    (clk),
          .en     (grid_exp_load),
          .test_en(test_en),
          .gclk   (grid_exp_clk)
      );

      always @(posedge grid_exp_clk or negedge rst_n) begin
        if (!rst_n) begin
          grid_exp_word <= {EXP_PAIR_W{1'b0}};
        end else if (grid_exp_load) begin
          grid_exp_word <= {grid_wr_done_exp1, grid_wr_done_exp0};
        end
      end

      assign grid_exp_flat[flat_slot*EXP_PAIR_W+:EXP_PAIR_W] = grid_exp_word;
    end
  endgenerate

  // Exponents of the search slots, one search bank at a time
  wire [SNP_GRID_SEARCH_SLOTS*EXP_PAIR_W-1:0] grid_search_exp_flat;
  genvar search_slot;

  generate
    for (
        search_slot = 0; search_slot < SNP_GRID_SEARCH_SLOTS; search_slot = search_slot + 1
    ) begin : g_search_exp
      wire grid_exp_load = grid_wr_done && grid_wr_done_search && !seq_srst &&
          {28'd0, grid_wr_done_sym} == search_slot;
      wire grid_exp_clk;
      reg [EXP_PAIR_W-1:0] grid_exp_word;

      snp_clk_gate u_gate_exp (
          .clk    (clk),
          .en     (grid_exp_load),
          .test_en(test_en),
          .gclk   (grid_exp_clk)
      );

      always @(posedge grid_exp_clk or negedge rst_n) begin
        if (!rst_n) begin
          grid_exp_word <= {EXP_PAIR_W{1'b0}};
        end else if (grid_exp_load) begin
          grid_exp_word <= {grid_wr_done_exp1, grid_wr_done_exp0};
        end
      end

      assign grid_search_exp_flat[search_slot*EXP_PAIR_W+:EXP_PAIR_W] = grid_exp_word;
    end
  endgenerate

  // Readers
  wire [                      MACROS-1:0] grid_rd_en;
  wire [MACROS*SNP_GRID_MACRO_ADDR_W-1:0] grid_rd_addr;
  wire [        MACROS*SNP_RE_PAIR_W-1:0] grid_ram_rdata;
  wire                                    grid_read_busy;
  wire                                    grid_read_load;
  wire                                    grid_read_clk;

  // Sleep the read side between symbols
  snp_clk_gate u_gate_read (
      .clk    (clk),
      .en     (grid_read_load),
      .test_en(test_en),
      .gclk   (grid_read_clk)
  );

  snp_grid_read u_read (
      .clk                 (grid_read_clk),
      .rst_n               (rst_n),
      .test_en             (test_en),
      .seq_srst            (seq_srst),
      .chest_grid_req      (chest_grid_req),
      .chest_grid_bank     (chest_grid_bank),
      .chest_grid_sym      (chest_grid_sym),
      .chest_grid_sc       (chest_grid_sc),
      .sss_grid_req        (sss_grid_req),
      .sss_grid_bank       (sss_grid_bank),
      .sss_grid_sym        (sss_grid_sym),
      .sss_grid_sc         (sss_grid_sc),
      .sss_grid_search     (sss_grid_search),
      .eq_grid_req         (eq_grid_req),
      .eq_grid_bank        (eq_grid_bank),
      .eq_grid_sym         (eq_grid_sym),
      .eq_grid_sc          (eq_grid_sc),
      .grid_wnext_valid    (grid_wnext_valid),
      .grid_wnext_bank     (grid_wnext_bank),
      .grid_wnext_macro    (grid_wnext_macro),
      .grid_exp_flat       (grid_exp_flat),
      .grid_overrun_flags  (grid_overrun),
      .grid_search_exp_flat(grid_search_exp_flat),
      .grid_search_overrun (grid_search_overrun),
      .grid_ram_rdata      (grid_ram_rdata),
      .grid_chest_gnt      (grid_chest_gnt),
      .grid_sss_gnt        (grid_sss_gnt),
      .grid_eq_gnt         (grid_eq_gnt),
      .grid_rd_en          (grid_rd_en),
      .grid_rd_addr        (grid_rd_addr),
      .grid_chest_rvalid   (grid_chest_rvalid),
      .grid_chest_rdata    (grid_chest_rdata),
      .grid_chest_rexp0    (grid_chest_rexp0),
      .grid_chest_rexp1    (grid_chest_rexp1),
      .grid_chest_rflag    (grid_chest_rflag),
      .grid_sss_rvalid     (grid_sss_rvalid),
      .grid_sss_rdata      (grid_sss_rdata),
      .grid_sss_rexp0      (grid_sss_rexp0),
      .grid_sss_rexp1      (grid_sss_rexp1),
      .grid_sss_rflag      (grid_sss_rflag),
      .grid_eq_rvalid      (grid_eq_rvalid),
      .grid_eq_rdata       (grid_eq_rdata),
      .grid_eq_rexp0       (grid_eq_rexp0),
      .grid_eq_rexp1       (grid_eq_rexp1),
      .grid_eq_rflag       (grid_eq_rflag),
      .grid_read_busy      (grid_read_busy),
      .grid_read_load      (grid_read_load)
  );

  // Banks, five macros each, symbol l on macro l mod 5
  genvar macro;

  generate
    for (macro = 0; macro < MACROS; macro = macro + 1) begin : g_macro
      localparam integer BANK = macro / SNP_GRID_MACROS;
      localparam integer MACRO_IN_BANK = macro % SNP_GRID_MACROS;
      wire grid_write_here = grid_wr_valid && grid_wr_bank == BANK[0] && {29'd0, grid_wr_macro} == MACRO_IN_BANK;
      wire grid_bank_sleep = grid_sleep[BANK] || seq_ram_sleep_grid;
      wire grid_awake = !grid_bank_sleep;
      wire [SNP_GRID_MACRO_ADDR_W-1:0] grid_addr = grid_write_here ? grid_wr_row :
          grid_rd_addr[macro*SNP_GRID_MACRO_ADDR_W+:SNP_GRID_MACRO_ADDR_W];

      snp_ram_1p #(
          .DEPTH     (SNP_GRID_MACRO_DEPTH),
          .WIDTH     (SNP_RE_PAIR_W),
          .ADDR_WIDTH(SNP_GRID_MACRO_ADDR_W)
      ) u_ram (
          .clk  (clk),
          .test_en(test_en),
          .sleep(grid_bank_sleep),
          .en   (grid_awake && (grid_write_here || grid_rd_en[macro])),
          .we   (grid_write_here),
          .addr (grid_addr),
          .wmask({SNP_RE_PAIR_W{1'b1}}),
          .wdata(grid_wr_data),
          .rdata(grid_ram_rdata[macro*SNP_RE_PAIR_W+:SNP_RE_PAIR_W])
      );
    end
  endgenerate

  assign grid_idle = !grid_write_busy && !grid_read_busy;

endmodule

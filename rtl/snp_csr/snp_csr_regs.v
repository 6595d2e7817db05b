// Plain registers and descriptor staging

module snp_csr_regs (
    input  wire         csr_gclk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire         seq_srst,
    input  wire         csr_write,
    input  wire [  9:0] csr_word_addr,
    input  wire [ 31:0] apb_pwdata,
    input  wire [  3:0] apb_pstrb,
    output reg          csr_enable_q,
    output reg  [  3:0] csr_irq_mask,
    output wire [ 31:0] csr_origin_lo,
    output wire [ 31:0] csr_origin_hi,
    output wire [ 31:0] csr_carrier_inc,
    output wire [ 31:0] csr_wake_lead,
    output wire [ 31:0] csr_deadline,
    output reg          csr_gating,
    output wire [ 31:0] csr_search_cfg,
    output wire [ 31:0] csr_search_period,
    output wire [ 31:0] csr_trk_cfg,
    output reg          csr_drx_enable,
    output wire [ 31:0] csr_drx_sleep,
    output wire [ 31:0] csr_drx_lead0,
    output wire [ 31:0] csr_drx_lead1,
    output wire [191:0] csr_push_desc
);

  `include "snp_defs.vh"
  `include "snp_regs.vh"

  localparam [31:0] CSR_LEAD_MASK = 32'h0000_0FFF;
  localparam [31:0] CSR_DEADLINE_MASK = 32'h0000_3FFF;
  localparam [31:0] CSR_SEARCH_CFG_MASK = 32'h000F_FFFF;
  localparam [31:0] CSR_SEARCH_PERIOD_MASK = 32'h001F_FFFF;
  localparam [31:0] CSR_SEARCH_PERIOD_RESET = {11'd0, SNP_SEARCH_PERIOD_RESET};
  localparam [31:0] CSR_TRK_CFG_MASK = 32'hFFFF_FF1F;
  localparam [31:0] CSR_DRX_SLEEP_MASK = 32'h00FF_FFFF;


  // Address decode
  wire csr_hit_ctrl = csr_word_addr == SNP_REG_CTRL[11:2];
  wire csr_hit_irq_mask = csr_word_addr == SNP_REG_IRQ_MASK[11:2];
  wire csr_hit_origin_lo = csr_word_addr == SNP_REG_ORIGIN_LO[11:2];
  wire csr_hit_origin_hi = csr_word_addr == SNP_REG_ORIGIN_HI[11:2];
  wire csr_hit_carrier_inc = csr_word_addr == SNP_REG_CARRIER_INC[11:2];
  wire csr_hit_wake_lead = csr_word_addr == SNP_REG_WAKE_LEAD[11:2];
  wire csr_hit_deadline = csr_word_addr == SNP_REG_DEADLINE[11:2];
  wire csr_hit_gate_cfg = csr_word_addr == SNP_REG_GATE_CFG[11:2];
  wire csr_hit_search_cfg = csr_word_addr == SNP_REG_SEARCH_CFG[11:2];
  wire csr_hit_search_period = csr_word_addr == SNP_REG_SEARCH_PERIOD[11:2];
  wire csr_hit_trk_cfg = csr_word_addr == SNP_REG_TRK_CFG[11:2];
  wire csr_hit_drx_cfg = csr_word_addr == SNP_REG_DRX_CFG[11:2];
  wire csr_hit_drx_sleep = csr_word_addr == SNP_REG_DRX_SLEEP[11:2];
  wire csr_hit_drx_lead0 = csr_word_addr == SNP_REG_DRX_LEAD0[11:2];
  wire csr_hit_drx_lead1 = csr_word_addr == SNP_REG_DRX_LEAD1[11:2];
  wire csr_hit_desc = csr_word_addr >= SNP_REG_DESC0[11:2] && csr_word_addr <= SNP_REG_DESC5[11:2];
  wire [2:0] csr_desc_index = csr_word_addr[2:0];

  // Byte lanes of the write
  wire [31:0] csr_byte_mask = {
    {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
  };
  wire [31:0] csr_wdata_masked = apb_pwdata & csr_byte_mask;

  // Write the narrow registers
  always @(posedge csr_gclk or negedge rst_n) begin
    if (!rst_n) begin
      csr_enable_q   <= 1'b0;
      csr_irq_mask   <= 4'd0;
      csr_gating     <= 1'b0;
      csr_drx_enable <= 1'b0;
    end else if (csr_write) begin
      if (csr_hit_ctrl && apb_pstrb[0]) begin
        csr_enable_q <= apb_pwdata[SNP_CTRL_ENABLE_BIT];
      end
      if (csr_hit_irq_mask && apb_pstrb[0]) begin
        csr_irq_mask <= apb_pwdata[SNP_IRQ_W-1:0];
      end
      if (csr_hit_gate_cfg && apb_pstrb[0]) begin
        csr_gating <= apb_pwdata[SNP_GATE_ENABLE_BIT];
      end
      if (csr_hit_drx_cfg && apb_pstrb[0]) begin
        csr_drx_enable <= apb_pwdata[SNP_DRX_ENABLE_BIT];
      end
    end
  end

  // Write each wide register through its own gate
  localparam integer CSR_WIDE = 11;
  localparam integer CSR_ORIGIN_LO = 0;
  localparam integer CSR_ORIGIN_HI = 1;
  localparam integer CSR_CARRIER_INC = 2;
  localparam integer CSR_WAKE_LEAD = 3;
  localparam integer CSR_DEADLINE = 4;
  localparam integer CSR_SEARCH_CFG = 5;
  localparam integer CSR_SEARCH_PERIOD = 6;
  localparam integer CSR_TRK_CFG = 7;
  localparam integer CSR_DRX_SLEEP = 8;
  localparam integer CSR_DRX_LEAD0 = 9;
  localparam integer CSR_DRX_LEAD1 = 10;

  wire [CSR_WIDE-1:0] csr_wide_load;
  wire [        31:0] csr_wide_mask [0:CSR_WIDE-1];
  wire [        31:0] csr_wide_reset[0:CSR_WIDE-1];
  wire [        31:0] csr_wide_value[0:CSR_WIDE-1];

  assign csr_wide_load[CSR_ORIGIN_LO] = csr_write && csr_hit_origin_lo && !csr_enable_q;
  assign csr_wide_load[CSR_ORIGIN_HI] = csr_write && csr_hit_origin_hi && !csr_enable_q;
  assign csr_wide_load[CSR_CARRIER_INC] = csr_write && csr_hit_carrier_inc;
  assign csr_wide_load[CSR_WAKE_LEAD] = csr_write && csr_hit_wake_lead;
  assign csr_wide_load[CSR_DEADLINE] = csr_write && csr_hit_deadline;
  assign csr_wide_load[CSR_SEARCH_CFG] = csr_write && csr_hit_search_cfg;
  assign csr_wide_load[CSR_SEARCH_PERIOD] = csr_write && csr_hit_search_period;
  assign csr_wide_load[CSR_TRK_CFG] = csr_write && csr_hit_trk_cfg;
  assign csr_wide_load[CSR_DRX_SLEEP] = csr_write && csr_hit_drx_sleep;
  assign csr_wide_load[CSR_DRX_LEAD0] = csr_write && csr_hit_drx_lead0;
  assign csr_wide_load[CSR_DRX_LEAD1] = csr_write && csr_hit_drx_lead1;

  assign csr_wide_mask[CSR_ORIGIN_LO] = 32'hFFFF_FFFF;
  assign csr_wide_mask[CSR_ORIGIN_HI] = 32'hFFFF_FFFF;
  assign csr_wide_mask[CSR_CARRIER_INC] = 32'hFFFF_FFFF;
  assign csr_wide_mask[CSR_WAKE_LEAD] = CSR_LEAD_MASK;
  assign csr_wide_mask[CSR_DEADLINE] = CSR_DEADLINE_MASK;
  assign csr_wide_mask[CSR_SEARCH_CFG] = CSR_SEARCH_CFG_MASK;
  assign csr_wide_mask[CSR_SEARCH_PERIOD] = CSR_SEARCH_PERIOD_MASK;
  assign csr_wide_mask[CSR_TRK_CFG] = CSR_TRK_CFG_MASK;
  assign csr_wide_mask[CSR_DRX_SLEEP] = CSR_DRX_SLEEP_MASK;
  assign csr_wide_mask[CSR_DRX_LEAD0] = 32'hFFFF_FFFF;
  assign csr_wide_mask[CSR_DRX_LEAD1] = 32'hFFFF_FFFF;

  assign csr_wide_reset[CSR_ORIGIN_LO] = 32'd0;
  assign csr_wide_reset[CSR_ORIGIN_HI] = 32'd0;
  assign csr_wide_reset[CSR_CARRIER_INC] = 32'd0;
  assign csr_wide_reset[CSR_WAKE_LEAD] = 32'd0;
  assign csr_wide_reset[CSR_DEADLINE] = 32'd0;
  assign csr_wide_reset[CSR_SEARCH_CFG] = SNP_SEARCH_CFG_RESET;
  assign csr_wide_reset[CSR_SEARCH_PERIOD] = CSR_SEARCH_PERIOD_RESET;
  assign csr_wide_reset[CSR_TRK_CFG] = 32'd0;
  assign csr_wide_reset[CSR_DRX_SLEEP] = 32'd0;
  assign csr_wide_reset[CSR_DRX_LEAD0] = 32'd0;
  assign csr_wide_reset[CSR_DRX_LEAD1] = 32'd0;

  genvar index;
  generate
    for (index = 0; index < CSR_WIDE; index = index + 1) begin : g_wide
      wire        csr_wide_clk;
      reg  [31:0] csr_wide_q;

      snp_clk_gate u_gate_wide (
          .clk    (csr_gclk),
          .en     (csr_wide_load[index]),
          .test_en(test_en),
          .gclk   (csr_wide_clk)
      );

      always @(posedge csr_wide_clk or negedge rst_n) begin
        if (!rst_n) begin
          csr_wide_q <= csr_wide_reset[index];
        end else begin
          csr_wide_q <= ((csr_wide_q & ~csr_byte_mask) | csr_wdata_masked) & csr_wide_mask[index];
        end
      end

      assign csr_wide_value[index] = csr_wide_q;
    end
  endgenerate

  assign csr_origin_lo     = csr_wide_value[CSR_ORIGIN_LO];
  assign csr_origin_hi     = csr_wide_value[CSR_ORIGIN_HI];
  assign csr_carrier_inc   = csr_wide_value[CSR_CARRIER_INC];
  assign csr_wake_lead     = csr_wide_value[CSR_WAKE_LEAD];
  assign csr_deadline      = csr_wide_value[CSR_DEADLINE];
  assign csr_search_cfg    = csr_wide_value[CSR_SEARCH_CFG];
  assign csr_search_period = csr_wide_value[CSR_SEARCH_PERIOD];
  assign csr_trk_cfg       = csr_wide_value[CSR_TRK_CFG];
  assign csr_drx_sleep     = csr_wide_value[CSR_DRX_SLEEP];
  assign csr_drx_lead0     = csr_wide_value[CSR_DRX_LEAD0];
  assign csr_drx_lead1     = csr_wide_value[CSR_DRX_LEAD1];

  // Stage the descriptor, each word behind its own gate, cleared by the soft reset
  wire [31:0] csr_desc[0:SNP_DESC_WORDS-1];

  generate
    for (index = 0; index < SNP_DESC_WORDS; index = index + 1) begin : g_desc
      localparam [2:0] WORD = index;
      wire        csr_desc_load = seq_srst || csr_write && csr_hit_desc && csr_desc_index == WORD;
      wire        csr_desc_clk;
      reg  [31:0] csr_desc_q;

      snp_clk_gate u_gate_desc (
          .clk    (csr_gclk),
          .en     (csr_desc_load),
          .test_en(test_en),
          .gclk   (csr_desc_clk)
      );

      always @(posedge csr_desc_clk or negedge rst_n) begin
        if (!rst_n) begin
          csr_desc_q <= 32'd0;
        end else if (seq_srst) begin
          csr_desc_q <= 32'd0;
        end else begin
          csr_desc_q <= (csr_desc_q & ~csr_byte_mask) | csr_wdata_masked;
        end
      end

      assign csr_desc[index] = csr_desc_q;
    end
  endgenerate

  assign csr_push_desc = {
    csr_desc[5], csr_desc[4], csr_desc[3], csr_desc[2], csr_desc[1], csr_desc[0]
  };

endmodule

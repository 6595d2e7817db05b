// Plain registers and descriptor staging

module snp_csr_regs (
    input  wire         csr_gclk,
    input  wire         rst_n,
    input  wire         seq_srst,
    input  wire         csr_write,
    input  wire [  9:0] csr_word_addr,
    input  wire [ 31:0] apb_pwdata,
    input  wire [  3:0] apb_pstrb,
    output reg          csr_enable_q,
    output reg  [  3:0] csr_irq_mask,
    output reg  [ 31:0] csr_origin_lo,
    output reg  [ 31:0] csr_origin_hi,
    output reg  [ 31:0] csr_carrier_inc,
    output reg  [ 31:0] csr_wake_lead,
    output reg  [ 31:0] csr_deadline,
    output reg          csr_gating,
    output reg  [ 31:0] csr_search_cfg,
    output reg  [ 31:0] csr_search_period,
    output reg  [ 31:0] csr_trk_cfg,
    output reg          csr_drx_enable,
    output reg  [ 31:0] csr_drx_sleep,
    output reg  [ 31:0] csr_drx_lead0,
    output reg  [ 31:0] csr_drx_lead1,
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

  reg [31:0] csr_desc[0:SNP_DESC_WORDS-1];
  integer word;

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

  // Write the plain registers
  always @(posedge csr_gclk or negedge rst_n) begin
    if (!rst_n) begin
      csr_enable_q      <= 1'b0;
      csr_irq_mask      <= 4'd0;
      csr_origin_lo     <= 32'd0;
      csr_origin_hi     <= 32'd0;
      csr_carrier_inc   <= 32'd0;
      csr_wake_lead     <= 32'd0;
      csr_deadline      <= 32'd0;
      csr_gating        <= 1'b0;
      csr_search_cfg    <= SNP_SEARCH_CFG_RESET;
      csr_search_period <= CSR_SEARCH_PERIOD_RESET;
      csr_trk_cfg       <= 32'd0;
      csr_drx_enable    <= 1'b0;
      csr_drx_sleep     <= 32'd0;
      csr_drx_lead0     <= 32'd0;
      csr_drx_lead1     <= 32'd0;
    end else if (csr_write) begin
      if (csr_hit_ctrl && apb_pstrb[0]) begin
        csr_enable_q <= apb_pwdata[SNP_CTRL_ENABLE_BIT];
      end
      if (csr_hit_irq_mask && apb_pstrb[0]) begin
        csr_irq_mask <= apb_pwdata[SNP_IRQ_W-1:0];
      end
      if (csr_hit_origin_lo && !csr_enable_q) begin
        csr_origin_lo <= (csr_origin_lo & ~csr_byte_mask) | csr_wdata_masked;
      end
      if (csr_hit_origin_hi && !csr_enable_q) begin
        csr_origin_hi <= (csr_origin_hi & ~csr_byte_mask) | csr_wdata_masked;
      end
      if (csr_hit_carrier_inc) begin
        csr_carrier_inc <= (csr_carrier_inc & ~csr_byte_mask) | csr_wdata_masked;
      end
      if (csr_hit_wake_lead) begin
        csr_wake_lead <= ((csr_wake_lead & ~csr_byte_mask) | csr_wdata_masked) & CSR_LEAD_MASK;
      end
      if (csr_hit_deadline) begin
        csr_deadline <= ((csr_deadline & ~csr_byte_mask) | csr_wdata_masked) & CSR_DEADLINE_MASK;
      end
      if (csr_hit_gate_cfg && apb_pstrb[0]) begin
        csr_gating <= apb_pwdata[SNP_GATE_ENABLE_BIT];
      end
      if (csr_hit_search_cfg) begin
        csr_search_cfg <= ((csr_search_cfg & ~csr_byte_mask) | csr_wdata_masked) &
            CSR_SEARCH_CFG_MASK;
      end
      if (csr_hit_search_period) begin
        csr_search_period <= ((csr_search_period & ~csr_byte_mask) | csr_wdata_masked) &
            CSR_SEARCH_PERIOD_MASK;
      end
      if (csr_hit_trk_cfg) begin
        csr_trk_cfg <= ((csr_trk_cfg & ~csr_byte_mask) | csr_wdata_masked) & CSR_TRK_CFG_MASK;
      end
      if (csr_hit_drx_cfg && apb_pstrb[0]) begin
        csr_drx_enable <= apb_pwdata[SNP_DRX_ENABLE_BIT];
      end
      if (csr_hit_drx_sleep) begin
        csr_drx_sleep <= ((csr_drx_sleep & ~csr_byte_mask) | csr_wdata_masked) & CSR_DRX_SLEEP_MASK;
      end
      if (csr_hit_drx_lead0) begin
        csr_drx_lead0 <= (csr_drx_lead0 & ~csr_byte_mask) | csr_wdata_masked;
      end
      if (csr_hit_drx_lead1) begin
        csr_drx_lead1 <= (csr_drx_lead1 & ~csr_byte_mask) | csr_wdata_masked;
      end
    end
  end

  // Stage the descriptor, cleared by the soft reset
  always @(posedge csr_gclk or negedge rst_n) begin
    if (!rst_n) begin
      for (word = 0; word < SNP_DESC_WORDS; word = word + 1) begin
        csr_desc[word] <= 32'd0;
      end
    end else if (seq_srst) begin
      for (word = 0; word < SNP_DESC_WORDS; word = word + 1) begin
        csr_desc[word] <= 32'd0;
      end
    end else if (csr_write && csr_hit_desc) begin
      csr_desc[csr_desc_index] <= (csr_desc[csr_desc_index] & ~csr_byte_mask) | csr_wdata_masked;
    end
  end

  assign csr_push_desc = {
    csr_desc[5], csr_desc[4], csr_desc[3], csr_desc[2], csr_desc[1], csr_desc[0]
  };

endmodule

// Shadow register pair

module snp_csr_shadow #(
    parameter [31:0] FIELD_MASK  = 32'hFFFF_FFFF,
    parameter [31:0] RESET_VALUE = 32'd0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        csr_write,
    input  wire [31:0] csr_write_data,
    input  wire [ 3:0] csr_write_strobe,
    input  wire        csr_direct,
    input  wire        csr_commit,
    output reg  [31:0] csr_pending,
    output reg  [31:0] csr_active
);

  wire [31:0] csr_byte_mask = {
    {8{csr_write_strobe[3]}},
    {8{csr_write_strobe[2]}},
    {8{csr_write_strobe[1]}},
    {8{csr_write_strobe[0]}}
  };
  wire [31:0] csr_merged = ((csr_pending & ~csr_byte_mask) | (csr_write_data & csr_byte_mask)) &
      FIELD_MASK;

  // Load the pending copy on a write, the active copy on a direct write or a commit
  wire csr_pending_load = csr_write;
  wire csr_active_load = csr_write && csr_direct || csr_commit;
  wire csr_pending_clk;
  wire csr_active_clk;

  snp_clk_gate u_gate_pending (
      .clk    (clk),
      .en     (csr_pending_load),
      .test_en(test_en),
      .gclk   (csr_pending_clk)
  );

  snp_clk_gate u_gate_active (
      .clk    (clk),
      .en     (csr_active_load),
      .test_en(test_en),
      .gclk   (csr_active_clk)
  );

  always @(posedge csr_pending_clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_pending <= RESET_VALUE;
    end else begin
      csr_pending <= csr_merged;
    end
  end

  // A write in a commit cycle lands in the pending copy only, so the commit
  // takes the value from before the write.
  always @(posedge csr_active_clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_active <= RESET_VALUE;
    end else if (csr_write && csr_direct) begin
      csr_active <= csr_merged;
    end else begin
      csr_active <= csr_pending;
    end
  end

endmodule

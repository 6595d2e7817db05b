// Shadow register pair

module snp_csr_shadow #(
    parameter [31:0] FIELD_MASK  = 32'hFFFF_FFFF,
    parameter [31:0] RESET_VALUE = 32'd0
) (
    input  wire        clk,
    input  wire        rst_n,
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

  // A write in a commit cycle lands in the pending copy only, so the commit
  // takes the value from before the write.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_pending <= RESET_VALUE;
      csr_active  <= RESET_VALUE;
    end else begin
      if (csr_write) begin
        csr_pending <= csr_merged;
      end
      if (csr_write && csr_direct) begin
        csr_active <= csr_merged;
      end else if (csr_commit) begin
        csr_active <= csr_pending;
      end
    end
  end

endmodule

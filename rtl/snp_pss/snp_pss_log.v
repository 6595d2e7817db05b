// PSS metric logarithm

module snp_pss_log (
    input  wire [31:0] value,
    output reg  [13:0] log
);

  // Leading one position and the eight bits below it
  integer bit_index;
  reg [4:0] msb;
  reg [31:0] aligned;
  always @(*) begin
    msb = 5'd0;
    for (bit_index = 1; bit_index < 32; bit_index = bit_index + 1) begin
      if (value[bit_index]) begin
        msb = bit_index[4:0];
      end
    end
    aligned = value << (5'd31 - msb);
    log = value == 32'd0 ? 14'd0 : {1'b0, msb, aligned[30:23]};
  end

endmodule

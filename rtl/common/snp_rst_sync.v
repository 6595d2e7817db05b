// Reset synchronizer

module snp_rst_sync (
    input  wire clk,
    input  wire rst_n_async,
    output wire rst_n_sync
);

  reg meta_s1;
  reg sync_s2;

  // Assert at once, release after two edges
  always @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      meta_s1 <= 1'b0;
      sync_s2 <= 1'b0;
    end else begin
      meta_s1 <= 1'b1;
      sync_s2 <= meta_s1;
    end
  end

  assign rst_n_sync = sync_s2;

endmodule

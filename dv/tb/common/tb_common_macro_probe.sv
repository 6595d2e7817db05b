// RAM macro model probe

module tb_common_macro_probe #(
    parameter DEPTH = 1,
    parameter WIDTH = 1
) (
    input logic clk
);

  string path;

  initial begin
    path = $sformatf("%m");
    tb_common_pkg::macro_depth[path] = DEPTH;
    tb_common_pkg::macro_width[path] = WIDTH;
    tb_common_pkg::macro_edges[path] = 0;
  end

  always @(posedge clk) tb_common_pkg::macro_edges[path]++;

endmodule

bind snp_ram_1p_macro tb_common_macro_probe #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_probe (.clk(clk));

bind snp_ram_2p_macro tb_common_macro_probe #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_probe (.clk(clk));

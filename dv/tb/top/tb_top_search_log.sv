// Search window log

// Notes every search window that snp_seq hands to snp_fft and its completion,
// with the sample counter of each
module tb_top_search_log (
    input logic        clk,
    input logic [63:0] seq_count,
    input logic        seq_fft_req_valid,
    input logic        fft_req_ready,
    input logic        seq_fft_req_search,
    input logic [15:0] seq_fft_req_start,
    input logic [ 3:0] seq_fft_req_sym,
    input logic        fft_done_valid,
    input logic        fft_done_search,
    input logic        fft_done_overrun,
    input logic [ 3:0] fft_done_sym
);

  import tb_top_pkg::*;

  always @(posedge clk) begin
    if (search_fft_log && seq_fft_req_valid === 1'b1 && fft_req_ready === 1'b1
        && seq_fft_req_search === 1'b1)
      note($sformatf(
           "fft: search slot %0d requested at sample %0d, start %04h, 16-bit age %0d",
           seq_fft_req_sym,
           seq_count,
           seq_fft_req_start,
           16'(seq_count[15:0] - seq_fft_req_start)
           ));
    if (search_fft_log && fft_done_valid === 1'b1 && fft_done_search === 1'b1)
      note($sformatf(
           "fft: search slot %0d done at sample %0d, overrun %0d",
           fft_done_sym,
           seq_count,
           fft_done_overrun
           ));
  end

endmodule

bind snp_seq tb_top_search_log u_tb_top_search_log (
    .clk               (clk),
    .seq_count         (seq_count),
    .seq_fft_req_valid (seq_fft_req_valid),
    .fft_req_ready     (fft_req_ready),
    .seq_fft_req_search(seq_fft_req_search),
    .seq_fft_req_start (seq_fft_req_start),
    .seq_fft_req_sym   (seq_fft_req_sym),
    .fft_done_valid    (fft_done_valid),
    .fft_done_search   (fft_done_search),
    .fft_done_overrun  (fft_done_overrun),
    .fft_done_sym      (fft_done_sym)
);

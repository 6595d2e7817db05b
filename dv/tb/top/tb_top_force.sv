// Forced FFT request stall

// Holds the snp_seq to snp_fft request handshake idle from both sides. It
// starts only while no request is presented, so no handshake checker sees a
// request withdrawn.
module tb_top_fft_stall (
    input logic clk,
    input logic seq_fft_req_valid
);

  import tb_top_pkg::*;

  initial begin
    forever begin
      wait (fft_stall);
      while (seq_fft_req_valid !== 1'b0) @(posedge clk);
      force snp_seq.seq_fft_req_valid = 1'b0;
      force snp_seq.fft_req_ready = 1'b0;
      fft_stall_active = 1'b1;
      wait (!fft_stall);
      @(posedge clk);
      release snp_seq.seq_fft_req_valid;
      release snp_seq.fft_req_ready;
      fft_stall_active = 1'b0;
    end
  end

endmodule

bind snp_seq tb_top_fft_stall u_tb_top_fft_stall (
    .clk              (clk),
    .seq_fft_req_valid(seq_fft_req_valid)
);

// Forced FFT request stall

// Holds the snp_seq to snp_fft request handshake idle from both sides. It
// starts only while no request is presented, so no handshake checker sees a
// request withdrawn. Force and release are applied on the falling edge,
// because a change at the rising edge races the FIFO's clocked logic, which
// then sees another pop than the sampled values of its bound checker.
module tb_top_fft_stall (
    input logic clk,
    input logic seq_fft_req_valid
);

  import tb_top_pkg::*;

  initial begin
    forever begin
      wait (fft_stall);

      // Hold both sides once the FIFO presents nothing
      @(negedge clk);
      while (seq_fft_req_valid !== 1'b0) @(negedge clk);
      force snp_seq.seq_fft_req_valid = 1'b0;
      force snp_seq.fft_req_ready = 1'b0;
      fft_stall_active = 1'b1;

      // Release between two rising edges
      wait (!fft_stall);
      @(negedge clk);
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

// FFT feedback delay line

module snp_fft_delay #(
    parameter DEPTH = 512,
    parameter ADDR_WIDTH = 9,
    parameter WIDTH = 40,
    parameter USE_RAM = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             sleep,
    input  wire             shift,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] head
);

  localparam [ADDR_WIDTH-1:0] ADDR_ONE = 1;

  reg [ADDR_WIDTH-1:0] fft_pointer;

  // Advance the write pointer on every shift
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_pointer <= {ADDR_WIDTH{1'b0}};
    end else if (shift) begin
      fft_pointer <= fft_pointer + ADDR_ONE;
    end
  end

  generate
    if (USE_RAM) begin : g_ram
      wire [WIDTH-1:0] fft_rd_data;
      reg  [WIDTH-1:0] fft_head_hold;
      reg              fft_read_s1;

      // Read the next head one address ahead of the write. A same-address
      // read and write would be undefined on the macros, and the pointer
      // moves only on a shift, so the head is fetched a shift early and held.
      snp_ram_2p #(
          .DEPTH     (DEPTH),
          .WIDTH     (WIDTH),
          .ADDR_WIDTH(ADDR_WIDTH)
      ) u_ram (
          .clk    (clk),
          .sleep  (sleep),
          .wr_en  (shift),
          .wr_addr(fft_pointer),
          .wr_mask({WIDTH{1'b1}}),
          .wr_data(wdata),
          .rd_en  (shift),
          .rd_addr(fft_pointer + ADDR_ONE),
          .rd_data(fft_rd_data)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fft_read_s1 <= 1'b0;
        end else begin
          fft_read_s1 <= shift;
        end
      end

      // Hold the fetched head until the next shift
      always @(posedge clk) begin
        if (fft_read_s1) begin
          fft_head_hold <= fft_rd_data;
        end
      end

      assign head = fft_read_s1 ? fft_rd_data : fft_head_hold;
    end else begin : g_flops
      reg [WIDTH-1:0] fft_line[0:DEPTH-1];

      // Write the new word where the oldest one is read
      always @(posedge clk) begin
        if (shift) begin
          fft_line[fft_pointer] <= wdata;
        end
      end

      assign head = fft_line[fft_pointer];
    end
  endgenerate

endmodule

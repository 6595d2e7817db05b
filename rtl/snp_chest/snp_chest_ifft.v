// Channel estimator LS stream to the inverse FFT

module snp_chest_ifft (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire         seq_srst,
    input  wire         seq_ram_sleep_chest,
    // Symbol command
    input  wire         chest_cmd_valid,
    input  wire         chest_cmd_first,
    input  wire         chest_cmd_final,
    input  wire [191:0] chest_cmd_desc,
    input  wire         chest_meas_done,
    // LS writes of the measurement
    input  wire         chest_ls_wr_en,
    input  wire [ 63:0] chest_ls_wr_data,
    // Inverse FFT input
    output wire         chest_ifft_valid,
    input  wire         fft_ifft_ready,
    output wire [ 63:0] chest_ifft_data,
    output wire         chest_ifft_last,
    output wire         chest_ifft_busy
);

  `include "snp_defs.vh"

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_ARMED = 2'd1;
  localparam [1:0] STATE_STREAM = 2'd2;
  localparam [1:0] STATE_DRAIN = 2'd3;
  localparam integer WORDS = 75;
  localparam integer WORD_ADDR_W = 7;
  localparam [9:0] CARRIER_SC = 10'd300;
  localparam [9:0] FIRST_BIN_SC = 10'd150;
  localparam [8:0] WRAP_BIN = 9'd362;
  localparam [8:0] LAST_BIN = 9'd511;

  // Decode the LS positions of the command
  wire cmd_pdsch = chest_cmd_desc[SNP_D0_TYPE_LSB+:SNP_D0_TYPE_W] == SNP_JOB_PDSCH;
  wire [3:0] cmd_port = chest_cmd_desc[96+SNP_D3_PORT_LSB+:SNP_D3_PORT_W];
  wire cmd_type2 = chest_cmd_desc[96+SNP_D3_DMRS_TYPE_BIT];
  wire [4:0] cmd_rb_start = chest_cmd_desc[96+SNP_D3_RB_START_LSB+:SNP_RB_W];
  wire [3:0] type2_port = cmd_port >= 4'd6 ? cmd_port - 4'd6 : cmd_port;
  wire [1:0] cmd_group = cmd_type2 ? type2_port[2:1] : {1'b0, cmd_port[1]};
  wire [9:0] cmd_first_sc = {1'b0, cmd_rb_start, 3'd0} + {2'd0, cmd_rb_start, 2'd0} +
      (cmd_type2 ? {7'd0, cmd_group, 1'b0} : {8'd0, cmd_group} + 10'd1);

  reg [1:0] ifft_state;
  reg capture_on;
  reg [3:0] step_sc;
  reg [9:0] first_sc;
  reg [9:0] write_sc;
  reg [WORD_ADDR_W-1:0] write_index;
  reg [WORD_ADDR_W-1:0] word_count;
  reg upper_found;
  reg [9:0] upper_sc;
  reg [WORD_ADDR_W-1:0] upper_index;

  // Arm on the job's first DMRS symbol when the buffer is free, and capture its final LS words
  wire arm = chest_cmd_valid && chest_cmd_first && cmd_pdsch && ifft_state == STATE_IDLE;
  wire capture = capture_on && chest_ls_wr_en;

  // Walk the bins
  reg [8:0] bin;
  reg bin_active;
  reg [9:0] next_sc;
  reg [WORD_ADDR_W-1:0] next_index;
  wire [9:0] bin_sc = bin < WRAP_BIN ? {1'b0, bin} + FIRST_BIN_SC : {1'b0, bin - WRAP_BIN};
  wire bin_carrier = bin < FIRST_BIN_SC[8:0] || bin >= WRAP_BIN;
  wire bin_present = bin_carrier && next_index < word_count && bin_sc == next_sc;

  // Issue against the output FIFO
  wire fifo_empty;
  wire [2:0] fifo_count;
  wire fifo_full;
  reg read_pending;
  wire issue = ifft_state == STATE_STREAM && bin_active &&
      ({1'b0, fifo_count} + {3'd0, read_pending}) <= 4'd2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ifft_state <= STATE_IDLE;
      capture_on <= 1'b0;
      step_sc <= 4'd0;
      first_sc <= 10'd0;
      write_sc <= 10'd0;
      write_index <= {WORD_ADDR_W{1'b0}};
      word_count <= {WORD_ADDR_W{1'b0}};
      upper_found <= 1'b0;
      upper_sc <= 10'd0;
      upper_index <= {WORD_ADDR_W{1'b0}};
      bin <= 9'd0;
      bin_active <= 1'b0;
      next_sc <= 10'd0;
      next_index <= {WORD_ADDR_W{1'b0}};
    end else if (seq_srst) begin
      ifft_state <= STATE_IDLE;
      capture_on <= 1'b0;
      bin_active <= 1'b0;
    end else begin
      case (ifft_state)
        STATE_IDLE: begin
          if (arm) begin
            ifft_state <= STATE_ARMED;
            capture_on <= chest_cmd_final;
            step_sc <= cmd_type2 ? 4'd6 : 4'd4;
            first_sc <= cmd_first_sc;
            write_sc <= cmd_first_sc;
            write_index <= {WORD_ADDR_W{1'b0}};
            upper_found <= 1'b0;
          end
        end

        // Capture the final LS words of the symbol
        STATE_ARMED: begin
          if (chest_cmd_valid) capture_on <= chest_cmd_final && cmd_pdsch;
          if (capture) begin
            write_sc <= write_sc + {6'd0, step_sc};
            write_index <= write_index + 1'b1;
            if (!upper_found && write_sc >= FIRST_BIN_SC) begin
              upper_found <= 1'b1;
              upper_sc <= write_sc;
              upper_index <= write_index;
            end
          end
          if (chest_meas_done && capture_on) begin
            capture_on <= 1'b0;
            ifft_state <= STATE_STREAM;
            word_count <= write_index;
            bin <= 9'd0;
            bin_active <= 1'b1;
            next_sc <= upper_found ? upper_sc : CARRIER_SC;
            next_index <= upper_found ? upper_index : write_index;
          end
        end

        // Stream the 512 bins, the upper half of the carrier first
        STATE_STREAM: begin
          if (issue) begin
            bin <= bin + 9'd1;
            if (bin == LAST_BIN) begin
              bin_active <= 1'b0;
              ifft_state <= STATE_DRAIN;
            end
            if (bin == WRAP_BIN - 9'd1) begin
              next_sc <= first_sc;
              next_index <= {WORD_ADDR_W{1'b0}};
            end else if (bin_present) begin
              next_sc <= next_sc + {6'd0, step_sc};
              next_index <= next_index + 1'b1;
            end
          end
        end

        default: begin
          if (fifo_empty && !read_pending) ifft_state <= STATE_IDLE;
        end
      endcase
    end
  end

  // Keep the captured LS words
  wire [63:0] stored_word;
  snp_ram_2p #(
      .DEPTH     (WORDS),
      .WIDTH     (64),
      .ADDR_WIDTH(WORD_ADDR_W)
  ) u_stream_ram (
      .clk    (clk),
      .test_en(test_en),
      .sleep  (ifft_state == STATE_IDLE || seq_ram_sleep_chest),
      .wr_en  (capture),
      .wr_addr(write_index),
      .wr_mask({64{1'b1}}),
      .wr_data(chest_ls_wr_data),
      .rd_en  (issue && bin_present),
      .rd_addr(next_index),
      .rd_data(stored_word)
  );

  reg read_present;
  reg read_last;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      read_present <= 1'b0;
      read_last <= 1'b0;
    end else begin
      read_pending <= issue && !seq_srst;
      read_present <= issue && bin_present;
      read_last <= issue && bin == LAST_BIN;
    end
  end

  // Register the bins before they leave, so that no path runs from the macro
  wire [64:0] fifo_head;
  snp_fifo #(
      .WIDTH      (65),
      .DEPTH      (4),
      .COUNT_WIDTH(3)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_en  (test_en),
      .clr      (seq_srst),
      .push     (read_pending),
      .push_data({read_last, read_present ? stored_word : 64'd0}),
      .full     (fifo_full),
      .pop      (chest_ifft_valid && fft_ifft_ready),
      .pop_data (fifo_head),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  assign chest_ifft_valid = !fifo_empty;
  assign chest_ifft_data  = fifo_head[63:0];
  assign chest_ifft_last  = fifo_head[64];
  assign chest_ifft_busy  = ifft_state == STATE_STREAM || ifft_state == STATE_DRAIN;

endmodule

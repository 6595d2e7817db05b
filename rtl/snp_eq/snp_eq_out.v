// Output FIFO and AXI4-Stream register

module snp_eq_out (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        seq_srst,
    input  wire        seq_ram_sleep_eq,
    input  wire        seq_job_valid,
    input  wire [ 2:0] seq_job_ctx,
    input  wire        out_push,
    input  wire [95:0] out_push_entry,
    output wire        out_pop,
    output wire        out_idle,
    output reg         out_job_done,
    output reg  [ 2:0] out_job_done_ctx,
    output reg         out_job_done_flagged,
    output wire        eq_closing,
    output wire        axis_tvalid,
    input  wire        axis_tready,
    output wire [63:0] axis_tdata,
    output wire [ 7:0] axis_tkeep,
    output wire [ 3:0] axis_tid,
    output wire [15:0] axis_tuser,
    output wire        axis_tlast
);

  `include "snp_defs.vh"

  localparam integer ENTRY_WIDTH = 96;
  localparam integer ADDR_WIDTH = 6;
  localparam integer SKID_DEPTH = 4;
  localparam [2:0] SKID_LIMIT = 3'd2;
  localparam integer TAGS = 16;

  // Entry fields
  localparam integer DATA_LSB = 0;
  localparam integer KEEP_LSB = 64;
  localparam integer TID_LSB = 72;
  localparam integer USER_LSB = 76;
  localparam integer LAST_BIT = 92;
  localparam integer CTX_LSB = 93;

  // RAM pointers
  reg  [ ADDR_WIDTH-1:0] out_write_pointer;
  reg  [ ADDR_WIDTH-1:0] out_read_pointer;
  reg  [   ADDR_WIDTH:0] out_count;
  reg                    out_read_pending;
  wire [ENTRY_WIDTH-1:0] out_read_data;
  wire                   out_skid_full;
  wire                   out_skid_empty;
  wire [            2:0] out_skid_count;
  wire [ENTRY_WIDTH-1:0] out_skid_data;
  wire                   out_skid_pop;
  wire [            2:0] out_skid_used = out_skid_count + {2'd0, out_read_pending};

  assign out_pop = out_count != {(ADDR_WIDTH + 1) {1'b0}} && out_skid_used <= SKID_LIMIT && !seq_srst;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_write_pointer <= {ADDR_WIDTH{1'b0}};
      out_read_pointer  <= {ADDR_WIDTH{1'b0}};
      out_count         <= {(ADDR_WIDTH + 1) {1'b0}};
      out_read_pending  <= 1'b0;
    end else if (seq_srst) begin
      out_write_pointer <= {ADDR_WIDTH{1'b0}};
      out_read_pointer  <= {ADDR_WIDTH{1'b0}};
      out_count         <= {(ADDR_WIDTH + 1) {1'b0}};
      out_read_pending  <= 1'b0;
    end else begin
      if (out_push) begin
        out_write_pointer <= out_write_pointer + 1'b1;
      end
      if (out_pop) begin
        out_read_pointer <= out_read_pointer + 1'b1;
      end
      out_count <= out_count + {{ADDR_WIDTH{1'b0}}, out_push} - {{ADDR_WIDTH{1'b0}}, out_pop};
      out_read_pending <= out_pop;
    end
  end

  snp_ram_2p #(
      .DEPTH     (SNP_OUT_FIFO_DEPTH),
      .WIDTH     (ENTRY_WIDTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_ram (
      .clk    (clk),
      .sleep  (seq_ram_sleep_eq),
      .wr_en  (out_push),
      .wr_addr(out_write_pointer),
      .wr_mask({ENTRY_WIDTH{1'b1}}),
      .wr_data(out_push_entry),
      .rd_en  (out_pop),
      .rd_addr(out_read_pointer),
      .rd_data(out_read_data)
  );

  // Prefetch ahead of the output register
  snp_fifo #(
      .WIDTH      (ENTRY_WIDTH),
      .DEPTH      (SKID_DEPTH),
      .COUNT_WIDTH(3)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (seq_srst),
      .push     (out_read_pending && !seq_srst),
      .push_data(out_read_data),
      .full     (out_skid_full),
      .pop      (out_skid_pop),
      .pop_data (out_skid_data),
      .empty    (out_skid_empty),
      .count    (out_skid_count)
  );

  // Output register and open packets, kept through the soft reset
  reg                       out_valid;
  reg     [ENTRY_WIDTH-1:0] out_entry;
  reg     [       TAGS-1:0] out_open;
  reg                       out_closing;
  reg     [SNP_JOB_CTX-1:0] out_flagged;

  wire                      out_accept = out_valid && axis_tready;
  wire                      out_free = !out_valid || axis_tready;
  wire    [            3:0] out_tid = out_entry[TID_LSB+:4];
  wire                      out_last = out_entry[LAST_BIT];
  wire    [            2:0] out_ctx = out_entry[CTX_LSB+:3];
  wire                      out_error = out_entry[USER_LSB+SNP_TUSER_ERROR_BIT];
  reg     [       TAGS-1:0] out_open_next;
  reg     [            3:0] out_close_tag;
  integer                   tag;

  assign out_skid_pop = out_free && !out_skid_empty && !out_closing && !seq_srst;

  // Mark the accepted beat's tag and find the lowest open tag
  always @(*) begin
    out_open_next = out_open;
    if (out_accept) begin
      out_open_next[out_tid] = !out_last;
    end
    out_close_tag = 4'd0;
    for (tag = TAGS - 1; tag >= 0; tag = tag - 1) begin
      if (out_open_next[tag]) begin
        out_close_tag = tag[3:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid   <= 1'b0;
      out_open    <= {TAGS{1'b0}};
      out_closing <= 1'b0;
    end else begin
      out_open <= out_open_next;
      if (seq_srst) begin
        out_closing <= 1'b1;
        if (out_accept) begin
          out_valid <= 1'b0;
        end
      end else if (out_closing) begin
        if (out_free) begin
          out_valid <= |out_open_next;
        end
        if (out_free && !(|out_open_next)) begin
          out_closing <= 1'b0;
        end
      end else if (out_free) begin
        out_valid <= out_skid_pop;
      end
    end
  end

  // Load the next beat, or a closing beat for the lowest open tag
  always @(posedge clk) begin
    if (out_closing && !seq_srst && out_free) begin
      out_entry <= {ENTRY_WIDTH{1'b0}};
      out_entry[TID_LSB+:4] <= out_close_tag;
      out_entry[LAST_BIT] <= 1'b1;
      out_entry[USER_LSB+SNP_TUSER_ERROR_BIT] <= 1'b1;
    end else if (out_skid_pop) begin
      out_entry <= out_skid_data;
    end
  end

  // Report finished jobs
  reg out_accepted;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_accepted         <= 1'b0;
      out_job_done         <= 1'b0;
      out_job_done_ctx     <= 3'd0;
      out_job_done_flagged <= 1'b0;
      out_flagged          <= {SNP_JOB_CTX{1'b0}};
    end else begin
      out_accepted         <= out_accept;
      out_job_done         <= out_accept && out_last && !out_closing && !seq_srst;
      out_job_done_ctx     <= out_ctx;
      out_job_done_flagged <= out_flagged[out_ctx] | out_error;
      if (seq_srst) begin
        out_flagged <= {SNP_JOB_CTX{1'b0}};
      end else begin
        if (out_accept && out_error && !out_closing) begin
          out_flagged[out_ctx] <= 1'b1;
        end
        if (seq_job_valid) begin
          out_flagged[seq_job_ctx] <= 1'b0;
        end
      end
    end
  end

  // Drop eq_closing once nothing is held or open, not one cycle later
  assign eq_closing = seq_srst || (out_closing && (out_valid || |out_open));
  // Stay busy in the cycle after an accept, which covers out_job_done
  assign out_idle = out_count == {(ADDR_WIDTH + 1) {1'b0}} && out_skid_empty && !out_read_pending &&
      !out_valid && !out_closing && !eq_closing && !out_accepted;

  assign axis_tvalid = out_valid;
  assign axis_tdata = out_entry[DATA_LSB+:64];
  assign axis_tkeep = out_entry[KEEP_LSB+:8];
  assign axis_tid = out_tid;
  assign axis_tuser = out_entry[USER_LSB+:16];
  // Hold TLAST low without a beat, because the entry register has no reset
  assign axis_tlast = out_valid && out_last;

endmodule

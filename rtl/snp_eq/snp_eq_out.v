// Output FIFO and AXI4-Stream register

module snp_eq_out #(
    parameter ADDR_WIDTH = 6,
    parameter DEPTH      = 1 << ADDR_WIDTH
) (
    clk,
    rst_n,
    test_en,
    seq_srst,
    seq_job_valid,
    seq_job_ctx,
    out_push,
    out_push_entry,
    out_pop,
    out_idle,
    out_job_done,
    out_job_done_ctx,
    out_job_done_flagged,
    eq_closing,
    axis_tvalid,
    axis_tready,
    axis_tdata,
    axis_tkeep,
    axis_tid,
    axis_tuser,
    axis_tlast
);

  `include "snp_defs.vh"

  localparam integer ENTRY_WIDTH = 96;

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire seq_srst;
  input wire seq_job_valid;
  input wire [SNP_JOB_CTX_W-1:0] seq_job_ctx;
  input wire out_push;
  input wire [ENTRY_WIDTH-1:0] out_push_entry;
  output wire out_pop;
  output wire out_idle;
  output reg out_job_done;
  output reg [SNP_JOB_CTX_W-1:0] out_job_done_ctx;
  output reg out_job_done_flagged;
  output wire eq_closing;
  output wire axis_tvalid;
  input wire axis_tready;
  output wire [SNP_TDATA_W-1:0] axis_tdata;
  output wire [SNP_TKEEP_W-1:0] axis_tkeep;
  output wire [SNP_TID_W-1:0] axis_tid;
  output wire [SNP_TUSER_W-1:0] axis_tuser;
  output wire axis_tlast;

  localparam integer TAGS = 16;

  // Entry fields
  localparam integer DATA_LSB = 0;
  localparam integer KEEP_LSB = 64;
  localparam integer TID_LSB = 72;
  localparam integer USER_LSB = 76;
  localparam integer LAST_BIT = 92;
  localparam integer CTX_LSB = 93;

  // FIFO pointers
  reg  [ADDR_WIDTH-1:0] out_write_pointer;
  reg  [ADDR_WIDTH-1:0] out_read_pointer;
  reg  [  ADDR_WIDTH:0] out_count;
  wire                  out_free;
  reg                   out_closing;

  assign out_pop = out_count != {(ADDR_WIDTH + 1) {1'b0}} && out_free && !out_closing && !seq_srst;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_write_pointer <= {ADDR_WIDTH{1'b0}};
      out_read_pointer  <= {ADDR_WIDTH{1'b0}};
      out_count         <= {(ADDR_WIDTH + 1) {1'b0}};
    end else if (seq_srst) begin
      out_write_pointer <= {ADDR_WIDTH{1'b0}};
      out_read_pointer  <= {ADDR_WIDTH{1'b0}};
      out_count         <= {(ADDR_WIDTH + 1) {1'b0}};
    end else begin
      if (out_push) begin
        out_write_pointer <= out_write_pointer + 1'b1;
      end
      if (out_pop) begin
        out_read_pointer <= out_read_pointer + 1'b1;
      end
      out_count <= out_count + {{ADDR_WIDTH{1'b0}}, out_push} - {{ADDR_WIDTH{1'b0}}, out_pop};
    end
  end

  // Beat words, each clocked only when it is written
  wire [DEPTH*ENTRY_WIDTH-1:0] out_words;

  genvar word;
  generate
    for (word = 0; word < DEPTH; word = word + 1) begin : g_word
      wire                   out_word_load = out_push && out_write_pointer == word;
      wire                   out_word_clk;
      reg  [ENTRY_WIDTH-1:0] out_word;

      snp_clk_gate u_gate_word (
          .clk    (clk),
          .en     (out_word_load),
          .test_en(test_en),
          .gclk   (out_word_clk)
      );

      // Keep the write enable as well, for proofs that pass the gate through
      always @(posedge out_word_clk) begin
        if (out_word_load) begin
          out_word <= out_push_entry;
        end
      end

      assign out_words[word*ENTRY_WIDTH+:ENTRY_WIDTH] = out_word;
    end
  endgenerate

  // Select the head word
  reg     [ENTRY_WIDTH-1:0] out_read_data;
  integer                   read_index;

  always @(*) begin
    out_read_data = {ENTRY_WIDTH{1'b0}};
    for (read_index = 0; read_index < DEPTH; read_index = read_index + 1) begin
      if (out_read_pointer == read_index[ADDR_WIDTH-1:0]) begin
        out_read_data = out_words[read_index*ENTRY_WIDTH+:ENTRY_WIDTH];
      end
    end
  end

  // Output register and open packets, kept through the soft reset
  reg                       out_valid;
  reg     [ENTRY_WIDTH-1:0] out_entry;
  reg     [       TAGS-1:0] out_open;
  reg     [SNP_JOB_CTX-1:0] out_flagged;

  wire                      out_accept = out_valid && axis_tready;
  wire    [            3:0] out_tid = out_entry[TID_LSB+:4];
  wire                      out_last = out_entry[LAST_BIT];
  wire    [            2:0] out_ctx = out_entry[CTX_LSB+:3];
  wire                      out_error = out_entry[USER_LSB+SNP_TUSER_ERROR_BIT];
  reg     [       TAGS-1:0] out_open_next;
  reg     [            3:0] out_close_tag;
  integer                   tag;

  assign out_free = !out_valid || axis_tready;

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
        out_valid <= out_pop;
      end
    end
  end

  // Load the next beat, or a closing beat for the lowest open tag
  wire out_close_load = out_closing && !seq_srst && out_free;
  wire out_entry_load = out_close_load || out_pop;
  wire out_entry_clk;

  snp_clk_gate u_gate_entry (
      .clk    (clk),
      .en     (out_entry_load),
      .test_en(test_en),
      .gclk   (out_entry_clk)
  );

  always @(posedge out_entry_clk) begin
    if (out_close_load) begin
      out_entry <= {ENTRY_WIDTH{1'b0}};
      out_entry[TID_LSB+:4] <= out_close_tag;
      out_entry[LAST_BIT] <= 1'b1;
      out_entry[USER_LSB+SNP_TUSER_ERROR_BIT] <= 1'b1;
    end else if (out_pop) begin
      out_entry <= out_read_data;
    end
  end

  // Report finished jobs
  reg out_accepted;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_accepted <= 1'b0;
      out_job_done <= 1'b0;
      out_flagged  <= {SNP_JOB_CTX{1'b0}};
    end else begin
      out_accepted <= out_accept;
      out_job_done <= out_accept && out_last && !out_closing && !seq_srst;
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

  always @(posedge clk) begin
    out_job_done_ctx     <= out_ctx;
    out_job_done_flagged <= out_flagged[out_ctx] | out_error;
  end

  // Drop eq_closing once nothing is held or open, not one cycle later
  assign eq_closing = seq_srst || (out_closing && (out_valid || |out_open));
  // Stay busy in the cycle after an accept, which covers out_job_done
  assign out_idle = out_count == {(ADDR_WIDTH + 1) {1'b0}} && !out_valid && !out_closing &&
      !eq_closing && !out_accepted;

  assign axis_tvalid = out_valid;
  assign axis_tdata = out_entry[DATA_LSB+:64];
  assign axis_tkeep = out_entry[KEEP_LSB+:8];
  assign axis_tid = out_tid;
  assign axis_tuser = out_entry[USER_LSB+:16];
  // Hold TLAST low without a beat, because the entry register has no reset
  assign axis_tlast = out_valid && out_last;

endmodule

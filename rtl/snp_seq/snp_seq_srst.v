// Sequencer soft reset

module snp_seq_srst #(
    parameter COPIES = 13
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              csr_srst_req,
    output wire [COPIES-1:0] seq_srst_copy,
    output wire              seq_srst_first,
    output wire              seq_srst_busy
);

  localparam [2:0] SEQ_SRST_IDLE = 3'd0;
  localparam [2:0] SEQ_SRST_OPEN = 3'd1;
  localparam [2:0] SEQ_SRST_FIRST = 3'd2;
  localparam [2:0] SEQ_SRST_SECOND = 3'd3;
  localparam [2:0] SEQ_SRST_CLOSE = 3'd4;

  reg [2:0] seq_srst_state;
  (* keep = 1 *) reg [COPIES-1:0] seq_srst_copy_q;

  // Step from the request through two reset cycles, gates open around them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_srst_state <= SEQ_SRST_IDLE;
    end else begin
      case (seq_srst_state)
        SEQ_SRST_IDLE: begin
          if (csr_srst_req) begin
            seq_srst_state <= SEQ_SRST_OPEN;
          end
        end
        SEQ_SRST_OPEN: seq_srst_state <= SEQ_SRST_FIRST;
        SEQ_SRST_FIRST: seq_srst_state <= SEQ_SRST_SECOND;
        SEQ_SRST_SECOND: seq_srst_state <= SEQ_SRST_CLOSE;
        default: seq_srst_state <= SEQ_SRST_IDLE;
      endcase
    end
  end

  assign seq_srst_first = seq_srst_state == SEQ_SRST_FIRST;
  assign seq_srst_busy  = seq_srst_state != SEQ_SRST_IDLE;

  // Register one copy per unit and per part of snp_seq, each set in FIRST and
  // SECOND, so that no copy drives more than one unit. The keep attribute
  // stops synthesis from merging the copies back into one.
  wire seq_srst_next = seq_srst_state == SEQ_SRST_OPEN || seq_srst_state == SEQ_SRST_FIRST;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_srst_copy_q <= {COPIES{1'b0}};
    end else begin
      seq_srst_copy_q <= {COPIES{seq_srst_next}};
    end
  end

  assign seq_srst_copy = seq_srst_copy_q;

endmodule

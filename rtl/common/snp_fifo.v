// First-word fall-through FIFO

module snp_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter COUNT_WIDTH = 3
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   test_en,
    input  wire                   clr,
    input  wire                   push,
    input  wire [      WIDTH-1:0] push_data,
    output wire                   full,
    input  wire                   pop,
    output wire [      WIDTH-1:0] pop_data,
    output wire                   empty,
    output wire [COUNT_WIDTH-1:0] count
);

  localparam integer POINTER_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam [31:0] LAST_ENTRY = DEPTH - 1;
  localparam [31:0] FULL_COUNT = DEPTH;
  localparam [POINTER_WIDTH-1:0] POINTER_LAST = LAST_ENTRY[POINTER_WIDTH-1:0];
  localparam [POINTER_WIDTH-1:0] POINTER_ONE = 1;
  localparam [COUNT_WIDTH-1:0] COUNT_FULL = FULL_COUNT[COUNT_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] COUNT_ONE = 1;

  wire [        WIDTH-1:0] storage                     [0:DEPTH-1];
  wire [        DEPTH-1:0] word_gate_en;
  reg  [POINTER_WIDTH-1:0] write_pointer;
  reg  [POINTER_WIDTH-1:0] read_pointer;
  reg  [  COUNT_WIDTH-1:0] count_q;

  // Drop a push when full and a pop when empty
  wire                     push_accept = push && !full;
  wire                     pop_accept = pop && !empty;

  // Advance the pointers and the count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= {POINTER_WIDTH{1'b0}};
      read_pointer  <= {POINTER_WIDTH{1'b0}};
      count_q       <= {COUNT_WIDTH{1'b0}};
    end else if (clr) begin
      write_pointer <= {POINTER_WIDTH{1'b0}};
      read_pointer  <= {POINTER_WIDTH{1'b0}};
      count_q       <= {COUNT_WIDTH{1'b0}};
    end else begin
      if (push_accept) begin
        write_pointer <= write_pointer == POINTER_LAST ? {POINTER_WIDTH{1'b0}} : write_pointer + POINTER_ONE;
      end
      if (pop_accept) begin
        read_pointer <= read_pointer == POINTER_LAST ? {POINTER_WIDTH{1'b0}} : read_pointer + POINTER_ONE;
      end
      if (push_accept && !pop_accept) begin
        count_q <= count_q + COUNT_ONE;
      end else if (pop_accept && !push_accept) begin
        count_q <= count_q - COUNT_ONE;
      end
    end
  end

  // Store the pushed word, clocking only the word written
  genvar word;
  generate
    for (word = 0; word < DEPTH; word = word + 1) begin : g_word
      wire             word_clk;
      reg  [WIDTH-1:0] word_data;

      assign word_gate_en[word] = push_accept && write_pointer == word;

      snp_clk_gate u_gate_word (
          .clk    (clk),
          .en     (word_gate_en[word]),
          .test_en(test_en),
          .gclk   (word_clk)
      );

      // Keep the write enable, because the proofs pass the clock through the gate
      always @(posedge word_clk) begin
        if (word_gate_en[word]) begin
          word_data <= push_data;
        end
      end

      assign storage[word] = word_data;
    end
  endgenerate

  assign full = count_q == COUNT_FULL;
  assign empty = count_q == {COUNT_WIDTH{1'b0}};
  assign count = count_q;
  assign pop_data = storage[read_pointer];

endmodule

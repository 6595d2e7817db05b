// Gated delay line

module snp_eq_line #(
    parameter WIDTH      = 32,
    parameter DEPTH      = 12,
    parameter ADDR_WIDTH = 4,
    parameter TAPS       = 1
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  test_en,
    input  wire                  seq_srst,
    input  wire                  line_write,
    input  wire [     WIDTH-1:0] line_write_data,
    input  wire [      TAPS-1:0] line_read,
    input  wire [      TAPS-1:0] line_tap_clk,
    output wire [TAPS*WIDTH-1:0] line_read_data
);

  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [ADDR_WIDTH-1:0] LAST_ADDR = LAST_INDEX[ADDR_WIDTH-1:0];

  // Pointers
  reg  [     ADDR_WIDTH-1:0] line_write_pointer;
  reg  [TAPS*ADDR_WIDTH-1:0] line_read_pointer;
  wire [    DEPTH*WIDTH-1:0] line_words;

  always @(posedge clk or negedge rst_n) begin : step_pointers
    integer tap;
    if (!rst_n) begin
      line_write_pointer <= {ADDR_WIDTH{1'b0}};
      line_read_pointer  <= {TAPS * ADDR_WIDTH{1'b0}};
    end else if (seq_srst) begin
      line_write_pointer <= {ADDR_WIDTH{1'b0}};
      line_read_pointer  <= {TAPS * ADDR_WIDTH{1'b0}};
    end else begin
      if (line_write) begin
        line_write_pointer <= line_write_pointer == LAST_ADDR ? {ADDR_WIDTH{1'b0}} :
            line_write_pointer + 1'b1;
      end
      for (tap = 0; tap < TAPS; tap = tap + 1) begin
        if (line_read[tap]) begin
          line_read_pointer[tap*ADDR_WIDTH+:ADDR_WIDTH] <=
              line_read_pointer[tap*ADDR_WIDTH+:ADDR_WIDTH] == LAST_ADDR ? {ADDR_WIDTH{1'b0}} :
              line_read_pointer[tap*ADDR_WIDTH+:ADDR_WIDTH] + 1'b1;
        end
      end
    end
  end

  // Words, each clocked only when it is written
  genvar word;
  genvar tap;
  generate
    for (word = 0; word < DEPTH; word = word + 1) begin : g_word
      wire             line_word_load = line_write && line_write_pointer == word;
      wire             line_word_clk;
      reg  [WIDTH-1:0] line_word;

      snp_clk_gate u_gate_word (
          .clk    (clk),
          .en     (line_word_load),
          .test_en(test_en),
          .gclk   (line_word_clk)
      );

      always @(posedge line_word_clk) begin
        line_word <= line_write_data;
      end

      assign line_words[word*WIDTH+:WIDTH] = line_word;
    end

    // Register each tap from its own pointer, one stage ahead of its use, so
    // that the word select does not sit in front of a multiplier
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
      wire    [ADDR_WIDTH-1:0] line_tap_pointer = line_read_pointer[tap*ADDR_WIDTH+:ADDR_WIDTH];
      reg     [     WIDTH-1:0] line_tap_word;
      reg     [     WIDTH-1:0] line_tap_data;
      integer                  read_index;

      always @(*) begin
        line_tap_word = {WIDTH{1'b0}};
        for (read_index = 0; read_index < DEPTH; read_index = read_index + 1) begin
          if (line_tap_pointer == read_index[ADDR_WIDTH-1:0]) begin
            line_tap_word = line_words[read_index*WIDTH+:WIDTH];
          end
        end
      end

      always @(posedge line_tap_clk[tap]) begin
        line_tap_data <= line_tap_word;
      end

      assign line_read_data[tap*WIDTH+:WIDTH] = line_tap_data;
    end
  endgenerate

endmodule

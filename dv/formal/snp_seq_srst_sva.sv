// Soft reset delivery checkers

module snp_seq_srst_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        csr_srst_req,
    input logic [12:0] seq_srst_copy,
    input logic        seq_srst,
    input logic        seq_srst_fe,
    input logic        seq_srst_fft,
    input logic        seq_srst_grid,
    input logic        seq_srst_rs,
    input logic        seq_srst_chest,
    input logic        seq_srst_eq,
    input logic        seq_srst_pss,
    input logic        seq_srst_sss,
    input logic        seq_srst_trk,
    input logic        seq_gate_fe,
    input logic        seq_gate_fft,
    input logic        seq_gate_buf,
    input logic        seq_gate_grid,
    input logic        seq_gate_rs,
    input logic        seq_gate_chest,
    input logic        seq_gate_eq,
    input logic        seq_gate_csr,
    input logic        seq_gate_pss,
    input logic        seq_gate_sss,
    input logic        seq_gate_trk,
    input logic        seq_gate_core
);

  // A request is taken when the last one has finished, four cycles on
  localparam logic [2:0] AGE_IDLE = 3'd5;
  localparam logic [2:0] AGE_MAX = 3'd7;

  logic [2:0] age;
  logic       window;
  logic       copies_high;
  logic       copies_low;
  logic       all_open;

  // Count cycles since the request that started the soft reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= AGE_MAX;
    end else if (csr_srst_req && age >= AGE_IDLE) begin
      age <= 3'd1;
    end else if (age != AGE_MAX) begin
      age <= age + 3'd1;
    end
  end

  // Each unit's copy with the gate of that unit
  assign all_open = seq_gate_fe && seq_gate_fft && seq_gate_buf && seq_gate_grid && seq_gate_rs &&
      seq_gate_chest && seq_gate_eq && seq_gate_csr && seq_gate_pss && seq_gate_sss &&
      seq_gate_trk && seq_gate_core;
  assign copies_high = seq_srst_copy == 13'h1FFF && seq_srst && seq_srst_fe && seq_srst_fft &&
      seq_srst_grid && seq_srst_rs && seq_srst_chest && seq_srst_eq && seq_srst_pss &&
      seq_srst_sss && seq_srst_trk;
  assign copies_low = seq_srst_copy == 13'd0 && !seq_srst && !seq_srst_fe && !seq_srst_fft &&
      !seq_srst_grid && !seq_srst_rs && !seq_srst_chest && !seq_srst_eq && !seq_srst_pss &&
      !seq_srst_sss && !seq_srst_trk;
  assign window = age == 3'd2 || age == 3'd3;

`ifdef FORMAL
  a_srst_delivered :
  assert property (@(posedge clk) !rst_n || !window || copies_high && all_open);

  a_srst_only_in_window :
  assert property (@(posedge clk) !rst_n || window || copies_low);

  a_srst_gates_around :
  assert property (@(posedge clk) !rst_n || !(age == 3'd1 || age == 3'd4) || all_open);
`else
  a_srst_delivered :
  assert property (@(posedge clk) disable iff (!rst_n) window |-> copies_high && all_open)
  else $error("snp_seq: soft reset copy low or its gate closed 2 or 3 cycles after the request");

  a_srst_only_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) !window |-> copies_low)
  else $error("snp_seq: soft reset copy high outside its two cycles");

  a_srst_gates_around :
  assert property (@(posedge clk) disable iff (!rst_n) age == 3'd1 || age == 3'd4 |-> all_open)
  else $error("snp_seq: a gate closed in the cycle before or after the soft reset copies");
`endif

endmodule

// Two-state cell primitives for the Verilator netlist replay

// The replay in Verilator runs these in place of the PDK user-defined primitives,
// which it evaluates with blocking updates, so that a flop behind a clock gate
// would see its data change in the same edge. Each keeps the port order of
// the primitive it replaces. The notifier and X-handling inputs are unused,
// because the replay has no timing checks and no X.

module ihp_dff (
    output reg q,
    input      v,
    input      clk,
    input      d,
    input      xcr
);
  always @(posedge clk) q <= d;
endmodule

module ihp_dff_r (
    output reg q,
    input      v,
    input      clk,
    input      d,
    input      r,
    input      xcr
);
  always @(posedge clk or posedge r) begin
    if (r) q <= 1'b0;
    else q <= d;
  end
endmodule

module ihp_dff_s (
    output reg q,
    input      v,
    input      clk,
    input      d,
    input      s,
    input      xcr
);
  always @(posedge clk or posedge s) begin
    if (s) q <= 1'b1;
    else q <= d;
  end
endmodule

module ihp_dff_sr_0 (
    output reg q,
    input      v,
    input      clk,
    input      d,
    input      s,
    input      r,
    input      xcr
);
  always @(posedge clk or posedge s or posedge r) begin
    if (r) q <= 1'b0;
    else if (s) q <= 1'b1;
    else q <= d;
  end
endmodule

module ihp_dff_sr_1 (
    output reg q,
    input      v,
    input      clk,
    input      d,
    input      s,
    input      r,
    input      xcr
);
  always @(posedge clk or posedge s or posedge r) begin
    if (s) q <= 1'b1;
    else if (r) q <= 1'b0;
    else q <= d;
  end
endmodule

module ihp_latch (
    output reg q,
    input      v,
    input      clk,
    input      d
);
  always @* begin
    if (clk) q = d;
  end
endmodule

module ihp_latch_r (
    output reg q,
    input      v,
    input      clk,
    input      d,
    input      r
);
  always @* begin
    if (r) q = 1'b0;
    else if (clk) q = d;
  end
endmodule

module ihp_latch_s (
    output reg q,
    input      v,
    input      clk,
    input      d,
    input      s
);
  always @* begin
    if (s) q = 1'b1;
    else if (clk) q = d;
  end
endmodule

module ihp_latch_sr_0 (
    output reg q,
    input      v,
    input      clk,
    input      d,
    input      s,
    input      r
);
  always @* begin
    if (r) q = 1'b0;
    else if (s) q = 1'b1;
    else if (clk) q = d;
  end
endmodule

module ihp_latch_sr_1 (
    output reg q,
    input      v,
    input      clk,
    input      d,
    input      s,
    input      r
);
  always @* begin
    if (s) q = 1'b1;
    else if (r) q = 1'b0;
    else if (clk) q = d;
  end
endmodule

module ihp_mux2 (
    output z,
    input  a,
    input  b,
    input  s
);
  assign z = s ? b : a;
endmodule

module ihp_mux4 (
    output z,
    input  a,
    input  b,
    input  c,
    input  d,
    input  s0,
    input  s1
);
  assign z = s1 ? (s0 ? d : c) : (s0 ? b : a);
endmodule

module ihp_mux8 (
    output z,
    input  a,
    input  b,
    input  c,
    input  d,
    input  e,
    input  f,
    input  g,
    input  h,
    input  s0,
    input  s1,
    input  s2
);
  assign z = s2 ? (s1 ? (s0 ? h : g) : (s0 ? f : e)) : (s1 ? (s0 ? d : c) : (s0 ? b : a));
endmodule

// Replay of a recorded top-level test on the netlist

`timescale 1ns / 1ps

module tb_gl_replay;

  localparam real HALF_PERIOD = 6.510;
  localparam real SAMPLE_BEFORE_EDGE = 0.5;
  localparam integer FIELDS = 26;
  localparam integer PROGRESS_EVERY = 1000;
  localparam integer REPORT_LIMIT = 20;

  reg         clk = 1'b0;
  reg         rst_n;
  reg         test_en;
  reg         trx_strobe;
  reg  [11:0] trx_a0_i;
  reg  [11:0] trx_a0_q;
  reg  [11:0] trx_a1_i;
  reg  [11:0] trx_a1_q;
  wire [ 4:0] trx_gain;
  reg         apb_psel;
  reg         apb_penable;
  reg         apb_pwrite;
  reg  [11:0] apb_paddr;
  reg  [31:0] apb_pwdata;
  reg  [ 3:0] apb_pstrb;
  reg  [ 2:0] apb_pprot;
  wire [31:0] apb_prdata;
  wire        apb_pready;
  wire        apb_pslverr;
  wire        axis_tvalid;
  reg         axis_tready;
  wire [63:0] axis_tdata;
  wire [ 7:0] axis_tkeep;
  wire [ 3:0] axis_tid;
  wire [15:0] axis_tuser;
  wire        axis_tlast;
  wire        irq;

  // Recorded line
  reg         in_rst_n;
  reg         in_test_en;
  reg         in_strobe;
  reg  [11:0] in_a0_i;
  reg  [11:0] in_a0_q;
  reg  [11:0] in_a1_i;
  reg  [11:0] in_a1_q;
  reg         in_psel;
  reg         in_penable;
  reg         in_pwrite;
  reg  [11:0] in_paddr;
  reg  [31:0] in_pwdata;
  reg  [ 3:0] in_pstrb;
  reg  [ 2:0] in_pprot;
  reg         in_tready;
  reg  [ 4:0] out_gain;
  reg  [31:0] out_prdata;
  reg         out_pready;
  reg         out_pslverr;
  reg         out_tvalid;
  reg  [63:0] out_tdata;
  reg  [ 7:0] out_tkeep;
  reg  [ 3:0] out_tid;
  reg  [15:0] out_tuser;
  reg         out_tlast;
  reg         out_irq;

  reg  [8*256-1:0] path;
  integer     handle;
  integer     status;
  integer     cycle = 0;
  integer     limit;
  integer     compared = 0;
  integer     first_compared = -1;
  integer     mismatches = 0;
  integer     reads = 0;
  integer     beats = 0;
  reg         started = 1'b0;

  always #HALF_PERIOD clk = ~clk;

  snp_top u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_en    (test_en),
      .trx_strobe (trx_strobe),
      .trx_a0_i   (trx_a0_i),
      .trx_a0_q   (trx_a0_q),
      .trx_a1_i   (trx_a1_i),
      .trx_a1_q   (trx_a1_q),
      .trx_gain   (trx_gain),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .axis_tvalid(axis_tvalid),
      .axis_tready(axis_tready),
      .axis_tdata (axis_tdata),
      .axis_tkeep (axis_tkeep),
      .axis_tid   (axis_tid),
      .axis_tuser (axis_tuser),
      .axis_tlast (axis_tlast),
      .irq        (irq)
  );

  // Compare one output with the RTL run
  task compare;
    input [8*16-1:0] name;
    input [63:0] value;
    input [63:0] expected;
    begin
      if (value !== expected) begin
        mismatches = mismatches + 1;
        if (mismatches <= REPORT_LIMIT) begin
          $display("FAIL cycle %0d: %0s is %h, the RTL run had %h", cycle, name, value, expected);
        end
      end
    end
  endtask

  // Print the verdict and stop
  task finish_replay;
    begin
      if (mismatches == 0 && compared > 0) begin
        $display("gl replay: PASS, %0d cycles compared from cycle %0d, %0d reads, %0d beats",
                 compared, first_compared, reads, beats);
      end else begin
        $display("gl replay: FAIL, %0d mismatches in %0d compared cycles", mismatches, compared);
      end
      $fclose(handle);
      $finish;
    end
  endtask

  initial begin
    if (!$value$plusargs("ports=%s", path)) begin
      $display("FAIL: no +ports file");
      $finish;
    end
    if (!$value$plusargs("cycles=%d", limit)) limit = 0;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("FAIL: cannot open %0s", path);
      $finish;
    end
    $display("gl replay: ports from %0s, %0d cycles at most", path, limit);

    while (limit == 0 || cycle < limit) begin
      @(negedge clk);
      status = $fscanf(handle, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
                       in_rst_n, in_test_en, in_strobe, in_a0_i, in_a0_q, in_a1_i, in_a1_q,
                       in_psel, in_penable, in_pwrite, in_paddr, in_pwdata, in_pstrb, in_pprot,
                       in_tready, out_gain, out_prdata, out_pready, out_pslverr, out_tvalid,
                       out_tdata, out_tkeep, out_tid, out_tuser, out_tlast, out_irq);
      if (status != FIELDS) begin
        if (!$feof(handle)) begin
          $display("FAIL cycle %0d: unreadable line, %0d fields", cycle, status);
          mismatches = mismatches + 1;
        end
        finish_replay;
      end

      // Drive the recorded inputs
      rst_n       = in_rst_n;
      test_en     = in_test_en;
      trx_strobe  = in_strobe;
      trx_a0_i    = in_a0_i;
      trx_a0_q    = in_a0_q;
      trx_a1_i    = in_a1_i;
      trx_a1_q    = in_a1_q;
      apb_psel    = in_psel;
      apb_penable = in_penable;
      apb_pwrite  = in_pwrite;
      apb_paddr   = in_paddr;
      apb_pwdata  = in_pwdata;
      apb_pstrb   = in_pstrb;
      apb_pprot   = in_pprot;
      axis_tready = in_tready;

      // Compare from the first reset, as the RTL run starts from random state
      #(HALF_PERIOD - SAMPLE_BEFORE_EDGE);
      if (in_rst_n === 1'b0) started = 1'b1;
      if (started) begin
        if (first_compared < 0) first_compared = cycle;
        compared = compared + 1;
        compare("trx_gain", trx_gain, out_gain);
        compare("apb_pready", apb_pready, out_pready);
        compare("apb_pslverr", apb_pslverr, out_pslverr);
        compare("axis_tvalid", axis_tvalid, out_tvalid);
        compare("irq", irq, out_irq);
        if (in_psel && in_penable && !in_pwrite && out_pready) begin
          reads = reads + 1;
          compare("apb_prdata", apb_prdata, out_prdata);
        end
        // The reset check covers axis_tlast between beats
        if (out_tvalid) begin
          beats = beats + 1;
          compare("axis_tlast", axis_tlast, out_tlast);
          compare("axis_tdata", axis_tdata, out_tdata);
          compare("axis_tkeep", axis_tkeep, out_tkeep);
          compare("axis_tid", axis_tid, out_tid);
          compare("axis_tuser", axis_tuser, out_tuser);
        end
      end
      cycle = cycle + 1;
      if (cycle % PROGRESS_EVERY == 0) begin
        $display("gl replay: cycle %0d, %0d mismatches", cycle, mismatches);
      end
    end
    finish_replay;
  end

endmodule

// Gate-level reset check of snp_top

`timescale 1ns / 1ps

module tb_gl_top;

  localparam real HALF_PERIOD = 6.510;
  localparam real SAMPLE_BEFORE_EDGE = 0.5;
  localparam integer STROBE_PERIOD = 10;
  localparam integer APB_TIMEOUT = 64;
  localparam integer PROGRESS_EVERY = 250;
  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_VERSION = 12'h004;
  localparam [11:0] REG_CTRL = 12'h008;
  localparam [11:0] REG_STATUS = 12'h00C;
  localparam [11:0] REG_IRQ_STATUS = 12'h010;
  localparam [11:0] REG_QUEUE_STATUS = 12'h018;
  localparam [31:0] ID_VALUE = 32'h534E_5052;
  localparam [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam integer FIELDS = 26;
  localparam integer REPLAY_REPORT_LIMIT = 20;

  // Inputs other than clock and reset start at X
  reg                 clk = 1'b0;
  reg                 rst_n = 1'b0;
  reg                 test_en;
  reg                 trx_strobe;
  reg     [     11:0] trx_a0_i;
  reg     [     11:0] trx_a0_q;
  reg     [     11:0] trx_a1_i;
  reg     [     11:0] trx_a1_q;
  wire    [      4:0] trx_gain;
  reg                 apb_psel;
  reg                 apb_penable;
  reg                 apb_pwrite;
  reg     [     11:0] apb_paddr;
  reg     [     31:0] apb_pwdata;
  reg     [      3:0] apb_pstrb;
  reg     [      2:0] apb_pprot;
  wire    [     31:0] apb_prdata;
  wire                apb_pready;
  wire                apb_pslverr;
  wire                axis_tvalid;
  reg                 axis_tready;
  wire    [     63:0] axis_tdata;
  wire    [      7:0] axis_tkeep;
  wire    [      3:0] axis_tid;
  wire    [     15:0] axis_tuser;
  wire                axis_tlast;
  wire                irq;

  integer             cycles;
  reg                 trace;
  reg                 checking = 1'b0;
  integer             reset_cycles;
  reg                 strobes_on = 1'b0;
  integer             strobe_count = 0;
  reg     [     31:0] read_data;
  reg                 read_error;

  // Recorded line
  reg                 in_rst_n;
  reg                 in_test_en;
  reg                 in_strobe;
  reg     [     11:0] in_a0_i;
  reg     [     11:0] in_a0_q;
  reg     [     11:0] in_a1_i;
  reg     [     11:0] in_a1_q;
  reg                 in_psel;
  reg                 in_penable;
  reg                 in_pwrite;
  reg     [     11:0] in_paddr;
  reg     [     31:0] in_pwdata;
  reg     [      3:0] in_pstrb;
  reg     [      2:0] in_pprot;
  reg                 in_tready;
  reg     [      4:0] out_gain;
  reg     [     31:0] out_prdata;
  reg                 out_pready;
  reg                 out_pslverr;
  reg                 out_tvalid;
  reg     [     63:0] out_tdata;
  reg     [      7:0] out_tkeep;
  reg     [      3:0] out_tid;
  reg     [     15:0] out_tuser;
  reg                 out_tlast;
  reg                 out_irq;

  reg     [8*256-1:0] ports_path;
  integer             handle;
  integer             status;
  integer             replayed = 0;
  integer             compared = 0;
  integer             first_compared = -1;
  integer             mismatches = 0;
  integer             reads = 0;
  integer             beats = 0;
  reg                 started = 1'b0;

  `include "tb_gl_check.vh"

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

  // Count cycles
  always @(posedge clk) begin
    gl_cycle = gl_cycle + 1;
    if (checking && gl_cycle % PROGRESS_EVERY == 0) begin
      $display("gl reset: cycle %0d, %0d failed checks", gl_cycle, gl_errors);
    end
  end

  // Check the control outputs just before each rising edge
  always @(negedge clk) begin
    #(HALF_PERIOD - SAMPLE_BEFORE_EDGE);
    if (checking) check_outputs;
  end

  // Control outputs known, beat fields with their valid, reset values in reset
  task check_outputs;
    begin
      if (trace)
        $display(
            "trace %0d: %h %b %b %h %b %h %h %h %h %b %b",
            gl_cycle,
            trx_gain,
            apb_pready,
            apb_pslverr,
            apb_prdata,
            axis_tvalid,
            axis_tdata,
            axis_tkeep,
            axis_tid,
            axis_tuser,
            axis_tlast,
            irq
        );
      check_known(0, "trx_gain", trx_gain, 5);
      check_known(1, "apb_pready", apb_pready, 1);
      check_known(2, "apb_pslverr", apb_pslverr, 1);
      check_known(3, "axis_tvalid", axis_tvalid, 1);
      check_known(4, "axis_tlast", axis_tlast, 1);
      check_known(5, "irq", irq, 1);

      // Beat fields are valid with axis_tvalid only
      if (axis_tvalid === 1'b1) begin
        check_known(6, "axis_tdata", axis_tdata, 64);
        check_known(7, "axis_tkeep", axis_tkeep, 8);
        check_known(8, "axis_tid", axis_tid, 4);
        check_known(9, "axis_tuser", axis_tuser, 16);
      end

      // Hold the reset values while rst_n is low
      if (rst_n === 1'b0) begin
        check_value(10, "axis_tvalid in reset", axis_tvalid, 0, 1);
        check_value(11, "apb_pready in reset", apb_pready, 0, 1);
        check_value(12, "apb_pslverr in reset", apb_pslverr, 0, 1);
        check_value(13, "irq in reset", irq, 0, 1);
        check_value(14, "trx_gain in reset", trx_gain, 0, 5);
      end
    end
  endtask

  // Strobe zero samples every tenth cycle
  always @(negedge clk) begin
    if (strobes_on) begin
      strobe_count = (strobe_count + 1) % STROBE_PERIOD;
      trx_strobe <= (strobe_count == 0);
    end
  end

  // Read one register with one APB transfer
  task apb_read;
    input [11:0] address;
    output [31:0] data;
    output error;
    integer waited;
    begin
      @(negedge clk);
      apb_psel <= 1'b1;
      apb_penable <= 1'b0;
      apb_pwrite <= 1'b0;
      apb_paddr <= address;
      @(negedge clk);
      apb_penable <= 1'b1;
      waited = 0;
      #(HALF_PERIOD - SAMPLE_BEFORE_EDGE);
      while (apb_pready !== 1'b1 && waited < APB_TIMEOUT) begin
        @(negedge clk);
        #(HALF_PERIOD - SAMPLE_BEFORE_EDGE);
        waited = waited + 1;
      end
      data  = apb_prdata;
      error = apb_pslverr;
      if (apb_pready !== 1'b1) begin
        $display("FAIL cycle %0d: no apb_pready within %0d cycles at 0x%03h", gl_cycle,
                 APB_TIMEOUT, address);
        gl_errors = gl_errors + 1;
        finish_check;
      end
      check_known(15, "apb_prdata", data, 32);
      check_value(16, "apb_pslverr on read", error, 0, 1);
      $display("gl reset: cycle %0d, read 0x%03h = 0x%08h after %0d wait states", gl_cycle,
               address, data, waited);
      @(negedge clk);
      apb_psel <= 1'b0;
      apb_penable <= 1'b0;
      apb_paddr <= 12'h000;
    end
  endtask

  // Read the identity and the status registers
  task read_registers;
    begin
      apb_read(REG_ID, read_data, read_error);
      check_value(17, "ID", read_data, ID_VALUE, 32);
      apb_read(REG_VERSION, read_data, read_error);
      check_value(18, "VERSION", read_data, VERSION_VALUE, 32);
      apb_read(REG_CTRL, read_data, read_error);
      apb_read(REG_STATUS, read_data, read_error);
      apb_read(REG_IRQ_STATUS, read_data, read_error);
      apb_read(REG_QUEUE_STATUS, read_data, read_error);
    end
  endtask

  // Compare one output with the RTL run
  task compare;
    input [8*16-1:0] name;
    input [63:0] value;
    input [63:0] expected;
    begin
      if (value !== expected) begin
        mismatches = mismatches + 1;
        if (mismatches <= REPLAY_REPORT_LIMIT) begin
          $display("FAIL cycle %0d: %0s is %h, the RTL run had %h", replayed, name, value,
                   expected);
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

  // Drive the inputs of a recorded RTL run and compare the outputs
  task replay;
    begin
      handle = $fopen(ports_path, "r");
      if (handle == 0) begin
        $display("FAIL: cannot open %0s", ports_path);
        $finish;
      end
      $display("gl replay: ports from %0s, %0d cycles at most", ports_path, cycles);

      while (cycles == 0 || replayed < cycles) begin
        @(negedge clk);
        status = $fscanf(
            handle,
            "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
            in_rst_n,
            in_test_en,
            in_strobe,
            in_a0_i,
            in_a0_q,
            in_a1_i,
            in_a1_q,
            in_psel,
            in_penable,
            in_pwrite,
            in_paddr,
            in_pwdata,
            in_pstrb,
            in_pprot,
            in_tready,
            out_gain,
            out_prdata,
            out_pready,
            out_pslverr,
            out_tvalid,
            out_tdata,
            out_tkeep,
            out_tid,
            out_tuser,
            out_tlast,
            out_irq
        );
        if (status != FIELDS) begin
          if (!$feof(handle)) begin
            $display("FAIL cycle %0d: unreadable line, %0d fields", replayed, status);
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
          if (first_compared < 0) first_compared = replayed;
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
        replayed = replayed + 1;
        if (replayed % PROGRESS_EVERY == 0) begin
          $display("gl replay: cycle %0d, %0d mismatches", replayed, mismatches);
        end
      end
      finish_replay;
    end
  endtask

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 1000;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 8;
    trace = $test$plusargs("trace");
    if ($value$plusargs("ports=%s", ports_path)) replay;
    checking = 1'b1;
    $display("gl reset: snp_top, %0d reset cycles with X inputs, %0d cycles in all", reset_cycles,
             cycles);

    // Hold reset with every input at X
    repeat (reset_cycles) @(negedge clk);

    // Release reset and drive the idle bus values
    test_en     <= 1'b0;
    trx_strobe  <= 1'b0;
    trx_a0_i    <= 12'd0;
    trx_a0_q    <= 12'd0;
    trx_a1_i    <= 12'd0;
    trx_a1_q    <= 12'd0;
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b0;
    apb_paddr   <= 12'h000;
    apb_pwdata  <= 32'd0;
    apb_pstrb   <= 4'd0;
    apb_pprot   <= 3'd0;
    axis_tready <= 1'b1;
    rst_n       <= 1'b1;
    $display("gl reset: rst_n released at cycle %0d", gl_cycle);

    // Start the sample strobes
    repeat (20) @(negedge clk);
    strobes_on = 1'b1;
    $display("gl reset: strobes started at cycle %0d", gl_cycle);

    // Read registers early and at the end
    repeat (20) @(negedge clk);
    read_registers;
    while (gl_cycle < cycles) @(negedge clk);
    read_registers;
    finish_check;
  end

endmodule

// Gating equivalence

  int         trace_file = 0;
  bit         trace_quiet = 0;
  bit         trace_access_quiet = 0;
  logic       trace_irq = 1'b0;
  logic [4:0] trace_gain = 5'd0;

  // Port trace: beats, IRQ and gain edges, completed APB accesses
  always @(posedge clk) begin
    if (trace_file != 0) begin
      if (axis_bus.tvalid === 1'b1 && axis_bus.tready === 1'b1)
        $fdisplay(
            trace_file,
            "B %0d %016h %02h %0h %04h %0b",
            cycle,
            axis_bus.tdata,
            axis_bus.tkeep,
            axis_bus.tid,
            axis_bus.tuser,
            axis_bus.tlast
        );
      if (irq !== trace_irq) $fdisplay(trace_file, "I %0d %b", cycle, irq);
      if (trx_bus.gain !== trace_gain) $fdisplay(trace_file, "G %0d %0d", cycle, trx_bus.gain);
      if (apb_bus.psel === 1'b1 && apb_bus.penable !== 1'b1) trace_access_quiet = trace_quiet;
      if (apb_bus.psel === 1'b1 && apb_bus.penable === 1'b1 && apb_bus.pready === 1'b1
          && !trace_access_quiet)
        $fdisplay(
            trace_file,
            "%s %0d %03h %08h %b",
            apb_bus.pwrite ? "W" : "R",
            cycle,
            apb_bus.paddr,
            apb_bus.pwrite ? apb_bus.pwdata : apb_bus.prdata,
            apb_bus.pslverr
        );
      trace_irq  = irq;
      trace_gain = trx_bus.gain;
    end
  end

  // Open the trace and run the reference with gating cleared
  task automatic equiv_start();
    string path;
    string command;
    int    status;
    if ($value$plusargs("trace=%s", path)) trace_file = $fopen(path, "w");
    if (!$test$plusargs("gate_equiv")) return;
    if (trace_file == 0) begin
      trace_file = $fopen("trace.txt", "w");
      if (trace_file == 0) fail("equiv: cannot open trace.txt");
    end

    // The script reads the arguments of this process, so the reference repeats them
    command = $sformatf("python3 %s/dv/tb/top/gate_equiv.py reference $PPID reference", root);
    note($sformatf("equiv: reference run with GATE_CFG 0: %s", command));
    status = $system(command);
    if (status != 0) fail($sformatf("equiv: reference run failed (status %0d)", status));
    else note("equiv: reference run passed");
  endtask

  // Compare this run's trace with the reference
  task automatic equiv_finish();
    string mode;
    string command;
    int    status;
    if (trace_file == 0) return;
    $fclose(trace_file);
    trace_file = 0;
    if (!$test$plusargs("gate_equiv")) return;
    mode = "";
    if ($test$plusargs("equiv_apb_order")) mode = " --apb-order";
    if ($test$plusargs("equiv_untimed")) mode = " --untimed";
    command = $sformatf(
        "python3 %s/dv/tb/top/gate_equiv.py compare reference/trace.txt trace.txt%s", root, mode);
    note($sformatf("equiv: %s", command));
    status = $system(command);
    if (status != 0) fail("equiv: gated run differs from the reference at the ports");
    else note("equiv: beats, IRQ, gain and register reads equal the reference");
  endtask

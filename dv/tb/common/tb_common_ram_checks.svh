// RAM wrapper bench checks

  // The including bench defines KIND, u_dut, drive_idle, drive_write and drive_read
  localparam bit ON_MACROS = tb_common_pkg::MACRO_VIEW && MACROS > 0;
  localparam bit CONTENTS_LOST = !ON_MACROS;

  logic  [WIDTH-1:0] model          [DEPTH];
  logic  [WIDTH-1:0] known          [DEPTH];
  logic  [WIDTH-1:0] expected_rdata = '0;
  logic  [WIDTH-1:0] expected_known = '0;
  string             label;
  string             prefix;
  int                errors = 0;
  int                reads = 0;
  int                writes = 0;

  // Check that the wrapper uses the macros where expected
  initial begin
    label  = $sformatf("%s %0dx%0d", KIND, DEPTH, WIDTH);
    prefix = $sformatf("%m.u_dut.");
    if (tb_common_pkg::wrong_macro_use(label, u_dut.USE_MACRO, ON_MACROS)) errors++;
  end

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'(tb_common_pkg::random_bits(WIDTH));
  endfunction

  // Compare read data on the bits known to be written
  function automatic void check_read(string port, int address, logic [WIDTH-1:0] data);
    if (((data ^ expected_rdata) & expected_known) != '0) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR [%s] address %0d: %s %h, expected %h (known bits %h)", label, address,
                 port, data, expected_rdata, expected_known);
      end
    end
  endfunction

  // Count the macro models under this wrapper
  function automatic void check_macro_count();
    if (tb_common_pkg::wrong_macro_count(label, prefix, ON_MACROS ? MACROS : 0)) errors++;
  endfunction

  // Fill every word with known bits
  task automatic fill();
    for (int address = 0; address < DEPTH; address++) known[address] = '0;
    for (int address = 0; address < DEPTH; address++) drive_write(address, '1, random_word());
  endtask

  // Sleep, checking that the macro clock stops and the read data holds,
  // then read every word back and count the words that kept their value
  task automatic sleep_and_read_back();
    logic [WIDTH-1:0] saved[DEPTH];
    logic [WIDTH-1:0] data;
    int kept;
    longint edges;

    saved = model;
    sleep = 1'b1;
    @(negedge clk);
    edges = tb_common_pkg::edges_under(prefix);
    repeat (5) drive_idle();
    if (tb_common_pkg::edges_under(prefix) != edges) begin
      errors++;
      $display("ERROR [%s] macro clock ran while asleep", label);
    end
    sleep = 1'b0;

    for (int address = 0; address < DEPTH; address++) known[address] = '0;
    expected_known = '0;
    kept = 0;
    for (int address = 0; address < DEPTH; address++) begin
      drive_read(address, data);
      if (data === saved[address]) kept++;
    end
    $display("[%s] %0d of %0d words unchanged after sleep", label, kept, DEPTH);
    if (CONTENTS_LOST && kept > DEPTH / 8) begin
      errors++;
      $display("ERROR [%s] contents survived sleep", label);
    end
  endtask

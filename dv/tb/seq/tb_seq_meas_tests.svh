// Measurement FIFO and search and tracking register tests

// Records as the FIFO should hold them, oldest first
logic [127:0] meas_model[$];
int meas_dropped = 0;

// Build a record whose words name the source and a sequence number
function automatic logic [127:0] make_record(int source, int number);
  /* verilator no_inline_task */
  logic [127:0] record;
  record[31:0]   = 32'h8000_0000 | (32'(source) << 28) | 32'(number);
  record[63:32]  = 32'($urandom);
  record[95:64]  = 32'($urandom);
  record[127:96] = 32'($urandom);
  return record;
endfunction

// Offer records from snp_sss, snp_trk or both in one cycle
task automatic offer_records(bit from_sss, bit from_trk, logic [127:0] sss_record,
                             logic [127:0] trk_record);
  @(negedge clk);
  sss_meas_valid <= from_sss;
  sss_meas_data  <= sss_record;
  trk_rec_valid  <= from_trk;
  trk_rec_data   <= trk_record;
  @(negedge clk);
  sss_meas_valid <= 1'b0;
  trk_rec_valid  <= 1'b0;
endtask

// Model the FIFO for one offered record
function automatic void model_record(logic [127:0] record);
  if (meas_model.size() < 32) meas_model.push_back(record);
  else if (meas_dropped < 255) meas_dropped++;
endfunction

// Read the oldest record and compare it with the model
task automatic check_pop(string what);
  logic [31:0] word[4];
  logic [127:0] expected;
  for (int w = 0; w < 4; w++) rd(MEAS0 + 12'(4 * w), word[w]);
  expected = meas_model.size() != 0 ? meas_model.pop_front() : '0;
  if ({word[3], word[2], word[1], word[0]} !== expected)
    fail($sformatf(
         "%s: record %h, expected %h", what, {word[3], word[2], word[1], word[0]}, expected));
endtask

task automatic check_meas_status(string what);
  check_rd(MEAS_STATUS, (32'(meas_dropped) << 8) | 32'(meas_model.size()), what);
endtask

// ---------------------------------------------------------------------------
task automatic test_meas_registers();
  logic [31:0] data;
  bit err;
  bit cleared = 0;

  $display("meas_registers: reset values");
  check_rd(SEARCH_CFG, 32'h0004_0030, "SEARCH_CFG");
  check_rd(SEARCH_PERIOD, 32'd153600, "SEARCH_PERIOD");
  check_rd(SEARCH_STATUS, 0, "SEARCH_STATUS");
  check_rd(TRK_CFG, 0, "TRK_CFG");
  check_rd(TRK_FREQ, 0, "TRK_FREQ");
  check_rd(TRK_SCO, 0, "TRK_SCO");
  check_rd(TRK_TIMING, 0, "TRK_TIMING");
  check_rd(MEAS_STATUS, 0, "MEAS_STATUS");
  for (int w = 0; w < 4; w++) check_rd(MEAS0 + 12'(4 * w), 0, "MEAS word when empty");
  if (cfg_search_threshold !== 8'h30 || cfg_search_margin !== 0 || cfg_search_bursts !== 4'd4 ||
      cfg_search_period !== 21'd153600)
    fail("search configuration nets differ from the reset values");

  $display("meas_registers: field masks");
  wr(SEARCH_CFG, 32'hFFFF_FFFF);
  check_rd(SEARCH_CFG, 32'h000F_FFFF, "SEARCH_CFG");
  wr(SEARCH_PERIOD, 32'hFFFF_FFFF);
  check_rd(SEARCH_PERIOD, 32'h001F_FFFF, "SEARCH_PERIOD");
  if (cfg_search_bursts !== 4'hF || cfg_search_period !== 21'h1F_FFFF)
    fail("search configuration nets do not follow the registers");
  wr(SEARCH_STATUS, 32'hFFFF_FFFF);
  check_rd(SEARCH_STATUS, 0, "SEARCH_STATUS after write");
  wr(MEAS_STATUS, 32'hFFFF_FFFF);
  check_rd(MEAS_STATUS, 0, "MEAS_STATUS after write");

  $display("meas_registers: TRK_CFG.CLEAR pulses and reads zero");
  fork
    begin
      wr(TRK_CFG, 32'hFFFF_FFFF);
    end
    begin
      repeat (8) begin
        @(posedge clk);
        if (csr_trk_clear) cleared = 1;
      end
    end
  join
  if (!cleared) fail("TRK_CFG.CLEAR write gave no clear pulse");
  check_rd(TRK_CFG, 32'hFFFF_FF1F, "TRK_CFG");
  if ({cfg_trk_freq, cfg_trk_sco, cfg_trk_timing, cfg_trk_ds_class, cfg_trk_record} !== 5'h1F ||
      cfg_trk_gains !== 24'hFF_FFFF)
    fail("tracking configuration nets do not follow TRK_CFG");
  cleared = 0;
  fork
    begin
      wr(TRK_CFG, 32'h0000_0001);
    end
    begin
      repeat (8) begin
        @(posedge clk);
        if (csr_trk_clear) cleared = 1;
      end
    end
  join
  if (cleared) fail("clear pulse without CLEAR written");

  $display("meas_registers: DRX registers, reset values and masks");
  check_rd(DRX_CFG, 32'h0, "DRX_CFG reset");
  check_rd(DRX_SLEEP, 32'h0, "DRX_SLEEP reset");
  check_rd(DRX_LEAD0, 32'h0, "DRX_LEAD0 reset");
  check_rd(DRX_LEAD1, 32'h0, "DRX_LEAD1 reset");
  check_rd(DRX_STATUS, 32'h0, "DRX_STATUS reset");
  check_rd(DRX_SLEPT, 32'h0, "DRX_SLEPT reset");
  wr(DRX_CFG, 32'hFFFF_FFFE);
  check_rd(DRX_CFG, 32'h0, "DRX_CFG bits outside ENABLE");
  wr(DRX_SLEEP, 32'hFFFF_FFFF);
  check_rd(DRX_SLEEP, 32'h00FF_FFFF, "DRX_SLEEP mask");
  wr(DRX_LEAD0, 32'h1234_5678);
  check_rd(DRX_LEAD0, 32'h1234_5678, "DRX_LEAD0");
  wr(DRX_LEAD1, 32'h9ABC_DEF0);
  check_rd(DRX_LEAD1, 32'h9ABC_DEF0, "DRX_LEAD1");
  apb(1, DRX_LEAD1, 32'h0000_0000, 4'b0100, data, err);
  check_rd(DRX_LEAD1, 32'h9A00_DEF0, "DRX_LEAD1 byte strobe");
  wr(DRX_STATUS, 32'hFFFF_FFFF);
  wr(DRX_SLEPT, 32'hFFFF_FFFF);
  check_rd(DRX_STATUS, 32'h0, "DRX_STATUS read-only");
  check_rd(DRX_SLEPT, 32'h0, "DRX_SLEPT read-only");
  wr(DRX_SLEEP, 32'h0);
  wr(DRX_LEAD0, 32'h0);
  wr(DRX_LEAD1, 32'h0);
  for (int a = 12'h0D0; a <= 12'h0DC; a += 4) begin
    rd(12'(a), data, 1);
    if (data !== 0) fail("unmapped register read not zero");
    wr(12'(a), 32'hFFFF_FFFF, 1);
  end
endtask

// ---------------------------------------------------------------------------
task automatic test_meas_fifo();
  logic [31:0] data;
  logic [127:0] first;
  logic [127:0] second;
  int number = 0;

  wr(IRQ_MASK, 32'h8);

  $display("meas_fifo: order of single records from both sources");
  for (int n = 0; n < 6; n++) begin
    first = make_record(n % 2, number++);
    offer_records(n % 2 == 0, n % 2 == 1, first, first);
    model_record(first);
  end
  repeat (2) @(posedge clk);
  check_meas_status("six records held");
  check_rd(IRQ_STATUS, 32'h8, "IRQ_STATUS.MEAS after records");
  if (!irq) fail("MEAS interrupt not raised");
  wr(IRQ_STATUS, 32'h8);
  for (int n = 0; n < 3; n++) check_pop("single record");
  check_meas_status("three records left");

  $display("meas_fifo: both sources in one cycle, snp_sss first");
  for (int n = 0; n < 3; n++) begin
    first  = make_record(0, number++);
    second = make_record(2, number++);
    offer_records(1, 1, first, second);
    model_record(first);
    model_record(second);
  end
  repeat (2) @(posedge clk);
  check_meas_status("after pairs");
  while (meas_model.size() != 0) check_pop("pair record");
  check_meas_status("empty");

  $display("meas_fifo: a snp_sss record behind a pair does not overtake the held record");
  first  = make_record(0, number++);
  second = make_record(2, number++);
  @(negedge clk);
  sss_meas_valid <= 1'b1;
  sss_meas_data  <= first;
  trk_rec_valid  <= 1'b1;
  trk_rec_data   <= second;
  @(negedge clk);
  trk_rec_valid  <= 1'b0;
  sss_meas_data  <= make_record(0, number++);
  @(negedge clk);
  sss_meas_valid <= 1'b0;
  model_record(first);
  model_record(sss_meas_data);
  model_record(second);
  repeat (2) @(posedge clk);
  while (meas_model.size() != 0) check_pop("record after a pair");

  $display("meas_fifo: overflow, DROPPED and the MEAS interrupt");
  for (int n = 0; n < 40; n++) begin
    first = make_record(n % 2, number++);
    offer_records(n % 2 == 0, n % 2 == 1, first, first);
    model_record(first);
  end
  repeat (2) @(posedge clk);
  check_meas_status("full with drops");
  rd(STATUS, data);
  if (!data[ST_MEAS_OVERFLOW]) fail("STATUS.MEAS_OVERFLOW not set");
  if (meas_dropped != 8) fail("test expects 8 dropped records");
  wr(IRQ_STATUS, 32'h8);
  first = make_record(1, number++);
  offer_records(0, 1, first, first);
  model_record(first);
  check_rd(IRQ_STATUS, 32'h8, "IRQ_STATUS.MEAS after a dropped record");
  check_meas_status("nine dropped");
  wr(STATUS, 32'(1) << ST_MEAS_OVERFLOW);
  meas_dropped = 0;
  check_meas_status("DROPPED cleared with MEAS_OVERFLOW");
  rd(STATUS, data);
  if (data[ST_MEAS_OVERFLOW]) fail("STATUS.MEAS_OVERFLOW not cleared");

  $display("meas_fifo: DROPPED saturates at 255");
  for (int n = 0; n < 260; n++) begin
    first = make_record(0, number++);
    offer_records(1, 0, first, first);
    model_record(first);
  end
  check_meas_status("DROPPED saturated");

  $display("meas_fifo: a MEAS3 read frees room for a record in the same cycle");
  fork
    check_pop("pop while a record arrives");
    begin
      // The MEAS3 read is the fourth access; its first access cycle is when the pop happens
      wait (apb_psel && apb_penable && apb_paddr == MEAS3 && !apb_pready);
      sss_meas_valid <= 1'b1;
      sss_meas_data  <= make_record(0, number);
      @(negedge clk);
      sss_meas_valid <= 1'b0;
    end
  join
  model_record(make_record(0, 0));
  meas_model[31] = sss_meas_data;
  number++;
  repeat (2) @(posedge clk);
  check_meas_status("full again, no new drop");
  while (meas_model.size() != 0) check_pop("drain");
  check_meas_status("drained");

  $display("meas_fifo: pop in the cycle a record arrives in an empty FIFO");
  first = make_record(0, number++);
  fork
    begin
      logic [31:0] word;
      for (int w = 0; w < 3; w++) rd(MEAS0 + 12'(4 * w), word);
      rd(MEAS3, word);
      if (word !== 0) fail("MEAS3 read of an empty FIFO not zero");
    end
    begin
      wait (apb_psel && apb_penable && apb_paddr == MEAS3 && !apb_pready);
      sss_meas_valid <= 1'b1;
      sss_meas_data  <= first;
      @(negedge clk);
      sss_meas_valid <= 1'b0;
    end
  join
  model_record(first);
  check_meas_status("record kept after the read");
  check_pop("record that arrived with the read");
  check_meas_status("empty at the end");
endtask

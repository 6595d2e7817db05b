// snp_sss unit testbench

`timescale 1ns / 1ps

module tb_sss;

  localparam int SC = 300;
  localparam int SYMBOLS = 14;
  localparam int READ_LATENCY = 3;
  localparam int SLOTS = 16;
  localparam int SLOT_SC = 240;
  // Model stores of the search candidates follow the two banks
  localparam int MODEL_CAND_STORE = 2;
  localparam int CFO_UNIT = 4096;
  // Two percent of a subcarrier spacing, the cell-search target
  localparam int CFO_LIMIT = 82;

  logic         clk = 1'b0;
  logic         rst_n = 1'b1;
  logic         test_en = 1'b0;
  logic         seq_srst = 1'b0;
  logic         seq_ram_sleep_sss = 1'b0;
  logic         seq_job_valid = 1'b0;
  logic [  2:0] seq_job_ctx = '0;
  logic         seq_job_bank = 1'b0;
  logic [191:0] seq_job_desc = '0;
  logic         seq_search_run = 1'b0;
  logic         seq_search_end = 1'b0;
  logic         seq_sss_start = 1'b0;
  logic [  1:0] seq_sss_cand = '0;
  logic [  3:0] seq_sss_gen = '0;
  logic [  1:0] seq_sss_root = '0;
  logic         seq_sss_bank = 1'b0;
  logic [  3:0] seq_sss_slot = '0;
  logic [ 31:0] seq_sss_timing = '0;
  logic [ 15:0] seq_sss_cfo = '0;
  logic [  5:0] seq_sss_adv = '0;
  logic [ 11:0] seq_slot_adv = '0;
  logic [  9:0] cfg_cell_id = '0;
  logic [  7:0] cfg_search_margin = '0;
  logic [ 27:0] grid_written = '0;
  logic         sss_grid_req;
  logic         sss_grid_search;
  logic         sss_grid_bank;
  logic [  3:0] sss_grid_sym;
  logic [  8:0] sss_grid_sc;
  logic         grid_sss_gnt;
  logic         grid_sss_rvalid;
  logic [ 63:0] grid_sss_rdata;
  logic [  5:0] grid_sss_rexp0;
  logic [  5:0] grid_sss_rexp1;
  logic         grid_sss_rflag;
  logic         sss_cand_done;
  logic [  1:0] sss_cand_done_cand;
  logic         sss_lead;
  logic         sss_meas_valid;
  logic [127:0] sss_meas_data;
  logic         sss_job_done;
  logic [  2:0] sss_job_done_ctx;
  logic         sss_idle;

  always #5 clk = ~clk;

  // Assert the reset with an edge, so that no flop waits for a clock in its random state
  initial #1 rst_n = 1'b0;

  snp_sss u_dut (.*);

  // Reference model of the work items
  import "DPI-C" function int tb_sss_model_exponents(
    input int bank,
    input int sym,
    input int exponent0,
    input int exponent1
  );
  import "DPI-C" function int tb_sss_model_word(
    input int bank,
    input int sym,
    input int sc,
    input int re0,
    input int im0,
    input int re1,
    input int im1
  );
  import "DPI-C" function int tb_sss_model_run(
    input int bank,
    input int pss_sym,
    input int first_sc,
    input int nid2,
    input int nid1,
    input int cand,
    input int first_burst,
    output int result[10]
  );

  bit           use_model = 1'b0;
  bit           model_served     [4];
  int           model_gen        [4];
  int           model_cell       [4];
  logic [127:0] model_search     [4];
  logic [127:0] model_ssb        [$];
  int           ssb_jobs         [$] [4];
  int           cell_config = 0;

  function automatic logic [127:0] pack_record(int kind, int tag, int cell_id, int ibar, int cand,
                                               int gen, int found, longint word1, int cfo, int rsrp,
                                               int sinr, int metric);
    logic [127:0] record = '0;
    record[31] = 1'b1;
    record[29:28] = kind[1:0];
    record[27:24] = tag[3:0];
    record[20] = found[0];
    record[19:16] = gen[3:0];
    record[15:14] = cand[1:0];
    record[13] = ibar[2];
    record[11:10] = ibar[1:0];
    record[9:0] = cell_id[9:0];
    record[63:32] = word1[31:0];
    record[79:64] = cfo[15:0];
    record[95:80] = rsrp[15:0];
    record[111:96] = sinr[15:0];
    record[127:112] = metric[15:0];
    return record;
  endfunction

  function automatic int saturate16(int value);
    return value > 32767 ? 32767 : value < -32768 ? -32768 : value;
  endfunction

  // Grid model: both banks, packed search slots, exponents, written flags, random grants
  logic [            63:0] grid_mem           [           2] [SYMBOLS][     SC];
  logic [             5:0] grid_exp           [           2] [SYMBOLS][      2];
  logic [            63:0] slot_mem           [           2] [  SLOTS][SLOT_SC];
  logic [             5:0] slot_exp           [           2] [  SLOTS][      2];
  int                      grant_percent = 70;
  logic                    gnt_random;
  logic [READ_LATENCY-1:0] return_valid;
  logic [            63:0] return_data        [READ_LATENCY];
  logic [            11:0] return_exp         [READ_LATENCY];

  always @(posedge clk) gnt_random <= $urandom_range(99) < grant_percent;
  assign grid_sss_gnt = sss_grid_req && gnt_random && rst_n && !seq_srst;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid <= '0;
    end else begin
      return_valid <= {return_valid[READ_LATENCY-2:0], grid_sss_gnt};
      if (sss_grid_search) begin
        return_data[0] <= sss_grid_sc < SLOT_SC ? slot_mem[sss_grid_bank][sss_grid_sym][sss_grid_sc]
            : 'x;
        return_exp[0] <= {
          slot_exp[sss_grid_bank][sss_grid_sym][1], slot_exp[sss_grid_bank][sss_grid_sym][0]
        };
      end else begin
        return_data[0] <= grid_mem[sss_grid_bank][sss_grid_sym][sss_grid_sc];
        return_exp[0] <= {
          grid_exp[sss_grid_bank][sss_grid_sym][1], grid_exp[sss_grid_bank][sss_grid_sym][0]
        };
      end
      for (int stage = 1; stage < READ_LATENCY; stage++) begin
        return_data[stage] <= return_data[stage-1];
        return_exp[stage]  <= return_exp[stage-1];
      end
    end
  end

  assign grid_sss_rvalid = return_valid[READ_LATENCY-1];
  assign grid_sss_rdata  = grid_sss_rvalid ? return_data[READ_LATENCY-1] : 'x;
  assign grid_sss_rexp0  = return_exp[READ_LATENCY-1][5:0];
  assign grid_sss_rexp1  = return_exp[READ_LATENCY-1][11:6];
  assign grid_sss_rflag  = 1'b0;

  // Expected records
  typedef struct {
    int cand;
    int cell_id;
    int ibar;
    int offset;
    int gen;
    longint timing;
    int cfo_in;
    int cfo;
  } search_expect_t;

  typedef struct {
    int cell_id;
    int ibar;
    int match;
    longint time_low;
    int tag;
    int ctx;
    int cfo;
  } ssb_expect_t;

  search_expect_t         search_expect    [$];
  ssb_expect_t            ssb_expect       [$];
  logic           [127:0] records          [$];
  int                     job_done_ctx     [$];
  int                     cand_done_count  [4];
  int                     starts           [4];
  int                     search_tag;
  int                     search_ctx;
  bit                     immediate = 1'b0;

  int                     seed = 1;
  string                  test = "ident";
  string                  root = ".";

  `include "tb_watchdog.svh"

  // Collect the outputs
  always @(posedge clk) begin
    if (rst_n && !seq_srst) begin
      if (sss_meas_valid) records.push_back(sss_meas_data);
      if (sss_job_done) job_done_ctx.push_back(int'(sss_job_done_ctx));
      if (sss_cand_done) cand_done_count[sss_cand_done_cand]++;
    end
  end

  // Gating rule: idle is low from the cycle after a request until the work is done
  logic request_q;
  always @(posedge clk) begin
    request_q <= seq_sss_start || (seq_job_valid && seq_job_desc[1:0] == 2'd1) || seq_search_end;
    if (rst_n && !seq_srst && request_q && sss_idle) fail("idle high in the cycle after a request");
  end

  task automatic pulse_job(int ctx, int bank, logic [191:0] desc);
    if (immediate) begin
      immediate = 1'b0;
      #1;
      if (!sss_idle) fail("not idle after the reset");
    end else begin
      @(negedge clk);
    end
    seq_job_valid <= 1'b1;
    seq_job_ctx   <= ctx[2:0];
    seq_job_bank  <= bank[0];
    seq_job_desc  <= desc;
    @(negedge clk);
    seq_job_valid <= 1'b0;
  endtask

  task automatic wait_all_done();
    longint start = cycle;
    forever begin
      bit done = 1'b1;
      for (int cand = 0; cand < 4; cand++) if (cand_done_count[cand] != starts[cand]) done = 1'b0;
      if (done) break;
      @(negedge clk);
    end
    $display("[%0d] tb_sss: candidates done after %0d cycles, lead %0d", cycle, cycle - start,
             sss_lead);
  endtask

  task automatic wait_jobs(int count);
    while (job_done_ctx.size() < count) @(negedge clk);
  endtask

  function automatic int signed16(logic [15:0] value);
    return int'($signed(value));
  endfunction

  // Compare search records with the truth of the stimulus
  task automatic check_search();
    int expected = search_expect.size();
    if (records.size() != expected)
      fail($sformatf("%0d search records, expected %0d", records.size(), expected));
    foreach (search_expect[index]) begin
      search_expect_t want = search_expect[index];
      logic [127:0] record;
      int cfo, integer_shift, fine;
      if (index >= records.size()) break;
      record = records[index];
      cfo = signed16(record[79:64]);
      integer_shift = (cfo - want.cfo_in + CFO_UNIT * 8 + CFO_UNIT / 2) / CFO_UNIT - 8;
      fine = cfo - want.cfo_in - CFO_UNIT * want.offset;
      $display(
          "tb_sss: record cand %0d cell %0d ibar %0d shift %0d found %0d metric %0d cfo %0d (fine %0d, stimulus %0d) rsrp %0d sinr %0d",
          record[15:14], record[9:0], {record[13], record[11:10]}, integer_shift, record[20],
          signed16(record[127:112]), cfo, fine, want.cfo, signed16(record[95:80]), signed16(
          record[111:96]));
      if (record[29:28] != 2'd0) fail("search record type");
      if (record[27:24] != search_tag[3:0]) fail("search record tag");
      if (int'(record[15:14]) != want.cand) fail($sformatf("record candidate %0d", record[15:14]));
      if (int'(record[19:16]) != want.gen) fail("record generation");
      if (record[63:32] != want.timing[31:0]) fail("record timing");
      if (use_model && record !== model_search[want.cand])
        fail($sformatf("cand %0d record %h, model %h", want.cand, record, model_search[want.cand]));
      if (want.cell_id < 0) begin
        if (record[20]) fail($sformatf("cand %0d of noise alone has the found bit", want.cand));
        continue;
      end
      if (int'(record[9:0]) != want.cell_id)
        fail($sformatf("cand %0d cell %0d, expected %0d", want.cand, record[9:0], want.cell_id));
      if (want.ibar >= 0 && int'({record[13], record[11:10]}) != want.ibar)
        fail($sformatf(
             "cand %0d SSB hypothesis %0d, expected %0d",
             want.cand,
             {
               record[13], record[11:10]
             },
             want.ibar
             ));
      if (record[12]) fail("SSB index above 3");
      if (integer_shift != want.offset)
        fail($sformatf("cand %0d shift %0d, expected %0d", want.cand, integer_shift, want.offset));
      if (!record[20]) fail("identity not found");
      // A cell sent without PBCH DMRS has no phase to resolve the wrap of its CFO
      if (want.ibar >= 0 && (fine - want.cfo > CFO_LIMIT || want.cfo - fine > CFO_LIMIT))
        fail($sformatf("cand %0d residual CFO %0d, stimulus %0d", want.cand, fine, want.cfo));
    end
  endtask

  task automatic check_ssb();
    if (records.size() != ssb_expect.size())
      fail($sformatf("%0d SSB records, expected %0d", records.size(), ssb_expect.size()));
    foreach (ssb_expect[index]) begin
      ssb_expect_t want = ssb_expect[index];
      logic [127:0] record;
      int cfo;
      if (index >= records.size()) break;
      record = records[index];
      cfo = signed16(record[79:64]);
      $display(
          "tb_sss: SSB record cell %0d ibar %0d match %0d cfo %0d (stimulus %0d) rsrp %0d sinr %0d dmrs %0d",
          record[9:0], {record[13], record[11:10]}, record[20], cfo, want.cfo, signed16(
          record[95:80]), signed16(record[111:96]), record[127:112]);
      if (record[29:28] != 2'd1) fail("SSB record type");
      if (int'(record[27:24]) != want.tag) fail("SSB record tag");
      if (int'(record[9:0]) != want.cell_id) fail("SSB record cell");
      if (want.ibar >= 0 && int'({record[13], record[11:10]}) != want.ibar)
        fail($sformatf("SSB hypothesis %0d, expected %0d", {record[13], record[11:10]}, want.ibar));
      if (int'(record[20]) != want.match) fail("SSB match bit");
      if (record[63:32] != want.time_low[31:0]) fail("SSB record time");
      if (cfo - want.cfo > 200 || want.cfo - cfo > 200)
        fail($sformatf("SSB residual CFO %0d, stimulus %0d", cfo, want.cfo));
      if (index < job_done_ctx.size() && job_done_ctx[index] != want.ctx) fail("SSB job context");
      if (use_model && index < model_ssb.size() && record !== model_ssb[index])
        fail($sformatf("SSB record %h, model %h", record, model_ssb[index]));
    end
  endtask

  // Run the actions of the case file
  task automatic run_case(string path);
    int file;
    string kind;
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("TEST FAILED: %s, no case file", test);
      $finish;
    end
    while ($fscanf(
        file, "%s", kind
    ) == 1) begin
      if (kind == "finish") break;
      case (kind)
        "grid": begin
          int bank, sym, exp0, exp1;
          logic [63:0] word;
          void'($fscanf(file, "%d %d %d %d", bank, sym, exp0, exp1));
          for (int sc = 0; sc < SC; sc++) begin
            void'($fscanf(file, "%h", word));
            grid_mem[bank][sym][sc] = word;
            void'(tb_sss_model_word(
                bank,
                sym,
                sc,
                signed16(
                    word[15:0]
                ),
                signed16(
                    word[31:16]
                ),
                signed16(
                    word[47:32]
                ),
                signed16(
                    word[63:48])
            ));
          end
          grid_exp[bank][sym][0] = exp0[5:0];
          grid_exp[bank][sym][1] = exp1[5:0];
          void'(tb_sss_model_exponents(
              bank, sym, exp0 >= 32 ? exp0 - 64 : exp0, exp1 >= 32 ? exp1 - 64 : exp1
          ));
          @(negedge clk);
          grid_written[14*bank+sym] <= 1'b1;
        end
        "slot": begin
          int bank, slot, exp0, exp1;
          logic [63:0] word;
          void'($fscanf(file, "%d %d %d %d", bank, slot, exp0, exp1));
          for (int sc = 0; sc < SLOT_SC; sc++) begin
            void'($fscanf(file, "%h", word));
            slot_mem[bank][slot][sc] = word;
            void'(tb_sss_model_word(
                MODEL_CAND_STORE + slot / 4,
                slot % 4,
                30 + sc,
                signed16(
                    word[15:0]
                ),
                signed16(
                    word[31:16]
                ),
                signed16(
                    word[47:32]
                ),
                signed16(
                    word[63:48])
            ));
          end
          slot_exp[bank][slot][0] = exp0[5:0];
          slot_exp[bank][slot][1] = exp1[5:0];
          void'(tb_sss_model_exponents(
              MODEL_CAND_STORE + slot / 4,
              slot % 4,
              exp0 >= 32 ? exp0 - 64 : exp0,
              exp1 >= 32 ? exp1 - 64 : exp1
          ));
        end
        "expect_leader": begin
          int cand, cell_id;
          void'($fscanf(file, "%d %d", cand, cell_id));
          if (int'(u_dut.u_ctl.sss_rec_cell[cand]) != cell_id)
            fail($sformatf(
                 "cand %0d leads with cell %0d, expected %0d",
                 cand,
                 u_dut.u_ctl.sss_rec_cell[cand],
                 cell_id
                 ));
          if (use_model && model_cell[cand] != cell_id)
            fail($sformatf(
                 "model cand %0d leads with cell %0d, expected %0d", cand, model_cell[cand], cell_id
                 ));
          $display("tb_sss: cand %0d leads with cell %0d", cand, cell_id);
        end
        "margin": begin
          int margin;
          void'($fscanf(file, "%d", margin));
          cfg_search_margin <= margin[7:0];
        end
        "cell": begin
          int cell_id;
          void'($fscanf(file, "%d", cell_id));
          cfg_cell_id <= cell_id[9:0];
          cell_config = cell_id;
        end
        "search": begin
          int ctx, word0;
          logic [191:0] desc = '0;
          void'($fscanf(file, "%d %d", ctx, word0));
          desc[31:0] = word0;
          search_ctx = ctx;
          for (int cand = 0; cand < 4; cand++) model_served[cand] = 1'b0;
          search_tag = (word0 >> 4) & 15;
          seq_search_run <= 1'b1;
          pulse_job(ctx, 0, desc);
        end
        "start": begin
          int cand, gen, root_id, bank, slot, cfo;
          longint timing;
          void'($fscanf(file, "%d %d %d %d %d %d %d", cand, gen, root_id, bank, slot, timing, cfo));
          @(negedge clk);
          seq_sss_start  <= 1'b1;
          seq_sss_cand   <= cand[1:0];
          seq_sss_gen    <= gen[3:0];
          seq_sss_root   <= root_id[1:0];
          seq_sss_bank   <= bank[0];
          seq_sss_slot   <= slot[3:0];
          seq_sss_timing <= timing[31:0];
          seq_sss_cfo    <= cfo[15:0];
          starts[cand]++;
          if (use_model) begin
            int result[10];
            int first_burst = !model_served[cand] || model_gen[cand] != gen;
            void'(tb_sss_model_run(
                MODEL_CAND_STORE + cand, 0, 30, root_id, -1, cand, first_burst, result
            ));
            model_cell[cand] = result[0];
            model_served[cand] = 1'b1;
            model_gen[cand] = gen;
            model_search[cand] = pack_record(
                0,
                search_tag,
                result[0],
                result[1],
                cand,
                gen,
                result[9],
                timing,
                saturate16(
                    signed16(cfo[15:0]) + 4096 * result[4] + result[5]
                ),
                result[6],
                result[7],
                result[2]
            );
          end
          @(negedge clk);
          seq_sss_start <= 1'b0;
        end
        "expect_search": begin
          search_expect_t want;
          void'($fscanf(
              file,
              "%d %d %d %d %d %d %d %d",
              want.cand,
              want.cell_id,
              want.ibar,
              want.offset,
              want.gen,
              want.timing,
              want.cfo_in,
              want.cfo
          ));
          search_expect.push_back(want);
        end
        "ssb": begin
          int ctx, bank;
          longint word;
          logic [191:0] desc = '0;
          void'($fscanf(file, "%d %d", ctx, bank));
          for (int index = 0; index < 6; index++) begin
            void'($fscanf(file, "%d", word));
            desc[32*index+:32] = word[31:0];
          end
          ssb_jobs.push_back('{bank, int'(desc[21:18]),
                             12 * int'(desc[96+14+:5]) + int'(desc[160+18+:4]),
                             int'(desc[160+14+:3]) + 4 * int'(desc[160+17])});
          pulse_job(ctx, bank, desc);
        end
        "expect_ssb": begin
          ssb_expect_t want;
          void'($fscanf(
              file,
              "%d %d %d %d %d %d %d",
              want.cell_id,
              want.ibar,
              want.match,
              want.time_low,
              want.tag,
              want.ctx,
              want.cfo
          ));
          ssb_expect.push_back(want);
        end
        "delay": begin
          int cycles;
          void'($fscanf(file, "%d", cycles));
          repeat (cycles) @(negedge clk);
        end
        "wait_all": wait_all_done();
        "wait_jobs": begin
          wait_jobs(ssb_expect.size());
          // Run the model before the grid slots are loaded again
          while (use_model && model_ssb.size() < ssb_jobs.size()) begin
            int job[4];
            int result[10];
            int index = model_ssb.size();
            job = ssb_jobs[index];
            void'(tb_sss_model_run(
                job[0], job[1], job[2], cell_config % 3, cell_config / 3, 0, 1, result
            ));
            model_ssb.push_back(pack_record(
                                1,
                                ssb_expect[index].tag,
                                cell_config,
                                result[1],
                                0,
                                0,
                                result[1] == job[3],
                                ssb_expect[index].time_low,
                                result[5],
                                result[6],
                                result[7],
                                result[8]
                                ));
          end
        end
        "expect_lead": begin
          int lead;
          void'($fscanf(file, "%d", lead));
          if (int'(sss_lead) != lead) fail($sformatf("lead %0d, expected %0d", sss_lead, lead));
        end
        "reset": begin
          int cycles, hard;
          void'($fscanf(file, "%d %d", cycles, hard));
          repeat (cycles) @(negedge clk);
          if (sss_idle) fail("idle in mid-candidate");
          if (hard) rst_n <= 1'b0;
          else seq_srst <= 1'b1;
          repeat (hard ? 3 : 2) @(negedge clk);
          rst_n <= 1'b1;
          seq_srst <= 1'b0;
          grid_written <= '0;
          for (int cand = 0; cand < 4; cand++) begin
            starts[cand] = 0;
            cand_done_count[cand] = 0;
          end
          // The next job comes in the first cycle after the reset
          immediate = 1'b1;
        end
        "end_now": begin
          // End the search before the candidates are done, with the run level
          @(negedge clk);
          seq_search_end <= 1'b1;
          seq_search_run <= 1'b0;
          @(negedge clk);
          seq_search_end <= 1'b0;
          wait_jobs(1);
          if (job_done_ctx[0] != search_ctx) fail("search job context");
          wait_all_done();
          check_search();
        end
        "end": begin
          @(negedge clk);
          seq_search_end <= 1'b1;
          @(negedge clk);
          seq_search_end <= 1'b0;
          wait_jobs(1);
          seq_search_run <= 1'b0;
          if (job_done_ctx[0] != search_ctx) fail("search job context");
          check_search();
        end
        default: begin
          fail($sformatf("unknown action %s", kind));
        end
      endcase
    end
    $fclose(file);
    if (ssb_expect.size() > 0) check_ssb();
  endtask

  // Main sequence
  initial begin
    string case_path;
    string command;
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("root=%s", root));
    void'($value$plusargs("grant=%d", grant_percent));
    void'($value$plusargs("model=%d", use_model));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    case_path = $sformatf("sss_%s.txt", test);
    command = $sformatf("python3 %s/dv/tb/sss/sss_cases.py %s %s --seed %0d", root, test, case_path,
                        seed);
    $display("tb_sss: %s", command);
    if ($system(command) != 0) begin
      $display("TEST FAILED: %s, no cases", test);
      $finish;
    end

    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    repeat (2) @(negedge clk);
    if (!sss_idle) fail("not idle after reset");

    run_case(case_path);

    repeat (8) @(negedge clk);
    if (!sss_idle) fail("not idle at the end");
    if (records.size() == 0) fail("no record");
    if (errors == 0) $display("TEST PASSED: %s, %0d records", test, records.size());
    else $display("TEST FAILED: %s, %0d errors", test, errors);
    $finish;
  end

endmodule

// Gate-level reset check of snp_rs

`timescale 1ns / 1ps

module tb_gl_rs;

  localparam real HALF_PERIOD = 6.510;
  localparam real SAMPLE_BEFORE_EDGE = 0.5;
  localparam integer PROGRESS_EVERY = 250;

  // Inputs other than clock and reset start at X
  reg             clk = 1'b0;
  reg             rst_n = 1'b0;
  reg             seq_srst;
  reg     [  9:0] cfg_cell_id;
  reg     [  8:0] cfg_crb_offset;
  reg             chest_rs_start;
  reg     [191:0] chest_rs_desc;
  reg     [  3:0] chest_rs_sym;
  reg             chest_rs_second;
  wire            rs_dmrs_valid;
  reg             chest_rs_ready;
  wire    [  8:0] rs_dmrs_sc;
  wire    [  1:0] rs_dmrs_ref;
  wire            rs_dmrs_kprime;
  wire            rs_dmrs_last;
  reg             eq_rs_start;
  reg     [191:0] eq_rs_desc;
  reg     [  3:0] eq_rs_sym;
  wire            rs_data_valid;
  reg             eq_rs_ready;
  wire    [  8:0] rs_data_sc;
  wire            rs_data_last;
  wire            rs_data_empty;
  wire            rs_idle;

  integer         cycles;
  reg             trace;
  reg             random_inputs;
  integer         seed = 1;
  integer         reset_cycles;

  `include "tb_gl_check.vh"

  always #HALF_PERIOD clk = ~clk;

  snp_rs u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .test_en        (1'b0),
      .seq_srst       (seq_srst),
      .cfg_cell_id    (cfg_cell_id),
      .cfg_crb_offset (cfg_crb_offset),
      .chest_rs_start (chest_rs_start),
      .chest_rs_desc  (chest_rs_desc),
      .chest_rs_sym   (chest_rs_sym),
      .chest_rs_second(chest_rs_second),
      .rs_dmrs_valid  (rs_dmrs_valid),
      .chest_rs_ready (chest_rs_ready),
      .rs_dmrs_sc     (rs_dmrs_sc),
      .rs_dmrs_ref    (rs_dmrs_ref),
      .rs_dmrs_kprime (rs_dmrs_kprime),
      .rs_dmrs_last   (rs_dmrs_last),
      .eq_rs_start    (eq_rs_start),
      .eq_rs_desc     (eq_rs_desc),
      .eq_rs_sym      (eq_rs_sym),
      .rs_data_valid  (rs_data_valid),
      .eq_rs_ready    (eq_rs_ready),
      .rs_data_sc     (rs_data_sc),
      .rs_data_last   (rs_data_last),
      .rs_data_empty  (rs_data_empty),
      .rs_idle        (rs_idle)
  );

  // Count cycles
  always @(posedge clk) begin
    gl_cycle = gl_cycle + 1;
    if (gl_cycle % PROGRESS_EVERY == 0) begin
      $display("gl reset: cycle %0d, %0d failed checks", gl_cycle, gl_errors);
    end
  end

  // Check the control outputs just before each rising edge
  always @(negedge clk) begin
    #(HALF_PERIOD - SAMPLE_BEFORE_EDGE);
    if (trace)
      $display(
          "trace %0d: %b %b %h %b %b %b %b %h %b %b %b",
          gl_cycle,
          rs_dmrs_valid,
          rs_dmrs_last,
          rs_dmrs_sc,
          rs_dmrs_ref,
          rs_dmrs_kprime,
          rs_data_valid,
          rs_data_last,
          rs_data_sc,
          rs_data_empty,
          rs_idle,
          rst_n
      );
    check_known(0, "rs_dmrs_valid", rs_dmrs_valid, 1);
    check_known(1, "rs_data_valid", rs_data_valid, 1);
    check_known(2, "rs_data_empty", rs_data_empty, 1);
    check_known(3, "rs_idle", rs_idle, 1);

    // Stream fields are valid with their valid only
    if (rs_dmrs_valid === 1'b1) begin
      check_known(4, "rs_dmrs_last", rs_dmrs_last, 1);
      check_known(5, "rs_dmrs_sc", rs_dmrs_sc, 9);
      check_known(6, "rs_dmrs_ref", rs_dmrs_ref, 2);
      check_known(7, "rs_dmrs_kprime", rs_dmrs_kprime, 1);
    end
    if (rs_data_valid === 1'b1) begin
      check_known(8, "rs_data_last", rs_data_last, 1);
      check_known(9, "rs_data_sc", rs_data_sc, 9);
    end

    // Hold the stream outputs low while rst_n is low
    if (rst_n === 1'b0) begin
      check_value(10, "rs_dmrs_valid in reset", rs_dmrs_valid, 0, 1);
      check_value(11, "rs_data_valid in reset", rs_data_valid, 0, 1);
    end
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 1000;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 8;
    trace = $test$plusargs("trace");
    random_inputs = $test$plusargs("random_inputs");
    $display("gl reset: snp_rs, %0d reset cycles with X inputs, %0d cycles in all", reset_cycles,
             cycles);

    // Hold reset with every input at X
    repeat (reset_cycles) @(negedge clk);

    // Release reset and drive idle requests
    seq_srst        <= 1'b0;
    cfg_cell_id     <= 10'd0;
    cfg_crb_offset  <= 9'd0;
    chest_rs_start  <= 1'b0;
    chest_rs_desc   <= 192'd0;
    chest_rs_sym    <= 4'd0;
    chest_rs_second <= 1'b0;
    chest_rs_ready  <= 1'b1;
    eq_rs_start     <= 1'b0;
    eq_rs_desc      <= 192'd0;
    eq_rs_sym       <= 4'd0;
    eq_rs_ready     <= 1'b1;
    rst_n           <= 1'b1;
    $display("gl reset: rst_n released at cycle %0d", gl_cycle);

    // Drive random requests if asked, to compare two netlist forms
    while (gl_cycle < cycles) begin
      @(negedge clk);
      if (random_inputs) begin
        cfg_cell_id     <= $random(seed);
        cfg_crb_offset  <= $random(seed);
        chest_rs_start  <= ($random(seed) % 64) == 0;
        chest_rs_desc   <= {6{$random(seed)}};
        chest_rs_sym    <= $random(seed);
        chest_rs_second <= $random(seed);
        chest_rs_ready  <= $random(seed);
        eq_rs_start     <= ($random(seed) % 64) == 0;
        eq_rs_desc      <= {6{$random(seed)}};
        eq_rs_sym       <= $random(seed);
        eq_rs_ready     <= $random(seed);
      end
    end
    finish_check;
  end

endmodule

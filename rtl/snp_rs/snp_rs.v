// Reference-signal unit

module snp_rs (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire         seq_srst,
    input  wire [  9:0] cfg_cell_id,
    input  wire [  8:0] cfg_crb_offset,
    input  wire         chest_rs_start,
    input  wire [191:0] chest_rs_desc,
    input  wire [  3:0] chest_rs_sym,
    input  wire         chest_rs_second,
    output wire         rs_dmrs_valid,
    input  wire         chest_rs_ready,
    output wire [  8:0] rs_dmrs_sc,
    output wire [  1:0] rs_dmrs_ref,
    output wire         rs_dmrs_kprime,
    output wire         rs_dmrs_last,
    input  wire         eq_rs_start,
    input  wire [191:0] eq_rs_desc,
    input  wire [  3:0] eq_rs_sym,
    output wire         rs_data_valid,
    input  wire         eq_rs_ready,
    output wire [  8:0] rs_data_sc,
    output wire         rs_data_last,
    output wire         rs_data_empty,
    output wire         rs_idle
);

  // DMRS pattern
  wire [11:0] rs_dmrs_mask;
  wire [11:0] rs_dmrs_kprime_mask;
  wire [ 4:0] rs_dmrs_rb_first;
  wire [ 4:0] rs_dmrs_rb_span;
  wire        rs_dmrs_gap;
  wire        rs_dmrs_none;
  wire [ 1:0] rs_dmrs_ssb_symbol;
  wire [ 3:0] rs_dmrs_sc_offset;

  snp_rs_pattern u_dmrs_pattern (
      .rs_pat_dmrs       (1'b1),
      .rs_pat_desc       (chest_rs_desc),
      .rs_pat_sym        (chest_rs_sym),
      .rs_pat_cell_offset(cfg_cell_id[1:0]),
      .rs_pat_mask       (rs_dmrs_mask),
      .rs_pat_kprime     (rs_dmrs_kprime_mask),
      .rs_pat_rb_first   (rs_dmrs_rb_first),
      .rs_pat_rb_span    (rs_dmrs_rb_span),
      .rs_pat_gap        (rs_dmrs_gap),
      .rs_pat_none       (rs_dmrs_none),
      .rs_pat_ssb_symbol (rs_dmrs_ssb_symbol),
      .rs_pat_sc_offset  (rs_dmrs_sc_offset)
  );

  // DMRS sequence
  wire rs_gold_ready;
  wire rs_gold_busy;
  wire rs_dmrs_advance;

  snp_rs_gold u_gold (
      .clk               (clk),
      .rst_n             (rst_n),
      .test_en           (test_en),
      .rs_gold_clr       (seq_srst),
      .rs_gold_start     (chest_rs_start),
      .rs_gold_desc      (chest_rs_desc),
      .rs_gold_sym       (chest_rs_sym),
      .rs_gold_ssb_symbol(rs_dmrs_ssb_symbol),
      .rs_gold_cell_id   (cfg_cell_id),
      .rs_gold_crb_offset(cfg_crb_offset),
      .rs_gold_advance   (rs_dmrs_advance),
      .rs_gold_ready     (rs_gold_ready),
      .rs_gold_busy      (rs_gold_busy),
      .rs_gold_bits      (rs_dmrs_ref)
  );

  // DMRS RE stream
  wire rs_dmrs_busy;
  wire rs_dmrs_empty;

  snp_rs_scan u_dmrs_scan (
      .clk                (clk),
      .rst_n              (rst_n),
      .test_en            (test_en),
      .rs_scan_clr        (seq_srst),
      .rs_scan_start      (chest_rs_start),
      .rs_scan_go         (rs_gold_ready),
      .rs_scan_mask_in    (rs_dmrs_mask),
      .rs_scan_kprime_in  (rs_dmrs_kprime_mask),
      .rs_scan_rb_first_in(rs_dmrs_rb_first),
      .rs_scan_rb_span_in (rs_dmrs_rb_span),
      .rs_scan_offset_in  (rs_dmrs_sc_offset),
      .rs_scan_gap_in     (rs_dmrs_gap),
      .rs_scan_none_in    (rs_dmrs_none),
      .rs_scan_ready      (chest_rs_ready),
      .rs_scan_valid      (rs_dmrs_valid),
      .rs_scan_sc         (rs_dmrs_sc),
      .rs_scan_kprime     (rs_dmrs_kprime),
      .rs_scan_last       (rs_dmrs_last),
      .rs_scan_empty      (rs_dmrs_empty),
      .rs_scan_advance    (rs_dmrs_advance),
      .rs_scan_busy       (rs_dmrs_busy)
  );

  // Data pattern
  wire [11:0] rs_data_mask;
  wire [11:0] rs_data_kprime_mask;
  wire [ 4:0] rs_data_rb_first;
  wire [ 4:0] rs_data_rb_span;
  wire        rs_data_gap;
  wire        rs_data_none;
  wire [ 1:0] rs_data_ssb_symbol;
  wire [ 3:0] rs_data_sc_offset;

  snp_rs_pattern u_data_pattern (
      .rs_pat_dmrs       (1'b0),
      .rs_pat_desc       (eq_rs_desc),
      .rs_pat_sym        (eq_rs_sym),
      .rs_pat_cell_offset(cfg_cell_id[1:0]),
      .rs_pat_mask       (rs_data_mask),
      .rs_pat_kprime     (rs_data_kprime_mask),
      .rs_pat_rb_first   (rs_data_rb_first),
      .rs_pat_rb_span    (rs_data_rb_span),
      .rs_pat_gap        (rs_data_gap),
      .rs_pat_none       (rs_data_none),
      .rs_pat_ssb_symbol (rs_data_ssb_symbol),
      .rs_pat_sc_offset  (rs_data_sc_offset)
  );

  // Data RE stream, one cycle after the start
  reg  rs_data_go;
  wire rs_data_busy;
  wire rs_data_kprime;
  wire rs_data_advance;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_data_go <= 1'b0;
    end else if (seq_srst) begin
      rs_data_go <= 1'b0;
    end else begin
      rs_data_go <= eq_rs_start;
    end
  end

  snp_rs_scan u_data_scan (
      .clk                (clk),
      .rst_n              (rst_n),
      .test_en            (test_en),
      .rs_scan_clr        (seq_srst),
      .rs_scan_start      (eq_rs_start),
      .rs_scan_go         (rs_data_go),
      .rs_scan_mask_in    (rs_data_mask),
      .rs_scan_kprime_in  (rs_data_kprime_mask),
      .rs_scan_rb_first_in(rs_data_rb_first),
      .rs_scan_rb_span_in (rs_data_rb_span),
      .rs_scan_offset_in  (rs_data_sc_offset),
      .rs_scan_gap_in     (rs_data_gap),
      .rs_scan_none_in    (rs_data_none),
      .rs_scan_ready      (eq_rs_ready),
      .rs_scan_valid      (rs_data_valid),
      .rs_scan_sc         (rs_data_sc),
      .rs_scan_kprime     (rs_data_kprime),
      .rs_scan_last       (rs_data_last),
      .rs_scan_empty      (rs_data_empty),
      .rs_scan_advance    (rs_data_advance),
      .rs_scan_busy       (rs_data_busy)
  );

  // Stay busy through the empty pulse, because a gated clock would hold it high
  assign rs_idle = !rs_dmrs_busy && !rs_gold_busy && !rs_data_busy && !rs_data_go &&
      !rs_dmrs_empty && !rs_data_empty;

endmodule

// Equalizer and LLR unit

module snp_eq (
    clk,
    rst_n,
    test_en,
    seq_srst,
    seq_job_valid,
    seq_job_ctx,
    seq_job_bank,
    seq_job_late,
    seq_job_desc,
    grid_written,
    eq_grid_req,
    eq_grid_bank,
    eq_grid_sym,
    eq_grid_sc,
    grid_eq_gnt,
    grid_eq_rvalid,
    grid_eq_rdata,
    grid_eq_rexp0,
    grid_eq_rexp1,
    grid_eq_rflag,
    eq_rs_start,
    eq_rs_desc,
    eq_rs_sym,
    rs_data_valid,
    eq_rs_ready,
    rs_data_sc,
    rs_data_last,
    rs_data_empty,
    chest_est_ready,
    chest_est_early,
    chest_est_fill,
    chest_ctx_exp,
    eq_est_req,
    eq_est_ctx,
    eq_est_sym,
    eq_est_sc,
    chest_est_rvalid,
    chest_est_rdata,
    chest_est_noise,
    eq_sym_done,
    eq_sym_done_ctx,
    eq_sym_done_sym,
    eq_job_done,
    eq_job_done_ctx,
    eq_job_done_flagged,
    eq_closing,
    cfg_llr_scale,
    axis_tvalid,
    axis_tready,
    axis_tdata,
    axis_tkeep,
    axis_tid,
    axis_tuser,
    axis_tlast,
    eq_idle
);

  `include "snp_defs.vh"
  `include "snp_regs.vh"

  localparam integer WRITTEN_FLAGS = SNP_BANKS * SNP_SYMBOLS;
  localparam integer READY_FLAGS = SNP_JOB_CTX * SNP_SYMBOLS;
  localparam integer CTX_EXP_WIDTH = SNP_JOB_CTX * SNP_EXP_W;

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire seq_srst;
  input wire seq_job_valid;
  input wire [SNP_JOB_CTX_W-1:0] seq_job_ctx;
  input wire seq_job_bank;
  input wire seq_job_late;
  input wire [SNP_DESC_W-1:0] seq_job_desc;
  input wire [WRITTEN_FLAGS-1:0] grid_written;
  output wire eq_grid_req;
  output wire eq_grid_bank;
  output wire [SNP_SYM_W-1:0] eq_grid_sym;
  output wire [SNP_SC_W-1:0] eq_grid_sc;
  input wire grid_eq_gnt;
  input wire grid_eq_rvalid;
  input wire [SNP_RE_PAIR_W-1:0] grid_eq_rdata;
  input wire [SNP_EXP_W-1:0] grid_eq_rexp0;
  input wire [SNP_EXP_W-1:0] grid_eq_rexp1;
  input wire grid_eq_rflag;
  output wire eq_rs_start;
  output wire [SNP_DESC_W-1:0] eq_rs_desc;
  output wire [SNP_SYM_W-1:0] eq_rs_sym;
  input wire rs_data_valid;
  output wire eq_rs_ready;
  input wire [SNP_SC_W-1:0] rs_data_sc;
  input wire rs_data_last;
  input wire rs_data_empty;
  input wire [READY_FLAGS-1:0] chest_est_ready;
  input wire [READY_FLAGS-1:0] chest_est_early;
  input wire [SNP_SC_W-1:0] chest_est_fill;
  input wire [CTX_EXP_WIDTH-1:0] chest_ctx_exp;
  output reg eq_est_req;
  output reg [SNP_JOB_CTX_W-1:0] eq_est_ctx;
  output reg [SNP_SYM_W-1:0] eq_est_sym;
  output reg [SNP_SC_W-1:0] eq_est_sc;
  input wire chest_est_rvalid;
  input wire [SNP_EST_WORD_W-1:0] chest_est_rdata;
  input wire [SNP_NOISE_W-1:0] chest_est_noise;
  output wire eq_sym_done;
  output wire [SNP_JOB_CTX_W-1:0] eq_sym_done_ctx;
  output wire [SNP_SYM_W-1:0] eq_sym_done_sym;
  output reg eq_job_done;
  output reg [SNP_JOB_CTX_W-1:0] eq_job_done_ctx;
  output reg eq_job_done_flagged;
  output wire eq_closing;
  input wire [SNP_EQ_LLR_SCALE_W-1:0] cfg_llr_scale;
  output wire axis_tvalid;
  input wire axis_tready;
  output wire [SNP_TDATA_W-1:0] axis_tdata;
  output wire [SNP_TKEEP_W-1:0] axis_tkeep;
  output wire [SNP_TID_W-1:0] axis_tid;
  output wire [SNP_TUSER_W-1:0] axis_tuser;
  output wire axis_tlast;
  output wire eq_idle;

  localparam integer EXP_WIDTH = 10;
  localparam integer EST_LATENCY = 6;
  localparam integer SOLVE_LATENCY = 29;
  localparam integer LLR_LATENCY = 10;
  localparam integer BEAT_LATENCY = SOLVE_LATENCY + LLR_LATENCY;
  localparam integer CREDIT_ROOM = SNP_OUT_FIFO_DEPTH - 2;
  localparam [6:0] CREDIT_LIMIT = CREDIT_ROOM[6:0];
  localparam integer OUT_ADDR_WIDTH = 6;

  // Scanner
  wire       eq_issue;
  wire [2:0] eq_issue_ctx;
  wire       eq_issue_last;
  wire       eq_issue_two;
  wire [1:0] eq_issue_mod;
  wire       eq_issue_format;
  wire [3:0] eq_issue_tag;
  wire       eq_nodata_done;
  wire [2:0] eq_nodata_ctx;
  wire       eq_scan_idle;
  reg  [6:0] eq_reserved;
  wire       eq_out_pop;

  // Estimate reads in flight, cleared by the soft reset
  localparam integer ISSUE_WIDTH = 3 + 4 + 4 + 5 + 4 + 1 + 1 + 2 + 1;
  reg [EST_LATENCY-1:0] eq_issue_valid;
  wire [EST_LATENCY*ISSUE_WIDTH-1:0] eq_issue_meta;

  snp_eq_scan u_scan (
      .clk             (clk),
      .rst_n           (rst_n),
      .test_en         (test_en),
      .seq_srst        (seq_srst),
      .seq_job_valid   (seq_job_valid),
      .seq_job_ctx     (seq_job_ctx),
      .seq_job_bank    (seq_job_bank),
      .seq_job_late    (seq_job_late),
      .seq_job_desc    (seq_job_desc),
      .grid_written    (grid_written),
      .chest_est_ready (chest_est_ready),
      .chest_est_early (chest_est_early),
      .chest_est_fill  (chest_est_fill),
      .scan_est_return (eq_issue_valid[EST_LATENCY-1]),
      .eq_grid_req     (eq_grid_req),
      .eq_grid_bank    (eq_grid_bank),
      .eq_grid_sym     (eq_grid_sym),
      .eq_grid_sc      (eq_grid_sc),
      .grid_eq_gnt     (grid_eq_gnt),
      .eq_rs_start     (eq_rs_start),
      .eq_rs_desc      (eq_rs_desc),
      .eq_rs_sym       (eq_rs_sym),
      .rs_data_valid   (rs_data_valid),
      .eq_rs_ready     (eq_rs_ready),
      .rs_data_sc      (rs_data_sc),
      .rs_data_last    (rs_data_last),
      .rs_data_empty   (rs_data_empty),
      .eq_sym_done     (eq_sym_done),
      .eq_sym_done_ctx (eq_sym_done_ctx),
      .eq_sym_done_sym (eq_sym_done_sym),
      .scan_credit_ok  (eq_reserved <= CREDIT_LIMIT),
      .scan_issue      (eq_issue),
      .scan_ctx        (eq_issue_ctx),
      .scan_issue_last (eq_issue_last),
      .scan_two_layers (eq_issue_two),
      .scan_modulation (eq_issue_mod),
      .scan_format     (eq_issue_format),
      .scan_tag        (eq_issue_tag),
      .scan_nodata_done(eq_nodata_done),
      .scan_nodata_ctx (eq_nodata_ctx),
      .scan_idle       (eq_scan_idle)
  );

  // Reserve output FIFO space at issue, free it as beats leave the FIFO
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_reserved <= 7'd0;
    end else if (seq_srst) begin
      eq_reserved <= 7'd0;
    end else begin
      eq_reserved <= eq_reserved + (eq_issue ? (eq_issue_two ? 7'd2 : 7'd1) : 7'd0) -
          {6'd0, eq_out_pop};
    end
  end

  // Estimate read one cycle after the grant
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_est_req <= 1'b0;
    end else begin
      eq_est_req <= eq_issue && !seq_srst;
    end
  end

  always @(posedge clk) begin
    if (eq_issue) begin
      eq_est_ctx <= eq_issue_ctx;
      eq_est_sym <= eq_grid_sym;
      eq_est_sc  <= eq_grid_sc;
    end
  end

  // RE position: resource block by multiplying by 683 / 8192
  wire [18:0] eq_sc_wide = {10'd0, eq_grid_sc};
  wire [18:0] eq_sc_scaled = (eq_sc_wide << 9) + (eq_sc_wide << 7) + (eq_sc_wide << 5) +
      (eq_sc_wide << 3) + (eq_sc_wide << 1) + eq_sc_wide;
  wire [4:0] eq_rb = eq_sc_scaled[17:13];
  wire [8:0] eq_rb_wide = {4'd0, eq_rb};
  wire [8:0] eq_sc_in_rb = eq_grid_sc - (eq_rb_wide << 3) - (eq_rb_wide << 2);

  // Issue metadata until the estimate returns
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_issue_valid <= {EST_LATENCY{1'b0}};
    end else if (seq_srst) begin
      eq_issue_valid <= {EST_LATENCY{1'b0}};
    end else begin
      eq_issue_valid <= {eq_issue_valid[EST_LATENCY-2:0], eq_issue};
    end
  end

  // Open each issue stage for the edge that moves an RE into it
  wire [EST_LATENCY-1:0] eq_issue_load = {eq_issue_valid[EST_LATENCY-2:0], eq_issue};
  wire [EST_LATENCY-1:0] eq_issue_clk;
  wire [ISSUE_WIDTH-1:0] eq_issue_entry = {
    eq_issue_ctx,
    eq_issue_tag,
    eq_grid_sym,
    eq_rb,
    eq_sc_in_rb[3:0],
    eq_issue_last,
    eq_issue_two,
    eq_issue_mod,
    eq_issue_format
  };

  genvar stage;
  generate
    for (stage = 0; stage < EST_LATENCY; stage = stage + 1) begin : g_issue
      snp_clk_gate u_gate_issue (
          .clk    (clk),
          .en     (eq_issue_load[stage]),
          .test_en(test_en),
          .gclk   (eq_issue_clk[stage])
      );

      reg [ISSUE_WIDTH-1:0] eq_issue_stage;

      if (stage == 0) begin : g_first
        always @(posedge eq_issue_clk[stage]) begin
          eq_issue_stage <= eq_issue_entry;
        end
      end else begin : g_next
        always @(posedge eq_issue_clk[stage]) begin
          eq_issue_stage <= eq_issue_meta[(stage-1)*ISSUE_WIDTH+:ISSUE_WIDTH];
        end
      end

      assign eq_issue_meta[stage*ISSUE_WIDTH+:ISSUE_WIDTH] = eq_issue_stage;
    end
  endgenerate

  // Hold the grid word until the estimate arrives
  reg [63:0] eq_grid_data_s4;
  reg [63:0] eq_grid_data_s5;
  reg [63:0] eq_grid_data_s6;
  reg [ 5:0] eq_grid_exp0_s4;
  reg [ 5:0] eq_grid_exp0_s5;
  reg [ 5:0] eq_grid_exp0_s6;
  reg [ 5:0] eq_grid_exp1_s4;
  reg [ 5:0] eq_grid_exp1_s5;
  reg [ 5:0] eq_grid_exp1_s6;
  reg        eq_grid_flag_s4;
  reg        eq_grid_flag_s5;
  reg        eq_grid_flag_s6;

  // The grid word arrives with the third issue stage, and its gate opens on
  // that stage rather than on grid_eq_rvalid, which the soft reset does not stop.
  always @(posedge eq_issue_clk[3]) begin
    eq_grid_data_s4 <= grid_eq_rdata;
    eq_grid_exp0_s4 <= grid_eq_rexp0;
    eq_grid_exp1_s4 <= grid_eq_rexp1;
    eq_grid_flag_s4 <= grid_eq_rflag;
  end

  always @(posedge eq_issue_clk[4]) begin
    eq_grid_data_s5 <= eq_grid_data_s4;
    eq_grid_exp0_s5 <= eq_grid_exp0_s4;
    eq_grid_exp1_s5 <= eq_grid_exp1_s4;
    eq_grid_flag_s5 <= eq_grid_flag_s4;
  end

  always @(posedge eq_issue_clk[5]) begin
    eq_grid_data_s6 <= eq_grid_data_s5;
    eq_grid_exp0_s6 <= eq_grid_exp0_s5;
    eq_grid_exp1_s6 <= eq_grid_exp1_s5;
    eq_grid_flag_s6 <= eq_grid_flag_s5;
  end

  // Align a grid component to the reference exponent
  function signed [15:0] align;
    input signed [15:0] value;
    input signed [5:0] exponent;
    input signed [5:0] reference;
    reg signed [ 6:0] difference;
    reg        [ 4:0] amount;
    reg signed [32:0] wide;
    begin
      difference = {exponent[5], exponent} - {reference[5], reference};
      if (difference > 7'sd0) begin
        amount = difference > 7'sd16 ? 5'd16 : difference[4:0];
        wide   = {{17{value[15]}}, value} <<< amount;
        if (wide > 33'sd32767) begin
          align = 16'sd32767;
        end else if (wide < -33'sd32768) begin
          align = -16'sd32768;
        end else begin
          align = wide[15:0];
        end
      end else if (difference == 7'sd0) begin
        align = value;
      end else begin
        amount = difference < -7'sd16 ? 5'd16 : 5'd0 - difference[4:0];
        wide   = (({{17{value[15]}}, value} >>> (amount - 5'd1)) + 33'sd1) >>> 1;
        align  = wide[15:0];
      end
    end
  endfunction

  // Select the reference exponent a stage early to start the align path at a flop
  wire [ISSUE_WIDTH-1:0] eq_meta_s5 = eq_issue_meta[(EST_LATENCY-2)*ISSUE_WIDTH+:ISSUE_WIDTH];
  wire [            2:0] eq_ctx_s5 = eq_meta_s5[ISSUE_WIDTH-1-:3];
  reg  [            5:0] eq_reference;

  always @(posedge eq_issue_clk[5]) begin
    eq_reference <= chest_ctx_exp[eq_ctx_s5*SNP_EXP_W+:SNP_EXP_W];
  end

  wire [ISSUE_WIDTH-1:0] eq_meta_s6 = eq_issue_meta[(EST_LATENCY-1)*ISSUE_WIDTH+:ISSUE_WIDTH];
  wire                   eq_two_s6 = eq_meta_s6[3];
  wire [           15:0] eq_y0_re = align(eq_grid_data_s6[15:0], eq_grid_exp0_s6, eq_reference);
  wire [           15:0] eq_y0_im = align(eq_grid_data_s6[31:16], eq_grid_exp0_s6, eq_reference);
  wire [           15:0] eq_y1_re = align(eq_grid_data_s6[47:32], eq_grid_exp1_s6, eq_reference);
  wire [           15:0] eq_y1_im = align(eq_grid_data_s6[63:48], eq_grid_exp1_s6, eq_reference);
  wire [           63:0] eq_layer0 = chest_est_rdata[63:0];
  wire [           63:0] eq_layer1 = eq_two_s6 ? chest_est_rdata[127:64] : 64'd0;
  wire [           23:0] eq_noise = chest_est_noise == 24'd0 ? 24'd1 : chest_est_noise;

  // Layer passes: layer 0 now, layer 1 in the next cycle
  localparam integer PASS_WIDTH = 64 + 64;
  localparam integer PASS_Y_WIDTH = 64 + 24;
  localparam integer BEAT_META = ISSUE_WIDTH + 1 + 1 + 8;
  localparam integer SELECT_COPIES = 3;
  localparam integer META_ADDR_WIDTH = 6;
  localparam integer SOLVE_MULS = 7;
  localparam integer MUL_CLOCKS = SOLVE_MULS + 3;
  reg eq_pass_valid;
  reg eq_pass_first;
  reg eq_pass_second;
  reg [PASS_WIDTH-1:0] eq_pass;
  reg [PASS_Y_WIDTH-1:0] eq_pass_y;
  reg eq_second_valid;
  reg [SELECT_COPIES-1:0] eq_second_select;
  reg [BEAT_META-1:0] eq_second_meta;
  wire [ISSUE_WIDTH-1:0] eq_meta_first = {
    eq_meta_s6[ISSUE_WIDTH-1:5], eq_meta_s6[4] & !eq_two_s6, eq_meta_s6[3:0]
  };
  wire eq_second_next = eq_issue_valid[EST_LATENCY-1] && eq_two_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_pass_valid   <= 1'b0;
      eq_second_valid <= 1'b0;
    end else if (seq_srst) begin
      eq_pass_valid   <= 1'b0;
      eq_second_valid <= 1'b0;
    end else begin
      eq_pass_valid   <= eq_issue_valid[EST_LATENCY-1] || eq_second_valid;
      eq_second_valid <= eq_second_next;
    end
  end

  // Copy the layer 1 select, one copy per slice of the pass register
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_second_select <= {SELECT_COPIES{1'b0}};
    end else if (seq_srst) begin
      eq_second_select <= {SELECT_COPIES{1'b0}};
    end else begin
      eq_second_select <= {SELECT_COPIES{eq_second_next}};
    end
  end

  // Swap the layers for the second pass of an RE
  wire eq_pass_next = eq_issue_valid[EST_LATENCY-1] || eq_second_valid;
  wire eq_pass_clk;
  wire eq_pass_y_clk;
  wire eq_second_clk;

  snp_clk_gate u_gate_pass (
      .clk    (clk),
      .en     (eq_pass_next),
      .test_en(test_en),
      .gclk   (eq_pass_clk)
  );

  always @(posedge eq_pass_clk) begin
    if (eq_second_select[0]) begin
      eq_pass[PASS_WIDTH-1-:64] <= eq_pass[PASS_WIDTH-65-:64];
    end else begin
      eq_pass[PASS_WIDTH-1-:64] <= eq_layer0;
    end
    if (eq_second_select[1]) begin
      eq_pass[PASS_WIDTH-65-:64] <= eq_pass[PASS_WIDTH-1-:64];
    end else begin
      eq_pass[PASS_WIDTH-65-:64] <= eq_layer1;
    end
    eq_pass_first  <= !eq_second_select[2] && eq_two_s6;
    eq_pass_second <= eq_second_select[2];
  end

  // Keep the grid word of an RE for both passes
  snp_clk_gate u_gate_pass_y (
      .clk    (clk),
      .en     (eq_issue_valid[EST_LATENCY-1]),
      .test_en(test_en),
      .gclk   (eq_pass_y_clk)
  );

  always @(posedge eq_pass_y_clk) begin
    eq_pass_y <= {eq_y1_im, eq_y1_re, eq_y0_im, eq_y0_re, eq_noise};
  end

  // Metadata of the layer 1 beat, one cycle behind layer 0
  snp_clk_gate u_gate_second (
      .clk    (clk),
      .en     (eq_second_next),
      .test_en(test_en),
      .gclk   (eq_second_clk)
  );

  always @(posedge eq_second_clk) begin
    eq_second_meta <= {eq_meta_s6, 1'b1, eq_grid_flag_s6, cfg_llr_scale};
  end

  // Stage valids and clocks of the solve and the LLRs
  reg  [BEAT_LATENCY-1:0] eq_beat_valid;
  wire [  BEAT_LATENCY:0] eq_stage_valid = {eq_beat_valid, eq_pass_valid};
  wire [  BEAT_LATENCY:1] eq_stage_clk;
  wire [  MUL_CLOCKS-1:0] eq_mul_clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_beat_valid <= {BEAT_LATENCY{1'b0}};
    end else if (seq_srst) begin
      eq_beat_valid <= {BEAT_LATENCY{1'b0}};
    end else begin
      eq_beat_valid <= {eq_beat_valid[BEAT_LATENCY-2:0], eq_pass_valid};
    end
  end

  snp_eq_clocks #(
      .STAGES(BEAT_LATENCY),
      .MULS  (MUL_CLOCKS)
  ) u_clocks (
      .clk        (clk),
      .test_en    (test_en),
      .stage_valid(eq_stage_valid),
      .stage_clk  (eq_stage_clk),
      .mul_clk    (eq_mul_clk)
  );

  // Beat metadata from the pass register to the LLRs and the output
  wire [BEAT_META-1:0] eq_pass_meta = eq_second_select[2] ? eq_second_meta :
      {eq_meta_first, 1'b0, eq_grid_flag_s6, cfg_llr_scale};
  wire [BEAT_META-1:0] eq_meta_llr;
  wire [BEAT_META-1:0] eq_meta_out;

  snp_eq_line #(
      .WIDTH     (BEAT_META),
      .DEPTH     (BEAT_LATENCY),
      .ADDR_WIDTH(META_ADDR_WIDTH),
      .TAPS      (2)
  ) u_meta_line (
      .clk            (clk),
      .rst_n          (rst_n),
      .test_en        (test_en),
      .seq_srst       (seq_srst),
      .line_write     (eq_pass_next),
      .line_write_data(eq_pass_meta),
      .line_read      ({eq_stage_valid[BEAT_LATENCY-1], eq_stage_valid[SOLVE_LATENCY-1]}),
      .line_tap_clk   ({eq_stage_clk[BEAT_LATENCY], eq_stage_clk[SOLVE_LATENCY]}),
      .line_read_data ({eq_meta_out, eq_meta_llr})
  );

  // Solve
  wire [63:0] eq_hk = eq_pass[PASS_WIDTH-1-:64];
  wire [63:0] eq_ho = eq_pass[PASS_WIDTH-65-:64];
  wire [63:0] eq_y = eq_pass_y[87:24];
  wire signed [15:0] eq_x_re;
  wire signed [15:0] eq_x_im;
  wire [15:0] eq_sinr_mantissa;
  wire signed [EXP_WIDTH-1:0] eq_sinr_exponent;

  snp_eq_solve #(
      .EXP_WIDTH(EXP_WIDTH)
  ) u_solve (
      .clk              (clk),
      .rst_n            (rst_n),
      .test_en          (test_en),
      .seq_srst         (seq_srst),
      .stage_clk        (eq_stage_clk[SOLVE_LATENCY:1]),
      .mul_clk          (eq_mul_clk[SOLVE_MULS-1:0]),
      .valid_s10        (eq_stage_valid[10]),
      .valid_s11        (eq_stage_valid[11]),
      .valid_s13        (eq_stage_valid[13]),
      .valid_s21        (eq_stage_valid[21]),
      .valid_s24        (eq_stage_valid[24]),
      .pair_first       (eq_pass_first),
      .pair_second      (eq_pass_second),
      .hk0_re           (eq_hk[15:0]),
      .hk0_im           (eq_hk[31:16]),
      .hk1_re           (eq_hk[47:32]),
      .hk1_im           (eq_hk[63:48]),
      .ho0_re           (eq_ho[15:0]),
      .ho0_im           (eq_ho[31:16]),
      .ho1_re           (eq_ho[47:32]),
      .ho1_im           (eq_ho[63:48]),
      .y0_re            (eq_y[15:0]),
      .y0_im            (eq_y[31:16]),
      .y1_re            (eq_y[47:32]),
      .y1_im            (eq_y[63:48]),
      .noise            (eq_pass_y[23:0]),
      .x_re_s29         (eq_x_re),
      .x_im_s29         (eq_x_im),
      .sinr_mantissa_s29(eq_sinr_mantissa),
      .sinr_exponent_s29(eq_sinr_exponent)
  );

  // LLRs
  wire [63:0] eq_payload;
  wire [ 7:0] eq_keep;

  snp_eq_llr #(
      .EXP_WIDTH(EXP_WIDTH)
  ) u_llr (
      .clk          (clk),
      .rst_n        (rst_n),
      .test_en      (test_en),
      .seq_srst     (seq_srst),
      .stage_clk    (eq_stage_clk[BEAT_LATENCY:SOLVE_LATENCY+1]),
      .scale_clk    (eq_mul_clk[SOLVE_MULS]),
      .weight_clk   (eq_mul_clk[SOLVE_MULS+1]),
      .product_clk  (eq_mul_clk[SOLVE_MULS+2]),
      .valid_s0     (eq_stage_valid[SOLVE_LATENCY]),
      .valid_s8     (eq_stage_valid[BEAT_LATENCY-2]),
      .x_re         (eq_x_re),
      .x_im         (eq_x_im),
      .sinr_mantissa(eq_sinr_mantissa),
      .sinr_exponent(eq_sinr_exponent),
      .modulation   (eq_meta_llr[12:11]),
      .llr_scale    (eq_meta_llr[7:0]),
      .symbol_format(eq_meta_llr[10]),
      .payload_s10  (eq_payload),
      .keep_s10     (eq_keep)
  );

  // Output beat
  wire [2:0] eq_out_ctx = eq_meta_out[BEAT_META-1-:3];
  wire [3:0] eq_out_tag = eq_meta_out[BEAT_META-4-:4];
  wire [3:0] eq_out_sym = eq_meta_out[BEAT_META-8-:4];
  wire [4:0] eq_out_rb = eq_meta_out[BEAT_META-12-:5];
  wire [3:0] eq_out_sc = eq_meta_out[BEAT_META-17-:4];
  wire eq_out_last = eq_meta_out[14];
  wire eq_out_layer = eq_meta_out[9];
  wire eq_out_flag = eq_meta_out[8];
  wire [15:0] eq_out_user = {1'b0, eq_out_sc, eq_out_rb, eq_out_sym, eq_out_layer, eq_out_flag};
  wire eq_out_idle;
  wire eq_out_done;
  wire [2:0] eq_out_done_ctx;
  wire eq_out_done_flagged;

  snp_eq_out #(
      .DEPTH     (SNP_OUT_FIFO_DEPTH),
      .ADDR_WIDTH(OUT_ADDR_WIDTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .test_en(test_en),
      .seq_srst(seq_srst),
      .seq_job_valid(seq_job_valid),
      .seq_job_ctx(seq_job_ctx),
      .out_push(eq_beat_valid[BEAT_LATENCY-1] && !seq_srst),
      .out_push_entry({eq_out_ctx, eq_out_last, eq_out_user, eq_out_tag, eq_keep, eq_payload}),
      .out_pop(eq_out_pop),
      .out_idle(eq_out_idle),
      .out_job_done(eq_out_done),
      .out_job_done_ctx(eq_out_done_ctx),
      .out_job_done_flagged(eq_out_done_flagged),
      .eq_closing(eq_closing),
      .axis_tvalid(axis_tvalid),
      .axis_tready(axis_tready),
      .axis_tdata(axis_tdata),
      .axis_tkeep(axis_tkeep),
      .axis_tid(axis_tid),
      .axis_tuser(axis_tuser),
      .axis_tlast(axis_tlast)
  );

  // Merge job completions, a job with no beats waits one cycle on a clash
  reg       eq_nodata_pending;
  reg [2:0] eq_nodata_pending_ctx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_job_done         <= 1'b0;
      eq_job_done_flagged <= 1'b0;
      eq_nodata_pending   <= 1'b0;
    end else if (seq_srst) begin
      eq_job_done       <= 1'b0;
      eq_nodata_pending <= 1'b0;
    end else begin
      eq_job_done <= eq_out_done || eq_nodata_pending || eq_nodata_done;
      eq_job_done_flagged <= eq_out_done && eq_out_done_flagged;
      if (eq_out_done || eq_nodata_pending) begin
        eq_nodata_pending <= eq_nodata_done || (eq_out_done && eq_nodata_pending);
      end else begin
        eq_nodata_pending <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    eq_job_done_ctx <= eq_out_done ? eq_out_done_ctx :
        (eq_nodata_pending ? eq_nodata_pending_ctx : eq_nodata_ctx);
    if ((eq_out_done || eq_nodata_pending) && eq_nodata_done) begin
      eq_nodata_pending_ctx <= eq_nodata_ctx;
    end
  end

  // Stay busy until every completion has been presented
  assign eq_idle = eq_scan_idle && eq_out_idle && !(|eq_issue_valid) && !eq_pass_valid &&
      !eq_second_valid && !(|eq_beat_valid) && eq_reserved == 7'd0 && !eq_out_done &&
      !eq_nodata_done && !eq_nodata_pending && !eq_job_done && !eq_sym_done;

endmodule

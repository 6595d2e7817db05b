// FFT unit

module snp_fft (
    input  wire        clk,
    input  wire        clk_buf,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        seq_srst,
    input  wire [63:0] seq_count,
    input  wire        seq_buf_sleep,
    input  wire        fe_buf_we,
    input  wire [10:0] fe_buf_addr,
    input  wire [63:0] fe_buf_wdata,
    input  wire        seq_fft_req_valid,
    output wire        fft_req_ready,
    input  wire [15:0] seq_fft_req_start,
    input  wire        seq_fft_req_bank,
    input  wire [ 3:0] seq_fft_req_sym,
    input  wire [ 4:0] seq_fft_req_gain,
    input  wire [ 3:0] seq_fft_req_shift0,
    input  wire [ 3:0] seq_fft_req_shift1,
    input  wire [ 5:0] seq_fft_req_adv,
    input  wire        seq_fft_req_search,
    input  wire        seq_fft_req_late,
    input  wire [31:0] seq_fft_req_rot_inc,
    input  wire [11:0] seq_fft_req_rot_offset,
    input  wire        chest_ifft_valid,
    output wire        fft_ifft_ready,
    input  wire [63:0] chest_ifft_data,
    input  wire        chest_ifft_last,
    output wire        fft_out_valid,
    output wire [ 8:0] fft_out_bin,
    output wire        fft_out_ant,
    output wire [15:0] fft_out_re,
    output wire [15:0] fft_out_im,
    output wire [ 5:0] fft_out_exp,
    output wire        fft_out_bank,
    output wire [ 3:0] fft_out_sym,
    output wire [ 4:0] fft_out_gain,
    output wire        fft_out_overrun,
    output wire        fft_out_inverse,
    output wire        fft_out_search,
    output wire        fft_out_last,
    output wire        fft_done_valid,
    output wire        fft_done_bank,
    output wire [ 3:0] fft_done_sym,
    output wire        fft_done_overrun,
    output wire        fft_done_search,
    output wire        fft_cp_valid,
    output wire [ 3:0] fft_cp_sym,
    output wire        fft_cp_bank,
    output wire [39:0] fft_cp_re,
    output wire [39:0] fft_cp_im,
    output reg         fft_idle
);

  `include "snp_defs.vh"
  `include "snp_fft_defs.vh"

  localparam integer DATA_WIDTH = SNP_FFT_INTERNAL_W;
  localparam integer EXTEND_WIDTH = DATA_WIDTH - SNP_SAMPLE_W;

  // Scheduler to feeder
  wire        fft_word_valid;
  wire [63:0] fft_word_data;
  wire        fft_word_pop;
  wire        fft_frame_valid;
  wire [21:0] fft_frame_data;
  wire        fft_frame_pop;
  wire        fft_cp_ready;
  wire [39:0] fft_cp_sum_re;
  wire [39:0] fft_cp_sum_im;
  wire        fft_cp_pop;
  wire        fft_sched_busy;

  // Feeder to pipeline and output stage
  wire        fft_token_valid;
  wire [15:0] fft_token_re;
  wire [15:0] fft_token_im;
  wire        fft_token_inverse;
  wire        fft_meta_push;
  wire [22:0] fft_meta_data;
  wire        fft_shift_push;
  wire [ 5:0] fft_shift_data;
  wire        fft_feed_busy;
  wire        fft_feed_flushing;
  wire        fft_out_busy;

  // Pipeline taps, one per stage boundary
  wire [13:0] fft_valid;
  wire [20:0] fft_re            [0:13];
  wire [20:0] fft_im            [0:13];
  wire [13:0] fft_inverse;
  wire [ 3:0] fft_rotate_busy;

  snp_fft_sched u_sched (
      .clk           (clk),
      .clk_buf       (clk_buf),
      .rst_n         (rst_n),
      .test_en       (test_en),
      .srst          (seq_srst),
      .count         (seq_count[15:0]),
      .buf_sleep     (seq_buf_sleep),
      .fe_buf_we     (fe_buf_we),
      .fe_buf_addr   (fe_buf_addr),
      .fe_buf_wdata  (fe_buf_wdata),
      .req_valid     (seq_fft_req_valid),
      .req_ready     (fft_req_ready),
      .req_start     (seq_fft_req_start),
      .req_bank      (seq_fft_req_bank),
      .req_sym       (seq_fft_req_sym),
      .req_gain      (seq_fft_req_gain),
      .req_shift0    (seq_fft_req_shift0),
      .req_shift1    (seq_fft_req_shift1),
      .req_adv       (seq_fft_req_adv),
      .req_search    (seq_fft_req_search),
      .req_late      (seq_fft_req_late),
      .req_rot_inc   (seq_fft_req_rot_inc),
      .req_rot_offset(seq_fft_req_rot_offset),
      .ifft_valid    (chest_ifft_valid),
      .ifft_ready    (fft_ifft_ready),
      .ifft_data     (chest_ifft_data),
      .word_valid    (fft_word_valid),
      .word_data     (fft_word_data),
      .word_pop      (fft_word_pop),
      .frame_valid   (fft_frame_valid),
      .frame_data    (fft_frame_data),
      .frame_pop     (fft_frame_pop),
      .feed_flushing (fft_feed_flushing),
      .cp_valid      (fft_cp_ready),
      .cp_re         (fft_cp_sum_re),
      .cp_im         (fft_cp_sum_im),
      .cp_pop        (fft_cp_pop),
      .busy          (fft_sched_busy)
  );

  snp_fft_feed u_feed (
      .clk          (clk),
      .rst_n        (rst_n),
      .test_en      (test_en),
      .srst         (seq_srst),
      .frame_valid  (fft_frame_valid),
      .frame_data   (fft_frame_data),
      .frame_pop    (fft_frame_pop),
      .word_valid   (fft_word_valid),
      .word_data    (fft_word_data),
      .word_pop     (fft_word_pop),
      .token_valid  (fft_token_valid),
      .token_re     (fft_token_re),
      .token_im     (fft_token_im),
      .token_inverse(fft_token_inverse),
      .meta_push    (fft_meta_push),
      .meta_data    (fft_meta_data),
      .shift_push   (fft_shift_push),
      .shift_data   (fft_shift_data),
      .flushing     (fft_feed_flushing),
      .busy         (fft_feed_busy)
  );

  assign fft_valid[0] = fft_token_valid;
  assign fft_re[0] = {{EXTEND_WIDTH{fft_token_re[15]}}, fft_token_re};
  assign fft_im[0] = {{EXTEND_WIDTH{fft_token_im[15]}}, fft_token_im};
  assign fft_inverse[0] = fft_token_inverse;

  // Pair 1, block 512. The first stage keeps 16 bits, because the halved
  // sum and difference of two inputs clamped to 32767 fit in 16 bits.
  snp_fft_bf #(
      .DELAY           (512),
      .DELAY_ADDR_WIDTH(9),
      .STORE_WIDTH     (16),
      .PHASE_BIT       (9),
      .SCALE           (1),
      .ROTATE          (0),
      .COUNT_INIT      (10'd0)
  ) u_bf_512a (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_en    (test_en),
      .srst       (seq_srst),
      .in_valid   (fft_valid[0]),
      .in_re      (fft_re[0]),
      .in_im      (fft_im[0]),
      .in_inverse (fft_inverse[0]),
      .out_valid  (fft_valid[1]),
      .out_re     (fft_re[1]),
      .out_im     (fft_im[1]),
      .out_inverse(fft_inverse[1])
  );

  snp_fft_bf #(
      .DELAY           (256),
      .DELAY_ADDR_WIDTH(8),
      .STORE_WIDTH     (21),
      .PHASE_BIT       (8),
      .SCALE           (0),
      .ROTATE          (1),
      .COUNT_INIT      (10'd512)
  ) u_bf_512b (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_en    (test_en),
      .srst       (seq_srst),
      .in_valid   (fft_valid[1]),
      .in_re      (fft_re[1]),
      .in_im      (fft_im[1]),
      .in_inverse (fft_inverse[1]),
      .out_valid  (fft_valid[2]),
      .out_re     (fft_re[2]),
      .out_im     (fft_im[2]),
      .out_inverse(fft_inverse[2])
  );

  snp_fft_rotate #(
      .LOG2_BLOCK(9),
      .COUNT_INIT(10'd256)
  ) u_rotate_512 (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_en    (test_en),
      .srst       (seq_srst),
      .in_valid   (fft_valid[2]),
      .in_re      (fft_re[2]),
      .in_im      (fft_im[2]),
      .in_inverse (fft_inverse[2]),
      .out_valid  (fft_valid[3]),
      .out_re     (fft_re[3]),
      .out_im     (fft_im[3]),
      .out_inverse(fft_inverse[3]),
      .busy       (fft_rotate_busy[0])
  );

  // Pair 2, block 128
  snp_fft_bf #(
      .DELAY           (128),
      .DELAY_ADDR_WIDTH(7),
      .STORE_WIDTH     (21),
      .PHASE_BIT       (7),
      .SCALE           (1),
      .ROTATE          (0),
      .COUNT_INIT      (10'd256)
  ) u_bf_128a (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_en    (test_en),
      .srst       (seq_srst),
      .in_valid   (fft_valid[3]),
      .in_re      (fft_re[3]),
      .in_im      (fft_im[3]),
      .in_inverse (fft_inverse[3]),
      .out_valid  (fft_valid[4]),
      .out_re     (fft_re[4]),
      .out_im     (fft_im[4]),
      .out_inverse(fft_inverse[4])
  );

  snp_fft_bf #(
      .DELAY           (64),
      .DELAY_ADDR_WIDTH(6),
      .STORE_WIDTH     (21),
      .PHASE_BIT       (6),
      .SCALE           (0),
      .ROTATE          (1),
      .COUNT_INIT      (10'd128)
  ) u_bf_128b (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_en    (test_en),
      .srst       (seq_srst),
      .in_valid   (fft_valid[4]),
      .in_re      (fft_re[4]),
      .in_im      (fft_im[4]),
      .in_inverse (fft_inverse[4]),
      .out_valid  (fft_valid[5]),
      .out_re     (fft_re[5]),
      .out_im     (fft_im[5]),
      .out_inverse(fft_inverse[5])
  );

  snp_fft_rotate #(
      .LOG2_BLOCK(7),
      .COUNT_INIT(10'd64)
  ) u_rotate_128 (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_en    (test_en),
      .srst       (seq_srst),
      .in_valid   (fft_valid[5]),
      .in_re      (fft_re[5]),
      .in_im      (fft_im[5]),
      .in_inverse (fft_inverse[5]),
      .out_valid  (fft_valid[6]),
      .out_re     (fft_re[6]),
      .out_im     (fft_im[6]),
      .out_inverse(fft_inverse[6]),
      .busy       (fft_rotate_busy[1])
  );

  // Pair 3, block 32
  snp_fft_bf #(
      .DELAY           (32),
      .DELAY_ADDR_WIDTH(5),
      .STORE_WIDTH     (21),
      .PHASE_BIT       (5),
      .SCALE           (1),
      .ROTATE          (0),
      .COUNT_INIT      (10'd64)
  ) u_bf_32a (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_en    (test_en),
      .srst       (seq_srst),
      .in_valid   (fft_valid[6]),
      .in_re      (fft_re[6]),
      .in_im      (fft_im[6]),
      .in_inverse (fft_inverse[6]),
      .out_valid  (fft_valid[7]),
      .out_re     (fft_re[7]),
      .out_im     (fft_im[7]),
      .out_inverse(fft_inverse[7])
  );

  snp_fft_bf #(
      .DELAY           (16),
      .DELAY_ADDR_WIDTH(4),
      .STORE_WIDTH     (21),
      .PHASE_BIT       (4),
      .SCALE           (0),
      .ROTATE          (1),
      .COUNT_INIT      (10'd32)
  ) u_bf_32b (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_en    (test_en),
      .srst       (seq_srst),
      .in_valid   (fft_valid[7]),
      .in_re      (fft_re[7]),
      .in_im      (fft_im[7]),
      .in_inverse (fft_inverse[7]),
      .out_valid  (fft_valid[8]),
      .out_re     (fft_re[8]),
      .out_im     (fft_im[8]),
      .out_inverse(fft_inverse[8])
  );

  snp_fft_rotate #(
      .LOG2_BLOCK(5),
      .COUNT_INIT(10'd16)
  ) u_rotate_32 (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_en    (test_en),
      .srst       (seq_srst),
      .in_valid   (fft_valid[8]),
      .in_re      (fft_re[8]),
      .in_im      (fft_im[8]),
      .in_inverse (fft_inverse[8]),
      .out_valid  (fft_valid[9]),
      .out_re     (fft_re[9]),
      .out_im     (fft_im[9]),
      .out_inverse(fft_inverse[9]),
      .busy       (fft_rotate_busy[2])
  );

  // Pair 4, block 8
  snp_fft_bf #(
      .DELAY           (8),
      .DELAY_ADDR_WIDTH(3),
      .STORE_WIDTH     (21),
      .PHASE_BIT       (3),
      .SCALE           (1),
      .ROTATE          (0),
      .COUNT_INIT      (10'd16)
  ) u_bf_8a (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_en    (test_en),
      .srst       (seq_srst),
      .in_valid   (fft_valid[9]),
      .in_re      (fft_re[9]),
      .in_im      (fft_im[9]),
      .in_inverse (fft_inverse[9]),
      .out_valid  (fft_valid[10]),
      .out_re     (fft_re[10]),
      .out_im     (fft_im[10]),
      .out_inverse(fft_inverse[10])
  );

  snp_fft_bf #(
      .DELAY           (4),
      .DELAY_ADDR_WIDTH(2),
      .STORE_WIDTH     (21),
      .PHASE_BIT       (2),
      .SCALE           (0),
      .ROTATE          (1),
      .COUNT_INIT      (10'd8)
  ) u_bf_8b (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_en    (test_en),
      .srst       (seq_srst),
      .in_valid   (fft_valid[10]),
      .in_re      (fft_re[10]),
      .in_im      (fft_im[10]),
      .in_inverse (fft_inverse[10]),
      .out_valid  (fft_valid[11]),
      .out_re     (fft_re[11]),
      .out_im     (fft_im[11]),
      .out_inverse(fft_inverse[11])
  );

  snp_fft_rotate #(
      .LOG2_BLOCK(3),
      .COUNT_INIT(10'd4)
  ) u_rotate_8 (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_en    (test_en),
      .srst       (seq_srst),
      .in_valid   (fft_valid[11]),
      .in_re      (fft_re[11]),
      .in_im      (fft_im[11]),
      .in_inverse (fft_inverse[11]),
      .out_valid  (fft_valid[12]),
      .out_re     (fft_re[12]),
      .out_im     (fft_im[12]),
      .out_inverse(fft_inverse[12]),
      .busy       (fft_rotate_busy[3])
  );

  // Last radix-2 stage
  snp_fft_bf #(
      .DELAY           (2),
      .DELAY_ADDR_WIDTH(1),
      .STORE_WIDTH     (21),
      .PHASE_BIT       (1),
      .SCALE           (1),
      .ROTATE          (0),
      .COUNT_INIT      (10'd4)
  ) u_bf_2 (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_en    (test_en),
      .srst       (seq_srst),
      .in_valid   (fft_valid[12]),
      .in_re      (fft_re[12]),
      .in_im      (fft_im[12]),
      .in_inverse (fft_inverse[12]),
      .out_valid  (fft_valid[13]),
      .out_re     (fft_re[13]),
      .out_im     (fft_im[13]),
      .out_inverse(fft_inverse[13])
  );

  snp_fft_out u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .test_en     (test_en),
      .srst        (seq_srst),
      .in_valid    (fft_valid[13]),
      .in_re       (fft_re[13]),
      .in_im       (fft_im[13]),
      .meta_push   (fft_meta_push),
      .meta_data   (fft_meta_data),
      .shift_push  (fft_shift_push),
      .shift_data  (fft_shift_data),
      .cp_valid    (fft_cp_ready),
      .cp_re       (fft_cp_sum_re),
      .cp_im       (fft_cp_sum_im),
      .cp_pop      (fft_cp_pop),
      .out_valid   (fft_out_valid),
      .out_bin     (fft_out_bin),
      .out_ant     (fft_out_ant),
      .out_re      (fft_out_re),
      .out_im      (fft_out_im),
      .out_exp     (fft_out_exp),
      .out_bank    (fft_out_bank),
      .out_sym     (fft_out_sym),
      .out_gain    (fft_out_gain),
      .out_overrun (fft_out_overrun),
      .out_inverse (fft_out_inverse),
      .out_search  (fft_out_search),
      .out_last    (fft_out_last),
      .done_valid  (fft_done_valid),
      .done_bank   (fft_done_bank),
      .done_sym    (fft_done_sym),
      .done_overrun(fft_done_overrun),
      .done_search (fft_done_search),
      .cp_out_valid(fft_cp_valid),
      .cp_out_sym  (fft_cp_sym),
      .cp_out_bank (fft_cp_bank),
      .cp_out_re   (fft_cp_re),
      .cp_out_im   (fft_cp_im),
      .busy        (fft_out_busy)
  );

  // Idle once no token is on its way and no request waits
  wire fft_pipe_busy = fft_feed_busy || fft_frame_valid || (|fft_valid) || (|fft_rotate_busy);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_idle <= 1'b1;
    end else begin
      fft_idle <= !(fft_pipe_busy || fft_sched_busy || fft_out_busy || seq_srst);
    end
  end

endmodule

// FFT input buffer and request scheduler

module snp_fft_sched (
    input  wire        clk,
    input  wire        clk_buf,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        srst,
    input  wire [15:0] count,
    input  wire        buf_sleep,
    input  wire        fe_buf_we,
    input  wire [10:0] fe_buf_addr,
    input  wire [63:0] fe_buf_wdata,
    input  wire        req_valid,
    output wire        req_ready,
    input  wire [15:0] req_start,
    input  wire        req_bank,
    input  wire [ 3:0] req_sym,
    input  wire [ 4:0] req_gain,
    input  wire [ 3:0] req_shift0,
    input  wire [ 3:0] req_shift1,
    input  wire [ 5:0] req_adv,
    input  wire        req_search,
    input  wire        req_late,
    input  wire [31:0] req_rot_inc,
    input  wire [11:0] req_rot_offset,
    input  wire        ifft_valid,
    output wire        ifft_ready,
    input  wire [63:0] ifft_data,
    output wire        word_valid,
    output wire [63:0] word_data,
    input  wire        word_pop,
    output wire        frame_valid,
    output wire [21:0] frame_data,
    input  wire        frame_pop,
    input  wire        feed_flushing,
    output wire        cp_valid,
    output wire [39:0] cp_re,
    output wire [39:0] cp_im,
    input  wire        cp_pop,
    output wire        busy
);

  `include "snp_defs.vh"
  `include "snp_fft_defs.vh"

  localparam integer REQ_WIDTH = 40;
  localparam integer REQ_COUNT_WIDTH = 3;
  localparam integer WORD_DEPTH = 4;
  localparam integer WORD_COUNT_WIDTH = 3;
  localparam integer FRAME_DEPTH = 2;
  localparam integer FRAME_COUNT_WIDTH = 2;
  localparam integer FRAME_WIDTH = 22;
  localparam integer SEARCH_WIDTH = 16 + 1 + SNP_SYM_W + SNP_GAIN_W + 2 * SNP_SHIFT_W +
      SNP_PHASE_W + SNP_FFT_ROT_OFFSET_W + 1;
  localparam integer SEARCH_COUNT_WIDTH = 4;

  // Frame word fields
  localparam integer FRAME_SHIFT0_LSB = 0;
  localparam integer FRAME_SHIFT1_LSB = 4;

  // Inverse input enters unscaled
  localparam [3:0] INVERSE_SHIFT = 4'd0;
  localparam integer FRAME_GAIN_LSB = 8;
  localparam integer FRAME_SYM_LSB = 13;
  localparam integer FRAME_BANK_BIT = 17;
  localparam integer FRAME_OVERRUN_BIT = 18;
  localparam integer FRAME_INVERSE_BIT = 19;
  localparam integer FRAME_ZERO_BIT = 20;
  localparam integer FRAME_SEARCH_BIT = 21;

  // Reader states
  localparam [1:0] READ_IDLE = 2'd0;
  localparam [1:0] READ_FORWARD = 2'd1;
  localparam [1:0] READ_INVERSE = 2'd2;

  localparam [31:0] WINDOW_WORD = SNP_FFT_N;
  localparam [31:0] LIMIT_WORD = SNP_BUF_SERVE_LIMIT;
  localparam [31:0] CP_LONG_WORD = SNP_CP_LONG;
  localparam [31:0] CP_SHORT_WORD = SNP_CP_SHORT;
  localparam [31:0] LAST_WORD = SNP_FFT_N - 1;
  localparam [31:0] WORD_DEPTH_WORD = WORD_DEPTH;
  localparam [15:0] WINDOW_SAMPLES = WINDOW_WORD[15:0];
  localparam [15:0] SERVE_LIMIT = LIMIT_WORD[15:0];
  localparam [5:0] CP_LONG = CP_LONG_WORD[5:0];
  localparam [5:0] CP_SHORT = CP_SHORT_WORD[5:0];
  localparam [3:0] SYM_LONG_FIRST = 4'd0;
  localparam [3:0] SYM_LONG_SECOND = 4'd7;
  localparam [8:0] LAST_INDEX = LAST_WORD[8:0];
  localparam [8:0] INDEX_ONE = 9'd1;
  localparam [10:0] ADDR_ONE = 11'd1;
  localparam [1:0] HALF_KILO = 2'd1;
  localparam [WORD_COUNT_WIDTH-1:0] WORD_FULL = WORD_DEPTH_WORD[WORD_COUNT_WIDTH-1:0];

  // Request queue
  wire                       fft_req_full;
  wire                       fft_req_empty;
  wire [      REQ_WIDTH-1:0] fft_head;
  wire [REQ_COUNT_WIDTH-1:0] fft_req_count;
  wire                       fft_req_pop;
  wire [               15:0] fft_head_start = fft_head[15:0];
  wire                       fft_head_bank = fft_head[16];
  wire [                3:0] fft_head_sym = fft_head[20:17];
  wire [                4:0] fft_head_gain = fft_head[25:21];
  wire [                3:0] fft_head_shift0 = fft_head[29:26];
  wire [                3:0] fft_head_shift1 = fft_head[33:30];
  wire [                5:0] fft_head_adv = fft_head[39:34];

  // Refuse requests until the first cycle after reset
  reg                        fft_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_run <= 1'b0;
    end else begin
      fft_run <= 1'b1;
    end
  end

  // Data and SSB windows, and search windows, wait in queues of their own
  wire fft_search_full;
  wire fft_search_empty;
  wire [SEARCH_WIDTH-1:0] fft_search_head;
  wire [SEARCH_COUNT_WIDTH-1:0] fft_search_count;
  wire fft_search_pop;

  assign req_ready = fft_run && !srst && (req_search ? !fft_search_full : !fft_req_full);

  wire fft_req_take = req_valid && req_ready;
  wire fft_data_take = fft_req_take && !req_search;
  wire fft_search_take = fft_req_take && req_search;

  snp_fifo #(
      .WIDTH      (REQ_WIDTH),
      .DEPTH      (SNP_FFT_REQ_DEPTH),
      .COUNT_WIDTH(REQ_COUNT_WIDTH)
  ) u_requests (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_en  (test_en),
      .clr      (srst),
      .push     (fft_data_take),
      .push_data({req_adv, req_shift1, req_shift0, req_gain, req_sym, req_bank, req_start}),
      .full     (fft_req_full),
      .pop      (fft_req_pop),
      .pop_data (fft_head),
      .empty    (fft_req_empty),
      .count    (fft_req_count)
  );

  snp_fifo #(
      .WIDTH      (SEARCH_WIDTH),
      .DEPTH      (SNP_FFT_SEARCH_DEPTH),
      .COUNT_WIDTH(SEARCH_COUNT_WIDTH)
  ) u_searches (
      .clk(clk),
      .rst_n(rst_n),
      .test_en(test_en),
      .clr(srst),
      .push(fft_search_take),
      .push_data({
        req_late,
        req_rot_offset,
        req_rot_inc,
        req_shift1,
        req_shift0,
        req_gain,
        req_sym,
        req_bank,
        req_start
      }),
      .full(fft_search_full),
      .pop(fft_search_pop),
      .pop_data(fft_search_head),
      .empty(fft_search_empty),
      .count(fft_search_count)
  );

  // Copy the head search request into a register after every change of head, so that the
  // start decision does not run through the read select of the eight words.
  reg  [SEARCH_WIDTH-1:0] fft_search_copy;
  reg                     fft_search_held;
  wire                    fft_search_copy_load = !fft_search_held && !fft_search_empty && !srst;
  wire                    fft_search_copy_clk;

  snp_clk_gate u_gate_search_copy (
      .clk    (clk),
      .en     (fft_search_copy_load),
      .test_en(test_en),
      .gclk   (fft_search_copy_clk)
  );

  always @(posedge fft_search_copy_clk) begin
    fft_search_copy <= fft_search_head;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_search_held <= 1'b0;
    end else if (srst || fft_search_pop) begin
      fft_search_held <= 1'b0;
    end else if (fft_search_copy_load) begin
      fft_search_held <= 1'b1;
    end
  end

  wire [15:0] fft_search_start = fft_search_copy[15:0];
  wire fft_search_bank = fft_search_copy[16];
  wire [3:0] fft_search_sym = fft_search_copy[20:17];
  wire [4:0] fft_search_gain = fft_search_copy[25:21];
  wire [3:0] fft_search_shift0 = fft_search_copy[29:26];
  wire [3:0] fft_search_shift1 = fft_search_copy[33:30];
  wire [31:0] fft_search_inc = fft_search_copy[65:34];
  wire [11:0] fft_search_offset = fft_search_copy[77:66];
  wire fft_search_late = fft_search_copy[78];

  // Window age of the head requests
  wire [15:0] fft_age = count - fft_head_start;
  wire fft_head_complete = !fft_req_empty && !fft_age[15] && fft_age >= WINDOW_SAMPLES;
  wire fft_head_overrun = fft_age > SERVE_LIMIT;

  // Serve a late search window at once as an overrun. snp_seq has decided
  // it on the full sample index, which the 16-bit age cannot show.
  wire [15:0] fft_search_age = count - fft_search_start;
  wire fft_search_complete = fft_search_held &&
      (fft_search_late || !fft_search_age[15] && fft_search_age >= WINDOW_SAMPLES);
  wire fft_search_overrun = fft_search_late || fft_search_age > SERVE_LIMIT;

  // Early samples of the cyclic prefix before the window
  wire [ 5:0] fft_head_cp = fft_head_sym == SYM_LONG_FIRST || fft_head_sym == SYM_LONG_SECOND ?
      CP_LONG : CP_SHORT;
  wire [5:0] fft_head_early = fft_head_adv < fft_head_cp ? fft_head_cp - fft_head_adv : 6'd0;

  // Reader state
  reg [1:0] fft_read_state;
  reg [10:0] fft_read_addr;
  reg [8:0] fft_read_left;
  reg [5:0] fft_read_early;
  reg fft_read_early_done;
  reg [8:0] fft_inverse_left;
  reg fft_read_search;

  // Queues to the feeder and from the correlator
  wire fft_frame_full;
  wire fft_frame_empty;
  wire [FRAME_COUNT_WIDTH-1:0] fft_frame_count;
  wire fft_word_full;
  wire fft_word_empty;
  wire [WORD_COUNT_WIDTH-1:0] fft_word_count;
  wire fft_cp_room;
  wire fft_cp_busy;

  // Derotator of the search reads
  reg fft_search_s1;
  wire fft_rot_ready;
  wire fft_rot_room;
  wire fft_rot_valid;
  wire [63:0] fft_rot_data;
  wire fft_rot_busy;

  // Start decision: data and SSB windows, then search windows, then inverse streams. A search
  // window also waits out a flush, so that a data window completing behind it never waits
  // for both.
  wire fft_idle_reader = fft_read_state == READ_IDLE && !srst;
  wire        fft_forward_go = fft_idle_reader && fft_head_complete && !fft_frame_full &&
      (fft_head_overrun || fft_cp_room);
  wire fft_search_go = fft_idle_reader && !fft_head_complete && fft_search_complete &&
      fft_rot_ready && !fft_frame_full && !feed_flushing;
  wire fft_inverse_go = fft_idle_reader && !fft_head_complete && !fft_search_complete &&
      ifft_valid && !fft_frame_full;
  reg [FRAME_WIDTH-1:0] fft_frame_push_data;

  // The frame is queued at the start, so that the feeder does not flush, but the reads
  // wait until the derotator has drained the previous request. A search request then
  // loads its phase and leaves its queue.
  reg fft_read_wait;
  wire fft_read_go = fft_forward_go && !fft_head_overrun || fft_search_go && !fft_search_overrun;
  wire fft_rot_late = fft_read_state == READ_FORWARD && fft_read_wait && fft_read_search &&
      !fft_rot_busy;
  wire fft_rot_take = fft_search_go && !fft_search_overrun && !fft_rot_busy || fft_rot_late;

  assign fft_req_pop = fft_forward_go;
  assign fft_search_pop = fft_search_go && (fft_search_overrun || !fft_rot_busy) || fft_rot_late;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_read_wait <= 1'b0;
    end else if (srst) begin
      fft_read_wait <= 1'b0;
    end else if (fft_read_go) begin
      fft_read_wait <= fft_rot_busy;
    end else if (!fft_rot_busy) begin
      fft_read_wait <= 1'b0;
    end
  end

  always @(*) begin
    fft_frame_push_data = {FRAME_WIDTH{1'b0}};
    if (fft_search_go) begin
      fft_frame_push_data[FRAME_SEARCH_BIT] = 1'b1;
      fft_frame_push_data[FRAME_ZERO_BIT] = fft_search_overrun;
      fft_frame_push_data[FRAME_OVERRUN_BIT] = fft_search_overrun;
      fft_frame_push_data[FRAME_BANK_BIT] = fft_search_bank;
      fft_frame_push_data[FRAME_SYM_LSB+:4] = fft_search_sym;
      fft_frame_push_data[FRAME_GAIN_LSB+:5] = fft_search_gain;
      fft_frame_push_data[FRAME_SHIFT1_LSB+:4] = fft_search_shift1;
      fft_frame_push_data[FRAME_SHIFT0_LSB+:4] = fft_search_shift0;
    end else if (fft_inverse_go) begin
      fft_frame_push_data[FRAME_INVERSE_BIT]   = 1'b1;
      fft_frame_push_data[FRAME_SHIFT1_LSB+:4] = INVERSE_SHIFT;
      fft_frame_push_data[FRAME_SHIFT0_LSB+:4] = INVERSE_SHIFT;
    end else begin
      fft_frame_push_data[FRAME_ZERO_BIT] = fft_head_overrun;
      fft_frame_push_data[FRAME_OVERRUN_BIT] = fft_head_overrun;
      fft_frame_push_data[FRAME_BANK_BIT] = fft_head_bank;
      fft_frame_push_data[FRAME_SYM_LSB+:4] = fft_head_sym;
      fft_frame_push_data[FRAME_GAIN_LSB+:5] = fft_head_gain;
      fft_frame_push_data[FRAME_SHIFT1_LSB+:4] = fft_head_shift1;
      fft_frame_push_data[FRAME_SHIFT0_LSB+:4] = fft_head_shift0;
    end
  end

  snp_fifo #(
      .WIDTH      (FRAME_WIDTH),
      .DEPTH      (FRAME_DEPTH),
      .COUNT_WIDTH(FRAME_COUNT_WIDTH)
  ) u_frames (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_en  (test_en),
      .clr      (srst),
      .push     (fft_forward_go || fft_search_go || fft_inverse_go),
      .push_data(fft_frame_push_data),
      .full     (fft_frame_full),
      .pop      (frame_pop),
      .pop_data (frame_data),
      .empty    (fft_frame_empty),
      .count    (fft_frame_count)
  );

  assign frame_valid = !fft_frame_empty;

  // Buffer reads, each early sample just before its late partner
  reg         fft_window_s1;
  reg         fft_early_s1;
  reg         fft_late_s1;
  reg         fft_last_s1;
  reg         fft_mask_s1;
  wire        fft_forward = fft_read_state == READ_FORWARD;
  wire        fft_tail = {3'b000, fft_read_early} > fft_read_left;
  wire        fft_want_early = fft_forward && !fft_read_wait && fft_tail && !fft_read_early_done;
  wire        fft_word_room = fft_word_count + (fft_window_s1 ? 3'd1 : 3'd0) < WORD_FULL;
  wire        fft_read_room = fft_read_search ? fft_rot_room : fft_word_room;
  wire        fft_want_window = fft_forward && !fft_read_wait && !fft_want_early && fft_read_room;
  wire        fft_read_grant = (fft_want_early || fft_want_window) && !fe_buf_we && !buf_sleep;
  wire        fft_window_grant = fft_read_grant && !fft_want_early;
  wire        fft_early_grant = fft_read_grant && fft_want_early;
  wire [10:0] fft_early_addr = {fft_read_addr[10:9] - HALF_KILO, fft_read_addr[8:0]};
  wire        fft_read_last = fft_read_left == 9'd0;
  wire        fft_inverse_take = ifft_valid && ifft_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_read_state <= READ_IDLE;
      fft_read_addr <= 11'd0;
      fft_read_left <= 9'd0;
      fft_read_early <= 6'd0;
      fft_read_early_done <= 1'b0;
      fft_inverse_left <= 9'd0;
      fft_read_search <= 1'b0;
    end else if (srst) begin
      fft_read_state <= READ_IDLE;
      fft_read_addr <= 11'd0;
      fft_read_left <= 9'd0;
      fft_read_early <= 6'd0;
      fft_read_early_done <= 1'b0;
      fft_inverse_left <= 9'd0;
      fft_read_search <= 1'b0;
    end else begin
      case (fft_read_state)
        READ_FORWARD: begin
          if (fft_early_grant) begin
            fft_read_early_done <= 1'b1;
          end
          if (fft_window_grant) begin
            fft_read_early_done <= 1'b0;
            fft_read_addr <= fft_read_addr + ADDR_ONE;
            fft_read_left <= fft_read_left - INDEX_ONE;
            if (fft_read_last) begin
              fft_read_state <= READ_IDLE;
            end
          end
        end
        READ_INVERSE: begin
          if (fft_inverse_take) begin
            fft_inverse_left <= fft_inverse_left - INDEX_ONE;
            if (fft_inverse_left == 9'd0) begin
              fft_read_state <= READ_IDLE;
            end
          end
        end
        default: begin
          if (fft_forward_go && !fft_head_overrun) begin
            fft_read_state <= READ_FORWARD;
            fft_read_addr <= fft_head_start[10:0];
            fft_read_left <= LAST_INDEX;
            fft_read_early <= fft_head_early;
            fft_read_early_done <= 1'b0;
            fft_read_search <= 1'b0;
          end else if (fft_search_go && !fft_search_overrun) begin
            fft_read_state <= READ_FORWARD;
            fft_read_addr <= fft_search_start[10:0];
            fft_read_left <= LAST_INDEX;
            fft_read_early <= 6'd0;
            fft_read_early_done <= 1'b0;
            fft_read_search <= 1'b1;
          end else if (fft_inverse_go) begin
            fft_read_state   <= READ_INVERSE;
            fft_inverse_left <= LAST_INDEX;
          end
        end
      endcase
    end
  end

  // Tag the read data that returns in the next cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_window_s1 <= 1'b0;
      fft_early_s1  <= 1'b0;
      fft_late_s1   <= 1'b0;
      fft_last_s1   <= 1'b0;
      fft_mask_s1   <= 1'b0;
      fft_search_s1 <= 1'b0;
    end else if (srst) begin
      fft_window_s1 <= 1'b0;
      fft_early_s1  <= 1'b0;
      fft_late_s1   <= 1'b0;
      fft_last_s1   <= 1'b0;
      fft_mask_s1   <= 1'b0;
      fft_search_s1 <= 1'b0;
    end else begin
      fft_window_s1 <= fft_window_grant && !fft_read_search;
      fft_early_s1  <= fft_early_grant;
      fft_late_s1   <= fft_window_grant && fft_tail;
      fft_last_s1   <= fft_window_grant && fft_read_last && !fft_read_search;
      fft_mask_s1   <= fft_window_grant && !fft_tail && !fft_read_search;
      fft_search_s1 <= fft_window_grant && fft_read_search;
    end
  end

  // Input buffer, snp_fe writes win the port
  wire fft_buf_en = !buf_sleep && (fe_buf_we || fft_read_grant);
  wire [10:0] fft_buf_addr = fe_buf_we ? fe_buf_addr : fft_want_early ? fft_early_addr :
      fft_read_addr;
  wire fft_buf_bank = fft_buf_addr[SNP_FFT_BUF_BANK_ADDR_W];
  wire [SNP_FFT_BUF_BANK_ADDR_W-1:0] fft_buf_word = fft_buf_addr[SNP_FFT_BUF_BANK_ADDR_W-1:0];
  wire [63:0] fft_buf_rdata_low;
  wire [63:0] fft_buf_rdata_high;
  reg fft_buf_bank_s1;

  // Enable only the bank that is accessed
  snp_ram_1p #(
      .DEPTH     (SNP_FFT_BUF_BANK_DEPTH),
      .WIDTH     (SNP_PAIR_W),
      .ADDR_WIDTH(SNP_FFT_BUF_BANK_ADDR_W)
  ) u_buffer_low (
      .clk  (clk_buf),
      .test_en(test_en),
      .sleep(buf_sleep),
      .en   (fft_buf_en && !fft_buf_bank),
      .we   (fe_buf_we),
      .addr (fft_buf_word),
      .wmask({SNP_PAIR_W{1'b1}}),
      .wdata(fe_buf_wdata),
      .rdata(fft_buf_rdata_low)
  );

  snp_ram_1p #(
      .DEPTH     (SNP_FFT_BUF_BANK_DEPTH),
      .WIDTH     (SNP_PAIR_W),
      .ADDR_WIDTH(SNP_FFT_BUF_BANK_ADDR_W)
  ) u_buffer_high (
      .clk  (clk_buf),
      .test_en(test_en),
      .sleep(buf_sleep),
      .en   (fft_buf_en && fft_buf_bank),
      .we   (fe_buf_we),
      .addr (fft_buf_word),
      .wmask({SNP_PAIR_W{1'b1}}),
      .wdata(fe_buf_wdata),
      .rdata(fft_buf_rdata_high)
  );

  // Select the bank of the last read
  always @(posedge clk) begin
    if (fft_read_grant) begin
      fft_buf_bank_s1 <= fft_buf_bank;
    end
  end

  wire [63:0] fft_buf_rdata = fft_buf_bank_s1 ? fft_buf_rdata_high : fft_buf_rdata_low;

  // Derotate search words on their way to the queue
  snp_fft_derotate #(
      .WORD_DEPTH      (WORD_DEPTH),
      .WORD_COUNT_WIDTH(WORD_COUNT_WIDTH)
  ) u_derotate (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_en    (test_en),
      .srst       (srst),
      .head_valid (fft_search_held),
      .head_inc   (fft_search_inc),
      .head_offset(fft_search_offset),
      .head_take  (fft_rot_take),
      .head_pop   (fft_search_pop),
      .phase_ready(fft_rot_ready),
      .in_valid   (fft_search_s1),
      .in_data    (fft_buf_rdata),
      .in_room    (fft_rot_room),
      .word_count (fft_word_count),
      .out_valid  (fft_rot_valid),
      .out_data   (fft_rot_data),
      .busy       (fft_rot_busy)
  );

  // Words for the pipeline, from the buffer, the derotator or snp_chest
  assign ifft_ready = fft_read_state == READ_INVERSE && !srst && !fft_window_s1 && !fft_word_full &&
      !fft_rot_busy;

  snp_fifo #(
      .WIDTH      (SNP_PAIR_W),
      .DEPTH      (WORD_DEPTH),
      .COUNT_WIDTH(WORD_COUNT_WIDTH)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_en  (test_en),
      .clr      (srst),
      .push     (fft_window_s1 || fft_rot_valid || fft_inverse_take),
      .push_data(fft_rot_valid ? fft_rot_data : fft_window_s1 ? fft_buf_rdata : ifft_data),
      .full     (fft_word_full),
      .pop      (word_pop),
      .pop_data (word_data),
      .empty    (fft_word_empty),
      .count    (fft_word_count)
  );

  assign word_valid = !fft_word_empty;

  // Cyclic-prefix correlation
  snp_fft_cp u_cp (
      .clk         (clk),
      .rst_n       (rst_n),
      .test_en     (test_en),
      .srst        (srst),
      .early_valid (fft_early_s1),
      .late_valid  (fft_late_s1 || fft_last_s1),
      .late_mask   (fft_mask_s1),
      .late_last   (fft_last_s1),
      .data        (fft_buf_rdata),
      .pop         (cp_pop),
      .result_valid(cp_valid),
      .result_re   (cp_re),
      .result_im   (cp_im),
      .room        (fft_cp_room),
      .busy        (fft_cp_busy)
  );

  // Count a request as work in the cycle it is taken. fft_idle is registered,
  // so it would otherwise rise for one cycle after every accept.
  assign busy = fft_req_take || fft_inverse_go || !fft_req_empty || !fft_search_empty ||
      fft_search_held ||
      fft_read_state != READ_IDLE || !fft_frame_empty || !fft_word_empty || fft_window_s1 ||
      fft_rot_busy || fft_cp_busy;

endmodule

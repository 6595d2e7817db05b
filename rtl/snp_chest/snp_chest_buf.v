// Channel estimator estimate buffers and read port

module snp_chest_buf (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire         seq_srst,
    // Reads from snp_eq
    input  wire         eq_est_req,
    input  wire [  2:0] eq_est_ctx,
    input  wire [  3:0] eq_est_sym,
    input  wire [  8:0] eq_est_sc,
    output wire         chest_est_rvalid,
    output wire [127:0] chest_est_rdata,
    output wire [ 23:0] chest_est_noise,
    input  wire         eq_sym_done,
    input  wire [  2:0] eq_sym_done_ctx,
    input  wire [  3:0] eq_sym_done_sym,
    input  wire         eq_job_done,
    input  wire [  2:0] eq_job_done_ctx,
    input  wire [  5:0] chest_ctx_active,
    input  wire [  5:0] chest_ctx_doppler,
    input  wire [  5:0] chest_ctx_layers,
    input  wire         chest_ram_sleep,
    // Estimate stage
    output wire [  3:0] chest_buf_free,
    output wire [ 71:0] chest_buf_noise,
    input  wire         chest_est_alloc,
    input  wire [  1:0] chest_est_alloc_buf,
    input  wire         chest_avg_rd_en,
    input  wire [  1:0] chest_avg_rd_buf,
    input  wire [  8:0] chest_avg_rd_addr,
    output wire         chest_avg_gnt,
    output wire [127:0] chest_avg_rd_data,
    input  wire         chest_est_wr_en,
    input  wire [  1:0] chest_est_wr_buf,
    input  wire [  8:0] chest_est_wr_addr,
    input  wire [127:0] chest_est_wr_mask,
    input  wire [127:0] chest_est_wr_data,
    input  wire         chest_est_open,
    input  wire         chest_est_done,
    input  wire         chest_est_discard,
    input  wire [  2:0] chest_est_ctx,
    input  wire [  3:0] chest_est_sym,
    input  wire         chest_est_first,
    input  wire [  1:0] chest_est_prev,
    input  wire [  3:0] chest_est_last_user,
    input  wire [ 23:0] chest_new_noise,
    input  wire [  8:0] chest_est_base,
    input  wire         chest_est_hold,
    input  wire         chest_est_release,
    output wire         chest_buf_idle
);

  `include "snp_defs.vh"

  localparam integer BUFFERS = SNP_EST_BUFFERS;
  localparam signed [19:0] WEIGHT_ONE = 20'sd16384;
  localparam integer CTX_CODES = 8;
  localparam integer SYM_CODES = 16;
  localparam [1:0] PBCH_BUFFER = 2'd3;
  localparam integer PBCH_WORDS = 240;
  localparam integer PBCH_ADDR_W = 8;
  localparam integer PBCH_WORD_W = 64;

  // Buffer state
  reg  [  BUFFERS-1:0] buf_valid;
  reg  [  BUFFERS-1:0] buf_writing;
  reg  [  BUFFERS-1:0] buf_first;
  reg  [  BUFFERS-1:0] buf_hold;
  reg  [  BUFFERS-1:0] buf_read_done;
  reg  [          2:0] buf_ctx                            [0:BUFFERS-1];
  reg  [          3:0] buf_sym                            [0:BUFFERS-1];
  reg  [          1:0] buf_prev                           [0:BUFFERS-1];
  reg  [          3:0] buf_last_user                      [0:BUFFERS-1];
  reg  [         23:0] buf_noise                          [0:BUFFERS-1];
  reg  [          1:0] write_buf;

  // PBCH buffer state, one PBCH symbol of one SSB job at a time
  reg                  pbch_valid;
  reg                  pbch_writing;
  reg                  pbch_read_done;
  reg  [          2:0] pbch_ctx;
  reg  [          3:0] pbch_last_user;
  reg  [         23:0] pbch_noise;
  reg  [          8:0] pbch_base;
  reg  [CTX_CODES-1:0] pbch_ctx_hot;

  wire [  BUFFERS-1:0] buf_busy = buf_valid | buf_writing;
  assign chest_buf_free = {!(pbch_valid || pbch_writing), ~buf_busy};

  // Symbol and context decodes of each buffer, kept beside its fields
  reg [BUFFERS-1:0] buf_ctx_hot [0:CTX_CODES-1];
  reg [BUFFERS-1:0] buf_upto    [0:SYM_CODES-1];
  reg [BUFFERS-1:0] buf_below   [0:SYM_CODES-1];
  reg [BUFFERS-1:0] buf_prev_hot[  0:BUFFERS-1];

  // Look up the buffers of the request
  // The request fields only index the decodes above, because they reach the
  // macro enables after the input budget.
  reg [BUFFERS-1:0] match;
  reg [BUFFERS-1:0] candidate;
  reg [BUFFERS-1:0] newest;
  reg [BUFFERS-1:0] select_new;
  reg [BUFFERS-1:0] extend;
  reg [BUFFERS-1:0] old_hot;
  always @(*) begin : find_newest
    integer buffer;
    integer other;
    match = buf_valid & buf_ctx_hot[eq_est_ctx];
    candidate = match & buf_upto[eq_est_sym];
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin
      newest[buffer] = candidate[buffer];
      for (other = 0; other < BUFFERS; other = other + 1) begin
        if (other != buffer && candidate[other] && buf_sym[other] > buf_sym[buffer]) begin
          newest[buffer] = 1'b0;
        end
      end
      select_new[buffer] = newest[buffer] || (candidate == 3'd0 && match[buffer] && buf_first[buffer]);
      extend[buffer] = !buf_first[buffer] && buf_below[eq_est_sym][buffer];
    end
  end

  wire [1:0] new_buf = select_new[1] ? 2'd1 : select_new[2] ? 2'd2 : 2'd0;
  wire [1:0] old_buf = buf_prev[new_buf];
  wire [3:0] new_sym = buf_sym[new_buf];
  wire [3:0] old_sym = buf_sym[old_buf];
  wire use_two = chest_ctx_doppler[eq_est_ctx] && candidate != 3'd0 && extend[new_buf];

  always @(*) begin
    old_hot = buf_prev_hot[new_buf] & {BUFFERS{use_two}};
  end

  // Share the read ports, snp_eq first
  reg [BUFFERS-1:0] eq_read;
  reg [BUFFERS-1:0] read_enable;
  always @(*) begin : share_reads
    integer buffer;
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin
      eq_read[buffer] = eq_est_req && (select_new[buffer] || old_hot[buffer]);
      read_enable[buffer] = eq_read[buffer] ||
          (chest_avg_rd_en && chest_avg_gnt && chest_avg_rd_buf == buffer[1:0]);
    end
  end

  assign chest_avg_gnt = !eq_read[chest_avg_rd_buf];

  // Read the PBCH buffer for an SSB context
  wire pbch_hit = pbch_valid && pbch_ctx_hot[eq_est_ctx];
  wire [8:0] pbch_offset = eq_est_sc - pbch_base;
  wire [PBCH_WORD_W-1:0] pbch_data;

  snp_ram_2p #(
      .DEPTH     (PBCH_WORDS),
      .WIDTH     (PBCH_WORD_W),
      .ADDR_WIDTH(PBCH_ADDR_W)
  ) u_pbch_ram (
      .clk    (clk),
      .test_en(test_en),
      .sleep  (chest_ram_sleep),
      .wr_en  (chest_est_wr_en && chest_est_wr_buf == PBCH_BUFFER),
      .wr_addr(chest_est_wr_addr[PBCH_ADDR_W-1:0]),
      .wr_mask(chest_est_wr_mask[PBCH_WORD_W-1:0]),
      .wr_data(chest_est_wr_data[PBCH_WORD_W-1:0]),
      .rd_en  (eq_est_req && pbch_hit),
      .rd_addr(pbch_offset[PBCH_ADDR_W-1:0]),
      .rd_data(pbch_data)
  );

  wire [127:0] read_data[0:BUFFERS-1];
  genvar ram;
  generate
    for (ram = 0; ram < BUFFERS; ram = ram + 1) begin : g_ram
      snp_ram_2p #(
          .DEPTH     (SNP_SC),
          .WIDTH     (SNP_EST_WORD_W),
          .ADDR_WIDTH(SNP_SC_W)
      ) u_ram (
          .clk    (clk),
          .test_en(test_en),
          .sleep  (chest_ram_sleep),
          .wr_en  (chest_est_wr_en && chest_est_wr_buf == ram),
          .wr_addr(chest_est_wr_addr),
          .wr_mask(chest_est_wr_mask),
          .wr_data(chest_est_wr_data),
          .rd_en  (read_enable[ram]),
          .rd_addr(eq_read[ram] ? eq_est_sc : chest_avg_rd_addr),
          .rd_data(read_data[ram])
      );
    end
  endgenerate

  reg [1:0] avg_buf_s1;
  always @(posedge clk) begin
    avg_buf_s1 <= chest_avg_rd_buf;
  end
  assign chest_avg_rd_data = read_data[avg_buf_s1];

  // Register the selection
  reg               read_valid_s1;
  reg [BUFFERS-1:0] new_select_s1;
  reg [BUFFERS-1:0] old_select_s1;
  reg               use_two_s1;
  reg [        3:0] read_sym_s1;
  reg [        3:0] new_sym_s1;
  reg [        3:0] old_sym_s1;
  reg               layers_s1;
  reg               pbch_select_s1;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
    end else begin
      read_valid_s1 <= eq_est_req && !seq_srst;
    end
  end

  // Stage clocks of the read
  reg  read_valid_s2;
  reg  read_valid_s3;
  reg  rvalid_s4;
  wire chest_select_clk;
  wire chest_words_clk;
  wire chest_weight_mul_clk;
  wire chest_combine_clk;
  wire chest_answer_clk;

  snp_clk_gate u_gate_select (
      .clk    (clk),
      .en     (eq_est_req),
      .test_en(test_en),
      .gclk   (chest_select_clk)
  );

  snp_clk_gate u_gate_words (
      .clk    (clk),
      .en     (read_valid_s1),
      .test_en(test_en),
      .gclk   (chest_words_clk)
  );

  snp_clk_gate u_gate_weight_mul (
      .clk    (clk),
      .en     (read_valid_s2 || read_valid_s3),
      .test_en(test_en),
      .gclk   (chest_weight_mul_clk)
  );

  snp_clk_gate u_gate_combine (
      .clk    (clk),
      .en     (read_valid_s2 || read_valid_s3),
      .test_en(test_en),
      .gclk   (chest_combine_clk)
  );

  snp_clk_gate u_gate_answer (
      .clk    (clk),
      .en     (rvalid_s4),
      .test_en(test_en),
      .gclk   (chest_answer_clk)
  );

  always @(posedge chest_select_clk) begin : register_selection
    integer buffer;
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin
      new_select_s1[buffer] <= new_buf == buffer[1:0] && !pbch_hit;
      old_select_s1[buffer] <= old_hot[buffer] && !pbch_hit;
    end
    pbch_select_s1 <= pbch_hit;
    use_two_s1 <= use_two && !pbch_hit;
    read_sym_s1 <= eq_est_sym;
    new_sym_s1 <= new_sym;
    old_sym_s1 <= old_sym;
    layers_s1 <= chest_ctx_layers[eq_est_ctx];
  end

  // Time weights
  wire [ 7:0] weight_index = {read_sym_s1 - new_sym_s1, new_sym_s1 - old_sym_s1};
  wire [17:0] extrapolation;
  snp_chest_interp u_interp (
      .index(weight_index),
      .value(extrapolation)
  );

  wire signed [ 19:0] offset = use_two_s1 ? {2'b00, extrapolation} : 20'sd0;

  // Pick the words after the macro access, which leaves no time for a multiply
  // or a subtraction, so the two weighted words keep a multiplier each
  reg         [127:0] selected_new;
  reg         [127:0] selected_old;
  reg         [ 23:0] noise_new;
  reg         [ 23:0] noise_old;
  always @(*) begin : select_words
    integer buffer;
    selected_new = {64'd0, pbch_data & {PBCH_WORD_W{pbch_select_s1}}};
    selected_old = 128'd0;
    noise_new = pbch_noise & {24{pbch_select_s1}};
    noise_old = 24'd0;
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin
      selected_new = selected_new | (read_data[buffer] & {128{new_select_s1[buffer]}});
      selected_old = selected_old | (read_data[buffer] & {128{old_select_s1[buffer]}});
      noise_new = noise_new | (buf_noise[buffer] & {24{new_select_s1[buffer]}});
      noise_old = noise_old | (buf_noise[buffer] & {24{old_select_s1[buffer]}});
    end
  end

  reg [127:0] word_new_s2;
  reg [127:0] word_old_s2;
  reg [159:0] weight_new_s2;
  reg [159:0] weight_old_s2;
  reg [ 23:0] noise_new_s2;
  reg [ 23:0] noise_old_s2;
  reg         use_two_s2;
  reg         layers_s2;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s2 <= 1'b0;
    end else begin
      read_valid_s2 <= read_valid_s1 && !seq_srst;
    end
  end

  // Keep one copy of the weights for each lane
  (* keep *)
  always @(posedge chest_words_clk) begin
    weight_new_s2 <= {8{WEIGHT_ONE + offset}};
    weight_old_s2 <= {8{-offset}};
  end

  always @(posedge chest_words_clk) begin
    word_new_s2  <= selected_new;
    word_old_s2  <= selected_old;
    noise_new_s2 <= noise_new;
    noise_old_s2 <= noise_old;
    use_two_s2   <= use_two_s1;
    layers_s2    <= layers_s1;
  end

  wire signed [35:0] product_new[0:7];
  wire signed [35:0] product_old[0:7];
  genvar lane;
  generate
    for (lane = 0; lane < 8; lane = lane + 1) begin : g_lane
      snp_mul #(
          .A_WIDTH(16),
          .B_WIDTH(20)
      ) u_new (
          .clk(chest_weight_mul_clk),
          .a  (word_new_s2[lane*16+:16]),
          .b  (weight_new_s2[lane*20+:20]),
          .p  (product_new[lane])
      );

      snp_mul #(
          .A_WIDTH(16),
          .B_WIDTH(20)
      ) u_old (
          .clk(chest_weight_mul_clk),
          .a  (word_old_s2[lane*16+:16]),
          .b  (weight_old_s2[lane*20+:20]),
          .p  (product_old[lane])
      );
    end
  endgenerate

  // Noise of the read
  wire [24:0] noise_sum = {1'b0, noise_new_s2} + {1'b0, noise_old_s2} + 25'd1;
  reg  [23:0] noise_s3;
  reg         layers_s3;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s3 <= 1'b0;
    end else begin
      read_valid_s3 <= read_valid_s2 && !seq_srst;
    end
  end

  always @(posedge chest_combine_clk) begin
    noise_s3  <= use_two_s2 ? noise_sum[24:1] : noise_new_s2;
    layers_s3 <= layers_s2;
  end

  // Round, saturate and drop a missing layer
  function signed [15:0] round_saturate;
    input signed [36:0] value;
    reg signed [36:0] rounded;
    begin
      rounded = (value + 37'sd8192) >>> 14;
      if (rounded > 37'sd32767) round_saturate = 16'sd32767;
      else if (rounded < -37'sd32768) round_saturate = -16'sd32768;
      else round_saturate = rounded[15:0];
    end
  endfunction

  wire [127:0] combined;
  genvar component;
  generate
    for (component = 0; component < 8; component = component + 1) begin : g_combine
      wire signed [36:0] sum = {product_new[component][35], product_new[component]} +
          {product_old[component][35], product_old[component]};
      assign combined[component*16+:16] = round_saturate(sum);
    end
  endgenerate

  // Register the answer, so that no path leaves the unit from the multipliers
  reg [23:0] noise_s4;
  reg        layers_s4;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid_s4 <= 1'b0;
    end else begin
      rvalid_s4 <= read_valid_s3 && !seq_srst;
    end
  end

  always @(posedge chest_combine_clk) begin
    noise_s4  <= noise_s3;
    layers_s4 <= layers_s3;
  end

  reg         rvalid_s5;
  reg [ 23:0] noise_s5;
  reg [127:0] rdata_s5;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid_s5 <= 1'b0;
    end else begin
      rvalid_s5 <= rvalid_s4 && !seq_srst;
    end
  end

  always @(posedge chest_answer_clk) begin
    noise_s5 <= noise_s4;
    rdata_s5 <= layers_s4 ? combined : {64'd0, combined[63:0]};
  end

  assign chest_est_rvalid = rvalid_s5;
  assign chest_est_noise  = noise_s5;
  assign chest_est_rdata  = rdata_s5;

  // Keep an estimate only while its job is open
  // The discard flag was sampled a cycle before chest_est_open and
  // chest_est_done, and the releases below look at the old valid bits, so a
  // job that closes in either cycle is tested here.
  wire est_job_open = !chest_est_discard && chest_ctx_active[chest_est_ctx] &&
      !(eq_job_done && eq_job_done_ctx == chest_est_ctx);

  // Allocate, fill and free the buffers
  always @(posedge clk or negedge rst_n) begin : track_buffers
    integer buffer;
    integer code;
    if (!rst_n) begin
      buf_valid <= {BUFFERS{1'b0}};
      buf_writing <= {BUFFERS{1'b0}};
      buf_first <= {BUFFERS{1'b0}};
      buf_hold <= {BUFFERS{1'b0}};
      buf_read_done <= {BUFFERS{1'b0}};
      write_buf <= 2'd0;
      for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin
        buf_ctx[buffer] <= 3'd0;
        buf_sym[buffer] <= 4'd0;
        buf_prev[buffer] <= 2'd0;
        buf_last_user[buffer] <= 4'd0;
        buf_noise[buffer] <= 24'd0;
        buf_prev_hot[buffer] <= 3'b001;
      end
      for (code = 0; code < CTX_CODES; code = code + 1) begin
        buf_ctx_hot[code] <= code == 0 ? {BUFFERS{1'b1}} : {BUFFERS{1'b0}};
      end
      for (code = 0; code < SYM_CODES; code = code + 1) begin
        buf_upto[code]  <= {BUFFERS{1'b1}};
        buf_below[code] <= code > 0 ? {BUFFERS{1'b1}} : {BUFFERS{1'b0}};
      end
    end else if (seq_srst) begin
      buf_valid <= {BUFFERS{1'b0}};
      buf_writing <= {BUFFERS{1'b0}};
      buf_hold <= {BUFFERS{1'b0}};
      buf_read_done <= {BUFFERS{1'b0}};
    end else begin
      if (chest_est_alloc) begin
        if (chest_est_alloc_buf != PBCH_BUFFER) buf_writing[chest_est_alloc_buf] <= 1'b1;
        write_buf <= chest_est_alloc_buf;
      end

      // Open a data estimate to reads while it is written
      if (chest_est_open && write_buf != PBCH_BUFFER) begin
        buf_valid[write_buf] <= est_job_open;
        buf_ctx[write_buf] <= chest_est_ctx;
        buf_sym[write_buf] <= chest_est_sym;
        buf_first[write_buf] <= chest_est_first;
        buf_prev[write_buf] <= chest_est_prev;
        buf_last_user[write_buf] <= chest_est_last_user;
        buf_noise[write_buf] <= chest_new_noise;
        for (code = 0; code < BUFFERS; code = code + 1) begin
          buf_prev_hot[write_buf][code] <= chest_est_prev == code[1:0];
        end
        for (code = 0; code < CTX_CODES; code = code + 1) begin
          buf_ctx_hot[code][write_buf] <= chest_est_ctx == code[2:0];
        end
        for (code = 0; code < SYM_CODES; code = code + 1) begin
          buf_upto[code][write_buf]  <= chest_est_sym <= code[3:0];
          buf_below[code][write_buf] <= chest_est_sym < code[3:0];
        end
        buf_hold[write_buf] <= chest_est_hold;
        buf_read_done[write_buf] <= 1'b0;
      end

      // Finish it, and free the running mean it was formed from
      if (chest_est_done && write_buf != PBCH_BUFFER) begin
        buf_writing[write_buf] <= 1'b0;
        if (chest_est_discard) buf_valid[write_buf] <= 1'b0;
        if (chest_est_release) buf_hold[chest_est_prev] <= 1'b0;
      end

      // Note the symbols snp_eq has finished
      for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin
        if (buf_valid[buffer] && eq_sym_done && eq_sym_done_ctx == buf_ctx[buffer] &&
            eq_sym_done_sym >= buf_last_user[buffer]) begin
          buf_read_done[buffer] <= 1'b1;
        end
        if (buf_valid[buffer] && buf_read_done[buffer] && !buf_hold[buffer]) begin
          buf_valid[buffer] <= 1'b0;
        end
        if (buf_valid[buffer] && eq_job_done && eq_job_done_ctx == buf_ctx[buffer]) begin
          buf_valid[buffer] <= 1'b0;
        end
      end
    end
  end

  // Allocate, fill and free the PBCH buffer
  always @(posedge clk or negedge rst_n) begin : track_pbch
    integer code;
    if (!rst_n) begin
      pbch_valid <= 1'b0;
      pbch_writing <= 1'b0;
      pbch_read_done <= 1'b0;
      pbch_ctx <= 3'd0;
      pbch_last_user <= 4'd0;
      pbch_noise <= 24'd0;
      pbch_base <= 9'd0;
      pbch_ctx_hot <= {CTX_CODES{1'b0}};
    end else if (seq_srst) begin
      pbch_valid <= 1'b0;
      pbch_writing <= 1'b0;
      pbch_read_done <= 1'b0;
    end else begin
      if (chest_est_alloc && chest_est_alloc_buf == PBCH_BUFFER) pbch_writing <= 1'b1;
      if (chest_est_done && write_buf == PBCH_BUFFER) begin
        pbch_writing <= 1'b0;
        pbch_valid <= est_job_open;
        pbch_read_done <= 1'b0;
        pbch_ctx <= chest_est_ctx;
        pbch_last_user <= chest_est_last_user;
        pbch_noise <= chest_new_noise;
        pbch_base <= chest_est_base;
        for (code = 0; code < CTX_CODES; code = code + 1) begin
          pbch_ctx_hot[code] <= chest_est_ctx == code[2:0];
        end
      end
      if (pbch_valid && eq_sym_done && eq_sym_done_ctx == pbch_ctx &&
          eq_sym_done_sym >= pbch_last_user) begin
        pbch_read_done <= 1'b1;
      end
      if (pbch_valid && pbch_read_done) pbch_valid <= 1'b0;
      if (pbch_valid && eq_job_done && eq_job_done_ctx == pbch_ctx) pbch_valid <= 1'b0;
    end
  end

  genvar noise_out;
  generate
    for (noise_out = 0; noise_out < BUFFERS; noise_out = noise_out + 1) begin : g_noise
      assign chest_buf_noise[noise_out*SNP_NOISE_W+:SNP_NOISE_W] = buf_noise[noise_out];
    end
  endgenerate

  // Held estimates are not work, reads in flight and due releases are
  wire release_due = (buf_valid & buf_read_done & ~buf_hold) != {BUFFERS{1'b0}} ||
      pbch_valid && pbch_read_done;
  wire reads_in_flight = read_valid_s1 || read_valid_s2 || read_valid_s3 || rvalid_s4 || rvalid_s5;
  assign chest_buf_idle = !reads_in_flight && !release_due;

endmodule

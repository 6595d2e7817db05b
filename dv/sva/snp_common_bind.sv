// Checker binds for the common modules

bind snp_clk_gate snp_clk_gate_sva u_snp_clk_gate_sva (
    .clk    (clk),
    .en     (en),
    .test_en(test_en)
);

bind snp_ram_1p snp_ram_1p_sva #(
    .DEPTH     (DEPTH),
    .WIDTH     (WIDTH),
    .ADDR_WIDTH(ADDR_WIDTH),
    .WORDS     (USE_WORDS)
) u_snp_ram_1p_sva (
    .clk           (clk),
    .sleep         (sleep),
    .en            (en),
    .we            (we),
    .addr          (addr),
    .memory_gate_en(memory_gate_en),
    .word_gate_en  (word_gate_en)
);

bind snp_ram_2p snp_ram_2p_sva #(
    .DEPTH     (DEPTH),
    .WIDTH     (WIDTH),
    .ADDR_WIDTH(ADDR_WIDTH),
    .WORDS     (USE_WORDS)
) u_snp_ram_2p_sva (
    .clk           (clk),
    .sleep         (sleep),
    .wr_en         (wr_en),
    .wr_addr       (wr_addr),
    .rd_en         (rd_en),
    .rd_addr       (rd_addr),
    .memory_gate_en(memory_gate_en),
    .word_gate_en  (word_gate_en)
);

bind snp_fifo snp_fifo_sva #(
    .WIDTH        (WIDTH),
    .DEPTH        (DEPTH),
    .COUNT_WIDTH  (COUNT_WIDTH),
    .POINTER_WIDTH(POINTER_WIDTH)
) u_snp_fifo_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .clr          (clr),
    .push         (push),
    .full         (full),
    .pop          (pop),
    .empty        (empty),
    .count        (count),
    .write_pointer(write_pointer),
    .word_gate_en (word_gate_en)
);

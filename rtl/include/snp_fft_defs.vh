// Sinope-RX FFT definitions

// Pipeline
localparam integer SNP_FFT_INTERNAL_W = 21;
localparam integer SNP_FFT_INPUT_MAX = 32767;

// Words in one row of a delay line
localparam integer SNP_FFT_DELAY_ROW = 16;

// Output shift from the input bound, the smallest s with B < 511 * 2^(12 + s)
localparam integer SNP_FFT_BOUND_W = 26;
localparam integer SNP_FFT_BOUND_LIMIT = 511;
localparam integer SNP_FFT_BOUND_STEP = 12;
localparam integer SNP_FFT_OUT_SHIFT_W = 3;
localparam integer SNP_FFT_OUT_SHIFT_MAX = 5;
localparam integer SNP_FFT_EXP_BASE = 5;

// Input buffer, two banks of one macro each
localparam integer SNP_FFT_BUF_BANK_DEPTH = 1024;
localparam integer SNP_FFT_BUF_BANK_ADDR_W = 10;

// Search windows, queue and derotation
localparam integer SNP_FFT_SEARCH_DEPTH = 8;
localparam integer SNP_FFT_ROT_OFFSET_W = 12;
localparam integer SNP_FFT_ROT_INDEX_W = 10;

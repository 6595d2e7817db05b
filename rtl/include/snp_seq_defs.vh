// Sinope-RX search sequencing definitions

// Candidate bus widths, four candidates side by side
localparam integer SNP_CAND_VALID_BUS_W = SNP_CANDIDATES;
localparam integer SNP_CAND_TIMING_BUS_W = SNP_CANDIDATES * SNP_CAND_TIMING_W;
localparam integer SNP_CAND_ROOT_BUS_W = SNP_CANDIDATES * 2;
localparam integer SNP_CAND_CFO_BUS_W = SNP_CANDIDATES * SNP_CFO_W;
localparam integer SNP_CAND_GEN_BUS_W = SNP_CANDIDATES * SNP_GEN_W;
localparam integer SNP_INDEX_W = 32;
localparam integer SNP_CAND_INDEX_BUS_W = SNP_CANDIDATES * SNP_INDEX_W;
localparam integer SNP_CAND_ROT_BUS_W = SNP_CANDIDATES * SNP_PHASE_W;

// Packed search slots of one grid bank, slot = 4 * candidate + symbol
localparam integer SNP_SEARCH_SLOTS = SNP_CANDIDATES * SNP_SSB_SYMBOLS;
localparam integer SNP_SEARCH_SLOT_W = 4;
localparam integer SNP_SEARCH_WRITTEN_W = SNP_BANKS * SNP_SEARCH_SLOTS;

// Search windows: symbol spacing, phase offset field and FFT search queue
localparam integer SNP_SSB_SPACING = 548;
localparam integer SNP_ROT_OFFSET_W = 12;
localparam integer SNP_SEARCH_QUEUE = 8;
localparam integer SNP_SEARCH_OUTSTANDING_W = 5;

// NCO increment hold ahead of a burst marker, in samples
localparam integer SNP_SEARCH_HOLD_LEAD = 64;

// Gain hold ahead of the NCO hold: a change lands AGC_LIMITS.LATENCY + 1
// samples after its drive, at most 256
localparam integer SNP_GAIN_DRIVE_LEAD = 256;

// Samples from the last window of a burst to the first window of the next
// burst of the same candidate, below which the next take is dropped
localparam integer SNP_SEARCH_BURST_SPAN = SNP_SSB_SPACING * (SNP_SSB_SYMBOLS - 1) + SNP_FFT_N - 1;
localparam integer SNP_SEARCH_BURST_GAP = 2048;

// Search status word
localparam integer SNP_SEARCH_STATUS_W = 14;

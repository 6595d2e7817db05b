// Sinope-RX shared definitions

// Timing
localparam integer SNP_COUNT_W = 64;
localparam integer SNP_SLOT_SAMPLES = 7680;
localparam integer SNP_SLOT_W = 13;
localparam integer SNP_SYMBOLS = 14;
localparam integer SNP_SYM_W = 4;
localparam integer SNP_CP_LONG = 40;
localparam integer SNP_CP_SHORT = 36;
localparam integer SNP_ADV_MAX = 36;
localparam integer SNP_ADV_W = 6;
localparam integer SNP_STROBE_MIN_GAP = 8;

// Symbol start (first CP sample) within the slot, symbols 0 to 13
localparam [13:0] SNP_SYM_OFFSET_0 = 14'd0;
localparam [13:0] SNP_SYM_OFFSET_1 = 14'd552;
localparam [13:0] SNP_SYM_OFFSET_2 = 14'd1100;
localparam [13:0] SNP_SYM_OFFSET_3 = 14'd1648;
localparam [13:0] SNP_SYM_OFFSET_4 = 14'd2196;
localparam [13:0] SNP_SYM_OFFSET_5 = 14'd2744;
localparam [13:0] SNP_SYM_OFFSET_6 = 14'd3292;
localparam [13:0] SNP_SYM_OFFSET_7 = 14'd3840;
localparam [13:0] SNP_SYM_OFFSET_8 = 14'd4392;
localparam [13:0] SNP_SYM_OFFSET_9 = 14'd4940;
localparam [13:0] SNP_SYM_OFFSET_10 = 14'd5488;
localparam [13:0] SNP_SYM_OFFSET_11 = 14'd6036;
localparam [13:0] SNP_SYM_OFFSET_12 = 14'd6584;
localparam [13:0] SNP_SYM_OFFSET_13 = 14'd7132;

// Samples
localparam integer SNP_ADC_W = 12;
localparam integer SNP_SAMPLE_W = 16;
localparam integer SNP_PAIR_W = 64;
localparam integer SNP_GAIN_W = 5;
localparam integer SNP_GAIN_MAX = 31;
localparam integer SNP_SHIFT_W = 4;
localparam integer SNP_SHIFT_MAX = 15;
localparam integer SNP_PHASE_W = 32;

// Sample pair word: antenna 0 in the low half, I below Q
localparam integer SNP_PAIR_A0_I_LSB = 0;
localparam integer SNP_PAIR_A0_Q_LSB = 16;
localparam integer SNP_PAIR_A1_I_LSB = 32;
localparam integer SNP_PAIR_A1_Q_LSB = 48;

// FFT
localparam integer SNP_FFT_N = 512;
localparam integer SNP_FFT_LOG2N = 9;
localparam integer SNP_FFT_DATA_W = 20;
localparam integer SNP_FFT_TWIDDLE_W = 16;
localparam integer SNP_FFT_TWIDDLE_FRAC = 14;
localparam integer SNP_FFT_SCALE_STAGES = 5;
localparam integer SNP_BUF_DEPTH = 2048;
localparam integer SNP_BUF_ADDR_W = 11;
localparam integer SNP_BUF_SERVE_LIMIT = 1536;
localparam integer SNP_FFT_REQ_DEPTH = 4;

// Grid
localparam integer SNP_BANKS = 2;
localparam integer SNP_RB = 25;
localparam integer SNP_RB_W = 5;
localparam integer SNP_SC_PER_RB = 12;
localparam integer SNP_SC = 300;
localparam integer SNP_SC_W = 9;
localparam integer SNP_SC_HALF = 150;
localparam integer SNP_GRID_RES = 4200;
localparam integer SNP_GRID_MACROS = 5;
localparam integer SNP_GRID_MACRO_DEPTH = 1024;
localparam integer SNP_GRID_MACRO_ADDR_W = 10;
localparam integer SNP_RE_W = 16;
localparam integer SNP_RE_PAIR_W = 64;
localparam integer SNP_EXP_W = 6;
localparam integer SNP_GRID_RD_LATENCY = 3;

// Estimates: one word holds layers 0 and 1 on antennas 0 and 1
localparam integer SNP_EST_W = 16;
localparam integer SNP_EST_WORD_W = 128;
localparam integer SNP_EST_L0A0_LSB = 0;
localparam integer SNP_EST_L0A1_LSB = 32;
localparam integer SNP_EST_L1A0_LSB = 64;
localparam integer SNP_EST_L1A1_LSB = 96;
localparam integer SNP_NOISE_W = 24;
localparam integer SNP_EST_BUFFERS = 3;

// Job contexts
localparam integer SNP_JOB_CTX = 6;
localparam integer SNP_JOB_CTX_W = 3;
localparam integer SNP_QUEUE_DEPTH = 8;
localparam integer SNP_QUEUE_W = 4;

// Job types
localparam [1:0] SNP_JOB_SEARCH = 2'd0;
localparam [1:0] SNP_JOB_SSB = 2'd1;
localparam [1:0] SNP_JOB_PDCCH = 2'd2;
localparam [1:0] SNP_JOB_PDSCH = 2'd3;

// Modulation
localparam [1:0] SNP_MOD_QPSK = 2'd0;
localparam [1:0] SNP_MOD_16QAM = 2'd1;
localparam [1:0] SNP_MOD_64QAM = 2'd2;
localparam [1:0] SNP_MOD_256QAM = 2'd3;

// Doppler classes
localparam SNP_DOPPLER_AVERAGE = 1'b0;
localparam SNP_DOPPLER_INTERPOLATE = 1'b1;

// Descriptor: six 32-bit words
localparam integer SNP_DESC_WORDS = 6;
localparam integer SNP_DESC_W = 192;
localparam integer SNP_DESC_WORD_W = 32;
localparam integer SNP_DESC_T_LSB = 32;
localparam integer SNP_DESC_T_W = 64;
localparam integer SNP_DESC_D3_LSB = 96;
localparam integer SNP_DESC_D4_LSB = 128;
localparam integer SNP_DESC_D5_LSB = 160;

// Descriptor word 0
localparam integer SNP_D0_TYPE_LSB = 0;
localparam integer SNP_D0_TYPE_W = 2;
localparam integer SNP_D0_IRQ_BIT = 2;
localparam integer SNP_D0_FORMAT_BIT = 3;
localparam integer SNP_D0_TAG_LSB = 4;
localparam integer SNP_D0_TAG_W = 4;
localparam integer SNP_D0_MOD_LSB = 8;
localparam integer SNP_D0_MOD_W = 2;
localparam integer SNP_D0_LAYERS_BIT = 10;
localparam integer SNP_D0_DOPPLER_BIT = 11;
localparam integer SNP_D0_DS_OVR_BIT = 12;
localparam integer SNP_D0_DS_CLASS_LSB = 13;
localparam integer SNP_D0_SNR_OVR_BIT = 15;
localparam integer SNP_D0_SNR_CLASS_LSB = 16;
localparam integer SNP_D0_CLASS_W = 2;
localparam integer SNP_D0_START_SYM_LSB = 18;
localparam integer SNP_D0_NUM_SYM_LSB = 22;

// Descriptor words 1 and 2: T low and high

// Descriptor word 3
localparam integer SNP_D3_FRAME_LSB = 0;
localparam integer SNP_D3_FRAME_W = 10;
localparam integer SNP_D3_SLOT_LSB = 10;
localparam integer SNP_D3_SLOT_W = 4;
localparam integer SNP_D3_RB_START_LSB = 14;
localparam integer SNP_D3_RB_NUM_LSB = 19;
localparam integer SNP_D3_DMRS_TYPE_BIT = 24;
localparam integer SNP_D3_DOUBLE_BIT = 25;
localparam integer SNP_D3_CDM_NODATA_LSB = 26;
localparam integer SNP_D3_CDM_NODATA_W = 2;
localparam integer SNP_D3_PORT_LSB = 28;
localparam integer SNP_D3_PORT_W = 4;

// Descriptor word 4
localparam integer SNP_D4_NID_LSB = 0;
localparam integer SNP_D4_NID_W = 16;
localparam integer SNP_D4_NSCID_BIT = 16;
localparam integer SNP_D4_DMRS_POS_LSB = 17;

// Descriptor word 5
localparam integer SNP_D5_CAPTURE_LSB = 0;
localparam integer SNP_D5_SSB_INDEX_LSB = 14;
localparam integer SNP_D5_SSB_INDEX_W = 3;
localparam integer SNP_D5_HALF_FRAME_BIT = 17;
localparam integer SNP_D5_K_SSB_LSB = 18;
localparam integer SNP_D5_K_SSB_W = 4;

// AXI4-Stream output
localparam integer SNP_TDATA_W = 64;
localparam integer SNP_TKEEP_W = 8;
localparam integer SNP_TID_W = 4;
localparam integer SNP_TUSER_W = 16;
localparam integer SNP_LLR_W = 8;
localparam integer SNP_LLR_MAX = 127;
localparam integer SNP_TUSER_ERROR_BIT = 0;
localparam integer SNP_TUSER_LAYER_BIT = 1;
localparam integer SNP_TUSER_SYM_LSB = 2;
localparam integer SNP_TUSER_RB_LSB = 6;
localparam integer SNP_TUSER_SC_LSB = 11;
localparam integer SNP_OUT_FIFO_DEPTH = 64;


// Search
localparam integer SNP_CANDIDATES = 4;
localparam integer SNP_CAND_W = 2;
localparam integer SNP_GEN_W = 4;
localparam integer SNP_CAND_TIMING_W = 21;
localparam integer SNP_CFO_W = 16;
localparam integer SNP_CFO_FRAC = 12;
localparam integer SNP_METRIC_W = 16;
localparam integer SNP_SSB_SYMBOLS = 4;
localparam integer SNP_SSB_SC = 240;
localparam integer SNP_SSB_SEARCH_SC0 = 30;
localparam integer SNP_SSS_IDS = 336;
localparam integer SNP_SSS_SHIFTS = 3;
localparam integer SNP_PBCH_HYPOTHESES = 8;
localparam integer SNP_NCO_CFO_SHIFT = 11;

// Measurement records: four 32-bit words
localparam integer SNP_MEAS_W = 128;
localparam integer SNP_MEAS_DEPTH = 32;
localparam integer SNP_MEAS_VALID_BIT = 31;
localparam integer SNP_MEAS_TYPE_LSB = 28;
localparam integer SNP_MEAS_TYPE_W = 2;
localparam integer SNP_MEAS_TAG_LSB = 24;
localparam [1:0] SNP_MEAS_SEARCH = 2'd0;
localparam [1:0] SNP_MEAS_SSB = 2'd1;
localparam [1:0] SNP_MEAS_TRACK = 2'd2;
localparam integer SNP_MR_CELL_LSB = 0;
localparam integer SNP_MR_CELL_W = 10;
localparam integer SNP_MR_SSB_INDEX_LSB = 10;
localparam integer SNP_MR_HALF_FRAME_BIT = 13;
localparam integer SNP_MR_CAND_LSB = 14;
localparam integer SNP_MR_GEN_LSB = 16;
localparam integer SNP_MR_FOUND_BIT = 20;
localparam integer SNP_MR_SLOT_LSB = 0;
localparam integer SNP_MR_SLOT_W = 14;
localparam integer SNP_MR_PRESENT_LSB = 14;
localparam integer SNP_MR_DS_CLASS_LSB = 17;

// Tracking
localparam integer SNP_TRK_STEP_W = 8;
localparam integer SNP_SLOT_COUNT_W = 14;

// DRX sleep and RAM groups
localparam integer SNP_DRX_SETTLE_W = 3;
localparam integer SNP_DRX_SLEPT_W = 32;
localparam integer SNP_RAM_GROUPS = 7;
localparam integer SNP_RAM_BUF = 0;
localparam integer SNP_RAM_GRID = 1;
localparam integer SNP_RAM_CHEST = 2;
localparam integer SNP_RAM_EQ = 3;
localparam integer SNP_RAM_PSS = 4;
localparam integer SNP_RAM_SSS = 5;
localparam integer SNP_RAM_TRK = 6;

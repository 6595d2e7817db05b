// Sinope-RX PSS definitions

// Search space
localparam integer SNP_PSS_ROOTS = 3;
localparam integer SNP_PSS_ROOT_W = 2;
localparam integer SNP_PSS_HYP_W = 3;

// Correlation results of one position
localparam integer SNP_PSS_INDEX_W = 19;
localparam integer SNP_PSS_POWER_W = 27;
localparam integer SNP_PSS_ENERGY_W = 15;
localparam integer SNP_PSS_PART_W = 24;
localparam integer SNP_PSS_PROD_W = 2 * SNP_PSS_PART_W;
localparam integer SNP_PSS_METRIC_W = 16;
localparam integer SNP_PSS_LOG_W = 14;

// Measurement window of a track entry, five positions per root
localparam integer SNP_PSS_WINDOW = 5;
localparam integer SNP_PSS_WINDOW_SLOT_W = 3;
localparam integer SNP_PSS_WINDOW_POWER_W = SNP_PSS_ROOTS * SNP_PSS_WINDOW * SNP_PSS_POWER_W;
localparam integer SNP_PSS_WINDOW_HYP_W = SNP_PSS_ROOTS * SNP_PSS_WINDOW * SNP_PSS_HYP_W;
localparam integer SNP_PSS_WINDOW_PROD_W = SNP_PSS_ROOTS * SNP_PSS_WINDOW * SNP_PSS_PROD_W;
localparam integer SNP_PSS_WINDOW_ENERGY_W = SNP_PSS_WINDOW * SNP_PSS_ENERGY_W;
localparam integer SNP_PSS_LAST_POS_W = SNP_PSS_ROOTS * SNP_PSS_INDEX_W;

// Challenger list
localparam integer SNP_PSS_CHALLENGERS = 8;
localparam integer SNP_PSS_CHAL_IW = 3;
localparam integer SNP_PSS_CHAL_ROOT_W = SNP_PSS_CHALLENGERS * SNP_PSS_ROOT_W;
localparam integer SNP_PSS_CHAL_HYP_W = SNP_PSS_CHALLENGERS * SNP_PSS_HYP_W;
localparam integer SNP_PSS_CHAL_POS_W = SNP_PSS_CHALLENGERS * SNP_PSS_INDEX_W;
localparam integer SNP_PSS_CHAL_POWER_W = SNP_PSS_CHALLENGERS * SNP_PSS_POWER_W;
localparam integer SNP_PSS_CHAL_ENERGY_W = SNP_PSS_CHALLENGERS * SNP_PSS_ENERGY_W;
localparam integer SNP_PSS_CHAL_PROD_W = SNP_PSS_CHALLENGERS * SNP_PSS_PROD_W;
localparam integer SNP_PSS_CHAL_METRIC_W = SNP_PSS_CHALLENGERS * SNP_PSS_METRIC_W;

// Track list
localparam integer SNP_PSS_TRACKS = 32;
localparam integer SNP_PSS_TRACK_IW = 5;
localparam integer SNP_PSS_ORDER_W = SNP_PSS_TRACKS * SNP_PSS_TRACK_IW;
localparam integer SNP_PSS_COUNT_W = 4;
localparam integer SNP_PSS_OFFSET_W = 3;
localparam integer SNP_PSS_PACC_W = 32;
localparam integer SNP_PSS_NACC_W = 24;
localparam integer SNP_PSS_DACC_W = 32;
localparam integer SNP_PSS_KEY_W = SNP_PSS_METRIC_W + 1;
localparam integer SNP_PSS_REACH_W = 2;

// Track word fields, low to high
localparam integer SNP_PSS_F_ROOT = 0;
localparam integer SNP_PSS_F_HYP = SNP_PSS_F_ROOT + SNP_PSS_ROOT_W;
localparam integer SNP_PSS_F_POS = SNP_PSS_F_HYP + SNP_PSS_HYP_W;
localparam integer SNP_PSS_F_OFFSET = SNP_PSS_F_POS + SNP_PSS_INDEX_W;
localparam integer SNP_PSS_F_SEEN = SNP_PSS_F_OFFSET + SNP_PSS_OFFSET_W;
localparam integer SNP_PSS_F_COUNT = SNP_PSS_F_SEEN + 1;
localparam integer SNP_PSS_F_PACC = SNP_PSS_F_COUNT + SNP_PSS_COUNT_W;
localparam integer SNP_PSS_F_NACC = SNP_PSS_F_PACC + SNP_PSS_PACC_W;
localparam integer SNP_PSS_F_DRE = SNP_PSS_F_NACC + SNP_PSS_NACC_W;
localparam integer SNP_PSS_F_DIM = SNP_PSS_F_DRE + SNP_PSS_DACC_W;
localparam integer SNP_PSS_F_METRIC = SNP_PSS_F_DIM + SNP_PSS_DACC_W;
localparam integer SNP_PSS_F_REACH = SNP_PSS_F_METRIC + SNP_PSS_METRIC_W;
localparam integer SNP_PSS_TRACK_W = SNP_PSS_F_REACH + SNP_PSS_REACH_W;

// Candidate table
localparam integer SNP_PSS_CANDIDATES = 4;
localparam integer SNP_PSS_CAND_IW = 2;
localparam integer SNP_PSS_CFO_W = 16;
localparam integer SNP_PSS_GEN_W = 4;
localparam integer SNP_PSS_TIMING_W = 21;
localparam integer SNP_PSS_CAND_POS_W = SNP_PSS_CANDIDATES * SNP_PSS_INDEX_W;
localparam integer SNP_PSS_CAND_TIMING_W = SNP_PSS_CANDIDATES * SNP_PSS_TIMING_W;
localparam integer SNP_PSS_CAND_ROOT_W = SNP_PSS_CANDIDATES * SNP_PSS_ROOT_W;
localparam integer SNP_PSS_CAND_CFO_W = SNP_PSS_CANDIDATES * SNP_PSS_CFO_W;
localparam integer SNP_PSS_CAND_METRIC_W = SNP_PSS_CANDIDATES * SNP_PSS_METRIC_W;
localparam integer SNP_PSS_CAND_GEN_W = SNP_PSS_CANDIDATES * SNP_PSS_GEN_W;

// Track rules, in positions
localparam [SNP_PSS_INDEX_W-1:0] SNP_PSS_FIRST_POSITION = 132;
localparam [SNP_PSS_INDEX_W-1:0] SNP_PSS_REACH = 2;
localparam [SNP_PSS_INDEX_W-1:0] SNP_PSS_JOIN_REACH = 2;
localparam [SNP_PSS_INDEX_W-1:0] SNP_PSS_CLEARANCE = 3;

// Sinope-RX register map

localparam integer SNP_APB_ADDR_W = 12;
localparam integer SNP_APB_DATA_W = 32;

// Register byte addresses
localparam [11:0] SNP_REG_ID = 12'h000;
localparam [11:0] SNP_REG_VERSION = 12'h004;
localparam [11:0] SNP_REG_CTRL = 12'h008;
localparam [11:0] SNP_REG_STATUS = 12'h00C;
localparam [11:0] SNP_REG_IRQ_STATUS = 12'h010;
localparam [11:0] SNP_REG_IRQ_MASK = 12'h014;
localparam [11:0] SNP_REG_QUEUE_STATUS = 12'h018;
localparam [11:0] SNP_REG_EVENT = 12'h01C;
localparam [11:0] SNP_REG_DESC0 = 12'h020;
localparam [11:0] SNP_REG_DESC1 = 12'h024;
localparam [11:0] SNP_REG_DESC2 = 12'h028;
localparam [11:0] SNP_REG_DESC3 = 12'h02C;
localparam [11:0] SNP_REG_DESC4 = 12'h030;
localparam [11:0] SNP_REG_DESC5 = 12'h034;
localparam [11:0] SNP_REG_PUSH = 12'h038;
localparam [11:0] SNP_REG_COUNT_LO = 12'h040;
localparam [11:0] SNP_REG_COUNT_HI = 12'h044;
localparam [11:0] SNP_REG_ORIGIN_LO = 12'h048;
localparam [11:0] SNP_REG_ORIGIN_HI = 12'h04C;
localparam [11:0] SNP_REG_TIMING = 12'h050;
localparam [11:0] SNP_REG_WINDOW = 12'h054;
localparam [11:0] SNP_REG_NCO_INC = 12'h058;
localparam [11:0] SNP_REG_CARRIER_INC = 12'h05C;
localparam [11:0] SNP_REG_CELL = 12'h060;
localparam [11:0] SNP_REG_FE_CFG = 12'h064;
localparam [11:0] SNP_REG_AGC_CFG = 12'h068;
localparam [11:0] SNP_REG_AGC_LIMITS = 12'h06C;
localparam [11:0] SNP_REG_AGC_STATUS = 12'h070;
localparam [11:0] SNP_REG_WAKE_LEAD = 12'h074;
localparam [11:0] SNP_REG_DEADLINE = 12'h078;
localparam [11:0] SNP_REG_CHEST_CFG = 12'h07C;
localparam [11:0] SNP_REG_EQ_CFG = 12'h080;
localparam [11:0] SNP_REG_GATE_CFG = 12'h084;
localparam [11:0] SNP_REG_SEARCH_CFG = 12'h088;
localparam [11:0] SNP_REG_SEARCH_PERIOD = 12'h08C;
localparam [11:0] SNP_REG_SEARCH_STATUS = 12'h090;
localparam [11:0] SNP_REG_TRK_CFG = 12'h094;
localparam [11:0] SNP_REG_TRK_FREQ = 12'h098;
localparam [11:0] SNP_REG_TRK_SCO = 12'h09C;
localparam [11:0] SNP_REG_TRK_TIMING = 12'h0A0;
localparam [11:0] SNP_REG_MEAS_STATUS = 12'h0A4;
localparam [11:0] SNP_REG_MEAS0 = 12'h0A8;
localparam [11:0] SNP_REG_MEAS1 = 12'h0AC;
localparam [11:0] SNP_REG_MEAS2 = 12'h0B0;
localparam [11:0] SNP_REG_MEAS3 = 12'h0B4;
localparam [11:0] SNP_REG_DRX_CFG = 12'h0B8;
localparam [11:0] SNP_REG_DRX_SLEEP = 12'h0BC;
localparam [11:0] SNP_REG_DRX_LEAD0 = 12'h0C0;
localparam [11:0] SNP_REG_DRX_LEAD1 = 12'h0C4;
localparam [11:0] SNP_REG_DRX_STATUS = 12'h0C8;
localparam [11:0] SNP_REG_DRX_SLEPT = 12'h0CC;

// Fixed values
localparam [31:0] SNP_ID_VALUE = 32'h534E_5052;
localparam [31:0] SNP_VERSION_VALUE = 32'h0001_0000;

// CTRL
localparam integer SNP_CTRL_ENABLE_BIT = 0;
localparam integer SNP_CTRL_SOFT_RESET_BIT = 1;
localparam integer SNP_CTRL_BUSY_BIT = 2;

// STATUS, sticky, write 1 to clear
localparam integer SNP_ST_PUSH_FULL_BIT = 0;
localparam integer SNP_ST_PUSH_MALFORMED_BIT = 1;
localparam integer SNP_ST_PUSH_ORDER_BIT = 2;
localparam integer SNP_ST_JOB_LATE_BIT = 3;
localparam integer SNP_ST_JOB_NO_BANK_BIT = 4;
localparam integer SNP_ST_FFT_OVERRUN_BIT = 5;
localparam integer SNP_ST_STROBE_GAP_BIT = 6;
localparam integer SNP_ST_MEAS_MISSING_BIT = 7;
localparam integer SNP_ST_MEAS_OVERFLOW_BIT = 8;
localparam integer SNP_ST_EVENT_OVERFLOW_BIT = 9;
localparam integer SNP_STATUS_W = 10;

// IRQ_STATUS and IRQ_MASK
localparam integer SNP_IRQ_JOB_DONE_BIT = 0;
localparam integer SNP_IRQ_JOB_REJECT_BIT = 1;
localparam integer SNP_IRQ_OVERRUN_BIT = 2;
localparam integer SNP_IRQ_MEAS_BIT = 3;
localparam integer SNP_IRQ_W = 4;

// QUEUE_STATUS
localparam integer SNP_QS_COUNT_LSB = 0;
localparam integer SNP_QS_FULL_BIT = 8;
localparam integer SNP_QS_EMPTY_BIT = 9;
localparam integer SNP_QS_CTX_LSB = 16;
localparam integer SNP_QS_SLOTS_LSB = 20;

// EVENT record, popped by a read
localparam integer SNP_EV_TAG_LSB = 0;
localparam integer SNP_EV_CODE_LSB = 24;
localparam integer SNP_EV_CODE_W = 4;
localparam integer SNP_EV_VALID_BIT = 31;
localparam integer SNP_EVENT_DEPTH = 8;
localparam [3:0] SNP_EV_DONE = 4'd0;
localparam [3:0] SNP_EV_DONE_FLAGGED = 4'd1;
localparam [3:0] SNP_EV_LATE = 4'd2;
localparam [3:0] SNP_EV_NO_BANK = 4'd3;

// CELL
localparam integer SNP_CELL_ID_LSB = 0;
localparam integer SNP_CELL_ID_W = 10;
localparam integer SNP_CELL_CRB_LSB = 16;
localparam integer SNP_CELL_CRB_W = 9;

// FE_CFG
localparam integer SNP_FE_DC_SHIFT_LSB = 0;
localparam integer SNP_FE_DC_SHIFT_W = 4;
localparam integer SNP_FE_IQ_STEP_LSB = 4;
localparam integer SNP_FE_IQ_STEP_W = 5;
localparam integer SNP_FE_IQ_ENABLE_BIT = 9;
localparam integer SNP_FE_IQ_FREEZE_BIT = 10;

// AGC_CFG
localparam integer SNP_AGC_ENABLE_BIT = 0;
localparam integer SNP_AGC_MANUAL_LSB = 8;
localparam integer SNP_AGC_TARGET_LSB = 16;
localparam integer SNP_AGC_TARGET_W = 6;
localparam integer SNP_AGC_HYST_LSB = 24;
localparam integer SNP_AGC_HYST_W = 4;

// AGC_LIMITS
localparam integer SNP_AGC_MIN_LSB = 0;
localparam integer SNP_AGC_MAX_LSB = 8;
localparam integer SNP_AGC_LATENCY_LSB = 16;
localparam integer SNP_AGC_LATENCY_W = 8;

// AGC_STATUS
localparam integer SNP_AGC_GAIN_LSB = 0;
localparam integer SNP_AGC_LEVEL_LSB = 8;
localparam integer SNP_AGC_LEVEL_W = 6;

// WAKE_LEAD and DEADLINE
localparam integer SNP_LEAD_W = 12;
localparam integer SNP_DEADLINE_W = 14;

// CHEST_CFG
localparam integer SNP_CHEST_DS_CLASS_LSB = 0;
localparam integer SNP_CHEST_SNR_CLASS_LSB = 4;

// EQ_CFG
localparam integer SNP_EQ_LLR_SCALE_LSB = 0;
localparam integer SNP_EQ_LLR_SCALE_W = 8;

// GATE_CFG
localparam integer SNP_GATE_ENABLE_BIT = 0;


// SEARCH_CFG and SEARCH_PERIOD
localparam integer SNP_SEARCH_THRESHOLD_LSB = 0;
localparam integer SNP_SEARCH_THRESHOLD_W = 8;
localparam integer SNP_SEARCH_MARGIN_LSB = 8;
localparam integer SNP_SEARCH_MARGIN_W = 8;
localparam integer SNP_SEARCH_BURSTS_LSB = 16;
localparam integer SNP_SEARCH_BURSTS_W = 4;
localparam [31:0] SNP_SEARCH_CFG_RESET = 32'h0004_0030;
localparam integer SNP_SEARCH_PERIOD_W = 21;
localparam [20:0] SNP_SEARCH_PERIOD_RESET = 21'd153600;

// SEARCH_STATUS
localparam integer SNP_SS_RUNNING_BIT = 0;
localparam integer SNP_SS_FIRST_BIT = 1;
localparam integer SNP_SS_PERIODS_LSB = 4;
localparam integer SNP_SS_VALID_LSB = 8;
localparam integer SNP_SS_BEST_LSB = 12;

// TRK_CFG
localparam integer SNP_TRK_FREQ_BIT = 0;
localparam integer SNP_TRK_SCO_BIT = 1;
localparam integer SNP_TRK_TIMING_BIT = 2;
localparam integer SNP_TRK_DS_CLASS_BIT = 3;
localparam integer SNP_TRK_RECORD_BIT = 4;
localparam integer SNP_TRK_CLEAR_BIT = 5;
localparam integer SNP_TRK_GAINS_LSB = 8;
localparam integer SNP_TRK_GAINS_W = 24;

// MEAS_STATUS
localparam integer SNP_MS_COUNT_LSB = 0;
localparam integer SNP_MS_COUNT_W = 6;
localparam integer SNP_MS_DROPPED_LSB = 8;
localparam integer SNP_MS_DROPPED_W = 8;

// DRX
localparam integer SNP_DRX_ENABLE_BIT = 0;
localparam integer SNP_DRX_SLEEP_LEAD_W = 24;
localparam integer SNP_DRX_LEAD_W = 16;
localparam integer SNP_DRX_LEAD_LOW_LSB = 0;
localparam integer SNP_DRX_LEAD_HIGH_LSB = 16;
localparam integer SNP_DRX_ASLEEP_BIT = 0;

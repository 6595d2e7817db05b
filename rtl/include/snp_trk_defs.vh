// Tracking loop definitions

// TRK_CFG gain fields, counted within cfg_trk_gains (TRK_CFG bits 31:8)
localparam integer SNP_TRK_KP_LSB = 0;
localparam integer SNP_TRK_KP_W = 4;
localparam integer SNP_TRK_KI_LSB = 4;
localparam integer SNP_TRK_KI_W = 4;
localparam integer SNP_TRK_KS_LSB = 8;
localparam integer SNP_TRK_KS_W = 4;
localparam integer SNP_TRK_KT_LSB = 12;
localparam integer SNP_TRK_KT_W = 2;
localparam integer SNP_TRK_HYST_LSB = 14;
localparam integer SNP_TRK_HYST_W = 3;
localparam integer SNP_TRK_THR_LSB = 17;
localparam integer SNP_TRK_THR_W = 3;
localparam integer SNP_TRK_THR_OFFSET = 3;

// Widths
localparam integer SNP_TRK_CP_SUM_W = 44;
localparam integer SNP_TRK_FREQ_SUM_W = 36;
localparam integer SNP_TRK_CHEST_W = 32;
localparam integer SNP_TRK_ANGLE_W = 20;
localparam integer SNP_TRK_LOOP_W = 32;
localparam integer SNP_TRK_TAU_W = 34;
localparam integer SNP_TRK_D_W = 16;
localparam integer SNP_TRK_TIME_W = 16;
localparam integer SNP_TRK_SPREAD_W = 9;
localparam integer SNP_TRK_CLASS_W = 2;
localparam integer SNP_TRK_CORDIC_STEPS = 18;

// Slot timing
localparam integer SNP_TRK_ATTRIB_MARGIN = 476;
localparam integer SNP_TRK_CLOSE_SAMPLES = 4096;
localparam integer SNP_TRK_GAP_MAX = 4;
localparam integer SNP_TRK_DELTA_MAX = 6;

// Delay profile
localparam integer SNP_TRK_PROFILE_DEPTH = 512;
localparam integer SNP_TRK_PROFILE_ADDR_W = 9;
localparam integer SNP_TRK_WORD_W = 16;
localparam integer SNP_TRK_MANT_W = 11;
localparam integer SNP_TRK_POWER_W = 33;
localparam integer SNP_TRK_FOLD_W = 34;
localparam integer SNP_TRK_SPREAD_TAPS = 32;
localparam integer SNP_TRK_MOMENT_BITS = 12;

// Unambiguous delays of the LS comb, 4 and 6 subcarriers
localparam integer SNP_TRK_COMB4_FIRST = -64;
localparam integer SNP_TRK_COMB4_LAST = 63;
localparam integer SNP_TRK_COMB6_FIRST = -42;
localparam integer SNP_TRK_COMB6_LAST = 42;
localparam integer SNP_TRK_COMB6_DELTA = 6;

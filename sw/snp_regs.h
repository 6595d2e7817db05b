/* Sinope-RX register map */

#ifndef SNP_REGS_H
#define SNP_REGS_H

#define SNP_APB_ADDR_W                   12u
#define SNP_APB_DATA_W                   32u

/* Register byte addresses */
#define SNP_REG_ID                       0x000u
#define SNP_REG_VERSION                  0x004u
#define SNP_REG_CTRL                     0x008u
#define SNP_REG_STATUS                   0x00Cu
#define SNP_REG_IRQ_STATUS               0x010u
#define SNP_REG_IRQ_MASK                 0x014u
#define SNP_REG_QUEUE_STATUS             0x018u
#define SNP_REG_EVENT                    0x01Cu
#define SNP_REG_DESC0                    0x020u
#define SNP_REG_DESC1                    0x024u
#define SNP_REG_DESC2                    0x028u
#define SNP_REG_DESC3                    0x02Cu
#define SNP_REG_DESC4                    0x030u
#define SNP_REG_DESC5                    0x034u
#define SNP_REG_PUSH                     0x038u
#define SNP_REG_COUNT_LO                 0x040u
#define SNP_REG_COUNT_HI                 0x044u
#define SNP_REG_ORIGIN_LO                0x048u
#define SNP_REG_ORIGIN_HI                0x04Cu
#define SNP_REG_TIMING                   0x050u
#define SNP_REG_WINDOW                   0x054u
#define SNP_REG_NCO_INC                  0x058u
#define SNP_REG_CARRIER_INC              0x05Cu
#define SNP_REG_CELL                     0x060u
#define SNP_REG_FE_CFG                   0x064u
#define SNP_REG_AGC_CFG                  0x068u
#define SNP_REG_AGC_LIMITS               0x06Cu
#define SNP_REG_AGC_STATUS               0x070u
#define SNP_REG_WAKE_LEAD                0x074u
#define SNP_REG_DEADLINE                 0x078u
#define SNP_REG_CHEST_CFG                0x07Cu
#define SNP_REG_EQ_CFG                   0x080u
#define SNP_REG_GATE_CFG                 0x084u
#define SNP_REG_SEARCH_CFG               0x088u
#define SNP_REG_SEARCH_PERIOD            0x08Cu
#define SNP_REG_SEARCH_STATUS            0x090u
#define SNP_REG_TRK_CFG                  0x094u
#define SNP_REG_TRK_FREQ                 0x098u
#define SNP_REG_TRK_SCO                  0x09Cu
#define SNP_REG_TRK_TIMING               0x0A0u
#define SNP_REG_MEAS_STATUS              0x0A4u
#define SNP_REG_MEAS0                    0x0A8u
#define SNP_REG_MEAS1                    0x0ACu
#define SNP_REG_MEAS2                    0x0B0u
#define SNP_REG_MEAS3                    0x0B4u
#define SNP_REG_DRX_CFG                  0x0B8u
#define SNP_REG_DRX_SLEEP                0x0BCu
#define SNP_REG_DRX_LEAD0                0x0C0u
#define SNP_REG_DRX_LEAD1                0x0C4u
#define SNP_REG_DRX_STATUS               0x0C8u
#define SNP_REG_DRX_SLEPT                0x0CCu

/* Fixed values */
#define SNP_ID_VALUE                     0x534E5052u
#define SNP_VERSION_VALUE                0x00010000u

/* CTRL */
#define SNP_CTRL_ENABLE_BIT              0u
#define SNP_CTRL_SOFT_RESET_BIT          1u
#define SNP_CTRL_BUSY_BIT                2u

/* STATUS, sticky, write 1 to clear */
#define SNP_ST_PUSH_FULL_BIT             0u
#define SNP_ST_PUSH_MALFORMED_BIT        1u
#define SNP_ST_PUSH_ORDER_BIT            2u
#define SNP_ST_JOB_LATE_BIT              3u
#define SNP_ST_JOB_NO_BANK_BIT           4u
#define SNP_ST_FFT_OVERRUN_BIT           5u
#define SNP_ST_STROBE_GAP_BIT            6u
#define SNP_ST_MEAS_MISSING_BIT          7u
#define SNP_ST_MEAS_OVERFLOW_BIT         8u
#define SNP_ST_EVENT_OVERFLOW_BIT        9u
#define SNP_STATUS_W                     10u

/* IRQ_STATUS and IRQ_MASK */
#define SNP_IRQ_JOB_DONE_BIT             0u
#define SNP_IRQ_JOB_REJECT_BIT           1u
#define SNP_IRQ_OVERRUN_BIT              2u
#define SNP_IRQ_MEAS_BIT                 3u
#define SNP_IRQ_W                        4u

/* QUEUE_STATUS */
#define SNP_QS_COUNT_LSB                 0u
#define SNP_QS_FULL_BIT                  8u
#define SNP_QS_EMPTY_BIT                 9u
#define SNP_QS_CTX_LSB                   16u
#define SNP_QS_SLOTS_LSB                 20u

/* EVENT record, popped by a read */
#define SNP_EV_TAG_LSB                   0u
#define SNP_EV_CODE_LSB                  24u
#define SNP_EV_CODE_W                    4u
#define SNP_EV_VALID_BIT                 31u
#define SNP_EVENT_DEPTH                  8u
#define SNP_EV_DONE                      0u
#define SNP_EV_DONE_FLAGGED              1u
#define SNP_EV_LATE                      2u
#define SNP_EV_NO_BANK                   3u

/* CELL */
#define SNP_CELL_ID_LSB                  0u
#define SNP_CELL_ID_W                    10u
#define SNP_CELL_CRB_LSB                 16u
#define SNP_CELL_CRB_W                   9u

/* FE_CFG */
#define SNP_FE_DC_SHIFT_LSB              0u
#define SNP_FE_DC_SHIFT_W                4u
#define SNP_FE_IQ_STEP_LSB               4u
#define SNP_FE_IQ_STEP_W                 5u
#define SNP_FE_IQ_ENABLE_BIT             9u
#define SNP_FE_IQ_FREEZE_BIT             10u

/* AGC_CFG */
#define SNP_AGC_ENABLE_BIT               0u
#define SNP_AGC_MANUAL_LSB               8u
#define SNP_AGC_TARGET_LSB               16u
#define SNP_AGC_TARGET_W                 6u
#define SNP_AGC_HYST_LSB                 24u
#define SNP_AGC_HYST_W                   4u

/* AGC_LIMITS */
#define SNP_AGC_MIN_LSB                  0u
#define SNP_AGC_MAX_LSB                  8u
#define SNP_AGC_LATENCY_LSB              16u
#define SNP_AGC_LATENCY_W                8u

/* AGC_STATUS */
#define SNP_AGC_GAIN_LSB                 0u
#define SNP_AGC_LEVEL_LSB                8u
#define SNP_AGC_LEVEL_W                  6u

/* WAKE_LEAD and DEADLINE */
#define SNP_LEAD_W                       12u
#define SNP_DEADLINE_W                   14u

/* CHEST_CFG */
#define SNP_CHEST_DS_CLASS_LSB           0u
#define SNP_CHEST_SNR_CLASS_LSB          4u

/* EQ_CFG */
#define SNP_EQ_LLR_SCALE_LSB             0u
#define SNP_EQ_LLR_SCALE_W               8u

/* GATE_CFG */
#define SNP_GATE_ENABLE_BIT              0u

/* SEARCH_CFG and SEARCH_PERIOD */
#define SNP_SEARCH_THRESHOLD_LSB         0u
#define SNP_SEARCH_THRESHOLD_W           8u
#define SNP_SEARCH_MARGIN_LSB            8u
#define SNP_SEARCH_MARGIN_W              8u
#define SNP_SEARCH_BURSTS_LSB            16u
#define SNP_SEARCH_BURSTS_W              4u
#define SNP_SEARCH_CFG_RESET             0x00040030u
#define SNP_SEARCH_PERIOD_W              21u
#define SNP_SEARCH_PERIOD_RESET          153600u

/* SEARCH_STATUS */
#define SNP_SS_RUNNING_BIT               0u
#define SNP_SS_FIRST_BIT                 1u
#define SNP_SS_PERIODS_LSB               4u
#define SNP_SS_VALID_LSB                 8u
#define SNP_SS_BEST_LSB                  12u

/* TRK_CFG */
#define SNP_TRK_FREQ_BIT                 0u
#define SNP_TRK_SCO_BIT                  1u
#define SNP_TRK_TIMING_BIT               2u
#define SNP_TRK_DS_CLASS_BIT             3u
#define SNP_TRK_RECORD_BIT               4u
#define SNP_TRK_CLEAR_BIT                5u
#define SNP_TRK_GAINS_LSB                8u
#define SNP_TRK_GAINS_W                  24u

/* MEAS_STATUS */
#define SNP_MS_COUNT_LSB                 0u
#define SNP_MS_COUNT_W                   6u
#define SNP_MS_DROPPED_LSB               8u
#define SNP_MS_DROPPED_W                 8u

/* DRX_CFG, DRX_SLEEP, DRX_LEAD0, DRX_LEAD1, DRX_STATUS */
#define SNP_DRX_ENABLE_BIT               0u
#define SNP_DRX_SLEEP_LEAD_W             24u
#define SNP_DRX_LEAD_W                   16u
#define SNP_DRX_LEAD0_FE_LSB             0u
#define SNP_DRX_LEAD0_FFT_LSB            16u
#define SNP_DRX_LEAD1_PSS_LSB            0u
#define SNP_DRX_LEAD1_TRK_LSB            16u
#define SNP_DRX_ASLEEP_BIT               0u

/* Descriptor words, six 32-bit words staged in DESC0 to DESC5 */

/* Job types */
#define SNP_JOB_SEARCH                   0u
#define SNP_JOB_SSB                      1u
#define SNP_JOB_PDCCH                    2u
#define SNP_JOB_PDSCH                    3u

/* Modulation */
#define SNP_MOD_QPSK                     0u
#define SNP_MOD_16QAM                    1u
#define SNP_MOD_64QAM                    2u
#define SNP_MOD_256QAM                   3u

/* Doppler classes */
#define SNP_DOPPLER_AVERAGE              0u
#define SNP_DOPPLER_INTERPOLATE          1u

/* Descriptor: six 32-bit words */
#define SNP_DESC_WORDS                   6u
#define SNP_DESC_W                       192u

/* Descriptor word 0 */
#define SNP_D0_TYPE_LSB                  0u
#define SNP_D0_TYPE_W                    2u
#define SNP_D0_IRQ_BIT                   2u
#define SNP_D0_FORMAT_BIT                3u
#define SNP_D0_TAG_LSB                   4u
#define SNP_D0_TAG_W                     4u
#define SNP_D0_MOD_LSB                   8u
#define SNP_D0_MOD_W                     2u
#define SNP_D0_LAYERS_BIT                10u
#define SNP_D0_DOPPLER_BIT               11u
#define SNP_D0_DS_OVR_BIT                12u
#define SNP_D0_DS_CLASS_LSB              13u
#define SNP_D0_SNR_OVR_BIT               15u
#define SNP_D0_SNR_CLASS_LSB             16u
#define SNP_D0_CLASS_W                   2u
#define SNP_D0_START_SYM_LSB             18u
#define SNP_D0_NUM_SYM_LSB               22u

/* Descriptor words 1 and 2: T low and high */

/* Descriptor word 3 */
#define SNP_D3_FRAME_LSB                 0u
#define SNP_D3_FRAME_W                   10u
#define SNP_D3_SLOT_LSB                  10u
#define SNP_D3_SLOT_W                    4u
#define SNP_D3_RB_START_LSB              14u
#define SNP_D3_RB_NUM_LSB                19u
#define SNP_D3_DMRS_TYPE_BIT             24u
#define SNP_D3_DOUBLE_BIT                25u
#define SNP_D3_CDM_NODATA_LSB            26u
#define SNP_D3_CDM_NODATA_W              2u
#define SNP_D3_PORT_LSB                  28u
#define SNP_D3_PORT_W                    4u

/* Descriptor word 4 */
#define SNP_D4_NID_LSB                   0u
#define SNP_D4_NID_W                     16u
#define SNP_D4_NSCID_BIT                 16u
#define SNP_D4_DMRS_POS_LSB              17u

/* Descriptor word 5 */
#define SNP_D5_CAPTURE_LSB               0u
#define SNP_D5_SSB_INDEX_LSB             14u
#define SNP_D5_SSB_INDEX_W               3u
#define SNP_D5_HALF_FRAME_BIT            17u
#define SNP_D5_K_SSB_LSB                 18u
#define SNP_D5_K_SSB_W                   4u

#endif

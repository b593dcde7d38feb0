/* Generated from rtl/pkg/gnl_reg_pkg.sv by dv/bin/gen_regs_h.py. Do not edit. */
#ifndef GNL_REGS_H
#define GNL_REGS_H

#define GNL_REG_AW 16u

/* Identification */
#define GNL_REG_ID 0x0000u
#define GNL_REG_VERSION 0x0004u
#define GNL_REG_BUILD0 0x0008u
#define GNL_REG_BUILD1 0x000Cu

#define GNL_ID_VALUE 0x474E4C53u
#define GNL_VERSION_VALUE 0x10001u

#define GNL_BUILD0_NUM_LANES_LSB 0u
#define GNL_BUILD0_NUM_LANES_W 16u
#define GNL_BUILD0_NUM_L1_CH_LSB 16u
#define GNL_BUILD0_NUM_L1_CH_W 8u
#define GNL_BUILD0_NUM_L5_CH_LSB 24u
#define GNL_BUILD0_NUM_L5_CH_W 8u
#define GNL_BUILD1_CODE_CHIPS_LSB 0u
#define GNL_BUILD1_CODE_CHIPS_W 16u
#define GNL_BUILD1_JOB_DEPTH_LSB 16u
#define GNL_BUILD1_JOB_DEPTH_W 4u
#define GNL_BUILD1_EN_L5_BIT 24u
#define GNL_BUILD1_EN_MPMON_BIT 25u

/* Control, status and interrupts */
#define GNL_REG_CTRL 0x0010u
#define GNL_REG_STATUS 0x0014u
#define GNL_REG_IRQ_MASK 0x0018u
#define GNL_REG_REFUSE 0x001Cu

#define GNL_CTRL_MEAS_EN_BIT 0u
#define GNL_CTRL_PPS_EN_BIT 1u

#define GNL_STATUS_W 17u
#define GNL_ST_SAMPLE_RESTART 0u
#define GNL_ST_SAMPLES_LOST 1u
#define GNL_ST_TRK_OVERRUN_L1 2u
#define GNL_ST_TRK_OVERRUN_L5 3u
#define GNL_ST_LATE_UPD 4u
#define GNL_ST_DUMP_DROP 5u
#define GNL_ST_REFUSED 6u
#define GNL_ST_ACQ_RING_ERR 7u
#define GNL_ST_MEAS_RING_ERR 8u
#define GNL_ST_CORR_RING_ERR 9u
#define GNL_ST_RING_DROP 10u
#define GNL_ST_ACQ_REC 11u
#define GNL_ST_MEAS_REC 12u
#define GNL_ST_MEAS_SKIP 13u
#define GNL_ST_TMARK 14u
#define GNL_ST_PPS 15u
#define GNL_ST_CMT_DONE 16u

/* Refusal causes, one sticky bit each */
#define GNL_REFUSE_W 17u
#define GNL_RF_PENDING 0u
#define GNL_RF_MARGIN 1u
#define GNL_RF_QUEUE_FULL 2u
#define GNL_RF_NC 3u
#define GNL_RF_VERIFY 4u
#define GNL_RF_SPACING 5u
#define GNL_RF_CODE_LEN 6u
#define GNL_RF_BIT_SYNC 7u
#define GNL_RF_HANDOFF 8u
#define GNL_RF_RESERVED 9u
#define GNL_RF_SEED_CH 10u
#define GNL_RF_BAD_CMD 11u
#define GNL_RF_RING_CFG 12u
#define GNL_RF_VMS 13u
#define GNL_RF_SIG_TYPE 14u
#define GNL_RF_SIG_FIXED 15u
#define GNL_RF_SEC_CFG 16u

/* Time base */
#define GNL_REG_SC_LO 0x0020u
#define GNL_REG_SC_HI 0x0024u
#define GNL_REG_TIMEBASE 0x0028u
#define GNL_REG_PPS_NEXT_LO 0x0030u
#define GNL_REG_PPS_NEXT_HI 0x0034u
#define GNL_REG_PPS_PERIOD 0x0038u
#define GNL_REG_PPS_WIDTH 0x003Cu
#define GNL_REG_TMARK_LO 0x0040u
#define GNL_REG_TMARK_HI 0x0044u
#define GNL_REG_MEAS_NEXT_LO 0x0048u
#define GNL_REG_MEAS_NEXT_HI 0x004Cu
#define GNL_REG_MEAS_PERIOD 0x0050u
#define GNL_REG_MEAS_SKIPPED 0x0054u
#define GNL_REG_MEAS_STATUS 0x0058u

#define GNL_TIMEBASE_VALID_BIT 0u
#define GNL_TIMEBASE_REARM_BIT 1u
#define GNL_MEAS_STATUS_ARMED_BIT 0u
#define GNL_MEAS_STATUS_DRAIN_BIT 1u
#define GNL_MEAS_STATUS_COUNT_LSB 8u
#define GNL_MEAS_STATUS_COUNT_W 8u

#define GNL_PPS_PERIOD_RESET 40920000u
#define GNL_PPS_WIDTH_RESET 4092000u
#define GNL_MEAS_PERIOD_RESET 204600u

/* Samples a measurement epoch must lie ahead of SC to be armed */
#define GNL_MEAS_LEAD 40u

/* Samples a host start pair must lie ahead of SC when the start is written */
#define GNL_START_MARGIN 4092u

/* Galileo E1 secondary code and half-chip move limit */
#define GNL_REG_E1_SEC_CODE 0x005Cu
#define GNL_REG_E1_SEC_LEN 0x0060u
#define GNL_REG_E1_JUMP_LIMIT 0x0064u

#define GNL_E1_SEC_LEN_LSB 0u
#define GNL_E1_SEC_LEN_W 6u
#define GNL_E1_SEC_LEN_MAX 32u
#define GNL_E1_JUMP_LIMIT_LSB 0u
#define GNL_E1_JUMP_LIMIT_W 4u

#define GNL_E1_JUMP_LIMIT_RESET 0x0006u

/* Front end, one block per band */
#define GNL_REG_FE_BASE 0x0100u
#define GNL_REG_FE_STRIDE 0x0040u
#define GNL_FE_CFG0 0x0000u
#define GNL_FE_CFG1 0x0004u
#define GNL_FE_STATUS 0x0008u
#define GNL_FE_DC 0x000Cu
#define GNL_FE_HIST01 0x0010u
#define GNL_FE_HIST23 0x0014u
#define GNL_FE_HIST45 0x0018u
#define GNL_FE_HIST67 0x001Cu

#define GNL_FE_CFG0_DC_SHIFT_LSB 0u
#define GNL_FE_CFG0_DC_SHIFT_W 4u
#define GNL_FE_CFG0_AGC_WIN_LOG2_LSB 4u
#define GNL_FE_CFG0_AGC_WIN_LOG2_W 4u
#define GNL_FE_CFG0_STUCK_WIN_LOG2_LSB 8u
#define GNL_FE_CFG0_STUCK_WIN_LOG2_W 4u
#define GNL_FE_CFG0_AGC_STEP_LSB 12u
#define GNL_FE_CFG0_AGC_STEP_W 3u
#define GNL_FE_CFG0_AGC_EN_BIT 16u
#define GNL_FE_CFG0_AGC_MANUAL_LSB 24u
#define GNL_FE_CFG0_AGC_MANUAL_W 8u
#define GNL_FE_CFG1_AGC_TARGET_LSB 0u
#define GNL_FE_CFG1_AGC_TARGET_W 16u
#define GNL_FE_CFG1_AGC_BLANK_LIMIT_LSB 16u
#define GNL_FE_CFG1_AGC_BLANK_LIMIT_W 8u
#define GNL_FE_STATUS_AGC_WORD_LSB 0u
#define GNL_FE_STATUS_AGC_WORD_W 8u
#define GNL_FE_STATUS_STUCK_LSB 8u
#define GNL_FE_STATUS_STUCK_W 8u
#define GNL_FE_STATUS_SATURATED_BIT 16u
#define GNL_FE_STATUS_DC_ESCAPE_BIT 17u
#define GNL_FE_DC_I_LSB 0u
#define GNL_FE_DC_Q_LSB 16u

/* Interference mitigation, one block per band */
#define GNL_REG_IMIT_BASE 0x0200u
#define GNL_REG_IMIT_STRIDE 0x0040u
#define GNL_IMIT_CFG0 0x0000u
#define GNL_IMIT_CFG1 0x0004u
#define GNL_IMIT_NOTCH_INIT 0x0008u
#define GNL_IMIT_BLANK_COUNT 0x000Cu
#define GNL_IMIT_NOTCH_FREQ 0x0010u
#define GNL_IMIT_NOTCH_DEPTH 0x0014u

#define GNL_IMIT_CFG0_BLANK_EN_BIT 0u
#define GNL_IMIT_CFG0_NOTCH_EN_LSB 1u
#define GNL_IMIT_CFG0_NOTCH_TRACK_LSB 3u
#define GNL_IMIT_CFG0_BLANK_FRAC_LOG2_LSB 8u
#define GNL_IMIT_CFG0_NOTCH_MU_LOG2_LSB 12u
#define GNL_IMIT_CFG0_NOTCH_RHO_LOG2_LSB 16u
#define GNL_IMIT_CFG0_BLANK_HOLDOFF_LSB 24u
#define GNL_IMIT_CFG1_BLANK_THRESH_LSB 0u
#define GNL_IMIT_CFG1_BLANK_THRESH_W 9u

/* Decimation and requantization */
#define GNL_REG_DEC_L1_TRK 0x0300u
#define GNL_REG_DEC_L1_ACQ 0x0304u
#define GNL_REG_DEC_L5_TRK 0x0308u
#define GNL_REG_DEC_STATUS 0x030Cu

#define GNL_DEC_RQ_TARGET_LSB 0u
#define GNL_DEC_RQ_TARGET_W 16u
#define GNL_DEC_RQ_LOOP_LOG2_LSB 16u
#define GNL_DEC_RQ_FREEZE_BIT 20u
#define GNL_DEC_RQ_MANUAL_LSB 24u

/* Code memory window */
#define GNL_REG_CMEM_ADDR 0x0400u
#define GNL_REG_CMEM_DATA 0x0404u

/* Code setup words, shared by the job descriptor and the channel shadows */
#define GNL_CODE_A_LSB 0u
#define GNL_CODE_B_LSB 16u
#define GNL_CODE_CTRL_STAGES_A_LSB 0u
#define GNL_CODE_CTRL_STAGES_B_LSB 4u
#define GNL_CODE_CTRL_OUT_INV_BIT 8u
#define GNL_CODE_CTRL_USE_MEM_BIT 9u
#define GNL_CODE_CTRL_MEM_BASE_LSB 16u

/* Longest channel code, and the only code length of an E1 channel, in chips */
#define GNL_CODE_LEN_MAX 10230u
#define GNL_CODE_LEN_E1 4092u

/* Acquisition job descriptor, submit and queue */
#define GNL_REG_JOB_CTRL 0x0500u
#define GNL_REG_JOB_TAG 0x0504u
#define GNL_REG_JOB_CODE_POLY 0x0508u
#define GNL_REG_JOB_CODE_INIT 0x050Cu
#define GNL_REG_JOB_CODE_LEN 0x0510u
#define GNL_REG_JOB_CODE_CTRL 0x0514u
#define GNL_REG_JOB_CENTRE_RATE 0x0518u
#define GNL_REG_JOB_BINS 0x051Cu
#define GNL_REG_JOB_DWELL 0x0520u
#define GNL_REG_JOB_ALPHA 0x0524u
#define GNL_REG_JOB_TIMING 0x0528u
#define GNL_REG_JOB_SUBMIT 0x052Cu
#define GNL_REG_JOBQ_STATUS 0x0530u
#define GNL_REG_JOBQ_LAST 0x0534u

#define GNL_JOB_CTRL_KIND_LSB 0u
#define GNL_JOB_CTRL_NEW_CAPTURE_BIT 2u
#define GNL_JOB_CTRL_SEARCH_THRESH_EN_BIT 3u
#define GNL_JOB_CTRL_HANDOFF_EN_BIT 4u
#define GNL_JOB_CTRL_ATTEMPTS_LSB 8u
#define GNL_JOB_CTRL_HANDOFF_CH_LSB 16u
#define GNL_JOB_BINS_START_LSB 0u
#define GNL_JOB_BINS_COUNT_LSB 16u
#define GNL_JOB_DWELL_NC_LSB 0u
#define GNL_JOB_DWELL_A_LSB 8u
#define GNL_JOB_DWELL_B_LSB 12u
#define GNL_JOB_DWELL_V_LSB 16u
#define GNL_JOB_DWELL_PEAKS_LSB 24u
#define GNL_JOB_TIMING_PENALTY_LSB 0u
#define GNL_JOB_TIMING_CONFIRM_LSB 16u
#define GNL_JOBQ_STATUS_COUNT_LSB 0u
#define GNL_JOBQ_STATUS_VALID_LSB 8u
#define GNL_JOBQ_STATUS_ENGINE_BUSY_BIT 16u
#define GNL_JOBQ_STATUS_FULL_BIT 17u

#define GNL_JOB_CTRL_RESET 0x0100u
#define GNL_JOB_CODE_LEN_RESET 0x3FF0000u
#define GNL_JOB_BINS_RESET 0x7FE0000u
#define GNL_JOB_DWELL_RESET 0x203230Au
#define GNL_JOB_TIMING_RESET 0x7D00064u
#define GNL_JOB_ALPHA_RESET 0x2800u

#define GNL_NC_MAX 64u
#define GNL_VERIFY_PEAKS_MAX 4u
#define GNL_V_MS_MAX 20u

/* L1-to-L5 seeding */
#define GNL_REG_SEED_BIAS 0x0600u
#define GNL_REG_SEED_REQ 0x0604u

#define GNL_SEED_REQ_L1_CH_LSB 0u
#define GNL_SEED_REQ_L5_CH_LSB 8u

/* Record rings: acquisition results, measurements, correlation dumps */
#define GNL_NUM_RINGS 3u
#define GNL_RING_ACQ 0u
#define GNL_RING_MEAS 1u
#define GNL_RING_CORR 2u

#define GNL_REG_RING_BASE 0x0700u
#define GNL_REG_RING_STRIDE 0x0020u
#define GNL_RING_ADDR 0x0000u
#define GNL_RING_SIZE 0x0004u
#define GNL_RING_WP 0x0008u
#define GNL_RING_RP 0x000Cu
#define GNL_RING_CTRL 0x0010u
#define GNL_RING_STATUS 0x0014u
#define GNL_RING_DROPS 0x0018u
#define GNL_RING_ERRORS 0x001Cu

#define GNL_RING_PTR_W 16u
#define GNL_RING_LOG2_MIN 1u
#define GNL_RING_LOG2_MAX 16u
#define GNL_RING_CTRL_ENABLE_BIT 0u
#define GNL_RING_CTRL_REARM_BIT 1u
#define GNL_RING_STATUS_STOPPED_BIT 0u
#define GNL_RING_STATUS_FULL_BIT 1u
#define GNL_RING_STATUS_REARM_BIT 2u
#define GNL_RING_STATUS_INFLIGHT_LSB 4u

/* Tracking channels, one block per channel */
#define GNL_REG_CH_BASE 0x4000u
#define GNL_REG_CH_STRIDE 0x0080u
#define GNL_CH_TAP01 0x0000u
#define GNL_CH_TAP23 0x0004u
#define GNL_CH_TAP45 0x0008u
#define GNL_CH_TAP6 0x000Cu
#define GNL_CH_CODE_POLY 0x0010u
#define GNL_CH_CODE_INIT 0x0014u
#define GNL_CH_CODE_LEN 0x0018u
#define GNL_CH_CODE_CTRL 0x001Cu
#define GNL_CH_LOOP_PLL 0x0020u
#define GNL_CH_LOOP_FD 0x0024u
#define GNL_CH_LOOP_CTRL 0x0028u
#define GNL_CH_CARR_RATE 0x002Cu
#define GNL_CH_CODE_RATE 0x0030u
#define GNL_CH_CARR_PHASE 0x0034u
#define GNL_CH_CODE_FRAC 0x0038u
#define GNL_CH_START_LO 0x003Cu
#define GNL_CH_START_HI 0x0040u
#define GNL_CH_CMD 0x0044u
#define GNL_CH_STATE 0x0048u
#define GNL_CH_STAT_FLAGS 0x0050u
#define GNL_CH_STAT_SLIPS 0x0054u
#define GNL_CH_STAT_PROMPT_I 0x0058u
#define GNL_CH_STAT_PROMPT_Q 0x005Cu
#define GNL_CH_STAT_CARR_RATE 0x0060u
#define GNL_CH_STAT_CODE_PHASE 0x0064u
#define GNL_CH_STAT_AMP01 0x0068u
#define GNL_CH_STAT_AMP23 0x006Cu
#define GNL_CH_STAT_AMP45 0x0070u
#define GNL_CH_STAT_AMP6 0x0074u
#define GNL_CH_STAT_E1 0x0078u

/* Shadow words are CH_TAP01 up to CH_START_HI, one 32-bit word each */
#define GNL_CH_SHADOW_WORDS 17u

#define GNL_CH_TAP_LO_LSB 0u
#define GNL_CH_TAP_HI_LSB 16u
#define GNL_CH_TAP6_REC_CORR_BIT 16u
#define GNL_CH_TAP6_REC_MEAS_BIT 17u
#define GNL_CH_LOOP_PLL_K1_LSB 0u
#define GNL_CH_LOOP_PLL_K2_LSB 16u
#define GNL_CH_LOOP_FD_FLL_K1_LSB 0u
#define GNL_CH_LOOP_FD_DLL_K1_LSB 16u
#define GNL_CH_LOOP_CTRL_LOCK_THRESH_LSB 0u
#define GNL_CH_LOOP_CTRL_ALPHA_LOG2_LSB 16u
#define GNL_CH_LOOP_CTRL_FLL_EN_BIT 20u
#define GNL_CH_CODE_CTRL_SIG_LSB 10u
#define GNL_CH_CODE_CTRL_SIG_W 2u

/* Signal types of CH_CODE_CTRL and CH_STATE, type 3 is refused */
#define GNL_SIG_TYPE_CA 0u
#define GNL_SIG_TYPE_E1B 1u
#define GNL_SIG_TYPE_E1C 2u
#define GNL_SIG_TYPE_NONE 3u

/* Reset loop configuration of an L1 channel: 18 Hz PLL, pull-in FLL from 10 Hz, 1 Hz DLL */
#define GNL_CH_LOOP_PLL_RESET 0x25FD0E1Cu
#define GNL_CH_LOOP_FD_RESET 0x420520u
#define GNL_CH_LOOP_CTRL_RESET 0x158000u

/* Reset loop configuration of an L5 channel */
#define GNL_CH_LOOP_PLL_RESET_L5 0x79902D2u
#define GNL_CH_LOOP_FD_RESET_L5 0xD0106u
#define GNL_CH_LOOP_CTRL_RESET_L5 0x158000u

#define GNL_CH_CMD_COMMIT_CFG_BIT 0u
#define GNL_CH_CMD_COMMIT_NCO_BIT 1u
#define GNL_CH_CMD_START_BIT 2u
#define GNL_CH_CMD_DISABLE_BIT 3u
#define GNL_CH_CMD_CANCEL_BIT 4u

#define GNL_CH_STATE_PENDING_BIT 0u
#define GNL_CH_STATE_ENABLED_BIT 1u
#define GNL_CH_STATE_RESERVED_BIT 2u
#define GNL_CH_STATE_GEN_LSB 4u
#define GNL_CH_STATE_KIND_LSB 8u
#define GNL_CH_STATE_JOB_LSB 12u
#define GNL_CH_STATE_SIG_LSB 16u
#define GNL_CH_STATE_SIG_W 2u

#define GNL_CH_STAT_LOCKED_BIT 0u
#define GNL_CH_STAT_BIT_SYNC_BIT 1u
#define GNL_CH_STAT_FALSE_LOCK_BIT 2u
#define GNL_CH_STAT_CN0_LSB 16u
#define GNL_CH_STAT_E1_JUMPS_LSB 0u
#define GNL_CH_STAT_E1_JUMPS_W 16u
#define GNL_CH_STAT_E1_JUMP_DIR_BIT 16u
#define GNL_CH_STAT_E1_SEC_KNOWN_BIT 17u
#define GNL_CH_STAT_E1_BUMP_LSB 20u
#define GNL_CH_STAT_E1_BUMP_W 4u
#define GNL_CH_STAT_E1_SEC_CHIP_LSB 24u
#define GNL_CH_STAT_E1_SEC_CHIP_W 5u

/* Tap offsets in 1/256 chip */
#define GNL_TAP_SPACING_MIN 13u
#define GNL_TAP_SPACING_MAX 256u
#define GNL_TAP_MPMON_MAX 256u
#define GNL_TAP_E1_MAX 85u

/* Record byte offsets, common header */
#define GNL_REC_BYTES 64u
#define GNL_REC_TYPE_BYTE 0u

/* Measurement record, E1 fields (bit positions within the byte) */
#define GNL_REC_MEAS_SIG_BYTE 3u
#define GNL_REC_MEAS_SIG_LSB 4u
#define GNL_REC_MEAS_SIG_W 2u
#define GNL_REC_MEAS_SEC_BYTE 18u
#define GNL_REC_MEAS_SEC_CHIP_LSB 0u
#define GNL_REC_MEAS_SEC_CHIP_W 5u
#define GNL_REC_MEAS_SEC_KNOWN_BIT 7u

/* Correlation record, E1 fields (bit positions within the byte) */
#define GNL_REC_CORR_FLAGS_BYTE 1u
#define GNL_REC_CORR_JUMP_BIT 3u
#define GNL_REC_CORR_JUMP_DIR_BIT 4u
#define GNL_REC_CORR_QUARTER_LSB 5u
#define GNL_REC_CORR_QUARTER_W 2u
#define GNL_REC_CORR_SIG_BYTE 3u
#define GNL_REC_CORR_SIG_LSB 4u
#define GNL_REC_CORR_SIG_W 2u


#define GNL_FE_REG(band, reg) (GNL_REG_FE_BASE + (band) * GNL_REG_FE_STRIDE + (reg))
#define GNL_IMIT_REG(band, reg) (GNL_REG_IMIT_BASE + (band) * GNL_REG_IMIT_STRIDE + (reg))
#define GNL_RING_REG(ring, reg) (GNL_REG_RING_BASE + (ring) * GNL_REG_RING_STRIDE + (reg))
#define GNL_CH_REG(ch, reg) (GNL_REG_CH_BASE + (ch) * GNL_REG_CH_STRIDE + (reg))

#endif

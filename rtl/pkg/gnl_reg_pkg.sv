// Register map of gnl_time. include/gnl_regs.h is generated from this file by dv/bin/gen_regs_h.py.
package gnl_reg_pkg;

  /* verilator lint_off UNUSEDPARAM */  // The map names every field for the C header and tests, the RTL reads only some

  localparam int unsigned REG_AW = 16;

  // Identification
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_BUILD0 = 16'h0008;
  localparam logic [15:0] REG_BUILD1 = 16'h000C;

  localparam logic [31:0] ID_VALUE = 32'h474E_4C53;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0001;

  localparam int unsigned BUILD0_NUM_LANES_LSB = 0;
  localparam int unsigned BUILD0_NUM_LANES_W = 16;
  localparam int unsigned BUILD0_NUM_L1_CH_LSB = 16;
  localparam int unsigned BUILD0_NUM_L1_CH_W = 8;
  localparam int unsigned BUILD0_NUM_L5_CH_LSB = 24;
  localparam int unsigned BUILD0_NUM_L5_CH_W = 8;
  localparam int unsigned BUILD1_CODE_CHIPS_LSB = 0;
  localparam int unsigned BUILD1_CODE_CHIPS_W = 16;
  localparam int unsigned BUILD1_JOB_DEPTH_LSB = 16;
  localparam int unsigned BUILD1_JOB_DEPTH_W = 4;
  localparam int unsigned BUILD1_EN_L5_BIT = 24;
  localparam int unsigned BUILD1_EN_MPMON_BIT = 25;

  // Control, status and interrupts
  localparam logic [15:0] REG_CTRL = 16'h0010;
  localparam logic [15:0] REG_STATUS = 16'h0014;
  localparam logic [15:0] REG_IRQ_MASK = 16'h0018;
  localparam logic [15:0] REG_REFUSE = 16'h001C;

  localparam int unsigned CTRL_MEAS_EN_BIT = 0;
  localparam int unsigned CTRL_PPS_EN_BIT = 1;

  localparam int unsigned STATUS_W = 17;
  localparam int unsigned ST_SAMPLE_RESTART = 0;
  localparam int unsigned ST_SAMPLES_LOST = 1;
  localparam int unsigned ST_TRK_OVERRUN_L1 = 2;
  localparam int unsigned ST_TRK_OVERRUN_L5 = 3;
  localparam int unsigned ST_LATE_UPD = 4;
  localparam int unsigned ST_DUMP_DROP = 5;
  localparam int unsigned ST_REFUSED = 6;
  localparam int unsigned ST_ACQ_RING_ERR = 7;
  localparam int unsigned ST_MEAS_RING_ERR = 8;
  localparam int unsigned ST_CORR_RING_ERR = 9;
  localparam int unsigned ST_RING_DROP = 10;
  localparam int unsigned ST_ACQ_REC = 11;
  localparam int unsigned ST_MEAS_REC = 12;
  localparam int unsigned ST_MEAS_SKIP = 13;
  localparam int unsigned ST_TMARK = 14;
  localparam int unsigned ST_PPS = 15;
  localparam int unsigned ST_CMT_DONE = 16;

  // Refusal causes, one sticky bit each
  localparam int unsigned REFUSE_W = 17;
  localparam int unsigned RF_PENDING = 0;
  localparam int unsigned RF_MARGIN = 1;
  localparam int unsigned RF_QUEUE_FULL = 2;
  localparam int unsigned RF_NC = 3;
  localparam int unsigned RF_VERIFY = 4;
  localparam int unsigned RF_SPACING = 5;
  localparam int unsigned RF_CODE_LEN = 6;
  localparam int unsigned RF_BIT_SYNC = 7;
  localparam int unsigned RF_HANDOFF = 8;
  localparam int unsigned RF_RESERVED = 9;
  localparam int unsigned RF_SEED_CH = 10;
  localparam int unsigned RF_BAD_CMD = 11;
  localparam int unsigned RF_RING_CFG = 12;
  localparam int unsigned RF_VMS = 13;
  localparam int unsigned RF_SIG_TYPE = 14;
  localparam int unsigned RF_SIG_FIXED = 15;
  localparam int unsigned RF_SEC_CFG = 16;

  // Time base
  localparam logic [15:0] REG_SC_LO = 16'h0020;
  localparam logic [15:0] REG_SC_HI = 16'h0024;
  localparam logic [15:0] REG_TIMEBASE = 16'h0028;
  localparam logic [15:0] REG_PPS_NEXT_LO = 16'h0030;
  localparam logic [15:0] REG_PPS_NEXT_HI = 16'h0034;
  localparam logic [15:0] REG_PPS_PERIOD = 16'h0038;
  localparam logic [15:0] REG_PPS_WIDTH = 16'h003C;
  localparam logic [15:0] REG_TMARK_LO = 16'h0040;
  localparam logic [15:0] REG_TMARK_HI = 16'h0044;
  localparam logic [15:0] REG_MEAS_NEXT_LO = 16'h0048;
  localparam logic [15:0] REG_MEAS_NEXT_HI = 16'h004C;
  localparam logic [15:0] REG_MEAS_PERIOD = 16'h0050;
  localparam logic [15:0] REG_MEAS_SKIPPED = 16'h0054;
  localparam logic [15:0] REG_MEAS_STATUS = 16'h0058;

  localparam int unsigned TIMEBASE_VALID_BIT = 0;
  localparam int unsigned TIMEBASE_REARM_BIT = 1;
  localparam int unsigned MEAS_STATUS_ARMED_BIT = 0;
  localparam int unsigned MEAS_STATUS_DRAIN_BIT = 1;
  localparam int unsigned MEAS_STATUS_COUNT_LSB = 8;
  localparam int unsigned MEAS_STATUS_COUNT_W = 8;

  localparam logic [31:0] PPS_PERIOD_RESET = 32'd40_920_000;
  localparam logic [31:0] PPS_WIDTH_RESET = 32'd4_092_000;
  localparam logic [31:0] MEAS_PERIOD_RESET = 32'd204_600;

  // Samples a measurement epoch must lie ahead of SC to be armed
  localparam int unsigned MEAS_LEAD = 40;

  // Samples a host start pair must lie ahead of SC when the start is written
  localparam int unsigned START_MARGIN = 4092;

  // Galileo E1 secondary code and half-chip move limit
  localparam logic [15:0] REG_E1_SEC_CODE = 16'h005C;
  localparam logic [15:0] REG_E1_SEC_LEN = 16'h0060;
  localparam logic [15:0] REG_E1_JUMP_LIMIT = 16'h0064;

  localparam int unsigned E1_SEC_LEN_LSB = 0;
  localparam int unsigned E1_SEC_LEN_W = 6;
  localparam int unsigned E1_SEC_LEN_MAX = 32;
  localparam int unsigned E1_JUMP_LIMIT_LSB = 0;
  localparam int unsigned E1_JUMP_LIMIT_W = 4;

  localparam logic [31:0] E1_JUMP_LIMIT_RESET = 32'h0000_0006;

  // Front end, one block per band
  localparam logic [15:0] REG_FE_BASE = 16'h0100;
  localparam logic [15:0] REG_FE_STRIDE = 16'h0040;
  localparam logic [15:0] FE_CFG0 = 16'h0000;
  localparam logic [15:0] FE_CFG1 = 16'h0004;
  localparam logic [15:0] FE_STATUS = 16'h0008;
  localparam logic [15:0] FE_DC = 16'h000C;
  localparam logic [15:0] FE_HIST01 = 16'h0010;
  localparam logic [15:0] FE_HIST23 = 16'h0014;
  localparam logic [15:0] FE_HIST45 = 16'h0018;
  localparam logic [15:0] FE_HIST67 = 16'h001C;

  localparam int unsigned FE_CFG0_DC_SHIFT_LSB = 0;
  localparam int unsigned FE_CFG0_DC_SHIFT_W = 4;
  localparam int unsigned FE_CFG0_AGC_WIN_LOG2_LSB = 4;
  localparam int unsigned FE_CFG0_AGC_WIN_LOG2_W = 4;
  localparam int unsigned FE_CFG0_STUCK_WIN_LOG2_LSB = 8;
  localparam int unsigned FE_CFG0_STUCK_WIN_LOG2_W = 4;
  localparam int unsigned FE_CFG0_AGC_STEP_LSB = 12;
  localparam int unsigned FE_CFG0_AGC_STEP_W = 3;
  localparam int unsigned FE_CFG0_AGC_EN_BIT = 16;
  localparam int unsigned FE_CFG0_AGC_MANUAL_LSB = 24;
  localparam int unsigned FE_CFG0_AGC_MANUAL_W = 8;
  localparam int unsigned FE_CFG1_AGC_TARGET_LSB = 0;
  localparam int unsigned FE_CFG1_AGC_TARGET_W = 16;
  localparam int unsigned FE_CFG1_AGC_BLANK_LIMIT_LSB = 16;
  localparam int unsigned FE_CFG1_AGC_BLANK_LIMIT_W = 8;
  localparam int unsigned FE_STATUS_AGC_WORD_LSB = 0;
  localparam int unsigned FE_STATUS_AGC_WORD_W = 8;
  localparam int unsigned FE_STATUS_STUCK_LSB = 8;
  localparam int unsigned FE_STATUS_STUCK_W = 8;
  localparam int unsigned FE_STATUS_SATURATED_BIT = 16;
  localparam int unsigned FE_STATUS_DC_ESCAPE_BIT = 17;
  localparam int unsigned FE_DC_I_LSB = 0;
  localparam int unsigned FE_DC_Q_LSB = 16;

  // Interference mitigation, one block per band
  localparam logic [15:0] REG_IMIT_BASE = 16'h0200;
  localparam logic [15:0] REG_IMIT_STRIDE = 16'h0040;
  localparam logic [15:0] IMIT_CFG0 = 16'h0000;
  localparam logic [15:0] IMIT_CFG1 = 16'h0004;
  localparam logic [15:0] IMIT_NOTCH_INIT = 16'h0008;
  localparam logic [15:0] IMIT_BLANK_COUNT = 16'h000C;
  localparam logic [15:0] IMIT_NOTCH_FREQ = 16'h0010;
  localparam logic [15:0] IMIT_NOTCH_DEPTH = 16'h0014;

  localparam int unsigned IMIT_CFG0_BLANK_EN_BIT = 0;
  localparam int unsigned IMIT_CFG0_NOTCH_EN_LSB = 1;
  localparam int unsigned IMIT_CFG0_NOTCH_TRACK_LSB = 3;
  localparam int unsigned IMIT_CFG0_BLANK_FRAC_LOG2_LSB = 8;
  localparam int unsigned IMIT_CFG0_NOTCH_MU_LOG2_LSB = 12;
  localparam int unsigned IMIT_CFG0_NOTCH_RHO_LOG2_LSB = 16;
  localparam int unsigned IMIT_CFG0_BLANK_HOLDOFF_LSB = 24;
  localparam int unsigned IMIT_CFG1_BLANK_THRESH_LSB = 0;
  localparam int unsigned IMIT_CFG1_BLANK_THRESH_W = 9;

  // Decimation and requantization
  localparam logic [15:0] REG_DEC_L1_TRK = 16'h0300;
  localparam logic [15:0] REG_DEC_L1_ACQ = 16'h0304;
  localparam logic [15:0] REG_DEC_L5_TRK = 16'h0308;
  localparam logic [15:0] REG_DEC_STATUS = 16'h030C;

  localparam int unsigned DEC_RQ_TARGET_LSB = 0;
  localparam int unsigned DEC_RQ_TARGET_W = 16;
  localparam int unsigned DEC_RQ_LOOP_LOG2_LSB = 16;
  localparam int unsigned DEC_RQ_FREEZE_BIT = 20;
  localparam int unsigned DEC_RQ_MANUAL_LSB = 24;

  // Code memory window
  localparam logic [15:0] REG_CMEM_ADDR = 16'h0400;
  localparam logic [15:0] REG_CMEM_DATA = 16'h0404;

  // Code setup words, shared by the job descriptor and the channel shadows
  localparam int unsigned CODE_A_LSB = 0;
  localparam int unsigned CODE_B_LSB = 16;
  localparam int unsigned CODE_CTRL_STAGES_A_LSB = 0;
  localparam int unsigned CODE_CTRL_STAGES_B_LSB = 4;
  localparam int unsigned CODE_CTRL_OUT_INV_BIT = 8;
  localparam int unsigned CODE_CTRL_USE_MEM_BIT = 9;
  localparam int unsigned CODE_CTRL_MEM_BASE_LSB = 16;

  // Longest channel code, and the only code length of an E1 channel, in chips
  localparam int unsigned CODE_LEN_MAX = 10230;
  localparam int unsigned CODE_LEN_E1 = 4092;

  // Acquisition job descriptor, submit and queue
  localparam logic [15:0] REG_JOB_CTRL = 16'h0500;
  localparam logic [15:0] REG_JOB_TAG = 16'h0504;
  localparam logic [15:0] REG_JOB_CODE_POLY = 16'h0508;
  localparam logic [15:0] REG_JOB_CODE_INIT = 16'h050C;
  localparam logic [15:0] REG_JOB_CODE_LEN = 16'h0510;
  localparam logic [15:0] REG_JOB_CODE_CTRL = 16'h0514;
  localparam logic [15:0] REG_JOB_CENTRE_RATE = 16'h0518;
  localparam logic [15:0] REG_JOB_BINS = 16'h051C;
  localparam logic [15:0] REG_JOB_DWELL = 16'h0520;
  localparam logic [15:0] REG_JOB_ALPHA = 16'h0524;
  localparam logic [15:0] REG_JOB_TIMING = 16'h0528;
  localparam logic [15:0] REG_JOB_SUBMIT = 16'h052C;
  localparam logic [15:0] REG_JOBQ_STATUS = 16'h0530;
  localparam logic [15:0] REG_JOBQ_LAST = 16'h0534;

  localparam int unsigned JOB_CTRL_KIND_LSB = 0;
  localparam int unsigned JOB_CTRL_NEW_CAPTURE_BIT = 2;
  localparam int unsigned JOB_CTRL_SEARCH_THRESH_EN_BIT = 3;
  localparam int unsigned JOB_CTRL_HANDOFF_EN_BIT = 4;
  localparam int unsigned JOB_CTRL_ATTEMPTS_LSB = 8;
  localparam int unsigned JOB_CTRL_HANDOFF_CH_LSB = 16;
  localparam int unsigned JOB_BINS_START_LSB = 0;
  localparam int unsigned JOB_BINS_COUNT_LSB = 16;
  localparam int unsigned JOB_DWELL_NC_LSB = 0;
  localparam int unsigned JOB_DWELL_A_LSB = 8;
  localparam int unsigned JOB_DWELL_B_LSB = 12;
  localparam int unsigned JOB_DWELL_V_LSB = 16;
  localparam int unsigned JOB_DWELL_PEAKS_LSB = 24;
  localparam int unsigned JOB_TIMING_PENALTY_LSB = 0;
  localparam int unsigned JOB_TIMING_CONFIRM_LSB = 16;
  localparam int unsigned JOBQ_STATUS_COUNT_LSB = 0;
  localparam int unsigned JOBQ_STATUS_VALID_LSB = 8;
  localparam int unsigned JOBQ_STATUS_ENGINE_BUSY_BIT = 16;
  localparam int unsigned JOBQ_STATUS_FULL_BIT = 17;

  localparam logic [31:0] JOB_CTRL_RESET = 32'h0000_0100;
  localparam logic [31:0] JOB_CODE_LEN_RESET = 32'h03FF_0000;
  localparam logic [31:0] JOB_BINS_RESET = 32'h07FE_0000;
  localparam logic [31:0] JOB_DWELL_RESET = 32'h0203_230A;
  localparam logic [31:0] JOB_TIMING_RESET = 32'h07D0_0064;
  localparam logic [31:0] JOB_ALPHA_RESET = 32'h0000_2800;

  localparam int unsigned NC_MAX = 64;
  localparam int unsigned VERIFY_PEAKS_MAX = 4;
  localparam int unsigned V_MS_MAX = 20;

  // L1-to-L5 seeding
  localparam logic [15:0] REG_SEED_BIAS = 16'h0600;
  localparam logic [15:0] REG_SEED_REQ = 16'h0604;

  localparam int unsigned SEED_REQ_L1_CH_LSB = 0;
  localparam int unsigned SEED_REQ_L5_CH_LSB = 8;

  // Record rings: acquisition results, measurements, correlation dumps
  localparam int unsigned NUM_RINGS = 3;
  localparam int unsigned RING_ACQ = 0;
  localparam int unsigned RING_MEAS = 1;
  localparam int unsigned RING_CORR = 2;

  localparam logic [15:0] REG_RING_BASE = 16'h0700;
  localparam logic [15:0] REG_RING_STRIDE = 16'h0020;
  localparam logic [15:0] RING_ADDR = 16'h0000;
  localparam logic [15:0] RING_SIZE = 16'h0004;
  localparam logic [15:0] RING_WP = 16'h0008;
  localparam logic [15:0] RING_RP = 16'h000C;
  localparam logic [15:0] RING_CTRL = 16'h0010;
  localparam logic [15:0] RING_STATUS = 16'h0014;
  localparam logic [15:0] RING_DROPS = 16'h0018;
  localparam logic [15:0] RING_ERRORS = 16'h001C;

  localparam int unsigned RING_PTR_W = 16;
  localparam int unsigned RING_LOG2_MIN = 1;
  localparam int unsigned RING_LOG2_MAX = 16;
  localparam int unsigned RING_CTRL_ENABLE_BIT = 0;
  localparam int unsigned RING_CTRL_REARM_BIT = 1;
  localparam int unsigned RING_STATUS_STOPPED_BIT = 0;
  localparam int unsigned RING_STATUS_FULL_BIT = 1;
  localparam int unsigned RING_STATUS_REARM_BIT = 2;
  localparam int unsigned RING_STATUS_INFLIGHT_LSB = 4;

  // Tracking channels, one block per channel
  localparam logic [15:0] REG_CH_BASE = 16'h4000;
  localparam logic [15:0] REG_CH_STRIDE = 16'h0080;
  localparam logic [15:0] CH_TAP01 = 16'h0000;
  localparam logic [15:0] CH_TAP23 = 16'h0004;
  localparam logic [15:0] CH_TAP45 = 16'h0008;
  localparam logic [15:0] CH_TAP6 = 16'h000C;
  localparam logic [15:0] CH_CODE_POLY = 16'h0010;
  localparam logic [15:0] CH_CODE_INIT = 16'h0014;
  localparam logic [15:0] CH_CODE_LEN = 16'h0018;
  localparam logic [15:0] CH_CODE_CTRL = 16'h001C;
  localparam logic [15:0] CH_LOOP_PLL = 16'h0020;
  localparam logic [15:0] CH_LOOP_FD = 16'h0024;
  localparam logic [15:0] CH_LOOP_CTRL = 16'h0028;
  localparam logic [15:0] CH_CARR_RATE = 16'h002C;
  localparam logic [15:0] CH_CODE_RATE = 16'h0030;
  localparam logic [15:0] CH_CARR_PHASE = 16'h0034;
  localparam logic [15:0] CH_CODE_FRAC = 16'h0038;
  localparam logic [15:0] CH_START_LO = 16'h003C;
  localparam logic [15:0] CH_START_HI = 16'h0040;
  localparam logic [15:0] CH_CMD = 16'h0044;
  localparam logic [15:0] CH_STATE = 16'h0048;
  localparam logic [15:0] CH_STAT_FLAGS = 16'h0050;
  localparam logic [15:0] CH_STAT_SLIPS = 16'h0054;
  localparam logic [15:0] CH_STAT_PROMPT_I = 16'h0058;
  localparam logic [15:0] CH_STAT_PROMPT_Q = 16'h005C;
  localparam logic [15:0] CH_STAT_CARR_RATE = 16'h0060;
  localparam logic [15:0] CH_STAT_CODE_PHASE = 16'h0064;
  localparam logic [15:0] CH_STAT_AMP01 = 16'h0068;
  localparam logic [15:0] CH_STAT_AMP23 = 16'h006C;
  localparam logic [15:0] CH_STAT_AMP45 = 16'h0070;
  localparam logic [15:0] CH_STAT_AMP6 = 16'h0074;
  localparam logic [15:0] CH_STAT_E1 = 16'h0078;

  // Shadow words are CH_TAP01 up to CH_START_HI, one 32-bit word each
  localparam int unsigned CH_SHADOW_WORDS = 17;

  localparam int unsigned CH_TAP_LO_LSB = 0;
  localparam int unsigned CH_TAP_HI_LSB = 16;
  localparam int unsigned CH_TAP6_REC_CORR_BIT = 16;
  localparam int unsigned CH_TAP6_REC_MEAS_BIT = 17;
  localparam int unsigned CH_LOOP_PLL_K1_LSB = 0;
  localparam int unsigned CH_LOOP_PLL_K2_LSB = 16;
  localparam int unsigned CH_LOOP_FD_FLL_K1_LSB = 0;
  localparam int unsigned CH_LOOP_FD_DLL_K1_LSB = 16;
  localparam int unsigned CH_LOOP_CTRL_LOCK_THRESH_LSB = 0;
  localparam int unsigned CH_LOOP_CTRL_ALPHA_LOG2_LSB = 16;
  localparam int unsigned CH_LOOP_CTRL_FLL_EN_BIT = 20;
  localparam int unsigned CH_CODE_CTRL_SIG_LSB = 10;
  localparam int unsigned CH_CODE_CTRL_SIG_W = 2;

  // Signal types of CH_CODE_CTRL and CH_STATE, type 3 is refused
  localparam int unsigned SIG_TYPE_CA = 0;
  localparam int unsigned SIG_TYPE_E1B = 1;
  localparam int unsigned SIG_TYPE_E1C = 2;
  localparam int unsigned SIG_TYPE_NONE = 3;

  // Reset loop configuration of an L1 channel: 18 Hz PLL, pull-in FLL from 10 Hz, 1 Hz DLL
  localparam logic [31:0] CH_LOOP_PLL_RESET = 32'h25FD_0E1C;
  localparam logic [31:0] CH_LOOP_FD_RESET = 32'h0042_0520;
  localparam logic [31:0] CH_LOOP_CTRL_RESET = 32'h0015_8000;

  // Reset loop configuration of an L5 channel
  localparam logic [31:0] CH_LOOP_PLL_RESET_L5 = 32'h0799_02D2;
  localparam logic [31:0] CH_LOOP_FD_RESET_L5 = 32'h000D_0106;
  localparam logic [31:0] CH_LOOP_CTRL_RESET_L5 = 32'h0015_8000;

  localparam int unsigned CH_CMD_COMMIT_CFG_BIT = 0;
  localparam int unsigned CH_CMD_COMMIT_NCO_BIT = 1;
  localparam int unsigned CH_CMD_START_BIT = 2;
  localparam int unsigned CH_CMD_DISABLE_BIT = 3;
  localparam int unsigned CH_CMD_CANCEL_BIT = 4;

  localparam int unsigned CH_STATE_PENDING_BIT = 0;
  localparam int unsigned CH_STATE_ENABLED_BIT = 1;
  localparam int unsigned CH_STATE_RESERVED_BIT = 2;
  localparam int unsigned CH_STATE_GEN_LSB = 4;
  localparam int unsigned CH_STATE_KIND_LSB = 8;
  localparam int unsigned CH_STATE_JOB_LSB = 12;
  localparam int unsigned CH_STATE_SIG_LSB = 16;
  localparam int unsigned CH_STATE_SIG_W = 2;

  localparam int unsigned CH_STAT_LOCKED_BIT = 0;
  localparam int unsigned CH_STAT_BIT_SYNC_BIT = 1;
  localparam int unsigned CH_STAT_FALSE_LOCK_BIT = 2;
  localparam int unsigned CH_STAT_CN0_LSB = 16;
  localparam int unsigned CH_STAT_E1_JUMPS_LSB = 0;
  localparam int unsigned CH_STAT_E1_JUMPS_W = 16;
  localparam int unsigned CH_STAT_E1_JUMP_DIR_BIT = 16;
  localparam int unsigned CH_STAT_E1_SEC_KNOWN_BIT = 17;
  localparam int unsigned CH_STAT_E1_BUMP_LSB = 20;
  localparam int unsigned CH_STAT_E1_BUMP_W = 4;
  localparam int unsigned CH_STAT_E1_SEC_CHIP_LSB = 24;
  localparam int unsigned CH_STAT_E1_SEC_CHIP_W = 5;

  // Tap offsets in 1/256 chip
  localparam int unsigned TAP_SPACING_MIN = 13;
  localparam int unsigned TAP_SPACING_MAX = 256;
  localparam int unsigned TAP_MPMON_MAX = 256;
  localparam int unsigned TAP_E1_MAX = 85;

  // Record byte offsets, common header
  localparam int unsigned REC_BYTES = 64;
  localparam int unsigned REC_TYPE_BYTE = 0;

  // Measurement record, E1 fields (bit positions within the byte)
  localparam int unsigned REC_MEAS_SIG_BYTE = 3;
  localparam int unsigned REC_MEAS_SIG_LSB = 4;
  localparam int unsigned REC_MEAS_SIG_W = 2;
  localparam int unsigned REC_MEAS_SEC_BYTE = 18;
  localparam int unsigned REC_MEAS_SEC_CHIP_LSB = 0;
  localparam int unsigned REC_MEAS_SEC_CHIP_W = 5;
  localparam int unsigned REC_MEAS_SEC_KNOWN_BIT = 7;

  // Correlation record, E1 fields (bit positions within the byte)
  localparam int unsigned REC_CORR_FLAGS_BYTE = 1;
  localparam int unsigned REC_CORR_JUMP_BIT = 3;
  localparam int unsigned REC_CORR_JUMP_DIR_BIT = 4;
  localparam int unsigned REC_CORR_QUARTER_LSB = 5;
  localparam int unsigned REC_CORR_QUARTER_W = 2;
  localparam int unsigned REC_CORR_SIG_BYTE = 3;
  localparam int unsigned REC_CORR_SIG_LSB = 4;
  localparam int unsigned REC_CORR_SIG_W = 2;

  /* verilator lint_on UNUSEDPARAM */

endpackage

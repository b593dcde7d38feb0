// Loop engine micro-operations, operand fields and state layout
package gnl_loop_pkg;

  localparam int unsigned DW = 48;
  localparam int unsigned NUM_REGS = 32;
  localparam int unsigned RA_W = 5;
  localparam int unsigned PC_W = 11;
  localparam int unsigned IMM_W = 32;
  localparam int unsigned WORDS = 48;
  localparam int unsigned WORD_W = 6;
  localparam int unsigned FIELD_W = 6;
  localparam int unsigned OUT_W = 5;
  localparam int unsigned EMIT_W = 3;

  typedef logic signed [DW-1:0] data_t;

  typedef enum logic [5:0] {
    U_NOP,
    U_END,
    U_J,
    U_BZ,
    U_BNZ,
    U_BLTZ,
    U_BGEZ,
    U_LD,
    U_LDX,
    U_ST,
    U_STX,
    U_MOVF,
    U_LI,
    U_ADD,
    U_SUB,
    U_SUBW,
    U_ADDW,
    U_ADDI,
    U_SRA,
    U_SRAV,
    U_SLL,
    U_SLLV,
    U_ANDI,
    U_OR,
    U_ABS,
    U_SGN,
    U_MIN,
    U_MAX,
    U_SLT,
    U_SEQ,
    U_MASK,
    U_CMOV,
    U_SAT,
    U_SATU,
    U_LOG2,
    U_MUL,
    U_MULL,
    U_ATAN,
    U_DIV,
    U_OUT,
    U_EMIT,
    U_AND
  } uop_e;

  typedef struct packed {
    uop_e                    op;
    logic [RA_W-1:0]         rd;
    logic [RA_W-1:0]         ra;
    logic [RA_W-1:0]         rb;
    logic signed [IMM_W-1:0] imm;
  } uop_t;

  // Tasks, whose entry points are in gnl_loop_ucode_pkg
  typedef enum logic [2:0] {
    T_UPDATE,
    T_REINIT,
    T_HANDOFF,
    T_SEED,
    T_STATUS
  } task_e;

  // Operand fields read by MOVF
  localparam int unsigned F_TAP_I0 = 0;
  localparam int unsigned F_TAP_Q0 = 7;
  localparam int unsigned F_DUMP_SC = 14;
  localparam int unsigned F_DUMP_GEN = 15;
  localparam int unsigned F_DUMP_PARTIAL = 16;
  localparam int unsigned F_BAND = 17;
  localparam int unsigned F_MPMON = 18;
  localparam int unsigned F_PLL_K1 = 19;
  localparam int unsigned F_PLL_K2 = 20;
  localparam int unsigned F_FLL_K1 = 21;
  localparam int unsigned F_DLL_K1 = 22;
  localparam int unsigned F_ALPHA = 23;
  localparam int unsigned F_LOCK_THRESH = 24;
  localparam int unsigned F_FLL_EN = 25;
  localparam int unsigned F_RI_GEN = 26;
  localparam int unsigned F_RI_CARR = 27;
  localparam int unsigned F_RI_CODE = 28;
  localparam int unsigned F_RI_SWEEP = 29;
  localparam int unsigned F_HO_BIN = 30;
  localparam int unsigned F_HO_DOPP = 31;
  localparam int unsigned F_HO_CENTRE = 32;
  localparam int unsigned F_HO_JOB = 33;
  localparam int unsigned F_ELAPSED = 34;
  localparam int unsigned F_SC = 35;
  localparam int unsigned F_SEED_GEN = 36;
  localparam int unsigned F_SEED_BIAS = 37;
  localparam int unsigned F_EN_L5 = 38;
  localparam int unsigned F_DUMP_FRAC = 39;
  localparam int unsigned F_DUMP_E1 = 40;
  localparam int unsigned F_DUMP_E1C = 41;
  localparam int unsigned F_QUARTER = 42;
  localparam int unsigned F_DUMP_JUMP = 43;
  localparam int unsigned F_DUMP_JDIR = 44;
  localparam int unsigned F_SEC_COUNT = 45;
  localparam int unsigned F_SEC_CODE = 46;
  localparam int unsigned F_SEC_LEN = 47;
  localparam int unsigned F_JUMP_LIMIT = 48;
  localparam int unsigned F_DUMP_SIG = 49;

  // Output registers written by OUT
  localparam int unsigned O_UPD_CARR = 0;
  localparam int unsigned O_UPD_CODE = 1;
  localparam int unsigned O_ST_CARR = 2;
  localparam int unsigned O_ST_CODE = 3;
  localparam int unsigned O_ST_PHASE = 4;
  localparam int unsigned O_ST_FRAC = 5;
  localparam int unsigned O_ST_OFFSET = 6;
  localparam int unsigned O_ST_GEN = 7;
  localparam int unsigned O_ST_REFUSED = 8;
  localparam int unsigned O_CONF_JOB = 9;
  localparam int unsigned O_CORR_LOCKED = 10;
  localparam int unsigned O_CORR_CN0 = 11;
  localparam int unsigned O_S_LOCKED = 12;
  localparam int unsigned O_S_BSYNC = 13;
  localparam int unsigned O_S_FALSE = 14;
  localparam int unsigned O_S_CN0 = 15;
  localparam int unsigned O_S_SLIPS = 16;
  localparam int unsigned O_S_PI = 17;
  localparam int unsigned O_S_PQ = 18;
  localparam int unsigned O_S_CARR = 19;
  localparam int unsigned O_S_CODE = 20;
  localparam int unsigned O_S_AMP0 = 21;
  localparam int unsigned O_S_ASYM = 28;
  localparam int unsigned O_UPD_JUMP = 29;
  localparam int unsigned O_UPD_SEC = 30;
  localparam int unsigned O_S_E1 = 31;

  // Ports fired by EMIT
  localparam int unsigned E_UPD = 0;
  localparam int unsigned E_START = 1;
  localparam int unsigned E_CONFIRM = 2;
  localparam int unsigned E_CORR = 3;
  localparam int unsigned E_STAT = 4;

  // Per-channel state words
  localparam int unsigned W_GEN = 0;
  localparam int unsigned W_FREQ = 1;
  localparam int unsigned W_RATE = 2;
  localparam int unsigned W_CBASE = 3;
  localparam int unsigned W_DLLD = 4;
  localparam int unsigned W_PI = 5;
  localparam int unsigned W_PQ = 6;
  localparam int unsigned W_BIN = 7;
  localparam int unsigned W_SYNC = 8;
  localparam int unsigned W_HIST = 9;
  localparam int unsigned W_SI = 12;
  localparam int unsigned W_SQ = 13;
  localparam int unsigned W_WBP = 14;
  localparam int unsigned W_MU = 15;
  localparam int unsigned W_CN0 = 16;
  localparam int unsigned W_LOCKM = 17;
  localparam int unsigned W_FALSE = 18;
  localparam int unsigned W_SLIPS = 19;
  localparam int unsigned W_HS = 20;
  localparam int unsigned W_HM = 21;
  localparam int unsigned W_HA = 22;
  localparam int unsigned W_AMP = 23;
  localparam int unsigned W_CONF = 30;
  localparam int unsigned W_LASTSC = 31;
  localparam int unsigned W_ACC = 32;
  localparam int unsigned W_PAVG = 33;
  localparam int unsigned W_NPOW = 34;
  localparam int unsigned W_SAMP = 35;
  localparam int unsigned W_FLL = 36;
  localparam int unsigned W_LASTFRAC = 37;
  localparam int unsigned W_NHS = 38;
  localparam int unsigned W_FCNT = 39;
  localparam int unsigned W_FCR = 40;
  localparam int unsigned W_FDT = 41;
  localparam int unsigned W_FSI = 42;
  localparam int unsigned W_FSQ = 43;
  localparam int unsigned W_FPI = 44;
  localparam int unsigned W_FPQ = 45;
  localparam int unsigned W_LI = 46;
  localparam int unsigned W_LQ = 47;

  // Words of an E1 channel, which never uses bit sync histograms, half-cycle
  // sums or the pull-in, so it keeps these values in their places
  localparam int unsigned W_SEC0 = 9;
  localparam int unsigned W_SEC1 = 10;
  localparam int unsigned W_SECCHIP = 11;
  localparam int unsigned W_BUMP = 20;
  localparam int unsigned W_JUMPS = 21;
  localparam int unsigned W_SEC = 22;
  localparam int unsigned W_SCNT = 39;
  localparam int unsigned W_BVE = 40;
  localparam int unsigned W_BVL = 41;
  localparam int unsigned W_PSI = 42;
  localparam int unsigned W_PSQ = 43;
  localparam int unsigned W_NP4 = 44;
  localparam int unsigned W_HD4 = 45;

  // Register roles of the micro-operation table. Roles of different steps
  // share a register when their values are never live at the same time.
  localparam logic [RA_W-1:0] R_ZERO = 5'd0;

  // Update task, whole program
  localparam logic [RA_W-1:0] R_GEN = 5'd1;
  localparam logic [RA_W-1:0] R_FLL = 5'd1;
  localparam logic [RA_W-1:0] R_TMP = 5'd2;
  localparam logic [RA_W-1:0] R_BAND = 5'd2;
  localparam logic [RA_W-1:0] R_IP = 5'd3;
  localparam logic [RA_W-1:0] R_QP = 5'd4;
  localparam logic [RA_W-1:0] R_LOCKED = 5'd5;
  localparam logic [RA_W-1:0] R_PANG = 5'd6;
  localparam logic [RA_W-1:0] R_MP = 5'd7;
  localparam logic [RA_W-1:0] R_PART = 5'd8;
  localparam logic [RA_W-1:0] R_FLLEN = 5'd8;
  localparam logic [RA_W-1:0] R_LOCKM = 5'd9;
  localparam logic [RA_W-1:0] R_CN0 = 5'd10;
  localparam logic [RA_W-1:0] R_THRESH = 5'd11;
  localparam logic [RA_W-1:0] R_PI = 5'd12;
  localparam logic [RA_W-1:0] R_E1 = 5'd13;

  // Update task, signal power and carrier loop
  localparam logic [RA_W-1:0] R_LIVE = 5'd6;
  localparam logic [RA_W-1:0] R_RUN = 5'd6;
  localparam logic [RA_W-1:0] R_BGONE = 5'd6;
  localparam logic [RA_W-1:0] R_GONE = 5'd19;
  localparam logic [RA_W-1:0] R_RUNC = 5'd24;
  localparam logic [RA_W-1:0] R_MODE = 5'd14;
  localparam logic [RA_W-1:0] R_WEAK = 5'd15;
  localparam logic [RA_W-1:0] R_K2 = 5'd16;
  localparam logic [RA_W-1:0] R_PULL = 5'd17;
  localparam logic [RA_W-1:0] R_NOFLL = 5'd18;
  localparam logic [RA_W-1:0] R_PP = 5'd20;
  localparam logic [RA_W-1:0] R_ACC = 5'd20;
  localparam logic [RA_W-1:0] R_SQ = 5'd21;
  localparam logic [RA_W-1:0] R_T2 = 5'd21;
  localparam logic [RA_W-1:0] R_NPOW = 5'd22;
  localparam logic [RA_W-1:0] R_FREQ = 5'd22;
  localparam logic [RA_W-1:0] R_PAVG = 5'd23;
  localparam logic [RA_W-1:0] R_INLOCK = 5'd23;
  localparam logic [RA_W-1:0] R_SAMP = 5'd24;
  localparam logic [RA_W-1:0] R_SAMP2 = 5'd24;
  localparam logic [RA_W-1:0] R_NZ = 5'd25;
  localparam logic [RA_W-1:0] R_K1 = 5'd25;
  localparam logic [RA_W-1:0] R_CONST = 5'd26;
  localparam logic [RA_W-1:0] R_SH = 5'd27;
  localparam logic [RA_W-1:0] R_T1 = 5'd27;
  localparam logic [RA_W-1:0] R_S = 5'd28;
  localparam logic [RA_W-1:0] R_A2 = 5'd29;
  localparam logic [RA_W-1:0] R_STEP = 5'd30;
  localparam logic [RA_W-1:0] R_EP = 5'd30;
  localparam logic [RA_W-1:0] R_QS = 5'd31;
  localparam logic [RA_W-1:0] R_RATE = 5'd31;

  // Update task, pull-in
  localparam logic [RA_W-1:0] R_FCNT = 5'd8;
  localparam logic [RA_W-1:0] R_FSI = 5'd15;
  localparam logic [RA_W-1:0] R_FSQ = 5'd16;
  localparam logic [RA_W-1:0] R_FPI = 5'd17;
  localparam logic [RA_W-1:0] R_FPQ = 5'd18;
  localparam logic [RA_W-1:0] R_LONG = 5'd19;
  localparam logic [RA_W-1:0] R_PTMP = 5'd21;
  localparam logic [RA_W-1:0] R_DUE = 5'd23;
  localparam logic [RA_W-1:0] R_FCR = 5'd24;
  localparam logic [RA_W-1:0] R_FDT = 5'd25;
  localparam logic [RA_W-1:0] R_P1 = 5'd26;
  localparam logic [RA_W-1:0] R_P2 = 5'd29;
  localparam logic [RA_W-1:0] R_P3 = 5'd30;
  localparam logic [RA_W-1:0] R_P4 = 5'd31;
  localparam logic [RA_W-1:0] R_NEGX = 5'd15;
  localparam logic [RA_W-1:0] R_FERR4 = 5'd15;
  localparam logic [RA_W-1:0] R_KF = 5'd16;
  localparam logic [RA_W-1:0] R_HALFC = 5'd17;
  localparam logic [RA_W-1:0] R_FSTEP = 5'd17;
  localparam logic [RA_W-1:0] R_FERR = 5'd18;
  localparam logic [RA_W-1:0] R_BLK = 5'd21;
  localparam logic [RA_W-1:0] R_STAGE = 5'd23;
  localparam logic [RA_W-1:0] R_HTH = 5'd26;
  localparam logic [RA_W-1:0] R_FIVE = 5'd26;
  localparam logic [RA_W-1:0] R_NEAR = 5'd29;
  localparam logic [RA_W-1:0] R_FANG = 5'd30;

  // Update task, code loop
  localparam logic [RA_W-1:0] R_IE = 5'd14;
  localparam logic [RA_W-1:0] R_QE = 5'd15;
  localparam logic [RA_W-1:0] R_IL = 5'd16;
  localparam logic [RA_W-1:0] R_QL = 5'd17;
  localparam logic [RA_W-1:0] R_PE = 5'd14;
  localparam logic [RA_W-1:0] R_PL = 5'd16;
  localparam logic [RA_W-1:0] R_ENUM = 5'd14;
  localparam logic [RA_W-1:0] R_DEN = 5'd16;
  localparam logic [RA_W-1:0] R_DISC = 5'd18;
  localparam logic [RA_W-1:0] R_AIDK = 5'd19;
  localparam logic [RA_W-1:0] R_AIDK5 = 5'd20;
  localparam logic [RA_W-1:0] R_AID = 5'd19;
  localparam logic [RA_W-1:0] R_CBASE = 5'd20;
  localparam logic [RA_W-1:0] R_KD = 5'd21;
  localparam logic [RA_W-1:0] R_TD = 5'd21;
  localparam logic [RA_W-1:0] R_CODE = 5'd19;

  // Update task, bit sync and position in the bit
  localparam logic [RA_W-1:0] R_NHS = 5'd14;
  localparam logic [RA_W-1:0] R_SIGN = 5'd16;
  localparam logic [RA_W-1:0] R_SIGNPI = 5'd17;
  localparam logic [RA_W-1:0] R_CHG = 5'd17;
  localparam logic [RA_W-1:0] R_MATCH = 5'd15;
  localparam logic [RA_W-1:0] R_MATCH2 = 5'd17;
  localparam logic [RA_W-1:0] R_SYNC = 5'd26;
  localparam logic [RA_W-1:0] R_BIN = 5'd27;
  localparam logic [RA_W-1:0] R_BSYNC = 5'd28;
  localparam logic [RA_W-1:0] R_WORD = 5'd29;
  localparam logic [RA_W-1:0] R_SHIFT = 5'd30;
  localparam logic [RA_W-1:0] R_SHIFT2 = 5'd31;
  localparam logic [RA_W-1:0] R_HIST = 5'd16;
  localparam logic [RA_W-1:0] R_ONE = 5'd17;
  localparam logic [RA_W-1:0] R_COUNT = 5'd17;
  localparam logic [RA_W-1:0] R_LIMIT = 5'd18;
  localparam logic [RA_W-1:0] R_LIMIT5 = 5'd19;
  localparam logic [RA_W-1:0] R_EDGE = 5'd29;
  localparam logic [RA_W-1:0] R_NEXT = 5'd30;
  localparam logic [RA_W-1:0] R_WRAP = 5'd31;
  localparam logic [RA_W-1:0] R_PH = 5'd30;
  localparam logic [RA_W-1:0] R_PH20 = 5'd31;
  localparam logic [RA_W-1:0] R_NEG = 5'd16;
  localparam logic [RA_W-1:0] R_NHBIT = 5'd31;
  localparam logic [RA_W-1:0] R_IW = 5'd16;
  localparam logic [RA_W-1:0] R_QW = 5'd17;

  // Update task, block sums and block end
  localparam logic [RA_W-1:0] R_SI = 5'd18;
  localparam logic [RA_W-1:0] R_SQW = 5'd19;
  localparam logic [RA_W-1:0] R_WBP = 5'd20;
  localparam logic [RA_W-1:0] R_IP2 = 5'd21;
  localparam logic [RA_W-1:0] R_QP2 = 5'd22;
  localparam logic [RA_W-1:0] R_HS = 5'd23;
  localparam logic [RA_W-1:0] R_HM = 5'd24;
  localparam logic [RA_W-1:0] R_NI = 5'd21;
  localparam logic [RA_W-1:0] R_NQ = 5'd22;
  localparam logic [RA_W-1:0] R_WB = 5'd25;
  localparam logic [RA_W-1:0] R_WB16 = 5'd31;
  localparam logic [RA_W-1:0] R_NBP = 5'd21;
  localparam logic [RA_W-1:0] R_NPK = 5'd22;
  localparam logic [RA_W-1:0] R_LK = 5'd31;
  localparam logic [RA_W-1:0] R_MU = 5'd25;
  localparam logic [RA_W-1:0] R_MUN = 5'd2;
  localparam logic [RA_W-1:0] R_FIRST = 5'd21;
  localparam logic [RA_W-1:0] R_M20 = 5'd21;
  localparam logic [RA_W-1:0] R_M4 = 5'd2;
  localparam logic [RA_W-1:0] R_NUM = 5'd22;
  localparam logic [RA_W-1:0] R_DENC = 5'd25;
  localparam logic [RA_W-1:0] R_LNUM = 5'd21;
  localparam logic [RA_W-1:0] R_LDEN = 5'd2;
  localparam logic [RA_W-1:0] R_DBK = 5'd2;
  localparam logic [RA_W-1:0] R_CN0N = 5'd21;
  localparam logic [RA_W-1:0] R_POS = 5'd2;
  localparam logic [RA_W-1:0] R_BIG = 5'd22;
  localparam logic [RA_W-1:0] R_DLK = 5'd2;

  // Update task, lock metric over two halves and carrier mode at the block end
  localparam logic [RA_W-1:0] R_LI = 5'd12;
  localparam logic [RA_W-1:0] R_LQ = 5'd13;
  localparam logic [RA_W-1:0] R_BI = 5'd14;
  localparam logic [RA_W-1:0] R_BQ = 5'd15;
  localparam logic [RA_W-1:0] R_HD = 5'd17;
  localparam logic [RA_W-1:0] R_HD2 = 5'd26;
  localparam logic [RA_W-1:0] R_HP = 5'd27;
  localparam logic [RA_W-1:0] R_HP2 = 5'd29;
  localparam logic [RA_W-1:0] R_FLLB = 5'd1;
  localparam logic [RA_W-1:0] R_MBAND = 5'd8;
  localparam logic [RA_W-1:0] R_BT = 5'd8;
  localparam logic [RA_W-1:0] R_MNZ = 5'd12;
  localparam logic [RA_W-1:0] R_BLOST = 5'd12;
  localparam logic [RA_W-1:0] R_MNZ5 = 5'd13;
  localparam logic [RA_W-1:0] R_BLOCK = 5'd13;
  localparam logic [RA_W-1:0] R_W16 = 5'd14;
  localparam logic [RA_W-1:0] R_BHIGH = 5'd14;
  localparam logic [RA_W-1:0] R_W8 = 5'd15;
  localparam logic [RA_W-1:0] R_BWEAK = 5'd17;
  localparam logic [RA_W-1:0] R_BMODE = 5'd26;
  localparam logic [RA_W-1:0] R_BCNT = 5'd27;
  localparam logic [RA_W-1:0] R_HALF = 5'd29;
  localparam logic [RA_W-1:0] R_ME1 = 5'd2;
  localparam logic [RA_W-1:0] R_MNZE = 5'd21;

  // Update task, half-cycle check
  localparam logic [RA_W-1:0] R_HABS = 5'd21;
  localparam logic [RA_W-1:0] R_HVALID = 5'd21;
  localparam logic [RA_W-1:0] R_H = 5'd22;
  localparam logic [RA_W-1:0] R_HA = 5'd25;
  localparam logic [RA_W-1:0] R_SLIPS = 5'd31;
  localparam logic [RA_W-1:0] R_OPP = 5'd25;

  // Update task, alpha trackers, sidelobe check, bookkeeping
  localparam logic [RA_W-1:0] R_ALPHA = 5'd20;
  localparam logic [RA_W-1:0] R_A3 = 5'd21;
  localparam logic [RA_W-1:0] R_X2 = 5'd22;
  localparam logic [RA_W-1:0] R_X4 = 5'd23;
  localparam logic [RA_W-1:0] R_A2T = 5'd24;
  localparam logic [RA_W-1:0] R_A4 = 5'd25;
  localparam logic [RA_W-1:0] R_X3 = 5'd2;
  localparam logic [RA_W-1:0] R_AMAX = 5'd26;
  localparam logic [RA_W-1:0] R_MPMON = 5'd2;
  localparam logic [RA_W-1:0] R_X0 = 5'd16;
  localparam logic [RA_W-1:0] R_X1 = 5'd17;
  localparam logic [RA_W-1:0] R_X5 = 5'd18;
  localparam logic [RA_W-1:0] R_X6 = 5'd19;
  localparam logic [RA_W-1:0] R_A0 = 5'd27;
  localparam logic [RA_W-1:0] R_A1 = 5'd28;
  localparam logic [RA_W-1:0] R_A5 = 5'd29;
  localparam logic [RA_W-1:0] R_A6 = 5'd30;
  localparam logic [RA_W-1:0] R_FALSE = 5'd2;
  localparam logic [RA_W-1:0] R_APLUS = 5'd22;
  localparam logic [RA_W-1:0] R_CONF = 5'd2;
  localparam logic [RA_W-1:0] R_CPEND = 5'd22;
  localparam logic [RA_W-1:0] R_JOB = 5'd23;
  localparam logic [RA_W-1:0] R_BINN = 5'd27;
  localparam logic [RA_W-1:0] R_SC = 5'd2;
  localparam logic [RA_W-1:0] R_LFRAC = 5'd2;

  // Update task, E1 sections. R_JREQ holds the move request from the block
  // end to the update, in the register that only the C/A half-cycle check reads.
  localparam logic [RA_W-1:0] R_JREQ = 5'd7;
  localparam logic [RA_W-1:0] R_SECBIT = 5'd12;
  localparam logic [RA_W-1:0] R_ENZ = 5'd14;
  localparam logic [RA_W-1:0] R_EMV = 5'd14;
  localparam logic [RA_W-1:0] R_ESCALE = 5'd15;
  localparam logic [RA_W-1:0] R_ESEC = 5'd16;
  localparam logic [RA_W-1:0] R_ECOUNT = 5'd17;
  localparam logic [RA_W-1:0] R_ELEN = 5'd20;
  localparam logic [RA_W-1:0] R_ECODE = 5'd22;
  localparam logic [RA_W-1:0] R_EKNOWN = 5'd23;
  localparam logic [RA_W-1:0] R_EOFF = 5'd24;
  localparam logic [RA_W-1:0] R_ECHIP = 5'd25;
  localparam logic [RA_W-1:0] R_EWRAP = 5'd26;
  localparam logic [RA_W-1:0] R_ELESS = 5'd27;
  localparam logic [RA_W-1:0] R_EJW = 5'd23;
  localparam logic [RA_W-1:0] R_EJDIR = 5'd24;
  localparam logic [RA_W-1:0] R_EJMAX = 5'd25;
  localparam logic [RA_W-1:0] R_EQ = 5'd29;
  localparam logic [RA_W-1:0] R_ESIG = 5'd31;
  localparam logic [RA_W-1:0] R_EEDGE = 5'd29;
  localparam logic [RA_W-1:0] R_EE20 = 5'd30;
  localparam logic [RA_W-1:0] R_ENEG = 5'd28;
  localparam logic [RA_W-1:0] R_EKEEP = 5'd21;
  localparam logic [RA_W-1:0] R_EWIPE = 5'd22;
  localparam logic [RA_W-1:0] R_EP2 = 5'd23;
  localparam logic [RA_W-1:0] R_EQ2 = 5'd24;
  localparam logic [RA_W-1:0] R_PSI = 5'd25;
  localparam logic [RA_W-1:0] R_PSQ = 5'd26;
  localparam logic [RA_W-1:0] R_BVE = 5'd27;
  localparam logic [RA_W-1:0] R_BVL = 5'd28;
  localparam logic [RA_W-1:0] R_EVE = 5'd29;
  localparam logic [RA_W-1:0] R_EVL = 5'd31;
  localparam logic [RA_W-1:0] R_EVE2 = 5'd1;
  localparam logic [RA_W-1:0] R_EVL2 = 5'd6;
  localparam logic [RA_W-1:0] R_EPI = 5'd29;
  localparam logic [RA_W-1:0] R_EPQ = 5'd31;
  localparam logic [RA_W-1:0] R_NP4 = 5'd1;
  localparam logic [RA_W-1:0] R_HD4 = 5'd6;
  localparam logic [RA_W-1:0] R_ETMP = 5'd8;
  localparam logic [RA_W-1:0] R_ESUM = 5'd12;
  localparam logic [RA_W-1:0] R_EDIFF = 5'd2;
  localparam logic [RA_W-1:0] R_EBSEC = 5'd2;
  localparam logic [RA_W-1:0] R_ENK = 5'd26;
  localparam logic [RA_W-1:0] R_EBUMP = 5'd1;
  localparam logic [RA_W-1:0] R_EVMAX = 5'd2;
  localparam logic [RA_W-1:0] R_EUP = 5'd6;
  localparam logic [RA_W-1:0] R_ELIM = 5'd8;
  localparam logic [RA_W-1:0] R_EB1 = 5'd12;
  localparam logic [RA_W-1:0] R_EB0 = 5'd14;
  localparam logic [RA_W-1:0] R_EBMAX = 5'd15;
  localparam logic [RA_W-1:0] R_EHOLD = 5'd17;
  localparam logic [RA_W-1:0] R_EDIR = 5'd21;
  localparam logic [RA_W-1:0] R_SONE = 5'd1;
  localparam logic [RA_W-1:0] R_SMASK = 5'd2;
  localparam logic [RA_W-1:0] R_SLEN = 5'd6;
  localparam logic [RA_W-1:0] R_SCODE = 5'd8;
  localparam logic [RA_W-1:0] R_SK = 5'd12;
  localparam logic [RA_W-1:0] R_SREST = 5'd14;
  localparam logic [RA_W-1:0] R_SM1 = 5'd15;
  localparam logic [RA_W-1:0] R_SM2 = 5'd16;
  localparam logic [RA_W-1:0] R_SAGREE = 5'd17;
  localparam logic [RA_W-1:0] R_SM = 5'd18;
  localparam logic [RA_W-1:0] R_SB = 5'd19;
  localparam logic [RA_W-1:0] R_SOTHER = 5'd20;
  localparam logic [RA_W-1:0] R_S0 = 5'd21;
  localparam logic [RA_W-1:0] R_S1 = 5'd22;
  localparam logic [RA_W-1:0] R_SCNT = 5'd23;
  localparam logic [RA_W-1:0] R_SFRESH = 5'd24;
  localparam logic [RA_W-1:0] R_SX = 5'd25;
  localparam logic [RA_W-1:0] R_SEMPTY = 5'd26;
  localparam logic [RA_W-1:0] R_SCAP = 5'd27;
  localparam logic [RA_W-1:0] R_SO = 5'd28;
  localparam logic [RA_W-1:0] R_SP = 5'd29;
  localparam logic [RA_W-1:0] R_STEST = 5'd31;
  localparam logic [RA_W-1:0] R_SPSI = 5'd15;
  localparam logic [RA_W-1:0] R_SSEC = 5'd16;
  localparam logic [RA_W-1:0] R_SE1C = 5'd17;

  // Reinit task
  localparam logic [RA_W-1:0] R_RIGEN = 5'd1;
  localparam logic [RA_W-1:0] R_RICARR = 5'd2;
  localparam logic [RA_W-1:0] R_RICODE = 5'd3;
  localparam logic [RA_W-1:0] R_SWEEP = 5'd4;
  localparam logic [RA_W-1:0] R_RIBAND = 5'd5;
  localparam logic [RA_W-1:0] R_RIFREQ = 5'd6;
  localparam logic [RA_W-1:0] R_RIAID = 5'd7;
  localparam logic [RA_W-1:0] R_RIAID5 = 5'd8;
  localparam logic [RA_W-1:0] R_RISYNC = 5'd10;
  localparam logic [RA_W-1:0] R_RICONF = 5'd13;
  localparam logic [RA_W-1:0] R_RIMU = 5'd9;
  localparam logic [RA_W-1:0] R_SEEDED = 5'd11;
  localparam logic [RA_W-1:0] R_RIEDGE = 5'd12;
  localparam logic [RA_W-1:0] R_HOSTART = 5'd14;
  localparam logic [RA_W-1:0] R_NOSWEEP = 5'd4;
  localparam logic [RA_W-1:0] R_RIJOB = 5'd15;
  localparam logic [RA_W-1:0] R_RISAMP = 5'd16;
  localparam logic [RA_W-1:0] R_RIFLL = 5'd17;

  // Hand-off task
  localparam logic [RA_W-1:0] R_HOCR = 5'd1;
  localparam logic [RA_W-1:0] R_HOR = 5'd1;
  localparam logic [RA_W-1:0] R_HODOPP = 5'd2;
  localparam logic [RA_W-1:0] R_HOSTEP = 5'd3;
  localparam logic [RA_W-1:0] R_HOA = 5'd4;
  localparam logic [RA_W-1:0] R_HOK = 5'd5;
  localparam logic [RA_W-1:0] R_HOE = 5'd6;
  localparam logic [RA_W-1:0] R_HOJ1 = 5'd6;
  localparam logic [RA_W-1:0] R_HON0 = 5'd6;
  localparam logic [RA_W-1:0] R_HORECIP = 5'd7;
  localparam logic [RA_W-1:0] R_HO4092 = 5'd7;
  localparam logic [RA_W-1:0] R_HOBIN = 5'd8;
  localparam logic [RA_W-1:0] R_HOAN = 5'd9;
  localparam logic [RA_W-1:0] R_HOX = 5'd10;
  localparam logic [RA_W-1:0] R_HOROUND = 5'd11;
  localparam logic [RA_W-1:0] R_HONS = 5'd11;
  localparam logic [RA_W-1:0] R_HODL = 5'd12;
  localparam logic [RA_W-1:0] R_HOFRAC = 5'd13;
  localparam logic [RA_W-1:0] R_HOPHASE = 5'd14;
  localparam logic [RA_W-1:0] R_HOOFS = 5'd15;
  localparam logic [RA_W-1:0] R_HOOFS2 = 5'd16;
  localparam logic [RA_W-1:0] R_HOGEN = 5'd17;
  localparam logic [RA_W-1:0] R_HOJOB = 5'd18;

  // Seed task
  localparam logic [RA_W-1:0] R_SDEN = 5'd1;
  localparam logic [RA_W-1:0] R_SDREF = 5'd1;
  localparam logic [RA_W-1:0] R_SDSYNC = 5'd2;
  localparam logic [RA_W-1:0] R_SDRATE = 5'd3;
  localparam logic [RA_W-1:0] R_SDR5 = 5'd3;
  localparam logic [RA_W-1:0] R_SDSCALE = 5'd4;
  localparam logic [RA_W-1:0] R_SDA5 = 5'd4;
  localparam logic [RA_W-1:0] R_SDK5 = 5'd5;
  localparam logic [RA_W-1:0] R_SDLAST = 5'd6;
  localparam logic [RA_W-1:0] R_SDE = 5'd7;
  localparam logic [RA_W-1:0] R_SDJ1 = 5'd8;
  localparam logic [RA_W-1:0] R_SDRECIP = 5'd9;
  localparam logic [RA_W-1:0] R_SDN0 = 5'd9;
  localparam logic [RA_W-1:0] R_SDBIAS = 5'd10;
  localparam logic [RA_W-1:0] R_SDAN = 5'd10;
  localparam logic [RA_W-1:0] R_SDROUND = 5'd11;
  localparam logic [RA_W-1:0] R_SDNS = 5'd11;
  localparam logic [RA_W-1:0] R_SDDL = 5'd12;
  localparam logic [RA_W-1:0] R_SDFRAC = 5'd13;
  localparam logic [RA_W-1:0] R_SDPHASE = 5'd14;
  localparam logic [RA_W-1:0] R_SDOFS = 5'd15;
  localparam logic [RA_W-1:0] R_SDSPLIT = 5'd16;
  localparam logic [RA_W-1:0] R_SDGEN = 5'd17;
  localparam logic [RA_W-1:0] R_SDBIN = 5'd20;
  localparam logic [RA_W-1:0] R_SDBSYNC = 5'd21;
  localparam logic [RA_W-1:0] R_SDU = 5'd22;
  localparam logic [RA_W-1:0] R_SDU20 = 5'd23;
  localparam logic [RA_W-1:0] R_SDNEG = 5'd24;
  localparam logic [RA_W-1:0] R_SDQ = 5'd23;
  localparam logic [RA_W-1:0] R_SD20 = 5'd24;
  localparam logic [RA_W-1:0] R_SDE5 = 5'd23;
  localparam logic [RA_W-1:0] R_SDZERO = 5'd24;
  localparam logic [RA_W-1:0] R_SDLF = 5'd25;
  localparam logic [RA_W-1:0] R_SDFC = 5'd25;
  localparam logic [RA_W-1:0] R_SDK20 = 5'd26;

  // Status task
  localparam logic [RA_W-1:0] R_STLOCKED = 5'd1;
  localparam logic [RA_W-1:0] R_STSYNC = 5'd3;
  localparam logic [RA_W-1:0] R_STBSYNC = 5'd3;
  localparam logic [RA_W-1:0] R_STFALSE = 5'd4;
  localparam logic [RA_W-1:0] R_STCN0 = 5'd5;
  localparam logic [RA_W-1:0] R_STSLIPS = 5'd6;
  localparam logic [RA_W-1:0] R_STPI = 5'd7;
  localparam logic [RA_W-1:0] R_STPQ = 5'd8;
  localparam logic [RA_W-1:0] R_STRATE = 5'd9;
  localparam logic [RA_W-1:0] R_STDLLD = 5'd10;
  localparam logic [RA_W-1:0] R_STA0 = 5'd11;
  localparam logic [RA_W-1:0] R_STA1 = 5'd12;
  localparam logic [RA_W-1:0] R_STA2 = 5'd13;
  localparam logic [RA_W-1:0] R_STA3 = 5'd14;
  localparam logic [RA_W-1:0] R_STA4 = 5'd15;
  localparam logic [RA_W-1:0] R_STA5 = 5'd16;
  localparam logic [RA_W-1:0] R_STA6 = 5'd17;
  localparam logic [RA_W-1:0] R_STLATE = 5'd18;
  localparam logic [RA_W-1:0] R_STEARLY = 5'd19;
  localparam logic [RA_W-1:0] R_STASYM = 5'd18;
  localparam logic [RA_W-1:0] R_STO0 = 5'd20;
  localparam logic [RA_W-1:0] R_STO1 = 5'd21;
  localparam logic [RA_W-1:0] R_STO2 = 5'd22;
  localparam logic [RA_W-1:0] R_STO3 = 5'd23;
  localparam logic [RA_W-1:0] R_STO4 = 5'd24;
  localparam logic [RA_W-1:0] R_STO5 = 5'd25;
  localparam logic [RA_W-1:0] R_STO6 = 5'd26;
  localparam logic [RA_W-1:0] R_STE1 = 5'd27;
  localparam logic [RA_W-1:0] R_STJUMPS = 5'd28;
  localparam logic [RA_W-1:0] R_STBUMP = 5'd29;
  localparam logic [RA_W-1:0] R_STSEC = 5'd30;
  localparam logic [RA_W-1:0] R_STCHIP = 5'd31;
  localparam logic [RA_W-1:0] R_STWORD = 5'd2;

  // A LD or ST with this immediate bit set addresses the task's second channel
  localparam int unsigned ALT_CH_BIT = 8;

  // Loop constants
  localparam int signed AID_L1 = 89246074;  // round(2^37 / 1540)
  localparam int signed AID_L5 = 1195121335;  // round(2^37 / 115)
  localparam int signed SEED_SCALE = 320728077;  // round(2^31 * 23 / 154)
  localparam int signed MS_RECIP = 859833141;  // ceil(2^42 / 5115)
  localparam int signed DOPP_STEP = 130150524;  // round(2^40 / 8448)
  localparam int signed DB_SCALE = 197283;  // round(2^16 * 10 log10 2)
  localparam int signed NH20 = 32'h0007_2B20;
  localparam int signed MOD20_RECIP = 52429;  // ceil(2^20 / 20)
  localparam int unsigned BS_COUNT = 32;
  localparam int unsigned ELAPSED_W = 28;
  localparam int signed CODE_RATE_L1 = 1 << 30;
  localparam int signed L5_CHIPS = 10230;
  localparam int signed L5_PER_L1_CHIP = 20;

  // Noise power of one tap over a millisecond, in units of 2^NOISE_SHIFT
  localparam int signed NOISE_L1 = 4564403;
  localparam int signed NOISE_L5 = 20817815;
  localparam int signed NOISE_E1 = 3735270;
  localparam int unsigned NOISE_SHIFT = 8;

  // Signal power filter, amplitude and carrier loop
  localparam int signed NPOW_MAX = 64;
  localparam int signed PAVG_SHIFT = 6;
  localparam int signed SAMP_START = 4096;
  localparam int signed RAD_TO_CYCLE = 20861;  // round(2^16 / pi)
  localparam int unsigned ACC_SHIFT = 6;

  // Carrier modes, pull-in schedule and wait count
  localparam int signed MODE_PULL = 1;
  localparam int signed MODE_LOCK = 2;
  localparam int signed PULL_LONG = 192;  // first dump with 4 ms coherent sums
  localparam int signed PULL_STAGE_BLOCKS = 8;
  localparam int signed PULL_STAGE_LOG2 = 3;
  localparam int signed PULL_NEAR_STAGE = 5;
  localparam int signed PULL_END_BLOCK = 127;  // block 119 plus PULL_STAGE_BLOCKS
  localparam int signed HALF_CYCLE = 32768;
  localparam int signed WAIT_BLOCKS = 25;
  localparam int signed WAIT_MASK = 31;

  // NH20 code ending with its last chip in bit 0, its complement, and the matches to sync
  localparam int signed NH_END = 32'h0000_4D4E;
  localparam int signed NH_END_INV = 32'h000F_B2B1;
  localparam int signed NH_MASK = 32'h000F_FFFF;
  localparam int unsigned NH_COUNT = 3;

  // E1 discriminator scale, C/N0 of five code periods mapped onto twenty dumps,
  // the secondary search length and the move counter's top
  localparam int signed DISC_E1 = 14762;  // round(2^17 / 8.879)
  localparam int signed NP4_SCALE = 83012;  // round(2^16 * 76 / 60)
  localparam int signed NP4_OFFSET = 17476;  // round(2^16 * 16 / 60)
  localparam int signed SEC_SEARCH = 32;
  localparam int signed BUMP_MAX = 15;
  localparam int signed JUMPS_MAX = 65535;

endpackage

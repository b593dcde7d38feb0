// Loop engine micro-operations, operand fields and state layout
package gnl_loop_pkg;

  localparam int unsigned DW = 48;
  localparam int unsigned NUM_REGS = 32;
  localparam int unsigned RA_W = 5;
  localparam int unsigned PC_W = 10;
  localparam int unsigned IMM_W = 32;
  localparam int unsigned WORDS = 32;
  localparam int unsigned WORD_W = 5;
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
    U_EMIT
  } uop_e;

  typedef struct packed {
    uop_e                    op;
    logic [RA_W-1:0]         rd;
    logic [RA_W-1:0]         ra;
    logic [RA_W-1:0]         rb;
    logic signed [IMM_W-1:0] imm;
  } uop_t;

  // Tasks and their entry points in the table
  typedef enum logic [2:0] {
    T_UPDATE,
    T_REINIT,
    T_HANDOFF,
    T_SEED,
    T_STATUS
  } task_e;

  localparam logic [PC_W-1:0] PC_UPDATE = 10'd0;
  localparam logic [PC_W-1:0] PC_REINIT = 10'd297;
  localparam logic [PC_W-1:0] PC_HANDOFF = 10'd354;
  localparam logic [PC_W-1:0] PC_SEED = 10'd406;
  localparam logic [PC_W-1:0] PC_STATUS = 10'd486;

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

endpackage

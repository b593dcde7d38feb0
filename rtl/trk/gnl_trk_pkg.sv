// Tracking engine internal types
package gnl_trk_pkg;
  import gnl_pkg::*;

  localparam int unsigned RECIP_W = 16;
  localparam int unsigned RECIP_SHIFT_W = 5;
  localparam int unsigned WIN_CHIPS = 4;
  localparam int unsigned DEBT_W = 2;
  localparam int unsigned RING_DEPTH = 4;
  localparam int unsigned WEIGHT_W = 6;
  localparam int unsigned FACTOR_W = 6;
  localparam int unsigned WIPE_W = 8;
  localparam int unsigned TAB_W = 4;
  localparam int unsigned CONTRIB_W = WIPE_W + FACTOR_W;
  localparam int unsigned PAIR_CNT_W = 3;

  // Rate with its reciprocal for the tap weights
  typedef struct packed {
    logic [RATE_W-1:0]        rate;
    logic [RECIP_W-1:0]       rec;
    logic [RECIP_SHIFT_W-1:0] shift;
  } code_rate_t;

  // Pending commit, one per channel
  typedef struct packed {
    cmt_kind_e          kind;
    logic [GEN_W-1:0]   gen;
    chan_cfg_t          cfg;
    logic [RATE_W-1:0]  carr_rate;
    code_rate_t         code_rate;
    logic [PHASE_W-1:0] carr_phase;
    logic [PHASE_W-1:0] code_frac;
    logic [SC_W-1:0]    start_sc;
  } cmt_word_t;

  // Pending loop update, one per channel. The step rate carries the move.
  typedef struct packed {
    logic [GEN_W-1:0]  gen;
    logic [RATE_W-1:0] carr_rate;
    code_rate_t        code_rate;
    logic [RATE_W-1:0] step_rate;
    logic              jump;
    jump_dir_e         jump_dir;
    logic              sec_known;
    logic [SEC_W-1:0]  sec_offset;
  } upd_word_t;

  typedef logic signed [TAP_W-1:0] tap_t;

  // Active channel state
  typedef struct packed {
    logic [PHASE_W-1:0]   carr_phase;
    logic [31:0]          carr_cycles;
    logic [CHIP_W-1:0]    code_chip;
    logic [PHASE_W-1:0]   code_frac;
    logic [RATE_W-1:0]    carr_rate;
    code_rate_t           code_rate;
    logic [RATE_W-1:0]    step_rate;
    logic                 move;
    jump_dir_e            move_dir;
    logic [QUARTER_W-1:0] quarter;
    logic [SEC_W-1:0]     sec_count;
    logic                 sec_known;
    logic [SEC_W-1:0]     sec_offset;
    logic [WIN_CHIPS-1:0] win;
    logic [WIN_CHIPS-1:0] win_valid;
    logic [DEBT_W-1:0]    debt;
    logic [31:0]          ms_count;
    logic                 partial;
    chan_cfg_t            cfg;
    tap_t [NUM_TAPS-1:0]  tap_i;
    tap_t [NUM_TAPS-1:0]  tap_q;
  } state_t;

  // One pass of the scheduler
  typedef struct packed {
    logic            band;
    pair_t           pair;
    logic [SC_W-1:0] sc;
    logic            meas;
  } pass_t;

  // Carrier table, 64 phases, round(7.5 cos(2 pi (k + 0.5) / 64))
  function automatic logic signed [TAB_W-1:0] carr_cos(input logic [5:0] index);
    logic [3:0] k;
    logic signed [TAB_W-1:0] v;
    k = index[4] ? ~index[3:0] : index[3:0];
    case (k)
      4'd0, 4'd1, 4'd2, 4'd3, 4'd4: v = 4'sd7;
      4'd5, 4'd6, 4'd7: v = 4'sd6;
      4'd8: v = 4'sd5;
      4'd9, 4'd10: v = 4'sd4;
      4'd11, 4'd12: v = 4'sd3;
      4'd13: v = 4'sd2;
      4'd14: v = 4'sd1;
      default: v = 4'sd0;
    endcase
    // second and third quadrants are negative
    if (index[5] ^ index[4]) v = -v;
    return v;
  endfunction

  // sin(x) = cos(x - pi/2), a quarter turn is 16 table steps
  function automatic logic signed [TAB_W-1:0] carr_sin(input logic [5:0] index);
    return carr_cos(6'(index - 6'd16));
  endfunction

  function automatic logic signed [3:0] smp_level(input q3_t s, input logic blank);
    logic signed [3:0] mag;
    mag = 4'sd1 + 4'($unsigned({s.mag, 1'b0}));
    if (blank) return 4'sd0;
    return s.sign ? -mag : mag;
  endfunction

endpackage

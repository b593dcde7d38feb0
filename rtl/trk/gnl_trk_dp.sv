// Correlator datapath. A service reads the channel state at issue, steps the
// carrier and code NCOs over the pair, wipes off the carrier and correlates
// both samples against seven taps, and writes the state back ten cycles
// later. A dump boundary (the code epoch, and every 1,023 chips on E1) closes
// the taps into a dump and applies any pending rates and half-chip move,
// splitting the pair when it falls between the two samples.
module gnl_trk_dp
  import gnl_pkg::*;
  import gnl_trk_pkg::*;
#(
    parameter  int unsigned NUM_CH     = 72,
    parameter  bit          EN_MPMON   = 1'b1,
    parameter  int unsigned DUMP_CHIPS = E1_DUMP_CHIPS,
    localparam int unsigned AW         = $clog2(NUM_CH)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic      [SEC_LEN_W-1:0] i_sec_len,
    // Issue
    input  logic                      i_iss_valid,
    input  logic      [       AW-1:0] i_iss_ch,
    input  pass_t                     i_iss_pass,
    input  logic                      i_iss_meas_last,
    input  logic                      i_iss_enabled,
    input  logic                      i_iss_cmt_pend,
    input  logic                      i_iss_upd_pend,
    input  logic      [    GEN_W-1:0] i_iss_gen,
    input  cmt_word_t                 i_cmt_word,
    input  upd_word_t                 i_upd_word,
    // Pending configuration events
    output logic                      o_ev_valid,
    output logic      [       AW-1:0] o_ev_ch,
    output logic                      o_ev_cmt_done,
    output logic                      o_ev_start,
    output logic                      o_ev_disable,
    output logic      [    GEN_W-1:0] o_ev_gen,
    output logic                      o_ev_upd_clear,
    output logic                      o_ev_expect,
    // Chip service
    output chip_req_t                 o_chip_req,
    input  logic                      i_chip_valid,
    input  logic      [          1:0] i_chips,
    // Measurement
    output logic                      o_meas_valid,
    output meas_t                     o_meas,
    output logic                      o_meas_last_valid,
    output logic                      o_meas_last_band,
    // Dumps and write-back
    output logic                      o_dump_valid,
    output dump_t                     o_dump,
    output logic                      o_retire_valid,
    output logic      [       AW-1:0] o_retire_ch
);

  localparam int unsigned NS = 2;
  localparam int unsigned STATE_W = $bits(state_t);

  typedef logic signed [TAB_W-1:0] tab_t;
  typedef logic signed [3:0] level_t;
  typedef logic signed [WIPE_W-1:0] wipe_t;
  typedef logic signed [FACTOR_W-1:0] factor_t;
  typedef logic signed [CONTRIB_W-1:0] contrib_t;

  // Last and second-last chip of each E1 quarter. The proofs shrink the
  // quarter through DUMP_CHIPS. Quarter 3 ends at code_len, so its entry is
  // never selected.
  localparam logic [3:0][CHIP_W-1:0] QUARTER_LAST = '{
      CHIP_W'(4 * DUMP_CHIPS - 1),
      CHIP_W'(3 * DUMP_CHIPS - 1),
      CHIP_W'(2 * DUMP_CHIPS - 1),
      CHIP_W'(DUMP_CHIPS - 1)
  };
  localparam logic [3:0][CHIP_W-1:0] QUARTER_LAST2 = '{
      CHIP_W'(4 * DUMP_CHIPS - 2),
      CHIP_W'(3 * DUMP_CHIPS - 2),
      CHIP_W'(2 * DUMP_CHIPS - 2),
      CHIP_W'(DUMP_CHIPS - 2)
  };

  typedef struct packed {
    logic             valid;
    logic [AW-1:0]    ch;
    logic             band;
    logic [SC_W-1:0]  sc;
    pair_t            pair;
    logic             meas;
    logic             meas_last;
    logic             enabled;
    logic             cmt_pend;
    logic             upd_pend;
    logic [GEN_W-1:0] gen;
  } s1_t;

  typedef struct packed {
    logic              valid;
    logic [AW-1:0]     ch;
    logic              band;
    logic [SC_W-1:0]   sc;
    pair_t             pair;
    logic              meas;
    logic              meas_last;
    logic              live;
    logic              start_hit;
    logic              disable_hit;
    logic              cmt_epoch;
    logic              upd_pend;
    logic [GEN_W-1:0]  gen_old;
    logic [GEN_W-1:0]  cmt_gen;
    logic [RATE_W-1:0] carr_rate_new;
    code_rate_t        code_rate_new;
    logic [RATE_W-1:0] step_rate_new;
    logic              move_new;
    jump_dir_e         move_dir_new;
    logic              sec_known_new;
    logic [SEC_W-1:0]  sec_offset_new;
    logic              upd_applied;
    logic              e1;
    logic              e1c;
    chan_cfg_t         cfg_new;
    logic              is_last;
    logic              is_last2;
    state_t            base;
  } s2_t;

  // Control and state carried from the NCO step to the write-back
  typedef struct packed {
    logic                 valid;
    logic [AW-1:0]        ch;
    logic                 band;
    logic                 live;
    logic                 epoch;
    logic                 split;
    logic                 partial;
    logic signed [2:0]    wraps;
    logic [1:0]           adv;
    logic [1:0]           fetch;
    logic [DEBT_W-1:0]    debt;
    logic [GEN_W-1:0]     gen_old;
    logic [SC_W-1:0]      dump_sc;
    logic [PHASE_W-1:0]   dump_carr;
    logic [PHASE_W-1:0]   dump_frac;
    sig_type_e            dump_sig;
    logic [QUARTER_W-1:0] dump_quarter;
    logic                 dump_jump;
    jump_dir_e            dump_jump_dir;
    logic [SEC_W-1:0]     dump_sec;
    state_t               next;
  } ctl_t;

  s1_t s1_r;
  s2_t s2_r;
  ctl_t ctl_r[3:10];

  state_t st_rd;
  logic [STATE_W-1:0] st_rd_bits;
  logic [STATE_W-1:0] st_wr_bits;

  // Channel state RAM
  gnl_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(NUM_CH)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (ctl_r[10].valid && ctl_r[10].live),
      .i_waddr(ctl_r[10].ch),
      .i_wdata(st_wr_bits),
      .i_re   (i_iss_valid),
      .i_raddr(i_iss_ch),
      .o_rdata(st_rd_bits)
  );

  assign st_rd = state_t'(st_rd_bits);
  assign st_wr_bits = STATE_W'(ctl_r[10].next);

  // S0 to S1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_r.valid <= 1'b0;
    end else begin
      s1_r.valid <= i_iss_valid;
    end
    s1_r.ch        <= i_iss_ch;
    s1_r.band      <= i_iss_pass.band;
    s1_r.sc        <= i_iss_pass.sc;
    s1_r.pair      <= i_iss_pass.pair;
    s1_r.meas      <= i_iss_pass.meas;
    s1_r.meas_last <= i_iss_meas_last;
    s1_r.enabled   <= i_iss_enabled;
    s1_r.cmt_pend  <= i_iss_cmt_pend;
    s1_r.upd_pend  <= i_iss_upd_pend;
    s1_r.gen       <= i_iss_gen;
  end

  // S1: decode the pending configuration and pick the starting state
  function automatic logic is_e1(input sig_type_e sig, input logic band);
    return EN_MPMON && band == 1'(BAND_L1) && (sig == SIG_E1B || sig == SIG_E1C);
  endfunction

  logic                start_hit;
  logic                disable_hit;
  logic                nco_cmt;
  logic                cfg_cmt;
  logic                upd_ok;
  logic   [ GEN_W-1:0] gen_after;
  state_t              base;
  logic                start_e1;
  logic                rd_e1;
  logic                rd_quarter_end;
  logic   [CHIP_W-1:0] rd_last;
  logic   [CHIP_W-1:0] rd_last2;

  always_comb begin
    start_hit   = s1_r.cmt_pend && i_cmt_word.kind == CMT_START && (s1_r.sc >= i_cmt_word.start_sc);
    disable_hit = s1_r.cmt_pend && i_cmt_word.kind == CMT_DISABLE;
    nco_cmt     = s1_r.cmt_pend && s1_r.enabled && i_cmt_word.kind == CMT_NCO;
    cfg_cmt     = s1_r.cmt_pend && s1_r.enabled && i_cmt_word.kind == CMT_CFG;
    gen_after   = (nco_cmt || cfg_cmt) ? i_cmt_word.gen : s1_r.gen;
    upd_ok      = s1_r.upd_pend && !nco_cmt && (i_upd_word.gen == gen_after);

    base        = st_rd;
    if (start_hit) begin
      base.carr_phase  = i_cmt_word.carr_phase;
      base.carr_cycles = '0;
      base.code_chip   = '0;
      base.code_frac   = i_cmt_word.code_frac;
      base.carr_rate   = i_cmt_word.carr_rate;
      base.code_rate   = i_cmt_word.code_rate;
      base.step_rate   = i_cmt_word.code_rate.rate;
      base.move        = 1'b0;
      base.move_dir    = JUMP_EARLY;
      base.quarter     = '0;
      base.sec_count   = '0;
      base.sec_known   = 1'b0;
      base.sec_offset  = '0;
      base.win         = '0;
      base.win_valid   = '0;
      base.debt        = DEBT_W'(3);
      base.ms_count    = '0;
      base.partial     = 1'b1;
      base.cfg         = i_cmt_word.cfg;
      base.tap_i       = '0;
      base.tap_q       = '0;
    end

    start_e1 = is_e1(i_cmt_word.cfg.sig, s1_r.band);

    // Next boundary of a running channel, from the state as read
    rd_e1 = is_e1(st_rd.cfg.sig, s1_r.band);
    rd_quarter_end = rd_e1 && st_rd.quarter != QUARTER_W'(3);
    rd_last = rd_quarter_end ? QUARTER_LAST[st_rd.quarter] : CHIP_W'(st_rd.cfg.code_len - 1'b1);
    rd_last2 = rd_quarter_end ? QUARTER_LAST2[st_rd.quarter] : CHIP_W'(st_rd.cfg.code_len - 2'd2);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_r.valid <= 1'b0;
    end else begin
      s2_r.valid <= s1_r.valid;
    end
    s2_r.ch          <= s1_r.ch;
    s2_r.band        <= s1_r.band;
    s2_r.sc          <= s1_r.sc;
    s2_r.pair        <= s1_r.pair;
    s2_r.meas        <= s1_r.meas && (s1_r.enabled || start_hit);
    s2_r.meas_last   <= s1_r.meas_last;
    s2_r.live        <= (s1_r.enabled || start_hit) && !disable_hit;
    s2_r.start_hit   <= start_hit;
    s2_r.disable_hit <= disable_hit;
    s2_r.cmt_epoch   <= nco_cmt || cfg_cmt;
    s2_r.upd_pend    <= s1_r.upd_pend;
    s2_r.gen_old     <= start_hit ? i_cmt_word.gen : s1_r.gen;
    s2_r.cmt_gen     <= i_cmt_word.gen;
    // A move lasts one interval, so only the update applied here carries one on
    if (nco_cmt) begin
      s2_r.carr_rate_new <= i_cmt_word.carr_rate;
      s2_r.code_rate_new <= i_cmt_word.code_rate;
      s2_r.step_rate_new <= i_cmt_word.code_rate.rate;
      s2_r.move_new      <= 1'b0;
      s2_r.move_dir_new  <= JUMP_EARLY;
    end else if (upd_ok) begin
      s2_r.carr_rate_new <= i_upd_word.carr_rate;
      s2_r.code_rate_new <= i_upd_word.code_rate;
      s2_r.step_rate_new <= i_upd_word.step_rate;
      s2_r.move_new      <= i_upd_word.jump;
      s2_r.move_dir_new  <= i_upd_word.jump_dir;
    end else begin
      s2_r.carr_rate_new <= base.carr_rate;
      s2_r.code_rate_new <= base.code_rate;
      s2_r.step_rate_new <= base.code_rate.rate;
      s2_r.move_new      <= 1'b0;
      s2_r.move_dir_new  <= JUMP_EARLY;
    end
    s2_r.upd_applied    <= upd_ok;
    s2_r.sec_known_new  <= upd_ok ? i_upd_word.sec_known : base.sec_known;
    s2_r.sec_offset_new <= upd_ok ? i_upd_word.sec_offset : base.sec_offset;
    s2_r.e1             <= is_e1(base.cfg.sig, s1_r.band);
    s2_r.e1c            <= is_e1(base.cfg.sig, s1_r.band) && base.cfg.sig == SIG_E1C;
    s2_r.cfg_new        <= cfg_cmt ? i_cmt_word.cfg : base.cfg;
    // A start is at chip 0, and an E1 start's first boundary is DUMP_CHIPS away
    if (start_hit) begin
      s2_r.is_last  <= !start_e1 && i_cmt_word.cfg.code_len == CHIP_W'(1);
      s2_r.is_last2 <= !start_e1 && i_cmt_word.cfg.code_len == CHIP_W'(2);
    end else begin
      s2_r.is_last  <= st_rd.code_chip == rd_last;
      s2_r.is_last2 <= st_rd.code_chip == rd_last2;
    end
    s2_r.base <= base;
  end

  // S2: step both NCOs across the pair
  logic        [         32:0] frac_1;
  logic        [         33:0] frac_2;
  logic        [         33:0] frac_2n;
  logic        [         31:0] carr_1;
  logic signed [         34:0] carr_2;
  logic signed [         34:0] carr_2n;
  logic                        split;
  logic                        boundary;
  logic                        epoch;
  logic        [          1:0] adv;
  logic        [          2:0] want;
  logic        [          1:0] fetch;
  logic        [     SC_W-1:0] half_sc;
  logic        [SEC_LEN_W-1:0] sec_step;
  logic        [SEC_LEN_W-1:0] sec_sum;
  logic        [    SEC_W-1:0] sec_chip;
  state_t                      next2;

  always_comb begin
    frac_1 = {1'b0, s2_r.base.code_frac} + {1'b0, s2_r.base.step_rate};
    frac_2 = {2'b0, s2_r.base.code_frac} + {1'b0, s2_r.base.step_rate, 1'b0};
    frac_2n = {2'b0, s2_r.base.code_frac} + {2'b0, s2_r.base.step_rate}
              + {2'b0, s2_r.step_rate_new};
    carr_1 = s2_r.base.carr_phase + s2_r.base.carr_rate;
    carr_2 = $signed({3'b0, s2_r.base.carr_phase}) +
        $signed({{2{s2_r.base.carr_rate[31]}}, s2_r.base.carr_rate, 1'b0});
    carr_2n = $signed({3'b0, s2_r.base.carr_phase}) +
        $signed({{3{s2_r.base.carr_rate[31]}}, s2_r.base.carr_rate}) +
        $signed({{3{s2_r.carr_rate_new[31]}}, s2_r.carr_rate_new});

    split = s2_r.live && frac_1[32] && s2_r.is_last;
    boundary = s2_r.live && !split
               && ((s2_r.is_last && frac_2[33:32] != 2'd0)
                   || (s2_r.is_last2 && frac_2[33:32] == 2'd2));
    epoch = split || boundary;
    adv = split ? frac_2n[33:32] : frac_2[33:32];
    want = 3'(s2_r.base.debt) + 3'(adv);
    fetch = (want > 3'd2) ? 2'd2 : want[1:0];
    half_sc = s2_r.band ? SC_W'(L5_PAIR_SAMPLES / 2) : SC_W'(L1_PAIR_SAMPLES / 2);

    next2 = s2_r.base;
    next2.code_frac = split ? frac_2n[31:0] : frac_2[31:0];
    next2.carr_phase = split ? carr_2n[31:0] : carr_2[31:0];
    next2.debt = DEBT_W'(want - 3'(fetch));

    // Secondary code period count, stepped at the code epoch of E1-C
    sec_step = SEC_LEN_W'(s2_r.base.sec_count) + 1'b1;
    if (sec_step >= i_sec_len) sec_step = '0;

    if (epoch) begin
      next2.carr_rate = s2_r.carr_rate_new;
      next2.code_rate = s2_r.code_rate_new;
      next2.step_rate = s2_r.step_rate_new;
      next2.move = s2_r.move_new;
      next2.move_dir = s2_r.move_dir_new;
      next2.sec_known = s2_r.sec_known_new;
      next2.sec_offset = s2_r.sec_offset_new;
      next2.cfg = s2_r.cfg_new;
      next2.ms_count = s2_r.base.ms_count + 1'b1;
      next2.partial = 1'b0;
      next2.quarter    = (s2_r.e1 && s2_r.base.quarter != QUARTER_W'(3))
                         ? QUARTER_W'(s2_r.base.quarter + 1'b1) : '0;
      if (s2_r.e1c && s2_r.base.quarter == QUARTER_W'(3)) next2.sec_count = SEC_W'(sec_step);
    end

    // Secondary chip of the period that holds s0
    sec_sum  = SEC_LEN_W'(s2_r.base.sec_count) + SEC_LEN_W'(s2_r.base.sec_offset);
    sec_chip = (sec_sum >= i_sec_len) ? SEC_W'(sec_sum - i_sec_len) : SEC_W'(sec_sum);
  end

  // Sample phases carried to the tap stage
  logic       [         7:0]                t_frac_0;
  logic       [        32:0]                t_frac_1;
  logic       [        33:0]                t_end_1;
  logic       [         5:0]                t_carr_0;
  logic       [         5:0]                t_carr_1;
  code_rate_t [      NS-1:0]                t_rate;
  pair_t                                    t_pair;
  logic       [NUM_TAPS-1:0][TAP_OFF_W-1:0] t_tap_off;
  logic       [  CHIP_W-1:0]                t_code_len;
  logic                                     t_e1;
  logic       [  CHIP_W-1:0]                t_chip_next;
  logic       [    CHIP_W:0]                t_chip_sum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_r[3].valid <= 1'b0;
      o_chip_req     <= '0;
    end else begin
      ctl_r[3].valid     <= s2_r.valid;
      o_chip_req.valid   <= s2_r.valid && s2_r.live;
      o_chip_req.ch      <= CH_W'(s2_r.ch);
      o_chip_req.advance <= fetch;
      o_chip_req.restart <= s2_r.start_hit;
    end
    ctl_r[3].ch            <= s2_r.ch;
    ctl_r[3].band          <= s2_r.band;
    ctl_r[3].live          <= s2_r.live;
    ctl_r[3].epoch         <= epoch;
    ctl_r[3].split         <= split;
    ctl_r[3].partial       <= s2_r.base.partial;
    ctl_r[3].wraps         <= split ? carr_2n[34:32] : carr_2[34:32];
    ctl_r[3].adv           <= adv;
    ctl_r[3].fetch         <= fetch;
    ctl_r[3].debt          <= s2_r.base.debt;
    ctl_r[3].gen_old       <= s2_r.gen_old;
    ctl_r[3].dump_sc       <= s2_r.sc + (split ? half_sc : (half_sc << 1));
    ctl_r[3].dump_carr     <= split ? carr_1 : carr_2[31:0];
    ctl_r[3].dump_frac     <= split ? frac_1[31:0] : frac_2[31:0];
    ctl_r[3].dump_sig      <= s2_r.e1 ? s2_r.base.cfg.sig : SIG_CA;
    ctl_r[3].dump_quarter  <= s2_r.base.quarter;
    ctl_r[3].dump_jump     <= s2_r.base.move;
    ctl_r[3].dump_jump_dir <= s2_r.base.move ? s2_r.base.move_dir : JUMP_EARLY;
    ctl_r[3].dump_sec      <= s2_r.base.sec_count;
    ctl_r[3].next          <= next2;
    t_frac_0               <= s2_r.base.code_frac[31:24];
    t_frac_1               <= frac_1;
    t_end_1                <= split ? frac_2n : frac_2;
    t_carr_0               <= s2_r.base.carr_phase[31:26];
    t_carr_1               <= carr_1[31:26];
    t_rate[0]              <= s2_r.base.code_rate;
    t_rate[1]              <= split ? s2_r.code_rate_new : s2_r.base.code_rate;
    t_pair                 <= s2_r.pair;
    t_tap_off              <= s2_r.base.cfg.tap_off;
    t_code_len             <= s2_r.base.cfg.code_len;
    t_e1                   <= s2_r.e1;
  end

  // Pending configuration events
  assign o_ev_valid     = s2_r.valid;
  assign o_ev_ch        = s2_r.ch;
  assign o_ev_start     = s2_r.start_hit;
  assign o_ev_disable   = s2_r.disable_hit;
  assign o_ev_cmt_done  = s2_r.start_hit || s2_r.disable_hit || (epoch && s2_r.cmt_epoch);
  assign o_ev_gen       = s2_r.cmt_gen;
  assign o_ev_upd_clear = s2_r.start_hit || s2_r.disable_hit || (epoch && s2_r.upd_pend);
  assign o_ev_expect    = epoch && !s2_r.base.partial;

  // Measurement latch, the state at the first sample of the epoch pair
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_meas_valid      <= 1'b0;
      o_meas_last_valid <= 1'b0;
    end else begin
      o_meas_valid      <= s2_r.valid && s2_r.meas;
      o_meas_last_valid <= s2_r.valid && s2_r.meas_last;
    end
    o_meas_last_band   <= s2_r.band;
    o_meas.ch          <= CH_W'(s2_r.ch);
    o_meas.gen         <= s2_r.gen_old;
    o_meas.band        <= s2_r.band;
    o_meas.code_chip   <= s2_r.base.code_chip;
    o_meas.code_frac   <= s2_r.base.code_frac;
    o_meas.carr_phase  <= s2_r.base.carr_phase;
    o_meas.carr_cycles <= s2_r.base.carr_cycles;
    o_meas.carr_rate   <= s2_r.base.carr_rate;
    o_meas.code_rate   <= s2_r.base.step_rate;
    o_meas.ms_count    <= s2_r.base.ms_count;
    o_meas.sig         <= s2_r.e1 ? s2_r.base.cfg.sig : SIG_CA;
    o_meas.sec_known   <= s2_r.e1c && s2_r.base.sec_known;
    o_meas.sec_chip    <= (s2_r.e1c && s2_r.base.sec_known) ? sec_chip : '0;
  end

  // S3: next chip and the carrier table
  tab_t [NS-1:0] cos_3;
  tab_t [NS-1:0] sin_3;

  always_comb begin
    t_chip_sum = (CHIP_W + 1)'(ctl_r[3].next.code_chip) + (CHIP_W + 1)'(ctl_r[3].adv);
    t_chip_next = (t_chip_sum >= (CHIP_W + 1)'(t_code_len))
                  ? CHIP_W'(t_chip_sum - (CHIP_W + 1)'(t_code_len)) : CHIP_W'(t_chip_sum);
    cos_3[0] = carr_cos(t_carr_0);
    sin_3[0] = carr_sin(t_carr_0);
    cos_3[1] = carr_cos(t_carr_1);
    sin_3[1] = carr_sin(t_carr_1);
  end

  tab_t [NS-1:0] cos_4;
  tab_t [NS-1:0] sin_4;
  pair_t pair_4;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_r[4].valid <= 1'b0;
    end else begin
      ctl_r[4].valid <= ctl_r[3].valid;
    end
    ctl_r[4][$bits(ctl_t)-2:0] <= ctl_r[3][$bits(ctl_t)-2:0];
    ctl_r[4].next.code_chip    <= t_chip_next;
    ctl_r[4].next.carr_cycles  <= ctl_r[3].next.carr_cycles + 32'(ctl_r[3].wraps);
    cos_4  <= cos_3;
    sin_4  <= sin_3;
    pair_4 <= t_pair;
  end

  // S4: wipe off the carrier
  level_t [NS-1:0] lvl_i;
  level_t [NS-1:0] lvl_q;

  always_comb begin
    lvl_i[0] = smp_level(pair_4.s0.i, pair_4.s0.blank);
    lvl_q[0] = smp_level(pair_4.s0.q, pair_4.s0.blank);
    lvl_i[1] = smp_level(pair_4.s1.i, pair_4.s1.blank);
    lvl_q[1] = smp_level(pair_4.s1.q, pair_4.s1.blank);
  end

  wipe_t [NS-1:0] wipe_ic_5;
  wipe_t [NS-1:0] wipe_qs_5;
  wipe_t [NS-1:0] wipe_qc_5;
  wipe_t [NS-1:0] wipe_is_5;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_r[5].valid <= 1'b0;
    end else begin
      ctl_r[5].valid <= ctl_r[4].valid;
    end
    ctl_r[5][$bits(ctl_t)-2:0] <= ctl_r[4][$bits(ctl_t)-2:0];
    for (int s = 0; s < NS; s++) begin
      wipe_ic_5[s] <= wipe_t'(lvl_i[s] * cos_4[s]);
      wipe_qs_5[s] <= wipe_t'(lvl_q[s] * sin_4[s]);
      wipe_qc_5[s] <= wipe_t'(lvl_q[s] * cos_4[s]);
      wipe_is_5[s] <= wipe_t'(lvl_i[s] * sin_4[s]);
    end
  end

  // S5
  wipe_t [NS-1:0] wipe_i_6;
  wipe_t [NS-1:0] wipe_q_6;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_r[6].valid <= 1'b0;
    end else begin
      ctl_r[6].valid <= ctl_r[5].valid;
    end
    ctl_r[6][$bits(ctl_t)-2:0] <= ctl_r[5][$bits(ctl_t)-2:0];
    for (int s = 0; s < NS; s++) begin
      wipe_i_6[s] <= wipe_ic_5[s] + wipe_qs_5[s];
      wipe_q_6[s] <= wipe_qc_5[s] - wipe_is_5[s];
    end
  end

  // S6: chips arrive
  logic [1:0] chips_7;
  wipe_t [NS-1:0] wipe_i_7;
  wipe_t [NS-1:0] wipe_q_7;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_r[7].valid <= 1'b0;
    end else begin
      ctl_r[7].valid <= ctl_r[6].valid;
    end
    ctl_r[7][$bits(ctl_t)-2:0] <= ctl_r[6][$bits(ctl_t)-2:0];
    chips_7 <= i_chips;
    wipe_i_7 <= wipe_i_6;
    wipe_q_7 <= wipe_q_6;
  end

  // S7: extended window
  logic [7:0] ext_chip;
  logic [7:0] ext_valid;
  logic [WIN_CHIPS-1:0] win_next;
  logic [WIN_CHIPS-1:0] win_valid_next;

  // Entries 6 and 7 stay clear, so every 3-bit index stays in the window
  always_comb begin
    logic [2:0] first_new;
    ext_chip[7:6] = '0;
    ext_valid[7:6] = '0;
    first_new = 3'd4 - 3'(ctl_r[7].debt);
    for (int p = 0; p < 6; p++) begin
      if (p < WIN_CHIPS) begin
        ext_chip[p]  = ctl_r[7].next.win[p];
        ext_valid[p] = ctl_r[7].next.win_valid[p];
      end else begin
        ext_chip[p]  = 1'b0;
        ext_valid[p] = 1'b0;
      end
      if (3'(p) >= first_new && 3'(p) < first_new + 3'(ctl_r[7].fetch)) begin
        ext_chip[p]  = chips_7[1'(3'(p)-first_new)];
        ext_valid[p] = 1'b1;
      end
    end

    for (int p = 0; p < WIN_CHIPS; p++) begin
      win_next[p]       = ext_chip[3'(p)+3'(ctl_r[7].adv)];
      win_valid_next[p] = ext_valid[3'(p)+3'(ctl_r[7].adv)];
    end
  end

  // Tap factors, S3 to S8
  factor_t [NUM_TAPS-1:0][NS-1:0] factor_8;

  gnl_trk_replica u_replica (
      .i_clk      (i_clk),
      .i_e1       (t_e1),
      .i_frac_0   (t_frac_0),
      .i_frac_1   (t_frac_1),
      .i_end_1    (t_end_1),
      .i_tap_off  (t_tap_off),
      .i_rate     (t_rate),
      .i_ext_chip (ext_chip),
      .i_ext_valid(ext_valid),
      .o_factor   (factor_8)
  );

  wipe_t [NS-1:0] wipe_i_8;
  wipe_t [NS-1:0] wipe_q_8;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_r[8].valid <= 1'b0;
    end else begin
      ctl_r[8].valid <= ctl_r[7].valid;
    end
    ctl_r[8][$bits(ctl_t)-2:0] <= ctl_r[7][$bits(ctl_t)-2:0];
    ctl_r[8].next.win          <= win_next;
    ctl_r[8].next.win_valid    <= win_valid_next;
    wipe_i_8                   <= wipe_i_7;
    wipe_q_8                   <= wipe_q_7;
  end

  // S8: tap contributions
  contrib_t [NUM_TAPS-1:0][NS-1:0] contrib_i_9;
  contrib_t [NUM_TAPS-1:0][NS-1:0] contrib_q_9;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_r[9].valid <= 1'b0;
    end else begin
      ctl_r[9].valid <= ctl_r[8].valid;
    end
    ctl_r[9][$bits(ctl_t)-2:0] <= ctl_r[8][$bits(ctl_t)-2:0];
    for (int t = 0; t < NUM_TAPS; t++) begin
      for (int s = 0; s < NS; s++) begin
        if (EN_MPMON || (t >= 2 && t <= 4)) begin
          contrib_i_9[t][s] <= contrib_t'(wipe_i_8[s] * factor_8[t][s]);
          contrib_q_9[t][s] <= contrib_t'(wipe_q_8[s] * factor_8[t][s]);
        end else begin
          contrib_i_9[t][s] <= '0;
          contrib_q_9[t][s] <= '0;
        end
      end
    end
  end

  // S9: accumulate, close the taps at an epoch
  function automatic tap_t sat_add(input tap_t acc, input logic signed [CONTRIB_W:0] inc);
    logic signed [TAP_W+1:0] sum;
    sum = (TAP_W + 2)'(acc) + (TAP_W + 2)'(inc);
    if (sum > (TAP_W + 2)'(2 ** (TAP_W - 1) - 1)) return tap_t'(2 ** (TAP_W - 1) - 1);
    if (sum < -(TAP_W + 2)'(2 ** (TAP_W - 1))) return tap_t'(-(2 ** (TAP_W - 1)));
    return tap_t'(sum);
  endfunction

  tap_t [NUM_TAPS-1:0] acc_i;
  tap_t [NUM_TAPS-1:0] acc_q;
  tap_t [NUM_TAPS-1:0] dump_i;
  tap_t [NUM_TAPS-1:0] dump_q;

  always_comb begin
    for (int t = 0; t < NUM_TAPS; t++) begin
      logic signed [CONTRIB_W:0] both_i;
      logic signed [CONTRIB_W:0] both_q;
      logic signed [CONTRIB_W:0] first_i;
      logic signed [CONTRIB_W:0] first_q;
      both_i = (CONTRIB_W + 1)'(contrib_i_9[t][0]) + (CONTRIB_W + 1)'(contrib_i_9[t][1]);
      both_q = (CONTRIB_W + 1)'(contrib_q_9[t][0]) + (CONTRIB_W + 1)'(contrib_q_9[t][1]);
      first_i = (CONTRIB_W + 1)'(contrib_i_9[t][0]);
      first_q = (CONTRIB_W + 1)'(contrib_q_9[t][0]);
      dump_i[t] = sat_add(ctl_r[9].next.tap_i[t], ctl_r[9].split ? first_i : both_i);
      dump_q[t] = sat_add(ctl_r[9].next.tap_q[t], ctl_r[9].split ? first_q : both_q);
      if (!ctl_r[9].epoch) begin
        acc_i[t] = dump_i[t];
        acc_q[t] = dump_q[t];
      end else if (ctl_r[9].split) begin
        acc_i[t] = tap_t'(contrib_i_9[t][1]);
        acc_q[t] = tap_t'(contrib_q_9[t][1]);
      end else begin
        acc_i[t] = '0;
        acc_q[t] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_r[10].valid <= 1'b0;
      o_dump_valid    <= 1'b0;
    end else begin
      ctl_r[10].valid <= ctl_r[9].valid;
      o_dump_valid    <= ctl_r[9].valid && ctl_r[9].live && ctl_r[9].epoch;
    end
    ctl_r[10][$bits(ctl_t)-2:0] <= ctl_r[9][$bits(ctl_t)-2:0];
    ctl_r[10].next.tap_i        <= acc_i;
    ctl_r[10].next.tap_q        <= acc_q;
    o_dump.ch                   <= CH_W'(ctl_r[9].ch);
    o_dump.gen                  <= ctl_r[9].gen_old;
    o_dump.band                 <= ctl_r[9].band;
    o_dump.partial              <= ctl_r[9].partial;
    o_dump.sig                  <= ctl_r[9].dump_sig;
    o_dump.quarter              <= ctl_r[9].dump_quarter;
    o_dump.jump                 <= ctl_r[9].dump_jump;
    o_dump.jump_dir             <= ctl_r[9].dump_jump_dir;
    o_dump.sec_count            <= ctl_r[9].dump_sec;
    o_dump.sc                   <= ctl_r[9].dump_sc;
    // The state already holds the boundary's count, so the dump steps it back
    o_dump.ms_count             <= ctl_r[9].next.ms_count - 1'b1;
    o_dump.carr_phase           <= ctl_r[9].dump_carr;
    o_dump.code_frac            <= ctl_r[9].dump_frac;
    o_dump.tap_i                <= dump_i;
    o_dump.tap_q                <= dump_q;
  end

  assign o_retire_valid = ctl_r[10].valid;
  assign o_retire_ch    = ctl_r[10].ch;

`ifndef SYNTHESIS
  a_one_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_r.valid |-> !(split && boundary));
  a_chips_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ctl_r[6].valid && ctl_r[6].live) |-> i_chip_valid);
  // A channel never started holds unknown state in the RAM, and its fetch
  // reaches no output, so the bound is checked on live channels only
  a_fetch_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_r.valid && s2_r.live |-> fetch <= 2'd2);

  // Half-chip moves go to E1 channels only
  a_move_e1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_r.valid && s2_r.live && (s2_r.base.move || (epoch && s2_r.move_new)) |-> s2_r.e1);
  a_dump_jump_e1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dump_valid && o_dump.jump |-> o_dump.sig inside {SIG_E1B, SIG_E1C});

  // A move lasts exactly one interval: it starts only with the update applied
  // at a boundary, ends at the next one, and holds in between
  a_move_from_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_r.valid && s2_r.live && epoch |-> next2.move == (s2_r.upd_applied && s2_r.move_new));
  a_move_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_r.valid && s2_r.live && !epoch |-> next2.move == s2_r.base.move
                                          && next2.step_rate == s2_r.base.step_rate);
  a_move_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_r.valid && s2_r.live |-> s2_r.base.step_rate == (!s2_r.base.move ? s2_r.base.code_rate.rate
      : s2_r.base.move_dir == JUMP_LATE ? s2_r.base.code_rate.rate - JUMP_RATE
      : s2_r.base.code_rate.rate + JUMP_RATE));

  // The replica weights one edge per sample. An E1 sample that spans half a
  // chip or more can hold two, so the E1 code rate must stay below 2^31.
  a_e1_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_r.valid && s2_r.live && s2_r.e1 |-> !s2_r.base.step_rate[31]
                                          && !(epoch && s2_r.step_rate_new[31]));

  // A configuration commit carries the channel's own signal type
  a_sig_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_r.valid && s2_r.live && s2_r.cmt_epoch |-> s2_r.cfg_new.sig == s2_r.base.cfg.sig);
`endif

endmodule

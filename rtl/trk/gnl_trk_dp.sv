// Correlator datapath. A service reads the channel state at issue, steps the
// carrier and code NCOs over the pair, wipes off the carrier and correlates
// both samples against seven taps, and writes the state back ten cycles
// later. A code epoch closes the taps into a dump and applies any pending
// rates, splitting the pair when it falls between the two samples.
module gnl_trk_dp
  import gnl_pkg::*;
  import gnl_trk_pkg::*;
#(
    parameter  int unsigned NUM_CH   = 72,
    parameter  bit          EN_MPMON = 1'b1,
    localparam int unsigned AW       = $clog2(NUM_CH)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // Issue
    input  logic                  i_iss_valid,
    input  logic      [   AW-1:0] i_iss_ch,
    input  pass_t                 i_iss_pass,
    input  logic                  i_iss_meas_last,
    input  logic                  i_iss_enabled,
    input  logic                  i_iss_cmt_pend,
    input  logic                  i_iss_upd_pend,
    input  logic      [GEN_W-1:0] i_iss_gen,
    input  cmt_word_t             i_cmt_word,
    input  upd_word_t             i_upd_word,
    // Pending configuration events
    output logic                  o_ev_valid,
    output logic      [   AW-1:0] o_ev_ch,
    output logic                  o_ev_cmt_done,
    output logic                  o_ev_start,
    output logic                  o_ev_disable,
    output logic      [GEN_W-1:0] o_ev_gen,
    output logic                  o_ev_upd_clear,
    output logic                  o_ev_expect,
    // Chip service
    output chip_req_t             o_chip_req,
    input  logic                  i_chip_valid,
    input  logic      [      1:0] i_chips,
    // Measurement
    output logic                  o_meas_valid,
    output meas_t                 o_meas,
    output logic                  o_meas_last_valid,
    output logic                  o_meas_last_band,
    // Dumps and write-back
    output logic                  o_dump_valid,
    output dump_t                 o_dump,
    output logic                  o_retire_valid,
    output logic      [   AW-1:0] o_retire_ch
);

  localparam int unsigned NS = 2;
  localparam int unsigned STATE_W = $bits(state_t);

  typedef logic signed [TAB_W-1:0] tab_t;
  typedef logic signed [3:0] level_t;
  typedef logic signed [WIPE_W-1:0] wipe_t;
  typedef logic signed [FACTOR_W-1:0] factor_t;
  typedef logic signed [CONTRIB_W-1:0] contrib_t;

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
    chan_cfg_t         cfg_new;
    logic              is_last;
    logic              is_last2;
    state_t            base;
  } s2_t;

  // Control and state carried from the NCO step to the write-back
  typedef struct packed {
    logic               valid;
    logic [AW-1:0]      ch;
    logic               band;
    logic               live;
    logic               epoch;
    logic               split;
    logic               partial;
    logic signed [2:0]  wraps;
    logic [1:0]         adv;
    logic [1:0]         fetch;
    logic [DEBT_W-1:0]  debt;
    logic [GEN_W-1:0]   gen_old;
    logic [SC_W-1:0]    dump_sc;
    logic [PHASE_W-1:0] dump_carr;
    logic [PHASE_W-1:0] dump_frac;
    state_t             next;
  } ctl_t;

  // Per tap and sample
  typedef logic [NUM_TAPS-1:0][NS-1:0][1:0] tap_index_t;
  typedef logic [NUM_TAPS-1:0][NS-1:0] tap_flag_t;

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
  logic               start_hit;
  logic               disable_hit;
  logic               nco_cmt;
  logic               cfg_cmt;
  logic               upd_ok;
  logic   [GEN_W-1:0] gen_after;
  state_t             base;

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
      base.win         = '0;
      base.win_valid   = '0;
      base.debt        = DEBT_W'(3);
      base.ms_count    = '0;
      base.partial     = 1'b1;
      base.cfg         = i_cmt_word.cfg;
      base.tap_i       = '0;
      base.tap_q       = '0;
    end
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
    if (nco_cmt) begin
      s2_r.carr_rate_new <= i_cmt_word.carr_rate;
      s2_r.code_rate_new <= i_cmt_word.code_rate;
    end else if (upd_ok) begin
      s2_r.carr_rate_new <= i_upd_word.carr_rate;
      s2_r.code_rate_new <= i_upd_word.code_rate;
    end else begin
      s2_r.carr_rate_new <= base.carr_rate;
      s2_r.code_rate_new <= base.code_rate;
    end
    s2_r.cfg_new <= cfg_cmt ? i_cmt_word.cfg : base.cfg;
    // A start is at chip 0, so its flags come from the code length alone
    if (start_hit) begin
      s2_r.is_last  <= i_cmt_word.cfg.code_len == CHIP_W'(1);
      s2_r.is_last2 <= i_cmt_word.cfg.code_len == CHIP_W'(2);
    end else begin
      s2_r.is_last  <= st_rd.code_chip == CHIP_W'(st_rd.cfg.code_len - 1'b1);
      s2_r.is_last2 <= st_rd.code_chip == CHIP_W'(st_rd.cfg.code_len - 2'd2);
    end
    s2_r.base <= base;
  end

  // S2: step both NCOs across the pair
  logic        [    32:0] frac_1;
  logic        [    33:0] frac_2;
  logic        [    33:0] frac_2n;
  logic        [    31:0] carr_1;
  logic signed [    34:0] carr_2;
  logic signed [    34:0] carr_2n;
  logic                   split;
  logic                   boundary;
  logic                   epoch;
  logic        [     1:0] adv;
  logic        [     2:0] want;
  logic        [     1:0] fetch;
  logic        [SC_W-1:0] half_sc;
  state_t                 next2;

  always_comb begin
    frac_1 = {1'b0, s2_r.base.code_frac} + {1'b0, s2_r.base.code_rate.rate};
    frac_2 = {2'b0, s2_r.base.code_frac} + {1'b0, s2_r.base.code_rate.rate, 1'b0};
    frac_2n = {2'b0, s2_r.base.code_frac} + {2'b0, s2_r.base.code_rate.rate}
              + {2'b0, s2_r.code_rate_new.rate};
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
    if (epoch) begin
      next2.carr_rate = s2_r.carr_rate_new;
      next2.code_rate = s2_r.code_rate_new;
      next2.cfg       = s2_r.cfg_new;
      next2.ms_count  = s2_r.base.ms_count + 1'b1;
      next2.partial   = 1'b0;
    end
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
    ctl_r[3].ch        <= s2_r.ch;
    ctl_r[3].band      <= s2_r.band;
    ctl_r[3].live      <= s2_r.live;
    ctl_r[3].epoch     <= epoch;
    ctl_r[3].split     <= split;
    ctl_r[3].partial   <= s2_r.base.partial;
    ctl_r[3].wraps     <= split ? carr_2n[34:32] : carr_2[34:32];
    ctl_r[3].adv       <= adv;
    ctl_r[3].fetch     <= fetch;
    ctl_r[3].debt      <= s2_r.base.debt;
    ctl_r[3].gen_old   <= s2_r.gen_old;
    ctl_r[3].dump_sc   <= s2_r.sc + (split ? half_sc : (half_sc << 1));
    ctl_r[3].dump_carr <= split ? carr_1 : carr_2[31:0];
    ctl_r[3].dump_frac <= split ? frac_1[31:0] : frac_2[31:0];
    ctl_r[3].next      <= next2;
    t_frac_0           <= s2_r.base.code_frac[31:24];
    t_frac_1           <= frac_1;
    t_end_1            <= split ? frac_2n : frac_2;
    t_carr_0           <= s2_r.base.carr_phase[31:26];
    t_carr_1           <= carr_1[31:26];
    t_rate[0]          <= s2_r.base.code_rate;
    t_rate[1]          <= split ? s2_r.code_rate_new : s2_r.base.code_rate;
    t_pair             <= s2_r.pair;
    t_tap_off          <= s2_r.base.cfg.tap_off;
    t_code_len         <= s2_r.base.cfg.code_len;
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
    o_meas.code_rate   <= s2_r.base.code_rate.rate;
    o_meas.ms_count    <= s2_r.base.ms_count;
  end

  // S3: next chip, tap phases and the carrier table
  tap_index_t idx_3;
  tap_flag_t edge_3;
  logic [NUM_TAPS-1:0][NS-1:0][31:0] over_3;
  tab_t [NS-1:0] cos_3;
  tab_t [NS-1:0] sin_3;

  always_comb begin
    t_chip_sum = (CHIP_W + 1)'(ctl_r[3].next.code_chip) + (CHIP_W + 1)'(ctl_r[3].adv);
    t_chip_next = (t_chip_sum >= (CHIP_W + 1)'(t_code_len))
                  ? CHIP_W'(t_chip_sum - (CHIP_W + 1)'(t_code_len)) : CHIP_W'(t_chip_sum);

    // The offset only reaches bits 24 and up, so only the top of each phase is added
    for (int t = 0; t < NUM_TAPS; t++) begin
      logic signed [TAP_OFF_W-1:0] off_raw;
      logic signed [11:0] off;
      logic signed [3:0] u0;
      logic signed [11:0] v0;
      logic signed [11:0] v1;
      off_raw = $signed(t_tap_off[t]);
      if (off_raw > 10'sd256) off_raw = 10'sd256;
      if (off_raw < -10'sd256) off_raw = -10'sd256;
      off = 12'(off_raw);
      u0 = 4'(($signed({4'b0, t_frac_0}) + off) >>> 8);
      v0 = $signed({3'b0, t_frac_1[32:24]}) + off;
      v1 = $signed({2'b0, t_end_1[33:24]}) + off;
      idx_3[t][0] = 2'(u0 + 4'sd1);
      idx_3[t][1] = 2'(v0[11:8] + 4'd1);
      edge_3[t][0] = v0[11:8] != u0;
      edge_3[t][1] = v1[11:8] != v0[11:8];
      over_3[t][0] = {v0[7:0], t_frac_1[23:0]};
      over_3[t][1] = {v1[7:0], t_end_1[23:0]};
    end

    cos_3[0] = carr_cos(t_carr_0);
    sin_3[0] = carr_sin(t_carr_0);
    cos_3[1] = carr_cos(t_carr_1);
    sin_3[1] = carr_sin(t_carr_1);
  end

  tap_index_t idx_4;
  tap_flag_t edge_4;
  logic [NUM_TAPS-1:0][NS-1:0][31:0] over_4;
  tab_t [NS-1:0] cos_4;
  tab_t [NS-1:0] sin_4;
  code_rate_t [NS-1:0] rate_4;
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
    idx_4  <= idx_3;
    edge_4 <= edge_3;
    over_4 <= over_3;
    cos_4  <= cos_3;
    sin_4  <= sin_3;
    rate_4 <= t_rate;
    pair_4 <= t_pair;
  end

  // S4: normalize the overlap and wipe off the carrier
  logic [NUM_TAPS-1:0][NS-1:0][15:0] over_norm;
  level_t [NS-1:0] lvl_i;
  level_t [NS-1:0] lvl_q;

  always_comb begin
    for (int t = 0; t < NUM_TAPS; t++) begin
      for (int s = 0; s < NS; s++) begin
        over_norm[t][s] = edge_4[t][s] ? 16'((over_4[t][s] << rate_4[s].shift) >> 16) : 16'd0;
      end
    end
    lvl_i[0] = smp_level(pair_4.s0.i, pair_4.s0.blank);
    lvl_q[0] = smp_level(pair_4.s0.q, pair_4.s0.blank);
    lvl_i[1] = smp_level(pair_4.s1.i, pair_4.s1.blank);
    lvl_q[1] = smp_level(pair_4.s1.q, pair_4.s1.blank);
  end

  tap_index_t idx_5;
  logic [NUM_TAPS-1:0][NS-1:0][15:0] over_5;
  logic [NS-1:0][RECIP_W-1:0] rec_5;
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
    idx_5 <= idx_4;
    over_5 <= over_norm;
    for (int s = 0; s < NS; s++) begin
      rec_5[s]     <= rate_4[s].rec;
      wipe_ic_5[s] <= wipe_t'(lvl_i[s] * cos_4[s]);
      wipe_qs_5[s] <= wipe_t'(lvl_q[s] * sin_4[s]);
      wipe_qc_5[s] <= wipe_t'(lvl_q[s] * cos_4[s]);
      wipe_is_5[s] <= wipe_t'(lvl_i[s] * sin_4[s]);
    end
  end

  // S5: weight product, first half
  tap_index_t idx_6;
  logic [NUM_TAPS-1:0][NS-1:0][23:0] prod_hi_6;
  logic [NUM_TAPS-1:0][NS-1:0][23:0] prod_lo_6;
  wipe_t [NS-1:0] wipe_i_6;
  wipe_t [NS-1:0] wipe_q_6;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_r[6].valid <= 1'b0;
    end else begin
      ctl_r[6].valid <= ctl_r[5].valid;
    end
    ctl_r[6][$bits(ctl_t)-2:0] <= ctl_r[5][$bits(ctl_t)-2:0];
    idx_6 <= idx_5;
    for (int t = 0; t < NUM_TAPS; t++) begin
      for (int s = 0; s < NS; s++) begin
        prod_hi_6[t][s] <= 24'(over_5[t][s][15:8]) * 24'(rec_5[s]);
        prod_lo_6[t][s] <= 24'(over_5[t][s][7:0]) * 24'(rec_5[s]);
      end
    end
    for (int s = 0; s < NS; s++) begin
      wipe_i_6[s] <= wipe_ic_5[s] + wipe_qs_5[s];
      wipe_q_6[s] <= wipe_qc_5[s] - wipe_is_5[s];
    end
  end

  // S6: weight in 1/32 of the sample, chips arrive
  logic [NUM_TAPS-1:0][NS-1:0][WEIGHT_W-1:0] weight_6;

  always_comb begin
    for (int t = 0; t < NUM_TAPS; t++) begin
      for (int s = 0; s < NS; s++) begin
        logic [32:0] prod;
        logic [ 6:0] w;
        prod = (33'(prod_hi_6[t][s]) << 8) + 33'(prod_lo_6[t][s]) + 33'(1 << 25);
        w    = 7'(prod >> 26);
        weight_6[t][s] = (w > 7'd32) ? WEIGHT_W'(32) : WEIGHT_W'(w);
      end
    end
  end

  tap_index_t idx_7;
  logic [NUM_TAPS-1:0][NS-1:0][WEIGHT_W-1:0] weight_7;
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
    idx_7    <= idx_6;
    weight_7 <= weight_6;
    chips_7  <= i_chips;
    wipe_i_7 <= wipe_i_6;
    wipe_q_7 <= wipe_q_6;
  end

  // S7: extended window and the chip factor of every tap
  logic [7:0] ext_chip;
  logic [7:0] ext_valid;
  factor_t [NUM_TAPS-1:0][NS-1:0] factor_7;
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

    for (int t = 0; t < NUM_TAPS; t++) begin
      for (int s = 0; s < NS; s++) begin
        logic [2:0] k;
        logic a;
        logic b;
        logic usable;
        factor_t h;
        k = 3'(idx_7[t][s]);
        a = ext_chip[k];
        b = ext_chip[k+3'd1];
        usable = ext_valid[k] && (weight_7[t][s] == '0 || ext_valid[k+3'd1]);
        if (weight_7[t][s] == '0 || a == b) h = FACTOR_W'(16);
        else h = factor_t'(7'sd16 - $signed({1'b0, weight_7[t][s]}));
        if (!usable) h = '0;
        factor_7[t][s] = a ? -h : h;
      end
    end
  end

  factor_t [NUM_TAPS-1:0][NS-1:0] factor_8;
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
    factor_8                   <= factor_7;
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
    // The state already holds the epoch's count, so the dump steps it back
    o_dump.partial              <= ctl_r[9].partial;
    o_dump.sc                   <= ctl_r[9].dump_sc;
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
`endif

endmodule

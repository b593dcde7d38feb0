// Proof harness for the NCO step of gnl_trk_dp across a dump boundary
module gnl_nco_epoch_check
  import gnl_pkg::*;
  import gnl_trk_pkg::*;
#(
    parameter bit EN_MPMON = 1'b0
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [SEC_LEN_W-1:0] i_sec_len,
    input logic                 i_iss_valid,
    input logic [          1:0] i_iss_ch,
    input pass_t                i_iss_pass,
    input logic                 i_iss_meas_last,
    input logic                 i_iss_enabled,
    input logic                 i_iss_cmt_pend,
    input logic                 i_iss_upd_pend,
    input logic [    GEN_W-1:0] i_iss_gen,
    input cmt_word_t            i_cmt_word,
    input upd_word_t            i_upd_word,
    input logic                 i_chip_valid,
    input logic [          1:0] i_chips
);

  localparam int unsigned NUM_CH = 3;
  localparam int unsigned CODE_LEN = 31;
  localparam int unsigned DUMP_CHIPS = 8;
  localparam int unsigned CHECK_STAGE = 8;

  logic             ev_valid;
  logic [      1:0] ev_ch;
  logic             ev_cmt_done;
  logic             ev_start;
  logic             ev_disable;
  logic [GEN_W-1:0] ev_gen;
  logic             ev_upd_clear;
  logic             ev_expect;
  chip_req_t        chip_req;
  logic             meas_valid;
  meas_t            meas;
  logic             meas_last_valid;
  logic             meas_last_band;
  logic             dump_valid;
  dump_t            dump;
  logic             retire_valid;
  logic [      1:0] retire_ch;

  gnl_trk_dp #(
      .NUM_CH    (NUM_CH),
      .EN_MPMON  (EN_MPMON),
      .DUMP_CHIPS(DUMP_CHIPS)
  ) u_dp (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_sec_len        (i_sec_len),
      .i_iss_valid      (i_iss_valid),
      .i_iss_ch         (i_iss_ch),
      .i_iss_pass       (i_iss_pass),
      .i_iss_meas_last  (i_iss_meas_last),
      .i_iss_enabled    (i_iss_enabled),
      .i_iss_cmt_pend   (i_iss_cmt_pend),
      .i_iss_upd_pend   (i_iss_upd_pend),
      .i_iss_gen        (i_iss_gen),
      .i_cmt_word       (i_cmt_word),
      .i_upd_word       (i_upd_word),
      .o_ev_valid       (ev_valid),
      .o_ev_ch          (ev_ch),
      .o_ev_cmt_done    (ev_cmt_done),
      .o_ev_start       (ev_start),
      .o_ev_disable     (ev_disable),
      .o_ev_gen         (ev_gen),
      .o_ev_upd_clear   (ev_upd_clear),
      .o_ev_expect      (ev_expect),
      .o_chip_req       (chip_req),
      .i_chip_valid     (i_chip_valid),
      .i_chips          (i_chips),
      .o_meas_valid     (meas_valid),
      .o_meas           (meas),
      .o_meas_last_valid(meas_last_valid),
      .o_meas_last_band (meas_last_band),
      .o_dump_valid     (dump_valid),
      .o_dump           (dump),
      .o_retire_valid   (retire_valid),
      .o_retire_ch      (retire_ch)
  );

  // One reset at the start, none after
  logic started = 1'b0;

  always_ff @(posedge i_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Reference helpers
  function automatic logic is_e1(input sig_type_e sig, input logic band);
    return EN_MPMON && band == 1'(BAND_L1) && (sig == SIG_E1B || sig == SIG_E1C);
  endfunction

  function automatic logic [CHIP_W:0] bound_of(input logic e1, input logic [QUARTER_W-1:0] quarter);
    if (e1 && quarter != QUARTER_W'(3)) return (CHIP_W + 1)'(DUMP_CHIPS) * (CHIP_W + 1)'(quarter + 1'b1);
    return (CHIP_W + 1)'(CODE_LEN);
  endfunction

  function automatic logic [QUARTER_W-1:0] quarter_after(input logic e1,
                                                          input logic [QUARTER_W-1:0] quarter);
    return (e1 && quarter != QUARTER_W'(3)) ? QUARTER_W'(quarter + 1'b1) : '0;
  endfunction

  function automatic logic [RATE_W-1:0] moved_rate(input logic [RATE_W-1:0] rate, input logic move,
                                                   input jump_dir_e dir);
    if (!move) return rate;
    return (dir == JUMP_LATE) ? rate - JUMP_RATE : rate + JUMP_RATE;
  endfunction

  // A state that the datapath writes keeps its chip inside its quarter and
  // its step rate equal to the applied rate plus the move
  function automatic logic state_ok(input state_t st, input logic band);
    logic e1;
    logic [CHIP_W:0] low;
    e1 = is_e1(st.cfg.sig, band);
    low = (CHIP_W + 1)'(DUMP_CHIPS) * (CHIP_W + 1)'(st.quarter);
    if (st.cfg.code_len != CHIP_W'(CODE_LEN) || st.code_chip >= CHIP_W'(CODE_LEN)) return 1'b0;
    if (!e1 && st.quarter != '0) return 1'b0;
    if (e1 && ((CHIP_W + 1)'(st.code_chip) < low
               || (CHIP_W + 1)'(st.code_chip) >= bound_of(1'b1, st.quarter))) return 1'b0;
    return st.step_rate == moved_rate(st.code_rate.rate, st.move, st.move_dir);
  endfunction

  // Inputs. Every code is 31 chips long, a configuration commit keeps the
  // signal type, and an update's step rate carries its own move.
  always_comb begin
    assume (i_cmt_word.cfg.code_len == CHIP_W'(CODE_LEN));
    assume (i_sec_len <= SEC_LEN_W'(SEC_CHIPS_MAX));
    assume (i_upd_word.step_rate
            == moved_rate(i_upd_word.code_rate.rate, i_upd_word.jump, i_upd_word.jump_dir));
    if (started && u_dp.s1_r.valid && u_dp.cfg_cmt) assume (i_cmt_word.cfg.sig == u_dp.st_rd.cfg.sig);
    if (started && u_dp.s2_r.valid && u_dp.s2_r.live) assume (state_ok(u_dp.s2_r.base, u_dp.s2_r.band));
  end

  // New rates and move offered at the next boundary, from the pending words
  // read at S1
  typedef enum logic [1:0] {
    FROM_STATE,
    FROM_COMMIT,
    FROM_UPDATE
  } source_e;

  logic               s1_valid;
  logic               s1_enabled;
  logic               s1_cmt_pend;
  logic               s1_upd_pend;
  logic [GEN_W-1:0]   s1_gen;
  logic               s2_valid;
  source_e            s2_source;
  logic               s2_commit;
  logic               s2_upd_pend;
  cmt_word_t          s2_cmt;
  upd_word_t          s2_upd;
  source_e            source;
  logic               nco_commit;
  logic               cfg_commit;

  always_ff @(posedge i_clk) begin
    s1_valid    <= i_rst_n && i_iss_valid;
    s1_enabled  <= i_iss_enabled;
    s1_cmt_pend <= i_iss_cmt_pend;
    s1_upd_pend <= i_iss_upd_pend;
    s1_gen      <= i_iss_gen;
  end

  always_comb begin
    logic [GEN_W-1:0] gen_after;
    nco_commit = s1_cmt_pend && s1_enabled && i_cmt_word.kind == CMT_NCO;
    cfg_commit = s1_cmt_pend && s1_enabled && i_cmt_word.kind == CMT_CFG;
    gen_after = (nco_commit || cfg_commit) ? i_cmt_word.gen : s1_gen;
    if (nco_commit) source = FROM_COMMIT;
    else if (s1_upd_pend && i_upd_word.gen == gen_after) source = FROM_UPDATE;
    else source = FROM_STATE;
  end

  always_ff @(posedge i_clk) begin
    s2_valid    <= i_rst_n && s1_valid;
    s2_source   <= source;
    s2_commit   <= nco_commit || cfg_commit;
    s2_upd_pend <= s1_upd_pend;
    s2_cmt      <= i_cmt_word;
    s2_upd      <= i_upd_word;
  end

  // Reference: two single-sample steps from the state at the start of the
  // pair. A sample that starts at or after a dump boundary runs at the new
  // rates, and only a code epoch wraps the chip.
  typedef struct packed {
    logic                 live;
    logic [CHIP_W-1:0]    chip;
    logic [PHASE_W-1:0]   frac;
    logic [PHASE_W-1:0]   carr;
    logic [31:0]          cycles;
    logic [RATE_W-1:0]    code_rate;
    logic [RATE_W-1:0]    step_rate;
    logic [RATE_W-1:0]    carr_rate;
    logic                 move;
    jump_dir_e            move_dir;
    logic [QUARTER_W-1:0] quarter;
    logic [SEC_W-1:0]     sec_count;
    logic [31:0]          ms_count;
    logic                 epoch;
    logic [PHASE_W-1:0]   dump_carr;
    logic [PHASE_W-1:0]   dump_frac;
    logic [SC_W-1:0]      dump_sc;
    logic [QUARTER_W-1:0] dump_quarter;
    logic                 dump_jump;
    jump_dir_e            dump_jump_dir;
    logic [SEC_W-1:0]     dump_sec;
  } expect_t;

  state_t            base;
  logic              e1;
  logic [RATE_W-1:0] new_carr_rate;
  logic [RATE_W-1:0] new_code_rate;
  logic [RATE_W-1:0] new_step_rate;
  logic              new_move;
  jump_dir_e         new_move_dir;
  expect_t           expected;

  assign base = u_dp.s2_r.base;
  assign e1   = is_e1(base.cfg.sig, u_dp.s2_r.band);

  always_comb begin
    unique case (s2_source)
      FROM_COMMIT: begin
        new_carr_rate = s2_cmt.carr_rate;
        new_code_rate = s2_cmt.code_rate.rate;
        new_step_rate = s2_cmt.code_rate.rate;
        new_move      = 1'b0;
        new_move_dir  = JUMP_EARLY;
      end
      FROM_UPDATE: begin
        new_carr_rate = s2_upd.carr_rate;
        new_code_rate = s2_upd.code_rate.rate;
        new_step_rate = moved_rate(s2_upd.code_rate.rate, s2_upd.jump, s2_upd.jump_dir);
        new_move      = s2_upd.jump;
        new_move_dir  = s2_upd.jump_dir;
      end
      default: begin
        new_carr_rate = base.carr_rate;
        new_code_rate = base.code_rate.rate;
        new_step_rate = base.code_rate.rate;
        new_move      = 1'b0;
        new_move_dir  = JUMP_EARLY;
      end
    endcase
  end

  always_comb begin
    logic [CHIP_W:0] bound_0;
    logic [CHIP_W:0] bound_1;
    logic [QUARTER_W-1:0] quarter_1;
    logic [32:0] sum_1;
    logic [CHIP_W:0] chip_1;
    logic wrap_1;
    logic [RATE_W-1:0] code_rate_1;
    logic [RATE_W-1:0] carr_rate_1;
    logic [32:0] sum_2;
    logic [CHIP_W:0] chip_2;
    logic wrap_2;
    logic [PHASE_W-1:0] carr_1;
    logic signed [34:0] carr_sum;
    logic [SC_W-1:0] half;
    logic signed [2:0] wraps;
    logic [SEC_LEN_W-1:0] sec_next;

    // First sample
    bound_0 = bound_of(e1, base.quarter);
    sum_1 = {1'b0, base.code_frac} + {1'b0, base.step_rate};
    chip_1 = (CHIP_W + 1)'(base.code_chip) + (CHIP_W + 1)'(sum_1[32]);
    wrap_1 = chip_1 == bound_0;
    if (wrap_1 && bound_0 == (CHIP_W + 1)'(CODE_LEN)) chip_1 = '0;
    quarter_1 = wrap_1 ? quarter_after(e1, base.quarter) : base.quarter;
    code_rate_1 = wrap_1 ? new_step_rate : base.step_rate;
    carr_rate_1 = wrap_1 ? new_carr_rate : base.carr_rate;

    // Second sample
    bound_1 = bound_of(e1, quarter_1);
    sum_2 = {1'b0, sum_1[31:0]} + {1'b0, code_rate_1};
    chip_2 = chip_1 + (CHIP_W + 1)'(sum_2[32]);
    wrap_2 = chip_2 == bound_1;
    if (wrap_2 && bound_1 == (CHIP_W + 1)'(CODE_LEN)) chip_2 = '0;

    // Carrier
    carr_1 = base.carr_phase + base.carr_rate;
    carr_sum = $signed({3'b0, base.carr_phase})
             + $signed({{3{base.carr_rate[31]}}, base.carr_rate})
             + $signed({{3{carr_rate_1[31]}}, carr_rate_1});
    half = u_dp.s2_r.band ? SC_W'(L5_PAIR_SAMPLES / 2) : SC_W'(L1_PAIR_SAMPLES / 2);

    // Secondary code period count
    sec_next = SEC_LEN_W'(base.sec_count) + 1'b1;
    if (sec_next >= i_sec_len) sec_next = '0;

    expected.live = s2_valid && u_dp.s2_r.live;
    expected.epoch = wrap_1 || wrap_2;
    expected.chip = chip_2[CHIP_W-1:0];
    expected.frac = sum_2[31:0];
    expected.carr = carr_sum[31:0];
    // The wrap count is signed, so a falling phase subtracts a cycle
    wraps = carr_sum[34:32];
    expected.cycles = base.carr_cycles + 32'(wraps);
    expected.code_rate = expected.epoch ? new_code_rate : base.code_rate.rate;
    expected.step_rate = expected.epoch ? new_step_rate : base.step_rate;
    expected.carr_rate = expected.epoch ? new_carr_rate : base.carr_rate;
    expected.move = expected.epoch ? new_move : base.move;
    expected.move_dir = expected.epoch ? new_move_dir : base.move_dir;
    expected.quarter = wrap_2 ? quarter_after(e1, quarter_1) : quarter_1;
    expected.sec_count = base.sec_count;
    if (expected.epoch && e1 && base.cfg.sig == SIG_E1C && base.quarter == QUARTER_W'(3)) begin
      expected.sec_count = SEC_W'(sec_next);
    end
    expected.ms_count = base.ms_count + 32'(expected.epoch);
    expected.dump_carr = wrap_1 ? carr_1 : carr_sum[31:0];
    expected.dump_frac = wrap_1 ? sum_1[31:0] : sum_2[31:0];
    expected.dump_sc = u_dp.s2_r.sc + (wrap_1 ? half : half << 1);
    expected.dump_quarter = base.quarter;
    expected.dump_jump = base.move;
    expected.dump_jump_dir = base.move ? base.move_dir : JUMP_EARLY;
    expected.dump_sec = base.sec_count;
  end

  // Carried alongside the pipeline to the write-back
  expect_t [CHECK_STAGE-1:0] expect_pipe;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) expect_pipe <= '0;
    else expect_pipe <= {expect_pipe[CHECK_STAGE-2:0], expected};
  end

  expect_t at_write;
  state_t  written;

  assign at_write = expect_pipe[CHECK_STAGE-1];
  assign written  = u_dp.ctl_r[10].next;

  // Properties
  always @(posedge i_clk) begin
    if (started && i_rst_n) begin
      a_live_write : assert (at_write.live == (u_dp.ctl_r[10].valid && u_dp.ctl_r[10].live));
      if (at_write.live) begin
        a_chip : assert (written.code_chip == at_write.chip);
        a_frac : assert (written.code_frac == at_write.frac);
        a_carr : assert (written.carr_phase == at_write.carr);
        a_cycles : assert (written.carr_cycles == at_write.cycles);
        a_code_rate : assert (written.code_rate.rate == at_write.code_rate);
        a_step_rate : assert (written.step_rate == at_write.step_rate);
        a_carr_rate : assert (written.carr_rate == at_write.carr_rate);
        a_move : assert (written.move == at_write.move);
        a_move_dir : assert (!at_write.move || written.move_dir == at_write.move_dir);
        a_quarter : assert (written.quarter == at_write.quarter);
        a_sec_count : assert (written.sec_count == at_write.sec_count);
        a_ms_count : assert (written.ms_count == at_write.ms_count);
        a_epoch_dump : assert (u_dp.ctl_r[10].epoch == at_write.epoch);
        a_state_ok : assert (state_ok(written, u_dp.ctl_r[10].band));
      end
      if (at_write.live && at_write.epoch) begin
        a_dump_valid : assert (dump_valid);
        a_dump_carr : assert (dump.carr_phase == at_write.dump_carr);
        a_dump_frac : assert (dump.code_frac == at_write.dump_frac);
        a_dump_sc : assert (dump.sc == at_write.dump_sc);
        a_dump_quarter : assert (dump.quarter == at_write.dump_quarter);
        a_dump_jump : assert (dump.jump == at_write.dump_jump);
        a_dump_jump_dir : assert (dump.jump_dir == at_write.dump_jump_dir);
        a_dump_sec : assert (dump.sec_count == at_write.dump_sec);
      end

      // Every boundary consumes the pending update, so no update applies twice
      if (expected.live && expected.epoch) begin
        a_upd_consumed : assert (ev_upd_clear == (s2_upd_pend || ev_start || ev_disable));
        a_cmt_done : assert (ev_cmt_done == (s2_commit || ev_start || ev_disable));
      end
    end
  end

`ifdef COVER
  // Splits at every boundary kind, and a move opened and closed by a split
  always @(posedge i_clk) begin
    if (started && i_rst_n && at_write.live && at_write.epoch && u_dp.ctl_r[10].split) begin
      c_split_q0 : cover (dump.quarter == 2'd0 && written.quarter == 2'd1);
      c_split_q1 : cover (dump.quarter == 2'd1);
      c_split_q2 : cover (dump.quarter == 2'd2);
      c_split_q3 : cover (dump.quarter == 2'd3 && written.code_chip <= CHIP_W'(1));
      c_move_opens : cover (written.move && written.move_dir == JUMP_LATE);
      c_move_closes : cover (dump.jump && !written.move);
    end
  end
`endif

endmodule

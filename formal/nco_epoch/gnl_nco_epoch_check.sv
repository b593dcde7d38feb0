// Proof harness for the NCO step of gnl_trk_dp across a code epoch
module gnl_nco_epoch_check
  import gnl_pkg::*;
  import gnl_trk_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_iss_valid,
    input logic [1:0]         i_iss_ch,
    input pass_t              i_iss_pass,
    input logic               i_iss_meas_last,
    input logic               i_iss_enabled,
    input logic               i_iss_cmt_pend,
    input logic               i_iss_upd_pend,
    input logic [GEN_W-1:0]   i_iss_gen,
    input cmt_word_t          i_cmt_word,
    input upd_word_t          i_upd_word,
    input logic               i_chip_valid,
    input logic [1:0]         i_chips
);

  localparam int unsigned NUM_CH = 3;
  localparam int unsigned CODE_LEN = 31;
  localparam int unsigned CHECK_STAGE = 8;

  logic             ev_valid;
  logic [1:0]       ev_ch;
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
  logic [1:0]       retire_ch;

  gnl_trk_dp #(
      .NUM_CH  (NUM_CH),
      .EN_MPMON(1'b0)
  ) u_dp (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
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

  // 31-chip codes, on the channel and in every commit
  always_comb begin
    assume (i_cmt_word.cfg.code_len == CHIP_W'(CODE_LEN));
    if (started && u_dp.s2_r.valid) begin
      assume (u_dp.s2_r.base.cfg.code_len == CHIP_W'(CODE_LEN));
      assume (u_dp.s2_r.base.code_chip < CHIP_W'(CODE_LEN));
    end
  end

  // Reference: two single-sample steps from the state at the start of the
  // pair. A sample that starts at or after the wrap runs at the new rates.
  typedef struct packed {
    logic               live;
    logic [CHIP_W-1:0]  chip;
    logic [PHASE_W-1:0] frac;
    logic [PHASE_W-1:0] carr;
    logic [31:0]        cycles;
    logic [RATE_W-1:0]  code_rate;
    logic [RATE_W-1:0]  carr_rate;
    logic [31:0]        ms_count;
    logic               epoch;
    logic [PHASE_W-1:0] dump_carr;
    logic [SC_W-1:0]    dump_sc;
  } expect_t;

  expect_t expected;

  always_comb begin
    logic [CHIP_W-1:0] chip_0;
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

    chip_0 = u_dp.s2_r.base.code_chip;
    sum_1 = {1'b0, u_dp.s2_r.base.code_frac} + {1'b0, u_dp.s2_r.base.code_rate.rate};
    chip_1 = (CHIP_W + 1)'(chip_0) + (CHIP_W + 1)'(sum_1[32]);
    wrap_1 = chip_1 == (CHIP_W + 1)'(CODE_LEN);
    if (wrap_1) chip_1 = '0;
    code_rate_1 = wrap_1 ? u_dp.s2_r.code_rate_new.rate : u_dp.s2_r.base.code_rate.rate;
    carr_rate_1 = wrap_1 ? u_dp.s2_r.carr_rate_new : u_dp.s2_r.base.carr_rate;
    sum_2 = {1'b0, sum_1[31:0]} + {1'b0, code_rate_1};
    chip_2 = chip_1 + (CHIP_W + 1)'(sum_2[32]);
    wrap_2 = chip_2 == (CHIP_W + 1)'(CODE_LEN);
    if (wrap_2) chip_2 = '0;

    carr_1 = u_dp.s2_r.base.carr_phase + u_dp.s2_r.base.carr_rate;
    carr_sum = $signed({3'b0, u_dp.s2_r.base.carr_phase})
             + $signed({{3{u_dp.s2_r.base.carr_rate[31]}}, u_dp.s2_r.base.carr_rate})
             + $signed({{3{carr_rate_1[31]}}, carr_rate_1});
    half = u_dp.s2_r.band ? SC_W'(L5_PAIR_SAMPLES / 2) : SC_W'(L1_PAIR_SAMPLES / 2);

    expected.live      = u_dp.s2_r.valid && u_dp.s2_r.live;
    expected.chip      = chip_2[CHIP_W-1:0];
    expected.frac      = sum_2[31:0];
    expected.carr      = carr_sum[31:0];
    // The wrap count is signed, so a falling phase subtracts a cycle
    wraps = carr_sum[34:32];
    expected.cycles    = u_dp.s2_r.base.carr_cycles + 32'(wraps);
    expected.epoch     = wrap_1 || wrap_2;
    expected.code_rate = expected.epoch ? u_dp.s2_r.code_rate_new.rate : u_dp.s2_r.base.code_rate.rate;
    expected.carr_rate = expected.epoch ? u_dp.s2_r.carr_rate_new : u_dp.s2_r.base.carr_rate;
    expected.ms_count  = u_dp.s2_r.base.ms_count + 32'(expected.epoch);
    expected.dump_carr = wrap_1 ? carr_1 : carr_sum[31:0];
    expected.dump_sc   = u_dp.s2_r.sc + (wrap_1 ? half : half << 1);
  end

  // Carried alongside the pipeline to the write-back
  expect_t [CHECK_STAGE-1:0] expect_pipe;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) expect_pipe <= '0;
    else expect_pipe <= {expect_pipe[CHECK_STAGE-2:0], expected};
  end

  expect_t at_write;
  assign at_write = expect_pipe[CHECK_STAGE-1];

  // Properties
  always @(posedge i_clk) begin
    if (started && i_rst_n) begin
      a_live_write : assert (at_write.live == (u_dp.ctl_r[10].valid && u_dp.ctl_r[10].live));
      if (at_write.live) begin
        a_chip : assert (u_dp.ctl_r[10].next.code_chip == at_write.chip);
        a_frac : assert (u_dp.ctl_r[10].next.code_frac == at_write.frac);
        a_carr : assert (u_dp.ctl_r[10].next.carr_phase == at_write.carr);
        a_cycles : assert (u_dp.ctl_r[10].next.carr_cycles == at_write.cycles);
        a_code_rate : assert (u_dp.ctl_r[10].next.code_rate.rate == at_write.code_rate);
        a_carr_rate : assert (u_dp.ctl_r[10].next.carr_rate == at_write.carr_rate);
        a_ms_count : assert (u_dp.ctl_r[10].next.ms_count == at_write.ms_count);
        a_epoch_dump : assert (u_dp.ctl_r[10].epoch == at_write.epoch);
      end
      if (at_write.live && at_write.epoch) begin
        a_dump_valid : assert (dump_valid);
        a_dump_carr : assert (dump.carr_phase == at_write.dump_carr);
        a_dump_sc : assert (dump.sc == at_write.dump_sc);
      end
    end
  end

endmodule

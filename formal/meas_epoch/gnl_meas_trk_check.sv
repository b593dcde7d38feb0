// Proof harness for the measurement epoch side of gnl_trk
module gnl_meas_trk_check
  import gnl_pkg::*;
  import gnl_trk_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_l1_pair_valid,
    input logic       i_l1_epoch,
    input pair_t      i_l1_pair,
    input logic       i_l5_pair_valid,
    input logic       i_l5_epoch,
    input pair_t      i_l5_pair,
    input logic       i_cmt_valid,
    input trk_cmt_t   i_cmt,
    input logic       i_upd_valid,
    input nco_upd_t   i_upd,
    input logic       i_chip_valid,
    input logic [1:0] i_chips,
    input logic       i_dump_ready,
    input logic       i_meas_arm
);

  localparam int unsigned NUM_L1_CH = 2;
  localparam int unsigned NUM_L5_CH = 1;
  localparam int unsigned NUM_CH = NUM_L1_CH + NUM_L5_CH;
  // Only equality with the epoch SC matters here, so pairs carry one of two SCs
  localparam logic [SC_W-1:0] EPOCH_SC = SC_W'(20);
  localparam logic [SC_W-1:0] OTHER_SC = SC_W'(40);

  logic              cmt_ready;
  logic              cmt_done_valid;
  logic [CH_W-1:0]   cmt_done_ch;
  logic [GEN_W-1:0]  cmt_done_gen;
  logic              upd_ready;
  chip_req_t         chip_req;
  logic              dump_valid;
  dump_t             dump;
  logic              meas_valid;
  meas_t             meas;
  logic              meas_done;
  logic [1:0]        overrun;
  logic              late_upd;
  logic              dump_drop;
  logic [NUM_CH-1:0] ch_enabled;

  gnl_trk #(
      .NUM_L1_CH(NUM_L1_CH),
      .NUM_L5_CH(NUM_L5_CH),
      .EN_L5    (1'b1),
      .EN_MPMON (1'b0)
  ) u_trk (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_l1_pair_valid (i_l1_pair_valid),
      .i_l1_pair       (i_l1_pair),
      .i_l1_pair_sc    (i_l1_epoch ? EPOCH_SC : OTHER_SC),
      .i_l5_pair_valid (i_l5_pair_valid),
      .i_l5_pair       (i_l5_pair),
      .i_l5_pair_sc    (i_l5_epoch ? EPOCH_SC : OTHER_SC),
      .i_cmt_valid     (i_cmt_valid),
      .i_cmt           (i_cmt),
      .o_cmt_ready     (cmt_ready),
      .o_cmt_done_valid(cmt_done_valid),
      .o_cmt_done_ch   (cmt_done_ch),
      .o_cmt_done_gen  (cmt_done_gen),
      .i_upd_valid     (i_upd_valid),
      .i_upd           (i_upd),
      .o_upd_ready     (upd_ready),
      .o_chip_req      (chip_req),
      .i_chip_valid    (i_chip_valid),
      .i_chips         (i_chips),
      .o_dump_valid    (dump_valid),
      .o_dump          (dump),
      .i_dump_ready    (i_dump_ready),
      .i_meas_arm      (i_meas_arm),
      .i_meas_sc       (EPOCH_SC),
      .o_meas_valid    (meas_valid),
      .o_meas          (meas),
      .o_meas_done     (meas_done),
      .o_overrun       (overrun),
      .o_late_upd      (late_upd),
      .o_dump_drop     (dump_drop),
      .o_ch_enabled    (ch_enabled)
  );

  // One reset at the start, none after
  logic started = 1'b0;

  always_ff @(posedge i_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Epoch state: armed, the epoch pair of each band landed, completed
  logic              arm_q;
  logic              done_seen;
  logic [1:0]        landed;
  logic [NUM_CH-1:0] wrote;
  logic [NUM_CH-1:0] held;
  logic [NUM_CH-1:0] enabled_q;
  logic [1:0]        epoch_land;
  logic              arm_rise;

  assign arm_rise = i_meas_arm && !arm_q;
  assign epoch_land[BAND_L1] = i_l1_pair_valid && i_l1_epoch;
  assign epoch_land[BAND_L5] = i_l5_pair_valid && i_l5_epoch;

  // A channel enabled from its band's epoch landing on must write
  logic [NUM_CH-1:0] held_next;

  always_comb begin
    held_next = held & ch_enabled;
    if (epoch_land[BAND_L1]) held_next = (held_next & 3'b100) | (ch_enabled & 3'b011);
    if (epoch_land[BAND_L5]) held_next = (held_next & 3'b011) | (ch_enabled & 3'b100);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_q     <= 1'b0;
      done_seen <= 1'b0;
      landed    <= '0;
      wrote     <= '0;
      held      <= '0;
      enabled_q <= '0;
    end else begin
      arm_q     <= i_meas_arm;
      enabled_q <= ch_enabled;
      if (arm_rise) begin
        done_seen <= 1'b0;
        landed    <= '0;
        wrote     <= '0;
        held      <= '0;
      end else begin
        if (meas_done) done_seen <= 1'b1;
        if (meas_valid) wrote[meas.ch[1:0]] <= 1'b1;
        landed <= landed | epoch_land;
        held <= held_next;
      end
    end
  end

  // Time base side: the request holds until completion and drops after it,
  // and the epoch pair of each band lands once, after the arming cycle. The
  // epoch pairs are never refused, because a refused one leaves the epoch
  // open for good (fsva_meas_refused_epoch).
  always_comb begin
    if (started && i_rst_n) begin
      if (arm_q && !done_seen) assume (i_meas_arm);
      if (done_seen) assume (!i_meas_arm);
      for (int b = 0; b < 2; b++) begin
        if (epoch_land[b]) assume (arm_q && i_meas_arm && !landed[b]);
      end
      if (epoch_land[BAND_L1]) assume (u_trk.u_sched.accept[BAND_L1]);
      if (epoch_land[BAND_L5]) assume (u_trk.u_sched.accept[BAND_L5]);
    end
  end

  // The start comparison is cut in the proof, so a start needs a pending start
  always_comb begin
    if (u_trk.u_dp.start_hit) begin
      assume (u_trk.u_dp.s1_r.cmt_pend && u_trk.u_dp.i_cmt_word.kind == CMT_START);
    end
  end

  // Properties
  always @(posedge i_clk) begin
    if (started && i_rst_n) begin
      if (meas_valid) begin
        a_write_armed : assert (i_meas_arm && arm_q && !done_seen && !meas_done);
        a_write_landed : assert (landed[meas.band]);
        a_write_channel : assert (meas.ch < CH_W'(NUM_CH) && meas.band == (meas.ch >= CH_W'(NUM_L1_CH)));
        a_write_once : assert (!wrote[meas.ch[1:0]]);
        a_write_enabled : assert (ch_enabled[meas.ch[1:0]] || enabled_q[meas.ch[1:0]]);
      end
      if (meas_done) begin
        a_done_armed : assert (i_meas_arm && arm_q && !done_seen);
        a_done_landed : assert (landed == 2'b11);
        a_done_complete : assert ((held & ~wrote) == '0);
      end
      c_done : cover (meas_done && wrote == 3'b111);
    end
  end

endmodule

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
  logic              meas_abandon;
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
      .o_meas_abandon  (meas_abandon),
      .o_overrun       (overrun),
      .o_late_upd      (late_upd),
      .o_dump_drop     (dump_drop),
      .o_ch_enabled    (ch_enabled),
      .i_sec_len       ('0)
  );

  // One reset at the start, none after
  logic started = 1'b0;

  always_ff @(posedge i_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Epoch state: armed, the epoch pair of each band landed, accepted or
  // refused, completed. A refusal shows as o_overrun the cycle after the landing.
  logic              arm_q;
  logic              done_q;
  logic              done_seen;
  logic              abandon_seen;
  logic [1:0]        landed;
  logic [1:0]        land_q;
  logic [1:0]        accepted;
  logic [1:0]        refused;
  logic [NUM_CH-1:0] wrote;
  logic [NUM_CH-1:0] held;
  logic [NUM_CH-1:0] enabled_q;
  logic [1:0]        epoch_land;
  logic              arm_rise;
  // Cycles since the later epoch pair landed
  logic [7:0]        wait_r;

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
      arm_q        <= 1'b0;
      done_q       <= 1'b0;
      done_seen    <= 1'b0;
      abandon_seen <= 1'b0;
      landed       <= '0;
      land_q       <= '0;
      accepted     <= '0;
      refused      <= '0;
      wrote        <= '0;
      held         <= '0;
      enabled_q    <= '0;
      wait_r       <= '0;
    end else begin
      arm_q     <= i_meas_arm;
      done_q    <= meas_done;
      enabled_q <= ch_enabled;
      land_q    <= epoch_land;
      if (arm_rise) begin
        done_seen <= 1'b0;
        landed    <= '0;
        accepted  <= '0;
        refused   <= '0;
        wrote     <= '0;
        held      <= '0;
        wait_r    <= '0;
      end else begin
        if (meas_done) done_seen <= 1'b1;
        if (meas_done) abandon_seen <= meas_abandon;
        if (meas_valid) wrote[meas.ch[1:0]] <= 1'b1;
        landed   <= landed | epoch_land;
        accepted <= accepted | (land_q & ~overrun);
        refused  <= refused | (land_q & overrun);
        held     <= held_next;
        if (landed == 2'b11 && !done_seen && !meas_done) wait_r <= wait_r + 8'd1;
      end
    end
  end

  // Time base side: the request holds until completion and drops the cycle
  // after it, and the epoch pair of each band lands once, after the arming
  // cycle. An epoch pair may find its ring full.
  always_comb begin
    if (started && i_rst_n) begin
      if (arm_q && !done_seen) assume (i_meas_arm);
      if (done_q) assume (!i_meas_arm);
      for (int b = 0; b < 2; b++) begin
        if (epoch_land[b]) assume (arm_q && i_meas_arm && !landed[b] && !done_seen);
      end
    end
  end

  // The start comparison is cut in the proof, so a start needs a pending start
  always_comb begin
    if (u_trk.u_dp.start_hit) begin
      assume (u_trk.u_dp.s1_r.cmt_pend && u_trk.u_dp.i_cmt_word.kind == CMT_START);
    end
  end

  // Helper invariants, so that induction closes. They name scheduler and
  // datapath registers but state only what the properties rely on: where the
  // epoch pass of each band is, that a refused band has none, that nothing of
  // an epoch is left once it is complete, that a channel still owed a record
  // has its service ahead, and how many cycles the epoch can still take.
  localparam int unsigned QDEPTH = 2 * RING_DEPTH;
  localparam int unsigned FIRST_CTL = 3;
  localparam int unsigned LAST_CTL = 10;
  localparam int unsigned RETIRE_LAT = 10;
  // A pass ends within PASS_LIMIT cycles of its load, and one load cycle
  // comes between passes
  localparam int unsigned PASS_LIMIT = 13;
  localparam int unsigned PASS_CYCLES = PASS_LIMIT + 1;
  // The specification's bound from the landing of the later epoch pair to
  // o_meas_done
  localparam int unsigned MEAS_END_BOUND = (2 * RING_DEPTH + 1) * (NUM_CH + 12) + 16;

  logic [1:0][3:0]    queued_of_band;
  logic [1:0]         epoch_queued;
  logic [1:0][3:0]    epoch_queued_count;
  logic [1:0][2:0]    epoch_pos;
  logic [1:0][7:0]    band_left;
  logic [7:0]         epoch_left;
  logic [3:0]         pass_stay;
  logic [1:0]         mask_count;
  logic               stay_wait_ok;
  logic [NUM_CH-1:0]  refused_ch;
  logic [1:0]         stage_ok;
  logic [1:0]         known_ok;
  logic [1:0]         epoch_active;
  logic [1:0]         last_s1;
  logic [1:0]         last_s2;
  logic [1:0]         last_out;
  logic [1:0][2:0]    pending;
  logic [NUM_CH-1:0]  pipe_set;
  logic               pipe_ok;
  logic [NUM_CH-1:0]  owed_ok;
  logic [NUM_CH-1:0]  wrote_ok;
  logic               order_ok;

  always_comb begin
    logic [2:0] pos;
    logic [11:0][2:0] chans;
    logic [11:0] valids;

    queued_of_band = '0;
    epoch_queued_count = '0;
    epoch_pos = '0;
    for (int slot = 0; slot < QDEPTH; slot++) begin
      pos = 3'(slot - int'(u_trk.u_sched.rd_ptr_r));
      if (4'(pos) < u_trk.u_sched.queue_count_r) begin
        if (!u_trk.u_sched.queue_r[slot].band) queued_of_band[0] = queued_of_band[0] + 4'd1;
        else queued_of_band[1] = queued_of_band[1] + 4'd1;
        if (u_trk.u_sched.queue_r[slot].meas && !u_trk.u_sched.queue_r[slot].band) begin
          epoch_queued_count[0] = epoch_queued_count[0] + 4'd1;
          epoch_pos[0] = pos;
        end
        if (u_trk.u_sched.queue_r[slot].meas && u_trk.u_sched.queue_r[slot].band) begin
          epoch_queued_count[1] = epoch_queued_count[1] + 4'd1;
          epoch_pos[1] = pos;
        end
      end
    end

    for (int b = 0; b < 2; b++) begin
      epoch_queued[b] = epoch_queued_count[b] != '0;
      epoch_active[b] = u_trk.u_sched.pass_active_r && u_trk.u_sched.pass_r.meas
                        && u_trk.u_sched.pass_r.band == 1'(b);
      last_s1[b] = u_trk.u_dp.s1_r.valid && u_trk.u_dp.s1_r.meas_last && u_trk.u_dp.s1_r.band == 1'(b);
      last_s2[b] = u_trk.u_dp.s2_r.valid && u_trk.u_dp.s2_r.meas_last && u_trk.u_dp.s2_r.band == 1'(b);
      last_out[b] = u_trk.u_dp.o_meas_last_valid && u_trk.u_dp.o_meas_last_band == 1'(b);
      pending[b] = 3'(epoch_queued_count[b]) + 3'(epoch_active[b]) + 3'(last_s1[b]) + 3'(last_s2[b])
                   + 3'(last_out[b]);
    end

    // Services between issue and write-back, each channel at most once
    valids[0] = u_trk.u_dp.s1_r.valid;
    chans[0] = 3'(u_trk.u_dp.s1_r.ch);
    valids[1] = u_trk.u_dp.s2_r.valid;
    chans[1] = 3'(u_trk.u_dp.s2_r.ch);
    for (int k = FIRST_CTL; k <= LAST_CTL; k++) begin
      valids[k-1] = u_trk.u_dp.ctl_r[k].valid;
      chans[k-1] = 3'(u_trk.u_dp.ctl_r[k].ch);
    end
    valids[11:10] = '0;
    chans[11:10] = '0;
    pipe_set = '0;
    pipe_ok = 1'b1;
    for (int i = 0; i < 10; i++) begin
      if (valids[i]) begin
        if (chans[i] >= 3'(NUM_CH)) pipe_ok = 1'b0;
        else pipe_set[chans[i][1:0]] = 1'b1;
      end
      for (int j = i + 1; j < 10; j++) begin
        if (valids[i] && valids[j] && chans[i] == chans[j]) pipe_ok = 1'b0;
      end
    end
    if (u_trk.u_dp.s1_r.valid && u_trk.u_dp.s1_r.band != (u_trk.u_dp.s1_r.ch >= 2'(NUM_L1_CH))) pipe_ok = 1'b0;
    if (u_trk.u_dp.s2_r.valid && u_trk.u_dp.s2_r.band != (u_trk.u_dp.s2_r.ch >= 2'(NUM_L1_CH))) pipe_ok = 1'b0;
    if (u_trk.u_dp.s1_r.valid && u_trk.u_dp.s1_r.enabled != ch_enabled[u_trk.u_dp.s1_r.ch]) pipe_ok = 1'b0;
    if (u_trk.u_dp.s2_r.valid && u_trk.u_dp.s2_r.meas
        && !(ch_enabled[u_trk.u_dp.s2_r.ch] || u_trk.u_dp.s2_r.start_hit)) pipe_ok = 1'b0;

    // Epoch services come before the last one of their pass
    order_ok = 1'b1;
    if (u_trk.u_dp.s1_r.valid && u_trk.u_dp.s1_r.meas && !u_trk.u_dp.s1_r.meas_last
        && !epoch_active[u_trk.u_dp.s1_r.band]) order_ok = 1'b0;
    if (u_trk.u_dp.s2_r.valid && (u_trk.u_dp.s2_r.meas || u_trk.u_dp.s2_r.meas_last) && !u_trk.u_dp.s2_r.meas_last
        && !(epoch_active[u_trk.u_dp.s2_r.band] || last_s1[u_trk.u_dp.s2_r.band])) order_ok = 1'b0;
    if (meas_valid && !(epoch_active[meas.band] || last_s1[meas.band] || last_s2[meas.band] || last_out[meas.band]))
      order_ok = 1'b0;
    if (meas_valid && u_trk.u_dp.o_meas_last_valid && u_trk.u_dp.o_meas_last_band != meas.band) order_ok = 1'b0;

    for (int c = 0; c < NUM_CH; c++) begin
      refused_ch[c] = refused[c >= NUM_L1_CH] || u_trk.u_sched.meas_refused_r[c >= NUM_L1_CH];
    end

    for (int c = 0; c < NUM_CH; c++) begin
      logic band;
      logic ahead;
      logic [2:0] places;
      band = c >= NUM_L1_CH;
      places = 3'(epoch_queued[band])
               + 3'(epoch_active[band] && u_trk.u_sched.mask_r[c])
               + 3'(u_trk.u_dp.s1_r.valid && u_trk.u_dp.s1_r.meas && u_trk.u_dp.s1_r.ch == 2'(c))
               + 3'(u_trk.u_dp.s2_r.valid && u_trk.u_dp.s2_r.meas && u_trk.u_dp.s2_r.ch == 2'(c))
               + 3'(meas_valid && meas.ch == CH_W'(c));
      ahead = places != '0;
      if (places > 3'd1) order_ok = 1'b0;
      owed_ok[c] = !(held[c] && ch_enabled[c] && landed[band] && !wrote[c] && !refused_ch[c]) || ahead;
      wrote_ok[c] = !wrote[c] || (landed[band] && !ahead);
      if (held[c] && !landed[band]) wrote_ok[c] = 1'b0;
    end

    // A pass channel still in the pipe at stage j can be issued in 10 - j
    // cycles, so the stay, that wait and the channels left stay within the limit
    mask_count = 2'(u_trk.u_sched.mask_r[0]) + 2'(u_trk.u_sched.mask_r[1]) + 2'(u_trk.u_sched.mask_r[2]);
    stay_wait_ok = 1'b1;
    for (int j = 0; j < RETIRE_LAT; j++) begin
      if (valids[j] && chans[j] < 3'(NUM_CH) && u_trk.u_sched.mask_r[chans[j][1:0]]
          && 6'(pass_stay) + 6'(RETIRE_LAT - j) + 6'(mask_count) > 6'(PASS_LIMIT)) begin
        stay_wait_ok = 1'b0;
      end
    end

    // Where the epoch of each band is, and whether its refusal is known
    for (int b = 0; b < 2; b++) begin
      if (!landed[b] || done_seen)
        stage_ok[b] = pending[b] == '0 && !u_trk.meas_band_r[b] && !u_trk.u_sched.meas_refused_r[b];
      else if (!meas_done)
        stage_ok[b] = pending[b] + 3'(u_trk.meas_band_r[b]) + 3'(u_trk.u_sched.meas_refused_r[b]) == 3'd1;
      else stage_ok[b] = 1'b1;
      if (land_q[b])
        known_ok[b] = landed[b] && !accepted[b] && !refused[b] && !u_trk.meas_band_r[b]
                      && pending[b] == 3'(epoch_queued_count[b]);
      else if (landed[b]) known_ok[b] = accepted[b] != refused[b];
      else known_ok[b] = !accepted[b] && !refused[b];
      if (refused[b] && pending[b] != '0) known_ok[b] = 1'b0;
    end

    // Cycles until each band's completion flag is set, at most. A queued
    // epoch pass waits for the active pass and one whole pass per place ahead.
    for (int b = 0; b < 2; b++) begin
      if (u_trk.meas_band_r[b]) band_left[b] = 8'd0;
      else if (u_trk.u_sched.meas_refused_r[b] || last_out[b]) band_left[b] = 8'd1;
      else if (last_s2[b]) band_left[b] = 8'd2;
      else if (last_s1[b]) band_left[b] = 8'd3;
      else if (epoch_active[b]) band_left[b] = 8'(PASS_LIMIT + 3) - 8'(pass_stay);
      else if (epoch_queued[b])
        band_left[b] = 8'(PASS_LIMIT + 4) + 8'(PASS_CYCLES) * 8'(epoch_pos[b])
                       + (u_trk.u_sched.pass_active_r ? 8'(PASS_LIMIT) - 8'(pass_stay) : 8'd0);
      else band_left[b] = 8'd0;
    end
    epoch_left = (band_left[0] > band_left[1] ? band_left[0] : band_left[1]) + 8'd1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || u_trk.u_sched.load) pass_stay <= '0;
    else if (u_trk.u_sched.pass_active_r && pass_stay != '1) pass_stay <= pass_stay + 4'd1;
  end

  always @(posedge i_clk) begin
    if (started && i_rst_n) begin
      h_queue_ptr : assert (u_trk.u_sched.wr_ptr_r
                            == 3'(u_trk.u_sched.rd_ptr_r + 3'(u_trk.u_sched.queue_count_r)));
      h_band_bound : assert (u_trk.u_sched.band_count_r[0] <= 3'(RING_DEPTH)
                             && u_trk.u_sched.band_count_r[1] <= 3'(RING_DEPTH));
      h_band_count_0 : assert (4'(u_trk.u_sched.band_count_r[0]) == queued_of_band[0]
                               + 4'(u_trk.u_sched.pass_active_r && !u_trk.u_sched.pass_r.band));
      h_band_count_1 : assert (4'(u_trk.u_sched.band_count_r[1]) == queued_of_band[1]
                               + 4'(u_trk.u_sched.pass_active_r && u_trk.u_sched.pass_r.band));
      h_mask_band : assert (!u_trk.u_sched.pass_active_r
                            || (u_trk.u_sched.mask_r & (u_trk.u_sched.pass_r.band ? 3'b100 : 3'b011))
                               == u_trk.u_sched.mask_r);
      h_inflight : assert (u_trk.u_sched.inflight_r == pipe_set);
      h_pipe : assert (pipe_ok);
      h_order : assert (order_ok);
      h_owed : assert (owed_ok == '1);
      h_wrote : assert (wrote_ok == '1);
      h_arm : assert (done_seen || landed == '0 || arm_q);
      h_done_q : assert (!done_q || done_seen);
      h_done_seen : assert (!done_seen || landed == 2'b11);
      h_band_stage : assert (stage_ok == 2'b11);
      h_refusal : assert (u_trk.u_sched.meas_refused_r == (land_q & overrun));
      h_refusal_known : assert (known_ok == 2'b11);
      if (!done_seen && !meas_done) h_refused_flag : assert (u_trk.meas_refused_r == (refused != '0));
      else h_refused_clear : assert (!u_trk.meas_refused_r);
      if (meas_done) begin
        h_done : assert (pending == '0 && u_trk.meas_band_r == '0 && u_trk.u_sched.meas_refused_r == '0
                         && !done_seen && landed == 2'b11);
      end

      // Progress of the active pass and of the epoch
      if (u_trk.u_sched.pass_active_r) begin
        h_stay_left : assert (5'(pass_stay) + 5'(mask_count) <= 5'(PASS_LIMIT));
        h_stay_wait : assert (stay_wait_ok);
        if (u_trk.u_sched.mask_r == '0) h_stay_empty : assert (pass_stay == '0);
      end
      if (landed != 2'b11) h_wait_zero : assert (wait_r == '0);
      else if (!done_seen && !meas_done) h_wait : assert (9'(wait_r) + 9'(epoch_left) < 9'(MEAS_END_BOUND));
    end
  end

  // Properties
  always @(posedge i_clk) begin
    if (started && i_rst_n) begin
      if (meas_valid) begin
        a_write_armed : assert (i_meas_arm && arm_q && !done_seen && !meas_done);
        a_write_accepted : assert (accepted[meas.band]);
        a_write_channel : assert (meas.ch < CH_W'(NUM_CH) && meas.band == (meas.ch >= CH_W'(NUM_L1_CH)));
        a_write_once : assert (!wrote[meas.ch[1:0]]);
        a_write_enabled : assert (ch_enabled[meas.ch[1:0]] || enabled_q[meas.ch[1:0]]);
      end
      a_abandon_with_done : assert (!meas_abandon || meas_done);
      if (meas_done) begin
        a_done_armed : assert (i_meas_arm && arm_q && !done_seen);
        a_done_landed : assert (landed == 2'b11);
        a_abandon_refused : assert (meas_abandon == (refused != '0));
        if (!meas_abandon) a_done_complete : assert ((held_next & ~wrote) == '0);
      end
      a_epoch_ends : assert (wait_r < 8'(MEAS_END_BOUND));
      c_done : cover (meas_done && wrote == 3'b111);
      c_second : cover (arm_rise && done_seen);
      c_abandon : cover (meas_done && meas_abandon && wrote != '0);
      c_after_abandon : cover (meas_done && !meas_abandon && abandon_seen && wrote != '0);
    end
  end

endmodule

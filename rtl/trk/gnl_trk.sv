// Tracking engine. The scheduler issues one channel and one pair per cycle
// into the correlator datapath. Host commits and loop updates are held in a
// pending configuration per channel, each with the reciprocal of its code
// rate, until the datapath applies them at a dump boundary or a start pair.
module gnl_trk
  import gnl_pkg::*;
  import gnl_trk_pkg::*;
#(
    parameter  int unsigned NUM_L1_CH = 48,
    parameter  int unsigned NUM_L5_CH = 24,
    parameter  bit          EN_L5     = 1'b1,
    parameter  bit          EN_MPMON  = 1'b1,
    localparam int unsigned NUM_CH    = NUM_L1_CH + (EN_L5 ? NUM_L5_CH : 0)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_l1_pair_valid,
    input  pair_t                     i_l1_pair,
    input  logic      [     SC_W-1:0] i_l1_pair_sc,
    input  logic                      i_l5_pair_valid,
    input  pair_t                     i_l5_pair,
    input  logic      [     SC_W-1:0] i_l5_pair_sc,
    input  logic                      i_cmt_valid,
    input  trk_cmt_t                  i_cmt,
    output logic                      o_cmt_ready,
    output logic                      o_cmt_done_valid,
    output logic      [     CH_W-1:0] o_cmt_done_ch,
    output logic      [    GEN_W-1:0] o_cmt_done_gen,
    input  logic                      i_upd_valid,
    input  nco_upd_t                  i_upd,
    output logic                      o_upd_ready,
    output chip_req_t                 o_chip_req,
    input  logic                      i_chip_valid,
    input  logic      [          1:0] i_chips,
    output logic                      o_dump_valid,
    output dump_t                     o_dump,
    input  logic                      i_dump_ready,
    input  logic                      i_meas_arm,
    input  logic      [     SC_W-1:0] i_meas_sc,
    output logic                      o_meas_valid,
    output meas_t                     o_meas,
    output logic                      o_meas_done,
    output logic                      o_meas_abandon,
    output logic      [NUM_BANDS-1:0] o_overrun,
    output logic                      o_late_upd,
    output logic                      o_dump_drop,
    output logic      [   NUM_CH-1:0] o_ch_enabled,
    input  logic      [SEC_LEN_W-1:0] i_sec_len
);

  localparam int unsigned AW = $clog2(NUM_CH);
  localparam int unsigned CMT_W = $bits(cmt_word_t);
  localparam int unsigned UPD_W = $bits(upd_word_t);

  typedef enum logic [1:0] {
    ING_IDLE,
    ING_RECIP,
    ING_WRITE
  } ingress_e;

  // Per-channel flags
  logic [NUM_CH-1:0] enabled_r;
  logic [NUM_CH-1:0] cmt_pend_r;
  logic [NUM_CH-1:0] start_pend_r;
  logic [NUM_CH-1:0] upd_pend_r;
  logic [NUM_CH-1:0][GEN_W-1:0] gen_r;
  logic [NUM_CH-1:0][1:0] owed_r;

  // Scheduler to datapath
  logic iss_valid;
  logic [AW-1:0] iss_ch;
  pass_t iss_pass;
  logic iss_meas_last;
  logic iss_valid_1_r;
  logic iss_valid_2_r;
  logic [AW-1:0] iss_ch_1_r;
  logic [AW-1:0] iss_ch_2_r;
  logic meas_empty_valid;
  logic meas_empty_band;
  logic [NUM_BANDS-1:0] meas_refused;
  logic retire_valid;
  logic [AW-1:0] retire_ch;

  // Datapath events
  logic ev_valid;
  logic [AW-1:0] ev_ch;
  logic ev_cmt_done;
  logic ev_start;
  logic ev_disable;
  logic [GEN_W-1:0] ev_gen;
  logic ev_upd_clear;
  logic ev_expect;
  logic meas_last_valid;
  logic meas_last_band;
  logic dp_dump_valid;
  dump_t dp_dump;
  logic dump_drop;

  gnl_trk_sched #(
      .NUM_L1_CH(NUM_L1_CH),
      .NUM_CH   (NUM_CH),
      .EN_L5    (EN_L5)
  ) u_sched (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_l1_pair_valid   (i_l1_pair_valid),
      .i_l1_pair         (i_l1_pair),
      .i_l1_pair_sc      (i_l1_pair_sc),
      .i_l5_pair_valid   (i_l5_pair_valid),
      .i_l5_pair         (i_l5_pair),
      .i_l5_pair_sc      (i_l5_pair_sc),
      .i_meas_arm        (i_meas_arm),
      .i_meas_sc         (i_meas_sc),
      .i_serve           (enabled_r | start_pend_r),
      .i_retire_valid    (retire_valid),
      .i_retire_ch       (retire_ch),
      .o_iss_valid       (iss_valid),
      .o_iss_ch          (iss_ch),
      .o_iss_pass        (iss_pass),
      .o_iss_meas_last   (iss_meas_last),
      .o_meas_empty_valid(meas_empty_valid),
      .o_meas_empty_band (meas_empty_band),
      .o_meas_refused    (meas_refused),
      .o_overrun         (o_overrun)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iss_valid_1_r <= 1'b0;
      iss_valid_2_r <= 1'b0;
    end else begin
      iss_valid_1_r <= iss_valid;
      iss_valid_2_r <= iss_valid_1_r;
    end
    iss_ch_1_r <= iss_ch;
    iss_ch_2_r <= iss_ch_1_r;
  end

  // A pending write waits while its channel sits between issue and the
  // event stage, so a service never reads a flag that changes under it.
  logic [2:0]         flight_valid;
  logic [2:0][AW-1:0] flight_ch;

  assign flight_valid = {iss_valid_2_r, iss_valid_1_r, iss_valid};
  assign flight_ch    = {iss_ch_2_r, iss_ch_1_r, iss_ch};

  function automatic logic busy_channel(input logic [AW-1:0] ch, input logic [2:0] valid,
                                        input logic [2:0][AW-1:0] chs);
    return (valid[0] && chs[0] == ch) || (valid[1] && chs[1] == ch) || (valid[2] && chs[2] == ch);
  endfunction

  // Channel numbers past NUM_CH read every flag as clear
  function automatic logic flag_of(input logic [NUM_CH-1:0] flags, input logic [AW-1:0] ch);
    return 32'(ch) < NUM_CH && flags[ch];
  endfunction

  // Commit ingress
  ingress_e cmt_state_r;
  trk_cmt_t cmt_r;
  logic cmt_recip_done;
  code_rate_t cmt_recip;
  code_rate_t cmt_code_rate_r;
  logic [AW-1:0] cmt_ch;
  logic cmt_write;
  logic cmt_now;
  logic cmt_store;
  cmt_word_t cmt_wdata;
  cmt_word_t cmt_rdata;
  logic [CMT_W-1:0] cmt_rdata_bits;

  assign cmt_ch = AW'(cmt_r.ch);
  assign cmt_write = cmt_state_r == ING_WRITE && !busy_channel(cmt_ch, flight_valid, flight_ch);
  assign cmt_store = cmt_write && (cmt_r.kind == CMT_START || flag_of(enabled_r, cmt_ch));
  // A commit to an idle channel completes at once, because a start carries
  // everything. A disable there also drops a start still waiting for its pair.
  assign cmt_now = cmt_write && !cmt_store && !(ev_valid && ev_cmt_done);

  gnl_trk_recip u_cmt_recip (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (cmt_state_r == ING_IDLE && i_cmt_valid),
      .i_rate  (i_cmt.nco.code_rate),
      .o_done  (cmt_recip_done),
      .o_result(cmt_recip)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmt_state_r <= ING_IDLE;
    end else begin
      case (cmt_state_r)
        ING_IDLE:  if (i_cmt_valid) cmt_state_r <= ING_RECIP;
        ING_RECIP: if (cmt_recip_done) cmt_state_r <= ING_WRITE;
        ING_WRITE: if (cmt_store || cmt_now) cmt_state_r <= ING_IDLE;
        default:   cmt_state_r <= ING_IDLE;
      endcase
    end
    if (cmt_state_r == ING_IDLE && i_cmt_valid) cmt_r <= i_cmt;
    if (cmt_recip_done) cmt_code_rate_r <= cmt_recip;
  end

  // Neither port takes a transfer while the unit is in reset
  assign o_cmt_ready = i_rst_n && cmt_state_r == ING_IDLE;

  always_comb begin
    cmt_wdata.kind       = cmt_r.kind;
    cmt_wdata.gen        = cmt_r.gen;
    cmt_wdata.cfg        = cmt_r.cfg;
    cmt_wdata.carr_rate  = cmt_r.nco.carr_rate;
    cmt_wdata.code_rate  = cmt_code_rate_r;
    cmt_wdata.carr_phase = cmt_r.nco.carr_phase;
    cmt_wdata.code_frac  = cmt_r.nco.code_frac;
    cmt_wdata.start_sc   = cmt_r.start_sc;
  end

  gnl_ram_1r1w #(
      .WIDTH(CMT_W),
      .DEPTH(NUM_CH)
  ) u_cmt_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (cmt_store),
      .i_waddr(cmt_ch),
      .i_wdata(CMT_W'(cmt_wdata)),
      .i_re   (iss_valid),
      .i_raddr(iss_ch),
      .o_rdata(cmt_rdata_bits)
  );

  assign cmt_rdata = cmt_word_t'(cmt_rdata_bits);

  // Loop update ingress
  ingress_e upd_state_r;
  logic [AW-1:0] upd_ch_r;
  logic [GEN_W-1:0] upd_gen_r;
  logic [RATE_W-1:0] upd_carr_rate_r;
  logic upd_jump_r;
  jump_dir_e upd_jump_dir_r;
  logic upd_sec_known_r;
  logic [SEC_W-1:0] upd_sec_offset_r;
  logic upd_recip_done;
  code_rate_t upd_recip;
  code_rate_t upd_code_rate_r;
  logic [RATE_W-1:0] upd_step_rate_r;
  logic [AW-1:0] upd_ch;
  logic [GEN_W-1:0] upd_gen;
  logic upd_write;
  logic upd_store;
  upd_word_t upd_wdata;
  upd_word_t upd_rdata;
  logic [UPD_W-1:0] upd_rdata_bits;

  assign upd_ch    = upd_ch_r;
  assign upd_gen   = 32'(upd_ch) < NUM_CH ? gen_r[upd_ch] : '0;
  assign upd_write = upd_state_r == ING_WRITE && !busy_channel(upd_ch, flight_valid, flight_ch);
  assign upd_store = upd_write && flag_of(enabled_r, upd_ch) && upd_gen_r == upd_gen;

  gnl_trk_recip u_upd_recip (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (upd_state_r == ING_IDLE && i_upd_valid),
      .i_rate  (i_upd.code_rate),
      .o_done  (upd_recip_done),
      .o_result(upd_recip)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_state_r <= ING_IDLE;
    end else begin
      case (upd_state_r)
        ING_IDLE:  if (i_upd_valid) upd_state_r <= ING_RECIP;
        ING_RECIP: if (upd_recip_done) upd_state_r <= ING_WRITE;
        ING_WRITE: if (upd_write) upd_state_r <= ING_IDLE;
        default:   upd_state_r <= ING_IDLE;
      endcase
    end
    if (upd_state_r == ING_IDLE && i_upd_valid) begin
      upd_ch_r         <= AW'(i_upd.ch);
      upd_gen_r        <= i_upd.gen;
      upd_carr_rate_r  <= i_upd.carr_rate;
      upd_jump_r       <= i_upd.jump;
      upd_jump_dir_r   <= i_upd.jump_dir;
      upd_sec_known_r  <= i_upd.sec_known;
      upd_sec_offset_r <= i_upd.sec_offset;
    end

    // The rate of a moved interval is formed once here, off the datapath
    if (upd_recip_done) begin
      upd_code_rate_r <= upd_recip;
      if (!upd_jump_r) upd_step_rate_r <= upd_recip.rate;
      else if (upd_jump_dir_r == JUMP_LATE) upd_step_rate_r <= upd_recip.rate - JUMP_RATE;
      else upd_step_rate_r <= upd_recip.rate + JUMP_RATE;
    end
  end

  assign o_upd_ready = i_rst_n && upd_state_r == ING_IDLE;

  always_comb begin
    upd_wdata.gen        = upd_gen_r;
    upd_wdata.carr_rate  = upd_carr_rate_r;
    upd_wdata.code_rate  = upd_code_rate_r;
    upd_wdata.step_rate  = upd_step_rate_r;
    upd_wdata.jump       = upd_jump_r;
    upd_wdata.jump_dir   = upd_jump_dir_r;
    upd_wdata.sec_known  = upd_sec_known_r;
    upd_wdata.sec_offset = upd_sec_offset_r;
  end

  gnl_ram_1r1w #(
      .WIDTH(UPD_W),
      .DEPTH(NUM_CH)
  ) u_upd_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (upd_store),
      .i_waddr(upd_ch),
      .i_wdata(UPD_W'(upd_wdata)),
      .i_re   (iss_valid),
      .i_raddr(iss_ch),
      .o_rdata(upd_rdata_bits)
  );

  assign upd_rdata = upd_word_t'(upd_rdata_bits);

  // Flags, generations and owed updates
  logic dump_drop_owed;
  logic [AW-1:0] dump_drop_ch;
  logic [1:0] upd_owed;
  logic late_pulse;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enabled_r    <= '0;
      cmt_pend_r   <= '0;
      start_pend_r <= '0;
      upd_pend_r   <= '0;
      gen_r        <= '0;
      owed_r       <= '0;
      o_late_upd   <= 1'b0;
    end else begin
      o_late_upd <= late_pulse;
      for (int c = 0; c < NUM_CH; c++) begin
        logic ev_here;
        logic [2:0] owed;
        ev_here = ev_valid && ev_ch == AW'(c);
        owed = 3'(owed_r[c]);

        if (ev_here && ev_cmt_done) begin
          cmt_pend_r[c]   <= 1'b0;
          start_pend_r[c] <= 1'b0;
          gen_r[c]        <= ev_gen;
        end
        if (ev_here && ev_start) enabled_r[c] <= 1'b1;
        if (ev_here && ev_disable) enabled_r[c] <= 1'b0;
        if (ev_here && ev_upd_clear) upd_pend_r[c] <= 1'b0;

        if (cmt_store && cmt_ch == AW'(c)) begin
          cmt_pend_r[c]   <= 1'b1;
          start_pend_r[c] <= cmt_r.kind == CMT_START;
        end
        if (cmt_now && cmt_ch == AW'(c)) begin
          cmt_pend_r[c]   <= 1'b0;
          start_pend_r[c] <= 1'b0;
          gen_r[c]        <= cmt_r.gen;
          upd_pend_r[c]   <= 1'b0;
        end
        if (upd_store && upd_ch == AW'(c)) upd_pend_r[c] <= 1'b1;

        // Dumps that still wait for their loop update
        if (ev_here && ev_expect && owed != 3'd3) owed = owed + 3'd1;
        if (upd_store && upd_ch == AW'(c) && owed != 3'd0) owed = owed - 3'd1;
        if (dump_drop_owed && dump_drop_ch == AW'(c) && owed != 3'd0) owed = owed - 3'd1;
        // Updates still owed at a commit's epoch carry the old generation and
        // are never stored, so every commit restarts the count
        if (ev_here && ev_cmt_done) owed = 3'd0;
        if (cmt_now && cmt_ch == AW'(c)) owed = 3'd0;
        owed_r[c] <= 2'(owed);
      end
    end
  end

  // An update is late when a younger dump has already been closed
  assign upd_owed   = 32'(upd_ch) < NUM_CH ? owed_r[upd_ch] : '0;
  assign late_pulse = upd_store && upd_owed >= 2'd2;

  // Commit completion
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cmt_done_valid <= 1'b0;
    end else begin
      o_cmt_done_valid <= (ev_valid && ev_cmt_done) || cmt_now;
    end
    o_cmt_done_ch  <= (ev_valid && ev_cmt_done) ? CH_W'(ev_ch) : CH_W'(cmt_ch);
    o_cmt_done_gen <= (ev_valid && ev_cmt_done) ? ev_gen : cmt_r.gen;
  end

  logic [GEN_W-1:0] iss_gen;

  assign iss_gen = 32'(iss_ch) < NUM_CH ? gen_r[iss_ch] : '0;

  gnl_trk_dp #(
      .NUM_CH  (NUM_CH),
      .EN_MPMON(EN_MPMON)
  ) u_dp (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_sec_len        (i_sec_len),
      .i_iss_valid      (iss_valid),
      .i_iss_ch         (iss_ch),
      .i_iss_pass       (iss_pass),
      .i_iss_meas_last  (iss_meas_last),
      .i_iss_enabled    (flag_of(enabled_r, iss_ch)),
      .i_iss_cmt_pend   (flag_of(cmt_pend_r, iss_ch)),
      .i_iss_upd_pend   (flag_of(upd_pend_r, iss_ch)),
      .i_iss_gen        (iss_gen),
      .i_cmt_word       (cmt_rdata),
      .i_upd_word       (upd_rdata),
      .o_ev_valid       (ev_valid),
      .o_ev_ch          (ev_ch),
      .o_ev_cmt_done    (ev_cmt_done),
      .o_ev_start       (ev_start),
      .o_ev_disable     (ev_disable),
      .o_ev_gen         (ev_gen),
      .o_ev_upd_clear   (ev_upd_clear),
      .o_ev_expect      (ev_expect),
      .o_chip_req       (o_chip_req),
      .i_chip_valid     (i_chip_valid),
      .i_chips          (i_chips),
      .o_meas_valid     (o_meas_valid),
      .o_meas           (o_meas),
      .o_meas_last_valid(meas_last_valid),
      .o_meas_last_band (meas_last_band),
      .o_dump_valid     (dp_dump_valid),
      .o_dump           (dp_dump),
      .o_retire_valid   (retire_valid),
      .o_retire_ch      (retire_ch)
  );

  gnl_trk_fifo #(
      .DEPTH(NUM_CH)
  ) u_dump_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (dp_dump_valid),
      .i_data (dp_dump),
      .o_drop (dump_drop),
      .o_valid(o_dump_valid),
      .o_data (o_dump),
      .i_ready(i_dump_ready)
  );

  assign o_dump_drop = dump_drop;

  // The drop flag comes a cycle after the push, so keep the pushed channel
  logic dump_partial_r;
  always_ff @(posedge i_clk) begin
    dump_partial_r <= dp_dump.partial;
    dump_drop_ch   <= AW'(dp_dump.ch);
  end

  assign dump_drop_owed = dump_drop && !dump_partial_r;

  // Measurement epoch completion. A band whose epoch pair was refused counts
  // as finished, so the epoch still ends, and is then reported as abandoned.
  logic [NUM_BANDS-1:0] meas_band_r;
  logic [NUM_BANDS-1:0] meas_band_set;
  logic meas_refused_r;
  logic meas_all;

  always_comb begin
    meas_band_set = meas_refused;
    if (meas_last_valid) meas_band_set[meas_last_band] = 1'b1;
    if (meas_empty_valid) meas_band_set[meas_empty_band] = 1'b1;
  end

  assign meas_all = meas_band_r[BAND_L1] && (meas_band_r[BAND_L5] || !EN_L5);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meas_band_r    <= '0;
      meas_refused_r <= 1'b0;
      o_meas_done    <= 1'b0;
      o_meas_abandon <= 1'b0;
    end else begin
      o_meas_done    <= meas_all;
      o_meas_abandon <= meas_all && meas_refused_r;
      if (!i_meas_arm || meas_all) begin
        meas_band_r    <= '0;
        meas_refused_r <= 1'b0;
      end else begin
        meas_band_r    <= meas_band_r | meas_band_set;
        meas_refused_r <= meas_refused_r || (meas_refused != '0);
      end
    end
  end

  assign o_ch_enabled = enabled_r;

`ifndef SYNTHESIS
  // Every channel queued for a pass is served exactly once in it
  logic [NUM_CH-1:0] pass_queued_r;
  logic [NUM_CH-1:0] pass_served_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_queued_r <= '0;
      pass_served_r <= '0;
    end else begin
      if (u_sched.load) begin
        pass_queued_r <= u_sched.load_mask;
        pass_served_r <= '0;
      end else if (iss_valid) begin
        pass_served_r[iss_ch] <= 1'b1;
      end
    end
  end

  a_served_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    iss_valid |-> (pass_queued_r[iss_ch] && !pass_served_r[iss_ch]));
  logic [NUM_CH-1:0] served_now;
  assign served_now = pass_served_r | (iss_valid ? (NUM_CH'(1) << iss_ch) : '0);

  a_pass_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_sched.pass_end |-> (served_now == pass_queued_r));
  a_enabled_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_sched.load |-> ((enabled_r & u_sched.band_mask(
      u_sched.queue_r[u_sched.rd_ptr_r].band
  )) == (u_sched.load_mask & enabled_r)));
  // Only a disable may replace a commit that is still pending
  a_one_pending_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cmt_store || cmt_now) && cmt_r.kind != CMT_DISABLE |-> !cmt_pend_r[cmt_ch]);
  a_cmt_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmt_store |-> !(iss_valid && iss_ch == cmt_ch));
  a_upd_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    upd_store |-> !(iss_valid && iss_ch == upd_ch));
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ev_valid && ev_cmt_done && cmt_now));

  // An armed epoch ends once its pairs have landed, accepted or refused. The
  // bound covers a full queue of passes ahead of the last epoch pass, each
  // with every channel and one pipeline stall.
  localparam int unsigned MEAS_END_BOUND = (2 * RING_DEPTH + 1) * (NUM_CH + 12) + 16;
  logic [NUM_BANDS-1:0] epoch_landed_r;
  logic epoch_landed_all;
  int unsigned epoch_wait_r;

  assign epoch_landed_all = epoch_landed_r[BAND_L1] && (epoch_landed_r[BAND_L5] || !EN_L5);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_meas_arm || meas_all) begin
      epoch_landed_r <= '0;
      epoch_wait_r   <= 0;
    end else begin
      epoch_landed_r <= epoch_landed_r | u_sched.land_meas;
      if (epoch_landed_all) epoch_wait_r <= epoch_wait_r + 1;
    end
  end

  a_epoch_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) epoch_wait_r < MEAS_END_BOUND);
  a_abandon_with_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_meas_abandon |-> o_meas_done);
`endif

endmodule

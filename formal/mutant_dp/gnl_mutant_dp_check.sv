// Miter of gnl_trk_dp against a mutated copy, for the mutant table
module gnl_mutant_dp_check
  import gnl_pkg::*;
  import gnl_trk_pkg::*;
#(
    parameter  int unsigned NUM_CH   = 72,
    parameter  bit          EN_MPMON = 1'b1,
    localparam int unsigned AW       = $clog2(NUM_CH)
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [SEC_LEN_W-1:0] i_sec_len,
    input logic                 i_iss_valid,
    input logic [       AW-1:0] i_iss_ch,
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

  localparam int unsigned STATE_W = $bits(state_t);

  // Outputs of both copies
  typedef struct packed {
    logic             ev_valid;
    logic [AW-1:0]    ev_ch;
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
    logic [AW-1:0]    retire_ch;
  } dp_out_t;

  dp_out_t gold;
  dp_out_t gate;

  gnl_trk_dp #(
      .NUM_CH  (NUM_CH),
      .EN_MPMON(EN_MPMON)
  ) u_gold (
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
      .o_ev_valid       (gold.ev_valid),
      .o_ev_ch          (gold.ev_ch),
      .o_ev_cmt_done    (gold.ev_cmt_done),
      .o_ev_start       (gold.ev_start),
      .o_ev_disable     (gold.ev_disable),
      .o_ev_gen         (gold.ev_gen),
      .o_ev_upd_clear   (gold.ev_upd_clear),
      .o_ev_expect      (gold.ev_expect),
      .o_chip_req       (gold.chip_req),
      .i_chip_valid     (i_chip_valid),
      .i_chips          (i_chips),
      .o_meas_valid     (gold.meas_valid),
      .o_meas           (gold.meas),
      .o_meas_last_valid(gold.meas_last_valid),
      .o_meas_last_band (gold.meas_last_band),
      .o_dump_valid     (gold.dump_valid),
      .o_dump           (gold.dump),
      .o_retire_valid   (gold.retire_valid),
      .o_retire_ch      (gold.retire_ch)
  );

  gnl_trk_dp_mutant #(
      .NUM_CH  (NUM_CH),
      .EN_MPMON(EN_MPMON)
  ) u_gate (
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
      .o_ev_valid       (gate.ev_valid),
      .o_ev_ch          (gate.ev_ch),
      .o_ev_cmt_done    (gate.ev_cmt_done),
      .o_ev_start       (gate.ev_start),
      .o_ev_disable     (gate.ev_disable),
      .o_ev_gen         (gate.ev_gen),
      .o_ev_upd_clear   (gate.ev_upd_clear),
      .o_ev_expect      (gate.ev_expect),
      .o_chip_req       (gate.chip_req),
      .i_chip_valid     (i_chip_valid),
      .i_chips          (i_chips),
      .o_meas_valid     (gate.meas_valid),
      .o_meas           (gate.meas),
      .o_meas_last_valid(gate.meas_last_valid),
      .o_meas_last_band (gate.meas_last_band),
      .o_dump_valid     (gate.dump_valid),
      .o_dump           (gate.dump),
      .o_retire_valid   (gate.retire_valid),
      .o_retire_ch      (gate.retire_ch)
  );

  // State RAM write ports
  logic               gold_we;
  logic [     AW-1:0] gold_waddr;
  logic [STATE_W-1:0] gold_wdata;
  logic               gate_we;
  logic [     AW-1:0] gate_waddr;
  logic [STATE_W-1:0] gate_wdata;

  assign gold_we    = u_gold.ctl_r[10].valid && u_gold.ctl_r[10].live;
  assign gold_waddr = u_gold.ctl_r[10].ch;
  assign gold_wdata = u_gold.st_wr_bits;
  assign gate_we    = u_gate.ctl_r[10].valid && u_gate.ctl_r[10].live;
  assign gate_waddr = u_gate.ctl_r[10].ch;
  assign gate_wdata = u_gate.st_wr_bits;

  // One reset at the start, none after
  logic started = 1'b0;

  always_ff @(posedge i_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  function automatic logic is_e1(input sig_type_e sig, input logic band);
    return EN_MPMON && band == 1'(BAND_L1) && (sig == SIG_E1B || sig == SIG_E1C);
  endfunction

  // An E1 channel's code rate, with and without the move, stays below half a
  // chip per sample
  function automatic logic rate_ok(input state_t st, input logic band);
    return !is_e1(st.cfg.sig, band) || (!st.code_rate.rate[31] && !st.step_rate[31]);
  endfunction

  // Channels written since reset, and the band of each one's last write
  localparam int unsigned SLOTS = 2 ** AW;

  logic [SLOTS-1:0] written_r;
  logic [SLOTS-1:0] band_r;
  logic             rd_written_r;
  logic             s2_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else if (gold_we) begin
      written_r[gold_waddr] <= 1'b1;
    end
    if (gold_we) band_r[gold_waddr] <= u_gold.ctl_r[10].band;
    rd_written_r <= written_r[i_iss_ch];
    s2_written_r <= rd_written_r;
  end

  // Issue. An enabled channel was started by a live service, and the
  // scheduler issues it again only after that service wrote its state. A
  // channel keeps its band.
  always_comb begin
    if (started && i_iss_valid) begin
      if (i_iss_enabled) assume (written_r[i_iss_ch]);
      if (written_r[i_iss_ch]) assume (i_iss_pass.band == band_r[i_iss_ch]);
    end
  end

  // State read and pending words at S1. Both copies read one RAM image
  // (the proof script ties the mutant's read data to the original's), which
  // holds because their write ports are asserted equal below. The read of a
  // written channel keeps the rate bound that every write is asserted to
  // keep. New rates obey the same bound, and a configuration commit keeps
  // the signal type.
  logic  s1_band;
  logic  base_e1;

  assign s1_band = u_gold.s1_r.band;
  assign base_e1 = is_e1(u_gold.base.cfg.sig, s1_band);

  always_comb begin
    if (started && u_gold.s1_r.valid) begin
      if (rd_written_r) assume (rate_ok(u_gold.st_rd, s1_band));
      if (u_gold.start_hit && is_e1(i_cmt_word.cfg.sig, s1_band)) begin
        assume (!i_cmt_word.code_rate.rate[31]);
      end
      if (u_gold.nco_cmt && base_e1) assume (!i_cmt_word.code_rate.rate[31]);
      if (u_gold.upd_ok && base_e1) begin
        assume (!i_upd_word.code_rate.rate[31] && !i_upd_word.step_rate[31]);
      end
      if (u_gold.cfg_cmt) assume (i_cmt_word.cfg.sig == u_gold.st_rd.cfg.sig);
    end
  end

  // Properties. A payload is compared while its valid is high, as gnl_trk
  // and its consumers read it.
  always @(posedge i_clk) begin
    if (started && i_rst_n) begin
      a_ev_valid : assert (gold.ev_valid == gate.ev_valid);
      if (gold.ev_valid) begin
        a_ev_ch : assert (gold.ev_ch == gate.ev_ch);
        a_ev_cmt_done : assert (gold.ev_cmt_done == gate.ev_cmt_done);
        a_ev_start : assert (gold.ev_start == gate.ev_start);
        a_ev_disable : assert (gold.ev_disable == gate.ev_disable);
        a_ev_gen : assert (gold.ev_gen == gate.ev_gen);
        a_ev_upd_clear : assert (gold.ev_upd_clear == gate.ev_upd_clear);
        a_ev_expect : assert (gold.ev_expect == gate.ev_expect);
      end

      a_chip_req_valid : assert (gold.chip_req.valid == gate.chip_req.valid);
      if (gold.chip_req.valid) a_chip_req : assert (gold.chip_req == gate.chip_req);

      a_meas_valid : assert (gold.meas_valid == gate.meas_valid);
      if (gold.meas_valid) a_meas : assert (gold.meas == gate.meas);
      a_meas_last_valid : assert (gold.meas_last_valid == gate.meas_last_valid);
      if (gold.meas_last_valid) a_meas_last_band : assert (gold.meas_last_band == gate.meas_last_band);

      a_dump_valid : assert (gold.dump_valid == gate.dump_valid);
      if (gold.dump_valid) a_dump : assert (gold.dump == gate.dump);

      a_retire_valid : assert (gold.retire_valid == gate.retire_valid);
      if (gold.retire_valid) a_retire_ch : assert (gold.retire_ch == gate.retire_ch);

      // State write-back, on which the shared read rests
      a_we : assert (gold_we == gate_we);
      if (gold_we) begin
        a_waddr : assert (gold_waddr == gate_waddr);
        a_wdata : assert (gold_wdata == gate_wdata);
        a_write_rate : assert (rate_ok(u_gold.ctl_r[10].next, u_gold.ctl_r[10].band));
      end

      // Stage by stage, so that a short induction closes
      if (u_gold.s2_r.valid) a_s2_epoch : assert (u_gold.epoch == u_gate.epoch);
      if (u_gold.s2_r.valid && u_gold.s2_r.live) begin
        a_s2_rate : assert (rate_ok(u_gold.s2_r.base, u_gold.s2_r.band));
      end
      // The rate check of the datapath itself
      if (u_gold.s2_r.valid && u_gold.s2_r.live && u_gold.s2_r.e1) begin
        a_e1_rate : assert (!u_gold.s2_r.base.step_rate[31]
                            && !(u_gold.epoch && u_gold.s2_r.step_rate_new[31]));
      end
    end
  end

  for (genvar k = 3; k <= 10; k++) begin : g_stage
    always @(posedge i_clk) begin
      if (started && i_rst_n) begin
        a_valid : assert (u_gold.ctl_r[k].valid == u_gate.ctl_r[k].valid);
        if (u_gold.ctl_r[k].valid) a_equal : assert (u_gold.ctl_r[k] == u_gate.ctl_r[k]);
        if (u_gold.ctl_r[k].valid && u_gold.ctl_r[k].live) begin
          a_rate : assert (rate_ok(u_gold.ctl_r[k].next, u_gold.ctl_r[k].band));
        end
      end
    end
  end

`ifdef COVER
  // A started E1 channel reaches the last chips of quarter 0 and its boundary
  always @(posedge i_clk) begin
    if (started && i_rst_n && u_gold.s2_r.valid && u_gold.s2_r.live && u_gold.s2_r.e1
        && !u_gold.s2_r.start_hit && s2_written_r && u_gold.s2_r.base.quarter == '0) begin
      c_q0_last2 : cover (u_gold.s2_r.is_last2);
      c_q0_split : cover (u_gold.split);
      c_q0_boundary : cover (u_gold.boundary);
      c_q0_dump : cover (u_gold.epoch && u_gold.s2_r.cmt_epoch);
    end
  end
`endif

endmodule

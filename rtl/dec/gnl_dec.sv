// Decimation, requantization and the snapshot writer.
//
// Each band counts its input strobes, and the count is the SC of the sample,
// so every output is phase-locked to SC. L1 is summed over 10 samples for
// tracking and over 20 for acquisition, and L5 over 2, with blanked samples
// adding zero. Each stream then goes to its own 3-bit requantizer, and the
// acquisition stream also feeds the snapshot writer.
module gnl_dec
  import gnl_pkg::*;
#(
    parameter bit EN_L5 = 1'b1
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  dec_cfg_t                      i_cfg,
    output dec_status_t                   o_status,
    input  logic                          i_l1_valid,
    input  iq_t                           i_l1,
    input  logic                          i_l1_blank,
    input  logic                          i_l5_valid,
    input  iq_t                           i_l5,
    input  logic                          i_l5_blank,
    input  logic                          i_sample_restart,
    output logic                          o_l1_pair_valid,
    output pair_t                         o_l1_pair,
    output logic        [       SC_W-1:0] o_l1_pair_sc,
    output logic                          o_l5_pair_valid,
    output pair_t                         o_l5_pair,
    output logic        [       SC_W-1:0] o_l5_pair_sc,
    input  logic                          i_cap_start,
    output logic                          o_cap_busy,
    output logic                          o_cap_done,
    output logic                          o_cap_abort,
    output logic        [       SC_W-1:0] o_cap_sc,
    output logic                          o_snap_we,
    output logic        [    SNAP_AW-1:0] o_snap_addr,
    output logic        [SNAP_WORD_W-1:0] o_snap_wdata
);

  localparam int unsigned TRK_SAMPLES = L1_PAIR_SAMPLES / 2;
  localparam int unsigned TRK_W = SMP_W + $clog2(TRK_SAMPLES);
  localparam int unsigned ACQ_W = TRK_W + 1;
  localparam int unsigned L5_SAMPLES = L5_PAIR_SAMPLES / 2;
  localparam int unsigned L5_W = SMP_W + $clog2(L5_SAMPLES);
  localparam int unsigned L1_PHASE_W = $clog2(L1_PAIR_SAMPLES);
  localparam int unsigned MS_W = $clog2(ACQ_MS_SAMPLES);
  localparam int unsigned COUNT_W = 5;

  // L1 sample count, the low half carries into the high half a cycle later
  logic [SC_W/2-1:0] l1_sc_lo_r;
  logic [SC_W/2-1:0] l1_sc_hi_r;
  logic              l1_carry_r;
  logic [  SC_W-1:0] l1_sc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l1_sc_lo_r <= '0;
      l1_sc_hi_r <= '0;
      l1_carry_r <= 1'b0;
    end else begin
      l1_carry_r <= i_l1_valid && l1_sc_lo_r == '1;
      if (i_l1_valid) l1_sc_lo_r <= l1_sc_lo_r + 1'b1;
      if (l1_carry_r) l1_sc_hi_r <= l1_sc_hi_r + 1'b1;
    end
  end

  assign l1_sc = {l1_sc_hi_r, l1_sc_lo_r};

  // Position within the pair and within the acquisition millisecond
  logic [L1_PHASE_W-1:0] l1_phase_r;
  logic [      MS_W-1:0] l1_ms_r;
  logic                  l1_first;
  logic                  l1_last;
  logic                  l1_second_half;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l1_phase_r <= '0;
      l1_ms_r    <= '0;
    end else if (i_l1_valid) begin
      if (l1_phase_r == L1_PHASE_W'(L1_PAIR_SAMPLES - 1)) begin
        l1_phase_r <= '0;
        l1_ms_r    <= (l1_ms_r == MS_W'(ACQ_MS_SAMPLES - 1)) ? '0 : l1_ms_r + 1'b1;
      end else begin
        l1_phase_r <= l1_phase_r + 1'b1;
      end
    end
  end

  assign l1_first = l1_phase_r == '0 || l1_phase_r == L1_PHASE_W'(TRK_SAMPLES);
  assign l1_last        = l1_phase_r == L1_PHASE_W'(TRK_SAMPLES - 1)
                       || l1_phase_r == L1_PHASE_W'(L1_PAIR_SAMPLES - 1);
  assign l1_second_half = l1_phase_r >= L1_PHASE_W'(TRK_SAMPLES);

  // L1 integrate and dump over 10 samples
  logic signed [  TRK_W-1:0] l1_acc_i_r;
  logic signed [  TRK_W-1:0] l1_acc_q_r;
  logic        [COUNT_W-1:0] l1_blanks_r;
  logic signed [  TRK_W-1:0] l1_acc_i;
  logic signed [  TRK_W-1:0] l1_acc_q;
  logic        [COUNT_W-1:0] l1_blanks;

  always_comb begin
    l1_acc_i  = (l1_first ? '0 : l1_acc_i_r) + (i_l1_blank ? '0 : TRK_W'(i_l1.i));
    l1_acc_q  = (l1_first ? '0 : l1_acc_q_r) + (i_l1_blank ? '0 : TRK_W'(i_l1.q));
    l1_blanks = (l1_first ? '0 : l1_blanks_r) + COUNT_W'(i_l1_blank);
  end

  logic                      trk_valid_r;
  logic                      trk_second_r;
  logic signed [  TRK_W-1:0] trk_i_r;
  logic signed [  TRK_W-1:0] trk_q_r;
  logic        [COUNT_W-1:0] trk_blanks_r;
  logic signed [  TRK_W-1:0] half_i_r;
  logic signed [  TRK_W-1:0] half_q_r;
  logic        [COUNT_W-1:0] half_blanks_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l1_acc_i_r    <= '0;
      l1_acc_q_r    <= '0;
      l1_blanks_r   <= '0;
      trk_valid_r   <= 1'b0;
      trk_second_r  <= 1'b0;
      trk_i_r       <= '0;
      trk_q_r       <= '0;
      trk_blanks_r  <= '0;
      half_i_r      <= '0;
      half_q_r      <= '0;
      half_blanks_r <= '0;
    end else begin
      trk_valid_r <= i_l1_valid && l1_last;
      if (i_l1_valid) begin
        l1_acc_i_r  <= l1_acc_i;
        l1_acc_q_r  <= l1_acc_q;
        l1_blanks_r <= l1_blanks;
        if (l1_last) begin
          trk_second_r <= l1_second_half;
          trk_i_r      <= l1_acc_i;
          trk_q_r      <= l1_acc_q;
          trk_blanks_r <= l1_blanks;
        end
        if (l1_last && !l1_second_half) begin
          half_i_r      <= l1_acc_i;
          half_q_r      <= l1_acc_q;
          half_blanks_r <= l1_blanks;
        end
      end
    end
  end

  // L1 tracking requantizer and pair
  logic  l1_rq_valid;
  smp3_t l1_rq_smp;
  logic  l1_rq_second_r;

  gnl_dec_rq #(
      .SUM_W(TRK_W)
  ) u_rq_l1_trk (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg  (i_cfg.l1_trk),
      .i_valid(trk_valid_r),
      .i_re   (trk_i_r),
      .i_im   (trk_q_r),
      .i_blank(trk_blanks_r >= COUNT_W'(TRK_SAMPLES / 2)),
      .o_valid(l1_rq_valid),
      .o_smp  (l1_rq_smp),
      .o_level(o_status.l1_trk_level)
  );

  logic  [SC_W-1:0] l1_first_sc_r;
  smp3_t            l1_s0_r;
  logic             l1_pair_valid_r;
  pair_t            l1_pair_r;
  logic  [SC_W-1:0] l1_pair_sc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l1_rq_second_r  <= 1'b0;
      l1_first_sc_r   <= '0;
      l1_s0_r         <= '0;
      l1_pair_valid_r <= 1'b0;
      l1_pair_r       <= '0;
      l1_pair_sc_r    <= '0;
    end else begin
      l1_rq_second_r  <= trk_second_r;
      l1_pair_valid_r <= l1_rq_valid && l1_rq_second_r;
      if (i_l1_valid && l1_phase_r == '0) l1_first_sc_r <= l1_sc;
      if (l1_rq_valid && !l1_rq_second_r) l1_s0_r <= l1_rq_smp;
      if (l1_rq_valid && l1_rq_second_r) begin
        l1_pair_r    <= '{s1: l1_rq_smp, s0: l1_s0_r};
        l1_pair_sc_r <= l1_first_sc_r;
      end
    end
  end

  assign o_l1_pair_valid = l1_pair_valid_r;
  assign o_l1_pair       = l1_pair_r;
  assign o_l1_pair_sc    = l1_pair_sc_r;

  // Acquisition sum over 20 samples
  logic                      acq_valid_r;
  logic signed [  ACQ_W-1:0] acq_i_r;
  logic signed [  ACQ_W-1:0] acq_q_r;
  logic        [COUNT_W-1:0] acq_blanks_r;
  logic                      acq_tag_in_r;
  logic                      acq_tag_r;
  logic                      acq_tag_rq_r;
  logic                      first_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acq_valid_r  <= 1'b0;
      acq_i_r      <= '0;
      acq_q_r      <= '0;
      acq_blanks_r <= '0;
      acq_tag_in_r <= 1'b0;
      acq_tag_r    <= 1'b0;
      acq_tag_rq_r <= 1'b0;
    end else begin
      acq_valid_r <= trk_valid_r && trk_second_r;
      if (i_l1_valid && l1_phase_r == '0) acq_tag_in_r <= first_tag;
      if (trk_valid_r && trk_second_r) begin
        acq_i_r      <= ACQ_W'(half_i_r) + ACQ_W'(trk_i_r);
        acq_q_r      <= ACQ_W'(half_q_r) + ACQ_W'(trk_q_r);
        acq_blanks_r <= half_blanks_r + trk_blanks_r;
        acq_tag_r    <= acq_tag_in_r;
      end
      if (acq_valid_r) acq_tag_rq_r <= acq_tag_r;
    end
  end

  logic       acq_rq_valid;
  smp3_t      acq_rq_smp;
  snap_byte_t acq_byte;

  gnl_dec_rq #(
      .SUM_W(ACQ_W)
  ) u_rq_l1_acq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg  (i_cfg.l1_acq),
      .i_valid(acq_valid_r),
      .i_re   (acq_i_r),
      .i_im   (acq_q_r),
      .i_blank(acq_blanks_r >= COUNT_W'(TRK_SAMPLES)),
      .o_valid(acq_rq_valid),
      .o_smp  (acq_rq_smp),
      .o_level(o_status.l1_acq_level)
  );

  always_comb begin
    acq_byte.i      = acq_rq_smp.i;
    acq_byte.q      = acq_rq_smp.q;
    acq_byte.blank  = acq_rq_smp.blank;
    acq_byte.parity = ^{acq_rq_smp.i, acq_rq_smp.q, acq_rq_smp.blank};
  end

  // Snapshot writer
  gnl_dec_snap u_snap (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cap_start     (i_cap_start),
      .i_sample_restart(i_sample_restart),
      .i_first_valid   (i_l1_valid && l1_phase_r == '0),
      .i_first_aligned (l1_ms_r == '0),
      .i_first_sc      (l1_sc),
      .o_first_tag     (first_tag),
      .i_byte_valid    (acq_rq_valid),
      .i_byte_tag      (acq_tag_rq_r),
      .i_byte          (acq_byte),
      .o_cap_busy      (o_cap_busy),
      .o_cap_done      (o_cap_done),
      .o_cap_abort     (o_cap_abort),
      .o_cap_sc        (o_cap_sc),
      .o_snap_we       (o_snap_we),
      .o_snap_addr     (o_snap_addr),
      .o_snap_wdata    (o_snap_wdata)
  );

  // L5 chain
  if (EN_L5) begin : g_l5
    logic [SC_W/2-1:0] l5_sc_lo_r;
    logic [SC_W/2-1:0] l5_sc_hi_r;
    logic              l5_carry_r;
    logic              l5_first;
    logic              l5_last;
    logic              l5_second_half;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        l5_sc_lo_r <= '0;
        l5_sc_hi_r <= '0;
        l5_carry_r <= 1'b0;
      end else begin
        l5_carry_r <= i_l5_valid && l5_sc_lo_r == '1;
        if (i_l5_valid) l5_sc_lo_r <= l5_sc_lo_r + 1'b1;
        if (l5_carry_r) l5_sc_hi_r <= l5_sc_hi_r + 1'b1;
      end
    end

    assign l5_first       = !l5_sc_lo_r[0];
    assign l5_last        = l5_sc_lo_r[0];
    assign l5_second_half = l5_sc_lo_r[1];

    // L5 integrate and dump over 2 samples
    logic signed [L5_W-1:0] l5_acc_i_r;
    logic signed [L5_W-1:0] l5_acc_q_r;
    logic                   l5_blank_r;
    logic                   l5_sum_valid_r;
    logic                   l5_sum_second_r;
    logic signed [L5_W-1:0] l5_sum_i_r;
    logic signed [L5_W-1:0] l5_sum_q_r;
    logic                   l5_sum_blank_r;
    logic signed [L5_W-1:0] l5_acc_i;
    logic signed [L5_W-1:0] l5_acc_q;

    always_comb begin
      l5_acc_i = (l5_first ? '0 : l5_acc_i_r) + (i_l5_blank ? '0 : L5_W'(i_l5.i));
      l5_acc_q = (l5_first ? '0 : l5_acc_q_r) + (i_l5_blank ? '0 : L5_W'(i_l5.q));
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        l5_acc_i_r      <= '0;
        l5_acc_q_r      <= '0;
        l5_blank_r      <= 1'b0;
        l5_sum_valid_r  <= 1'b0;
        l5_sum_second_r <= 1'b0;
        l5_sum_i_r      <= '0;
        l5_sum_q_r      <= '0;
        l5_sum_blank_r  <= 1'b0;
      end else begin
        l5_sum_valid_r <= i_l5_valid && l5_last;
        if (i_l5_valid) begin
          l5_acc_i_r <= l5_acc_i;
          l5_acc_q_r <= l5_acc_q;
          l5_blank_r <= i_l5_blank;
          if (l5_last) begin
            l5_sum_second_r <= l5_second_half;
            l5_sum_i_r      <= l5_acc_i;
            l5_sum_q_r      <= l5_acc_q;
            l5_sum_blank_r  <= i_l5_blank || l5_blank_r;
          end
        end
      end
    end

    logic  l5_rq_valid;
    smp3_t l5_rq_smp;
    logic  l5_rq_second_r;

    gnl_dec_rq #(
        .SUM_W(L5_W)
    ) u_rq_l5_trk (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_cfg  (i_cfg.l5_trk),
        .i_valid(l5_sum_valid_r),
        .i_re   (l5_sum_i_r),
        .i_im   (l5_sum_q_r),
        .i_blank(l5_sum_blank_r),
        .o_valid(l5_rq_valid),
        .o_smp  (l5_rq_smp),
        .o_level(o_status.l5_trk_level)
    );

    logic  [SC_W-1:0] l5_first_sc_r;
    smp3_t            l5_s0_r;
    logic             l5_pair_valid_r;
    pair_t            l5_pair_r;
    logic  [SC_W-1:0] l5_pair_sc_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        l5_rq_second_r  <= 1'b0;
        l5_first_sc_r   <= '0;
        l5_s0_r         <= '0;
        l5_pair_valid_r <= 1'b0;
        l5_pair_r       <= '0;
        l5_pair_sc_r    <= '0;
      end else begin
        l5_rq_second_r  <= l5_sum_second_r;
        l5_pair_valid_r <= l5_rq_valid && l5_rq_second_r;
        if (i_l5_valid && l5_sc_lo_r[1:0] == 2'd0) l5_first_sc_r <= {l5_sc_hi_r, l5_sc_lo_r};
        if (l5_rq_valid && !l5_rq_second_r) l5_s0_r <= l5_rq_smp;
        if (l5_rq_valid && l5_rq_second_r) begin
          l5_pair_r    <= '{s1: l5_rq_smp, s0: l5_s0_r};
          l5_pair_sc_r <= l5_first_sc_r;
        end
      end
    end

    assign o_l5_pair_valid = l5_pair_valid_r;
    assign o_l5_pair       = l5_pair_r;
    assign o_l5_pair_sc    = l5_pair_sc_r;
  end else begin : g_no_l5
    /* verilator lint_off UNUSEDSIGNAL */  // L5 ports stay in the L1-only build
    logic unused_l5;
    assign unused_l5             = ^{i_l5_valid, i_l5, i_l5_blank, i_cfg.l5_trk};
    /* verilator lint_on UNUSEDSIGNAL */

    assign o_l5_pair_valid       = 1'b0;
    assign o_l5_pair             = '0;
    assign o_l5_pair_sc          = '0;
    assign o_status.l5_trk_level = '0;
  end

`ifndef SYNTHESIS
  a_l1_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_l1_valid |=> !i_l1_valid ##1 !i_l1_valid);

  a_l5_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_l5_valid |=> !i_l5_valid ##1 !i_l5_valid);

  a_l1_pair_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_l1_pair_valid |-> o_l1_pair_sc % SC_W'(L1_PAIR_SAMPLES) == 0);

  a_l5_pair_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_l5_pair_valid |-> o_l5_pair_sc[1:0] == 2'b00);

  a_capture_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_cap_done |-> o_cap_sc % SC_W'(CAPTURE_ALIGN) == 0);
`endif

endmodule

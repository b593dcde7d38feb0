// Front end of both bands across the two clock domains. The sample side
// captures the ADC codes and the time mark and pushes one word per sample
// clock into the asynchronous FIFO. The core side pops at most one word every
// three cycles, numbers it with SC and passes each band to gnl_fe_band. The
// AGC words travel back to the sample side through a request and acknowledge.
module gnl_fe
  import gnl_pkg::*;
#(
    parameter bit EN_L5 = 1'b1
) (
    // Sample domain, reset already synchronized to i_sample_clk
    input  logic                            i_sample_clk,
    input  logic                            i_sample_rst_n,
    input  adc_iq_t                         i_l1,
    input  adc_iq_t                         i_l5,
    input  logic                            i_time_mark,
    output logic            [    AGC_W-1:0] o_agc_l1,
    output logic            [    AGC_W-1:0] o_agc_l5,
    // Core domain, reset already synchronized to i_clk
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  fe_band_cfg_t    [NUM_BANDS-1:0] i_cfg,
    output fe_band_status_t [NUM_BANDS-1:0] o_status,
    output fe_evt_t                         o_evt,
    output logic                            o_smp_valid,
    output iq_t                             o_smp_l1,
    output iq_t                             o_smp_l5,
    output logic            [     SC_W-1:0] o_sc,
    output logic                            o_smp_tmark,
    input  logic            [NUM_BANDS-1:0] i_blank_valid,
    input  logic            [NUM_BANDS-1:0] i_blank
);

  localparam int unsigned BANDS = EN_L5 ? 2 : 1;
  localparam int unsigned IQ_W = $bits(adc_iq_t);
  localparam int unsigned FIFO_W = BANDS * IQ_W + 1;
  localparam int unsigned SC_HALF = SC_W / 2;

  // ------------------------------------------------------------------
  // Sample domain
  // ------------------------------------------------------------------
  logic              mark_sync;
  logic              mark_prev_r;
  logic [FIFO_W-1:0] wr_data;

  // The codes are delayed by the depth of the mark synchronizer, so a mark
  // lands on the sample taken at the same edge as the mark.
  gnl_delay #(
      .WIDTH(BANDS * IQ_W),
      .DEPTH(2)
  ) u_code_delay (
      .i_clk  (i_sample_clk),
      .i_rst_n(i_sample_rst_n),
      .i_d    (EN_L5 ? (BANDS * IQ_W)'({i_l1, i_l5}) : (BANDS * IQ_W)'(i_l1)),
      .o_q    (wr_data[FIFO_W-1:1])
  );

  gnl_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_mark_sync (
      .i_clk  (i_sample_clk),
      .i_rst_n(i_sample_rst_n),
      .i_d    (i_time_mark),
      .o_q    (mark_sync)
  );

  always_ff @(posedge i_sample_clk) begin
    if (!i_sample_rst_n) begin
      mark_prev_r <= 1'b0;
    end else begin
      mark_prev_r <= mark_sync;
    end
  end

  assign wr_data[0] = mark_sync && !mark_prev_r;

  // ------------------------------------------------------------------
  // Clock crossing
  // ------------------------------------------------------------------
  logic                    rd_valid;
  logic       [FIFO_W-1:0] rd_data;
  logic                    rd_lost;
  logic                    rd_ready;
  logic                    rd_restart;
  fifo_word_t              word;

  /* verilator lint_off PINCONNECTEMPTY */  // The sample side pushes every cycle and needs no write status.
  gnl_async_fifo #(
      .WIDTH(FIFO_W)
  ) u_fifo (
      .i_wr_clk     (i_sample_clk),
      .i_wr_rst_n   (i_sample_rst_n),
      .i_wr_valid   (1'b1),
      .i_wr_data    (wr_data),
      .o_wr_ready   (),
      .o_wr_overflow(),
      .o_wr_run     (),
      .i_rd_clk     (i_clk),
      .i_rd_rst_n   (i_rst_n),
      .o_rd_valid   (rd_valid),
      .o_rd_data    (rd_data),
      .o_rd_lost    (rd_lost),
      .i_rd_ready   (rd_ready),
      .o_rd_restart (rd_restart)
  );
  // verilator lint_on PINCONNECTEMPTY

  always_comb begin
    word       = '0;
    word.l1    = rd_data[FIFO_W-1-:IQ_W];
    word.tmark = rd_data[0];
    word.lost  = rd_lost;
    if (EN_L5) begin
      word.l5 = rd_data[1+:IQ_W];
    end
  end

  // ------------------------------------------------------------------
  // Core domain: pop, number and present
  // ------------------------------------------------------------------
  logic       [        1:0] gap_r;
  logic                     pop;
  logic                     smp_valid_r;
  fifo_word_t               smp_r;
  logic       [SC_HALF-1:0] sc_lo_r;
  logic       [SC_HALF-1:0] sc_hi_r;
  logic                     sc_carry_r;

  // One word every third cycle at most
  assign rd_ready = gap_r == '0;
  assign pop = rd_valid && rd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r       <= '0;
      smp_valid_r <= 1'b0;
      smp_r       <= '0;
    end else begin
      smp_valid_r <= pop;
      if (pop) begin
        gap_r <= 2'(MIN_SAMPLE_GAP - 1);
        smp_r <= word;
      end else if (gap_r != '0) begin
        gap_r <= gap_r - 1'b1;
      end
    end
  end

  // SC in two halves. The upper half takes its carry a cycle late, which the
  // three-cycle sample gap leaves room for.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sc_lo_r    <= '0;
      sc_hi_r    <= '0;
      sc_carry_r <= 1'b0;
    end else begin
      sc_carry_r <= smp_valid_r && (sc_lo_r == '1);
      if (smp_valid_r) begin
        sc_lo_r <= sc_lo_r + 1'b1;
      end
      if (sc_carry_r) begin
        sc_hi_r <= sc_hi_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_smp_valid <= 1'b0;
      o_sc        <= '0;
      o_smp_tmark <= 1'b0;
      o_evt       <= '0;
    end else begin
      o_smp_valid          <= smp_valid_r;
      o_smp_tmark          <= smp_valid_r && smp_r.tmark;
      o_evt.tmark          <= smp_valid_r && smp_r.tmark;
      o_evt.samples_lost   <= smp_valid_r && smp_r.lost;
      o_evt.sample_restart <= rd_restart;
      if (smp_valid_r) begin
        o_sc <= {sc_hi_r, sc_lo_r};
      end
    end
  end

  // ------------------------------------------------------------------
  // Bands
  // ------------------------------------------------------------------
  logic [AGC_W-1:0] agc_core[BANDS];
  iq_t              band_smp[BANDS];

  for (genvar band = 0; band < BANDS; band++) begin : g_band
    gnl_fe_band u_band (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_cfg        (i_cfg[band]),
        .i_valid      (smp_valid_r),
        .i_raw        ((band == BAND_L1) ? smp_r.l1 : smp_r.l5),
        .i_sc_low     (sc_lo_r[14:0]),
        .o_smp        (band_smp[band]),
        .o_status     (o_status[band]),
        .o_agc_word   (agc_core[band]),
        .i_blank_valid(i_blank_valid[band]),
        .i_blank      (i_blank[band])
    );
  end

  assign o_smp_l1 = band_smp[BAND_L1];

  // AGC words to the sample domain, resent whenever the crossing is free
  logic [BANDS-1:0] agc_busy;
  logic [AGC_W-1:0] agc_sample[BANDS];

  for (genvar band = 0; band < BANDS; band++) begin : g_agc
    /* verilator lint_off PINCONNECTEMPTY */  // The RF chip takes the word as a level, so the strobe is unused.
    gnl_sync_req_ack #(
        .WIDTH(AGC_W)
    ) u_agc_sync (
        .i_src_clk  (i_clk),
        .i_src_rst_n(i_rst_n),
        .i_src_valid(!agc_busy[band]),
        .i_src_data (agc_core[band]),
        .o_src_busy (agc_busy[band]),
        .i_dst_clk  (i_sample_clk),
        .i_dst_rst_n(i_sample_rst_n),
        .o_dst_valid(),
        .o_dst_data (agc_sample[band])
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  assign o_agc_l1 = agc_sample[BAND_L1];

  if (EN_L5) begin : g_l5
    assign o_smp_l5 = band_smp[BAND_L5];
    assign o_agc_l5 = agc_sample[BAND_L5];
  end else begin : g_no_l5
    logic l5_unused;

    assign l5_unused         = ^{i_cfg[BAND_L5], i_blank_valid[BAND_L5], i_blank[BAND_L5]};
    assign o_smp_l5          = '0;
    assign o_agc_l5          = '0;
    assign o_status[BAND_L5] = '0;
  end

`ifndef SYNTHESIS
  // Sample path rules
  a_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_smp_valid |=> !o_smp_valid [* 2])
  else $error("gnl_fe: samples closer than %0d cycles", MIN_SAMPLE_GAP);

  a_sc_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_smp_valid ##1 (!o_smp_valid [* 0: $]) ##1 o_smp_valid |-> o_sc == $past(
      o_sc
  ) + 1)
  else $error("gnl_fe: SC did not advance by one");

  a_tmark_with_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_smp_tmark |-> o_smp_valid)
  else $error("gnl_fe: time mark without a sample");
`endif

endmodule

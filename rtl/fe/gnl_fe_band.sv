// Core-side front end of one band: DC removal, ADC health flags, input
// histogram and AGC word. A sample enters with its raw codes and the low bits
// of its SC, which fix the window boundaries. The histogram and the DC loop
// both wait for the blank decision of gnl_imit and leave blanked samples out,
// the DC loop by applying each sample's update when the next sample enters.
// After a mostly blanked window the DC loop takes every sample of the next
// window, so an offset above the blank threshold cannot hold it for good.
module gnl_fe_band
  import gnl_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  fe_band_cfg_t                i_cfg,
    input  logic                        i_valid,
    input  adc_iq_t                     i_raw,
    input  logic            [   15-1:0] i_sc_low,
    output iq_t                         o_smp,
    output fe_band_status_t             o_status,
    output logic            [AGC_W-1:0] o_agc_word,
    input  logic                        i_blank_valid,
    input  logic                        i_blank
);

  localparam int unsigned DC_FRAC = 15;
  localparam int unsigned ACC_W = SMP_W + DC_FRAC;
  localparam int unsigned CODE_W = 2 * ADC_W;
  localparam int unsigned BIN_IDX_W = $clog2(HIST_BINS);
  localparam int unsigned METRIC_W = HIST_W + 2;

  // Window ends, taken from the low SC bits
  logic [14:0] hist_mask;
  logic [14:0] stuck_mask;
  logic        hist_end;
  logic        stuck_end;

  assign hist_mask  = 15'((32'd1 << i_cfg.agc_win_log2) - 1);
  assign stuck_mask = 15'((32'd1 << i_cfg.stuck_win_log2) - 1);
  assign hist_end   = (i_sc_low & hist_mask) == hist_mask;
  assign stuck_end  = (i_sc_low & stuck_mask) == stuck_mask;

  // ------------------------------------------------------------------
  // Blank decision
  // ------------------------------------------------------------------
  logic    late_valid;
  adc_iq_t late_raw;
  logic    late_end;
  logic    window_full;
  logic    dc_escape_r;
  logic    loop_blank;

  // Raw codes wait for the blank decision. They enter a cycle ahead of the
  // registered sample output, hence the extra stage.
  gnl_delay #(
      .WIDTH(2 + CODE_W),
      .DEPTH(BLANK_LAT + 1)
  ) u_blank_wait (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    ({i_valid, i_raw, i_valid && hist_end}),
      .o_q    ({late_valid, late_raw, late_end})
  );

  // ------------------------------------------------------------------
  // DC removal
  // ------------------------------------------------------------------
  logic signed [  SMP_W-1:0] x_i;
  logic signed [  SMP_W-1:0] x_q;
  adc_iq_t                   prev_raw_r;
  logic signed [  SMP_W-1:0] prev_x_i;
  logic signed [  SMP_W-1:0] prev_x_q;
  logic                      prev_blank_r;
  logic                      prev_blank;
  logic signed [  ACC_W-1:0] acc_i_r;
  logic signed [  ACC_W-1:0] acc_q_r;
  logic signed [  SMP_W-1:0] dc_i;
  logic signed [  SMP_W-1:0] dc_q;
  logic signed [  ACC_W-1:0] round_i;
  logic signed [  ACC_W-1:0] round_q;
  logic signed [ACC_W+1-1:0] diff_i_r;
  logic signed [ACC_W+1-1:0] diff_q_r;
  logic                      step_r;
  logic                      step_blank_r;

  assign x_i        = SMP_W'(signed'(i_raw.i)) <<< SMP_FRAC;
  assign x_q        = SMP_W'(signed'(i_raw.q)) <<< SMP_FRAC;
  assign prev_x_i   = SMP_W'(signed'(prev_raw_r.i)) <<< SMP_FRAC;
  assign prev_x_q   = SMP_W'(signed'(prev_raw_r.q)) <<< SMP_FRAC;

  // Blank decision of the previous sample. At a three-cycle gap it arrives
  // in the same cycle as the next sample, so it is taken straight from the
  // port then, and from the held copy at any longer gap. The escape is folded
  // in on arrival because it may change before the next sample enters.
  assign loop_blank = i_blank && !dc_escape_r;
  assign prev_blank = late_valid ? loop_blank : prev_blank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_blank_r <= 1'b0;
    end else if (late_valid) begin
      prev_blank_r <= loop_blank;
    end
  end

  // The estimate is rounded, not truncated: a truncated one leaves every
  // sample half an LSB high, which a strong tone turns into a DC line about
  // 10 dB below the noise that correlates like a weak signal.
  localparam logic signed [ACC_W-1:0] DC_HALF = ACC_W'(1) <<< (DC_FRAC - 1);

  assign round_i = acc_i_r + DC_HALF;
  assign round_q = acc_q_r + DC_HALF;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cfg.dc_shift == '0) begin
      dc_i <= '0;
      dc_q <= '0;
    end else begin
      dc_i <= SMP_W'(round_i >>> DC_FRAC);
      dc_q <= SMP_W'(round_q >>> DC_FRAC);
    end
  end

  // A sample enters the update of the sample before it, whose blank decision
  // is back by then. The rounded estimate follows two cycles later, in time
  // for the next sample at a three-cycle gap. After a reset the held sample is
  // zero, so the first update adds nothing to the cleared estimate.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_raw_r   <= '0;
      step_r       <= 1'b0;
      step_blank_r <= 1'b0;
    end else begin
      step_r <= i_valid;
      if (i_valid) begin
        prev_raw_r   <= i_raw;
        step_blank_r <= prev_blank;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_smp    <= '0;
      diff_i_r <= '0;
      diff_q_r <= '0;
    end else if (i_valid) begin
      o_smp.i  <= x_i - dc_i;
      o_smp.q  <= x_q - dc_q;
      diff_i_r <= ((ACC_W + 1)'(prev_x_i) <<< DC_FRAC) - (ACC_W + 1)'(acc_i_r);
      diff_q_r <= ((ACC_W + 1)'(prev_x_q) <<< DC_FRAC) - (ACC_W + 1)'(acc_q_r);
    end
  end

  // A shift of zero turns the loop off and clears the estimate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cfg.dc_shift == '0) begin
      acc_i_r <= '0;
      acc_q_r <= '0;
    end else if (step_r && !step_blank_r) begin
      acc_i_r <= acc_i_r + ACC_W'(diff_i_r >>> i_cfg.dc_shift);
      acc_q_r <= acc_q_r + ACC_W'(diff_q_r >>> i_cfg.dc_shift);
    end
  end

  // ------------------------------------------------------------------
  // Stuck bits and saturation
  // ------------------------------------------------------------------
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] seen_one_r;
  logic [CODE_W-1:0] seen_zero_r;
  logic [CODE_W-1:0] seen_one_nxt;
  logic [CODE_W-1:0] seen_zero_nxt;
  logic              sat_r;
  logic              sat_nxt;
  logic [CODE_W-1:0] stuck_r;
  logic              saturated_r;

  assign code = {i_raw.i, i_raw.q};
  assign seen_one_nxt = seen_one_r | code;
  assign seen_zero_nxt = seen_zero_r | ~code;
  assign sat_nxt = sat_r || (i_raw.i == 4'sd7) || (i_raw.i == -4'sd8) || (i_raw.q == 4'sd7) ||
      (i_raw.q == -4'sd8);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_one_r  <= '0;
      seen_zero_r <= '0;
      sat_r       <= 1'b0;
      stuck_r     <= '0;
      saturated_r <= 1'b0;
    end else if (i_valid) begin
      if (stuck_end) begin
        stuck_r     <= ~(seen_one_nxt & seen_zero_nxt);
        saturated_r <= sat_nxt;
        seen_one_r  <= '0;
        seen_zero_r <= '0;
        sat_r       <= 1'b0;
      end else begin
        seen_one_r  <= seen_one_nxt;
        seen_zero_r <= seen_zero_nxt;
        sat_r       <= sat_nxt;
      end
    end
  end

  // ------------------------------------------------------------------
  // Histogram
  // ------------------------------------------------------------------
  logic [BIN_IDX_W-1:0]             bin_i;
  logic [BIN_IDX_W-1:0]             bin_q;
  logic [HIST_BINS-1:0][HIST_W-1:0] hist_pass_r;
  logic [HIST_BINS-1:0][HIST_W-1:0] hist_all_r;
  logic [HIST_BINS-1:0][HIST_W-1:0] hist_r;
  logic [   HIST_W-1:0]             blanked_r;
  logic [   HIST_W-1:0]             blank_limit_r;
  logic                             window_done_r;

  assign bin_i = late_raw.i[ADC_W-1] ? ~late_raw.i[BIN_IDX_W-1:0] : late_raw.i[BIN_IDX_W-1:0];
  assign bin_q = late_raw.q[ADC_W-1] ? ~late_raw.q[BIN_IDX_W-1:0] : late_raw.q[BIN_IDX_W-1:0];

  function automatic logic [HIST_W-1:0] count_up(input logic [HIST_W-1:0] count,
                                                 input logic [1:0] step);
    logic [HIST_W:0] sum;
    sum = {1'b0, count} + (HIST_W + 1)'(step);
    return sum[HIST_W] ? '1 : sum[HIST_W-1:0];
  endfunction

  // Blanked-count limit, floor(agc_blank_limit * 2^agc_win_log2 / 256)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blank_limit_r <= '0;
    end else begin
      blank_limit_r <= HIST_W'(({15'd0, i_cfg.agc_blank_limit} << i_cfg.agc_win_log2) >> 8);
    end
  end

  // A mostly blanked window publishes its full counts and puts the next
  // window into the DC escape
  assign window_full = blanked_r > blank_limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_pass_r   <= '0;
      hist_all_r    <= '0;
      hist_r        <= '0;
      blanked_r     <= '0;
      window_done_r <= 1'b0;
      dc_escape_r   <= 1'b0;
    end else begin
      window_done_r <= late_valid && late_end;
      if (window_done_r) begin
        hist_r      <= window_full ? hist_all_r : hist_pass_r;
        dc_escape_r <= window_full;
        hist_pass_r <= '0;
        hist_all_r  <= '0;
        blanked_r   <= '0;
      end else if (late_valid) begin
        for (int unsigned bin = 0; bin < HIST_BINS; bin++) begin
          hist_all_r[bin] <= count_up(
              hist_all_r[bin], {1'b0, bin_i == BIN_IDX_W'(bin)} + {1'b0, bin_q == BIN_IDX_W'(bin)}
          );
          if (!i_blank) begin
            hist_pass_r[bin] <= count_up(
                hist_pass_r[bin],
                {1'b0, bin_i == BIN_IDX_W'(bin)} + {1'b0, bin_q == BIN_IDX_W'(bin)}
            );
          end
        end
        blanked_r <= blanked_r + HIST_W'(i_blank);
      end
    end
  end

  // ------------------------------------------------------------------
  // AGC
  // ------------------------------------------------------------------
  logic                published_r;
  logic                pairs_valid_r;
  logic                metric_valid_r;
  logic [METRIC_W-2:0] pair_lo_r;
  logic [METRIC_W-2:0] pair_hi_r;
  logic [METRIC_W-1:0] metric_r;
  logic [   AGC_W-1:0] agc_r;
  logic [     AGC_W:0] agc_up;
  logic [     AGC_W:0] agc_down;

  assign agc_up   = {1'b0, agc_r} + (AGC_W + 1)'(i_cfg.agc_step);
  assign agc_down = {1'b0, agc_r} - (AGC_W + 1)'(i_cfg.agc_step);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      published_r    <= 1'b0;
      pairs_valid_r  <= 1'b0;
      metric_valid_r <= 1'b0;
      pair_lo_r      <= '0;
      pair_hi_r      <= '0;
      metric_r       <= '0;
      agc_r          <= '0;
    end else begin
      published_r    <= window_done_r;
      pairs_valid_r  <= published_r;
      metric_valid_r <= pairs_valid_r;

      // Upper half of the histogram
      if (published_r) begin
        pair_lo_r <= (METRIC_W - 1)'(hist_r[4]) + (METRIC_W - 1)'(hist_r[5]);
        pair_hi_r <= (METRIC_W - 1)'(hist_r[6]) + (METRIC_W - 1)'(hist_r[7]);
      end
      if (pairs_valid_r) begin
        metric_r <= METRIC_W'(pair_lo_r) + METRIC_W'(pair_hi_r);
      end

      // Step the gain once per window
      if (!i_cfg.agc_en) begin
        agc_r <= i_cfg.agc_manual;
      end else if (metric_valid_r) begin
        if (metric_r > METRIC_W'(i_cfg.agc_target)) begin
          agc_r <= agc_down[AGC_W] ? '0 : agc_down[AGC_W-1:0];
        end else if (metric_r < METRIC_W'(i_cfg.agc_target)) begin
          agc_r <= agc_up[AGC_W] ? '1 : agc_up[AGC_W-1:0];
        end
      end
    end
  end

  assign o_agc_word = agc_r;

  // Status
  always_comb begin
    o_status           = '0;
    o_status.agc_word  = agc_r;
    o_status.hist      = hist_r;
    o_status.stuck     = stuck_r;
    o_status.saturated = saturated_r;
    o_status.dc_escape = dc_escape_r;
    o_status.dc_i      = dc_i;
    o_status.dc_q      = dc_q;
  end

`ifndef SYNTHESIS
  // Blank feedback timing and histogram bounds
  a_blank_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_blank_valid == late_valid)
  else $error("gnl_fe_band: blank decision not %0d cycles after its sample", BLANK_LAT);

  a_sample_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid [* 2])
  else $error("gnl_fe_band: samples closer than three cycles");

  a_no_update_at_publish :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_done_r |-> !late_valid)
  else $error("gnl_fe_band: histogram update collided with publishing");

  // DC loop gating
  logic decision_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decision_wait_r <= 1'b0;
    end else if (i_valid) begin
      decision_wait_r <= 1'b1;
    end else if (late_valid) begin
      decision_wait_r <= 1'b0;
    end
  end

  a_dc_decision_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !decision_wait_r || late_valid)
  else $error("gnl_fe_band: DC update before the blank decision of its sample");

  a_dc_rounded_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !step_r && !$past(step_r))
  else $error("gnl_fe_band: sample entered before the previous DC update was rounded");

  logic dc_no_update;

  assign dc_no_update = !(step_r && !step_blank_r) && i_cfg.dc_shift != '0;

  a_dc_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dc_no_update |=> $stable(
      {acc_i_r, acc_q_r}
  ))
  else $error("gnl_fe_band: DC estimate moved without an update of a passed sample");

  // DC escape
  a_escape_at_window_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !window_done_r |=> $stable(dc_escape_r))
  else $error("gnl_fe_band: DC escape changed inside a window");

  a_escape_before_next_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late_valid && late_end |=> !late_valid [* 2])
  else $error("gnl_fe_band: blank decision arrived before the DC escape of its window was set");

  a_escape_takes_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late_valid && dc_escape_r |=> !prev_blank_r)
  else $error("gnl_fe_band: DC loop held a sample during the escape");
`endif

endmodule

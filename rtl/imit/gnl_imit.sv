// Interference mitigation for one band.
//
// A pulse blanker zeroes samples whose I or Q magnitude crosses the threshold,
// and the hold-off samples after them, and returns each decision to gnl_fe
// BLANK_LAT cycles after the sample came in. Two adaptive notches follow in
// cascade, and the result is rounded back to the input format.
module gnl_imit
  import gnl_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // blank_frac_log2 is read by gnl_fe, not here
    input  imit_cfg_t    i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output imit_status_t o_status,
    input  logic         i_valid,
    input  iq_t          i_smp,
    output logic         o_blank_valid,
    output logic         o_blank,
    output logic         o_valid,
    output iq_t          o_smp,
    output logic         o_smp_blank
);

  localparam int unsigned X_W = 16;
  localparam int unsigned CMP_W = SMP_W + 1;
  localparam int unsigned X_SHIFT = 4;
  localparam int unsigned NOTCH_LAT = 3;
  localparam int unsigned FLAG_DELAY = NUM_NOTCH * NOTCH_LAT;
  localparam logic signed [SMP_W-1:0] SMP_MAX = {1'b0, {(SMP_W - 1) {1'b1}}};
  localparam logic signed [SMP_W-1:0] SMP_MIN = {1'b1, {(SMP_W - 1) {1'b0}}};

  // Threshold test
  logic signed [CMP_W-1:0] thresh;
  logic signed [CMP_W-1:0] smp_i;
  logic signed [CMP_W-1:0] smp_q;
  logic                    trigger;

  assign thresh = $signed({2'b00, i_cfg.blank_thresh});
  assign smp_i  = CMP_W'(i_smp.i);
  assign smp_q  = CMP_W'(i_smp.q);

  always_comb begin
    trigger = i_cfg.blank_en && ((smp_i > thresh) || (smp_i + thresh < 0)
                                 || (smp_q > thresh) || (smp_q + thresh < 0));
  end

  logic s1_valid_r;
  logic s1_trigger_r;
  iq_t  s1_smp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r   <= 1'b0;
      s1_trigger_r <= 1'b0;
      s1_smp_r     <= '0;
    end else begin
      s1_valid_r <= i_valid;
      if (i_valid) begin
        s1_trigger_r <= trigger;
        s1_smp_r     <= i_smp;
      end
    end
  end

  // Hold-off
  logic        [    7:0] holdoff_r;
  logic                  blank;
  logic                  s2_valid_r;
  logic                  s2_blank_r;
  logic signed [X_W-1:0] s2_re_r;
  logic signed [X_W-1:0] s2_im_r;

  assign blank = s1_trigger_r || (holdoff_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holdoff_r  <= '0;
      s2_valid_r <= 1'b0;
      s2_blank_r <= 1'b0;
      s2_re_r    <= '0;
      s2_im_r    <= '0;
    end else begin
      s2_valid_r <= s1_valid_r;
      if (!i_cfg.blank_en) begin
        holdoff_r <= '0;
      end else if (s1_valid_r && s1_trigger_r) begin
        holdoff_r <= i_cfg.blank_holdoff;
      end else if (s1_valid_r && holdoff_r != '0) begin
        holdoff_r <= holdoff_r - 8'd1;
      end
      if (s1_valid_r) begin
        s2_blank_r <= blank;
        s2_re_r    <= blank ? '0 : X_W'(s1_smp_r.i) <<< X_SHIFT;
        s2_im_r    <= blank ? '0 : X_W'(s1_smp_r.q) <<< X_SHIFT;
      end
    end
  end

  assign o_blank_valid = s2_valid_r;
  assign o_blank       = s2_blank_r;

  // Blanked-sample count
  logic [31:0] blank_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blank_count_r <= '0;
    end else if (s2_valid_r && s2_blank_r && blank_count_r != '1) begin
      blank_count_r <= blank_count_r + 32'd1;
    end
  end

  // Notch cascade
  logic                  notch_valid[NUM_NOTCH+1];
  logic signed [X_W-1:0] notch_re   [NUM_NOTCH+1];
  logic signed [X_W-1:0] notch_im   [NUM_NOTCH+1];

  assign notch_valid[0] = s2_valid_r;
  assign notch_re[0]    = s2_re_r;
  assign notch_im[0]    = s2_im_r;

  for (genvar n = 0; n < NUM_NOTCH; n++) begin : g_notch
    gnl_imit_notch u_notch (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_en       (i_cfg.notch_en[n]),
        .i_track    (i_cfg.notch_track[n]),
        .i_freq_init(i_cfg.notch_freq_init[n]),
        .i_mu_log2  (i_cfg.notch_mu_log2),
        .i_rho_log2 (i_cfg.notch_rho_log2),
        .i_valid    (notch_valid[n]),
        .i_re       (notch_re[n]),
        .i_im       (notch_im[n]),
        .o_valid    (notch_valid[n+1]),
        .o_re       (notch_re[n+1]),
        .o_im       (notch_im[n+1]),
        .o_freq     (o_status.notch_freq[n]),
        .o_depth    (o_status.notch_depth[n])
    );
  end

  assign o_status.blank_count = blank_count_r;

  // Blank flag rides alongside the notches
  logic flag_blank;

  gnl_delay #(
      .WIDTH(1),
      .DEPTH(FLAG_DELAY)
  ) u_flag_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (s2_blank_r && s2_valid_r),
      .o_q    (flag_blank)
  );

  // Round back to the sample format
  function automatic logic signed [SMP_W-1:0] to_sample(input logic signed [X_W-1:0] value);
    logic signed [X_W:0] rounded;
    rounded = ($signed({value[X_W-1], value}) + (X_W + 1)'(1 << (X_SHIFT - 1))) >>> X_SHIFT;
    if (rounded > (X_W + 1)'(SMP_MAX)) return SMP_MAX;
    if (rounded < (X_W + 1)'(SMP_MIN)) return SMP_MIN;
    return SMP_W'(rounded);
  endfunction

  logic out_valid_r;
  logic out_blank_r;
  iq_t  out_smp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_blank_r <= 1'b0;
      out_smp_r   <= '0;
    end else begin
      out_valid_r <= notch_valid[NUM_NOTCH];
      if (notch_valid[NUM_NOTCH]) begin
        out_blank_r <= flag_blank;
        out_smp_r.i <= flag_blank ? '0 : to_sample(notch_re[NUM_NOTCH]);
        out_smp_r.q <= flag_blank ? '0 : to_sample(notch_im[NUM_NOTCH]);
      end
    end
  end

  assign o_valid     = out_valid_r;
  assign o_smp       = out_smp_r;
  assign o_smp_blank = out_blank_r;

`ifndef SYNTHESIS
  a_sample_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid ##1 !i_valid);

  a_blank_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##BLANK_LAT o_blank_valid);

  a_output_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> ##(FLAG_DELAY+1) o_valid);

  a_zero_when_blank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && o_smp_blank |-> o_smp == '0);
`endif

endmodule

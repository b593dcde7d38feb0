// Per-channel commit generation, pending, reservation and record flags, and
// the signal type of each channel's last start
module gnl_time_flags
  import gnl_pkg::*;
#(
    parameter  int unsigned NUM_L1_CH = 48,
    parameter  int unsigned NUM_L5_CH = 24,
    parameter  bit          EN_L5     = 1'b1,
    parameter  bit          EN_MPMON  = 1'b1,
    localparam int unsigned NUM_CH    = NUM_L1_CH + (EN_L5 ? NUM_L5_CH : 0),
    localparam int unsigned CH_SLOTS  = 1 << CH_W
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // Command engine
    input  logic                                i_cmt_fire,
    input  logic                                i_bump,
    input  logic      [    CH_W-1:0]            i_ch,
    input  cmt_kind_e                           i_kind,
    input  sig_type_e                           i_sig,
    input  logic      [  CHIP_W-1:0]            i_code_len,
    input  logic                                i_rec_corr,
    input  sig_type_e                           i_shadow_sig,
    input  logic      [  CHIP_W-1:0]            i_shadow_len,
    input  logic      [  NUM_CH-1:0]            i_enabled,
    // Completions from gnl_trk
    input  logic                                i_cmt_done_valid,
    input  logic      [    CH_W-1:0]            i_cmt_done_ch,
    input  logic      [   GEN_W-1:0]            i_cmt_done_gen,
    output logic                                o_evt_cmt_done,
    // Job queue
    input  logic                                i_reserve_valid,
    input  logic      [    CH_W-1:0]            i_reserve_ch,
    input  logic      [   JOB_W-1:0]            i_reserve_job,
    input  logic                                i_release_valid,
    input  logic      [    CH_W-1:0]            i_release_ch,
    // Flags
    output logic      [  NUM_CH-1:0][GEN_W-1:0] o_gen,
    output logic      [  NUM_CH-1:0]            o_pending,
    output logic      [  NUM_CH-1:0]            o_reserved,
    output logic      [  NUM_CH-1:0]            o_rec_corr,
    // Channel state word and signal types
    input  logic      [    CH_W-1:0]            i_state_ch,
    output logic      [        31:0]            o_state_word,
    output sig_type_e [CH_SLOTS-1:0]            o_sig_all,
    output sig_type_e                           o_ch_sig,
    output logic                                o_sig_bad,
    output logic                                o_sig_differs,
    output logic                                o_sec_busy
);

  logic      [NUM_CH-1:0][JOB_W-1:0] res_job_r;
  logic      [NUM_CH-1:0][      1:0] last_kind_r;
  sig_type_e [NUM_CH-1:0]            sig;

  gnl_time_sig #(
      .NUM_L1_CH(NUM_L1_CH),
      .NUM_L5_CH(NUM_L5_CH),
      .EN_L5    (EN_L5),
      .EN_MPMON (EN_MPMON)
  ) u_sig (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start_we   (i_bump && i_kind == CMT_START),
      .i_start_ch   (i_ch),
      .i_start_sig  (i_sig),
      .i_start_len  (i_code_len),
      .i_ch         (i_ch),
      .i_shadow_sig (i_shadow_sig),
      .i_shadow_len (i_shadow_len),
      .o_ch_sig     (o_ch_sig),
      .o_sig_bad    (o_sig_bad),
      .o_sig_differs(o_sig_differs),
      .i_enabled    (i_enabled),
      .i_pending    (o_pending),
      .o_sig        (sig),
      .o_sec_busy   (o_sec_busy)
  );

  always_comb begin
    o_sig_all = {CH_SLOTS{SIG_CA}};
    for (int ch = 0; ch < NUM_CH; ch++) o_sig_all[ch] = sig[ch];
  end

  // A done for a commit that a later disable replaced carries an older
  // generation and leaves the channel pending
  logic done_current;

  always_comb begin
    done_current = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (i_cmt_done_valid && 32'(i_cmt_done_ch) == ch && i_cmt_done_gen == o_gen[ch]) begin
        done_current = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_gen <= '0;
      o_pending <= '0;
      o_reserved <= '0;
      res_job_r <= '0;
      last_kind_r <= '0;
      o_rec_corr <= '0;
      o_evt_cmt_done <= 1'b0;
    end else begin
      o_evt_cmt_done <= done_current;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        // A new commit in the same cycle as a done keeps the channel pending
        if (i_cmt_fire && 32'(i_ch) == ch) begin
          o_pending[ch] <= 1'b1;
        end else if (done_current && 32'(i_cmt_done_ch) == ch) begin
          o_pending[ch] <= 1'b0;
        end

        if (i_bump && 32'(i_ch) == ch) begin
          o_gen[ch] <= o_gen[ch] + 1'b1;
          last_kind_r[ch] <= i_kind;
          if (i_kind == CMT_CFG || i_kind == CMT_START) o_rec_corr[ch] <= i_rec_corr;
        end

        if (i_release_valid && 32'(i_release_ch) == ch) o_reserved[ch] <= 1'b0;
        if (i_reserve_valid && 32'(i_reserve_ch) == ch) begin
          o_reserved[ch] <= 1'b1;
          res_job_r[ch]  <= i_reserve_job;
        end
      end
    end
  end

  // Channel state word, with every channel number in range
  logic [CH_SLOTS-1:0]            pending_all;
  logic [CH_SLOTS-1:0]            enabled_all;
  logic [CH_SLOTS-1:0]            reserved_all;
  logic [CH_SLOTS-1:0][GEN_W-1:0] gen_all;
  logic [CH_SLOTS-1:0][JOB_W-1:0] res_job_all;
  logic [CH_SLOTS-1:0][      1:0] last_kind_all;

  assign pending_all = CH_SLOTS'(o_pending);
  assign enabled_all = CH_SLOTS'(i_enabled);
  assign reserved_all = CH_SLOTS'(o_reserved);
  assign gen_all = $bits(gen_all)'(o_gen);
  assign res_job_all = $bits(res_job_all)'(res_job_r);
  assign last_kind_all = $bits(last_kind_all)'(last_kind_r);

  assign o_state_word = {
    14'd0,
    o_sig_all[i_state_ch],
    1'b0,
    res_job_all[i_state_ch],
    2'd0,
    last_kind_all[i_state_ch],
    gen_all[i_state_ch],
    1'b0,
    reserved_all[i_state_ch],
    enabled_all[i_state_ch],
    pending_all[i_state_ch]
  };

`ifndef SYNTHESIS
  // Commits only name channels of the build
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmt_fire |-> 32'(i_ch) < NUM_CH);
`endif

endmodule

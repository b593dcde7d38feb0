// Signal type and code length of every channel's last start. The command
// engine checks a channel's staged shadow against them, because a running
// channel keeps the type and code of its start. The secondary-code registers
// may change only while no channel started as E1-C runs or has a commit pending.
module gnl_time_sig
  import gnl_pkg::*;
#(
    parameter  int unsigned NUM_L1_CH = 48,
    parameter  int unsigned NUM_L5_CH = 24,
    parameter  bit          EN_L5     = 1'b1,
    parameter  bit          EN_MPMON  = 1'b1,
    localparam int unsigned NUM_CH    = NUM_L1_CH + (EN_L5 ? NUM_L5_CH : 0)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // Starts sent to gnl_trk
    input  logic                   i_start_we,
    input  logic      [  CH_W-1:0] i_start_ch,
    input  sig_type_e              i_start_sig,
    input  logic      [CHIP_W-1:0] i_start_len,
    // Engine channel and its staged shadow
    input  logic      [  CH_W-1:0] i_ch,
    input  sig_type_e              i_shadow_sig,
    input  logic      [CHIP_W-1:0] i_shadow_len,
    output sig_type_e              o_ch_sig,
    output logic                   o_sig_bad,
    output logic                   o_sig_differs,
    // Channel flags
    input  logic      [NUM_CH-1:0] i_enabled,
    input  logic      [NUM_CH-1:0] i_pending,
    output sig_type_e [NUM_CH-1:0] o_sig,
    output logic                   o_sec_busy
);

  sig_type_e [NUM_CH-1:0]             sig_r;
  logic      [NUM_CH-1:0][CHIP_W-1:0] len_r;
  logic      [CHIP_W-1:0]             ch_len_r;

  assign o_sig = sig_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sig_r <= {NUM_CH{SIG_CA}};
      len_r <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (i_start_we && 32'(i_start_ch) == ch) begin
          sig_r[ch] <= i_start_sig;
          len_r[ch] <= i_start_len;
        end
      end
    end
  end

  // Engine channel's entry, registered because the engine reads it only after
  // the shadow copy, many cycles after it picked the channel
  localparam int unsigned CH_SLOTS = 1 << CH_W;

  sig_type_e [CH_SLOTS-1:0]             sig_all;
  logic      [CH_SLOTS-1:0][CHIP_W-1:0] len_all;

  always_comb begin
    sig_all = {CH_SLOTS{SIG_CA}};
    len_all = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      sig_all[ch] = sig_r[ch];
      len_all[ch] = len_r[ch];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ch_sig <= SIG_CA;
      ch_len_r <= '0;
    end else begin
      o_ch_sig <= sig_all[i_ch];
      ch_len_r <= len_all[i_ch];
    end
  end

  // Shadow checks
  logic shadow_e1;
  assign shadow_e1 = (i_shadow_sig == SIG_E1B) || (i_shadow_sig == SIG_E1C);
  assign o_sig_bad = (i_shadow_sig != SIG_CA && !shadow_e1)
                     || (shadow_e1 && (!EN_MPMON || 32'(i_ch) >= NUM_L1_CH));
  assign o_sig_differs = (i_shadow_sig != o_ch_sig) || (i_shadow_len != ch_len_r);

  // Secondary-code lock. A CANCEL of an E1-C start keeps it, because the start
  // can still reach its pair first and run until the disable lands.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sec_busy <= 1'b0;
    end else begin
      o_sec_busy <= 1'b0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (sig_r[ch] == SIG_E1C && (i_enabled[ch] || i_pending[ch])) o_sec_busy <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // L5 channels and L1-only builds never hold an E1 type
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_type_check
    if (ch >= NUM_L1_CH || !EN_MPMON) begin : g_ca_only
      assert property (@(posedge i_clk) disable iff (!i_rst_n) sig_r[ch] == SIG_CA);
    end
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start_we |-> i_start_sig inside {SIG_CA, SIG_E1B, SIG_E1C});
`endif

endmodule

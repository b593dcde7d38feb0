// Channel shadow registers. The host's words sit in a one-port RAM that a sweep
// fills with the reset values after every core reset, L1 and L5 channels each
// with their own loop gains. The command engine copies one channel's shadow
// into the staging registers, and we decode and check that copy here.
module gnl_time_shadow
  import gnl_pkg::*;
  import gnl_reg_pkg::*;
#(
    parameter  int unsigned NUM_L1_CH = 48,
    parameter  int unsigned NUM_L5_CH = 24,
    parameter  bit          EN_L5     = 1'b1,
    parameter  bit          EN_MPMON  = 1'b1,
    localparam int unsigned NUM_CH    = NUM_L1_CH + (EN_L5 ? NUM_L5_CH : 0),
    localparam int unsigned WORD_W    = 5
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    output logic                   o_sweep_last,
    // Host and engine access
    input  logic                   i_en,
    input  logic                   i_we,
    input  logic      [  CH_W-1:0] i_ch,
    input  logic      [WORD_W-1:0] i_word,
    input  logic      [      31:0] i_wdata,
    output logic      [      31:0] o_rdata,
    // Staged copy of one channel
    input  logic                   i_stage_we,
    input  logic      [WORD_W-1:0] i_stage_word,
    input  logic      [  SC_W-1:0] i_sc,
    output logic      [  SC_W-1:0] o_sc_margin,
    output chan_cfg_t              o_cfg,
    output code_cfg_t              o_code,
    output loop_cfg_t              o_loop,
    output nco_set_t               o_nco,
    output logic      [  SC_W-1:0] o_start_sc,
    output logic                   o_taps_bad,
    output logic                   o_code_bad,
    output logic                   o_margin_bad
);

  localparam int unsigned WORDS = CH_SHADOW_WORDS;
  localparam int unsigned RAM_DEPTH = NUM_CH * WORDS;
  localparam int unsigned RAM_AW = $clog2(RAM_DEPTH);

  // Word indices within a channel block
  localparam int unsigned W_TAP01 = 0;
  localparam int unsigned W_TAP23 = 1;
  localparam int unsigned W_TAP45 = 2;
  localparam int unsigned W_TAP6 = 3;
  localparam int unsigned W_POLY = 4;
  localparam int unsigned W_INIT = 5;
  localparam int unsigned W_LEN = 6;
  localparam int unsigned W_CTRL = 7;
  localparam int unsigned W_PLL = 8;
  localparam int unsigned W_FD = 9;
  localparam int unsigned W_LOOP = 10;
  localparam int unsigned W_CARR_RATE = 11;
  localparam int unsigned W_CODE_RATE = 12;
  localparam int unsigned W_CARR_PHASE = 13;
  localparam int unsigned W_CODE_FRAC = 14;
  localparam int unsigned W_START_LO = 15;
  localparam int unsigned W_START_HI = 16;

  // Reset values, with the loop gains of the channel's band
  function automatic logic [31:0] shadow_reset(input int unsigned word, input logic l5);
    unique case (word)
      W_TAP01: return 32'h0080_0100;
      W_TAP23: return 32'h0000_0080;
      W_TAP45: return 32'h0380_0380;
      W_TAP6:  return 32'h0000_0300;
      W_LEN:   return 32'h03FF_0000;
      W_PLL:   return l5 ? CH_LOOP_PLL_RESET_L5 : CH_LOOP_PLL_RESET;
      W_FD:    return l5 ? CH_LOOP_FD_RESET_L5 : CH_LOOP_FD_RESET;
      W_LOOP:  return l5 ? CH_LOOP_CTRL_RESET_L5 : CH_LOOP_CTRL_RESET;
      default: return 32'h0;
    endcase
  endfunction

  // Field bits of each word, the rest are reserved and read as zero
  function automatic logic [31:0] shadow_mask(input int unsigned word);
    unique case (word)
      W_TAP01, W_TAP23, W_TAP45: return 32'h03FF_03FF;
      W_TAP6: return 32'h0003_03FF;
      W_POLY, W_INIT, W_LEN: return 32'h3FFF_3FFF;
      W_CTRL: return 32'h0FFF_0FFF;
      W_LOOP: return 32'h001F_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic logic [RAM_AW-1:0] shadow_addr(input logic [CH_W-1:0] ch,
                                                    input logic [WORD_W-1:0] word);
    return RAM_AW'(32'(ch) * WORDS + 32'(word));
  endfunction

  // Reset sweep
  logic              sweep_r;
  logic [RAM_AW-1:0] sweep_addr_r;
  logic [WORD_W-1:0] sweep_word_r;
  logic [  CH_W-1:0] sweep_ch_r;
  logic              sweep_l5;

  assign o_sweep_last = sweep_r && (32'(sweep_addr_r) == RAM_DEPTH - 1);
  assign sweep_l5 = 32'(sweep_ch_r) >= NUM_L1_CH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= 1'b1;
      sweep_addr_r <= '0;
      sweep_word_r <= '0;
      sweep_ch_r <= '0;
    end else if (sweep_r) begin
      sweep_addr_r <= sweep_addr_r + 1'b1;
      if (32'(sweep_word_r) == WORDS - 1) begin
        sweep_word_r <= '0;
        sweep_ch_r   <= sweep_ch_r + 1'b1;
      end else begin
        sweep_word_r <= sweep_word_r + 1'b1;
      end
      if (o_sweep_last) sweep_r <= 1'b0;
    end
  end

  // Shadow RAM
  logic              ram_en;
  logic              ram_we;
  logic [RAM_AW-1:0] ram_addr;
  logic [      31:0] ram_wdata;

  always_comb begin
    if (sweep_r) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = sweep_addr_r;
      ram_wdata = shadow_reset(32'(sweep_word_r), sweep_l5);
    end else begin
      ram_en = i_en;
      ram_we = i_we;
      ram_addr = shadow_addr(i_ch, i_word);
      ram_wdata = i_wdata & shadow_mask(32'(i_word));
    end
  end

  gnl_ram_1p #(
      .WIDTH(32),
      .DEPTH(RAM_DEPTH)
  ) u_shadow (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(o_rdata)
  );

  // Staging registers
  logic [WORDS-1:0][31:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      for (int word = 0; word < WORDS; word++) begin
        if (i_stage_we && 32'(i_stage_word) == word) stage_r[word] <= o_rdata;
      end
    end
  end

  // Staged fields
  always_comb begin
    o_cfg = '0;
    o_cfg.tap_off[0] = stage_r[W_TAP01][CH_TAP_LO_LSB+:TAP_OFF_W];
    o_cfg.tap_off[1] = stage_r[W_TAP01][CH_TAP_HI_LSB+:TAP_OFF_W];
    o_cfg.tap_off[2] = stage_r[W_TAP23][CH_TAP_LO_LSB+:TAP_OFF_W];
    o_cfg.tap_off[3] = stage_r[W_TAP23][CH_TAP_HI_LSB+:TAP_OFF_W];
    o_cfg.tap_off[4] = stage_r[W_TAP45][CH_TAP_LO_LSB+:TAP_OFF_W];
    o_cfg.tap_off[5] = stage_r[W_TAP45][CH_TAP_HI_LSB+:TAP_OFF_W];
    o_cfg.tap_off[6] = stage_r[W_TAP6][CH_TAP_LO_LSB+:TAP_OFF_W];
    o_cfg.rec_corr = stage_r[W_TAP6][CH_TAP6_REC_CORR_BIT];
    o_cfg.rec_meas = stage_r[W_TAP6][CH_TAP6_REC_MEAS_BIT];
    if (!EN_MPMON) begin
      o_cfg.tap_off[0] = '0;
      o_cfg.tap_off[1] = '0;
      o_cfg.tap_off[5] = '0;
      o_cfg.tap_off[6] = '0;
    end

    o_code = '0;
    o_code.poly_a = stage_r[W_POLY][CODE_A_LSB+:CHIP_W];
    o_code.poly_b = stage_r[W_POLY][CODE_B_LSB+:CHIP_W];
    o_code.init_a = stage_r[W_INIT][CODE_A_LSB+:CHIP_W];
    o_code.init_b = stage_r[W_INIT][CODE_B_LSB+:CHIP_W];
    o_code.len_a = stage_r[W_LEN][CODE_A_LSB+:CHIP_W];
    o_code.code_len = stage_r[W_LEN][CODE_B_LSB+:CHIP_W];
    o_code.stages_a = stage_r[W_CTRL][CODE_CTRL_STAGES_A_LSB+:4];
    o_code.stages_b = stage_r[W_CTRL][CODE_CTRL_STAGES_B_LSB+:4];
    o_code.out_inv = stage_r[W_CTRL][CODE_CTRL_OUT_INV_BIT];
    o_code.use_mem = stage_r[W_CTRL][CODE_CTRL_USE_MEM_BIT];
    o_code.mem_base = stage_r[W_CTRL][CODE_CTRL_MEM_BASE_LSB+:12];
    o_cfg.code_len = o_code.code_len;
    o_cfg.sig = sig_type_e'(stage_r[W_CTRL][CH_CODE_CTRL_SIG_LSB+:CH_CODE_CTRL_SIG_W]);

    o_loop = '0;
    o_loop.pll_k1 = stage_r[W_PLL][CH_LOOP_PLL_K1_LSB+:16];
    o_loop.pll_k2 = stage_r[W_PLL][CH_LOOP_PLL_K2_LSB+:16];
    o_loop.fll_k1 = stage_r[W_FD][CH_LOOP_FD_FLL_K1_LSB+:16];
    o_loop.dll_k1 = stage_r[W_FD][CH_LOOP_FD_DLL_K1_LSB+:16];
    o_loop.lock_thresh = stage_r[W_LOOP][CH_LOOP_CTRL_LOCK_THRESH_LSB+:16];
    o_loop.alpha_log2 = stage_r[W_LOOP][CH_LOOP_CTRL_ALPHA_LOG2_LSB+:4];
    o_loop.fll_en = stage_r[W_LOOP][CH_LOOP_CTRL_FLL_EN_BIT];

    o_nco.carr_rate = stage_r[W_CARR_RATE];
    o_nco.code_rate = stage_r[W_CODE_RATE];
    o_nco.carr_phase = stage_r[W_CARR_PHASE];
    o_nco.code_frac = stage_r[W_CODE_FRAC];
    o_start_sc = {stage_r[W_START_HI], stage_r[W_START_LO]};
  end

  // SC is registered ahead of the margin add, which does not fit behind a port
  logic [SC_W-1:0] sc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sc_r <= '0;
      o_sc_margin <= '0;
    end else begin
      sc_r <= i_sc;
      o_sc_margin <= sc_r + SC_W'(START_MARGIN);
    end
  end

  // Checks of the staged copy
  function automatic logic tap_in(input logic [TAP_OFF_W-1:0] tap, input int lo, input int hi);
    int value;
    value = int'(signed'(tap));
    return (value >= lo) && (value <= hi);
  endfunction

  // The E1 limits follow the shadow's type in every build, SIG_TYPE refuses the rest
  logic shadow_e1;
  int   spacing_max;
  assign shadow_e1   = (o_cfg.sig == SIG_E1B) || (o_cfg.sig == SIG_E1C);
  assign spacing_max = shadow_e1 ? int'(TAP_E1_MAX) : int'(TAP_SPACING_MAX);

  always_comb begin
    o_taps_bad = !tap_in(o_cfg.tap_off[2], int'(TAP_SPACING_MIN), spacing_max) ||
        !tap_in(o_cfg.tap_off[4], -spacing_max, -int'(TAP_SPACING_MIN)) || (o_cfg.tap_off[3] != '0);
    if (EN_MPMON) begin
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        if (tap <= 1 || tap >= 5) begin
          o_taps_bad = o_taps_bad ||
              !tap_in(o_cfg.tap_off[tap], -int'(TAP_MPMON_MAX), int'(TAP_MPMON_MAX));
        end
      end
    end
    if (shadow_e1) o_code_bad = 32'(o_code.code_len) != CODE_LEN_E1;
    else o_code_bad = (o_code.code_len == '0) || (32'(o_code.code_len) > CODE_LEN_MAX);
    o_margin_bad = (o_start_sc < o_sc_margin);
  end

`ifndef SYNTHESIS
  // The engine stays off the RAM until the sweep has ended
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> !i_en && !i_stage_we);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_en |-> 32'(i_ch) < NUM_CH && 32'(i_word) < WORDS);
`endif

endmodule

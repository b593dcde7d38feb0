// Channel programming. The host's shadow registers sit in a one-port RAM, and
// one engine turns commit commands, loop starts and false-alarm disables into
// commits for gnl_trk, together with the code, loop and reinit writes that go
// with them. Each channel keeps a commit generation and a pending flag, which
// only the done carrying the channel's newest generation clears.
module gnl_time_chan
  import gnl_pkg::*;
  import gnl_reg_pkg::*;
#(
    parameter  int unsigned NUM_L1_CH = 48,
    parameter  int unsigned NUM_L5_CH = 24,
    parameter  bit          EN_L5     = 1'b1,
    parameter  bit          EN_MPMON  = 1'b1,
    localparam int unsigned NUM_CH    = NUM_L1_CH + (EN_L5 ? NUM_L5_CH : 0)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Register bus
    input  logic       [        15:0] i_bus_addr,
    input  logic       [        31:0] i_bus_wdata,
    input  logic                      i_bus_write,
    input  logic                      i_req,
    output logic                      o_ack,
    output logic                      o_err,
    output logic       [        31:0] o_rdata,
    output logic       [REFUSE_W-1:0] o_refuse,
    input  logic       [    SC_W-1:0] i_sc,
    // Channel flags
    input  logic       [  NUM_CH-1:0] i_ch_enabled,
    output logic       [  NUM_CH-1:0] o_pending,
    output logic       [  NUM_CH-1:0] o_reserved,
    output logic       [  NUM_CH-1:0] o_rec_corr,
    // Job queue
    input  logic                      i_reserve_valid,
    input  logic       [    CH_W-1:0] i_reserve_ch,
    input  logic       [   JOB_W-1:0] i_reserve_job,
    input  logic                      i_release_valid,
    input  logic       [    CH_W-1:0] i_release_ch,
    input  logic                      i_fa_valid,
    input  logic       [    CH_W-1:0] i_fa_ch,
    output logic                      o_fa_ready,
    output logic       [   JOB_W-1:0] o_job_index,
    input  code_cfg_t                 i_job_code,
    // Tracking
    output logic                      o_cmt_valid,
    output trk_cmt_t                  o_cmt,
    input  logic                      i_cmt_ready,
    input  logic                      i_cmt_done_valid,
    input  logic       [    CH_W-1:0] i_cmt_done_ch,
    input  logic       [   GEN_W-1:0] i_cmt_done_gen,
    // Code generation
    output logic                      o_ccfg_we,
    output logic       [    CH_W-1:0] o_ccfg_ch,
    output code_cfg_t                 o_ccfg,
    // Loop engine
    output logic                      o_lcfg_we,
    output logic       [    CH_W-1:0] o_lcfg_ch,
    output loop_cfg_t                 o_lcfg,
    output logic                      o_reinit_valid,
    output logic       [    CH_W-1:0] o_reinit_ch,
    output logic       [   GEN_W-1:0] o_reinit_gen,
    output nco_set_t                  o_reinit_nco,
    output logic                      o_seed_valid,
    output seed_req_t                 o_seed,
    input  logic                      i_seed_ready,
    input  logic                      i_start_valid,
    input  start_req_t                i_start,
    output logic                      o_start_ready,
    output logic                      o_stat_req,
    output logic       [    CH_W-1:0] o_stat_ch,
    input  logic                      i_stat_valid,
    input  ch_status_t                i_stat,
    output logic                      o_evt_cmt_done
);

  localparam int unsigned WORDS = CH_SHADOW_WORDS;
  localparam int unsigned RAM_DEPTH = NUM_CH * WORDS;
  localparam int unsigned RAM_AW = $clog2(RAM_DEPTH);
  localparam int unsigned WORD_W = 5;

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
  localparam int unsigned W_CMD = 17;
  localparam int unsigned W_STATE = 18;
  localparam int unsigned W_STAT_FIRST = 20;
  localparam int unsigned W_STAT_LAST = 29;

  // Shadow reset values
  function automatic logic [31:0] shadow_reset(input int unsigned word);
    unique case (word)
      W_TAP01: return 32'h0080_0100;
      W_TAP23: return 32'h0000_0080;
      W_TAP45: return 32'h0380_0380;
      W_TAP6:  return 32'h0000_0300;
      W_LEN:   return 32'h03FF_0000;
      W_PLL:   return CH_LOOP_PLL_RESET;
      W_FD:    return CH_LOOP_FD_RESET;
      W_LOOP:  return CH_LOOP_CTRL_RESET;
      default: return 32'h0;
    endcase
  endfunction

  // Field bits of each shadow word, the rest are reserved and read as zero
  function automatic logic [31:0] shadow_mask(input int unsigned word);
    unique case (word)
      W_TAP01, W_TAP23, W_TAP45: return 32'h03FF_03FF;
      W_TAP6: return 32'h0003_03FF;
      W_POLY, W_INIT, W_LEN: return 32'h3FFF_3FFF;
      W_CTRL: return 32'h0FFF_03FF;
      W_LOOP: return 32'h001F_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic logic [RAM_AW-1:0] shadow_addr(input logic [CH_W-1:0] ch,
                                                    input logic [WORD_W-1:0] word);
    return RAM_AW'(32'(ch) * WORDS + 32'(word));
  endfunction

  typedef enum logic [3:0] {
    E_SWEEP,
    E_IDLE,
    E_SHADOW_RD,
    E_READ,
    E_CHECK,
    E_EMIT,
    E_STAT,
    E_SEED,
    E_ACK
  } engine_e;

  typedef enum logic [2:0] {
    OP_HOST,
    OP_CMD,
    OP_SEED,
    OP_START,
    OP_FA
  } op_e;

  engine_e                            state_r;
  op_e                                op_r;
  logic       [  CH_W-1:0]            ch_r;
  logic       [WORD_W-1:0]            word_r;
  logic       [      31:0]            wdata_r;
  cmt_kind_e                          kind_r;
  start_req_t                         start_r;
  logic       [WORD_W-1:0]            rd_index_r;
  logic                               rd_pending_r;
  logic       [ WORDS-1:0][     31:0] stage_r;
  logic       [      31:0]            code_bias_r;
  logic       [  CH_W-1:0]            seed_l5_r;

  // Per-channel state
  logic       [NUM_CH-1:0][GEN_W-1:0] gen_r;
  logic       [NUM_CH-1:0]            pending_r;
  logic       [NUM_CH-1:0]            reserved_r;
  logic       [NUM_CH-1:0][JOB_W-1:0] res_job_r;
  logic       [NUM_CH-1:0][      1:0] last_kind_r;
  logic       [NUM_CH-1:0]            rec_corr_r;

  assign o_pending = pending_r;

  // Flag vectors widened to every channel number, so any index is in range
  localparam int unsigned CH_SLOTS = 1 << CH_W;

  logic [CH_SLOTS-1:0] pending_all;
  logic [CH_SLOTS-1:0] enabled_all;
  logic [CH_SLOTS-1:0] reserved_all;
  assign pending_all  = CH_SLOTS'(o_pending);
  assign enabled_all  = CH_SLOTS'(i_ch_enabled);
  assign reserved_all = CH_SLOTS'(reserved_r);
  assign o_reserved   = reserved_r;
  assign o_rec_corr   = rec_corr_r;

  // Shadow RAM
  logic              ram_en;
  logic              ram_we;
  logic [RAM_AW-1:0] ram_addr;
  logic [      31:0] ram_wdata;
  logic [      31:0] ram_rdata;
  logic [RAM_AW-1:0] sweep_addr_r;
  logic [WORD_W-1:0] sweep_word_r;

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
      .o_rdata(ram_rdata)
  );

  // A start is looked at from its second cycle on, through a registered copy,
  // so neither o_start_ready nor the start checks depend on a port in their
  // own cycle. gnl_loop holds the request stable until it is taken.
  logic       start_seen_r;
  start_req_t start_q_r;
  logic       start_known;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_seen_r <= 1'b0;
      start_q_r <= '0;
    end else begin
      start_seen_r <= i_start_valid && !o_start_ready;
      start_q_r <= i_start;
    end
  end

  assign start_known = start_seen_r && (32'(start_q_r.ch) < NUM_CH);

  // A bus request that arrives while the engine is busy is held here
  logic        held_req_r;
  logic [15:0] held_addr_r;
  logic [31:0] held_wdata_r;
  logic        held_write_r;

  // Host shadow write and read accepted straight from the bus
  logic        host_take;
  logic        start_take;
  logic        fa_take;
  logic        start_ok;

  assign start_ok = start_known && !pending_all[start_q_r.ch];
  assign fa_take = (state_r == E_IDLE) && i_fa_valid;
  assign start_take = (state_r == E_IDLE) && !i_fa_valid && start_ok;
  assign host_take = (state_r == E_IDLE) && !i_fa_valid && !start_ok && (i_req || held_req_r);

  logic [15:0] cur_addr;
  logic [31:0] cur_wdata;
  logic        cur_write;

  assign cur_addr  = held_req_r ? held_addr_r : i_bus_addr;
  assign cur_wdata = held_req_r ? held_wdata_r : i_bus_wdata;
  assign cur_write = held_req_r ? held_write_r : i_bus_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_req_r   <= 1'b0;
      held_addr_r  <= '0;
      held_wdata_r <= '0;
      held_write_r <= 1'b0;
    end else if (i_req && !host_take) begin
      held_req_r   <= 1'b1;
      held_addr_r  <= i_bus_addr;
      held_wdata_r <= i_bus_wdata;
      held_write_r <= i_bus_write;
    end else if (host_take) begin
      held_req_r <= 1'b0;
    end
  end

  // Validation of a staged shadow
  chan_cfg_t staged_cfg;
  code_cfg_t staged_code;
  loop_cfg_t staged_loop;
  nco_set_t staged_nco;
  logic [SC_W-1:0] staged_start;

  always_comb begin
    staged_cfg = '0;
    staged_cfg.tap_off[0] = stage_r[W_TAP01][CH_TAP_LO_LSB+:TAP_OFF_W];
    staged_cfg.tap_off[1] = stage_r[W_TAP01][CH_TAP_HI_LSB+:TAP_OFF_W];
    staged_cfg.tap_off[2] = stage_r[W_TAP23][CH_TAP_LO_LSB+:TAP_OFF_W];
    staged_cfg.tap_off[3] = stage_r[W_TAP23][CH_TAP_HI_LSB+:TAP_OFF_W];
    staged_cfg.tap_off[4] = stage_r[W_TAP45][CH_TAP_LO_LSB+:TAP_OFF_W];
    staged_cfg.tap_off[5] = stage_r[W_TAP45][CH_TAP_HI_LSB+:TAP_OFF_W];
    staged_cfg.tap_off[6] = stage_r[W_TAP6][CH_TAP_LO_LSB+:TAP_OFF_W];
    staged_cfg.rec_corr = stage_r[W_TAP6][CH_TAP6_REC_CORR_BIT];
    staged_cfg.rec_meas = stage_r[W_TAP6][CH_TAP6_REC_MEAS_BIT];
    if (!EN_MPMON) begin
      staged_cfg.tap_off[0] = '0;
      staged_cfg.tap_off[1] = '0;
      staged_cfg.tap_off[5] = '0;
      staged_cfg.tap_off[6] = '0;
    end

    staged_code = '0;
    staged_code.poly_a = stage_r[W_POLY][CODE_A_LSB+:CHIP_W];
    staged_code.poly_b = stage_r[W_POLY][CODE_B_LSB+:CHIP_W];
    staged_code.init_a = stage_r[W_INIT][CODE_A_LSB+:CHIP_W];
    staged_code.init_b = stage_r[W_INIT][CODE_B_LSB+:CHIP_W];
    staged_code.len_a = stage_r[W_LEN][CODE_A_LSB+:CHIP_W];
    staged_code.code_len = stage_r[W_LEN][CODE_B_LSB+:CHIP_W];
    staged_code.stages_a = stage_r[W_CTRL][CODE_CTRL_STAGES_A_LSB+:4];
    staged_code.stages_b = stage_r[W_CTRL][CODE_CTRL_STAGES_B_LSB+:4];
    staged_code.out_inv = stage_r[W_CTRL][CODE_CTRL_OUT_INV_BIT];
    staged_code.use_mem = stage_r[W_CTRL][CODE_CTRL_USE_MEM_BIT];
    staged_code.mem_base = stage_r[W_CTRL][CODE_CTRL_MEM_BASE_LSB+:12];

    staged_loop = '0;
    staged_loop.pll_k1 = stage_r[W_PLL][CH_LOOP_PLL_K1_LSB+:16];
    staged_loop.pll_k2 = stage_r[W_PLL][CH_LOOP_PLL_K2_LSB+:16];
    staged_loop.fll_k1 = stage_r[W_FD][CH_LOOP_FD_FLL_K1_LSB+:16];
    staged_loop.dll_k1 = stage_r[W_FD][CH_LOOP_FD_DLL_K1_LSB+:16];
    staged_loop.lock_thresh = stage_r[W_LOOP][CH_LOOP_CTRL_LOCK_THRESH_LSB+:16];
    staged_loop.alpha_log2 = stage_r[W_LOOP][CH_LOOP_CTRL_ALPHA_LOG2_LSB+:4];
    staged_loop.fll_en = stage_r[W_LOOP][CH_LOOP_CTRL_FLL_EN_BIT];

    staged_nco.carr_rate = stage_r[W_CARR_RATE];
    staged_nco.code_rate = stage_r[W_CODE_RATE];
    staged_nco.carr_phase = stage_r[W_CARR_PHASE];
    staged_nco.code_frac = stage_r[W_CODE_FRAC];
    staged_start = {stage_r[W_START_HI], stage_r[W_START_LO]};
    staged_cfg.code_len = staged_code.code_len;
  end

  function automatic logic tap_in(input logic [TAP_OFF_W-1:0] tap, input int lo, input int hi);
    int value;
    value = int'(signed'(tap));
    return (value >= lo) && (value <= hi);
  endfunction

  logic taps_bad;
  logic code_bad;
  logic margin_bad;
  logic [SC_W-1:0] sc_r;
  logic [SC_W-1:0] sc_margin_r;

  always_comb begin
    taps_bad = !tap_in(staged_cfg.tap_off[2], int'(TAP_SPACING_MIN), int'(TAP_SPACING_MAX)) ||
        !tap_in(staged_cfg.tap_off[4], -int'(TAP_SPACING_MAX), -int'(TAP_SPACING_MIN)) ||
        (staged_cfg.tap_off[3] != '0);
    if (EN_MPMON) begin
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        if (tap <= 1 || tap >= 5) begin
          taps_bad = taps_bad ||
              !tap_in(staged_cfg.tap_off[tap], -int'(TAP_MPMON_MAX), int'(TAP_MPMON_MAX));
        end
      end
    end
    code_bad   = (staged_code.code_len == '0) || (32'(staged_code.code_len) > CODE_LEN_MAX);
    margin_bad = (staged_start < sc_margin_r);
  end

  // SC is registered ahead of the margin add, which does not fit behind a port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sc_r <= '0;
      sc_margin_r <= '0;
    end else begin
      sc_r <= i_sc;
      sc_margin_r <= sc_r + SC_W'(START_MARGIN);
    end
  end

  logic unused_bits;
  assign unused_bits = ^{wdata_r[31:15], wdata_r[7], start_r.ch, start_r.gen, start_r.refused};

  // Command decode
  logic [4:0] cmd_bits;
  logic       cmd_multi;
  assign cmd_bits  = wdata_r[4:0];
  assign cmd_multi = !$onehot0(cmd_bits);

  // Seed checks
  logic [CH_W-1:0] seed_l1;
  logic [CH_W-1:0] seed_l5;
  logic            seed_l1_bad;
  logic            seed_l5_bad;
  assign seed_l1 = wdata_r[SEED_REQ_L1_CH_LSB+:CH_W];
  assign seed_l5 = wdata_r[SEED_REQ_L5_CH_LSB+:CH_W];
  assign seed_l1_bad = !EN_L5 || (32'(seed_l1) >= NUM_L1_CH);
  assign seed_l5_bad = !EN_L5 || (32'(seed_l5) < NUM_L1_CH) || (32'(seed_l5) >= NUM_CH);

  // Register read data
  function automatic logic [31:0] stat_word(input ch_status_t stat, input logic [WORD_W-1:0] word);
    unique case (32'(word))
      W_STAT_FIRST: return {stat.cn0, 13'd0, stat.false_lock, stat.bit_sync, stat.locked};
      W_STAT_FIRST + 1: return {16'd0, stat.slips};
      W_STAT_FIRST + 2: return 32'(signed'(stat.prompt_i));
      W_STAT_FIRST + 3: return 32'(signed'(stat.prompt_q));
      W_STAT_FIRST + 4: return stat.carr_rate;
      W_STAT_FIRST + 5: return stat.code_phase;
      W_STAT_FIRST + 6: return {stat.tap_amp[1], stat.tap_amp[0]};
      W_STAT_FIRST + 7: return {stat.tap_amp[3], stat.tap_amp[2]};
      W_STAT_FIRST + 8: return {stat.tap_amp[5], stat.tap_amp[4]};
      default: return {stat.mp_asym, stat.tap_amp[6]};
    endcase
  endfunction

  // Engine
  logic                emit_first_r;
  logic [REFUSE_W-1:0] refuse_r;
  logic                resp_err_r;
  logic [        31:0] resp_data_r;
  logic                bump;
  logic                cmt_fire;

  assign cmt_fire = (state_r == E_EMIT) && i_cmt_ready;
  assign bump = (state_r == E_EMIT) && emit_first_r;

  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = shadow_addr(ch_r, rd_index_r);
    ram_wdata = cur_wdata;
    if (state_r == E_SWEEP) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = sweep_addr_r;
      ram_wdata = shadow_reset(32'(sweep_word_r));
    end else if (host_take && !(cur_addr[15:8] == 8'h06) && !(32'(cur_addr[13:7]) >= NUM_CH)
                 && 32'(cur_addr[6:2]) < WORDS) begin
      ram_addr  = shadow_addr(cur_addr[13:7], cur_addr[6:2]);
      ram_en    = !cur_write || !pending_all[cur_addr[13:7]];
      ram_we    = cur_write;
      ram_wdata = cur_wdata & shadow_mask(32'(cur_addr[6:2]));
    end else if (state_r == E_READ && 32'(rd_index_r) < WORDS) begin
      ram_en = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= E_SWEEP;
      op_r <= OP_HOST;
      ch_r <= '0;
      word_r <= '0;
      wdata_r <= '0;
      kind_r <= CMT_CFG;
      start_r <= '0;
      rd_index_r <= '0;
      rd_pending_r <= 1'b0;
      stage_r <= '0;
      code_bias_r <= '0;
      seed_l5_r <= '0;
      sweep_addr_r <= '0;
      sweep_word_r <= '0;
      emit_first_r <= 1'b0;
      refuse_r <= '0;
      resp_err_r <= 1'b0;
      resp_data_r <= '0;
      o_ack <= 1'b0;
      o_err <= 1'b0;
      o_rdata <= '0;
      o_refuse <= '0;
      o_stat_req <= 1'b0;
      o_stat_ch <= '0;
    end else begin
      o_ack <= 1'b0;
      o_stat_req <= 1'b0;
      rd_pending_r <= (state_r == E_READ) && (32'(rd_index_r) < WORDS);

      unique case (state_r)
        // Fill the shadows with their reset values
        E_SWEEP: begin
          sweep_addr_r <= sweep_addr_r + 1'b1;
          sweep_word_r <= (32'(sweep_word_r) == WORDS - 1) ? '0 : sweep_word_r + 1'b1;
          if (32'(sweep_addr_r) == RAM_DEPTH - 1) state_r <= E_IDLE;
        end

        E_IDLE: begin
          refuse_r <= '0;
          resp_err_r <= 1'b0;
          resp_data_r <= '0;
          emit_first_r <= 1'b1;
          rd_index_r <= '0;
          if (fa_take) begin
            op_r <= OP_FA;
            ch_r <= i_fa_ch;
            kind_r <= CMT_DISABLE;
            state_r <= E_EMIT;
          end else if (start_take) begin
            op_r <= OP_START;
            ch_r <= start_q_r.ch;
            start_r <= start_q_r;
            kind_r <= CMT_START;
            // Refused, stale or late starts are taken and dropped
            if (start_q_r.refused || start_q_r.start_sc < sc_margin_r
                || (32'(start_q_r.ch) >= NUM_L1_CH && start_q_r.gen != gen_r[start_q_r.ch])) begin
              state_r <= E_IDLE;
            end else begin
              state_r <= E_READ;
            end
          end else if (host_take) begin
            op_r <= OP_HOST;
            ch_r <= cur_addr[13:7];
            word_r <= cur_addr[6:2];
            wdata_r <= cur_wdata;
            if (cur_addr[15:8] == 8'h06) begin
              // Seed registers
              unique case (cur_addr[7:0])
                REG_SEED_BIAS[7:0]: begin
                  if (cur_write) code_bias_r <= cur_wdata;
                  resp_data_r <= cur_write ? '0 : code_bias_r;
                  state_r <= E_ACK;
                end
                REG_SEED_REQ[7:0]: begin
                  if (cur_write) begin
                    op_r <= OP_SEED;
                    state_r <= E_CHECK;
                  end else begin
                    state_r <= E_ACK;
                  end
                end
                default: begin
                  resp_err_r <= 1'b1;
                  state_r <= E_ACK;
                end
              endcase
            end else if (32'(cur_addr[13:7]) >= NUM_CH) begin
              resp_err_r <= 1'b1;
              state_r <= E_ACK;
            end else if (32'(cur_addr[6:2]) < WORDS) begin
              // Shadow word
              if (cur_write && pending_all[cur_addr[13:7]]) begin
                resp_err_r <= 1'b1;
                refuse_r[RF_PENDING] <= 1'b1;
                state_r <= E_ACK;
              end else begin
                state_r <= cur_write ? E_ACK : E_SHADOW_RD;
              end
            end else if (32'(cur_addr[6:2]) == W_CMD) begin
              if (!cur_write) begin
                state_r <= E_ACK;
              end else begin
                op_r <= OP_CMD;
                state_r <= E_CHECK;
              end
            end else if (32'(cur_addr[6:2]) == W_STATE) begin
              resp_err_r <= cur_write;
              resp_data_r <= cur_write ? '0 : {
                17'd0,
                res_job_r[cur_addr[13:7]],
                2'd0,
                last_kind_r[cur_addr[13:7]],
                gen_r[cur_addr[13:7]],
                1'b0,
                reserved_all[cur_addr[13:7]],
                enabled_all[cur_addr[13:7]],
                pending_all[cur_addr[13:7]]
              };
              state_r <= E_ACK;
            end else if (32'(cur_addr[6:2]) >= W_STAT_FIRST && 32'(cur_addr[6:2]) <= W_STAT_LAST
                         && !cur_write) begin
              o_stat_req <= 1'b1;
              o_stat_ch <= cur_addr[13:7];
              state_r <= E_STAT;
            end else begin
              resp_err_r <= 1'b1;
              state_r <= E_ACK;
            end
          end
        end

        E_SHADOW_RD: begin
          resp_data_r <= ram_rdata;
          state_r <= E_ACK;
        end

        E_STAT: begin
          if (i_stat_valid) begin
            resp_data_r <= stat_word(i_stat, word_r);
            if (op_r == OP_SEED) begin
              if (!i_stat.bit_sync) begin
                refuse_r[RF_BIT_SYNC] <= 1'b1;
                resp_err_r <= 1'b1;
                state_r <= E_ACK;
              end else if (refuse_r != '0) begin
                resp_err_r <= 1'b1;
                state_r <= E_ACK;
              end else begin
                state_r <= E_SEED;
              end
            end else begin
              state_r <= E_ACK;
            end
          end
        end

        // Command and seed checks that need no shadow
        E_CHECK: begin
          if (op_r == OP_SEED) begin
            ch_r <= seed_l1;
            seed_l5_r <= seed_l5;
            if (seed_l5_bad) begin
              refuse_r[RF_SEED_CH] <= 1'b1;
            end else begin
              refuse_r[RF_SEED_CH] <= enabled_all[seed_l5] || reserved_all[seed_l5];
              refuse_r[RF_PENDING] <= pending_all[seed_l5];
            end
            if (seed_l1_bad) begin
              refuse_r[RF_SEED_CH] <= 1'b1;
              resp_err_r <= 1'b1;
              state_r <= E_ACK;
            end else begin
              o_stat_req <= 1'b1;
              o_stat_ch <= seed_l1;
              state_r <= E_STAT;
            end
          end else if (cmd_bits == '0) begin
            state_r <= E_ACK;
          end else if (reserved_all[ch_r]) begin
            refuse_r[RF_RESERVED] <= 1'b1;
            refuse_r[RF_BAD_CMD] <= cmd_multi;
            resp_err_r <= 1'b1;
            state_r <= E_ACK;
          end else if (cmd_multi) begin
            refuse_r[RF_BAD_CMD] <= 1'b1;
            resp_err_r <= 1'b1;
            state_r <= E_ACK;
          end else if (cmd_bits[CH_CMD_CANCEL_BIT]) begin
            kind_r  <= CMT_DISABLE;
            state_r <= E_EMIT;
          end else if (pending_all[ch_r]) begin
            refuse_r[RF_PENDING] <= 1'b1;
            resp_err_r <= 1'b1;
            state_r <= E_ACK;
          end else if (cmd_bits[CH_CMD_DISABLE_BIT]) begin
            kind_r  <= CMT_DISABLE;
            state_r <= E_EMIT;
          end else begin
            kind_r <= cmd_bits[CH_CMD_COMMIT_CFG_BIT] ? CMT_CFG
                      : cmd_bits[CH_CMD_COMMIT_NCO_BIT] ? CMT_NCO : CMT_START;
            state_r <= E_READ;
          end
        end

        // Copy the channel's shadow words into the staging registers
        E_READ: begin
          if (32'(rd_index_r) < WORDS) rd_index_r <= rd_index_r + 1'b1;
          if (rd_pending_r) stage_r[rd_index_r-1'b1] <= ram_rdata;
          if (32'(rd_index_r) == WORDS && !rd_pending_r) begin
            if (op_r == OP_START) begin
              state_r <= E_EMIT;
            end else begin
              // Host commit checks
              unique case (kind_r)
                CMT_CFG: begin
                  refuse_r[RF_SPACING]  <= taps_bad;
                  refuse_r[RF_CODE_LEN] <= code_bad;
                  if (taps_bad || code_bad) begin
                    resp_err_r <= 1'b1;
                    state_r <= E_ACK;
                  end else begin
                    state_r <= E_EMIT;
                  end
                end
                CMT_START: begin
                  refuse_r[RF_SPACING]  <= taps_bad;
                  refuse_r[RF_CODE_LEN] <= code_bad;
                  refuse_r[RF_MARGIN]   <= margin_bad;
                  refuse_r[RF_BAD_CMD]  <= enabled_all[ch_r];
                  if (taps_bad || code_bad || margin_bad || enabled_all[ch_r]) begin
                    resp_err_r <= 1'b1;
                    state_r <= E_ACK;
                  end else begin
                    state_r <= E_EMIT;
                  end
                end
                default: state_r <= E_EMIT;
              endcase
            end
          end
        end

        E_EMIT: begin
          emit_first_r <= 1'b0;
          if (i_cmt_ready) begin
            state_r <= (op_r == OP_HOST || op_r == OP_CMD) ? E_ACK : E_IDLE;
          end
        end

        E_SEED: begin
          if (i_seed_ready) state_r <= E_ACK;
        end

        E_ACK: begin
          o_ack <= 1'b1;
          o_err <= resp_err_r;
          o_rdata <= resp_data_r;
          o_refuse <= refuse_r;
          state_r <= E_IDLE;
        end

        default: state_r <= E_IDLE;
      endcase

      // Same-cycle read of a shadow word lands in E_SHADOW_RD
      if (state_r == E_IDLE && host_take && !cur_write) word_r <= cur_addr[6:2];
    end
  end

  // A done for a commit that a later disable replaced carries an older
  // generation and leaves the channel pending.
  logic done_current;
  always_comb begin
    done_current = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (i_cmt_done_valid && 32'(i_cmt_done_ch) == ch && i_cmt_done_gen == gen_r[ch]) begin
        done_current = 1'b1;
      end
    end
  end

  // Commit generation and flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_r <= '0;
      pending_r <= '0;
      reserved_r <= '0;
      res_job_r <= '0;
      last_kind_r <= '0;
      rec_corr_r <= '0;
      o_evt_cmt_done <= 1'b0;
    end else begin
      o_evt_cmt_done <= done_current;
      // A new commit in the same cycle as a done keeps the channel pending
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (cmt_fire && 32'(ch_r) == ch) begin
          pending_r[ch] <= 1'b1;
        end else if (done_current && 32'(i_cmt_done_ch) == ch) begin
          pending_r[ch] <= 1'b0;
        end
      end
      if (bump) begin
        gen_r[ch_r] <= gen_r[ch_r] + 1'b1;
        last_kind_r[ch_r] <= kind_r;
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (bump && 32'(ch_r) == ch && (kind_r == CMT_CFG || kind_r == CMT_START)) begin
          rec_corr_r[ch] <= staged_cfg.rec_corr;
        end
        if (i_release_valid && 32'(i_release_ch) == ch) reserved_r[ch] <= 1'b0;
        if (i_reserve_valid && 32'(i_reserve_ch) == ch) reserved_r[ch] <= 1'b1;
      end
      if (i_reserve_valid) res_job_r[i_reserve_ch] <= i_reserve_job;
    end
  end

  // Outputs to the datapath
  logic      use_job_code;
  code_cfg_t emit_code;

  assign o_job_index = start_r.job;
  assign use_job_code = (op_r == OP_START) && (32'(ch_r) < NUM_L1_CH);
  assign emit_code = use_job_code ? i_job_code : staged_code;

  always_comb begin
    o_cmt_valid = (state_r == E_EMIT);
    o_cmt = '0;
    o_cmt.kind = kind_r;
    o_cmt.ch = ch_r;
    o_cmt.gen = emit_first_r ? gen_r[ch_r] + 1'b1 : gen_r[ch_r];
    if (kind_r == CMT_CFG || kind_r == CMT_START) o_cmt.cfg = staged_cfg;
    if (kind_r == CMT_NCO || kind_r == CMT_START) begin
      o_cmt.nco = (op_r == OP_START) ? start_r.nco : staged_nco;
    end
    if (kind_r == CMT_START) o_cmt.start_sc = (op_r == OP_START) ? start_r.start_sc : staged_start;

    o_ccfg_we = bump && ((kind_r == CMT_START) || (kind_r == CMT_CFG && !enabled_all[ch_r]));
    o_ccfg_ch = ch_r;
    o_ccfg = emit_code;

    o_lcfg_we = bump && (kind_r == CMT_CFG || kind_r == CMT_START);
    o_lcfg_ch = ch_r;
    o_lcfg = staged_loop;

    o_reinit_valid = bump && (kind_r == CMT_NCO || kind_r == CMT_START);
    o_reinit_ch = ch_r;
    o_reinit_gen = gen_r[ch_r] + 1'b1;
    o_reinit_nco = o_cmt.nco;

    o_seed_valid = (state_r == E_SEED);
    o_seed.l1_ch = ch_r;
    o_seed.l5_ch = seed_l5_r;
    o_seed.l5_gen = gen_r[seed_l5_r];
    o_seed.code_bias = code_bias_r;

    o_fa_ready = fa_take;
    o_start_ready = (state_r == E_IDLE) && !i_fa_valid && start_seen_r
                    && (!start_known || !pending_all[start_q_r.ch]);
  end

`ifndef SYNTHESIS
  // Commits, seeds and status requests hold until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_cmt_valid && !i_cmt_ready |=> o_cmt_valid && $stable(
      o_cmt
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_seed_valid && !i_seed_ready |=> o_seed_valid && $stable(
      o_seed
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stat_req |=> !o_stat_req);
  // The start request must hold while it waits, because ready is built from its registered copy
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start_valid && !o_start_ready |=> i_start_valid && $stable(
      i_start
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   start_seen_r |-> i_start_valid && start_q_r == i_start);
`endif

endmodule

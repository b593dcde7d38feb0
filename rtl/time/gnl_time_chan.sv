// Channel programming. One engine serves the host's channel registers and turns
// commit commands, loop starts and false-alarm disables into commits for
// gnl_trk, together with the code, loop and reinit writes that go with them,
// reading the channel's shadow through gnl_time_shadow. Each channel keeps a
// commit generation and a pending flag in gnl_time_flags, and only the done
// carrying the channel's newest generation clears the flag.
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
    output logic                      o_reinit_keep,
    output logic                      o_seed_valid,
    output seed_req_t                 o_seed,
    input  logic                      i_seed_ready,
    // Loop starts, registered in gnl_time
    input  logic                      i_start_valid,
    input  start_req_t                i_start,
    output logic                      o_start_ready,
    output logic                      o_stat_req,
    output logic       [    CH_W-1:0] o_stat_ch,
    input  logic                      i_stat_valid,
    input  ch_status_t                i_stat,
    output logic                      o_evt_cmt_done,
    output logic                      o_sec_busy
);

  localparam int unsigned WORDS = CH_SHADOW_WORDS;
  localparam int unsigned WORD_W = 5;

  // Word indices within a channel block beyond the shadow words
  localparam int unsigned W_CMD = 17;
  localparam int unsigned W_STATE = 18;
  localparam int unsigned W_STAT_FIRST = 20;
  localparam int unsigned W_STAT_LAST = 30;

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
  logic       [      31:0]            code_bias_r;
  logic       [  CH_W-1:0]            seed_l5_r;

  // Per-channel flags
  logic       [NUM_CH-1:0][GEN_W-1:0] ch_gen;
  logic       [NUM_CH-1:0]            ch_pending;
  logic       [NUM_CH-1:0]            ch_reserved;
  logic       [NUM_CH-1:0]            ch_rec_corr;
  logic                               ccfg_enabled_r;

  assign o_pending  = ch_pending;
  assign o_reserved = ch_reserved;
  assign o_rec_corr = ch_rec_corr;

  // Per-channel state widened to every channel number, so any index is in range
  localparam int unsigned CH_SLOTS = 1 << CH_W;

  logic [CH_SLOTS-1:0]            pending_all;
  logic [CH_SLOTS-1:0]            enabled_all;
  logic [CH_SLOTS-1:0]            reserved_all;
  logic [CH_SLOTS-1:0][GEN_W-1:0] gen_all;

  assign pending_all  = CH_SLOTS'(ch_pending);
  assign enabled_all  = CH_SLOTS'(i_ch_enabled);
  assign reserved_all = CH_SLOTS'(ch_reserved);
  assign gen_all      = $bits(gen_all)'(ch_gen);

  logic start_known;
  assign start_known = i_start_valid && (32'(i_start.ch) < NUM_CH);

  // A bus request that arrives while the engine is busy is held here
  logic        held_req_r;
  logic [15:0] held_addr_r;
  logic [31:0] held_wdata_r;
  logic        held_write_r;

  // Requests the idle engine takes
  logic        host_take;
  logic        start_take;
  logic        fa_take;
  logic        start_ok;

  assign start_ok = start_known && !pending_all[i_start.ch];
  assign fa_take = (state_r == E_IDLE) && i_fa_valid;
  assign start_take = (state_r == E_IDLE) && !i_fa_valid && start_ok;
  assign host_take = (state_r == E_IDLE) && !i_fa_valid && !start_ok && (i_req || held_req_r);

  logic [      15:0] cur_addr;
  logic [      31:0] cur_wdata;
  logic              cur_write;
  logic [  CH_W-1:0] cur_ch;
  logic [WORD_W-1:0] cur_word;
  logic              cur_seed;
  logic              cur_absent;
  logic              cur_shadow;

  assign cur_addr   = held_req_r ? held_addr_r : i_bus_addr;
  assign cur_wdata  = held_req_r ? held_wdata_r : i_bus_wdata;
  assign cur_write  = held_req_r ? held_write_r : i_bus_write;
  assign cur_ch     = cur_addr[13:7];
  assign cur_word   = cur_addr[6:2];
  assign cur_seed   = cur_addr[15:8] == 8'h06;
  assign cur_absent = 32'(cur_ch) >= NUM_CH;
  assign cur_shadow = !cur_seed && !cur_absent && 32'(cur_word) < WORDS;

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

  // Shadow registers and the staged copy
  logic      [  SC_W-1:0] sc_margin;
  logic                   sweep_last;
  logic                   sh_en;
  logic                   sh_we;
  logic      [  CH_W-1:0] sh_ch;
  logic      [WORD_W-1:0] sh_word;
  logic      [      31:0] sh_rdata;
  chan_cfg_t              staged_cfg;
  code_cfg_t              staged_code;
  loop_cfg_t              staged_loop;
  nco_set_t               staged_nco;
  logic      [  SC_W-1:0] staged_start;
  logic                   taps_bad;
  logic                   code_bad;
  logic                   margin_bad;

  always_comb begin
    sh_en   = 1'b0;
    sh_we   = 1'b0;
    sh_ch   = ch_r;
    sh_word = rd_index_r;
    if (host_take && cur_shadow) begin
      sh_ch   = cur_ch;
      sh_word = cur_word;
      sh_en   = !cur_write || !pending_all[cur_ch];
      sh_we   = cur_write;
    end else if (state_r == E_READ && 32'(rd_index_r) < WORDS) begin
      sh_en = 1'b1;
    end
  end

  gnl_time_shadow #(
      .NUM_L1_CH(NUM_L1_CH),
      .NUM_L5_CH(NUM_L5_CH),
      .EN_L5    (EN_L5),
      .EN_MPMON (EN_MPMON)
  ) u_shadow (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_sweep_last(sweep_last),
      .i_en        (sh_en),
      .i_we        (sh_we),
      .i_ch        (sh_ch),
      .i_word      (sh_word),
      .i_wdata     (cur_wdata),
      .o_rdata     (sh_rdata),
      .i_stage_we  (rd_pending_r),
      .i_stage_word(rd_index_r - 1'b1),
      .i_sc        (i_sc),
      .o_sc_margin (sc_margin),
      .o_cfg       (staged_cfg),
      .o_code      (staged_code),
      .o_loop      (staged_loop),
      .o_nco       (staged_nco),
      .o_start_sc  (staged_start),
      .o_taps_bad  (taps_bad),
      .o_code_bad  (code_bad),
      .o_margin_bad(margin_bad)
  );

  chan_cfg_t                emit_cfg;
  sig_type_e                ch_sig;
  logic                     sig_bad;
  logic                     sig_differs;
  logic      [        31:0] state_word;
  sig_type_e [CH_SLOTS-1:0] sig_all;

  logic                     unused_bits;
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
      W_STAT_FIRST + 9: return {stat.mp_asym, stat.tap_amp[6]};
      default: begin
        return {3'd0, stat.sec_chip, stat.bump, 2'd0, stat.sec_known, stat.jump_dir, stat.jumps};
      end
    endcase
  endfunction

  // Engine
  logic                emit_first_r;
  logic [REFUSE_W-1:0] refuse_r;
  logic                resp_err_r;
  logic [        31:0] resp_data_r;
  logic                bump;
  logic                cmt_fire;
  logic                start_stale;

  assign cmt_fire = (state_r == E_EMIT) && i_cmt_ready;
  assign bump = (state_r == E_EMIT) && emit_first_r;

  // Refused, late or, on L5, outdated loop starts are taken and dropped
  assign start_stale = i_start.refused || i_start.start_sc < sc_margin
                       || (32'(i_start.ch) >= NUM_L1_CH && i_start.gen != gen_all[i_start.ch]);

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
      code_bias_r <= '0;
      seed_l5_r <= '0;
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
        E_SWEEP: begin
          if (sweep_last) state_r <= E_IDLE;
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
            ch_r <= i_start.ch;
            start_r <= i_start;
            kind_r <= CMT_START;
            state_r <= start_stale ? E_IDLE : E_READ;
          end else if (host_take) begin
            op_r <= OP_HOST;
            ch_r <= cur_ch;
            word_r <= cur_word;
            wdata_r <= cur_wdata;
            if (cur_seed) begin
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
            end else if (cur_absent) begin
              resp_err_r <= 1'b1;
              state_r <= E_ACK;
            end else if (cur_shadow) begin
              if (cur_write && pending_all[cur_ch]) begin
                resp_err_r <= 1'b1;
                refuse_r[RF_PENDING] <= 1'b1;
                state_r <= E_ACK;
              end else begin
                state_r <= cur_write ? E_ACK : E_SHADOW_RD;
              end
            end else if (32'(cur_word) == W_CMD) begin
              if (!cur_write) begin
                state_r <= E_ACK;
              end else begin
                op_r <= OP_CMD;
                state_r <= E_CHECK;
              end
            end else if (32'(cur_word) == W_STATE) begin
              resp_err_r <= cur_write;
              resp_data_r <= cur_write ? '0 : state_word;
              state_r <= E_ACK;
            end else if (32'(cur_word) >= W_STAT_FIRST && 32'(cur_word) <= W_STAT_LAST
                         && !cur_write) begin
              o_stat_req <= 1'b1;
              o_stat_ch <= cur_ch;
              state_r <= E_STAT;
            end else begin
              resp_err_r <= 1'b1;
              state_r <= E_ACK;
            end
          end
        end

        E_SHADOW_RD: begin
          resp_data_r <= sh_rdata;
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
            // The seed arithmetic assumes a C/A code on the L1 channel
            if (sig_all[seed_l1] != SIG_CA) refuse_r[RF_SEED_CH] <= 1'b1;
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
          if (32'(rd_index_r) == WORDS && !rd_pending_r) begin
            if (op_r == OP_START) begin
              state_r <= E_EMIT;
            end else begin
              // Host commit checks
              unique case (kind_r)
                CMT_CFG: begin
                  refuse_r[RF_SPACING]   <= taps_bad;
                  refuse_r[RF_CODE_LEN]  <= code_bad;
                  refuse_r[RF_SIG_TYPE]  <= sig_bad;
                  refuse_r[RF_SIG_FIXED] <= enabled_all[ch_r] && sig_differs;
                  if (taps_bad || code_bad || sig_bad || (enabled_all[ch_r] && sig_differs)) begin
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
                  refuse_r[RF_SIG_TYPE] <= sig_bad;
                  if (taps_bad || code_bad || margin_bad || enabled_all[ch_r] || sig_bad) begin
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
    end
  end

  // Commit generation, flags and signal types
  gnl_time_flags #(
      .NUM_L1_CH(NUM_L1_CH),
      .NUM_L5_CH(NUM_L5_CH),
      .EN_L5    (EN_L5),
      .EN_MPMON (EN_MPMON)
  ) u_flags (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cmt_fire      (cmt_fire),
      .i_bump          (bump),
      .i_ch            (ch_r),
      .i_kind          (kind_r),
      .i_sig           (emit_cfg.sig),
      .i_code_len      (emit_cfg.code_len),
      .i_rec_corr      (emit_cfg.rec_corr),
      .i_shadow_sig    (staged_cfg.sig),
      .i_shadow_len    (staged_cfg.code_len),
      .i_enabled       (i_ch_enabled),
      .i_cmt_done_valid(i_cmt_done_valid),
      .i_cmt_done_ch   (i_cmt_done_ch),
      .i_cmt_done_gen  (i_cmt_done_gen),
      .o_evt_cmt_done  (o_evt_cmt_done),
      .i_reserve_valid (i_reserve_valid),
      .i_reserve_ch    (i_reserve_ch),
      .i_reserve_job   (i_reserve_job),
      .i_release_valid (i_release_valid),
      .i_release_ch    (i_release_ch),
      .o_gen           (ch_gen),
      .o_pending       (ch_pending),
      .o_reserved      (ch_reserved),
      .i_state_ch      (cur_ch),
      .o_state_word    (state_word),
      .o_rec_corr      (ch_rec_corr),
      .o_sig_all       (sig_all),
      .o_ch_sig        (ch_sig),
      .o_sig_bad       (sig_bad),
      .o_sig_differs   (sig_differs),
      .o_sec_busy      (o_sec_busy)
  );

  // The enable bit of the engine's channel is copied every cycle, so the code
  // write below depends on no port. It only changes when gnl_trk applies a
  // start or a disable, never while a configuration commit of the channel is
  // on its way.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ccfg_enabled_r <= 1'b0;
    else ccfg_enabled_r <= enabled_all[ch_r];
  end

  // Outputs to the datapath
  logic      use_job_code;
  code_cfg_t emit_code;

  assign o_job_index = start_r.job;
  assign use_job_code = (op_r == OP_START) && (32'(ch_r) < NUM_L1_CH);
  assign emit_code = use_job_code ? i_job_code : staged_code;

  // A configuration commit keeps the channel's type, and a loop start is C/A
  // with the code it sends to gnl_code
  always_comb begin
    emit_cfg = staged_cfg;
    emit_cfg.code_len = emit_code.code_len;
    if (op_r == OP_START) emit_cfg.sig = SIG_CA;
    else if (kind_r == CMT_CFG) emit_cfg.sig = ch_sig;
  end

  always_comb begin
    o_cmt_valid = (state_r == E_EMIT);
    o_cmt = '0;
    o_cmt.kind = kind_r;
    o_cmt.ch = ch_r;
    o_cmt.gen = emit_first_r ? gen_all[ch_r] + 1'b1 : gen_all[ch_r];
    if (kind_r == CMT_CFG || kind_r == CMT_START) o_cmt.cfg = emit_cfg;
    if (kind_r == CMT_NCO || kind_r == CMT_START) begin
      o_cmt.nco = (op_r == OP_START) ? start_r.nco : staged_nco;
    end
    if (kind_r == CMT_START) o_cmt.start_sc = (op_r == OP_START) ? start_r.start_sc : staged_start;

    o_ccfg_we = bump && ((kind_r == CMT_START) || (kind_r == CMT_CFG && !ccfg_enabled_r));
    o_ccfg_ch = ch_r;
    o_ccfg = emit_code;

    o_lcfg_we = bump && (kind_r == CMT_CFG || kind_r == CMT_START);
    o_lcfg_ch = ch_r;
    o_lcfg = staged_loop;

    // Every commit reinitializes the loop. A configuration commit sends a keep
    // reinit, which only moves the loop's generation on, and a disable a full
    // one with zero rates, which clears the channel's loop state.
    o_reinit_valid = bump;
    o_reinit_ch = ch_r;
    o_reinit_gen = gen_all[ch_r] + 1'b1;
    o_reinit_nco = o_cmt.nco;
    o_reinit_keep = (kind_r == CMT_CFG);

    o_seed_valid = (state_r == E_SEED);
    o_seed.l1_ch = ch_r;
    o_seed.l5_ch = seed_l5_r;
    o_seed.l5_gen = gen_all[seed_l5_r];
    o_seed.code_bias = code_bias_r;

    o_fa_ready = fa_take;
    o_start_ready = (state_r == E_IDLE) && !i_fa_valid && i_start_valid
                    && (!start_known || !pending_all[i_start.ch]);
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
  // The registered enable bit matches the live one at every code write
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   bump && kind_r == CMT_CFG |-> ccfg_enabled_r == enabled_all[ch_r]);
  // Commits only name channels of the build
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmt_valid |-> 32'(ch_r) < NUM_CH);
`endif

endmodule

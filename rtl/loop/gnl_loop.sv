// Shared loop engine. Requests are served one task at a time: a reinit, a
// status read, an L5 seed, a hand-off or a dump, in that order of priority.
// Each task runs a program of the micro-operation table on gnl_loop_core
// against the channel's state words in a one-port RAM. After reset every
// channel is swept through the reinit program with zero values.
module gnl_loop
  import gnl_pkg::*;
  import gnl_loop_pkg::*;
  import gnl_loop_ucode_pkg::*;
#(
    parameter int unsigned NUM_L1_CH = 48,
    parameter int unsigned NUM_L5_CH = 24,
    parameter bit          EN_L5     = 1'b1,
    parameter bit          EN_MPMON  = 1'b1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic       [     SC_W-1:0] i_sc,
    input  logic                       i_dump_valid,
    input  dump_t                      i_dump,
    output logic                       o_dump_ready,
    output logic                       o_upd_valid,
    output nco_upd_t                   o_upd,
    input  logic                       i_upd_ready,
    input  logic                       i_lcfg_we,
    input  logic       [     CH_W-1:0] i_lcfg_ch,
    input  loop_cfg_t                  i_lcfg,
    input  logic                       i_reinit_valid,
    input  logic       [     CH_W-1:0] i_reinit_ch,
    input  logic       [    GEN_W-1:0] i_reinit_gen,
    /* verilator lint_off UNUSEDSIGNAL */  // filters restart from the rates, phases go to gnl_trk
    input  nco_set_t                   i_reinit_nco,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       i_reinit_keep,
    input  logic                       i_ho_valid,
    input  handoff_t                   i_ho,
    output logic                       o_ho_ready,
    input  logic                       i_seed_valid,
    input  seed_req_t                  i_seed,
    output logic                       o_seed_ready,
    output logic                       o_start_valid,
    output start_req_t                 o_start,
    input  logic                       i_start_ready,
    output logic                       o_confirm_valid,
    output confirm_t                   o_confirm,
    output logic                       o_corr_valid,
    output corr_t                      o_corr,
    input  logic                       i_stat_req,
    input  logic       [     CH_W-1:0] i_stat_ch,
    output logic                       o_stat_valid,
    output ch_status_t                 o_stat,
    input  logic       [         31:0] i_sec_code,
    input  logic       [SEC_LEN_W-1:0] i_sec_len,
    input  logic       [   BUMP_W-1:0] i_jump_limit
);

  localparam int unsigned NUM_CH = NUM_L1_CH + (EN_L5 ? NUM_L5_CH : 0);
  localparam int unsigned CFG_AW = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam int unsigned STATE_DEPTH = NUM_CH * WORDS;
  localparam int unsigned STATE_AW = $clog2(STATE_DEPTH);
  localparam int unsigned RI_W = GEN_W + 2 * RATE_W;

  typedef enum logic [1:0] {
    D_IDLE,
    D_SETUP,
    D_RUN
  } disp_e;

  // Reinit requests, one pending flag per channel for each kind
  logic [   NUM_CH-1:0] ri_pend_r;
  logic [   NUM_CH-1:0] keep_pend_r;
  logic [   NUM_CH-1:0] ri_sweep_r;
  logic [   NUM_CH-1:0] ri_clear_r;
  logic [2**CFG_AW-1:0] ri_sweep_all;
  logic [2**CFG_AW-1:0] ri_clear_all;
  logic [     CH_W-1:0] ri_first;
  logic                 ri_any;
  logic                 ri_first_keep;

  // A dump's channel field can exceed NUM_CH - 1, so the sweep and clear
  // flags are read from copies padded to every value of the index.
  assign ri_sweep_all = (2 ** CFG_AW)'(ri_sweep_r);
  assign ri_clear_all = (2 ** CFG_AW)'(ri_clear_r);

  // The full reinit of a channel is older than its keep reinit, so it runs first
  always_comb begin
    ri_first      = '0;
    ri_any        = 1'b0;
    ri_first_keep = 1'b0;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      if (ri_pend_r[c] || keep_pend_r[c]) begin
        ri_first      = CH_W'(c);
        ri_any        = 1'b1;
        ri_first_keep = !ri_pend_r[c];
      end
    end
  end

  // Generations of the last full reinit (base) and of the last reinit of
  // either kind (top). Dumps of every generation from base to top belong to
  // the channel's current run, because only configuration commits came
  // between, and the update program sees them as generation top.
  logic [   NUM_CH-1:0][GEN_W-1:0] gen_base_r;
  logic [   NUM_CH-1:0][GEN_W-1:0] gen_top_r;
  logic [2**CFG_AW-1:0][GEN_W-1:0] gen_base_all;
  logic [2**CFG_AW-1:0][GEN_W-1:0] gen_top_all;

  assign gen_base_all = (2 ** CFG_AW * GEN_W)'(gen_base_r);
  assign gen_top_all  = (2 ** CFG_AW * GEN_W)'(gen_top_r);

  // Generations of the dispatched task
  logic             keep_r;
  logic [GEN_W-1:0] keep_gen_r;
  logic [GEN_W-1:0] dump_base_r;
  logic [GEN_W-1:0] dump_top_r;
  logic [GEN_W-1:0] dump_gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_base_r <= '0;
      gen_top_r  <= '0;
    end else if (i_reinit_valid && 32'(i_reinit_ch) < NUM_CH) begin
      gen_top_r[CFG_AW'(i_reinit_ch)] <= i_reinit_gen;
      if (!i_reinit_keep) begin
        gen_base_r[CFG_AW'(i_reinit_ch)] <= i_reinit_gen;
      end
    end
  end

  // Status requests wait in one slot
  logic                 stat_pend_r;
  logic      [CH_W-1:0] stat_ch_r;

  // Dispatch
  disp_e                disp_r;
  task_e                task_r;
  logic      [CH_W-1:0] ch_a_r;
  logic      [CH_W-1:0] ch_b_r;
  logic                 sweep_r;
  logic                 clear_r;
  dump_t                dump_r;
  /* verilator lint_off UNUSEDSIGNAL */  // code setup and the L1 channel are used at dispatch only
  handoff_t             ho_r;
  seed_req_t            seed_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [SC_W-1:0] sc_r;
  logic                 core_busy;

  task_e                pick_task;
  logic      [CH_W-1:0] pick_ch;
  logic                 pick;
  logic                 clash;

  always_comb begin
    pick      = 1'b0;
    pick_task = T_UPDATE;
    pick_ch   = i_dump.ch;
    if (ri_any) begin
      pick      = 1'b1;
      pick_task = T_REINIT;
      pick_ch   = ri_first;
    end else if (stat_pend_r) begin
      pick      = 1'b1;
      pick_task = T_STATUS;
      pick_ch   = stat_ch_r;
    end else if (i_seed_valid) begin
      pick      = 1'b1;
      pick_task = T_SEED;
      pick_ch   = i_seed.l1_ch;
    end else if (i_ho_valid) begin
      pick      = 1'b1;
      pick_task = T_HANDOFF;
      pick_ch   = i_ho.ch;
    end else if (i_dump_valid) begin
      pick      = 1'b1;
      pick_task = T_UPDATE;
      pick_ch   = i_dump.ch;
    end

    // The configuration RAMs cannot read an address written in the same cycle
    clash = (i_lcfg_we && i_lcfg_ch == pick_ch)
            || (pick_task == T_REINIT && i_reinit_valid && i_reinit_ch == pick_ch);
  end

  logic            dispatch;

  // Loop configuration is cleared after reset, one channel per cycle
  logic [CFG_AW:0] fill_r;
  logic            filling;

  assign filling = (32'(fill_r) < NUM_CH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else if (filling) begin
      fill_r <= fill_r + 1'b1;
    end
  end

  assign dispatch = (disp_r == D_IDLE) && pick && !clash && !filling;

  // Readies to the other units
  // Each ready is built from registered state, the valids ahead of it and its
  // own clash, not from the priority mux. Through the mux the path from one
  // port to another was too long for the 40% of the clock that a unit gets.
  logic accepting;
  logic seed_clash;
  logic ho_clash;
  logic dump_clash;

  assign accepting    = (disp_r == D_IDLE) && !filling && !ri_any && !stat_pend_r;
  assign seed_clash   = i_lcfg_we && i_lcfg_ch == i_seed.l1_ch;
  assign ho_clash     = i_lcfg_we && i_lcfg_ch == i_ho.ch;
  assign dump_clash   = i_lcfg_we && i_lcfg_ch == i_dump.ch;
  assign o_seed_ready = accepting && i_seed_valid && !seed_clash;
  assign o_ho_ready   = accepting && !i_seed_valid && i_ho_valid && !ho_clash;
  assign o_dump_ready = accepting && !i_seed_valid && !i_ho_valid && i_dump_valid && !dump_clash;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disp_r      <= D_IDLE;
      ri_pend_r   <= '1;
      keep_pend_r <= '0;
      ri_sweep_r  <= '1;
      ri_clear_r  <= '1;
      stat_pend_r <= 1'b0;
    end else begin
      case (disp_r)
        D_IDLE:  if (dispatch) disp_r <= D_SETUP;
        D_SETUP: disp_r <= D_RUN;
        D_RUN:   if (!core_busy) disp_r <= D_IDLE;
        default: disp_r <= D_IDLE;
      endcase

      // The sweep flag only picks the zero values. Whether the reinit clears
      // sync, conf and fll is kept apart, because a real reinit that replaces
      // the sweep's values must still clear what the RAM held before the reset.
      if (dispatch && pick_task == T_REINIT && !ri_first_keep) begin
        ri_pend_r[CFG_AW'(pick_ch)]  <= 1'b0;
        ri_clear_r[CFG_AW'(pick_ch)] <= 1'b0;
      end
      if (dispatch && pick_task == T_REINIT && ri_first_keep) begin
        keep_pend_r[CFG_AW'(pick_ch)] <= 1'b0;
      end

      // A full reinit replaces a keep reinit still waiting
      if (i_reinit_valid && 32'(i_reinit_ch) < NUM_CH && i_reinit_keep) begin
        keep_pend_r[CFG_AW'(i_reinit_ch)] <= 1'b1;
      end
      if (i_reinit_valid && 32'(i_reinit_ch) < NUM_CH && !i_reinit_keep) begin
        ri_pend_r[CFG_AW'(i_reinit_ch)]   <= 1'b1;
        keep_pend_r[CFG_AW'(i_reinit_ch)] <= 1'b0;
        ri_sweep_r[CFG_AW'(i_reinit_ch)]  <= 1'b0;
      end

      if (dispatch && pick_task == T_STATUS) begin
        stat_pend_r <= 1'b0;
      end
      if (i_stat_req) begin
        stat_pend_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_stat_req) begin
      stat_ch_r <= i_stat_ch;
    end
    if (dispatch) begin
      task_r  <= pick_task;
      ch_a_r  <= pick_ch;
      ch_b_r  <= i_seed.l5_ch;
      sweep_r <= ri_sweep_all[CFG_AW'(pick_ch)];
      // Only a reinit reads the clear flag, so it is indexed by the reinit
      // channel and stays off the paths from the request ports
      clear_r <= ri_clear_all[CFG_AW'(ri_first)];
      sc_r    <= i_sc;
      keep_r  <= (pick_task == T_REINIT) && ri_first_keep;
      keep_gen_r <= gen_top_all[CFG_AW'(pick_ch)];
      if (pick_task == T_UPDATE) begin
        dump_r      <= i_dump;
        dump_base_r <= gen_base_all[CFG_AW'(pick_ch)];
        dump_top_r  <= gen_top_all[CFG_AW'(pick_ch)];
      end
      if (pick_task == T_HANDOFF) begin
        ho_r <= i_ho;
      end
      if (pick_task == T_SEED) begin
        seed_r <= i_seed;
      end
    end
  end

  // Generation the update program compares with its state
  always_ff @(posedge i_clk) begin
    if (disp_r == D_SETUP) begin
      if (GEN_W'(dump_r.gen - dump_base_r) <= GEN_W'(dump_top_r - dump_base_r)) begin
        dump_gen_r <= dump_top_r;
      end else begin
        dump_gen_r <= dump_r.gen;
      end
    end
  end

  // Hand-off elapsed time, SC less the snapshot start, over two cycles
  logic [  32:0] elapsed_lo_r;
  logic [  31:0] elapsed_hi_r [2];
  logic [  31:0] elapsed_hi;
  logic [DW-1:0] elapsed_r;

  assign elapsed_hi = elapsed_lo_r[32] ? elapsed_hi_r[1] : elapsed_hi_r[0];

  always_ff @(posedge i_clk) begin
    elapsed_lo_r    <= {1'b0, sc_r[31:0]} - {1'b0, ho_r.snap_sc[31:0]};
    elapsed_hi_r[0] <= sc_r[63:32] - ho_r.snap_sc[63:32];
    elapsed_hi_r[1] <= sc_r[63:32] - ho_r.snap_sc[63:32] - 1'b1;
    if (elapsed_hi[31]) begin
      elapsed_r <= '0;
    end else if (elapsed_hi != '0 || elapsed_lo_r[31:ELAPSED_W] != '0) begin
      elapsed_r <= DW'((1 << ELAPSED_W) - 1);
    end else begin
      elapsed_r <= DW'(elapsed_lo_r[ELAPSED_W-1:0]);
    end
  end

  // Loop configuration and reinit values
  loop_cfg_t            cfg_q;
  logic      [RI_W-1:0] ri_q;

  gnl_ram_1r1w #(
      .WIDTH($bits(loop_cfg_t)),
      .DEPTH(NUM_CH)
  ) u_cfg_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (filling || (i_lcfg_we && 32'(i_lcfg_ch) < NUM_CH)),
      .i_waddr(filling ? CFG_AW'(fill_r) : CFG_AW'(i_lcfg_ch)),
      .i_wdata(filling ? '0 : i_lcfg),
      .i_re   (dispatch),
      .i_raddr(CFG_AW'(pick_ch)),
      .o_rdata(cfg_q)
  );

  gnl_ram_1r1w #(
      .WIDTH(RI_W),
      .DEPTH(NUM_CH)
  ) u_reinit_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_reinit_valid && 32'(i_reinit_ch) < NUM_CH && !i_reinit_keep),
      .i_waddr(CFG_AW'(i_reinit_ch)),
      .i_wdata({i_reinit_gen, i_reinit_nco.carr_rate, i_reinit_nco.code_rate}),
      .i_re   (dispatch && pick_task == T_REINIT),
      .i_raddr(CFG_AW'(pick_ch)),
      .o_rdata(ri_q)
  );

  logic [ GEN_W-1:0] ri_gen;
  logic [RATE_W-1:0] ri_carr;
  logic [RATE_W-1:0] ri_code;

  assign {ri_gen, ri_carr, ri_code} = sweep_r ? '0 : ri_q;

  // Core
  logic                  ram_en;
  logic                  ram_we;
  logic  [ STATE_AW-1:0] ram_addr;
  logic  [ STATE_AW-1:0] base_a_r;
  logic  [ STATE_AW-1:0] base_b_r;
  data_t                 ram_wdata;
  data_t                 ram_rdata;
  logic  [  FIELD_W-1:0] field_sel;
  data_t                 field;
  logic                  out_valid;
  logic  [    OUT_W-1:0] out_sel;
  data_t                 out_data;
  logic                  emit_valid;
  logic  [   EMIT_W-1:0] emit_sel;
  logic  [2**EMIT_W-1:0] emit_busy;
  logic  [     PC_W-1:0] entry;

  always_comb begin
    case (task_r)
      T_REINIT: entry = keep_r ? PC_KEEP : PC_REINIT;
      T_HANDOFF: entry = PC_HANDOFF;
      T_SEED: entry = PC_SEED;
      T_STATUS: entry = PC_STATUS;
      default: entry = PC_UPDATE;
    endcase
  end

  // Channel bases in the state RAM, WORDS words per channel
  // The channel bases are formed a cycle after dispatch, and the core adds
  // the word before its address register. It issues its first operation no
  // earlier than three cycles after dispatch.
  always_ff @(posedge i_clk) begin
    base_a_r <= STATE_AW'(ch_a_r) * STATE_AW'(WORDS);
    base_b_r <= STATE_AW'(ch_b_r) * STATE_AW'(WORDS);
  end

  gnl_loop_core #(
      .ADDR_W(STATE_AW)
  ) u_core (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (disp_r == D_SETUP),
      .i_entry     (entry),
      .o_busy      (core_busy),
      .o_field_sel (field_sel),
      .i_field     (field),
      .o_ram_en    (ram_en),
      .o_ram_we    (ram_we),
      .i_ram_base_a(base_a_r),
      .i_ram_base_b(base_b_r),
      .o_ram_addr  (ram_addr),
      .o_ram_wdata (ram_wdata),
      .i_ram_rdata (ram_rdata),
      .o_out_valid (out_valid),
      .o_out_sel   (out_sel),
      .o_out_data  (out_data),
      .o_emit_valid(emit_valid),
      .o_emit_sel  (emit_sel),
      .i_emit_busy (emit_busy)
  );

  // Channel state
  gnl_ram_1p #(
      .WIDTH(DW),
      .DEPTH(STATE_DEPTH)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Operand fields
  logic band;

  assign band = EN_L5 && (32'(ch_a_r) >= NUM_L1_CH);

  always_comb begin
    field = '0;
    case (int'(field_sel))
      F_DUMP_SC: field = data_t'(dump_r.sc[DW-1:0]);
      F_DUMP_FRAC: field = data_t'(dump_r.code_frac);
      F_DUMP_GEN: field = data_t'(dump_gen_r);
      F_DUMP_PARTIAL: field = data_t'(dump_r.partial);
      F_BAND: field = data_t'(band);
      F_MPMON: field = data_t'(EN_MPMON);
      F_PLL_K1: field = data_t'(cfg_q.pll_k1);
      F_PLL_K2: field = data_t'(cfg_q.pll_k2);
      F_FLL_K1: field = data_t'(cfg_q.fll_k1);
      F_DLL_K1: field = data_t'(cfg_q.dll_k1);
      F_ALPHA: field = data_t'(cfg_q.alpha_log2);
      F_LOCK_THRESH: field = data_t'(cfg_q.lock_thresh);
      F_FLL_EN: field = data_t'(cfg_q.fll_en);
      F_RI_GEN: field = keep_r ? data_t'(keep_gen_r) : data_t'(ri_gen);
      F_RI_CARR: field = data_t'($signed(ri_carr));
      F_RI_CODE: field = data_t'(ri_code);
      F_RI_SWEEP: field = data_t'(clear_r);
      F_HO_BIN: field = data_t'(ho_r.code_bin);
      F_HO_DOPP: field = data_t'(ho_r.dopp_bin);
      F_HO_CENTRE: field = data_t'(ho_r.centre_rate);
      F_HO_JOB: field = data_t'(ho_r.job);
      F_ELAPSED: field = elapsed_r;
      F_SC: field = data_t'(sc_r[DW-1:0]);
      F_SEED_GEN: field = data_t'(seed_r.l5_gen);
      F_SEED_BIAS: field = data_t'($signed(seed_r.code_bias));
      F_EN_L5: field = data_t'(EN_L5);
      F_DUMP_E1: field = data_t'(dump_r.sig != SIG_CA);
      F_DUMP_E1C: field = data_t'(dump_r.sig == SIG_E1C);
      F_DUMP_SIG: field = data_t'(dump_r.sig);
      F_QUARTER: field = data_t'(dump_r.quarter);
      F_DUMP_JUMP: field = data_t'(dump_r.jump);
      F_DUMP_JDIR: field = data_t'(dump_r.jump_dir);
      F_SEC_COUNT: field = data_t'(dump_r.sec_count);
      F_SEC_CODE: field = data_t'(i_sec_code);
      F_SEC_LEN: field = data_t'(i_sec_len);
      F_JUMP_LIMIT: field = data_t'(i_jump_limit);
      default: begin
        for (int k = 0; k < NUM_TAPS; k++) begin
          if (int'(field_sel) == F_TAP_I0 + k) begin
            field = data_t'($signed(dump_r.tap_i[k]));
          end
          if (int'(field_sel) == F_TAP_Q0 + k) begin
            field = data_t'($signed(dump_r.tap_q[k]));
          end
        end
      end
    endcase
  end

  // Output registers
  logic       [RATE_W-1:0] upd_carr_r;
  logic       [RATE_W-1:0] upd_code_r;
  nco_set_t                st_nco_r;
  logic       [ GEN_W-1:0] st_gen_r;
  logic                    st_refused_r;
  logic       [    DW-1:0] st_offset_r;
  logic       [      32:0] st_lo_r;
  logic       [  SC_W-1:0] st_sc_r;
  logic       [ JOB_W-1:0] conf_job_r;
  logic                    corr_locked_r;
  logic       [      15:0] corr_cn0_r;
  logic       [       1:0] upd_jump_r;
  logic       [   SEC_W:0] upd_sec_r;
  ch_status_t              stat_r;

  // Move and secondary fields default to zero for every update that does not set them
  always_ff @(posedge i_clk) begin
    if (disp_r == D_SETUP) begin
      upd_jump_r <= '0;
      upd_sec_r  <= '0;
    end else if (out_valid && int'(out_sel) == O_UPD_JUMP) begin
      upd_jump_r <= out_data[1:0];
    end else if (out_valid && int'(out_sel) == O_UPD_SEC) begin
      upd_sec_r <= out_data[SEC_W:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_valid) begin
      case (int'(out_sel))
        O_UPD_CARR: upd_carr_r <= out_data[RATE_W-1:0];
        O_UPD_CODE: upd_code_r <= out_data[RATE_W-1:0];
        O_ST_CARR: st_nco_r.carr_rate <= out_data[RATE_W-1:0];
        O_ST_CODE: st_nco_r.code_rate <= out_data[RATE_W-1:0];
        O_ST_PHASE: st_nco_r.carr_phase <= out_data[PHASE_W-1:0];
        O_ST_FRAC: st_nco_r.code_frac <= out_data[PHASE_W-1:0];
        O_ST_OFFSET: st_offset_r <= out_data;
        O_ST_GEN: st_gen_r <= out_data[GEN_W-1:0];
        O_ST_REFUSED: st_refused_r <= out_data[0];
        O_CONF_JOB: conf_job_r <= out_data[JOB_W-1:0];
        O_CORR_LOCKED: corr_locked_r <= out_data[0];
        O_CORR_CN0: corr_cn0_r <= out_data[15:0];
        O_S_LOCKED: stat_r.locked <= out_data[0];
        O_S_BSYNC: stat_r.bit_sync <= out_data[0];
        O_S_FALSE: stat_r.false_lock <= out_data[0];
        O_S_CN0: stat_r.cn0 <= out_data[15:0];
        O_S_SLIPS: stat_r.slips <= out_data[15:0];
        O_S_PI: stat_r.prompt_i <= out_data[TAP_W-1:0];
        O_S_PQ: stat_r.prompt_q <= out_data[TAP_W-1:0];
        O_S_CARR: stat_r.carr_rate <= out_data[RATE_W-1:0];
        O_S_CODE: stat_r.code_phase <= out_data[PHASE_W-1:0];
        O_S_ASYM: stat_r.mp_asym <= out_data[15:0];
        O_S_E1: begin
          stat_r.jumps     <= out_data[JUMPS_W-1:0];
          stat_r.jump_dir  <= jump_dir_e'(out_data[16]);
          stat_r.sec_known <= out_data[17];
          stat_r.bump      <= out_data[20+:BUMP_W];
          stat_r.sec_chip  <= out_data[24+:SEC_W];
        end
        default: begin
          for (int k = 0; k < NUM_TAPS; k++) begin
            if (int'(out_sel) == O_S_AMP0 + k) begin
              stat_r.tap_amp[k] <= out_data[15:0];
            end
          end
        end
      endcase
    end
  end

  // Start SC, base plus offset over two cycles
  logic [SC_W-1:0] st_base;

  assign st_base = (task_r == T_HANDOFF) ? ho_r.snap_sc : sc_r;

  always_ff @(posedge i_clk) begin
    st_lo_r <= {1'b0, st_base[31:0]} + {1'b0, st_offset_r[31:0]};
    st_sc_r <= {
      st_base[63:32] + 32'($signed(st_offset_r[DW-1:32])) + 32'(st_lo_r[32]), st_lo_r[31:0]
    };
  end

  // Ports
  always_comb begin
    emit_busy          = '0;
    emit_busy[E_UPD]   = o_upd_valid;
    emit_busy[E_START] = o_start_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_upd_valid     <= 1'b0;
      o_start_valid   <= 1'b0;
      o_confirm_valid <= 1'b0;
      o_corr_valid    <= 1'b0;
      o_stat_valid    <= 1'b0;
    end else begin
      o_confirm_valid <= emit_valid && int'(emit_sel) == E_CONFIRM;
      o_corr_valid    <= emit_valid && int'(emit_sel) == E_CORR;
      o_stat_valid    <= emit_valid && int'(emit_sel) == E_STAT;
      if (emit_valid && int'(emit_sel) == E_UPD) begin
        o_upd_valid <= 1'b1;
      end else if (i_upd_ready) begin
        o_upd_valid <= 1'b0;
      end
      if (emit_valid && int'(emit_sel) == E_START) begin
        o_start_valid <= 1'b1;
      end else if (i_start_ready) begin
        o_start_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit_valid && int'(emit_sel) == E_UPD) begin
      o_upd.ch         <= dump_r.ch;
      o_upd.gen        <= dump_r.gen;
      o_upd.carr_rate  <= upd_carr_r;
      o_upd.code_rate  <= upd_code_r;
      o_upd.jump       <= upd_jump_r[0];
      o_upd.jump_dir   <= jump_dir_e'(upd_jump_r[1]);
      o_upd.sec_known  <= upd_sec_r[SEC_W];
      o_upd.sec_offset <= upd_sec_r[SEC_W-1:0];
    end
    if (emit_valid && int'(emit_sel) == E_START) begin
      o_start.job      <= (task_r == T_HANDOFF) ? ho_r.job : '0;
      o_start.ch       <= (task_r == T_HANDOFF) ? ho_r.ch : seed_r.l5_ch;
      o_start.gen      <= st_gen_r;
      o_start.nco      <= st_nco_r;
      o_start.start_sc <= st_sc_r;
      o_start.refused  <= st_refused_r;
    end
    if (emit_valid && int'(emit_sel) == E_CONFIRM) begin
      o_confirm.job    <= conf_job_r;
      o_confirm.locked <= 1'b1;
    end
    if (emit_valid && int'(emit_sel) == E_CORR) begin
      o_corr.dump   <= dump_r;
      o_corr.locked <= corr_locked_r;
      o_corr.cn0    <= corr_cn0_r;
    end
    if (emit_valid && int'(emit_sel) == E_STAT) begin
      o_stat <= stat_r;
    end
  end

`ifndef SYNTHESIS
  // The start SC needs three cycles after its offset is written
  logic [2:0] offset_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_age_r <= '0;
    end else begin
      offset_age_r <= {offset_age_r[1:0], out_valid && int'(out_sel) == O_ST_OFFSET};
    end
  end

  a_start_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit_valid && int'(emit_sel) == E_START
    |-> offset_age_r == '0 && !(out_valid && int'(out_sel) == O_ST_OFFSET));
  a_upd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_upd_valid && !i_upd_ready |=> o_upd_valid && $stable(
      o_upd
  ));
  a_start_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_start_valid && !i_start_ready |=> o_start_valid && $stable(
      o_start
  ));
  a_one_stat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stat_req |-> !stat_pend_r);
  a_no_cfg_in_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) filling |-> !i_lcfg_we);
  a_reinit_ch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_reinit_valid |-> 32'(i_reinit_ch) < NUM_CH);
  a_keep_after_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dispatch && pick_task == T_REINIT && ri_first_keep |-> !ri_pend_r[CFG_AW'(pick_ch)]);
  a_clear_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ri_clear_r & ~ri_pend_r) == '0);
  a_sweep_values_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ri_pend_r & ri_sweep_r & ~ri_clear_r) == '0);
  a_clear_before_tasks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dispatch && pick_task != T_REINIT |-> ri_clear_r == '0);
  a_dump_no_reinit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dispatch && pick_task == T_UPDATE |-> ri_pend_r == '0 && keep_pend_r == '0);
  a_dump_ch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dump_valid |-> 32'(i_dump.ch) < NUM_CH);
  a_ho_l1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ho_valid |-> 32'(i_ho.ch) < NUM_L1_CH);
  a_ram_base_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_en |-> disp_r == D_RUN && $past(
      disp_r
  ) == D_RUN);
  a_ready_seed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_seed_ready == (dispatch && pick_task == T_SEED));
  a_ready_ho :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ho_ready == (dispatch && pick_task == T_HANDOFF));
  a_ready_dump :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dump_ready == (dispatch && pick_task == T_UPDATE));
  a_jump_e1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit_valid && int'(emit_sel) == E_UPD && upd_jump_r[0] |-> dump_r.sig != SIG_CA);
  a_dump_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dump_valid && !o_dump_ready |=> i_dump_valid && $stable(
      i_dump
  ));
`endif

endmodule

// Acquisition job queue. An entry is held from acceptance until its one record
// goes to the record master. A result that carries a hand-off parks here while
// the channel tries to lock, so gnl_det can run other jobs meanwhile. A failed
// confirmation disables the channel, waits out the penalty and re-issues the
// job with a forced capture while attempts remain. The confirmation and penalty
// windows count sample milliseconds, so we also count core milliseconds and end
// a wait that outlives its window by two of them with a timeout record.
module gnl_time_jobq
  import gnl_pkg::*;
#(
    parameter int unsigned JOB_DEPTH      = 8,
    // The parameter takes the package default's name so that proofs can override it
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned CORE_MS_CYCLES = gnl_pkg::CORE_MS_CYCLES
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_ms_tick,
    output logic                        o_core_tick,
    // Submit
    input  logic                        i_submit_valid,
    input  job_t                        i_submit_job,
    output logic                        o_full,
    output logic        [JOB_DEPTH-1:0] o_held,
    output logic        [    JOB_W-1:0] o_last,
    // Channel reservation and false-alarm disable
    output logic                        o_reserve_valid,
    output logic        [     CH_W-1:0] o_reserve_ch,
    output logic        [    JOB_W-1:0] o_reserve_job,
    output logic                        o_release_valid,
    output logic        [     CH_W-1:0] o_release_ch,
    output logic                        o_fa_valid,
    output logic        [     CH_W-1:0] o_fa_ch,
    input  logic                        i_fa_ready,
    input  logic        [    JOB_W-1:0] i_job_index,
    output code_cfg_t                   o_job_code,
    // Detection engine
    output logic                        o_job_valid,
    output job_issue_t                  o_job,
    input  logic                        i_job_ready,
    input  logic                        i_res_valid,
    input  acq_result_t                 i_res,
    output logic                        o_res_ready,
    input  logic                        i_confirm_valid,
    input  confirm_t                    i_confirm,
    // Records
    output logic                        o_rec_valid,
    output acq_result_t                 o_rec,
    output logic                        o_rec_ho_en,
    output logic        [     CH_W-1:0] o_rec_ho_ch,
    input  logic                        i_rec_ready
);

  localparam int unsigned WAIT_W = 17;
  localparam int unsigned JOB_SLOTS = 1 << JOB_W;
  localparam int unsigned PRESCALE_W = (CORE_MS_CYCLES > 1) ? $clog2(CORE_MS_CYCLES) : 1;

  typedef enum logic [2:0] {
    S_FREE,
    S_QUEUED,
    S_RUN,
    S_CONFIRM,
    S_FALSE_ALARM,
    S_PENALTY,
    S_FINAL
  } entry_e;

  entry_e      [JOB_DEPTH-1:0]             state_r;
  job_t        [JOB_DEPTH-1:0]             job_r;
  logic        [JOB_DEPTH-1:0][       3:0] attempt_r;
  logic        [JOB_DEPTH-1:0][       0:0] force_r;
  logic        [JOB_DEPTH-1:0][      15:0] timer_r;
  logic        [JOB_DEPTH-1:0][WAIT_W-1:0] wait_r;
  logic        [JOB_DEPTH-1:0]             timeout_r;
  acq_result_t [JOB_DEPTH-1:0]             res_r;

  // Entry selection
  logic        [JOB_DEPTH-1:0]             free_vec;
  logic        [JOB_DEPTH-1:0]             queued_vec;
  logic        [JOB_DEPTH-1:0]             final_vec;
  logic        [JOB_DEPTH-1:0]             fa_vec;
  logic        [    JOB_W-1:0]             free_idx;
  logic        [    JOB_W-1:0]             final_idx;
  logic        [    JOB_W-1:0]             fa_idx;
  logic        [    JOB_W-1:0]             issue_pick;
  logic                                    issue_any;
  logic        [    JOB_W-1:0]             rr_r;

  // Entries widened to every entry number for reads, so any index is in range
  logic        [JOB_SLOTS-1:0]             queued_all;
  logic        [JOB_SLOTS-1:0][       2:0] state_all;
  job_t        [JOB_SLOTS-1:0]             job_all;
  logic        [JOB_SLOTS-1:0][       3:0] attempt_all;
  logic        [JOB_SLOTS-1:0]             force_all;
  logic        [JOB_SLOTS-1:0]             timeout_all;
  acq_result_t [JOB_SLOTS-1:0]             res_all;

  assign queued_all  = JOB_SLOTS'(queued_vec);
  assign state_all   = $bits(state_all)'(state_r);
  assign job_all     = $bits(job_all)'(job_r);
  assign attempt_all = $bits(attempt_all)'(attempt_r);
  assign force_all   = $bits(force_all)'(force_r);
  assign timeout_all = $bits(timeout_all)'(timeout_r);
  assign res_all     = $bits(res_all)'(res_r);

  always_comb begin
    for (int e = 0; e < JOB_DEPTH; e++) begin
      free_vec[e] = (state_r[e] == S_FREE);
      queued_vec[e] = (state_r[e] == S_QUEUED);
      final_vec[e] = (state_r[e] == S_FINAL);
      fa_vec[e] = (state_r[e] == S_FALSE_ALARM);
    end

    free_idx = '0;
    final_idx = '0;
    fa_idx = '0;
    for (int e = JOB_DEPTH - 1; e >= 0; e--) begin
      if (free_vec[e]) free_idx = JOB_W'(e);
      if (final_vec[e]) final_idx = JOB_W'(e);
      if (fa_vec[e]) fa_idx = JOB_W'(e);
    end

    // Round robin over queued entries, starting after the last issued one
    issue_pick = '0;
    issue_any  = 1'b0;
    for (int step = JOB_DEPTH; step >= 1; step--) begin
      logic [JOB_W:0] slot;
      slot = (JOB_W + 1)'(rr_r) + (JOB_W + 1)'(step);
      if (slot >= (JOB_W + 1)'(JOB_DEPTH)) slot = slot - (JOB_W + 1)'(JOB_DEPTH);
      if (queued_all[slot[JOB_W-1:0]]) begin
        issue_pick = slot[JOB_W-1:0];
        issue_any  = 1'b1;
      end
    end
  end

  // Core millisecond prescaler, shared by every waiting entry
  logic [PRESCALE_W-1:0] prescale_r;
  logic                  core_tick;

  assign core_tick   = prescale_r == PRESCALE_W'(CORE_MS_CYCLES - 1);
  assign o_core_tick = core_tick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || core_tick) begin
      prescale_r <= '0;
    end else begin
      prescale_r <= prescale_r + PRESCALE_W'(1);
    end
  end

  // A wait reaches its bound when its core count runs out before its window ends
  logic [JOB_DEPTH-1:0] bound_hit;

  always_comb begin
    for (int e = 0; e < JOB_DEPTH; e++) begin
      bound_hit[e] = (state_r[e] == S_CONFIRM || state_r[e] == S_PENALTY)
                     && wait_r[e] == '0 && timer_r[e] != '0;
    end
  end

  assign o_full = (free_vec == '0);
  assign o_held = ~free_vec;
  assign o_job_code = job_all[i_job_index].code;

  // Issue register
  logic             issue_valid_r;
  logic [JOB_W-1:0] issue_idx_r;
  logic             issue_fire;

  assign issue_fire  = issue_valid_r && i_job_ready;
  assign o_job_valid = issue_valid_r;

  always_comb begin
    o_job = '0;
    o_job.index = issue_idx_r;
    o_job.attempt = attempt_all[issue_idx_r];
    o_job.force_capture = force_all[issue_idx_r];
    o_job.job = job_all[issue_idx_r];
  end

  // Record output: a parked record goes first, else a final result passes through
  logic res_final;
  logic any_final;
  logic direct_fire;
  logic parked_fire;

  assign any_final = (final_vec != '0);
  assign res_final = i_res_valid && !i_res.handoff;

  always_comb begin
    if (any_final) begin
      o_rec_valid = 1'b1;
      o_rec = res_all[final_idx];
      o_rec_ho_en = job_all[final_idx].handoff_en;
      o_rec_ho_ch = job_all[final_idx].handoff_ch;
    end else begin
      o_rec_valid = res_final;
      o_rec = i_res;
      o_rec_ho_en = job_all[i_res.job].handoff_en;
      o_rec_ho_ch = job_all[i_res.job].handoff_ch;
    end
  end

  assign parked_fire = any_final && i_rec_ready;
  assign direct_fire = !any_final && res_final && i_rec_ready;
  assign o_res_ready = i_res.handoff ? 1'b1 : (!any_final && i_rec_ready);

  // Reservation follows the entry
  assign o_reserve_valid = i_submit_valid && i_submit_job.handoff_en;
  assign o_reserve_ch = i_submit_job.handoff_ch;
  assign o_reserve_job = free_idx;

  logic [JOB_W-1:0] release_idx;
  assign release_idx = parked_fire ? final_idx : i_res.job;
  assign o_release_valid = (parked_fire || direct_fire) && job_all[release_idx].handoff_en;
  assign o_release_ch = job_all[release_idx].handoff_ch;

  assign o_fa_valid = (fa_vec != '0);
  assign o_fa_ch = job_all[fa_idx].handoff_ch;

  // Entry state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {JOB_DEPTH{S_FREE}};
      job_r <= '0;
      attempt_r <= '0;
      force_r <= '0;
      timer_r <= '0;
      wait_r <= '0;
      timeout_r <= '0;
      res_r <= '0;
      rr_r <= JOB_W'(JOB_DEPTH - 1);
      issue_valid_r <= 1'b0;
      issue_idx_r <= '0;
      o_last <= '0;
    end else begin
      // Timers count down on the millisecond tick, wait bounds on the core tick
      for (int e = 0; e < JOB_DEPTH; e++) begin
        if (i_ms_tick && timer_r[e] != '0) timer_r[e] <= timer_r[e] - 16'd1;
        if (core_tick && wait_r[e] != '0) wait_r[e] <= wait_r[e] - WAIT_W'(1);

        if (state_r[e] == S_CONFIRM && timer_r[e] == '0) state_r[e] <= S_FALSE_ALARM;

        if (state_r[e] == S_PENALTY && timer_r[e] == '0) begin
          state_r[e]   <= S_QUEUED;
          attempt_r[e] <= attempt_r[e] + 4'd1;
          force_r[e]   <= 1'b1;
        end

        if (bound_hit[e] && state_r[e] == S_CONFIRM) begin
          state_r[e]   <= S_FALSE_ALARM;
          timeout_r[e] <= 1'b1;
        end

        if (bound_hit[e] && state_r[e] == S_PENALTY) begin
          state_r[e] <= S_FINAL;
          res_r[e].status <= ACQ_ABORT_TIMEOUT;
        end
      end

      if (i_submit_valid) begin
        state_r[free_idx] <= S_QUEUED;
        job_r[free_idx] <= i_submit_job;
        attempt_r[free_idx] <= 4'd1;
        force_r[free_idx] <= 1'b0;
        o_last <= free_idx;
      end

      if (!issue_valid_r && issue_any) begin
        issue_valid_r <= 1'b1;
        issue_idx_r   <= issue_pick;
      end else if (issue_fire) begin
        issue_valid_r <= 1'b0;
        state_r[issue_idx_r] <= S_RUN;
        rr_r <= issue_idx_r;
      end

      if (i_res_valid && o_res_ready && i_res.handoff) begin
        state_r[i_res.job] <= S_CONFIRM;
        res_r[i_res.job] <= i_res;
        timer_r[i_res.job] <= job_all[i_res.job].confirm_ms;
        wait_r[i_res.job] <= WAIT_W'(job_all[i_res.job].confirm_ms) + WAIT_W'(2);
        timeout_r[i_res.job] <= 1'b0;
      end

      if (direct_fire) state_r[i_res.job] <= S_FREE;
      if (parked_fire) state_r[final_idx] <= S_FREE;

      if (i_confirm_valid && state_all[i_confirm.job] == S_CONFIRM) begin
        if (i_confirm.locked) begin
          state_r[i_confirm.job] <= S_FINAL;
          res_r[i_confirm.job].status <= ACQ_ACQUIRED;
        end else begin
          state_r[i_confirm.job]   <= S_FALSE_ALARM;
          timeout_r[i_confirm.job] <= 1'b0;
        end
      end

      if (o_fa_valid && i_fa_ready) begin
        if (timeout_all[fa_idx]) begin
          state_r[fa_idx] <= S_FINAL;
          res_r[fa_idx].status <= ACQ_ABORT_TIMEOUT;
        end else if (attempt_all[fa_idx] < job_all[fa_idx].attempts) begin
          state_r[fa_idx] <= S_PENALTY;
          timer_r[fa_idx] <= job_all[fa_idx].penalty_ms;
          wait_r[fa_idx]  <= WAIT_W'(job_all[fa_idx].penalty_ms) + WAIT_W'(2);
        end else begin
          state_r[fa_idx] <= S_FINAL;
          res_r[fa_idx].status <= ACQ_FALSE_ALARM;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Results and confirmations refer to entries in the matching state
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_res_valid |-> state_all[i_res.job] == S_RUN);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_submit_valid |-> !o_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_job_valid && !i_job_ready |=> o_job_valid && $stable(
      o_job
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_res_valid && !o_res_ready |=> i_res_valid && $stable(
      i_res
  ));

  // No wait outlives its bound
  for (genvar e = 0; e < JOB_DEPTH; e++) begin : g_wait_bound
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r[e] == S_CONFIRM || state_r[e] == S_PENALTY) && wait_r[e] == '0
      |=> !(state_r[e] == S_CONFIRM || state_r[e] == S_PENALTY));
  end
`endif

endmodule

// Acquisition job control and detection for one PRN at a time.
// A search loads the code, streams its passes through gnl_acq and gnl_dfft and
// keeps the four largest peaks (gnl_det_eval). The peaks are then verified
// A-of-B on fresh snapshot milliseconds, strongest first (gnl_det_ver), and a
// verified peak is handed to a tracking channel. This module sequences the
// job's captures, passes (gnl_det_pass), tests, re-dwells and aborts, with a
// core-clock bound on a capture that the sample side never answers.
module gnl_det
  import gnl_pkg::*;
#(
    parameter  int unsigned NUM_LANES  = 128,
    parameter  int unsigned CODE_CHIPS = 1023,
    localparam int unsigned LANE_W     = $clog2(NUM_LANES)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_core_tick,
    input  logic                       i_job_valid,
    input  job_issue_t                 i_job,
    output logic                       o_job_ready,
    output logic                       o_cap_start,
    input  logic                       i_cap_busy,
    input  logic                       i_cap_done,
    input  logic                       i_cap_abort,
    input  logic        [    SC_W-1:0] i_cap_sc,
    output logic                       o_load_valid,
    output code_cfg_t                  o_load_code,
    input  logic                       i_load_done,
    output logic                       o_pass_valid,
    output acq_pass_t                  o_pass,
    input  logic                       i_pass_ready,
    input  logic                       i_pass_done,
    input  logic                       i_parity_err,
    output logic                       o_acq_abort,
    output logic                       o_flush,
    input  logic                       i_dfft_idle,
    input  logic                       i_fl_valid,
    input  logic        [NC_SUM_W-1:0] i_fl_sum,
    input  logic        [    LANE_W:0] i_fl_lanes,
    input  logic                       i_ev_valid,
    input  nc_word_t                   i_ev_cells,
    input  logic        [  LANE_W-1:0] i_ev_lane,
    input  logic        [         2:0] i_ev_word,
    input  logic                       i_ev_sat,
    input  logic                       i_ev_mask,
    input  logic                       i_ev_last,
    output logic                       o_res_valid,
    output acq_result_t                o_res,
    input  logic                       i_res_ready,
    output logic                       o_ho_valid,
    output handoff_t                   o_ho,
    input  logic                       i_ho_ready,
    output logic                       o_busy
);

  // At the product rate a capture step takes at most about 43 ms (a capture
  // still running in gnl_dec, our own alignment and our own 20 ms), so 64 is
  // never reached while samples come.
  localparam int unsigned CAP_WAIT_MS = 64;
  localparam int unsigned CAP_MS_W = $clog2(CAP_WAIT_MS + 1);
  typedef enum logic [4:0] {
    ST_IDLE,
    ST_CAP_WAIT,
    ST_CAP_RUN,
    ST_LOAD,
    ST_LOAD_WAIT,
    ST_SEARCH,
    ST_SEARCH_END,
    ST_PICK,
    ST_VER_TEST,
    ST_VER_ISSUE,
    ST_VER_END,
    ST_DECIDE,
    ST_DRIFT,
    ST_HANDOFF,
    ST_RESULT,
    ST_ABORT
  } state_e;

  typedef enum logic [2:0] {
    CAP_TO_RESULT,
    CAP_TO_LOAD,
    CAP_TO_SEARCH,
    CAP_TO_TEST,
    CAP_TO_SEGMENT
  } cap_next_e;

  state_e                                state_r;
  state_e                                drift_ret_r;
  cap_next_e                             cap_next_r;
  /* verilator lint_off UNUSEDSIGNAL */  // attempt and force_capture are taken from i_job at acceptance
  job_issue_t                            job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  snap_valid_r;
  logic        [     SC_W-1:0]           cap_sc_r;
  logic        [     SC_W-1:0]           dwell_sc_r;
  logic        [         31:0]           cycles_r;
  logic        [          3:0]           attempt_r;
  acq_status_e                           status_r;
  acq_status_e                           abort_status_r;
  logic                                  flush_sent_r;

  // Pass bookkeeping
  logic                                  pass_fire;
  logic        [    BIN_W-1:0]           offset;
  logic                                  no_passes;
  logic                                  segment_capture;
  logic                                  passes_read;
  logic                                  search_accumulated;
  logic                                  search_evaluated;
  logic                                  tests_accumulated;
  logic                                  tests_evaluated;

  // Verification
  logic        [          1:0]           pick;
  logic                                  pick_take;
  logic                                  pick_none;
  logic        [          2:0]           test;
  logic        [          4:0]           test_ms;
  logic                                  tests_done;
  logic                                  fresh_capture;
  logic                                  peak_verified;
  logic                                  verified;
  logic        [    BIN_W-1:0]           test_bin_r;

  // Evaluation
  logic                                  eval_clear;
  logic                                  pd_push;
  logic                                  pd_room;
  logic                                  pd_verify;
  logic        [    BIN_W-1:0]           pd_start;
  logic                                  pass_eval;
  logic                                  pass_cross;
  peak_t       [MAX_PEAKS-1:0]           peaks;
  logic        [MAX_PEAKS-1:0]           peak_valid;
  logic        [MAX_PEAKS-1:0][NC_W-1:0] peak_floor;
  logic        [MAX_PEAKS-1:0][NC_W-1:0] peak_thresh;
  logic        [MAX_PEAKS-1:0][SC_W-1:0] peak_sc;
  logic        [         31:0]           crossings;
  logic                                  ev_saturated;
  logic                                  eval_idle;

  gnl_det_eval #(
      .NUM_LANES (NUM_LANES),
      .CODE_CHIPS(CODE_CHIPS)
  ) u_eval (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (eval_clear),
      .i_alpha           (job_r.job.alpha),
      .i_bin_count       (job_r.job.bin_count),
      .i_search_thresh_en(job_r.job.search_thresh_en),
      .i_pd_push         (pd_push),
      .i_pd_verify       (pd_verify),
      .i_pd_offset       (offset),
      .i_pd_start        (pd_start),
      .i_pd_k            (peaks[pick].dopp),
      .i_pd_sc           (cap_sc_r),
      .o_pd_room         (pd_room),
      .i_fl_valid        (i_fl_valid),
      .i_fl_sum          (i_fl_sum),
      .i_fl_lanes        (i_fl_lanes),
      .i_ev_valid        (i_ev_valid),
      .i_ev_cells        (i_ev_cells),
      .i_ev_lane         (i_ev_lane),
      .i_ev_word         (i_ev_word),
      .i_ev_sat          (i_ev_sat),
      .i_ev_mask         (i_ev_mask),
      .i_ev_last         (i_ev_last),
      .o_pass_eval       (pass_eval),
      .o_pass_cross      (pass_cross),
      .o_peaks           (peaks),
      .o_peak_valid      (peak_valid),
      .o_peak_floor      (peak_floor),
      .o_peak_thresh     (peak_thresh),
      .o_peak_sc         (peak_sc),
      .o_crossings       (crossings),
      .o_saturated       (ev_saturated),
      .o_idle            (eval_idle)
  );

  // Drift correction of the picked peak
  logic             drift_start_r;
  logic             drift_done;
  logic [BIN_W-1:0] drift_bin;
  logic [      4:0] drift_ms_r;
  logic [BIN_W-1:0] drift_bin_r;

  gnl_det_drift #(
      .CODE_CHIPS(CODE_CHIPS)
  ) u_drift (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (drift_start_r),
      .i_bin        (peaks[pick].bin),
      .i_dopp       (peaks[pick].dopp),
      .i_centre_rate(job_r.job.centre_rate),
      .i_sc_now     (cap_sc_r),
      .i_sc_ref     (peak_sc[pick]),
      .i_ms         (drift_ms_r),
      .o_done       (drift_done),
      .o_bin        (drift_bin)
  );

  // Verification and the record
  logic job_start;
  logic redwell;
  logic abort_end;
  logic dwell_clear;
  logic search_end;
  logic test_fire;
  logic test_capture;
  logic test_end;

  assign job_start = state_r == ST_IDLE && i_job_valid;
  assign redwell = state_r == ST_DECIDE && !verified && attempt_r + 4'd1 < job_r.job.attempts;
  assign abort_end = state_r == ST_ABORT && i_dfft_idle && eval_idle;
  assign dwell_clear = state_r == ST_LOAD || state_r == ST_CAP_RUN && !i_cap_abort && i_cap_done
                       && (cap_next_r == CAP_TO_LOAD || cap_next_r == CAP_TO_SEARCH);
  assign search_end = state_r == ST_SEARCH_END && search_evaluated && eval_idle;
  assign test_fire = pass_fire && state_r != ST_SEARCH;
  assign test_capture = state_r == ST_CAP_RUN && !i_cap_abort && i_cap_done
                        && cap_next_r == CAP_TO_TEST;
  assign test_end = state_r == ST_VER_END && flush_sent_r && tests_evaluated && eval_idle;

  gnl_det_ver u_ver (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job          (job_r),
      .i_job_start    (job_start),
      .i_redwell      (redwell),
      .i_abort_end    (abort_end),
      .i_dwell_clear  (dwell_clear),
      .i_search_end   (search_end),
      .i_picking      (state_r == ST_PICK),
      .i_test_fire    (test_fire),
      .i_test_capture (test_capture),
      .i_testing      (state_r == ST_VER_END),
      .i_test_end     (test_end),
      .i_pass_eval    (pass_eval),
      .i_pass_cross   (pass_cross),
      .i_ev_valid     (i_ev_valid),
      .i_ev_sat       (i_ev_sat),
      .i_ev_mask      (i_ev_mask),
      .i_peaks        (peaks),
      .i_peak_valid   (peak_valid),
      .i_peak_floor   (peak_floor),
      .i_peak_thresh  (peak_thresh),
      .o_pick         (pick),
      .o_pick_take    (pick_take),
      .o_pick_none    (pick_none),
      .o_test         (test),
      .o_test_ms      (test_ms),
      .o_tests_done   (tests_done),
      .o_fresh_capture(fresh_capture),
      .o_peak_verified(peak_verified),
      .o_verified     (verified),
      .i_result       (state_r == ST_RESULT),
      .i_status       (status_r),
      .i_attempt      (attempt_r),
      .i_capture_sc   (dwell_sc_r),
      .i_crossings    (crossings),
      .i_ev_saturated (ev_saturated),
      .i_cycles       (cycles_r),
      .o_res_valid    (o_res_valid),
      .o_res          (o_res)
  );

  // Capture wait count in core milliseconds
  logic                cap_step;
  logic [CAP_MS_W-1:0] cap_ms_r;
  logic                cap_expired;

  assign cap_step    = state_r == ST_CAP_WAIT || state_r == ST_CAP_RUN;
  assign cap_expired = cap_ms_r == CAP_MS_W'(CAP_WAIT_MS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !cap_step) begin
      cap_ms_r <= '0;
    end else if (i_core_tick && !cap_expired) begin
      cap_ms_r <= cap_ms_r + CAP_MS_W'(1);
    end
  end

  // Passes
  assign pass_fire = o_pass_valid && i_pass_ready;

  gnl_det_pass #(
      .NUM_LANES (NUM_LANES),
      .CODE_CHIPS(CODE_CHIPS)
  ) u_pass (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_job               (job_r.job),
      .i_dwell_init        (dwell_clear),
      .i_test_init         (pick_take),
      .i_abort             (state_r == ST_ABORT),
      .i_searching         (state_r == ST_SEARCH),
      .i_test_issue        (state_r == ST_VER_ISSUE),
      .i_hold              (eval_clear),
      .i_pd_room           (pd_room),
      .i_test_bin          (test_bin_r),
      .i_test              (test),
      .i_test_ms           (test_ms),
      .o_pass_valid        (o_pass_valid),
      .o_pass              (o_pass),
      .i_pass_ready        (i_pass_ready),
      .i_pass_done         (i_pass_done),
      .i_fl_valid          (i_fl_valid),
      .i_pass_eval         (pass_eval),
      .o_pd_push           (pd_push),
      .o_pd_verify         (pd_verify),
      .o_pd_start          (pd_start),
      .o_offset            (offset),
      .o_no_passes         (no_passes),
      .o_segment_capture   (segment_capture),
      .o_passes_read       (passes_read),
      .o_search_accumulated(search_accumulated),
      .o_search_evaluated  (search_evaluated),
      .o_tests_accumulated (tests_accumulated),
      .o_tests_evaluated   (tests_evaluated)
  );

  assign o_job_ready = state_r == ST_IDLE;
  assign o_busy = state_r != ST_IDLE;
  assign o_load_code = job_r.job.code;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= ST_IDLE;
      drift_ret_r    <= ST_IDLE;
      cap_next_r     <= CAP_TO_RESULT;
      job_r          <= '0;
      snap_valid_r   <= 1'b0;
      cap_sc_r       <= '0;
      dwell_sc_r     <= '0;
      cycles_r       <= '0;
      attempt_r      <= '0;
      status_r       <= ACQ_NOT_FOUND;
      abort_status_r <= ACQ_ABORT_PARITY;
      flush_sent_r   <= 1'b0;
      test_bin_r     <= '0;
      drift_ms_r     <= '0;
      drift_start_r  <= 1'b0;
      drift_bin_r    <= '0;
      o_cap_start    <= 1'b0;
      o_load_valid   <= 1'b0;
      o_acq_abort    <= 1'b0;
      o_flush        <= 1'b0;
      eval_clear     <= 1'b0;
    end else begin
      o_cap_start   <= 1'b0;
      o_load_valid  <= 1'b0;
      o_acq_abort   <= 1'b0;
      o_flush       <= 1'b0;
      eval_clear    <= 1'b0;
      drift_start_r <= 1'b0;

      if (state_r != ST_IDLE && state_r != ST_RESULT && state_r != ST_HANDOFF) begin
        cycles_r <= cycles_r + 32'd1;
      end

      unique case (state_r)
        ST_IDLE: begin
          if (i_job_valid) begin
            job_r      <= i_job;
            cycles_r   <= '0;
            attempt_r  <= i_job.attempt;
            eval_clear <= 1'b1;
            if (i_job.job.kind == JOB_CAPTURE) begin
              cap_next_r <= CAP_TO_RESULT;
              state_r    <= ST_CAP_WAIT;
            end else if (!snap_valid_r || i_job.job.new_capture || i_job.force_capture) begin
              cap_next_r <= CAP_TO_LOAD;
              state_r    <= ST_CAP_WAIT;
            end else begin
              dwell_sc_r <= cap_sc_r;
              state_r    <= ST_LOAD;
            end
          end
        end

        // Capture, only once the correlator has finished reading the snapshot
        ST_CAP_WAIT: begin
          if (cap_expired) begin
            abort_status_r <= ACQ_ABORT_TIMEOUT;
            o_acq_abort    <= 1'b1;
            eval_clear     <= 1'b1;
            snap_valid_r   <= 1'b0;
            state_r        <= ST_ABORT;
          end else if (!i_cap_busy && passes_read) begin
            o_cap_start  <= 1'b1;
            snap_valid_r <= 1'b0;
            state_r      <= ST_CAP_RUN;
          end
        end

        // A capture cut off by a restart can leave a partly accumulated pass or an
        // unflushed test in gnl_dfft, so it ends through the abort path as well.
        // A capture abandoned at the bound may still finish later in gnl_dec. Its
        // done or abort then comes outside this state and is dropped.
        ST_CAP_RUN: begin
          if (i_cap_abort) begin
            abort_status_r <= ACQ_ABORT_RESTART;
            o_acq_abort    <= 1'b1;
            eval_clear     <= 1'b1;
            state_r        <= ST_ABORT;
          end else if (i_cap_done) begin
            snap_valid_r <= 1'b1;
            cap_sc_r     <= i_cap_sc;
            unique case (cap_next_r)
              CAP_TO_RESULT: begin
                dwell_sc_r <= i_cap_sc;
                status_r   <= ACQ_CAPTURED;
                state_r    <= ST_RESULT;
              end
              CAP_TO_LOAD: begin
                dwell_sc_r <= i_cap_sc;
                state_r    <= ST_LOAD;
              end
              CAP_TO_SEARCH: begin
                dwell_sc_r <= i_cap_sc;
                state_r    <= ST_SEARCH;
              end
              CAP_TO_SEGMENT: begin
                state_r <= ST_SEARCH;
              end
              default: begin
                state_r <= ST_VER_TEST;
              end
            endcase
            if (cap_next_r == CAP_TO_LOAD || cap_next_r == CAP_TO_SEARCH) begin
              flush_sent_r <= 1'b0;
              eval_clear   <= 1'b1;
            end
          end else if (cap_expired) begin
            abort_status_r <= ACQ_ABORT_TIMEOUT;
            o_acq_abort    <= 1'b1;
            eval_clear     <= 1'b1;
            snap_valid_r   <= 1'b0;
            state_r        <= ST_ABORT;
          end
        end

        ST_LOAD: begin
          o_load_valid <= 1'b1;
          flush_sent_r <= 1'b0;
          state_r      <= ST_LOAD_WAIT;
        end

        ST_LOAD_WAIT: begin
          if (i_load_done) begin
            state_r <= ST_SEARCH;
          end
        end

        // Search passes, then a flush once the last pass is accumulated. A search
        // without passes goes through ST_SEARCH_END as well, because search_end is
        // what restarts the pick scan.
        ST_SEARCH: begin
          if (no_passes) begin
            state_r <= ST_SEARCH_END;
          end else if (segment_capture) begin
            // Capture for the next segment
            cap_next_r <= CAP_TO_SEGMENT;
            state_r    <= ST_CAP_WAIT;
          end else if (search_accumulated && !flush_sent_r) begin
            o_flush      <= 1'b1;
            flush_sent_r <= 1'b1;
            state_r      <= ST_SEARCH_END;
          end
        end

        ST_SEARCH_END: begin
          if (search_end) begin
            state_r <= ST_PICK;
          end
        end

        // Strongest peak not yet tried, picked in gnl_det_ver
        ST_PICK: begin
          if (pick_none) begin
            state_r <= ST_DECIDE;
          end else if (pick_take) begin
            flush_sent_r <= 1'b0;
            state_r      <= ST_VER_TEST;
          end
        end

        // Each test: capture if needed, correct the bin, issue the pass
        ST_VER_TEST: begin
          if (tests_done) begin
            state_r <= ST_VER_END;
          end else if (fresh_capture && cap_next_r != CAP_TO_TEST) begin
            cap_next_r <= CAP_TO_TEST;
            state_r    <= ST_CAP_WAIT;
          end else begin
            cap_next_r    <= CAP_TO_RESULT;
            drift_ms_r    <= test_ms;
            drift_start_r <= 1'b1;
            drift_ret_r   <= ST_VER_ISSUE;
            state_r       <= ST_DRIFT;
          end
        end

        ST_VER_ISSUE: begin
          if (pass_fire) begin
            state_r <= ST_VER_TEST;
          end
        end

        ST_VER_END: begin
          if (tests_accumulated && !flush_sent_r) begin
            o_flush      <= 1'b1;
            flush_sent_r <= 1'b1;
          end
          if (test_end) begin
            if (peak_verified) begin
              state_r <= ST_DECIDE;
            end else begin
              state_r <= ST_PICK;
            end
          end
        end

        ST_DECIDE: begin
          if (verified) begin
            status_r <= ACQ_VERIFIED;
            if (job_r.job.handoff_en) begin
              drift_ms_r    <= '0;
              drift_start_r <= 1'b1;
              drift_ret_r   <= ST_HANDOFF;
              state_r       <= ST_DRIFT;
            end else begin
              state_r <= ST_RESULT;
            end
          end else if (redwell) begin
            // Re-dwell on a new capture
            attempt_r  <= attempt_r + 4'd1;
            cap_next_r <= CAP_TO_SEARCH;
            state_r    <= ST_CAP_WAIT;
          end else begin
            status_r <= ACQ_NOT_FOUND;
            state_r  <= ST_RESULT;
          end
        end

        // Move the picked peak's bin by its code Doppler since its pass's capture
        ST_DRIFT: begin
          if (drift_done) begin
            drift_bin_r <= drift_bin;
            test_bin_r  <= drift_bin;
            state_r     <= drift_ret_r;
          end
        end

        ST_HANDOFF: begin
          if (i_ho_ready) begin
            state_r <= ST_RESULT;
          end
        end

        ST_RESULT: begin
          if (o_res_valid && i_res_ready) begin
            state_r <= ST_IDLE;
          end
        end

        // An aborted job's record carries no peaks and no counts
        ST_ABORT: begin
          if (abort_end) begin
            status_r <= abort_status_r;
            state_r  <= ST_RESULT;
          end
        end

        default: state_r <= ST_IDLE;
      endcase

      // A snapshot parity error ends the job wherever it is
      if (i_parity_err && state_r != ST_IDLE && state_r != ST_RESULT && state_r != ST_ABORT
          && state_r != ST_HANDOFF) begin
        o_acq_abort    <= 1'b1;
        eval_clear     <= 1'b1;
        snap_valid_r   <= 1'b0;
        abort_status_r <= ACQ_ABORT_PARITY;
        state_r        <= ST_ABORT;
      end
    end
  end

  // Outputs
  assign o_ho_valid = state_r == ST_HANDOFF;

  always_comb begin
    o_ho             = '0;
    o_ho.job         = job_r.index;
    o_ho.ch          = job_r.job.handoff_ch;
    o_ho.code_bin    = drift_bin_r;
    o_ho.dopp_bin    = peaks[pick].dopp;
    o_ho.centre_rate = job_r.job.centre_rate;
    o_ho.snap_sc     = cap_sc_r;
    o_ho.code        = job_r.job.code;
  end

`ifndef SYNTHESIS
  a_job_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid && o_job_ready |=> state_r != ST_IDLE);

  a_peaks_still_in_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_RESULT && $past(
      state_r == ST_RESULT
  ) |-> $stable(
      peaks
  ) && $stable(
      peak_valid
  ));

  a_res_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_res_valid && !i_res_ready |=> o_res_valid && $stable(
      o_res
  ));

  a_ho_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ho_valid && !i_ho_ready |=> o_ho_valid && $stable(
      o_ho
  ));

  a_pass_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_acq_abort)
    o_pass_valid && !i_pass_ready |=> o_pass_valid && $stable(
      o_pass
  ));

  a_pass_in_snapshot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pass_valid |-> 8'(o_pass.snap_ms) + 8'(o_pass.nc_ms) <= 8'(SNAP_MS));

  a_cap_only_between_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cap_start |-> passes_read);

  // Picks start from a restarted scan
  a_pick_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != ST_PICK && !search_end && !(test_end && !peak_verified) |=> state_r != ST_PICK);

  // Capture wait bound. The record waits for the evaluation's 20-cycle delay
  // line to drain after the clear.
  localparam int unsigned RECORD_CYCLES = 24;

  a_cap_ms_in_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cap_ms_r <= CAP_MS_W'(CAP_WAIT_MS));

  a_cap_bound_aborts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cap_step && cap_expired && !i_parity_err && !(state_r == ST_CAP_RUN && (i_cap_done || i_cap_abort))
    |=> state_r == ST_ABORT && abort_status_r == ACQ_ABORT_TIMEOUT && o_acq_abort && !snap_valid_r);

  a_timeout_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_acq_abort && abort_status_r == ACQ_ABORT_TIMEOUT |-> ##[1:RECORD_CYCLES] o_res_valid);
`endif

endmodule

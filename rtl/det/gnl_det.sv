// Acquisition job control and detection for one PRN at a time.
// A search loads the code, streams its passes through gnl_acq and gnl_dfft and
// keeps the four largest peaks. The peaks are then verified A-of-B on fresh
// snapshot milliseconds, strongest first, and a verified peak is handed to a
// tracking channel. Captures, re-dwells and aborts are sequenced here too, and
// a capture that the sample side never answers is ended by a core-clock bound.
module gnl_det
  import gnl_pkg::*;
#(
    parameter  int unsigned NUM_LANES      = 128,
    parameter  int unsigned CODE_CHIPS     = 1023,
    // The parameter takes the package default's name so that tests can override it
    /* verilator lint_off VARHIDDEN */
    parameter  int unsigned CORE_MS_CYCLES = gnl_pkg::CORE_MS_CYCLES,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned LANE_W         = $clog2(NUM_LANES)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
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

  localparam int unsigned CODE_BINS = 2 * CODE_CHIPS;
  localparam logic [2:0] COUNT_MAX = 3'd7;
  localparam logic [1:0] SETTLE_CYCLES = 2'd2;
  // At the product rate a capture step takes at most about 43 ms (a capture
  // still running in gnl_dec, our own alignment and our own 20 ms), so 64 is
  // never reached while samples come.
  localparam int unsigned CAP_WAIT_MS = 64;
  localparam int unsigned CAP_MS_W = $clog2(CAP_WAIT_MS + 1);
  localparam int unsigned PRESCALE_W = (CORE_MS_CYCLES > 1) ? $clog2(CORE_MS_CYCLES) : 1;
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
  logic        [   PASS_W-1:0]           passes_r;
  logic        [   PASS_W-1:0]           issued_r;
  logic        [   PASS_W-1:0]           done_r;
  logic        [   PASS_W-1:0]           accumulated_r;
  logic        [   PASS_W-1:0]           evaluated_r;
  logic        [    BIN_W-1:0]           next_start_r;
  logic        [    BIN_W-1:0]           offset_r;
  logic                                  pass_fire;

  // Segments of a search pass longer than the snapshot
  logic        [   PASS_W-1:0]           search_pass_r;
  logic        [          6:0]           segment_ms_r;
  logic                                  segment_capture_r;
  logic        [          6:0]           segment_left;
  logic                                  segment_more;

  // Verification
  logic        [MAX_PEAKS-1:0]           tried_r;
  logic        [          1:0]           pick_r;
  logic        [          2:0]           scan_r;
  logic                                  pick_found_r;
  logic        [          2:0]           test_r;
  logic        [          4:0]           ms_r;
  logic                                  fresh_capture;
  logic        [          2:0]           peak_pass_r;
  logic        [          2:0]           tests_run_r;
  logic        [          2:0]           tests_passed_r;
  logic        [          2:0]           peaks_done_r;
  logic        [    BIN_W-1:0]           test_bin_r;
  logic                                  best_taken_r;
  logic        [     NC_W-1:0]           best_floor_r;
  logic        [     NC_W-1:0]           best_thresh_r;
  logic                                  saturated_r;
  logic                                  verified_r;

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
      .i_pd_offset       (offset_r),
      .i_pd_start        (pd_start),
      .i_pd_k            (peaks[pick_r].dopp),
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
      .i_bin        (peaks[pick_r].bin),
      .i_dopp       (peaks[pick_r].dopp),
      .i_centre_rate(job_r.job.centre_rate),
      .i_sc_now     (cap_sc_r),
      .i_sc_ref     (peak_sc[pick_r]),
      .i_ms         (drift_ms_r),
      .o_done       (drift_done),
      .o_bin        (drift_bin)
  );

  // Core millisecond prescaler and capture wait count
  logic [PRESCALE_W-1:0] prescale_r;
  logic                  core_tick;
  logic                  cap_step;
  logic [  CAP_MS_W-1:0] cap_ms_r;
  logic                  cap_expired;

  assign core_tick   = prescale_r == PRESCALE_W'(CORE_MS_CYCLES - 1);
  assign cap_step    = state_r == ST_CAP_WAIT || state_r == ST_CAP_RUN;
  assign cap_expired = cap_ms_r == CAP_MS_W'(CAP_WAIT_MS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || core_tick) begin
      prescale_r <= '0;
    end else begin
      prescale_r <= prescale_r + PRESCALE_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !cap_step) begin
      cap_ms_r <= '0;
    end else if (core_tick && !cap_expired) begin
      cap_ms_r <= cap_ms_r + CAP_MS_W'(1);
    end
  end

  // Job geometry
  logic [PASS_W-1:0] pass_count;
  logic [       7:0] search_plus_verify;
  logic              verify_in_snapshot;

  assign pass_count = PASS_W'((job_r.job.bin_count + BIN_W'(NUM_LANES - 1)) >> LANE_W);
  assign search_plus_verify = 8'(job_r.job.nc_ms) + 8'(job_r.job.a_tests) * 8'(job_r.job.v_ms);
  assign verify_in_snapshot = search_plus_verify <= 8'(SNAP_MS);
  assign segment_left = job_r.job.nc_ms - segment_ms_r;
  assign segment_more = segment_left > 7'(SNAP_MS);

  // Window that centres a bin on the middle lane
  function automatic logic [BIN_W-1:0] window_start(input logic [BIN_W-1:0] bin);
    if (bin >= BIN_W'(NUM_LANES / 2)) begin
      window_start = bin - BIN_W'(NUM_LANES / 2);
    end else begin
      window_start = bin + BIN_W'(CODE_BINS - NUM_LANES / 2);
    end
  endfunction

  assign pass_fire = o_pass_valid && i_pass_ready;

  always_comb begin
    o_pass_valid       = 1'b0;
    o_pass             = '0;
    pd_push            = 1'b0;
    pd_verify          = 1'b0;
    pd_start           = next_start_r;
    o_pass.nc_ms       = job_r.job.nc_ms;
    o_pass.centre_rate = job_r.job.centre_rate;
    o_pass.pass        = PASS_W'(issued_r);
    if (state_r == ST_SEARCH && search_pass_r < passes_r && !eval_clear && !segment_capture_r
        && (pd_room || segment_ms_r != '0)) begin
      o_pass_valid         = 1'b1;
      o_pass.start_bin     = next_start_r;
      o_pass.nc_ms         = segment_more ? 7'(SNAP_MS) : segment_left;
      o_pass.snap_ms       = '0;
      o_pass.last_pass     = search_pass_r == passes_r - PASS_W'(1);
      o_pass.pass          = search_pass_r;
      o_pass.resume        = segment_ms_r != '0;
      o_pass.more_segments = segment_more;
      pd_push              = pass_fire && segment_ms_r == '0;
    end else if (state_r == ST_VER_ISSUE && pd_room) begin
      o_pass_valid     = 1'b1;
      pd_start         = window_start(test_bin_r);
      o_pass.start_bin = pd_start;
      o_pass.nc_ms     = 7'(job_r.job.v_ms);
      o_pass.snap_ms   = ms_r;
      o_pass.last_pass = 1'b0;
      o_pass.pass      = PASS_W'(test_r);
      pd_push          = pass_fire;
      pd_verify        = 1'b1;
    end
  end

  // A test needs a new capture at its start when the verification does not fit the snapshot
  assign fresh_capture = !verify_in_snapshot
                         && (test_r == 3'd0 || 6'(ms_r) + 6'(job_r.job.v_ms) > 6'(SNAP_MS));

  assign o_job_ready = state_r == ST_IDLE;
  assign o_busy = state_r != ST_IDLE;
  assign o_load_code = job_r.job.code;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r           <= ST_IDLE;
      drift_ret_r       <= ST_IDLE;
      cap_next_r        <= CAP_TO_RESULT;
      job_r             <= '0;
      snap_valid_r      <= 1'b0;
      cap_sc_r          <= '0;
      dwell_sc_r        <= '0;
      cycles_r          <= '0;
      attempt_r         <= '0;
      status_r          <= ACQ_NOT_FOUND;
      abort_status_r    <= ACQ_ABORT_PARITY;
      flush_sent_r      <= 1'b0;
      passes_r          <= '0;
      issued_r          <= '0;
      done_r            <= '0;
      accumulated_r     <= '0;
      evaluated_r       <= '0;
      next_start_r      <= '0;
      offset_r          <= '0;
      search_pass_r     <= '0;
      segment_ms_r      <= '0;
      segment_capture_r <= 1'b0;
      tried_r           <= '0;
      pick_r            <= '0;
      scan_r            <= '0;
      pick_found_r      <= 1'b0;
      test_r            <= '0;
      ms_r              <= '0;
      peak_pass_r       <= '0;
      tests_run_r       <= '0;
      tests_passed_r    <= '0;
      peaks_done_r      <= '0;
      test_bin_r        <= '0;
      best_taken_r      <= 1'b0;
      best_floor_r      <= '0;
      best_thresh_r     <= '0;
      saturated_r       <= 1'b0;
      verified_r        <= 1'b0;
      drift_ms_r        <= '0;
      drift_start_r     <= 1'b0;
      drift_bin_r       <= '0;
      o_cap_start       <= 1'b0;
      o_load_valid      <= 1'b0;
      o_acq_abort       <= 1'b0;
      o_flush           <= 1'b0;
      eval_clear        <= 1'b0;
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

      // Pass counters
      if (pass_fire) begin
        issued_r <= issued_r + PASS_W'(1);
        if (state_r == ST_SEARCH && segment_more) begin
          segment_ms_r      <= segment_ms_r + 7'(SNAP_MS);
          segment_capture_r <= 1'b1;
        end else if (state_r == ST_SEARCH) begin
          next_start_r <= (32'(next_start_r) + NUM_LANES >= CODE_BINS)
                          ? BIN_W'(32'(next_start_r) + NUM_LANES - CODE_BINS)
                          : next_start_r + BIN_W'(NUM_LANES);
          offset_r <= offset_r + BIN_W'(NUM_LANES);
          search_pass_r <= search_pass_r + PASS_W'(1);
          segment_ms_r <= '0;
          segment_capture_r <= segment_ms_r != '0 && search_pass_r + PASS_W'(1) < passes_r;
        end else begin
          test_r <= test_r + 3'd1;
          ms_r   <= ms_r + job_r.job.v_ms;
        end
      end
      if (i_pass_done) begin
        done_r <= done_r + PASS_W'(1);
      end
      if (i_fl_valid) begin
        accumulated_r <= accumulated_r + PASS_W'(1);
      end
      if (pass_eval) begin
        evaluated_r <= evaluated_r + PASS_W'(1);
      end
      if (i_ev_valid && i_ev_sat && !i_ev_mask) begin
        saturated_r <= 1'b1;
      end

      unique case (state_r)
        ST_IDLE: begin
          if (i_job_valid) begin
            job_r          <= i_job;
            cycles_r       <= '0;
            attempt_r      <= i_job.attempt;
            tests_run_r    <= '0;
            tests_passed_r <= '0;
            peaks_done_r   <= '0;
            saturated_r    <= 1'b0;
            verified_r     <= 1'b0;
            best_taken_r   <= 1'b0;
            best_floor_r   <= '0;
            best_thresh_r  <= '0;
            eval_clear     <= 1'b1;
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
          end else if (!i_cap_busy && done_r == issued_r) begin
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
                ms_r    <= '0;
                state_r <= ST_VER_TEST;
              end
            endcase
            if (cap_next_r == CAP_TO_LOAD || cap_next_r == CAP_TO_SEARCH) begin
              passes_r          <= pass_count;
              issued_r          <= '0;
              done_r            <= '0;
              accumulated_r     <= '0;
              evaluated_r       <= '0;
              next_start_r      <= job_r.job.start_bin;
              offset_r          <= '0;
              search_pass_r     <= '0;
              segment_ms_r      <= '0;
              segment_capture_r <= 1'b0;
              flush_sent_r      <= 1'b0;
              tried_r           <= '0;
              eval_clear        <= 1'b1;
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
          o_load_valid      <= 1'b1;
          passes_r          <= pass_count;
          issued_r          <= '0;
          done_r            <= '0;
          accumulated_r     <= '0;
          evaluated_r       <= '0;
          next_start_r      <= job_r.job.start_bin;
          offset_r          <= '0;
          search_pass_r     <= '0;
          segment_ms_r      <= '0;
          segment_capture_r <= 1'b0;
          flush_sent_r      <= 1'b0;
          tried_r           <= '0;
          state_r           <= ST_LOAD_WAIT;
        end

        ST_LOAD_WAIT: begin
          if (i_load_done) begin
            state_r <= ST_SEARCH;
          end
        end

        // Search passes, then a flush once the last pass is accumulated
        ST_SEARCH: begin
          if (passes_r == '0) begin
            state_r <= ST_PICK;
          end else if (segment_capture_r) begin
            // Capture for the next segment
            segment_capture_r <= 1'b0;
            cap_next_r        <= CAP_TO_SEGMENT;
            state_r           <= ST_CAP_WAIT;
          end else if (accumulated_r == passes_r && !flush_sent_r) begin
            o_flush      <= 1'b1;
            flush_sent_r <= 1'b1;
            state_r      <= ST_SEARCH_END;
          end
        end

        ST_SEARCH_END: begin
          if (evaluated_r == passes_r && eval_idle) begin
            scan_r       <= '0;
            pick_found_r <= 1'b0;
            state_r      <= ST_PICK;
          end
        end

        // Strongest peak not yet tried, one slot per cycle
        ST_PICK: begin
          if (scan_r < 3'(MAX_PEAKS)) begin
            if (peak_valid[scan_r[1:0]] && !tried_r[scan_r[1:0]]
                && (!pick_found_r || peaks[scan_r[1:0]].value > peaks[pick_r].value)) begin
              pick_r       <= scan_r[1:0];
              pick_found_r <= 1'b1;
            end
            scan_r <= scan_r + 3'd1;
          end else if (!pick_found_r || peaks_done_r >= job_r.job.verify_peaks) begin
            state_r <= ST_DECIDE;
          end else begin
            if (!best_taken_r) begin
              best_taken_r  <= 1'b1;
              best_floor_r  <= peak_floor[pick_r];
              best_thresh_r <= peak_thresh[pick_r];
            end
            tried_r[pick_r] <= 1'b1;
            test_r          <= '0;
            ms_r            <= 5'(job_r.job.nc_ms);
            peak_pass_r     <= '0;
            issued_r        <= '0;
            done_r          <= '0;
            accumulated_r   <= '0;
            evaluated_r     <= '0;
            flush_sent_r    <= 1'b0;
            state_r         <= ST_VER_TEST;
          end
        end

        // Each test: capture if needed, correct the bin, issue the pass
        ST_VER_TEST: begin
          if (test_r == job_r.job.a_tests) begin
            state_r <= ST_VER_END;
          end else if (fresh_capture && cap_next_r != CAP_TO_TEST) begin
            cap_next_r <= CAP_TO_TEST;
            state_r    <= ST_CAP_WAIT;
          end else begin
            cap_next_r    <= CAP_TO_RESULT;
            drift_ms_r    <= ms_r;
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
          if (accumulated_r == issued_r && !flush_sent_r) begin
            o_flush      <= 1'b1;
            flush_sent_r <= 1'b1;
          end
          if (pass_eval) begin
            if (tests_run_r != COUNT_MAX) tests_run_r <= tests_run_r + 3'd1;
            if (pass_cross) begin
              if (tests_passed_r != COUNT_MAX) tests_passed_r <= tests_passed_r + 3'd1;
              peak_pass_r <= peak_pass_r + 3'd1;
            end
          end
          if (flush_sent_r && evaluated_r == issued_r && eval_idle) begin
            peaks_done_r <= peaks_done_r + 3'd1;
            if (peak_pass_r >= job_r.job.b_needed) begin
              verified_r <= 1'b1;
              state_r    <= ST_DECIDE;
            end else begin
              scan_r       <= '0;
              pick_found_r <= 1'b0;
              state_r      <= ST_PICK;
            end
          end
        end

        ST_DECIDE: begin
          if (verified_r) begin
            status_r <= ACQ_VERIFIED;
            if (job_r.job.handoff_en) begin
              drift_ms_r    <= '0;
              drift_start_r <= 1'b1;
              drift_ret_r   <= ST_HANDOFF;
              state_r       <= ST_DRIFT;
            end else begin
              state_r <= ST_RESULT;
            end
          end else if (attempt_r + 4'd1 < job_r.job.attempts) begin
            // Re-dwell on a new capture
            attempt_r      <= attempt_r + 4'd1;
            peaks_done_r   <= '0;
            tests_run_r    <= '0;
            tests_passed_r <= '0;
            saturated_r    <= 1'b0;
            best_taken_r   <= 1'b0;
            cap_next_r     <= CAP_TO_SEARCH;
            state_r        <= ST_CAP_WAIT;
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
          issued_r <= '0;
          done_r   <= '0;
          if (i_dfft_idle && eval_idle) begin
            status_r       <= abort_status_r;
            tests_run_r    <= '0;
            tests_passed_r <= '0;
            peaks_done_r   <= '0;
            saturated_r    <= 1'b0;
            best_floor_r   <= '0;
            best_thresh_r  <= '0;
            state_r        <= ST_RESULT;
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
    o_ho.dopp_bin    = peaks[pick_r].dopp;
    o_ho.centre_rate = job_r.job.centre_rate;
    o_ho.snap_sc     = cap_sc_r;
    o_ho.code        = job_r.job.code;
  end

  // Record peaks, strongest first. Slot j goes before slot i when it holds a peak
  // and i does not, or holds a larger value, or the same value in a lower slot.
  // The two stages settle while the record waits in ST_RESULT.
  peak_t [MAX_PEAKS-1:0]                rec_slot_r;
  logic  [MAX_PEAKS-1:0][MAX_PEAKS-1:0] before_r;
  peak_t [MAX_PEAKS-1:0]                rec_peaks_r;
  logic  [          1:0]                settle_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < MAX_PEAKS; i++) begin
      rec_slot_r[i] <= peak_valid[i] ? peaks[i] : '0;
      for (int j = 0; j < MAX_PEAKS; j++) begin
        before_r[i][j] <= (j != i) && (peak_valid[j] && !peak_valid[i]
            || peak_valid[j] == peak_valid[i]
            && (peaks[j].value > peaks[i].value || peaks[j].value == peaks[i].value && j < i));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < MAX_PEAKS; r++) begin
      rec_peaks_r[r] <= '0;
      for (int i = 0; i < MAX_PEAKS; i++) begin
        if ($countones(before_r[i]) == r) rec_peaks_r[r] <= rec_slot_r[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r != ST_RESULT) begin
      settle_r <= '0;
    end else if (settle_r != SETTLE_CYCLES) begin
      settle_r <= settle_r + 2'd1;
    end
  end

  assign o_res_valid = state_r == ST_RESULT && settle_r == SETTLE_CYCLES;

  always_comb begin
    o_res                = '0;
    o_res.job            = job_r.index;
    o_res.tag            = job_r.job.tag;
    o_res.status         = status_r;
    o_res.attempt        = attempt_r;
    o_res.saturated      = saturated_r || ev_saturated;
    o_res.handoff        = status_r == ACQ_VERIFIED && job_r.job.handoff_en;
    o_res.capture_sc     = dwell_sc_r;
    o_res.peaks          = rec_peaks_r;
    o_res.floor          = best_floor_r;
    o_res.threshold      = best_thresh_r;
    o_res.crossings      = crossings;
    o_res.tests_run      = tests_run_r;
    o_res.tests_passed   = tests_passed_r;
    o_res.peaks_verified = peaks_done_r;
    o_res.cycles         = cycles_r;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cap_start |-> done_r == issued_r);

  // Capture wait bound
  localparam longint unsigned CAP_STEP_CYCLES = longint'(CAP_WAIT_MS) * longint'(CORE_MS_CYCLES);
  // The record waits for the evaluation's 20-cycle delay line to drain after the clear
  localparam int unsigned RECORD_CYCLES = 24;
  logic [39:0] step_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !cap_step) begin
      step_cycles_r <= '0;
    end else begin
      step_cycles_r <= step_cycles_r + 40'd1;
    end
  end

  a_cap_ms_in_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cap_ms_r <= CAP_MS_W'(CAP_WAIT_MS));

  a_cap_step_in_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cap_step |-> 64'(step_cycles_r) <= CAP_STEP_CYCLES);

  a_cap_bound_aborts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cap_step && cap_expired && !i_parity_err && !(state_r == ST_CAP_RUN && (i_cap_done || i_cap_abort))
    |=> state_r == ST_ABORT && abort_status_r == ACQ_ABORT_TIMEOUT && o_acq_abort && !snap_valid_r);

  a_timeout_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_acq_abort && abort_status_r == ACQ_ABORT_TIMEOUT |-> ##[1:RECORD_CYCLES] o_res_valid);
`endif

endmodule

// Peak verification and the result record of gnl_det.
// We pick the listed peaks strongest first, count each peak's A tests as the
// sequencer issues them and evaluates their passes, and decide B of A. The
// sequencer marks its steps with one-cycle strobes and keeps every state
// transition. The record's peaks are put in order here as well.
module gnl_det_ver
  import gnl_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the record takes a few fields of the job
    input  job_issue_t                            i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  i_job_start,
    input  logic                                  i_redwell,
    input  logic                                  i_abort_end,
    input  logic                                  i_dwell_clear,
    input  logic                                  i_search_end,
    input  logic                                  i_picking,
    input  logic                                  i_test_fire,
    input  logic                                  i_test_capture,
    input  logic                                  i_testing,
    input  logic                                  i_test_end,
    input  logic                                  i_pass_eval,
    input  logic                                  i_pass_cross,
    input  logic                                  i_ev_valid,
    input  logic                                  i_ev_sat,
    input  logic                                  i_ev_mask,
    input  peak_t       [MAX_PEAKS-1:0]           i_peaks,
    input  logic        [MAX_PEAKS-1:0]           i_peak_valid,
    input  logic        [MAX_PEAKS-1:0][NC_W-1:0] i_peak_floor,
    input  logic        [MAX_PEAKS-1:0][NC_W-1:0] i_peak_thresh,
    output logic        [          1:0]           o_pick,
    output logic                                  o_pick_take,
    output logic                                  o_pick_none,
    output logic        [          2:0]           o_test,
    output logic        [          4:0]           o_test_ms,
    output logic                                  o_tests_done,
    output logic                                  o_fresh_capture,
    output logic                                  o_peak_verified,
    output logic                                  o_verified,
    input  logic                                  i_result,
    input  acq_status_e                           i_status,
    input  logic        [          3:0]           i_attempt,
    input  logic        [     SC_W-1:0]           i_capture_sc,
    input  logic        [         31:0]           i_crossings,
    input  logic                                  i_ev_saturated,
    input  logic        [         31:0]           i_cycles,
    output logic                                  o_res_valid,
    output acq_result_t                           o_res
);

  localparam logic [2:0] COUNT_MAX = 3'd7;
  localparam logic [1:0] SETTLE_CYCLES = 2'd2;

  logic [MAX_PEAKS-1:0] tried_r;
  logic [          1:0] pick_r;
  logic [          2:0] scan_r;
  logic                 pick_found_r;
  logic [          2:0] test_r;
  logic [          4:0] ms_r;
  logic [          2:0] peak_pass_r;
  logic [          2:0] tests_run_r;
  logic [          2:0] tests_passed_r;
  logic [          2:0] peaks_done_r;
  logic                 best_taken_r;
  logic [     NC_W-1:0] best_floor_r;
  logic [     NC_W-1:0] best_thresh_r;
  logic                 saturated_r;
  logic                 verified_r;
  logic                 scan_done;
  logic [          7:0] search_plus_verify;
  logic                 verify_in_snapshot;

  // Pick outcome once every slot has been scanned
  assign scan_done = scan_r >= 3'(MAX_PEAKS);
  assign o_pick_take = i_picking && scan_done && pick_found_r
                       && peaks_done_r < i_job.job.verify_peaks;
  assign o_pick_none = i_picking && scan_done && !o_pick_take;

  assign o_pick = pick_r;
  assign o_test = test_r;
  assign o_test_ms = ms_r;
  assign o_tests_done = test_r == i_job.job.a_tests;
  assign o_peak_verified = peak_pass_r >= i_job.job.b_needed;
  assign o_verified = verified_r;

  // A test needs a new capture at its start when the verification does not fit the snapshot
  assign search_plus_verify = 8'(i_job.job.nc_ms) + 8'(i_job.job.a_tests) * 8'(i_job.job.v_ms);
  assign verify_in_snapshot = search_plus_verify <= 8'(SNAP_MS);
  assign o_fresh_capture = !verify_in_snapshot
                           && (test_r == 3'd0 || 6'(ms_r) + 6'(i_job.job.v_ms) > 6'(SNAP_MS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tried_r        <= '0;
      pick_r         <= '0;
      scan_r         <= '0;
      pick_found_r   <= 1'b0;
      test_r         <= '0;
      ms_r           <= '0;
      peak_pass_r    <= '0;
      tests_run_r    <= '0;
      tests_passed_r <= '0;
      peaks_done_r   <= '0;
      best_taken_r   <= 1'b0;
      best_floor_r   <= '0;
      best_thresh_r  <= '0;
      saturated_r    <= 1'b0;
      verified_r     <= 1'b0;
    end else begin
      if (i_test_fire) begin
        test_r <= test_r + 3'd1;
        ms_r   <= ms_r + i_job.job.v_ms;
      end
      if (i_ev_valid && i_ev_sat && !i_ev_mask) begin
        saturated_r <= 1'b1;
      end

      // New job, re-dwell and the end of an abort
      if (i_job_start) begin
        tests_run_r    <= '0;
        tests_passed_r <= '0;
        peaks_done_r   <= '0;
        saturated_r    <= 1'b0;
        verified_r     <= 1'b0;
        best_taken_r   <= 1'b0;
        best_floor_r   <= '0;
        best_thresh_r  <= '0;
      end
      if (i_redwell) begin
        peaks_done_r   <= '0;
        tests_run_r    <= '0;
        tests_passed_r <= '0;
        saturated_r    <= 1'b0;
        best_taken_r   <= 1'b0;
      end
      if (i_abort_end) begin
        tests_run_r    <= '0;
        tests_passed_r <= '0;
        peaks_done_r   <= '0;
        saturated_r    <= 1'b0;
        best_floor_r   <= '0;
        best_thresh_r  <= '0;
      end
      if (i_dwell_clear) begin
        tried_r <= '0;
      end
      if (i_test_capture) begin
        ms_r <= '0;
      end

      // Strongest peak not yet tried, one slot per cycle
      if (i_search_end) begin
        scan_r       <= '0;
        pick_found_r <= 1'b0;
      end
      if (i_picking && !scan_done) begin
        if (i_peak_valid[scan_r[1:0]] && !tried_r[scan_r[1:0]]
            && (!pick_found_r || i_peaks[scan_r[1:0]].value > i_peaks[pick_r].value)) begin
          pick_r       <= scan_r[1:0];
          pick_found_r <= 1'b1;
        end
        scan_r <= scan_r + 3'd1;
      end
      if (o_pick_take) begin
        if (!best_taken_r) begin
          best_taken_r  <= 1'b1;
          best_floor_r  <= i_peak_floor[pick_r];
          best_thresh_r <= i_peak_thresh[pick_r];
        end
        tried_r[pick_r] <= 1'b1;
        test_r          <= '0;
        ms_r            <= 5'(i_job.job.nc_ms);
        peak_pass_r     <= '0;
      end

      // Test outcomes of the picked peak
      if (i_testing && i_pass_eval) begin
        if (tests_run_r != COUNT_MAX) tests_run_r <= tests_run_r + 3'd1;
        if (i_pass_cross) begin
          if (tests_passed_r != COUNT_MAX) tests_passed_r <= tests_passed_r + 3'd1;
          peak_pass_r <= peak_pass_r + 3'd1;
        end
      end
      if (i_test_end) begin
        peaks_done_r <= peaks_done_r + 3'd1;
        if (o_peak_verified) begin
          verified_r <= 1'b1;
        end else begin
          scan_r       <= '0;
          pick_found_r <= 1'b0;
        end
      end
    end
  end

  // Record peaks, strongest first. Slot j goes before slot i when it holds a peak
  // and i does not, or holds a larger value, or the same value in a lower slot.
  // The two stages settle while the record waits in the result state.
  peak_t [MAX_PEAKS-1:0]                rec_slot_r;
  logic  [MAX_PEAKS-1:0][MAX_PEAKS-1:0] before_r;
  peak_t [MAX_PEAKS-1:0]                rec_peaks_r;
  logic  [          1:0]                settle_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < MAX_PEAKS; i++) begin
      rec_slot_r[i] <= i_peak_valid[i] ? i_peaks[i] : '0;
      for (int j = 0; j < MAX_PEAKS; j++) begin
        before_r[i][j] <= (j != i) && (i_peak_valid[j] && !i_peak_valid[i]
            || i_peak_valid[j] == i_peak_valid[i]
            && (i_peaks[j].value > i_peaks[i].value || i_peaks[j].value == i_peaks[i].value && j < i));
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
    if (!i_rst_n || !i_result) begin
      settle_r <= '0;
    end else if (settle_r != SETTLE_CYCLES) begin
      settle_r <= settle_r + 2'd1;
    end
  end

  assign o_res_valid = i_result && settle_r == SETTLE_CYCLES;

  always_comb begin
    o_res                = '0;
    o_res.job            = i_job.index;
    o_res.tag            = i_job.job.tag;
    o_res.status         = i_status;
    o_res.attempt        = i_attempt;
    o_res.saturated      = saturated_r || i_ev_saturated;
    o_res.handoff        = i_status == ACQ_VERIFIED && i_job.job.handoff_en;
    o_res.capture_sc     = i_capture_sc;
    o_res.peaks          = rec_peaks_r;
    o_res.floor          = best_floor_r;
    o_res.threshold      = best_thresh_r;
    o_res.crossings      = i_crossings;
    o_res.tests_run      = tests_run_r;
    o_res.tests_passed   = tests_passed_r;
    o_res.peaks_verified = peaks_done_r;
    o_res.cycles         = i_cycles;
  end

`ifndef SYNTHESIS
  a_pick_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_pick_take && o_pick_none));

  a_test_fire_not_picking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_test_fire && i_picking));

  a_pick_untried :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pick_take |-> i_peak_valid[pick_r] && !tried_r[pick_r]);

  a_pick_fresh_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_picking ##1 i_picking |-> scan_r == '0 && !pick_found_r);
`endif

endmodule

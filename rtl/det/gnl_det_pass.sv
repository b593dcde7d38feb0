// Pass issue and pass bookkeeping of gnl_det.
// We form each search or test pass for gnl_acq and count the passes issued,
// read, accumulated and evaluated, so the sequencer knows when to capture,
// flush and move on. The job's start bin is reduced modulo 2 CODE_CHIPS by a
// few compare-and-subtract steps at the start of each dwell, and a search pass
// longer than the snapshot is issued in segments of 20 ms, each read from a
// capture of its own.
module gnl_det_pass
  import gnl_pkg::*;
#(
    parameter  int unsigned NUM_LANES  = 128,
    parameter  int unsigned CODE_CHIPS = 1023,
    localparam int unsigned LANE_W     = $clog2(NUM_LANES)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // a pass takes a few fields of the job
    input  job_t                  i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  i_dwell_init,
    input  logic                  i_test_init,
    input  logic                  i_abort,
    input  logic                  i_searching,
    input  logic                  i_test_issue,
    input  logic                  i_hold,
    input  logic                  i_pd_room,
    input  logic      [BIN_W-1:0] i_test_bin,
    input  logic      [      2:0] i_test,
    input  logic      [      4:0] i_test_ms,
    output logic                  o_pass_valid,
    output acq_pass_t             o_pass,
    input  logic                  i_pass_ready,
    input  logic                  i_pass_done,
    input  logic                  i_fl_valid,
    input  logic                  i_pass_eval,
    output logic                  o_pd_push,
    output logic                  o_pd_verify,
    output logic      [BIN_W-1:0] o_pd_start,
    output logic      [BIN_W-1:0] o_offset,
    output logic                  o_no_passes,
    output logic                  o_segment_capture,
    output logic                  o_passes_read,
    output logic                  o_search_accumulated,
    output logic                  o_search_evaluated,
    output logic                  o_tests_accumulated,
    output logic                  o_tests_evaluated
);

  localparam int unsigned CODE_BINS = 2 * CODE_CHIPS;
  localparam int unsigned MAX_PASSES = (CODE_BINS + NUM_LANES - 1) / NUM_LANES;

  // Subtractions of CODE_BINS << k that reduce any start bin, five on L1
  localparam int unsigned REDUCE_STEPS = $clog2(((1 << BIN_W) + CODE_BINS - 1) / CODE_BINS);
  localparam int unsigned STEP_W = $clog2(REDUCE_STEPS + 1);

  // Build limits
  if (MAX_PASSES >= (1 << PASS_W)) begin : g_bad_passes
    $error("gnl_det_pass: a full search needs more passes than PASS_W counts");
  end
  if (NUM_LANES > CODE_BINS) begin : g_bad_lanes
    $error("gnl_det_pass: a pass must not cover more than 2 CODE_CHIPS bins");
  end

  logic [PASS_W-1:0] passes_r;
  logic [PASS_W-1:0] issued_r;
  logic [PASS_W-1:0] done_r;
  logic [PASS_W-1:0] accumulated_r;
  logic [PASS_W-1:0] evaluated_r;
  logic [ BIN_W-1:0] next_start_r;
  logic [ BIN_W-1:0] offset_r;
  logic              pass_fire;
  logic [   BIN_W:0] rounded_bins;
  logic [PASS_W-1:0] pass_count;
  logic              search_offer;

  // Start bin reduction
  logic              reducing_r;
  logic [STEP_W-1:0] reduce_step_r;
  logic [ BIN_W-1:0] reduce_subtrahend;
  logic [   BIN_W:0] reduce_diff;

  // Segments of a search pass longer than the snapshot
  logic [PASS_W-1:0] search_pass_r;
  logic [       6:0] segment_ms_r;
  logic              segment_capture_r;
  logic [       6:0] segment_left;
  logic              segment_more;

  // A window of 2 CODE_CHIPS bins or more takes the passes of a full search
  assign rounded_bins = {1'b0, i_job.bin_count} + (BIN_W + 1)'(NUM_LANES - 1);
  assign pass_count = (32'(i_job.bin_count) >= CODE_BINS) ? PASS_W'(MAX_PASSES)
                                                          : PASS_W'(rounded_bins >> LANE_W);

  assign reduce_subtrahend = BIN_W'(CODE_BINS << reduce_step_r);
  assign reduce_diff = {1'b0, next_start_r} - {1'b0, reduce_subtrahend};

  assign segment_left = i_job.nc_ms - segment_ms_r;
  assign segment_more = segment_left > 7'(SNAP_MS);

  assign o_offset = offset_r;
  assign o_no_passes = passes_r == '0;
  assign o_segment_capture = segment_capture_r;
  assign o_passes_read = done_r == issued_r;
  assign o_search_accumulated = accumulated_r == passes_r;
  assign o_search_evaluated = evaluated_r == passes_r;
  assign o_tests_accumulated = accumulated_r == issued_r;
  assign o_tests_evaluated = evaluated_r == issued_r;

  // Window that centres a bin on the middle lane
  function automatic logic [BIN_W-1:0] window_start(input logic [BIN_W-1:0] bin);
    if (bin >= BIN_W'(NUM_LANES / 2)) begin
      window_start = bin - BIN_W'(NUM_LANES / 2);
    end else begin
      window_start = bin + BIN_W'(CODE_BINS - NUM_LANES / 2);
    end
  endfunction

  assign pass_fire = o_pass_valid && i_pass_ready;
  assign search_offer = i_searching && !reducing_r && search_pass_r < passes_r && !i_hold
                        && !segment_capture_r && (i_pd_room || segment_ms_r != '0);

  always_comb begin
    o_pass_valid       = 1'b0;
    o_pass             = '0;
    o_pd_push          = 1'b0;
    o_pd_verify        = 1'b0;
    o_pd_start         = next_start_r;
    o_pass.nc_ms       = i_job.nc_ms;
    o_pass.centre_rate = i_job.centre_rate;
    o_pass.pass        = PASS_W'(issued_r);
    if (search_offer) begin
      o_pass_valid         = 1'b1;
      o_pass.start_bin     = next_start_r;
      o_pass.nc_ms         = segment_more ? 7'(SNAP_MS) : segment_left;
      o_pass.snap_ms       = '0;
      o_pass.last_pass     = search_pass_r == passes_r - PASS_W'(1);
      o_pass.pass          = search_pass_r;
      o_pass.resume        = segment_ms_r != '0;
      o_pass.more_segments = segment_more;
      o_pd_push            = pass_fire && segment_ms_r == '0;
    end else if (i_test_issue && i_pd_room) begin
      o_pass_valid     = 1'b1;
      o_pd_start       = window_start(i_test_bin);
      o_pass.start_bin = o_pd_start;
      o_pass.nc_ms     = 7'(i_job.v_ms);
      o_pass.snap_ms   = i_test_ms;
      o_pass.last_pass = 1'b0;
      o_pass.pass      = PASS_W'(i_test);
      o_pd_push        = pass_fire;
      o_pd_verify      = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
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
      reducing_r        <= 1'b0;
      reduce_step_r     <= '0;
    end else begin
      if (pass_fire) begin
        issued_r <= issued_r + PASS_W'(1);
        if (i_searching && segment_more) begin
          segment_ms_r      <= segment_ms_r + 7'(SNAP_MS);
          segment_capture_r <= 1'b1;
        end else if (i_searching) begin
          next_start_r <= (32'(next_start_r) + NUM_LANES >= CODE_BINS)
                          ? BIN_W'(32'(next_start_r) + NUM_LANES - CODE_BINS)
                          : next_start_r + BIN_W'(NUM_LANES);
          offset_r <= offset_r + BIN_W'(NUM_LANES);
          search_pass_r <= search_pass_r + PASS_W'(1);
          segment_ms_r <= '0;
          segment_capture_r <= segment_ms_r != '0 && search_pass_r + PASS_W'(1) < passes_r;
        end
      end

      // One reduction step per cycle, subtracting where it fits
      if (reducing_r) begin
        if (!reduce_diff[BIN_W]) begin
          next_start_r <= reduce_diff[BIN_W-1:0];
        end
        if (reduce_step_r == '0) begin
          reducing_r <= 1'b0;
        end else begin
          reduce_step_r <= reduce_step_r - STEP_W'(1);
        end
      end

      if (i_pass_done) begin
        done_r <= done_r + PASS_W'(1);
      end
      if (i_fl_valid) begin
        accumulated_r <= accumulated_r + PASS_W'(1);
      end
      if (i_pass_eval) begin
        evaluated_r <= evaluated_r + PASS_W'(1);
      end

      // The sequencer leaves the search for the next segment's capture
      if (i_searching && passes_r != '0 && segment_capture_r) begin
        segment_capture_r <= 1'b0;
      end

      // A new dwell, a peak's tests and an abort restart the counts
      if (i_dwell_init) begin
        passes_r          <= pass_count;
        issued_r          <= '0;
        done_r            <= '0;
        accumulated_r     <= '0;
        evaluated_r       <= '0;
        next_start_r      <= i_job.start_bin;
        offset_r          <= '0;
        search_pass_r     <= '0;
        segment_ms_r      <= '0;
        segment_capture_r <= 1'b0;
        reducing_r        <= 1'b1;
        reduce_step_r     <= STEP_W'(REDUCE_STEPS - 1);
      end
      if (i_test_init) begin
        issued_r      <= '0;
        done_r        <= '0;
        accumulated_r <= '0;
        evaluated_r   <= '0;
      end
      if (i_abort) begin
        issued_r <= '0;
        done_r   <= '0;
      end
    end
  end

`ifndef SYNTHESIS
  a_one_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_dwell_init, i_test_init, i_abort}
  ));

  a_pass_not_in_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pass_valid |-> !i_dwell_init && !i_test_init && !i_abort);

  a_search_start_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    search_offer |-> 32'(o_pass.start_bin) < CODE_BINS);

  a_pass_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(passes_r) <= MAX_PASSES);
`endif

endmodule

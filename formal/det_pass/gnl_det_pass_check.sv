// Proof harness for the search passes of gnl_det_pass
module gnl_det_pass_check
  import gnl_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input job_t             i_job,
    input logic             i_dwell_init,
    input logic             i_test_init,
    input logic             i_abort,
    input logic             i_searching,
    input logic             i_test_issue,
    input logic             i_hold,
    input logic             i_pd_room,
    input logic [BIN_W-1:0] i_test_bin,
    input logic [      2:0] i_test,
    input logic [      4:0] i_test_ms,
    input logic             i_pass_ready,
    input logic             i_pass_done,
    input logic             i_fl_valid,
    input logic             i_pass_eval,
    input logic             i_search_end
);

  localparam int unsigned NUM_LANES = 8;
  localparam int unsigned CODE_CHIPS = 1023;
  localparam int unsigned CODE_BINS = 2 * CODE_CHIPS;
  // A dwell's first pass may wait five cycles for the start bin reduction, so
  // it is due six cycles after i_dwell_init, one more than with no reduction.
  localparam int unsigned FIRST_PASS = 6;
  localparam int unsigned AGE_W = 3;
  localparam int unsigned FULL_PASSES = (CODE_BINS + NUM_LANES - 1) / NUM_LANES;

  logic             pass_valid;
  acq_pass_t        pass;
  logic             pd_push;
  logic             pd_verify;
  logic [BIN_W-1:0] pd_start;
  logic [BIN_W-1:0] offset;
  logic             no_passes;
  logic             segment_capture;
  logic             passes_read;
  logic             search_accumulated;
  logic             search_evaluated;
  logic             tests_accumulated;
  logic             tests_evaluated;

  gnl_det_pass #(
      .NUM_LANES (NUM_LANES),
      .CODE_CHIPS(CODE_CHIPS)
  ) u_pass (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_job               (i_job),
      .i_dwell_init        (i_dwell_init),
      .i_test_init         (i_test_init),
      .i_abort             (i_abort),
      .i_searching         (i_searching),
      .i_test_issue        (i_test_issue),
      .i_hold              (i_hold),
      .i_pd_room           (i_pd_room),
      .i_test_bin          (i_test_bin),
      .i_test              (i_test),
      .i_test_ms           (i_test_ms),
      .o_pass_valid        (pass_valid),
      .o_pass              (pass),
      .i_pass_ready        (i_pass_ready),
      .i_pass_done         (i_pass_done),
      .i_fl_valid          (i_fl_valid),
      .i_pass_eval         (i_pass_eval),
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

  // One reset at the start, none after
  logic started = 1'b0;

  always_ff @(posedge i_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Sequencer steps. A dwell starts with i_dwell_init, its tests with
  // i_test_init, and an abort leaves the job. Search passes are issued only
  // in the search of a dwell, test passes only after a test start. The free
  // input i_search_end ends a search that no test follows, after which the
  // job may change before the next dwell.
  typedef enum logic [1:0] {
    STEP_NONE,
    STEP_SEARCH,
    STEP_TEST
  } step_e;

  step_e step_r;
  logic  restart;

  assign restart = i_dwell_init || i_test_init || i_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= STEP_NONE;
    end else if (i_dwell_init) begin
      step_r <= STEP_SEARCH;
    end else if (i_test_init) begin
      step_r <= STEP_TEST;
    end else if (i_abort || i_search_end && step_r == STEP_SEARCH) begin
      step_r <= STEP_NONE;
    end
  end

  always_comb begin
    if (started && i_rst_n) begin
      assume (32'(i_dwell_init) + 32'(i_test_init) + 32'(i_abort) <= 1);
      if (i_searching) assume (step_r == STEP_SEARCH && !restart);
      if (i_test_issue) assume (step_r == STEP_TEST && !restart);
    end
  end

  // Job held from the dwell start through its search. It may change in the
  // cycle of i_dwell_init itself.
  logic [BIN_W-1:0] start_bin_q;
  logic [BIN_W-1:0] bin_count_q;
  logic [      6:0] nc_ms_q;

  always_ff @(posedge i_clk) begin
    start_bin_q <= i_job.start_bin;
    bin_count_q <= i_job.bin_count;
    nc_ms_q     <= i_job.nc_ms;
  end

  always_comb begin
    if (started && i_rst_n && step_r == STEP_SEARCH && !i_dwell_init) begin
      assume (i_job.start_bin == start_bin_q);
      assume (i_job.bin_count == bin_count_q);
      assume (i_job.nc_ms == nc_ms_q);
    end
  end

  // Expected passes of the dwell
  logic [  BIN_W:0] window;
  logic [ PASS_W:0] pass_total;
  logic [BIN_W-1:0] expected_start;

  assign window = (i_job.bin_count < BIN_W'(CODE_BINS)) ? (BIN_W + 1)'(i_job.bin_count)
                                                        : (BIN_W + 1)'(CODE_BINS);
  assign pass_total = (PASS_W + 1)'((32'(window) + NUM_LANES - 1) / NUM_LANES);
  assign expected_start = BIN_W'((32'(i_job.start_bin) + 32'(pass.pass) * NUM_LANES) % CODE_BINS);

  // Passes taken in the dwell, each counted at its last segment, and the
  // cycles since the dwell started
  logic             search_offer;
  logic             search_fire;
  logic [ PASS_W:0] taken;
  logic [AGE_W-1:0] age;
  logic             run;

  assign search_offer = pass_valid && i_searching;
  assign search_fire  = search_offer && i_pass_ready && !pass.more_segments;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_dwell_init) begin
      taken <= '0;
    end else if (search_fire) begin
      taken <= taken + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age <= '1;
    end else if (i_dwell_init) begin
      age <= AGE_W'(1);
    end else if (age != '1) begin
      age <= age + 1'b1;
    end
  end

  // The search runs with the pass channel free
  assign run = step_r == STEP_SEARCH && i_searching && i_pd_room && !i_hold && !segment_capture;

  // Ran without an offer in every cycle since the dwell started
  logic waited;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waited <= 1'b0;
    end else if (i_dwell_init) begin
      waited <= 1'b1;
    end else begin
      waited <= waited && run && !pass_valid;
    end
  end

  // Properties
  always @(posedge i_clk) begin
    if (started && i_rst_n) begin
      if (search_offer) begin
        a_start_range : assert (pass.start_bin < BIN_W'(CODE_BINS));
        a_start_bin : assert (pass.start_bin == expected_start);
        a_pass_number : assert ((PASS_W + 1)'(pass.pass) == taken);
        a_pass_count : assert (taken < pass_total);
        a_last_pass : assert (pass.last_pass == (taken + 1'b1 == pass_total));
      end
      if (waited && age == AGE_W'(FIRST_PASS) && run && pass_total != 0)
        a_first_pass : assert (pass_valid);
      if (run && age >= AGE_W'(FIRST_PASS) && taken < pass_total)
        a_pass_offered : assert (pass_valid);

      c_first_due : cover (waited && age == AGE_W'(FIRST_PASS) && run && pass_valid);
      c_reduced_last : cover (search_offer && pass.last_pass && taken == 1
                              && i_job.start_bin >= BIN_W'(15 * CODE_BINS));
      c_reduced_wrap : cover (search_offer && taken == 1 && pass.start_bin < BIN_W'(NUM_LANES)
                              && i_job.start_bin >= BIN_W'(CODE_BINS));
      c_clipped : cover (search_offer && taken == 1 && pass_total == (PASS_W + 1)'(FULL_PASSES)
                         && i_job.bin_count == '1);
      c_segment : cover (search_offer && pass.resume && pass.last_pass);
    end
  end

`ifdef HELPERS
  // Helper invariants for the induction, which name registers of gnl_det_pass.
  // While reduction step k is due, the start bin is the job's modulo
  // CODE_BINS x 2^(k + 1).
  localparam int unsigned REDUCE_STEPS = 5;

  function automatic logic [BIN_W-1:0] partly_reduced(input logic [BIN_W-1:0] bin,
                                                      input logic [2:0] step);
    unique case (step)
      3'd0: return BIN_W'(17'(bin) % 17'(CODE_BINS << 1));
      3'd1: return BIN_W'(17'(bin) % 17'(CODE_BINS << 2));
      3'd2: return BIN_W'(17'(bin) % 17'(CODE_BINS << 3));
      3'd3: return BIN_W'(17'(bin) % 17'(CODE_BINS << 4));
      default: return bin;
    endcase
  endfunction

  always @(posedge i_clk) begin
    if (started && i_rst_n && step_r == STEP_SEARCH && !i_dwell_init) begin
      h_age : assert (age != '0);
      h_count : assert ((PASS_W + 1)'(u_pass.search_pass_r) == taken);
      h_total : assert ((PASS_W + 1)'(u_pass.passes_r) == pass_total);
      h_taken : assert (taken <= pass_total);
      h_reducing : assert (u_pass.reducing_r == (age <= AGE_W'(REDUCE_STEPS)));
      if (u_pass.reducing_r) begin
        h_reduce_step : assert (32'(u_pass.reduce_step_r) + 32'(age) == REDUCE_STEPS);
        h_reduce_bin :
        assert (u_pass.next_start_r == partly_reduced(i_job.start_bin, 3'(u_pass.reduce_step_r)));
        h_reduce_none : assert (taken == 0);
      end else begin
        h_next_start :
        assert (u_pass.next_start_r
                == BIN_W'((17'(i_job.start_bin) + 17'(taken) * 17'(NUM_LANES)) % 17'(CODE_BINS)));
      end
    end
  end
`endif

endmodule

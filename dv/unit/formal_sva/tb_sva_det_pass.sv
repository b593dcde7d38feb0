// Random dwells through gnl_det_pass under the search pass properties
`timescale 1ns / 1ps
module tb_sva_det_pass #(
    parameter int unsigned NUM_LANES  = 8,
    parameter int unsigned CODE_CHIPS = 1023,
    parameter int unsigned DWELLS     = 2000,
    parameter int unsigned SEED       = 41
);
  import gnl_pkg::*;

  localparam int unsigned CODE_BINS = 2 * CODE_CHIPS;
  localparam int unsigned FIRST_PASS = 6;
  localparam int unsigned FULL_PASSES = (CODE_BINS + NUM_LANES - 1) / NUM_LANES;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  job_t             job;
  logic             dwell_init;
  logic             test_init;
  logic             abort;
  logic             searching;
  logic             test_issue;
  logic             hold;
  logic             pd_room;
  logic [BIN_W-1:0] test_bin;
  logic [      2:0] test;
  logic [      4:0] test_ms;
  logic             pass_valid;
  acq_pass_t        pass;
  logic             pass_ready;
  logic             pass_done;
  logic             fl_valid;
  logic             pass_eval;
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
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_job               (job),
      .i_dwell_init        (dwell_init),
      .i_test_init         (test_init),
      .i_abort             (abort),
      .i_searching         (searching),
      .i_test_issue        (test_issue),
      .i_hold              (hold),
      .i_pd_room           (pd_room),
      .i_test_bin          (test_bin),
      .i_test              (test),
      .i_test_ms           (test_ms),
      .o_pass_valid        (pass_valid),
      .o_pass              (pass),
      .i_pass_ready        (pass_ready),
      .i_pass_done         (pass_done),
      .i_fl_valid          (fl_valid),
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

  // Expected passes of the job
  int unsigned pass_total;
  int unsigned expected_start;

  assign pass_total = ((job.bin_count < CODE_BINS ? int'(job.bin_count) : CODE_BINS) + NUM_LANES - 1)
                      / NUM_LANES;
  assign expected_start = (int'(job.start_bin) + int'(pass.pass) * NUM_LANES) % CODE_BINS;

  // Passes taken in the dwell and cycles since it started
  logic        search_offer;
  logic        search_fire;
  int unsigned taken;
  int unsigned age;
  logic        run;

  assign search_offer = pass_valid && searching;
  assign search_fire = search_offer && pass_ready && !pass.more_segments;
  assign run = searching && pd_room && !hold && !segment_capture;

  always_ff @(posedge clk) begin
    if (!rst_n || dwell_init) taken <= 0;
    else if (search_fire) taken <= taken + 1;
    if (!rst_n) age <= FIRST_PASS;
    else if (dwell_init) age <= 1;
    else if (age < FIRST_PASS) age <= age + 1;
  end

  // Properties
  a_start_range :
  assert property (@(posedge clk) disable iff (!rst_n) search_offer |-> pass.start_bin < CODE_BINS);
  a_start_bin :
  assert property (@(posedge clk) disable iff (!rst_n) search_offer |-> pass.start_bin == expected_start);
  a_pass_number :
  assert property (@(posedge clk) disable iff (!rst_n) search_offer |-> pass.pass == taken);
  a_pass_count :
  assert property (@(posedge clk) disable iff (!rst_n) search_offer |-> taken < pass_total);
  a_last_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    search_offer |-> pass.last_pass == (taken + 1 == pass_total));
  a_first_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    dwell_init && pass_total > 0 ##1 (run && !pass_valid) [* FIRST_PASS - 1] ##1 run |-> pass_valid);
  a_pass_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    run && age >= FIRST_PASS && taken < pass_total |-> pass_valid);

  // Job choice. Most start bins and counts are drawn from all 15 bits, the
  // rest sit at the edges of the window and of the pass count.
  function automatic logic [BIN_W-1:0] pick_start();
    unique case ($urandom_range(7))
      0: return BIN_W'($urandom_range(CODE_BINS - 1));
      1: return BIN_W'(CODE_BINS * $urandom_range(15) + $urandom_range(1) * (CODE_BINS - 1));
      2: return BIN_W'((1 << BIN_W) - 1 - $urandom_range(CODE_BINS));
      default: return BIN_W'($urandom);
    endcase
  endfunction

  function automatic logic [BIN_W-1:0] pick_count();
    unique case ($urandom_range(9))
      0: return '0;
      1: return BIN_W'($urandom_range(3 * NUM_LANES, 1));
      2: return BIN_W'(CODE_BINS - 1 + $urandom_range(2));
      3: return BIN_W'(1024 * NUM_LANES + $urandom_range(NUM_LANES, 1));
      4: return BIN_W'((1 << BIN_W) - 1 - $urandom_range(NUM_LANES));
      5: return BIN_W'($urandom_range(CODE_BINS));
      default: return BIN_W'($urandom);
    endcase
  endfunction

  // Tallies
  int unsigned dwells = 0;
  int unsigned passes = 0;
  int unsigned reduced = 0;
  int unsigned wrapped = 0;
  int unsigned clipped = 0;
  int unsigned empty = 0;
  int unsigned segmented = 0;
  int unsigned aborted = 0;
  int unsigned first_ready = 0;
  int unsigned test_fires = 0;
  int unsigned first_at[FIRST_PASS+1] = '{default: 0};
  int unsigned first_timed = 0;
  logic        waited;

  always @(posedge clk) begin
    if (search_offer && pass_ready) begin
      passes <= passes + 1;
      if (job.start_bin >= CODE_BINS) reduced <= reduced + 1;
      if (int'(job.start_bin) % CODE_BINS + int'(pass.pass) * NUM_LANES >= CODE_BINS) wrapped <= wrapped + 1;
      if (pass.resume) segmented <= segmented + 1;
    end
    if (pass_valid && pass_ready && test_issue) test_fires <= test_fires + 1;
    // Cycle of each first pass that came with the channel free since the dwell started
    if (dwell_init) waited <= 1'b1;
    else waited <= waited && run && !pass_valid;
    if (waited && run && pass_valid && age <= FIRST_PASS) begin
      first_at[age] <= first_at[age] + 1;
      first_timed <= first_timed + 1;
    end
  end

  // Inputs that only the test passes and the counters use
  always @(negedge clk) begin
    test_bin  <= BIN_W'($urandom_range(CODE_BINS - 1));
    test      <= 3'($urandom);
    test_ms   <= 5'($urandom);
    pass_done <= $urandom_range(3) == 0;
    fl_valid  <= $urandom_range(3) == 0;
    pass_eval <= $urandom_range(3) == 0;
  end

  task automatic step();
    @(negedge clk);
  endtask

  // One dwell: its search, then now and then an abort or a peak's tests.
  // Half the dwells run with the pass channel ready from the first cycle.
  task automatic run_dwell();
    int unsigned ready_odds;
    int unsigned away;
    int unsigned abort_after;
    int unsigned fires;
    int unsigned idle;
    int unsigned seen;
    bit          leave;
    bit          stop;
    bit          cut;

    job = '0;
    job.start_bin = pick_start();
    job.bin_count = pick_count();
    job.nc_ms = ($urandom_range(7) == 0) ? 7'($urandom_range(64, 21)) : 7'($urandom_range(20, 1));
    job.v_ms = 5'($urandom_range(3, 1));
    job.centre_rate = $urandom;
    dwells++;
    if (job.bin_count > CODE_BINS) clipped++;
    if (pass_total == 0) empty++;
    ready_odds = $urandom_range(1) ? 0 : 3;
    abort_after = (ready_odds != 0 && $urandom_range(7) == 0) ? $urandom_range(200, 1) : 0;

    dwell_init <= 1'b1;
    step();
    dwell_init <= 1'b0;
    if (ready_odds == 0) begin
      first_ready++;
    end else begin
      hold <= $urandom_range(1);
      repeat ($urandom_range(3)) step();
    end

    away  = 0;
    leave = 0;
    stop  = 0;
    cut   = 0;
    idle  = 0;
    seen  = passes;
    while (!stop) begin
      searching  <= away == 0;
      pass_ready <= ready_odds == 0 || $urandom_range(ready_odds) != 0;
      pd_room    <= ready_odds == 0 || $urandom_range(ready_odds) != 0;
      step();
      hold <= ready_odds != 0 && $urandom_range(31) == 0;
      if (away > 0) begin
        away--;
      end else if (leave) begin
        // The sequencer leaves for the segment's capture
        away  = $urandom_range(6, 1);
        leave = 0;
      end else if (segment_capture) begin
        leave = 1;
      end
      if (abort_after == 1) begin
        stop = 1;
        cut  = 1;
      end else if (abort_after > 1) begin
        abort_after--;
      end
      if (taken >= pass_total && away == 0 && !leave) stop = 1;
      // A search that stops short of its count fails at once
      idle = (passes != seen) ? 0 : idle + 1;
      seen = passes;
      if (idle > 200) begin
        $error("search stalled after %0d of %0d passes", taken, pass_total);
        $display("TEST FAILED");
        $finish;
      end
    end

    // Stay in the search a little longer, so a pass beyond the count would show
    if (!cut) begin
      searching <= 1'b1;
      repeat ($urandom_range(FIRST_PASS + 2)) step();
    end
    searching  <= 1'b0;
    pass_ready <= 1'b0;
    hold       <= 1'b0;
    step();

    if (cut) begin
      aborted++;
      abort <= 1'b1;
      repeat ($urandom_range(3, 1)) step();
      abort <= 1'b0;
    end else if ($urandom_range(2) == 0) begin
      test_init <= 1'b1;
      step();
      test_init <= 1'b0;
      repeat ($urandom_range(3, 1)) begin
        fires = test_fires;
        test_issue <= 1'b1;
        while (test_fires == fires) begin
          pd_room    <= $urandom_range(1);
          pass_ready <= $urandom_range(1);
          step();
        end
        test_issue <= 1'b0;
        pass_ready <= 1'b0;
        repeat ($urandom_range(2, 1)) step();
      end
    end
    repeat ($urandom_range(2)) step();
  endtask

  initial begin
    void'($urandom(SEED));
    job = '0;
    {dwell_init, test_init, abort, searching, test_issue, hold, pd_room, pass_ready} = '0;
    repeat (4) step();
    rst_n <= 1'b1;
    step();
    repeat (DWELLS) run_dwell();
    $display("%0d dwells, %0d passes, %0d with a reduced start bin, %0d wrapped", dwells, passes, reduced,
             wrapped);
    $write("%0d dwells ready from the start, first passes by cycle after the start:", first_ready);
    for (int unsigned cycle = 1; cycle <= FIRST_PASS; cycle++) $write(" %0d", first_at[cycle]);
    $write("\n");
    $display("%0d clipped counts, %0d without passes, %0d segments, %0d aborted", clipped, empty, segmented,
             aborted);
    if (passes < DWELLS * FULL_PASSES / 16 || reduced < DWELLS * FULL_PASSES / 32 || wrapped < DWELLS / 4
        || clipped < DWELLS / 4 || empty < DWELLS / 20 || segmented < 10 || first_timed < DWELLS / 4) begin
      $error("too little traffic");
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(40 * DWELLS * (FULL_PASSES + 40));
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule

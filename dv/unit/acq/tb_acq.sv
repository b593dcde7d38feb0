// Unit testbench for gnl_acq: snapshot and code loaded through their ports,
// passes issued as soon as they are accepted, every stream beat checked.
module tb_acq #(
    parameter int unsigned NUM_LANES  = 8,
    parameter int unsigned CODE_CHIPS = 1023
);
  import gnl_pkg::*;

  localparam int unsigned LANE_W = $clog2(NUM_LANES);
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned RESET_CYCLES = 4;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        snap_we = 1'b0;
  logic      [    SNAP_AW-1:0] snap_addr = '0;
  logic      [SNAP_WORD_W-1:0] snap_wdata = '0;
  logic                        cbuf_we = 1'b0;
  logic      [     CHIP_W-1:0] cbuf_addr = '0;
  logic                        cbuf_chip = 1'b0;
  logic                        pass_valid = 1'b0;
  acq_pass_t                   pass = '0;
  logic                        pass_ready;
  logic                        pass_done;
  logic                        parity_err;
  logic                        abort = 1'b0;
  logic                        ct_valid;
  part_t     [    FFT_PAR-1:0] ct_pts;
  logic      [     LANE_W-1:0] ct_lane;
  logic                        ct_first_ms;
  logic                        ct_last_ms;
  logic                        ct_lane_mask;

  always #1 clk = !clk;

  gnl_acq #(
      .NUM_LANES (NUM_LANES),
      .CODE_CHIPS(CODE_CHIPS)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_snap_we     (snap_we),
      .i_snap_addr   (snap_addr),
      .i_snap_wdata  (snap_wdata),
      .i_cbuf_we     (cbuf_we),
      .i_cbuf_addr   (cbuf_addr),
      .i_cbuf_chip   (cbuf_chip),
      .i_pass_valid  (pass_valid),
      .i_pass        (pass),
      .o_pass_ready  (pass_ready),
      .o_pass_done   (pass_done),
      .o_parity_err  (parity_err),
      .i_abort       (abort),
      .o_ct_valid    (ct_valid),
      .o_ct_pts      (ct_pts),
      .o_ct_lane     (ct_lane),
      .o_ct_first_ms (ct_first_ms),
      .o_ct_last_ms  (ct_last_ms),
      .o_ct_lane_mask(ct_lane_mask)
  );

  int        errors = 0;
  int        cycle = 0;
  int        beats_seen = 0;
  int        beats_expected;
  int        parity_expected;
  int        parity_seen = 0;
  int        done_seen = 0;
  int        expect_file;

  // Pass issue
  acq_pass_t pass_table            [64];
  logic      pass_wait             [64];
  logic      pass_fault            [64];
  logic      pass_cut              [64];
  logic      pass_post             [64];
  int        pass_total = 0;
  int        pass_next = 0;
  int        done_target = 0;
  int        quiet = 0;
  int        abort_countdown = -1;
  logic      issuing = 1'b0;
  logic      issue_finished = 1'b0;
  logic      waiting_fault = 1'b0;
  logic      pace_reset = 1'b0;

  // Core reset after a given beat, then a snapshot write and the next pass in
  // the first cycle out of reset
  int                          reset_beat = -1;
  int                          reset_left = 0;
  logic                        reset_taken = 1'b0;
  int                          ready_checks = 0;
  int                          post_addr;
  logic      [SNAP_WORD_W-1:0] post_word;

  always @(posedge clk) begin
    abort      <= 1'b0;
    pace_reset <= 1'b0;
    if (issuing) snap_we <= 1'b0;
    quiet      <= (done_seen >= done_target) ? quiet + 1 : 0;
    // Ready must still be low in the cycle in which the reset is released
    if (ready_checks > 0) begin
      if (pass_ready) begin
        $error("cycle %0d: pass ready in the cycle the reset ends", cycle);
        errors++;
      end
      ready_checks <= ready_checks - 1;
    end
    if (!rst_n && issuing && !reset_taken) begin
      reset_taken <= 1'b1;
      reset_left  <= RESET_CYCLES - 1;
      pass_valid  <= 1'b0;
      pace_reset  <= 1'b1;
    end else if (reset_left > 1) begin
      reset_left <= reset_left - 1;
    end else if (reset_left == 1) begin
      reset_left   <= 0;
      rst_n        <= 1'b1;
      snap_we      <= 1'b1;
      snap_addr    <= SNAP_AW'(post_addr);
      snap_wdata   <= post_word;
      pass         <= pass_table[pass_next];
      pass_valid   <= 1'b1;
      ready_checks <= 1;
    end else if (issuing && !issue_finished) begin
      if (pass_valid) begin
        if (pass_ready) begin
          pass_valid <= 1'b0;
          quiet      <= 0;
          if (pass_fault[pass_next]) waiting_fault <= 1'b1;
          else if (!pass_cut[pass_next]) done_target <= done_target + 1;
          pass_next <= pass_next + 1;
        end
      end else if (waiting_fault) begin
        // Abort a few cycles after the parity error, as job control would
        if (abort_countdown == 0) begin
          abort           <= 1'b1;
          abort_countdown <= -1;
          waiting_fault   <= 1'b0;
        end else if (abort_countdown > 0) begin
          abort_countdown <= abort_countdown - 1;
        end else if (parity_err) begin
          abort_countdown <= 3;
        end
      end else if (pass_next < pass_total) begin
        if (pass_post[pass_next]) begin
          // Held back until the reset ends
        end else if (!pass_wait[pass_next] || quiet > 20) begin
          pass       <= pass_table[pass_next];
          pass_valid <= 1'b1;
          if (pass_wait[pass_next]) pace_reset <= 1'b1;
        end
      end else if (done_seen >= done_target) begin
        issue_finished <= 1'b1;
      end
    end
  end

  // Millisecond pace, measured between the first beats of consecutive milliseconds
  int ms_cycles_expected;
  int last_ms_start = -1;
  int ms_spacing_min = 1 << 30;
  int ms_spacing_max = 0;
  int ms_count = 0;


  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog expired after %0d beats", beats_seen);
      $display("TEST FAILED");
      $finish;
    end
  end

  always @(posedge clk) begin
    int lane;
    int first;
    int last;
    int mask;
    logic [19:0] pts[4];

    if (rst_n && parity_err) parity_seen++;
    if (rst_n && pass_done) done_seen++;
    if (pace_reset) last_ms_start = -1;
    if (rst_n && ct_valid) begin
      if (beats_seen >= beats_expected) begin
        $error("cycle %0d: beat beyond the expected %0d", cycle, beats_expected);
        errors++;
      end else begin
        void'($fscanf(
            expect_file,
            "%d %d %d %d %h %h %h %h\n",
            lane,
            first,
            last,
            mask,
            pts[0],
            pts[1],
            pts[2],
            pts[3]
        ));
        if (ct_lane !== LANE_W'(lane) || ct_first_ms !== first[0] || ct_last_ms !== last[0] ||
            ct_lane_mask !== mask[0] || ct_pts[0] !== pts[0] || ct_pts[1] !== pts[1] ||
            ct_pts[2] !== pts[2] || ct_pts[3] !== pts[3]) begin
          if (errors < 20) begin
            $display("beat %0d: got lane %0d f%0d l%0d m%0d %h %h %h %h", beats_seen, ct_lane,
                     ct_first_ms, ct_last_ms, ct_lane_mask, ct_pts[0], ct_pts[1], ct_pts[2],
                     ct_pts[3]);
            $display("beat %0d: exp lane %0d f%0d l%0d m%0d %h %h %h %h", beats_seen, lane, first,
                     last, mask, pts[0], pts[1], pts[2], pts[3]);
          end
          errors++;
        end
      end
      if (ct_lane == '0 && (beats_seen % 16) == 0) begin
        if (last_ms_start >= 0) begin
          ms_spacing_min = (cycle - last_ms_start < ms_spacing_min) ? cycle - last_ms_start :
              ms_spacing_min;
          ms_spacing_max = (cycle - last_ms_start > ms_spacing_max) ? cycle - last_ms_start :
              ms_spacing_max;
          ms_count++;
        end
        last_ms_start = cycle;
      end
      beats_seen++;
      if (beats_seen == reset_beat) rst_n <= 1'b0;
    end
  end

  initial begin
    int snap_file;
    int code_file;
    int pass_file;
    int num_passes;
    int chip;
    logic [SNAP_WORD_W-1:0] word;
    int start_bin;
    int nc_ms;
    int snap_ms;
    logic [31:0] rate;
    int last_pass;
    int wait_before;
    int fault;
    int resume;
    int more_segments;
    int cut;
    int post;
    int number;

    if (!$value$plusargs("MS_CYCLES=%d", ms_cycles_expected)) ms_cycles_expected = 0;
    snap_file   = $fopen("snap.hex", "r");
    code_file   = $fopen("code.hex", "r");
    pass_file   = $fopen("passes.txt", "r");
    expect_file = $fopen("expect.txt", "r");
    if (snap_file == 0 || code_file == 0 || pass_file == 0 || expect_file == 0) begin
      $error("vector files missing");
      $display("TEST FAILED");
      $finish;
    end
    void'($fscanf(expect_file, "%d %d %d %d %h\n", beats_expected, parity_expected, reset_beat,
                  post_addr, post_word));
    void'($fscanf(pass_file, "%d\n", num_passes));

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Snapshot and code buffer through their write ports
    for (int a = 0; a < SNAP_DEPTH; a++) begin
      void'($fscanf(snap_file, "%h\n", word));
      snap_we    <= 1'b1;
      snap_addr  <= SNAP_AW'(a);
      snap_wdata <= word;
      @(posedge clk);
    end
    snap_we <= 1'b0;
    for (int k = 0; k < CODE_CHIPS; k++) begin
      void'($fscanf(code_file, "%d\n", chip));
      cbuf_we   <= 1'b1;
      cbuf_addr <= CHIP_W'(k);
      cbuf_chip <= chip[0];
      @(posedge clk);
    end
    cbuf_we <= 1'b0;
    @(posedge clk);

    // Passes, issued by the clocked process below
    for (int p = 0; p < num_passes; p++) begin
      void'($fscanf(
          pass_file,
          "%d %d %d %h %d %d %d %d %d %d %d %d\n",
          start_bin,
          nc_ms,
          snap_ms,
          rate,
          last_pass,
          wait_before,
          fault,
          resume,
          more_segments,
          cut,
          post,
          number
      ));
      pass_table[p].start_bin     = BIN_W'(start_bin);
      pass_table[p].nc_ms         = 7'(nc_ms);
      pass_table[p].snap_ms       = 5'(snap_ms);
      pass_table[p].centre_rate   = rate;
      pass_table[p].last_pass     = last_pass[0];
      pass_table[p].pass          = PASS_W'(number);
      pass_table[p].resume        = resume[0];
      pass_table[p].more_segments = more_segments[0];
      pass_wait[p]                = wait_before[0];
      pass_fault[p]               = fault[0];
      pass_cut[p]                 = cut[0];
      pass_post[p]                = post[0];
    end
    pass_total = num_passes;
    issuing    = 1'b1;
    while (!issue_finished) @(posedge clk);
    while (done_seen < done_target) @(posedge clk);
    repeat (50) @(posedge clk);

    if (beats_seen != beats_expected) begin
      $error("%0d beats, expected %0d", beats_seen, beats_expected);
      errors++;
    end
    if (parity_seen != parity_expected) begin
      $error("%0d parity errors, expected %0d", parity_seen, parity_expected);
      errors++;
    end
    if (done_seen != done_target) begin
      $error("%0d passes done, expected %0d", done_seen, done_target);
      errors++;
    end
    if (reset_beat >= 0 && !reset_taken) begin
      $error("the reset after beat %0d never happened", reset_beat);
      errors++;
    end
    if (ms_cycles_expected != 0 &&
        (ms_spacing_min != ms_cycles_expected || ms_spacing_max != ms_cycles_expected)) begin
      $error("millisecond spacing %0d to %0d cycles, expected %0d", ms_spacing_min, ms_spacing_max,
             ms_cycles_expected);
      errors++;
    end
    $display(
        "%0d beats, %0d passes, %0d parity errors, %0d ms spaced %0d to %0d cycles, %0d errors",
        beats_seen, done_seen, parity_seen, ms_count, ms_spacing_min, ms_spacing_max, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

// Acquisition trial harness: gnl_code, gnl_acq, gnl_dfft and gnl_det wired as in gnl_top.
module tb_stats_acq #(
    parameter int unsigned NUM_LANES  = 128,
    parameter int unsigned CODE_CHIPS = 1023
);
  import gnl_pkg::*;

  localparam int unsigned LANE_W = $clog2(NUM_LANES);
  localparam int unsigned SNAP_WORDS = 1279;
  localparam int unsigned JOB_TIMEOUT = 4_000_000;
  localparam int unsigned SC_PER_CAPTURE = 40920 * 1000;
  localparam int unsigned CORE_MS = gnl_pkg::CORE_MS_CYCLES;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1018 clk = !clk;

  // Code generation
  logic                   load_valid;
  code_cfg_t              load_code;
  logic                   load_done;
  logic                   cbuf_we;
  logic      [CHIP_W-1:0] cbuf_addr;
  logic                   cbuf_chip;
  logic                   chip_valid;
  logic      [       1:0] chips;

  gnl_code #(
      .NUM_CH    (72),
      .CODE_CHIPS(CODE_CHIPS)
  ) u_code (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cmem_we   (1'b0),
      .i_cmem_addr ('0),
      .i_cmem_wdata('0),
      .i_ccfg_we   (1'b0),
      .i_ccfg_ch   ('0),
      .i_ccfg      ('0),
      .i_load_valid(load_valid),
      .i_load_code (load_code),
      .o_load_done (load_done),
      .o_cbuf_we   (cbuf_we),
      .o_cbuf_addr (cbuf_addr),
      .o_cbuf_chip (cbuf_chip),
      .i_chip_req  ('0),
      .o_chip_valid(chip_valid),
      .o_chips     (chips)
  );

  // Correlator, snapshot written by the capture stand-in below
  logic                        snap_we = 1'b0;
  logic      [    SNAP_AW-1:0] snap_addr = '0;
  logic      [SNAP_WORD_W-1:0] snap_wdata = '0;
  logic                        pass_valid;
  acq_pass_t                   pass;
  logic                        pass_ready;
  logic                        pass_done;
  logic                        parity_err;
  logic                        acq_abort;
  logic                        ct_valid;
  part_t     [    FFT_PAR-1:0] ct_pts;
  logic      [     LANE_W-1:0] ct_lane;
  logic                        ct_first_ms;
  logic                        ct_last_ms;
  logic                        ct_lane_mask;

  gnl_acq #(
      .NUM_LANES (NUM_LANES),
      .CODE_CHIPS(CODE_CHIPS)
  ) u_acq (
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
      .i_abort       (acq_abort),
      .o_ct_valid    (ct_valid),
      .o_ct_pts      (ct_pts),
      .o_ct_lane     (ct_lane),
      .o_ct_first_ms (ct_first_ms),
      .o_ct_last_ms  (ct_last_ms),
      .o_ct_lane_mask(ct_lane_mask)
  );

  // Doppler FFT and NC accumulation
  logic                    ev_valid;
  nc_word_t                ev_cells;
  logic     [  LANE_W-1:0] ev_lane;
  logic     [         2:0] ev_word;
  logic                    ev_sat;
  logic                    ev_mask;
  logic                    ev_last;
  logic                    dfft_flush;
  logic                    dfft_idle;
  logic                    fl_valid;
  logic     [NC_SUM_W-1:0] fl_sum;
  logic     [    LANE_W:0] fl_lanes;

  gnl_dfft #(
      .NUM_LANES(NUM_LANES)
  ) u_dfft (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ct_valid    (ct_valid),
      .i_ct_pts      (ct_pts),
      .i_ct_lane     (ct_lane),
      .i_ct_first_ms (ct_first_ms),
      .i_ct_last_ms  (ct_last_ms),
      .i_ct_lane_mask(ct_lane_mask),
      .i_flush       (dfft_flush),
      .i_abort       (acq_abort),
      .o_ev_valid    (ev_valid),
      .o_ev_cells    (ev_cells),
      .o_ev_lane     (ev_lane),
      .o_ev_word     (ev_word),
      .o_ev_sat      (ev_sat),
      .o_ev_mask     (ev_mask),
      .o_ev_last     (ev_last),
      .o_fl_valid    (fl_valid),
      .o_fl_sum      (fl_sum),
      .o_fl_lanes    (fl_lanes),
      .o_idle        (dfft_idle)
  );

  // Detection and job control
  logic                   job_valid = 1'b0;
  job_issue_t             job = '0;
  logic                   job_ready;
  logic                   cap_start;
  logic                   cap_busy = 1'b0;
  logic                   cap_done = 1'b0;
  logic        [SC_W-1:0] cap_sc = '0;
  logic                   res_valid;
  acq_result_t            res;
  logic                   ho_valid;
  handoff_t               ho;
  logic                   det_busy;

  // Core millisecond tick, made here as gnl_time makes it in gnl_top
  logic core_tick;

  gnl_tb_core_tick #(
      .PERIOD(CORE_MS)
  ) u_core_tick (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .o_tick (core_tick)
  );

  gnl_det #(
      .NUM_LANES (NUM_LANES),
      .CODE_CHIPS(CODE_CHIPS)
  ) u_det (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_core_tick (core_tick),
      .i_job_valid (job_valid),
      .i_job       (job),
      .o_job_ready (job_ready),
      .o_cap_start (cap_start),
      .i_cap_busy  (cap_busy),
      .i_cap_done  (cap_done),
      .i_cap_abort (1'b0),
      .i_cap_sc    (cap_sc),
      .o_load_valid(load_valid),
      .o_load_code (load_code),
      .i_load_done (load_done),
      .o_pass_valid(pass_valid),
      .o_pass      (pass),
      .i_pass_ready(pass_ready),
      .i_pass_done (pass_done),
      .i_parity_err(parity_err),
      .o_acq_abort (acq_abort),
      .o_flush     (dfft_flush),
      .i_dfft_idle (dfft_idle),
      .i_fl_valid  (fl_valid),
      .i_fl_sum    (fl_sum),
      .i_fl_lanes  (fl_lanes),
      .i_ev_valid  (ev_valid),
      .i_ev_cells  (ev_cells),
      .i_ev_lane   (ev_lane),
      .i_ev_word   (ev_word),
      .i_ev_sat    (ev_sat),
      .i_ev_mask   (ev_mask),
      .i_ev_last   (ev_last),
      .o_res_valid (res_valid),
      .o_res       (res),
      .i_res_ready (1'b1),
      .o_ho_valid  (ho_valid),
      .o_ho        (ho),
      .i_ho_ready  (1'b1),
      .o_busy      (det_busy)
  );

  // Capture stand-in for gnl_dec: the snapshot file goes in through the write port
  logic        [SNAP_WORD_W-1:0] snap_file    [SNAP_WORDS];
  int unsigned                   captures = 0;

  initial begin
    forever begin
      @(posedge clk);
      if (cap_start && !cap_busy) begin
        cap_busy <= 1'b1;
        for (int a = 0; a < SNAP_WORDS; a++) begin
          @(posedge clk);
          snap_we    <= 1'b1;
          snap_addr  <= SNAP_AW'(a);
          snap_wdata <= snap_file[a];
        end
        @(posedge clk);
        captures++;
        snap_we  <= 1'b0;
        cap_busy <= 1'b0;
        cap_done <= 1'b1;
        cap_sc   <= SC_W'(captures) * SC_PER_CAPTURE;
        @(posedge clk);
        cap_done <= 1'b0;
      end
    end
  end

  // Job issue and result collection
  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic issue(input job_issue_t issue_job);
    @(posedge clk);
    job_valid <= 1'b1;
    job       <= issue_job;
    do @(posedge clk); while (!job_ready);
    job_valid <= 1'b0;
  endtask

  task automatic wait_result(output acq_result_t result);
    int unsigned start = cycle;
    while (!res_valid) begin
      @(posedge clk);
      if (cycle - start > JOB_TIMEOUT) begin
        $display("TEST FAILED: no result within %0d cycles", JOB_TIMEOUT);
        $fatal(1, "job timeout");
      end
    end
    result = res;
    @(posedge clk);
  endtask

  function automatic code_cfg_t ca_code(logic [CHIP_W-1:0] init_b);
    code_cfg_t code = '0;
    code.poly_a   = CHIP_W'('h204);
    code.poly_b   = CHIP_W'('h3A6);
    code.init_a   = CHIP_W'('h3FF);
    code.init_b   = init_b;
    code.stages_a = 4'd10;
    code.stages_b = 4'd10;
    code.len_a    = CHIP_W'(1023);
    code.code_len = CHIP_W'(1023);
    return code;
  endfunction

  initial begin
    string jobs_name;
    string out_name;
    int jobs_fd;
    int out_fd;
    int first;
    int count;
    int done = 0;
    int errors = 0;

    if (!$value$plusargs("JOBS=%s", jobs_name)) jobs_name = "jobs.txt";
    if (!$value$plusargs("OUT=%s", out_name)) out_name = "results.txt";
    if (!$value$plusargs("FIRST=%d", first)) first = 0;
    if (!$value$plusargs("COUNT=%d", count)) count = 1 << 30;

    jobs_fd = $fopen(jobs_name, "r");
    out_fd  = $fopen(out_name, "w");
    if (jobs_fd == 0 || out_fd == 0) begin
      $display("TEST FAILED: cannot open %s or %s", jobs_name, out_name);
      $fatal(1, "file error");
    end

    for (int line = 0; line < first + count; line++) begin
      int          trial;
      int          init_b;
      int          nc_ms;
      int          alpha;
      int          a_tests;
      int          b_needed;
      int          v_ms;
      int          peaks;
      job_issue_t  issue_job;
      acq_result_t result;
      peak_t       peak;

      if ($fscanf(
              jobs_fd,
              "%d %h %d %d %d %d %d %d\n",
              trial,
              init_b,
              nc_ms,
              alpha,
              a_tests,
              b_needed,
              v_ms,
              peaks
          ) != 8)
        break;
      if (line < first) continue;

      $readmemh($sformatf("snap_%04d.hex", trial), snap_file);
      rst_n <= 1'b0;
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
      repeat (4) @(posedge clk);

      // Capture
      issue_job               = '0;
      issue_job.index         = JOB_W'(0);
      issue_job.job.kind      = JOB_CAPTURE;
      issue_job.job.tag       = TAG_W'(trial);
      issue_job.job.attempts  = 4'd1;
      issue_job.job.code      = ca_code(CHIP_W'(init_b));
      issue_job.job.bin_count = BIN_W'(2 * CODE_CHIPS);
      issue(issue_job);
      wait_result(result);
      if (result.status != ACQ_CAPTURED) begin
        $error("trial %0d: capture ended with status %0h", trial, result.status);
        errors++;
      end

      // Full-range search of the captured snapshot
      issue_job                  = '0;
      issue_job.index            = JOB_W'(1);
      issue_job.job.kind         = JOB_SEARCH;
      issue_job.job.tag          = TAG_W'(trial);
      issue_job.job.code         = ca_code(CHIP_W'(init_b));
      issue_job.job.centre_rate  = '0;
      issue_job.job.start_bin    = '0;
      issue_job.job.bin_count    = BIN_W'(2 * CODE_CHIPS);
      issue_job.job.nc_ms        = 7'(nc_ms);
      issue_job.job.a_tests      = 3'(a_tests);
      issue_job.job.b_needed     = 3'(b_needed);
      issue_job.job.v_ms         = 5'(v_ms);
      issue_job.job.verify_peaks = 3'(peaks);
      issue_job.job.alpha        = 16'(alpha);
      issue_job.job.attempts     = 4'd1;
      issue_job.job.penalty_ms   = 16'd100;
      issue_job.job.confirm_ms   = 16'd100;
      issue(issue_job);
      wait_result(result);
      if (result.status != ACQ_VERIFIED && result.status != ACQ_NOT_FOUND) begin
        $error("trial %0d: search ended with status %0h", trial, result.status);
        errors++;
      end

      $fwrite(out_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", trial, result.status,
              result.attempt, result.saturated, result.capture_sc, result.floor, result.threshold,
              result.crossings, result.tests_run, result.tests_passed, result.peaks_verified,
              result.cycles);
      for (int k = 0; k < MAX_PEAKS; k++) begin
        peak = peak_t'(result.peaks[k]);
        $fwrite(out_fd, " %0d %0d %0d", peak.bin, int'(peak.dopp), peak.value);
      end
      $fwrite(out_fd, "\n");
      $fflush(out_fd);
      done++;
    end

    $fclose(out_fd);
    if (done == 0) begin
      $display("TEST FAILED: no trial ran");
    end else if (errors != 0) begin
      $display("TEST FAILED: %0d bad records", errors);
    end else begin
      $display("%0d trials written to %s", done, out_name);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule

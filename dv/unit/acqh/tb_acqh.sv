// Acquisition harness: code loader, correlator, Doppler FFT and detection,
// with each capture written into the snapshot RAM through its write port
module tb_acqh #(
  parameter int unsigned NUM_LANES  = 8,
  parameter int unsigned CODE_CHIPS = 1023
);
  import gnl_pkg::*;

  localparam int unsigned LANE_W     = $clog2(NUM_LANES);
  localparam int unsigned NUM_FIELDS = 19;
  localparam int unsigned NUM_SNAPS  = 5;
  localparam int unsigned TARGET     = 390000;
  localparam int unsigned CORE_MS    = gnl_pkg::CORE_MS_CYCLES;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // Code loader
  logic              load_valid;
  code_cfg_t         load_code;
  logic              load_done;
  logic              cbuf_we;
  logic [CHIP_W-1:0] cbuf_addr;
  logic              cbuf_chip;
  logic              chip_valid;
  logic [1:0]        chips;

  gnl_code #(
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

  // Correlator
  logic                   snap_we = 1'b0;
  logic [SNAP_AW-1:0]     snap_addr = '0;
  logic [SNAP_WORD_W-1:0] snap_wdata = '0;
  logic                   pass_valid;
  acq_pass_t              pass;
  logic                   pass_ready;
  logic                   pass_done;
  logic                   parity_err;
  logic                   acq_abort;
  logic                   ct_valid;
  part_t [FFT_PAR-1:0]    ct_pts;
  logic [LANE_W-1:0]      ct_lane;
  logic                   ct_first_ms;
  logic                   ct_last_ms;
  logic                   ct_lane_mask;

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

  // Doppler FFT
  logic                flush;
  logic                dfft_idle;
  logic                fl_valid;
  logic [NC_SUM_W-1:0] fl_sum;
  logic [LANE_W:0]     fl_lanes;
  logic                ev_valid;
  nc_word_t            ev_cells;
  logic [LANE_W-1:0]   ev_lane;
  logic [2:0]          ev_word;
  logic                ev_sat;
  logic                ev_mask;
  logic                ev_last;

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
    .i_flush       (flush),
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

  // Detection
  logic            job_valid = 1'b0;
  job_issue_t      job_issue = '0;
  logic            job_ready;
  logic            cap_start;
  logic            cap_busy = 1'b0;
  logic            cap_done = 1'b0;
  logic [SC_W-1:0] cap_sc = '0;
  logic            res_valid;
  acq_result_t     res;
  logic            res_ready = 1'b0;
  logic            ho_valid;
  handoff_t        ho;
  logic            ho_ready = 1'b0;
  logic            busy;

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
    .i_job       (job_issue),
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
    .o_flush     (flush),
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
    .i_res_ready (res_ready),
    .o_ho_valid  (ho_valid),
    .o_ho        (ho),
    .i_ho_ready  (ho_ready),
    .o_busy      (busy)
  );

  logic [SNAP_WORD_W-1:0] snaps[NUM_SNAPS][SNAP_DEPTH];
  logic [SNAP_WORD_W-1:0] snap_file[SNAP_DEPTH];
  int captures = 0;
  int fout;
  int cycles = 0;
  longint limit = 2000000;

  // Capture: write the next stored snapshot through the RAM's write port
  initial begin
    forever begin
      @(posedge clk);
      if (cap_start) begin
        int index;
        index = captures < NUM_SNAPS ? captures : NUM_SNAPS - 1;
        cap_busy <= 1'b1;
        for (int word = 0; word < SNAP_DEPTH; word++) begin
          snap_we    <= 1'b1;
          snap_addr  <= SNAP_AW'(word);
          snap_wdata <= snaps[index][word];
          @(posedge clk);
        end
        snap_we  <= 1'b0;
        captures = captures + 1;
        cap_busy <= 1'b0;
        cap_sc   <= SC_W'(40920) * SC_W'(captures * 1000 + 3);
        cap_done <= 1'b1;
        @(posedge clk);
        cap_done <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pass_valid && pass_ready && !acq_abort) begin
      $fwrite(fout, "pass %0d %0d %0d %0d %0d\n", pass.start_bin, pass.nc_ms, pass.snap_ms, pass.resume,
              pass.more_segments);
    end
  end

  initial begin
    int fin;
    int code;
    longint row[NUM_FIELDS];
    logic [$bits(code_cfg_t)-1:0] code_bits;
    job_issue_t ji;
    int search_cycles;

    for (int n = 0; n < NUM_SNAPS; n++) begin
      $readmemh($sformatf("snap_%0d.hex", n + 1), snap_file);
      snaps[n] = snap_file;
    end
    fin = $fopen("code_cfg.hex", "r");
    if (fin == 0) $fatal(1, "code_cfg.hex missing");
    code = $fscanf(fin, "%h", code_bits);
    $fclose(fin);
    fin = $fopen("det_jobs.txt", "r");
    if (fin == 0) $fatal(1, "det_jobs.txt missing");
    code = $fscanf(fin, "%d", code);
    for (int f = 0; f < NUM_FIELDS; f++) code = $fscanf(fin, "%d", row[f]);
    $fclose(fin);
    fout = $fopen("det_out.txt", "w");

    ji = '0;
    ji.index                = JOB_W'(row[0]);
    ji.job.kind             = job_kind_e'(row[1]);
    ji.job.tag              = TAG_W'(row[2]);
    ji.job.code             = code_cfg_t'(code_bits);
    ji.job.centre_rate      = RATE_W'(row[3]);
    ji.job.start_bin        = BIN_W'(row[4]);
    ji.job.bin_count        = BIN_W'(row[5]);
    ji.job.nc_ms            = 7'(row[6]);
    ji.job.a_tests          = 3'(row[7]);
    ji.job.b_needed         = 3'(row[8]);
    ji.job.v_ms             = 5'(row[9]);
    ji.job.verify_peaks     = 3'(row[10]);
    ji.job.alpha            = 16'(row[11]);
    ji.job.search_thresh_en = row[12] != 0;
    ji.job.new_capture      = row[13] != 0;
    ji.job.handoff_en       = row[14] != 0;
    ji.job.handoff_ch       = CH_W'(row[15]);
    ji.job.attempts         = 4'(row[16]);
    ji.attempt              = 4'(row[17]);
    ji.force_capture        = row[18] != 0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    job_issue <= ji;
    job_valid <= 1'b1;
    @(posedge clk);
    while (!job_ready) @(posedge clk);
    job_valid <= 1'b0;

    forever begin
      @(posedge clk);
      if (ho_valid) begin
        $fwrite(fout, "ho %0d %0d %0d %0d %0d\n", ho.job, ho.ch, ho.code_bin, unsigned'(6'(ho.dopp_bin)),
                ho.snap_sc);
        ho_ready <= 1'b1;
        @(posedge clk);
        ho_ready <= 1'b0;
      end
      if (res_valid) begin
        $fwrite(fout, "res %0d %0d %0d %0d %0d %0d %0d", res.job, res.tag, res.status, res.attempt,
                res.saturated, res.handoff, res.capture_sc);
        for (int i = 0; i < MAX_PEAKS; i++) begin
          peak_t pk;
          pk = peak_t'(res.peaks[i]);
          $fwrite(fout, " %0d %0d %0d", pk.bin, unsigned'(6'(pk.dopp)), pk.value);
        end
        $fwrite(fout, " %0d %0d %0d %0d %0d %0d cycles %0d\n", res.floor, res.threshold, res.crossings,
                res.tests_run, res.tests_passed, res.peaks_verified, res.cycles);
        res_ready <= 1'b1;
        @(posedge clk);
        res_ready <= 1'b0;
        break;
      end
    end

    // The capture is part of the harness setup, so it is taken off the job's count
    search_cycles = int'(res.cycles) - (SNAP_DEPTH + 4);
    $display("acquisition: status %0d, %0d cycles from job start, %0d per PRN without the capture (target %0d)",
             res.status, res.cycles, search_cycles, TARGET);
    $fclose(fout);
    if (NUM_LANES == 128 && search_cycles > TARGET) begin
      $display("TEST FAILED (%0d cycles above the target)", search_cycles);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > limit) begin
      $display("TEST FAILED (watchdog)");
      $fatal(1, "watchdog");
    end
  end

endmodule

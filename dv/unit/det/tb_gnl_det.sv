// Detection and FFT against the model, with a stand-in correlator that plays
// hashed noise and a tone into the FFT
module tb_gnl_det
  import gnl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8
);

  localparam int unsigned CODE_CHIPS = 1023;
  localparam int unsigned LANE_W     = $clog2(NUM_LANES);
  localparam int unsigned CODE_BINS  = 2 * CODE_CHIPS;
  localparam int unsigned NUM_FIELDS = 28;
  localparam logic [SC_W-1:0] LATE_SC = SC_W'(40920) * SC_W'(999_999);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT wiring
  logic                job_valid = 1'b0;
  job_issue_t          job_issue = '0;
  logic                job_ready;
  logic                cap_start;
  logic                cap_busy = 1'b0;
  logic                cap_done = 1'b0;
  logic                cap_abort = 1'b0;
  logic [SC_W-1:0]     cap_sc = '0;
  logic                load_valid;
  code_cfg_t           load_code;
  logic                load_done = 1'b0;
  logic                pass_valid;
  acq_pass_t           pass;
  logic                pass_ready;
  logic                pass_done = 1'b0;
  logic                parity_err = 1'b0;
  logic                acq_abort;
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
  logic                res_valid;
  acq_result_t         res;
  logic                res_ready = 1'b0;
  logic                ho_valid;
  handoff_t            ho;
  logic                ho_ready = 1'b0;
  logic                busy;
  logic                ct_valid = 1'b0;
  part_t [FFT_PAR-1:0] ct_pts = '0;
  logic [LANE_W-1:0]   ct_lane = '0;
  logic                ct_first_ms = 1'b0;
  logic                ct_last_ms = 1'b0;
  logic                ct_lane_mask = 1'b0;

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

  // Core millisecond tick, made here as gnl_time makes it in gnl_top
  logic core_tick;

  gnl_tb_core_tick u_core_tick (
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
    .i_cap_abort (cap_abort),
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

  // Job table
  int num_jobs;
  longint fields[$][NUM_FIELDS];
  int tone[$][4][31];
  int cur;
  int captures = 0;
  int job_captures = 0;
  int fout;
  int cycles = 0;

  function automatic logic [31:0] mix_hash(int bin, int m_abs, int n, int seed);
    logic [31:0] h;
    h = 32'(bin) * 32'd2654435761 + 32'(m_abs) * 32'd40503 + 32'(n) * 32'd97 + 32'(seed);
    h = h ^ (h >> 15);
    h = h * 32'd2246822519;
    h = h ^ (h >> 13);
    return h;
  endfunction

  function automatic int clamp10(int v);
    return v > 511 ? 511 : v < -512 ? -512 : v;
  endfunction

  // Capture responder, cap_abort = n cuts off the job's n-th capture and
  // cap_stall = n leaves it busy until the job driver ends it late
  initial begin
    forever begin
      @(posedge clk);
      if (cap_start) begin
        if (cap_busy) $error("capture started while the writer is busy");
        cap_busy <= 1'b1;
        job_captures = job_captures + 1;
        if (fields[cur][25] == longint'(job_captures)) continue;
        repeat (40) @(posedge clk);
        cap_busy <= 1'b0;
        if (fields[cur][19] == longint'(job_captures)) begin
          cap_abort <= 1'b1;
        end else begin
          captures = captures + 1;
          cap_sc   <= SC_W'(40920) * SC_W'(captures * 1000 + 3);
          cap_done <= 1'b1;
        end
        @(posedge clk);
        cap_abort <= 1'b0;
        cap_done  <= 1'b0;
      end
    end
  end

  // Code load responder
  initial begin
    forever begin
      @(posedge clk);
      if (load_valid) begin
        repeat (30) @(posedge clk);
        load_done <= 1'b1;
        @(posedge clk);
        load_done <= 1'b0;
      end
    end
  end

  // Stand-in correlator: one or two queued passes (+PASS_QUEUE), then the millisecond stream.
  // With two it holds as many passes as gnl_acq, at the FFT's full rate.
  acq_pass_t queue_r[2];
  int        queued = 0;
  int        queue_depth = 1;
  int        search_pass = 0;

  assign pass_ready = rst_n && queued < queue_depth;

  logic take_pass = 1'b0;
  logic inject_parity = 1'b0;

  always @(posedge clk) begin
    parity_err <= inject_parity;
    inject_parity = 1'b0;
  end

  always @(posedge clk) begin
    if (pass_valid && pass_ready) begin
      $fwrite(fout, "pass %0d %0d %0d %0d %0d\n", pass.start_bin, pass.nc_ms, pass.snap_ms, pass.resume,
              pass.more_segments);
      // gnl_acq takes start bins below 2 CODE_CHIPS only
      if (int'(pass.start_bin) >= CODE_BINS) $error("pass start bin %0d out of range", pass.start_bin);
    end
  end

  always @(posedge clk) begin
    int count;
    count = queued;
    if (take_pass) begin
      queue_r[0] <= queue_r[1];
      count--;
    end
    if (pass_valid && pass_ready) begin
      queue_r[count] <= pass;
      count++;
    end
    queued <= acq_abort ? 0 : count;
  end

  initial begin
    forever begin
      acq_pass_t p;
      logic aborted;
      @(posedge clk);
      if (queued != 0 && !acq_abort) begin
        p = queue_r[0];
        take_pass <= 1'b1;
        aborted = 1'b0;
        @(posedge clk);
        take_pass <= 1'b0;
        for (int ms = 0; ms < int'(p.nc_ms) && !aborted; ms++) begin
          for (int lane = 0; lane < NUM_LANES && !aborted; lane++) begin
            int bin;
            int gap;
            int m_abs;
            bin = (int'(p.start_bin) + lane) % CODE_BINS;
            gap = (bin - int'(fields[cur][21]) + CODE_BINS) % CODE_BINS;
            m_abs = captures * SNAP_MS + int'(p.snap_ms) + ms;
            if (fields[cur][20] >= 0 && int'(p.pass) == int'(fields[cur][20]) && ms == 1 && lane == 3
                && p.nc_ms == fields[cur][6] && p.snap_ms == 0) begin
              inject_parity = 1'b1;
            end
            for (int c = 0; c < 16 && !aborted; c++) begin
              ct_valid     <= 1'b1;
              ct_lane      <= LANE_W'(lane);
              ct_first_ms  <= ms == 0 && !p.resume;
              ct_last_ms   <= ms == int'(p.nc_ms) - 1 && !p.more_segments;
              ct_lane_mask <= p.last_pass && int'(p.pass) * NUM_LANES + lane >= CODE_BINS;
              for (int j = 0; j < FFT_PAR; j++) begin
                int n;
                int re;
                int im;
                logic [31:0] h;
                n = 4 * c + j;
                if (n < PARTIALS) begin
                  h = mix_hash(bin, m_abs, n, int'(fields[cur][24]));
                  re = int'(h & 63) - 32;
                  im = int'((h >> 6) & 63) - 32;
                  if (gap == 0) begin
                    re += tone[cur][0][n];
                    im += tone[cur][1][n];
                  end else if (gap == 1 || gap == CODE_BINS - 1) begin
                    re += tone[cur][2][n];
                    im += tone[cur][3][n];
                  end
                  ct_pts[j].i <= PART_W'(clamp10(re));
                  ct_pts[j].q <= PART_W'(clamp10(im));
                end else begin
                  ct_pts[j].i <= PART_W'($urandom);
                  ct_pts[j].q <= PART_W'($urandom);
                end
              end
              @(posedge clk);
              if (acq_abort) aborted = 1'b1;
            end
          end
          ct_valid <= 1'b0;
          repeat (2) @(posedge clk);
        end
        ct_valid <= 1'b0;
        if (!aborted) begin
          pass_done <= 1'b1;
          @(posedge clk);
          pass_done <= 1'b0;
        end
      end
    end
  end

  // Cycles of the current job's acceptance, last capture start, first abort and record
  longint mon_cycle = 0;
  longint accept_cycle = 0;
  longint start_cycle = 0;
  longint abort_cycle = -1;
  longint res_cycle = -1;
  bit     job_open = 0;

  always @(posedge clk) begin
    mon_cycle++;
    if (res_valid && !job_open) $error("record with no job open");
    if (job_valid && job_ready) begin
      accept_cycle = mon_cycle;
      abort_cycle  = -1;
      res_cycle    = -1;
      job_open     = 1;
    end
    if (cap_start) start_cycle = mon_cycle;
    if (acq_abort && abort_cycle < 0) abort_cycle = mon_cycle;
    if (res_valid && res_cycle < 0) res_cycle = mon_cycle;
    if (res_valid && res_ready) job_open = 0;
  end

  // End of an abandoned capture, a done (1) or an abort (2) some cycles after its job's record
  int late_pending = 0;

  task automatic end_late(int delay, int how);
    late_pending++;
    repeat (delay) @(posedge clk);
    cap_busy  <= 1'b0;
    cap_sc    <= LATE_SC;
    cap_done  <= how == 1;
    cap_abort <= how == 2;
    @(posedge clk);
    cap_done  <= 1'b0;
    cap_abort <= 1'b0;
    late_pending--;
  endtask

  // Job driver and record capture
  initial begin
    int fin;
    int code;
    if (!$value$plusargs("PASS_QUEUE=%d", queue_depth)) queue_depth = 1;
    if (queue_depth < 1 || queue_depth > 2) $fatal(1, "PASS_QUEUE must be 1 or 2");
    fin = $fopen("det_jobs.txt", "r");
    if (fin == 0) $fatal(1, "det_jobs.txt missing");
    fout = $fopen("det_out.txt", "w");
    code = $fscanf(fin, "%d", num_jobs);
    for (int j = 0; j < num_jobs; j++) begin
      longint row[NUM_FIELDS];
      int t[4][31];
      for (int f = 0; f < NUM_FIELDS; f++) code = $fscanf(fin, "%d", row[f]);
      for (int a = 0; a < 4; a++) for (int n = 0; n < 31; n++) code = $fscanf(fin, "%d", t[a][n]);
      fields.push_back(row);
      tone.push_back(t);
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (cur = 0; cur < num_jobs; cur++) begin
      job_issue_t ji;
      ji = '0;
      ji.index                 = JOB_W'(fields[cur][0]);
      ji.job.kind              = job_kind_e'(fields[cur][1]);
      ji.job.tag               = TAG_W'(fields[cur][2]);
      ji.job.centre_rate       = RATE_W'(fields[cur][3]);
      ji.job.start_bin         = BIN_W'(fields[cur][4]);
      ji.job.bin_count         = BIN_W'(fields[cur][5]);
      ji.job.nc_ms             = 7'(fields[cur][6]);
      ji.job.a_tests           = 3'(fields[cur][7]);
      ji.job.b_needed          = 3'(fields[cur][8]);
      ji.job.v_ms              = 5'(fields[cur][9]);
      ji.job.verify_peaks      = 3'(fields[cur][10]);
      ji.job.alpha             = 16'(fields[cur][11]);
      ji.job.search_thresh_en  = fields[cur][12] != 0;
      ji.job.new_capture       = fields[cur][13] != 0;
      ji.job.handoff_en        = fields[cur][14] != 0;
      ji.job.handoff_ch        = CH_W'(fields[cur][15]);
      ji.job.attempts          = 4'(fields[cur][16]);
      ji.attempt               = 4'(fields[cur][17]);
      ji.force_capture         = fields[cur][18] != 0;
      job_captures = 0;
      if (fields[cur][25] < 0) cap_busy <= 1'b1;
      job_issue <= ji;
      job_valid <= 1'b1;
      @(posedge clk);
      while (!job_ready) @(posedge clk);
      job_valid <= 1'b0;

      // Hold the engine a little before taking each record
      forever begin
        @(posedge clk);
        if (ho_valid) begin
          repeat (3) @(posedge clk);
          $fwrite(fout, "ho %0d %0d %0d %0d %0d\n", ho.job, ho.ch, ho.code_bin, unsigned'(6'(ho.dopp_bin)),
                  ho.snap_sc);
          ho_ready <= 1'b1;
          @(posedge clk);
          ho_ready <= 1'b0;
        end
        if (res_valid) begin
          repeat (5) @(posedge clk);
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
          if (fields[cur][25] != 0) begin
            longint from;
            from = fields[cur][25] < 0 ? accept_cycle : start_cycle;
            $fwrite(fout, "timeout %0d %0d\n", abort_cycle - from, res_cycle - from);
            fork
              end_late(int'(fields[cur][27]), int'(fields[cur][26]));
            join_none
          end
          break;
        end
      end
      repeat (20) @(posedge clk);
      if (!dfft_idle) $error("FFT not idle after job %0d", cur);
    end

    // Late ends of abandoned captures must leave the engine idle, with no record
    while (late_pending != 0) @(posedge clk);
    repeat (200) @(posedge clk);
    if (busy || cap_start) $error("engine not idle after the last job");
    $fclose(fout);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  int watchdog = 400000;
  initial void'($value$plusargs("WATCHDOG=%d", watchdog));

  always @(posedge clk) begin
    cycles++;
    if (cycles > watchdog) begin
      $display("TEST FAILED (watchdog)");
      $fatal(1, "watchdog");
    end
  end

endmodule

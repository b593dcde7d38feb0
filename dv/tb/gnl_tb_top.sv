// Top-level testbench of the Gunnel-GNSS baseband
`timescale 1ps / 1ps

module gnl_tb_top #(
  parameter int unsigned NUM_LANES      = 8,
  parameter int unsigned NUM_L1_CH      = 2,
  parameter int unsigned NUM_L5_CH      = 1,
  parameter bit          EN_L5          = 1'b1,
  parameter bit          EN_MPMON       = 1'b1,
  parameter int unsigned CODE_CHIPS     = 1023,
  parameter int unsigned JOB_DEPTH      = 8,
  parameter int unsigned CORE_MS_CYCLES = gnl_pkg::CORE_MS_CYCLES
);
  import gnl_pkg::*;
  import gnl_tb_pkg::*;

  localparam int unsigned CORE_PERIOD_PS = 2036;

  // Clocks
  logic        core_clk = 1'b0;
  logic        sample_clk = 1'b0;
  bit          core_clk_hold = 0;
  bit          sample_clk_hold = 0;
  int unsigned sample_div = 12;
  int unsigned sample_skew_ps = 7;
  int unsigned sample_phase_ps = 613;
  longint      core_cycles = 0;
  longint      sample_cycles = 0;

  initial begin
    forever begin
      #(CORE_PERIOD_PS / 2);
      if (!core_clk_hold || core_clk) core_clk = !core_clk;
    end
  end

  // The sample clock is a little slower than its ratio, so its phase against
  // the core clock drifts through every value during a test.
  initial begin
    int unsigned period;
    void'($value$plusargs("SAMPLE_DIV=%d", sample_div));
    void'($value$plusargs("SAMPLE_SKEW_PS=%d", sample_skew_ps));
    void'($value$plusargs("SAMPLE_PHASE_PS=%d", sample_phase_ps));
    if (sample_div < MIN_SAMPLE_GAP) begin
      tb_fail($sformatf("SAMPLE_DIV %0d is below the minimum gap", sample_div));
      sample_div = MIN_SAMPLE_GAP;
    end
    period = sample_div * CORE_PERIOD_PS + sample_skew_ps;
    #(sample_phase_ps);
    forever begin
      #(period / 2);
      if (!sample_clk_hold) sample_clk = 1'b1;
      #(period - period / 2) sample_clk = 1'b0;
    end
  end

  always @(posedge core_clk) core_cycles++;
  always @(posedge sample_clk) sample_cycles++;

  // Resets, asserted from time zero
  logic core_rst_n = 1'b0;
  logic sample_rst_n = 1'b0;

  // Host side
  gnl_tb_axil_if axil (
    .clk  (core_clk),
    .rst_n(core_rst_n)
  );

  gnl_tb_axi_if axi (
    .clk  (core_clk),
    .rst_n(core_rst_n)
  );

  gnl_tb_axi_mem u_mem (.axi(axi));

  // Front ends
  logic [ADC_W-1:0] l1_i;
  logic [ADC_W-1:0] l1_q;
  logic [ADC_W-1:0] l5_i;
  logic [ADC_W-1:0] l5_q;
  logic             time_mark;
  logic [AGC_W-1:0] agc_l1;
  logic [AGC_W-1:0] agc_l5;
  logic             irq;
  logic             pps;

  gnl_tb_adc #(
    .AGC_W(AGC_W)
  ) u_adc (
    .i_clk      (sample_clk),
    .i_agc_l1   (agc_l1),
    .i_agc_l5   (agc_l5),
    .o_l1_i     (l1_i),
    .o_l1_q     (l1_q),
    .o_l5_i     (l5_i),
    .o_l5_q     (l5_q),
    .o_time_mark(time_mark)
  );

  gnl_top #(
    .NUM_LANES     (NUM_LANES),
    .NUM_L1_CH     (NUM_L1_CH),
    .NUM_L5_CH     (NUM_L5_CH),
    .EN_L5         (EN_L5),
    .EN_MPMON      (EN_MPMON),
    .CODE_CHIPS    (CODE_CHIPS),
    .JOB_DEPTH     (JOB_DEPTH),
    .CORE_MS_CYCLES(CORE_MS_CYCLES)
  ) u_dut (
    .i_sample_clk    (sample_clk),
    .i_sample_rst_n  (sample_rst_n),
    .i_l1_i          (l1_i),
    .i_l1_q          (l1_q),
    .i_l5_i          (l5_i),
    .i_l5_q          (l5_q),
    .i_time_mark     (time_mark),
    .o_agc_l1        (agc_l1),
    .o_agc_l5        (agc_l5),
    .i_core_clk      (core_clk),
    .i_core_rst_n    (core_rst_n),
    .i_s_axil_awaddr (axil.awaddr),
    .i_s_axil_awprot (axil.awprot),
    .i_s_axil_awvalid(axil.awvalid),
    .o_s_axil_awready(axil.awready),
    .i_s_axil_wdata  (axil.wdata),
    .i_s_axil_wstrb  (axil.wstrb),
    .i_s_axil_wvalid (axil.wvalid),
    .o_s_axil_wready (axil.wready),
    .o_s_axil_bresp  (axil.bresp),
    .o_s_axil_bvalid (axil.bvalid),
    .i_s_axil_bready (axil.bready),
    .i_s_axil_araddr (axil.araddr),
    .i_s_axil_arprot (axil.arprot),
    .i_s_axil_arvalid(axil.arvalid),
    .o_s_axil_arready(axil.arready),
    .o_s_axil_rdata  (axil.rdata),
    .o_s_axil_rresp  (axil.rresp),
    .o_s_axil_rvalid (axil.rvalid),
    .i_s_axil_rready (axil.rready),
    .o_m_axi_awid    (axi.awid),
    .o_m_axi_awaddr  (axi.awaddr),
    .o_m_axi_awlen   (axi.awlen),
    .o_m_axi_awsize  (axi.awsize),
    .o_m_axi_awburst (axi.awburst),
    .o_m_axi_awcache (axi.awcache),
    .o_m_axi_awprot  (axi.awprot),
    .o_m_axi_awvalid (axi.awvalid),
    .i_m_axi_awready (axi.awready),
    .o_m_axi_wdata   (axi.wdata),
    .o_m_axi_wstrb   (axi.wstrb),
    .o_m_axi_wlast   (axi.wlast),
    .o_m_axi_wvalid  (axi.wvalid),
    .i_m_axi_wready  (axi.wready),
    .i_m_axi_bid     (axi.bid),
    .i_m_axi_bresp   (axi.bresp),
    .i_m_axi_bvalid  (axi.bvalid),
    .o_m_axi_bready  (axi.bready),
    .o_irq           (irq),
    .o_pps           (pps)
  );

  // Cover points
  gnl_tb_cover u_cover (
    .i_clk         (core_clk),
    .i_rst_n       (core_rst_n),
    .i_sample_rst_n(sample_rst_n),
    .i_refuse_set  (u_dut.u_time.u_regs.refuse_set),
    .i_ring_stopped(u_dut.u_time.u_rec.stopped_r),
    .i_cap_busy    (u_dut.cap_busy),
    .i_smp_valid   (u_dut.fe_valid),
    .i_smp_tmark   (u_dut.fe_tmark),
    .i_sc          (u_dut.sc),
    .i_awvalid     (axi.awvalid),
    .i_awready     (axi.awready),
    .i_wvalid      (axi.wvalid),
    .i_wready      (axi.wready),
    .i_wlast       (axi.wlast),
    .i_bvalid      (axi.bvalid),
    .i_bready      (axi.bready),
    .i_axil_awvalid(axil.awvalid),
    .i_axil_wvalid (axil.wvalid),
    .i_axil_arvalid(axil.arvalid),
    .i_axil_awaddr (axil.awaddr),
    .i_axil_araddr (axil.araddr)
  );

  // Watchdog
  longint max_cycles = 2_000_000;

  initial void'($value$plusargs("MAX_CYCLES=%d", max_cycles));

  always @(posedge core_clk) begin
    if (core_cycles > max_cycles) begin
      $display("ERROR: watchdog expired after %0d core cycles", core_cycles);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // Traces of the nets between units
  bit trace = 0;
  bit trace_path = 0;
  bit trace_track = 0;
  bit trace_pairs = 0;
  int trk_fd = 0;
  int fe_fd = 0;
  int imit_fd = 0;
  int imit_l5_fd = 0;
  int cap_fd = 0;
  int acq_fd = 0;
  int l1_pair_fd = 0;
  int l5_pair_fd = 0;
  int mark_fd = 0;
  int snap_fd = 0;

  // Mode 1 traces everything, 2 the acquisition nets, 3 the tracking nets,
  // 4 both of those and 5 the tracking nets without the pairs
  function automatic void open_traces(int mode = 1);
    trace       = mode != 3 && mode != 5;
    trace_path  = mode == 1;
    trace_track = mode >= 3;
    trace_pairs = mode != 5;
    if (trace_track) begin
      trk_fd = $fopen("trace_track.txt", "w");
      if (trace_pairs) begin
        l1_pair_fd = $fopen("trace_l1_pairs.txt", "w");
        l5_pair_fd = $fopen("trace_l5_pairs.txt", "w");
      end
    end
    if (!trace) return;
    if (trace_track) begin
      acq_fd = $fopen("trace_acq.txt", "w");
      return;
    end
    fe_fd      = $fopen("trace_fe.txt", "w");
    imit_fd    = $fopen("trace_imit_l1.txt", "w");
    imit_l5_fd = $fopen("trace_imit_l5.txt", "w");
    cap_fd     = $fopen("trace_capture.txt", "w");
    acq_fd     = $fopen("trace_acq.txt", "w");
    l1_pair_fd = $fopen("trace_l1_pairs.txt", "w");
    l5_pair_fd = $fopen("trace_l5_pairs.txt", "w");
    mark_fd    = $fopen("trace_marks.txt", "w");
    snap_fd    = $fopen("trace_snap.txt", "w");
  endfunction

  function automatic void close_traces();
    if (trace_track) begin
      trace_track = 0;
      $fwrite(trk_fd, "E %0d %0d\n", u_dut.sc, core_cycles);
      $fclose(trk_fd);
      if (trace_pairs) begin
        $fclose(l1_pair_fd);
        $fclose(l5_pair_fd);
      end
      if (trace) begin
        trace = 0;
        $fclose(acq_fd);
      end
      return;
    end
    trace = 0;
    $fclose(fe_fd);
    $fclose(imit_fd);
    $fclose(imit_l5_fd);
    $fclose(cap_fd);
    $fclose(acq_fd);
    $fclose(l1_pair_fd);
    $fclose(l5_pair_fd);
    $fclose(mark_fd);
    $fclose(snap_fd);
  endfunction

  // gnl_imit sees every popped sample, so its output strobes count SC
  longint imit_count[NUM_BANDS];

  always @(posedge core_clk) begin
    iq_t fe_l1;
    iq_t fe_l5;
    iq_t imit_l1;
    iq_t imit_l5;
    fe_l1   = u_dut.fe_l1;
    fe_l5   = u_dut.fe_l5;
    imit_l1 = u_dut.imit_smp[BAND_L1];
    imit_l5 = u_dut.imit_smp[BAND_L5];
    if (!core_rst_n) begin
      imit_count = '{default: 0};
    end
    if (trace && trace_path && core_rst_n) begin
      if (u_dut.imit_valid[BAND_L5]) begin
        $fwrite(imit_l5_fd, "%0d %0d %0d %0d\n", imit_count[BAND_L5], int'(imit_l5.i), int'(imit_l5.q),
                u_dut.imit_blank[BAND_L5]);
      end
      if (u_dut.cap_done || u_dut.cap_abort) begin
        $fwrite(cap_fd, "%s %0d\n", u_dut.cap_done ? "done" : "abort", u_dut.cap_sc);
      end
      if (u_dut.fe_valid) begin
        $fwrite(fe_fd, "%0d %0d %0d %0d %0d %0d\n", u_dut.sc, int'(fe_l1.i), int'(fe_l1.q), int'(fe_l5.i),
                int'(fe_l5.q), u_dut.fe_tmark);
        if (u_dut.fe_tmark) $fwrite(mark_fd, "%0d\n", u_dut.sc);
      end
      if (u_dut.imit_valid[BAND_L1]) begin
        $fwrite(imit_fd, "%0d %0d %0d %0d\n", imit_count[BAND_L1], int'(imit_l1.i), int'(imit_l1.q),
                u_dut.imit_blank[BAND_L1]);
      end
      if (u_dut.l1_pair_valid) $fwrite(l1_pair_fd, "%0d %h\n", u_dut.l1_pair_sc, u_dut.l1_pair);
      if (u_dut.l5_pair_valid) $fwrite(l5_pair_fd, "%0d %h\n", u_dut.l5_pair_sc, u_dut.l5_pair);
      if (u_dut.snap_we) $fwrite(snap_fd, "%0d %h\n", u_dut.snap_addr, u_dut.snap_wdata);
    end
    if (trace && core_rst_n) trace_acq();
    if (core_rst_n) begin
      for (int band = 0; band < NUM_BANDS; band++) begin
        if (u_dut.imit_valid[band]) imit_count[band]++;
      end
    end
  end

  // Acquisition nets: code loads, passes, corner-turn beats and job outcomes
  function automatic void trace_acq();
    acq_pass_t pass;
    part_t     point;
    pass = u_dut.pass;
    if (u_dut.snap_we) $fwrite(acq_fd, "snap %0d %h\n", u_dut.snap_addr, u_dut.snap_wdata);
    if (u_dut.cap_done || u_dut.cap_abort) begin
      $fwrite(acq_fd, "%s %0d %0d\n", u_dut.cap_done ? "cap_done" : "cap_abort", u_dut.cap_sc, core_cycles);
    end
    if (u_dut.cbuf_we) $fwrite(acq_fd, "cb %0d %0d\n", u_dut.cbuf_addr, u_dut.cbuf_chip);
    if (u_dut.load_done) $fwrite(acq_fd, "load_done\n");
    if (u_dut.cap_start) $fwrite(acq_fd, "cap_start %0d\n", core_cycles);
    if (u_dut.pass_valid && u_dut.pass_ready && !u_dut.acq_abort) begin
      $fwrite(acq_fd, "pass %0d %0d %0d %0d %0d %0d %0d\n", pass.start_bin, pass.nc_ms, pass.snap_ms,
              longint'(pass.centre_rate), pass.last_pass, pass.pass, core_cycles);
    end
    if (u_dut.ct_valid) begin
      $fwrite(acq_fd, "ct %0d %0d %0d %0d", u_dut.ct_lane, u_dut.ct_first_ms, u_dut.ct_last_ms, u_dut.ct_lane_mask);
      for (int k = 0; k < FFT_PAR; k++) begin
        point = u_dut.ct_pts[k];
        $fwrite(acq_fd, " %0d %0d", int'(point.i), int'(point.q));
      end
      $fwrite(acq_fd, "\n");
    end
    if (u_dut.pass_done) $fwrite(acq_fd, "pass_done %0d\n", core_cycles);
    if (u_dut.parity_err) $fwrite(acq_fd, "parity_err %0d\n", core_cycles);
    if (u_dut.acq_abort) $fwrite(acq_fd, "abort %0d\n", core_cycles);
    if (u_dut.res_valid && u_dut.res_ready) $fwrite(acq_fd, "res %h\n", u_dut.res);
    if (u_dut.job_valid && u_dut.job_ready) $fwrite(acq_fd, "job %h\n", u_dut.job);
  endfunction

  // Tracking nets: the pairs, every commit gnl_trk takes, every dump gnl_loop
  // takes, every rate update it hands back with its generation, and the
  // hand-offs and starts between gnl_det, gnl_loop and gnl_time
  always @(posedge core_clk) begin
    dump_t                   dump;
    nco_upd_t                upd;
    trk_cmt_t                cmt;
    start_req_t              start;
    handoff_t                handoff;
    logic signed [TAP_W-1:0] tap;
    logic [TAP_OFF_W-1:0]    offset;
    dump    = u_dut.dump;
    upd     = u_dut.upd;
    cmt     = u_dut.cmt;
    start   = u_dut.start;
    handoff = u_dut.ho;
    if (trace_track && core_rst_n) begin
      if (u_dut.cmt_valid && u_dut.cmt_ready) begin
        $fwrite(trk_fd, "C %0d %0d %0d %0d %0d %0d %0d %0d %0d", cmt.kind, cmt.ch, cmt.gen, cmt.start_sc,
                cmt.nco.carr_rate, cmt.nco.code_rate, cmt.nco.carr_phase, cmt.nco.code_frac, cmt.cfg.code_len);
        for (int k = 0; k < NUM_TAPS; k++) begin
          offset = cmt.cfg.tap_off[k];
          $fwrite(trk_fd, " %0d", offset);
        end
        $fwrite(trk_fd, " %0d %0d %0d\n", u_dut.sc, core_cycles, cmt.cfg.sig);
      end
      if (u_dut.ho_valid && u_dut.ho_ready) begin
        $fwrite(trk_fd, "H %0d %0d %0d %0d %0d %0d %0d %0d\n", handoff.job, handoff.ch, handoff.code_bin,
                handoff.dopp_bin, handoff.centre_rate, handoff.snap_sc, u_dut.sc, core_cycles);
      end
      if (u_dut.start_valid && u_dut.start_ready) begin
        $fwrite(trk_fd, "S %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", start.job, start.ch, start.gen,
                start.nco.carr_rate, start.nco.code_rate, start.nco.carr_phase, start.nco.code_frac, start.start_sc,
                start.refused, u_dut.sc, core_cycles);
      end
      if (trace_pairs && u_dut.l1_pair_valid) $fwrite(l1_pair_fd, "%0d %h\n", u_dut.l1_pair_sc, u_dut.l1_pair);
      if (trace_pairs && u_dut.l5_pair_valid) $fwrite(l5_pair_fd, "%0d %h\n", u_dut.l5_pair_sc, u_dut.l5_pair);
      if (u_dut.dump_valid && u_dut.dump_ready) begin
        $fwrite(trk_fd, "D %0d %0d %0d %0d %0d %0d %0d", dump.ch, dump.gen, dump.band, dump.partial, dump.sc,
                dump.ms_count, dump.carr_phase);
        for (int k = 0; k < NUM_TAPS; k++) begin
          tap = dump.tap_i[k];
          $fwrite(trk_fd, " %0d", tap);
        end
        for (int k = 0; k < NUM_TAPS; k++) begin
          tap = dump.tap_q[k];
          $fwrite(trk_fd, " %0d", tap);
        end
        $fwrite(trk_fd, " %0d %0d %0d %0d %0d %0d\n", core_cycles, dump.sig, dump.quarter, dump.jump, dump.jump_dir,
                dump.sec_count);
      end
      if (u_dut.upd_valid && u_dut.upd_ready) begin
        $fwrite(trk_fd, "U %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", upd.ch, upd.gen, upd.carr_rate, upd.code_rate,
                core_cycles, upd.jump, upd.jump_dir, upd.sec_known, upd.sec_offset);
      end
    end
  end

  // SC of the first sample file entry, found as the first non-zero pop once
  // the file runs. Generators make that entry non-zero.
  longint file_sc = -1;

  always @(posedge core_clk) begin
    iq_t fe_l1;
    iq_t fe_l5;
    int  fd;
    fe_l1 = u_dut.fe_l1;
    fe_l5 = u_dut.fe_l5;
    if (file_sc < 0 && core_rst_n && u_adc.index > 0 && u_dut.fe_valid === 1'b1
        && (fe_l1 != '0 || fe_l5 != '0)) begin
      file_sc = longint'(u_dut.sc);
      fd = $fopen("file_sc.txt", "w");
      $fwrite(fd, "%0d\n", file_sc);
      $fclose(fd);
    end
  end

  // SC counts every popped sample and restarts only with a core reset
  longint last_sc = -1;

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      last_sc = -1;
    end else if (u_dut.fe_valid === 1'b1) begin
      if (last_sc >= 0 && longint'(u_dut.sc) != last_sc + 1) begin
        tb_fail($sformatf("SC %0d popped after %0d", u_dut.sc, last_sc));
      end
      last_sc = longint'(u_dut.sc);
    end
  end

  // Pop log: every popped sample as gnl_fe presents it, the ADC model's
  // sample count at the pop, and each reset of either domain
  int pop_fd = 0;
  bit pop_core_reset = 0;
  bit resume_pending = 0;

  always @(posedge core_clk) begin
    iq_t fe_l1;
    iq_t fe_l5;
    fe_l1 = u_dut.fe_l1;
    fe_l5 = u_dut.fe_l5;
    if (pop_fd != 0 && !core_rst_n && !pop_core_reset) $fwrite(pop_fd, "C %0d\n", u_adc.index);
    pop_core_reset = !core_rst_n;
    if (pop_fd != 0 && core_rst_n && u_dut.fe_valid === 1'b1) begin
      $fwrite(pop_fd, "P %0d %0d %0d %0d %0d %0d %0d\n", u_dut.sc, int'(fe_l1.i), int'(fe_l1.q), int'(fe_l5.i),
              int'(fe_l5.q), u_dut.fe_tmark, u_adc.index);
    end
    if (core_rst_n && u_dut.fe_valid === 1'b1 && resume_pending) begin
      if (trace) $fwrite(acq_fd, "resume %0d %0d\n", core_cycles, u_dut.sc);
      resume_pending = 0;
    end
  end

  // Record collection
  gnl_record_monitor monitor;

  always @(posedge core_clk) begin
    if (monitor != null) begin
      while (u_mem.completed.size() > 0) monitor.take(u_mem.completed.pop_front());
    end
  end

  // Reset control. Each task returns just after the edge where its reset is
  // released, so an access driven next lands in the first cycle out of reset.
  task automatic reset_all(int unsigned core_hold = 40);
    core_rst_n   = 1'b0;
    sample_rst_n = 1'b0;

    // Assertions start at the second edge of each clock. The reset
    // synchronizers clear only at the first edge that samples the reset low,
    // so until then every unit shows its power-up contents, which are random
    // under +verilator+rand+reset+2.
    $assertoff;
    fork
      begin
        fork
          repeat (2) @(posedge core_clk);
          repeat (2) @(posedge sample_clk);
        join
        $asserton;
      end
    join_none

    repeat (core_hold) @(posedge core_clk);
    repeat (4) @(posedge sample_clk);
    @(posedge sample_clk);
    sample_rst_n <= 1'b1;
    @(posedge core_clk);
    core_rst_n <= 1'b1;
  endtask

  task automatic reset_core(int unsigned hold);
    @(posedge core_clk);
    core_rst_n <= 1'b0;
    repeat (hold) @(posedge core_clk);
    core_rst_n <= 1'b1;
  endtask

  // The acquisition trace gets the core cycle of each sample reset and of the
  // first pop after it
  function automatic void note_sample_reset();
    if (trace) $fwrite(acq_fd, "sample_reset %0d\n", core_cycles);
    resume_pending = 1;
  endfunction

  task automatic reset_sample(int unsigned hold);
    @(posedge sample_clk);
    sample_rst_n <= 1'b0;
    note_sample_reset();
    repeat (hold) @(posedge sample_clk);
    sample_rst_n <= 1'b1;
  endtask

  // Sample reset with the core clock stopped from pre sample edges before it
  // until post edges after it. The ADC model's count at the assertion and at
  // the release goes to the pop log.
  task automatic reset_sample_stalled(int unsigned pre, int unsigned hold, int unsigned post);
    @(posedge sample_clk);
    core_clk_hold = 1;
    repeat (pre) @(posedge sample_clk);
    sample_rst_n <= 1'b0;
    note_sample_reset();
    #1;
    if (pop_fd != 0) $fwrite(pop_fd, "SA %0d\n", u_adc.index);
    repeat (hold) @(posedge sample_clk);
    sample_rst_n <= 1'b1;
    #1;
    if (pop_fd != 0) $fwrite(pop_fd, "SR %0d\n", u_adc.index);
    repeat (post) @(posedge sample_clk);
    core_clk_hold = 0;
    @(posedge core_clk);
  endtask

  // Core reset with the sample clock stopped from pre sample periods before
  // it until post periods after it. The task returns at the release, so the
  // next access lands in the first cycle out of reset while the sample clock
  // is still stopped.
  task automatic reset_core_stalled(int unsigned pre, int unsigned hold, int unsigned post);
    @(posedge sample_clk);
    #1;
    sample_clk_hold = 1;
    repeat (pre * sample_div) @(posedge core_clk);
    core_rst_n <= 1'b0;
    repeat (hold) @(posedge core_clk);
    core_rst_n <= 1'b1;
    fork
      begin
        repeat (post * sample_div) @(posedge core_clk);
        sample_clk_hold = 0;
      end
    join_none
  endtask

  task automatic wait_core(longint cycles);
    repeat (cycles) @(posedge core_clk);
  endtask

  // Tests
  gnl_axil_host host;
  gnl_regmap    regmap;
  string        test_name = "top_smoke";

  `include "gnl_tb_tests.svh"

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    regmap = new();
    host   = new(axil);
    host.map = regmap;
    host.idle();
    if ($test$plusargs("TRACE")) open_traces(1);
    run_test(test_name);
    if (trace) close_traces();
    if (monitor != null) monitor.close_log();
    if (pop_fd != 0) $fclose(pop_fd);
    tb_finish(test_name);
    $finish;
  end

endmodule

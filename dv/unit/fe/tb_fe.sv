// gnl_fe stimulus and logging; fe_model.py holds the expected values
`timescale 1ps / 1ps
module tb_fe
  import gnl_pkg::*;
#(
    parameter bit EN_L5 = 1'b1
);

  // Knobs
  int unsigned                     core_period = 2036;
  int unsigned                     sample_period = 6900;
  int unsigned                     samples = 60000;
  int unsigned                     seed = 1;
  int unsigned                     dc_shift = 6;
  int unsigned                     agc_en = 1;
  int unsigned                     agc_manual = 100;
  int unsigned                     agc_win_log2 = 8;
  int unsigned                     agc_target = 200;
  int unsigned                     agc_step = 3;
  int unsigned                     blank_limit = 128;
  int unsigned                     blank_limit_l5 = 128;
  int unsigned                     edge_blank = 0;
  int unsigned                     stuck_win_log2 = 10;
  int unsigned                     blank_pct = 10;
  int unsigned                     storm_every = 0;
  int unsigned                     core_reset_at = 0;
  int unsigned                     sample_reset_at = 0;
  int unsigned                     stuck_mask = 8'h04;
  int unsigned                     mark_every = 777;
  int unsigned                     pulse_period = 0;
  int unsigned                     pulse_length = 41;
  int unsigned                     pulse_code = 7;
  int unsigned                     spread = 0;
  int unsigned                     blank_thresh = 0;
  int unsigned                     blank_holdoff = 4;
  int unsigned                     pin_mask = 0;
  int                              pin_code = 7;
  int                              pin_code_l5 = 7;
  int unsigned                     step_at = 0;
  int                              step_size = 0;
  int                              dc_offset[4] = '{1, -1, 0, 2};

  logic                            sample_clk = 1'b0;
  logic                            core_clk = 1'b0;
  logic                            sample_rst_n = 1'b0;
  logic                            core_rst_n = 1'b0;
  adc_iq_t                         l1 = '0;
  adc_iq_t                         l5 = '0;
  logic                            mark = 1'b0;
  logic            [    AGC_W-1:0] agc_l1;
  logic            [    AGC_W-1:0] agc_l5;
  fe_band_cfg_t    [NUM_BANDS-1:0] cfg;
  fe_band_status_t [NUM_BANDS-1:0] status;
  fe_evt_t                         evt;
  logic                            smp_valid;
  iq_t                             smp_l1;
  iq_t                             smp_l5;
  logic            [     SC_W-1:0] sc;
  logic                            smp_tmark;
  logic            [NUM_BANDS-1:0] blank_valid;
  logic            [NUM_BANDS-1:0] blank;

  gnl_fe #(
      .EN_L5(EN_L5)
  ) u_dut (
      .i_sample_clk  (sample_clk),
      .i_sample_rst_n(sample_rst_n),
      .i_l1          (l1),
      .i_l5          (l5),
      .i_time_mark   (mark),
      .o_agc_l1      (agc_l1),
      .o_agc_l5      (agc_l5),
      .i_clk         (core_clk),
      .i_rst_n       (core_rst_n),
      .i_cfg         (cfg),
      .o_status      (status),
      .o_evt         (evt),
      .o_smp_valid   (smp_valid),
      .o_smp_l1      (smp_l1),
      .o_smp_l5      (smp_l5),
      .o_sc          (sc),
      .o_smp_tmark   (smp_tmark),
      .i_blank_valid (blank_valid),
      .i_blank       (blank)
  );

  int fd_adc, fd_push, fd_pop, fd_out, fd_status, fd_evt;

  initial begin
    void'($value$plusargs("core_period=%d", core_period));
    void'($value$plusargs("sample_period=%d", sample_period));
    void'($value$plusargs("samples=%d", samples));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("dc_shift=%d", dc_shift));
    void'($value$plusargs("agc_en=%d", agc_en));
    void'($value$plusargs("agc_manual=%d", agc_manual));
    void'($value$plusargs("agc_win_log2=%d", agc_win_log2));
    void'($value$plusargs("agc_target=%d", agc_target));
    void'($value$plusargs("agc_step=%d", agc_step));
    void'($value$plusargs("blank_limit=%d", blank_limit));
    blank_limit_l5 = blank_limit;
    void'($value$plusargs("blank_limit_l5=%d", blank_limit_l5));
    void'($value$plusargs("edge_blank=%d", edge_blank));
    void'($value$plusargs("stuck_win_log2=%d", stuck_win_log2));
    void'($value$plusargs("blank_pct=%d", blank_pct));
    void'($value$plusargs("storm_every=%d", storm_every));
    void'($value$plusargs("core_reset_at=%d", core_reset_at));
    void'($value$plusargs("sample_reset_at=%d", sample_reset_at));
    void'($value$plusargs("stuck_mask=%d", stuck_mask));
    void'($value$plusargs("mark_every=%d", mark_every));
    void'($value$plusargs("pulse_period=%d", pulse_period));
    void'($value$plusargs("pulse_length=%d", pulse_length));
    void'($value$plusargs("pulse_code=%d", pulse_code));
    void'($value$plusargs("spread=%d", spread));
    void'($value$plusargs("blank_thresh=%d", blank_thresh));
    void'($value$plusargs("blank_holdoff=%d", blank_holdoff));
    void'($value$plusargs("pin_mask=%d", pin_mask));
    void'($value$plusargs("pin_code=%d", pin_code));
    pin_code_l5 = pin_code;
    void'($value$plusargs("pin_code_l5=%d", pin_code_l5));
    void'($value$plusargs("step_at=%d", step_at));
    void'($value$plusargs("step_size=%d", step_size));
    process::self().srandom(seed);
    for (int band = 0; band < NUM_BANDS; band++) begin
      cfg[band] = '0;
      cfg[band].dc_shift = 4'(dc_shift + band);
      cfg[band].agc_en = agc_en[0];
      cfg[band].agc_manual = AGC_W'(agc_manual + band);
      cfg[band].agc_win_log2 = 4'(agc_win_log2);
      cfg[band].agc_target = HIST_W'(agc_target);
      cfg[band].agc_step = 3'(agc_step);
      cfg[band].agc_blank_limit = 8'(band == 0 ? blank_limit : blank_limit_l5);
      cfg[band].stuck_win_log2 = 4'(stuck_win_log2 - band);
    end
    fd_adc = $fopen("adc.txt", "w");
    fd_push = $fopen("push.txt", "w");
    fd_pop = $fopen("pop.txt", "w");
    fd_out = $fopen("out.txt", "w");
    fd_status = $fopen("status.txt", "w");
    fd_evt = $fopen("evt.txt", "w");
    $fdisplay(fd_evt, "cfg %0d %0d %0d %0d %0d %0d %0d %0d %0d", dc_shift, agc_en, agc_manual,
              agc_win_log2, agc_target, agc_step, blank_limit, stuck_win_log2, EN_L5);
    if (blank_thresh != 0) $fdisplay(fd_evt, "blanker %0d %0d", blank_thresh, blank_holdoff);
    $fdisplay(fd_evt, "limit_l5 %0d", blank_limit_l5);
    $fdisplay(fd_evt, "stimulus %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", pulse_period,
              pulse_length, pulse_code, pin_mask, pin_code, step_at, step_size, spread, dc_offset[0],
              dc_offset[1], dc_offset[2], dc_offset[3]);
    fork
      forever #(sample_period / 2) sample_clk = ~sample_clk;
      begin
        #(core_period / 3);
        forever #(core_period / 2) core_clk = ~core_clk;
      end
    join_none
  end

  // ADC and time mark, driven on the falling edge
  int unsigned sidx = 0;

  function automatic logic signed [3:0] clip_code(int value);
    if (value > 7) value = 7;
    if (value < -8) value = -8;
    return 4'(value);
  endfunction

  function automatic logic signed [3:0] adc_code(int offset);
    return clip_code($urandom_range(6) + $urandom_range(6) + $urandom_range(6) - 9 + offset);
  endfunction

  function automatic logic signed [3:0] flat_code(int offset);
    return clip_code(offset + int'($urandom_range(2 * spread)) - int'(spread));
  endfunction

  // Offset of one component, with the DC step from step_at on
  function automatic int offset_of(int component);
    if (step_size != 0 && sidx >= step_at) return dc_offset[component] + step_size;
    return dc_offset[component];
  endfunction

  always @(negedge sample_clk) begin
    logic signed [3:0] codes[4];
    if (pulse_period == 0) begin
      for (int component = 0; component < 4; component++) codes[component] = adc_code(offset_of(component));
      // One L1 I bit sits stuck at zero for the first half of the run
      if (sidx < samples / 2) codes[0] = adc_code(offset_of(0)) & ~4'(stuck_mask);
    end else if ((sidx % pulse_period) < pulse_length) begin
      // Pulse at an end code on every component
      for (int component = 0; component < 4; component++) codes[component] = 4'(pulse_code);
    end else begin
      for (int component = 0; component < 4; component++) codes[component] = flat_code(offset_of(component));
    end

    // Components pinned at one code, pulses included
    for (int component = 0; component < 4; component++) begin
      if (pin_mask[component]) codes[component] = clip_code(component < 2 ? pin_code : pin_code_l5);
    end

    l1.i <= codes[0];
    l1.q <= codes[1];
    l5.i <= codes[2];
    l5.q <= codes[3];
    mark <= (mark_every != 0) && ((sidx % mark_every) < 3) && (sidx > 20);
  end

  // Sample-side log, from the first edge out of the first reset
  bit sample_log_on = 1'b0;

  always @(posedge sample_clk) begin
    if (sample_rst_n) sample_log_on = 1'b1;
    if (sample_log_on) begin
      $fdisplay(fd_adc, "%0d %0d %0d %0d %0d %0d %0d %0d %0d", sidx, int'(l1.i), int'(l1.q),
                int'(l5.i), int'(l5.q), mark, sample_rst_n, agc_l1, u_dut.u_fifo.o_wr_run);
      if (u_dut.u_fifo.o_wr_ready) begin
        $fdisplay(fd_push, "%0d %0d", sidx, u_dut.wr_data);
      end
    end
    sidx++;
  end

  // Blanker stand-in, answering exactly BLANK_LAT cycles after each sample
  logic [BLANK_LAT-1:0][NUM_BANDS-1:0] blank_valid_line = '0;
  logic [BLANK_LAT-1:0][NUM_BANDS-1:0] blank_line = '0;
  longint unsigned ccycle = 0;
  int unsigned out_count = 0;
  int unsigned holdoff[NUM_BANDS] = '{default: 0};

  // With blank_thresh set, the stand-in follows the blanker rule of gnl_imit on the output sample
  function automatic bit over_threshold(iq_t smp);
    int i = int'(smp.i);
    int q = int'(smp.q);
    return (i > int'(blank_thresh)) || (-i > int'(blank_thresh)) || (q > int'(blank_thresh))
        || (-q > int'(blank_thresh));
  endfunction

  // Blanked samples at the start of each histogram window, on either side of the limit in turn
  function automatic bit edge_decision(int band, longint unsigned sample);
    int unsigned limit;
    int unsigned count;
    limit = ((band == 0 ? blank_limit : blank_limit_l5) << agc_win_log2) >> 8;
    case ((sample >> agc_win_log2) % 6)
      0, 3: count = limit;
      1, 2, 5: count = limit + 1;
      default: count = limit == 0 ? 0 : limit - 1;
    endcase
    return (sample & ((64'd1 << agc_win_log2) - 1)) < count;
  endfunction

  always @(posedge core_clk) begin
    logic [NUM_BANDS-1:0] decision;
    bit storm;
    bit trigger;
    storm = (storm_every != 0) && ((out_count / storm_every) % 4 == 1);
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (blank_thresh != 0) begin
        trigger = over_threshold(band == 0 ? smp_l1 : smp_l5);
        decision[band] = trigger || (holdoff[band] != 0);
        if (!core_rst_n) holdoff[band] = 0;
        else if (smp_valid && trigger) holdoff[band] = blank_holdoff;
        else if (smp_valid && holdoff[band] != 0) holdoff[band]--;
      end else if (edge_blank != 0) begin
        decision[band] = edge_decision(band, sc);
      end else begin
        decision[band] = storm || ($urandom_range(99) < blank_pct);
      end
    end
    if (!core_rst_n) begin
      blank_valid_line <= '0;
      blank_line <= '0;
    end else begin
      blank_valid_line <= {blank_valid_line[BLANK_LAT-2:0], {NUM_BANDS{smp_valid}}};
      blank_line <= {blank_line[BLANK_LAT-2:0], smp_valid ? decision : 2'b00};
    end
    if (core_rst_n && smp_valid) begin
      $fdisplay(fd_out, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", ccycle, sc, int'(smp_l1.i),
                int'(smp_l1.q), int'(smp_l5.i), int'(smp_l5.q), smp_tmark, evt.samples_lost,
                decision[0], decision[1]);
      out_count++;
    end
    if (core_rst_n && (evt.tmark !== (smp_valid && smp_tmark))) begin
      $error("o_evt.tmark differs from o_smp_tmark");
    end
    if (core_rst_n && u_dut.pop) begin
      $fdisplay(fd_pop, "%0d %0d %0d", ccycle, u_dut.rd_data, u_dut.rd_lost);
    end
    if (evt.sample_restart) $fdisplay(fd_evt, "restart %0d", ccycle);
    if (!core_rst_n) $fdisplay(fd_evt, "core_reset %0d", ccycle);
    ccycle++;
  end

  assign blank_valid = blank_valid_line[BLANK_LAT-1];
  assign blank = blank_line[BLANK_LAT-1];

  // Status log, one line per change while out of reset
  fe_band_status_t [NUM_BANDS-1:0] status_d = '0;

  always @(posedge core_clk) begin
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (core_rst_n && status[band] !== status_d[band]) begin
        $fwrite(fd_status, "%0d %0d %0d %0d %0d %0d %0d", ccycle, band, status[band].agc_word,
                status[band].stuck, status[band].saturated, int'(status[band].dc_i),
                int'(status[band].dc_q));
        for (int bin = 0; bin < HIST_BINS; bin++)
        $fwrite(fd_status, " %0d", status[band].hist[bin]);
        $fwrite(fd_status, " %0d\n", status[band].dc_escape);
      end
    end
    status_d <= status;
  end

  // Resets and run length
  initial begin
    repeat (4) @(posedge sample_clk);
    sample_rst_n <= 1'b1;
  end

  initial begin
    repeat (6) @(posedge core_clk);
    core_rst_n <= 1'b1;
  end

  initial begin
    if (sample_reset_at != 0) begin
      wait (sidx == sample_reset_at);
      @(posedge sample_clk) sample_rst_n <= 1'b0;
      repeat (3) @(posedge sample_clk);
      sample_rst_n <= 1'b1;
    end
  end

  initial begin
    if (core_reset_at != 0) begin
      wait (sidx == core_reset_at);
      @(posedge core_clk) core_rst_n <= 1'b0;
      repeat (5) @(posedge core_clk);
      core_rst_n <= 1'b1;
    end
  end

  initial begin
    wait (sidx == samples);
    repeat (200) @(posedge core_clk);
    $fdisplay(fd_evt, "final_agc %0d %0d %0d %0d", agc_l1, agc_l5, status[0].agc_word,
              status[1].agc_word);
    $fclose(fd_adc);
    $fclose(fd_push);
    $fclose(fd_pop);
    $fclose(fd_out);
    $fclose(fd_status);
    $fclose(fd_evt);
    $display("samples %0d outputs %0d", samples, out_count);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(64'(samples) * sample_period * 2 + 64'd50_000_000);
    $error("watchdog expired");
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule

// One trial's sample path in the interference harness: gnl_fe, gnl_imit and gnl_dec on L1.
module tb_stats_fe_path #(
    parameter int unsigned INDEX = 0
) (
    input  logic i_core_clk,
    input  logic i_sample_clk,
    input  logic i_core_rst_n,
    input  logic i_sample_rst_n,
    output logic o_done,
    output logic o_failed
);
  import gnl_pkg::*;

  localparam int unsigned MAX_SAMPLES = 905_000;
  localparam int unsigned MARK_INDEX = 2000;
  localparam int unsigned CAP_REQUEST_SC = 60_000;
  localparam int unsigned SNAP_WORDS = 1279;
  localparam int unsigned RESET_CYCLES = 8;

  logic core_rst_n;
  logic sample_rst_n;

  gnl_rst_sync u_sample_rst_sync (
      .i_clk  (i_sample_clk),
      .i_rst_n(i_sample_rst_n),
      .o_rst_n(sample_rst_n)
  );

  gnl_rst_sync u_core_rst_sync (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .o_rst_n(core_rst_n)
  );

  // ADC codes from the trial file, one byte per sample (I high nibble)
  logic        [7:0] adc_file         [MAX_SAMPLES];
  int unsigned       adc_index = 0;
  adc_iq_t           l1_adc = '0;
  logic              time_mark = 1'b0;

  always @(posedge i_sample_clk) begin
    if (adc_index < MAX_SAMPLES) begin
      l1_adc    <= '{i: adc_file[adc_index][7:4], q: adc_file[adc_index][3:0]};
      time_mark <= adc_index >= MARK_INDEX && adc_index < MARK_INDEX + 4;
      adc_index <= adc_index + 1;
    end
  end

  // Front end
  fe_band_cfg_t    [NUM_BANDS-1:0] fe_cfg;
  fe_band_status_t [NUM_BANDS-1:0] fe_status;
  fe_evt_t                         fe_evt;
  logic                            fe_valid;
  iq_t                             fe_l1;
  iq_t                             fe_l5;
  logic            [     SC_W-1:0] sc;
  logic                            fe_tmark;
  logic            [NUM_BANDS-1:0] blank_fb_valid;
  logic            [NUM_BANDS-1:0] blank_fb;
  logic            [    AGC_W-1:0] agc_l1;
  logic            [    AGC_W-1:0] agc_l5;

  gnl_fe #(
      .EN_L5(1'b0)
  ) u_fe (
      .i_sample_clk  (i_sample_clk),
      .i_sample_rst_n(sample_rst_n),
      .i_l1          (l1_adc),
      .i_l5          ('0),
      .i_time_mark   (time_mark),
      .o_agc_l1      (agc_l1),
      .o_agc_l5      (agc_l5),
      .i_clk         (i_core_clk),
      .i_rst_n       (core_rst_n),
      .i_cfg         (fe_cfg),
      .o_status      (fe_status),
      .o_evt         (fe_evt),
      .o_smp_valid   (fe_valid),
      .o_smp_l1      (fe_l1),
      .o_smp_l5      (fe_l5),
      .o_sc          (sc),
      .o_smp_tmark   (fe_tmark),
      .i_blank_valid (blank_fb_valid),
      .i_blank       (blank_fb)
  );

  // Interference mitigation
  imit_cfg_t    imit_cfg;
  imit_status_t imit_status;
  logic         imit_valid;
  iq_t          imit_smp;
  logic         imit_blank;

  assign blank_fb_valid[BAND_L5] = 1'b0;
  assign blank_fb[BAND_L5]       = 1'b0;

  gnl_imit u_imit_l1 (
      .i_clk        (i_core_clk),
      .i_rst_n      (core_rst_n),
      .i_cfg        (imit_cfg),
      .o_status     (imit_status),
      .i_valid      (fe_valid),
      .i_smp        (fe_l1),
      .o_blank_valid(blank_fb_valid[BAND_L1]),
      .o_blank      (blank_fb[BAND_L1]),
      .o_valid      (imit_valid),
      .o_smp        (imit_smp),
      .o_smp_blank  (imit_blank)
  );

  // Decimation and snapshot writer
  dec_cfg_t                      dec_cfg;
  dec_status_t                   dec_status;
  logic                          l1_pair_valid;
  pair_t                         l1_pair;
  logic        [       SC_W-1:0] l1_pair_sc;
  logic                          l5_pair_valid;
  pair_t                         l5_pair;
  logic        [       SC_W-1:0] l5_pair_sc;
  logic                          cap_start = 1'b0;
  logic                          cap_busy;
  logic                          cap_done;
  logic                          cap_abort;
  logic        [       SC_W-1:0] cap_sc;
  logic                          snap_we;
  logic        [    SNAP_AW-1:0] snap_addr;
  logic        [SNAP_WORD_W-1:0] snap_wdata;

  gnl_dec #(
      .EN_L5(1'b0)
  ) u_dec (
      .i_clk           (i_core_clk),
      .i_rst_n         (core_rst_n),
      .i_cfg           (dec_cfg),
      .o_status        (dec_status),
      .i_l1_valid      (imit_valid),
      .i_l1            (imit_smp),
      .i_l1_blank      (imit_blank),
      .i_l5_valid      (1'b0),
      .i_l5            ('0),
      .i_l5_blank      (1'b0),
      .i_sample_restart(fe_evt.sample_restart),
      .o_l1_pair_valid (l1_pair_valid),
      .o_l1_pair       (l1_pair),
      .o_l1_pair_sc    (l1_pair_sc),
      .o_l5_pair_valid (l5_pair_valid),
      .o_l5_pair       (l5_pair),
      .o_l5_pair_sc    (l5_pair_sc),
      .i_cap_start     (cap_start),
      .o_cap_busy      (cap_busy),
      .o_cap_done      (cap_done),
      .o_cap_abort     (cap_abort),
      .o_cap_sc        (cap_sc),
      .o_snap_we       (snap_we),
      .o_snap_addr     (snap_addr),
      .o_snap_wdata    (snap_wdata)
  );

  // Configuration
  function automatic int arg(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  initial begin
    fe_cfg                          = '0;
    fe_cfg[BAND_L1].dc_shift        = 4'(arg("DC_SHIFT", 10));
    fe_cfg[BAND_L1].agc_manual      = 8'd128;
    fe_cfg[BAND_L1].agc_win_log2    = 4'd10;
    fe_cfg[BAND_L1].agc_blank_limit = 8'd128;
    fe_cfg[BAND_L1].stuck_win_log2  = 4'd10;

    imit_cfg                        = '0;
    imit_cfg.blank_en               = 1'(arg("BLANK_EN", 0));
    imit_cfg.blank_thresh           = 9'(arg("BLANK_T", 100));
    imit_cfg.blank_holdoff          = 8'(arg("HOLDOFF", 4));
    imit_cfg.notch_en               = NUM_NOTCH'(arg("NOTCH_EN", 0));
    imit_cfg.notch_track            = NUM_NOTCH'(arg("NOTCH_TRACK", 0));
    imit_cfg.notch_mu_log2          = 4'(arg("MU", 4));
    imit_cfg.notch_rho_log2         = 4'(arg("RHO", 6));

    dec_cfg                         = '0;
    dec_cfg.l1_trk.rq_target        = 16'd5160;
    dec_cfg.l1_trk.rq_loop_log2     = 4'd4;
    dec_cfg.l1_acq.rq_target        = 16'(arg("RQ_TARGET", 5160));
    dec_cfg.l1_acq.rq_loop_log2     = 4'(arg("RQ_LOG2", 4));
  end

  // Trial files
  int   trial;
  logic active;
  int   snap_fd = 0;

  initial begin
    int adc_fd;
    int trials;
    int bytes;
    o_done   = 1'b0;
    o_failed = 1'b0;
    if (!$value$plusargs("TRIAL=%d", trial)) trial = 0;
    if (!$value$plusargs("COUNT=%d", trials)) trials = 1;
    trial  = trial + INDEX;
    active = INDEX < trials;
    if (active) begin
      adc_fd = $fopen($sformatf("adc_%04d.bin", trial), "rb");
      if (adc_fd == 0) $fatal(1, "cannot read adc_%04d.bin", trial);
      bytes = $fread(adc_file, adc_fd);
      $fclose(adc_fd);
      if (bytes != MAX_SAMPLES) $fatal(1, "adc_%04d.bin holds %0d samples", trial, bytes);
      snap_fd = $fopen($sformatf("snap_%04d.hex", trial), "w");
      if (snap_fd == 0) $fatal(1, "cannot write the snapshot file");
    end else begin
      foreach (adc_file[n]) adc_file[n] = '0;
    end
  end

  // Capture
  int unsigned cycle = 0;
  always @(posedge i_core_clk) cycle <= cycle + 1;

  logic [SC_W-1:0] mark_sc = '0;
  int              marks = 0;
  always @(posedge i_core_clk) begin
    if (fe_valid && fe_tmark) begin
      mark_sc <= sc;
      marks   <= marks + 1;
    end
  end

  always @(posedge i_core_clk) begin
    cap_start <= 1'b0;
    if (fe_valid && sc == SC_W'(CAP_REQUEST_SC)) cap_start <= 1'b1;
  end

  // Snapshot words and checks from the edge after the reset release to the end of the capture
  int words = 0;
  int errors = 0;

  always @(posedge i_core_clk) begin
    if (active && !o_done && cycle >= RESET_CYCLES) begin
      if (snap_we) begin
        if (int'(snap_addr) != words) begin
          $error("trial %0d: snapshot word %0d written at address %0d", trial, words, snap_addr);
          errors++;
        end
        $fwrite(snap_fd, "%064h\n", snap_wdata);
        words++;
      end
      if (cap_abort || fe_evt.samples_lost) begin
        $error("trial %0d: capture aborted or samples lost at SC %0d", trial, sc);
        errors++;
      end
      if (adc_index >= MAX_SAMPLES) begin
        $display("TEST FAILED: ADC file of trial %0d ran out before the capture finished", trial);
        $fatal(1, "ADC file too short");
      end
      if (cap_done) finish_trial();
    end
  end

  // The notch words are copied out first, because the simulator printed the second one shifted
  // left by 16 bits when it was selected from the status struct inside this task
  task automatic finish_trial();
    int log_fd;
    logic signed [NOTCH_F_W-1:0] freq[NUM_NOTCH];
    for (int n = 0; n < NUM_NOTCH; n++) freq[n] = imit_status.notch_freq[n];
    $fclose(snap_fd);
    log_fd = $fopen($sformatf("fe_%04d.txt", trial), "w");
    $fwrite(log_fd, "mark_index %0d\nmark_sc %0d\nmarks %0d\ncap_sc %0d\nwords %0d\n", MARK_INDEX,
            mark_sc, marks, cap_sc, words);
    $fwrite(log_fd, "notch_freq %0d %0d\nnotch_depth %0d %0d\nblank_count %0d\n", freq[0], freq[1],
            imit_status.notch_depth[0], imit_status.notch_depth[1], imit_status.blank_count);
    $fwrite(log_fd, "acq_level %0d\ncycles %0d\n", dec_status.l1_acq_level, cycle);
    $fclose(log_fd);

    if (words != SNAP_WORDS || marks != 1) begin
      $display("trial %0d: %0d words, %0d time marks", trial, words, marks);
      o_failed = 1'b1;
    end else if (errors != 0) begin
      $display("trial %0d: %0d errors", trial, errors);
      o_failed = 1'b1;
    end else begin
      $display("trial %0d captured from SC %0d in %0d cycles", trial, cap_sc, cycle);
    end
    o_done = 1'b1;
  endtask

endmodule

// Tracking harness of gnl_code, gnl_trk and gnl_loop, with the testbench in place of gnl_time
module tb_track;
  import gnl_pkg::*;

  parameter int unsigned NUM_L1_CH = 48;
  parameter int unsigned NUM_L5_CH = 24;
  parameter bit EN_L5 = 1'b1;
  parameter bit EN_MPMON = 1'b1;
  localparam int unsigned NUM_CH = NUM_L1_CH + (EN_L5 ? NUM_L5_CH : 0);

  // An input sample every third cycle gives an L1 pair every 60 cycles and an L5 pair every 12.
  // A stream's pair_cycles runs the sample side faster, which a few enabled channels leave room for.
  // No L5 channel is enabled here, so every L5 pair is blank, and a stream's l5_pairs may land one
  // per L1 pair instead of five. Each L5 pass then costs the scheduler a fifth as often, which lets
  // six L1 channels take a pair every 12 cycles.
  localparam int unsigned PAIR_CYCLES = MIN_SAMPLE_GAP * L1_PAIR_SAMPLES;
  localparam int unsigned L5_PER_L1 = L1_PAIR_SAMPLES / L5_PAIR_SAMPLES;
  localparam int unsigned SETTLE_CYCLES = 8000;
  localparam smp3_t BLANK_SAMPLE = '{i: '0, q: '0, blank: 1'b1};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Code generation
  logic                     cmem_we;
  logic      [        11:0] cmem_addr;
  logic      [        31:0] cmem_wdata;
  logic                     cmem_ready;
  logic                     ccfg_we;
  logic      [    CH_W-1:0] ccfg_ch;
  code_cfg_t                ccfg;
  logic                     load_done;
  logic                     cbuf_we;
  logic      [  CHIP_W-1:0] cbuf_addr;
  logic                     cbuf_chip;
  chip_req_t                chip_req;
  logic                     chip_valid;
  logic      [         1:0] chips;

  gnl_code #(
      .NUM_CH    (NUM_CH),
      .CODE_CHIPS(L1_CODE_CHIPS)
  ) u_code (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cmem_we   (cmem_we),
      .i_cmem_addr (cmem_addr),
      .i_cmem_wdata(cmem_wdata),
      .o_cmem_ready(cmem_ready),
      .i_ccfg_we   (ccfg_we),
      .i_ccfg_ch   (ccfg_ch),
      .i_ccfg      (ccfg),
      .i_load_valid(1'b0),
      .i_load_code ('0),
      .o_load_done (load_done),
      .o_cbuf_we   (cbuf_we),
      .o_cbuf_addr (cbuf_addr),
      .o_cbuf_chip (cbuf_chip),
      .i_chip_req  (chip_req),
      .o_chip_valid(chip_valid),
      .o_chips     (chips)
  );

  // Tracking datapath
  logic                      l1_pair_valid;
  pair_t                     l1_pair;
  logic      [     SC_W-1:0] l1_pair_sc;
  logic                      l5_pair_valid;
  pair_t                     l5_pair;
  logic      [     SC_W-1:0] l5_pair_sc;
  logic                      cmt_valid;
  trk_cmt_t                  cmt;
  logic                      cmt_ready;
  logic                      cmt_done_valid;
  logic      [     CH_W-1:0] cmt_done_ch;
  logic      [    GEN_W-1:0] cmt_done_gen;
  logic                      upd_valid;
  nco_upd_t                  upd;
  logic                      upd_ready;
  logic                      dump_valid;
  dump_t                     dump;
  logic                      dump_ready;
  logic                      meas_arm;
  logic      [     SC_W-1:0] meas_sc;
  logic                      meas_valid;
  meas_t                     meas;
  logic                      meas_done;
  logic      [NUM_BANDS-1:0] overrun;
  logic                      late_upd;
  logic                      dump_drop;
  logic      [   NUM_CH-1:0] ch_enabled;
  logic                      meas_abandon;
  logic      [         31:0] sec_code = '0;
  logic      [SEC_LEN_W-1:0] sec_len = '0;
  logic      [   BUMP_W-1:0] jump_limit = BUMP_W'(6);

  gnl_trk #(
      .NUM_L1_CH(NUM_L1_CH),
      .NUM_L5_CH(NUM_L5_CH),
      .EN_L5    (EN_L5),
      .EN_MPMON (EN_MPMON)
  ) u_trk (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_l1_pair_valid (l1_pair_valid),
      .i_l1_pair       (l1_pair),
      .i_l1_pair_sc    (l1_pair_sc),
      .i_l5_pair_valid (l5_pair_valid),
      .i_l5_pair       (l5_pair),
      .i_l5_pair_sc    (l5_pair_sc),
      .i_cmt_valid     (cmt_valid),
      .i_cmt           (cmt),
      .o_cmt_ready     (cmt_ready),
      .o_cmt_done_valid(cmt_done_valid),
      .o_cmt_done_ch   (cmt_done_ch),
      .o_cmt_done_gen  (cmt_done_gen),
      .i_upd_valid     (upd_valid),
      .i_upd           (upd),
      .o_upd_ready     (upd_ready),
      .o_chip_req      (chip_req),
      .i_chip_valid    (chip_valid),
      .i_chips         (chips),
      .o_dump_valid    (dump_valid),
      .o_dump          (dump),
      .i_dump_ready    (dump_ready),
      .i_meas_arm      (meas_arm),
      .i_meas_sc       (meas_sc),
      .o_meas_valid    (meas_valid),
      .o_meas          (meas),
      .o_meas_done     (meas_done),
      .o_meas_abandon  (meas_abandon),
      .o_overrun       (overrun),
      .o_late_upd      (late_upd),
      .o_dump_drop     (dump_drop),
      .o_ch_enabled    (ch_enabled),
      .i_sec_len       (sec_len)
  );

  // Loop engine
  logic       [ SC_W-1:0] sc = '0;
  logic                   lcfg_we;
  logic       [ CH_W-1:0] lcfg_ch;
  loop_cfg_t              lcfg;
  logic                   reinit_valid;
  logic       [ CH_W-1:0] reinit_ch;
  logic       [GEN_W-1:0] reinit_gen;
  nco_set_t               reinit_nco;
  logic                   ho_ready;
  logic                   seed_ready;
  logic                   start_valid;
  start_req_t             start;
  logic                   confirm_valid;
  confirm_t               confirm;
  logic                   corr_valid;
  corr_t                  corr;
  logic                   stat_req;
  logic       [ CH_W-1:0] stat_ch;
  logic                   stat_valid;
  ch_status_t             stat;

  gnl_loop #(
      .NUM_L1_CH(NUM_L1_CH),
      .NUM_L5_CH(NUM_L5_CH),
      .EN_L5    (EN_L5),
      .EN_MPMON (EN_MPMON)
  ) u_loop (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_sc           (sc),
      .i_dump_valid   (dump_valid),
      .i_dump         (dump),
      .o_dump_ready   (dump_ready),
      .o_upd_valid    (upd_valid),
      .o_upd          (upd),
      .i_upd_ready    (upd_ready),
      .i_lcfg_we      (lcfg_we),
      .i_lcfg_ch      (lcfg_ch),
      .i_lcfg         (lcfg),
      .i_reinit_valid (reinit_valid),
      .i_reinit_ch    (reinit_ch),
      .i_reinit_gen   (reinit_gen),
      .i_reinit_nco   (reinit_nco),
      .i_reinit_keep  (1'b0),
      .i_ho_valid     (1'b0),
      .i_ho           ('0),
      .o_ho_ready     (ho_ready),
      .i_seed_valid   (1'b0),
      .i_seed         ('0),
      .o_seed_ready   (seed_ready),
      .o_start_valid  (start_valid),
      .o_start        (start),
      .i_start_ready  (1'b1),
      .o_confirm_valid(confirm_valid),
      .o_confirm      (confirm),
      .o_corr_valid   (corr_valid),
      .o_corr         (corr),
      .i_stat_req     (stat_req),
      .i_stat_ch      (stat_ch),
      .o_stat_valid   (stat_valid),
      .o_stat         (stat),
      .i_sec_code     (sec_code),
      .i_sec_len      (sec_len),
      .i_jump_limit   (jump_limit)
  );

  // Stream files
  longint par[string];
  int stream = 0;
  int channels;
  longint meas_first_sc;
  int sample_fd;
  int out_fd;
  int errors = 0;
  longint unsigned cycle = 0;
  longint unsigned watchdog;
  longint meas_index = 0;
  longint updates = 0;
  longint dumps = 0;
  int starts_done = 0;
  longint pairs;
  longint meas_count;
  longint meas_pairs;
  logic streaming = 1'b0;
  longint pair_index = 0;
  int frame_cycle = 0;
  int pair_cycles = PAIR_CYCLES;
  int l5_pairs = L5_PER_L1;
  int l5_cycles = PAIR_CYCLES / L5_PER_L1;

  task automatic read_params(input string name);
    int fd;
    string key;
    longint value;
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "%s missing", name);
    while ($fscanf(fd, "%s %d", key, value) == 2) par[key] = value;
    $fclose(fd);
  endtask

  function automatic smp3_t next_sample();
    int value;
    value = $fgetc(sample_fd);
    if (value < 0) $fatal(1, "sample file ended early");
    return smp3_t'(value[6:0]);
  endfunction

  function automatic longint chan(input int ch, input string key);
    string name;
    name = $sformatf("c%0d_%s", ch, key);
    if (!par.exists(name)) $fatal(1, "%s missing from the stream parameters", name);
    return par[name];
  endfunction

  function automatic code_cfg_t code_from_params(input int ch);
    code_cfg_t c;
    c.poly_a   = CHIP_W'(chan(ch, "poly_a"));
    c.poly_b   = CHIP_W'(chan(ch, "poly_b"));
    c.init_a   = CHIP_W'(chan(ch, "init_a"));
    c.init_b   = CHIP_W'(chan(ch, "init_b"));
    c.stages_a = 4'(chan(ch, "stages_a"));
    c.stages_b = 4'(chan(ch, "stages_b"));
    c.len_a    = CHIP_W'(chan(ch, "len_a"));
    c.code_len = CHIP_W'(chan(ch, "code_len"));
    c.out_inv  = chan(ch, "out_inv") != 0;
    c.use_mem  = chan(ch, "use_mem") != 0;
    c.mem_base = 12'(chan(ch, "mem_base"));
    return c;
  endfunction

  function automatic loop_cfg_t loop_from_params(input int ch);
    loop_cfg_t l;
    l.pll_k1      = 16'(chan(ch, "pll_k1"));
    l.pll_k2      = 16'(chan(ch, "pll_k2"));
    l.fll_k1      = 16'(chan(ch, "fll_k1"));
    l.dll_k1      = 16'(chan(ch, "dll_k1"));
    l.alpha_log2  = 4'(chan(ch, "alpha_log2"));
    l.lock_thresh = 16'(chan(ch, "lock_thresh"));
    l.fll_en      = chan(ch, "fll_en") != 0;
    return l;
  endfunction

  function automatic trk_cmt_t start_from_params(input int ch);
    trk_cmt_t c;
    c = '0;
    c.kind = CMT_START;
    c.ch   = CH_W'(ch);
    c.gen  = GEN_W'(1);
    for (int t = 0; t < NUM_TAPS; t++) c.cfg.tap_off[t] = TAP_OFF_W'(chan(ch, $sformatf("tap%0d", t)));
    c.cfg.code_len       = CHIP_W'(chan(ch, "code_len"));
    c.cfg.sig            = sig_type_e'(chan(ch, "sig"));
    c.cfg.rec_corr       = 1'b1;
    c.cfg.rec_meas       = 1'b1;
    c.nco.carr_rate      = RATE_W'(chan(ch, "carr_rate"));
    c.nco.code_rate      = RATE_W'(chan(ch, "code_rate"));
    c.nco.carr_phase     = PHASE_W'(chan(ch, "carr_phase"));
    c.nco.code_frac      = PHASE_W'(chan(ch, "code_frac"));
    c.start_sc           = SC_W'(chan(ch, "start_sc"));
    return c;
  endfunction

  // Stored codes, one word every other cycle so the write buffer never fills
  task automatic write_code_memory(input string name);
    int fd;
    int address;
    longint data;
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "%s missing", name);
    while ($fscanf(fd, "%d %d", address, data) == 2) begin
      if (!cmem_ready) $fatal(1, "code memory not ready at word %0d", address);
      cmem_we    <= 1'b1;
      cmem_addr  <= 12'(address);
      cmem_wdata <= 32'(data);
      @(posedge clk);
      cmem_we <= 1'b0;
      @(posedge clk);
    end
    $fclose(fd);
  endtask

  // Stimulus
  initial begin
    trk_cmt_t start_cmt;
    string out_name;
    int limit_ms;
    void'($value$plusargs("STREAM=%d", stream));
    read_params($sformatf("stream_%02d.par", stream));
    sample_fd = $fopen($sformatf("stream_%02d.smp", stream), "rb");
    if (sample_fd == 0) $fatal(1, "sample file of stream %0d missing", stream);
    if (!$value$plusargs("OUT=%s", out_name)) out_name = $sformatf("stream_%02d.out", stream);
    out_fd = $fopen(out_name, "w");
    pairs = par["pairs"];
    channels = int'(par["channels"]);
    meas_first_sc = par["meas_first_sc"];
    meas_count = par["meas_count"];
    meas_pairs = par["meas_pairs"];
    if (par.exists("pair_cycles")) pair_cycles = int'(par["pair_cycles"]);
    if (par.exists("l5_pairs")) l5_pairs = int'(par["l5_pairs"]);
    if (l5_pairs != 1 && l5_pairs != int'(L5_PER_L1)) $fatal(1, "l5_pairs %0d", l5_pairs);
    if (pair_cycles < 10 || pair_cycles % l5_pairs != 0) $fatal(1, "pair_cycles %0d", pair_cycles);
    l5_cycles = pair_cycles / l5_pairs;

    // A short run of the first milliseconds only
    if ($value$plusargs("LIMIT_MS=%d", limit_ms) && limit_ms + 1 < meas_count) begin
      meas_count = limit_ms + 1;
      pairs = meas_first_sc / L1_PAIR_SAMPLES + limit_ms * meas_pairs + 4;
    end
    watchdog = SETTLE_CYCLES + 100_000 + longint'(pairs) * pair_cycles;
    if (channels < 1 || channels > int'(NUM_L1_CH)) $fatal(1, "%0d channels do not fit", channels);

    cmem_we = 1'b0;
    cmem_addr = '0;
    cmem_wdata = '0;
    if (par.exists("sec_code")) sec_code = 32'(par["sec_code"]);
    if (par.exists("sec_len")) sec_len = SEC_LEN_W'(par["sec_len"]);
    if (par.exists("jump_limit")) jump_limit = BUMP_W'(par["jump_limit"]);
    ccfg_we = 1'b0;
    ccfg_ch = '0;
    ccfg = '0;
    lcfg_we = 1'b0;
    lcfg_ch = '0;
    lcfg = '0;
    cmt_valid = 1'b0;
    cmt = '0;
    reinit_valid = 1'b0;
    reinit_ch = '0;
    reinit_gen = '0;
    reinit_nco = '0;
    stat_req = 1'b0;
    stat_ch = '0;

    repeat (20) @(posedge clk);
    rst_n <= 1'b1;

    // The loop engine clears its configuration and reinitializes every channel first
    repeat (SETTLE_CYCLES) @(posedge clk);
    write_code_memory($sformatf("stream_%02d.cmem", stream));
    for (int ch = 0; ch < channels; ch++) begin
      ccfg_we <= 1'b1;
      ccfg_ch <= CH_W'(ch);
      ccfg    <= code_from_params(ch);
      lcfg_we <= 1'b1;
      lcfg_ch <= CH_W'(ch);
      lcfg    <= loop_from_params(ch);
      @(posedge clk);
    end
    ccfg_we <= 1'b0;
    lcfg_we <= 1'b0;

    // Start commits, each followed by the reinit that gnl_time sends with it
    for (int ch = 0; ch < channels; ch++) begin
      start_cmt = start_from_params(ch);
      cmt_valid <= 1'b1;
      cmt       <= start_cmt;
      do @(posedge clk); while (!cmt_ready);
      cmt_valid    <= 1'b0;
      reinit_valid <= 1'b1;
      reinit_ch    <= start_cmt.ch;
      reinit_gen   <= start_cmt.gen;
      reinit_nco   <= start_cmt.nco;
      @(posedge clk);
      reinit_valid <= 1'b0;
    end

    streaming <= 1'b1;
    wait (pair_index == pairs);
    @(posedge clk);
    streaming <= 1'b0;

    // Final status of every channel
    repeat (2000) @(posedge clk);
    for (int ch = 0; ch < channels; ch++) begin
      stat_req <= 1'b1;
      stat_ch  <= CH_W'(ch);
      @(posedge clk);
      stat_req <= 1'b0;
      do @(posedge clk); while (!stat_valid);
      $fwrite(out_fd, "S %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", ch, stat.locked,
              stat.bit_sync, stat.false_lock, stat.cn0, stat.slips, $signed(stat.carr_rate),
              $signed(stat.code_phase), stat.jumps, stat.jump_dir, stat.bump, stat.sec_known, stat.sec_chip);
    end

    if (starts_done != channels) begin
      $error("%0d of %0d starts completed", starts_done, channels);
      errors++;
    end
    if (meas_index != meas_count) begin
      $error("%0d measurement epochs of %0d", meas_index, meas_count);
      errors++;
    end
    $fclose(out_fd);
    $fclose(sample_fd);
    $display("stream %0d: %0d channels, %0d cycles, %0d epochs, %0d updates, %0d dumps", stream,
             channels, cycle, meas_index, updates, dumps);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Pairs at the fastest rate, L5 pairs blanked with no L5 channel enabled
  always @(posedge clk) begin
    l1_pair_valid <= 1'b0;
    l5_pair_valid <= 1'b0;
    if (streaming && pair_index < pairs) begin
      sc <= SC_W'(L1_PAIR_SAMPLES * pair_index + L1_PAIR_SAMPLES * frame_cycle / pair_cycles);
      if (frame_cycle % l5_cycles == l5_cycles - 1) begin
        l5_pair_valid <= 1'b1;
        l5_pair       <= '{s1: BLANK_SAMPLE, s0: BLANK_SAMPLE};
        l5_pair_sc    <= SC_W'(L1_PAIR_SAMPLES * pair_index
                               + L5_PAIR_SAMPLES * (L5_PER_L1 / l5_pairs) * (frame_cycle / l5_cycles));
      end
      if (frame_cycle == pair_cycles - 1) begin
        smp3_t first;
        smp3_t second;
        first = next_sample();
        second = next_sample();
        l1_pair_valid <= 1'b1;
        l1_pair       <= '{s1: second, s0: first};
        l1_pair_sc    <= SC_W'(L1_PAIR_SAMPLES * pair_index);
        pair_index    <= pair_index + 1;
        frame_cycle   <= 0;
      end else begin
        frame_cycle <= frame_cycle + 1;
      end
    end
  end

  // Measurement epochs, one per millisecond from the start pair
  always @(posedge clk) begin
    if (!rst_n) begin
      meas_arm <= 1'b0;
      meas_sc  <= '0;
    end else if (meas_arm && meas_done) begin
      meas_arm <= 1'b0;
      meas_index <= meas_index + 1;
    end else if (!meas_arm && meas_index < meas_count) begin
      meas_arm <= 1'b1;
      meas_sc  <= SC_W'(meas_first_sc + L1_PAIR_SAMPLES * meas_pairs * meas_index);
    end
  end

  // Records
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) $fatal(1, "watchdog at cycle %0d", cycle);
    if (rst_n) begin
      if (meas_valid) begin
        $fwrite(out_fd, "M %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", meas_sc, meas.ch,
                meas.gen, meas.band, meas.code_chip, meas.code_frac, meas.carr_phase,
                $signed(meas.carr_cycles), $signed(meas.carr_rate), meas.code_rate, meas.ms_count,
                meas.sig, meas.sec_known, meas.sec_chip);
      end
      if (corr_valid) begin
        $fwrite(out_fd, "C %0d %0d %0d %0d %0d %0d %0d %0d", corr.dump.ch, corr.dump.ms_count,
                corr.dump.sc, corr.dump.gen, corr.dump.partial, corr.locked, corr.cn0,
                corr.dump.carr_phase);
        for (int t = TAP_PROMPT - 1; t <= TAP_PROMPT + 1; t++) begin
          logic signed [TAP_W-1:0] tap_i;
          logic signed [TAP_W-1:0] tap_q;
          tap_i = corr.dump.tap_i[t];
          tap_q = corr.dump.tap_q[t];
          $fwrite(out_fd, " %0d %0d", tap_i, tap_q);
        end
        $fwrite(out_fd, " %0d %0d %0d %0d %0d\n", corr.dump.sig, corr.dump.quarter, corr.dump.jump,
                corr.dump.jump_dir, corr.dump.sec_count);
        dumps <= dumps + 1;
      end
      if (upd_valid && upd_ready) updates <= updates + 1;
      if (cmt_done_valid) begin
        starts_done <= starts_done + 1;
        if (cmt_done_gen != GEN_W'(1)) begin
          $error("start of channel %0d completed with gen %0d", cmt_done_ch, cmt_done_gen);
          errors++;
        end
      end
      if (overrun != '0) begin
        $error("pair ring overrun %b at cycle %0d", overrun, cycle);
        errors++;
      end
      if (meas_abandon) begin
        $error("measurement epoch abandoned at cycle %0d", cycle);
        errors++;
      end
      if (dump_drop) begin
        $error("dump dropped at cycle %0d", cycle);
        errors++;
      end
      if (late_upd) begin
        $error("late loop update at cycle %0d", cycle);
        errors++;
      end
      if (start_valid || confirm_valid) begin
        $error("unexpected start or confirmation from the loop engine");
        errors++;
      end
    end
  end

endmodule

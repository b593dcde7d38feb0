// Testbench for gnl_trk driven by a cycle-stamped stimulus file
module tb_trk;
  import gnl_pkg::*;

  parameter int unsigned NUM_L1_CH = 48;
  parameter int unsigned NUM_L5_CH = 24;
  parameter bit EN_L5 = 1'b1;
  parameter bit EN_MPMON = 1'b1;
  localparam int unsigned NUM_CH = NUM_L1_CH + (EN_L5 ? NUM_L5_CH : 0);
  localparam int unsigned MAX_CODE = 4092;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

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
  chip_req_t                 chip_req;
  logic                      chip_valid;
  logic      [          1:0] chips;
  logic                      dump_valid;
  dump_t                     dump;
  logic                      dump_ready;
  logic                      meas_arm;
  logic      [     SC_W-1:0] meas_sc;
  logic                      meas_valid;
  meas_t                     meas;
  logic                      meas_done;
  logic                      meas_abandon;
  logic      [NUM_BANDS-1:0] overrun;
  logic                      late_upd;
  logic                      dump_drop;
  logic      [   NUM_CH-1:0] ch_enabled;
  logic      [SEC_LEN_W-1:0] sec_len;

  gnl_trk #(
      .NUM_L1_CH(NUM_L1_CH),
      .NUM_L5_CH(NUM_L5_CH),
      .EN_L5    (EN_L5),
      .EN_MPMON (EN_MPMON)
  ) u_dut (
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

  // Chip service model, CHIP_LAT cycles from request to chips
  int unsigned                     code_len  [NUM_CH];
  bit                              code_bits [NUM_CH] [MAX_CODE];
  int unsigned                     pointer   [NUM_CH];
  logic        [CHIP_LAT-1:0]      lat_valid;
  logic        [CHIP_LAT-1:0][1:0] lat_chips;

  always @(posedge clk) begin
    logic [1:0] next;
    next = 2'b00;
    if (chip_req.valid) begin
      int unsigned c;
      c = chip_req.ch;
      if (chip_req.restart) pointer[c] = 0;
      next[0] = code_bits[c][pointer[c]];
      next[1] = code_bits[c][(pointer[c]+1)%code_len[c]];
      pointer[c] = (pointer[c] + chip_req.advance) % code_len[c];
    end
    lat_valid <= {lat_valid[CHIP_LAT-2:0], chip_req.valid};
    lat_chips <= {lat_chips[CHIP_LAT-2:0], next};
  end

  assign chip_valid = lat_valid[CHIP_LAT-1] && rst_n;
  assign chips      = lat_chips[CHIP_LAT-1];

  // Stimulus
  typedef struct {
    longint unsigned cycle;
    string           kind;
    longint unsigned f[24];
  } event_t;

  event_t events[$];
  longint unsigned cycle = 0;
  longint unsigned end_cycle = 0;
  int out_fd;
  int errors = 0;
  trk_cmt_t cmt_queue[$];
  nco_upd_t upd_queue[$];
  int dump_ready_mode = 0;
  int unsigned services = 0;
  int reset_left = 0;

  task automatic load_files();
    int fd;
    int n;
    string kind;
    fd = $fopen("codes.txt", "r");
    if (fd == 0) $fatal(1, "codes.txt missing");
    while (!$feof(
        fd
    )) begin
      int unsigned ch;
      int unsigned len;
      n = $fscanf(fd, "%d %d", ch, len);
      if (n != 2) break;
      code_len[ch] = len;
      for (int k = 0; k < len; k++) begin
        int unsigned b;
        n = $fscanf(fd, "%d", b);
        code_bits[ch][k] = b[0];
      end
    end
    $fclose(fd);

    fd = $fopen("stim.txt", "r");
    if (fd == 0) $fatal(1, "stim.txt missing");
    while (!$feof(
        fd
    )) begin
      event_t e;
      int count;
      for (int k = 0; k < 24; k++) e.f[k] = 0;
      n = $fscanf(fd, "%d %s %d", e.cycle, kind, count);
      if (n != 3) break;
      e.kind = kind;
      for (int k = 0; k < count; k++) begin
        n = $fscanf(fd, "%h", e.f[k]);
      end
      events.push_back(e);
    end
    $fclose(fd);
  endtask

  task automatic apply(input event_t e);
    case (e.kind)
      "L1": begin
        l1_pair_valid <= 1'b1;
        l1_pair       <= pair_t'(e.f[0]);
        l1_pair_sc    <= e.f[1];
      end
      "L5": begin
        l5_pair_valid <= 1'b1;
        l5_pair       <= pair_t'(e.f[0]);
        l5_pair_sc    <= e.f[1];
      end
      "CMT": begin
        trk_cmt_t c;
        c.kind = cmt_kind_e'(e.f[0]);
        c.ch   = CH_W'(e.f[1]);
        c.gen  = GEN_W'(e.f[2]);
        for (int t = 0; t < NUM_TAPS; t++) c.cfg.tap_off[t] = TAP_OFF_W'(e.f[3+t]);
        c.cfg.code_len = CHIP_W'(e.f[10]);
        c.cfg.rec_corr = e.f[11][0];
        c.cfg.rec_meas = e.f[12][0];
        c.nco.carr_rate = RATE_W'(e.f[13]);
        c.nco.code_rate = RATE_W'(e.f[14]);
        c.nco.carr_phase = PHASE_W'(e.f[15]);
        c.nco.code_frac = PHASE_W'(e.f[16]);
        c.start_sc = e.f[17];
        c.cfg.sig = sig_type_e'(e.f[18][1:0]);
        cmt_queue.push_back(c);
      end
      "UPD": begin
        nco_upd_t u;
        u.ch = CH_W'(e.f[0]);
        u.gen = GEN_W'(e.f[1]);
        u.carr_rate = RATE_W'(e.f[2]);
        u.code_rate = RATE_W'(e.f[3]);
        u.jump = e.f[4][0];
        u.jump_dir = jump_dir_e'(e.f[5][0]);
        u.sec_known = e.f[6][0];
        u.sec_offset = SEC_W'(e.f[7]);
        upd_queue.push_back(u);
      end
      "MEAS": begin
        meas_arm <= e.f[0][0];
        meas_sc  <= e.f[1];
      end
      "READY": dump_ready_mode = int'(e.f[0]);
      "SECLEN": sec_len <= SEC_LEN_W'(e.f[0]);
      "RESET": reset_left = int'(e.f[0]);
      "END":   end_cycle = e.cycle;
      default: $fatal(1, "unknown stimulus %s", e.kind);
    endcase
  endtask

  initial begin
    l1_pair_valid = 1'b0;
    l5_pair_valid = 1'b0;
    l1_pair = '0;
    l5_pair = '0;
    l1_pair_sc = '0;
    l5_pair_sc = '0;
    cmt_valid = 1'b0;
    cmt = '0;
    upd_valid = 1'b0;
    upd = '0;
    meas_arm = 1'b0;
    meas_sc = '0;
    sec_len = '0;
    dump_ready = 1'b1;
    lat_valid = '0;
    lat_chips = '0;
    load_files();
    out_fd = $fopen("out.txt", "w");
    repeat (5) @(posedge clk);
    forever begin
      // Handshakes taken at the edge just passed
      if (cmt_valid && cmt_ready) void'(cmt_queue.pop_front());
      if (upd_valid && upd_ready) void'(upd_queue.pop_front());

      l1_pair_valid <= 1'b0;
      l5_pair_valid <= 1'b0;
      if (meas_done) meas_arm <= 1'b0;
      while (events.size() != 0 && events[0].cycle == cycle) begin
        apply(events.pop_front());
      end
      if (events.size() != 0 && events[0].cycle < cycle) $fatal(1, "stimulus out of order");

      // Reset in mid-traffic, the unit drops everything in flight
      if (reset_left > 0) begin
        rst_n <= 1'b0;
        reset_left--;
      end else begin
        rst_n <= 1'b1;
      end

      // Present the oldest queued request until it is taken
      cmt_valid <= cmt_queue.size() != 0;
      cmt       <= (cmt_queue.size() != 0) ? cmt_queue[0] : '0;
      upd_valid <= upd_queue.size() != 0;
      upd       <= (upd_queue.size() != 0) ? upd_queue[0] : '0;
      @(posedge clk);
      cycle++;
      if (end_cycle != 0 && cycle >= end_cycle) break;
      if (cycle > 64'd4_000_000) begin
        $error("watchdog");
        errors++;
        break;
      end
    end
    $fclose(out_fd);
    $display("services %0d", services);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end


  // Back-pressure on the dump port
  always_ff @(posedge clk) begin
    case (dump_ready_mode)
      1: dump_ready <= 1'b0;
      2: dump_ready <= $urandom_range(0, 3) == 0;
      default: dump_ready <= 1'b1;
    endcase
  end

  // Outputs
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.iss_valid) services++;
      if (dump_valid && dump_ready) begin
        $fwrite(out_fd, "DUMP %0d %0d %0d %0d %0d %0d %0d %0d", dump.ch, dump.gen, dump.band,
                dump.partial, dump.sc, dump.ms_count, dump.carr_phase, dump.code_frac);
        for (int t = 0; t < NUM_TAPS; t++) begin
          logic signed [TAP_W-1:0] tap_i;
          logic signed [TAP_W-1:0] tap_q;
          tap_i = dump.tap_i[t];
          tap_q = dump.tap_q[t];
          $fwrite(out_fd, " %0d %0d", tap_i, tap_q);
        end
        $fwrite(out_fd, " %0d %0d %0d %0d %0d\n", dump.sig, dump.quarter, dump.jump, dump.jump_dir,
                dump.sec_count);
      end
      if (meas_valid) begin
        $fwrite(out_fd, "MEAS %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", meas.ch,
                meas.gen, meas.band, meas.code_chip, meas.code_frac, meas.carr_phase, meas.carr_cycles,
                meas.carr_rate, meas.code_rate, meas.ms_count, meas.sig, meas.sec_known, meas.sec_chip);
      end
      if (meas_done) $fwrite(out_fd, "MEASDONE %0d %0d\n", cycle, meas_abandon);
      if (cmt_done_valid) $fwrite(out_fd, "DONE %0d %0d %0d\n", cmt_done_ch, cycle, cmt_done_gen);
      if (overrun != '0) $fwrite(out_fd, "OVERRUN %0d %0d\n", overrun, cycle);
      if (late_upd) $fwrite(out_fd, "LATE %0d\n", cycle);
      if (dump_drop) $fwrite(out_fd, "DROP %0d\n", cycle);
    end
  end

endmodule

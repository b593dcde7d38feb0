// Loop engine testbench, driven by cmds.txt and checked against expect.txt
module tb_loop
  import gnl_pkg::*;
#(
    parameter int unsigned NUM_L1_CH = 4,
    parameter int unsigned NUM_L5_CH = 2,
    parameter bit          EN_L5     = 1'b1,
    parameter bit          EN_MPMON  = 1'b1
);

  localparam longint unsigned WATCHDOG = 20_000_000;
  localparam int unsigned BUDGET = 6800;
  localparam int unsigned JUMP_LIMIT_RESET = 6;
  // Longer than any task, so a change of the E1 globals lands between dumps
  localparam int unsigned GLOBALS_QUIET = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  logic       [ SC_W-1:0] sc;
  logic                   dump_valid;
  dump_t                  dump;
  logic                   dump_ready;
  logic                   upd_valid;
  nco_upd_t               upd;
  logic                   upd_ready;
  logic                   lcfg_we;
  logic       [ CH_W-1:0] lcfg_ch;
  loop_cfg_t              lcfg;
  logic                   reinit_valid;
  logic       [ CH_W-1:0] reinit_ch;
  logic       [GEN_W-1:0] reinit_gen;
  nco_set_t               reinit_nco;
  logic                   reinit_keep;
  logic                   ho_valid;
  handoff_t               ho;
  logic                   ho_ready;
  logic                   seed_valid;
  seed_req_t              seed;
  logic                   seed_ready;
  logic                   start_valid;
  start_req_t             start;
  logic                   start_ready;
  logic                   confirm_valid;
  confirm_t               confirm;
  logic                   corr_valid;
  corr_t                  corr;
  logic                   stat_req;
  logic       [ CH_W-1:0] stat_ch;
  logic                   stat_valid;
  ch_status_t             stat;
  logic       [     31:0] sec_code;
  logic       [SEC_LEN_W-1:0] sec_len;
  logic       [  BUMP_W-1:0] jump_limit;

  gnl_loop #(
      .NUM_L1_CH(NUM_L1_CH),
      .NUM_L5_CH(NUM_L5_CH),
      .EN_L5    (EN_L5),
      .EN_MPMON (EN_MPMON)
  ) dut (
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
      .i_reinit_keep  (reinit_keep),
      .i_ho_valid     (ho_valid),
      .i_ho           (ho),
      .o_ho_ready     (ho_ready),
      .i_seed_valid   (seed_valid),
      .i_seed         (seed),
      .o_seed_ready   (seed_ready),
      .o_start_valid  (start_valid),
      .o_start        (start),
      .i_start_ready  (start_ready),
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

  // Expected results, one queue per port
  localparam int P_UPD = 0;
  localparam int P_CORR = 1;
  localparam int P_CONF = 2;
  localparam int P_START = 3;
  localparam int P_STAT = 4;
  localparam string PORT_NAME[5] = '{"upd", "corr", "confirm", "start", "stat"};

  string exp_q[5][$];
  int    errors = 0;
  int    checked = 0;
  int    out_fd;
  int    bp_percent = 0;
  int    resets = 0;
  longint unsigned watchdog = WATCHDOG;

  // Out of line with the queue by reference. Indexed by a variable port inside the clocked monitor, the queues
  // made the simulator build and free five temporary queues on every clock.
  function automatic bit pop_expected(ref string expected[$], output string want);
    if (expected.size() == 0) begin
      return 1'b0;
    end
    want = expected.pop_front();
    return 1'b1;
  endfunction

  function automatic void check(int port, bit found, string want, string got);
    checked++;
    $fdisplay(out_fd, "%s", got);
    if (!found) begin
      errors++;
      $error("%s: unexpected %s", PORT_NAME[port], got);
      return;
    end
    if (want != got) begin
      errors++;
      if (errors < 20) begin
        $error("%s mismatch\n  got  %s\n  want %s", PORT_NAME[port], got, want);
      end
    end
  endfunction

  function automatic int left();
    int total = 0;
    for (int p = 0; p < 5; p++) begin
      total += exp_q[p].size();
    end
    return total;
  endfunction

  // Monitors
  always @(posedge clk) begin
    string got;
    string want;
    bit found;

    if (rst_n) begin
      if (upd_valid && upd_ready) begin
        got = $sformatf(
            "U %0d %0d %0d %0d %0d %0d %0d %0d",
            upd.ch,
            upd.gen,
            upd.carr_rate,
            upd.code_rate,
            upd.jump,
            upd.jump_dir,
            upd.sec_known,
            upd.sec_offset
        );
        found = pop_expected(exp_q[P_UPD], want);
        check(P_UPD, found, want, got);
      end
      if (corr_valid) begin
        got = $sformatf(
            "K %0d %0d %0d %0d %0d %0d %0d %0d %0d",
            corr.dump.ch,
            corr.dump.gen,
            corr.dump.ms_count,
            corr.locked,
            corr.cn0,
            corr.dump.sig,
            corr.dump.quarter,
            corr.dump.jump,
            corr.dump.jump_dir
        );
        found = pop_expected(exp_q[P_CORR], want);
        check(P_CORR, found, want, got);
      end
      if (confirm_valid) begin
        got = $sformatf("F %0d %0d", confirm.job, confirm.locked);
        found = pop_expected(exp_q[P_CONF], want);
        check(P_CONF, found, want, got);
      end
      if (start_valid && start_ready) begin
        got = $sformatf(
            "P %0d %0d %0d %0d %0d %0d %0d %0d %0d",
            start.job,
            start.ch,
            start.gen,
            start.nco.carr_rate,
            start.nco.code_rate,
            start.nco.carr_phase,
            start.nco.code_frac,
            start.start_sc,
            start.refused
        );
        found = pop_expected(exp_q[P_START], want);
        check(P_START, found, want, got);
      end
      if (stat_valid) begin
        string line;
        line = $sformatf(
            "Q %0d %0d %0d %0d %0d %0d %0d %0d %0d",
            stat.locked,
            stat.bit_sync,
            stat.false_lock,
            stat.cn0,
            stat.slips,
            stat.prompt_i,
            stat.prompt_q,
            stat.carr_rate,
            stat.code_phase
        );
        for (int k = 0; k < NUM_TAPS; k++) begin
          line = {line, $sformatf(" %0d", stat.tap_amp[k])};
        end
        line = {line, $sformatf(" %0d", stat.mp_asym)};
        line = {
          line,
          $sformatf(
              " %0d %0d %0d %0d %0d",
              stat.jumps,
              stat.jump_dir,
              stat.bump,
              stat.sec_known,
              stat.sec_chip
          )
        };
        found = pop_expected(exp_q[P_STAT], want);
        check(P_STAT, found, want, line);
      end
    end
  end

  // Backpressure on the two handshaked outputs
  always @(posedge clk) begin
    upd_ready   <= ($urandom_range(99) >= bp_percent);
    start_ready <= ($urandom_range(99) >= bp_percent);
  end

  // Update interval measurement over back-to-back dumps
  longint cycle = 0;
  longint last_take = -1;
  int     intervals = 0;
  longint interval_sum = 0;
  int     interval_max = 0;
  bit     back_to_back = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (dump_valid && dump_ready) begin
      if (back_to_back && last_take >= 0) begin
        intervals++;
        interval_sum += cycle - last_take;
        if (int'(cycle - last_take) > interval_max) begin
          interval_max = int'(cycle - last_take);
        end
      end
      last_take <= cycle;
    end
  end

  // Command player
  int    cmd_fd;
  string line;
  int    code;

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Expected records up to the next reset marker
  int exp_fd;

  task automatic load_expect();
    string text;
    while ($fgets(
        text, exp_fd
    )) begin
      if (text.len() > 0 && text[text.len()-1] == "\n") begin
        text = text.substr(0, text.len() - 2);
      end
      if (text.len() == 0) continue;
      case (text[0])
        "U": exp_q[P_UPD].push_back(text);
        "K": exp_q[P_CORR].push_back(text);
        "F": exp_q[P_CONF].push_back(text);
        "P": exp_q[P_START].push_back(text);
        "Q": exp_q[P_STAT].push_back(text);
        "X": return;
        default: $fatal(1, "bad expect line %s", text);
      endcase
    end
  endtask

  initial begin
    int unsigned a[25];
    int unsigned e1_count;
    longint unsigned wide0;
    longint unsigned wide1;
    int n;
    bit power_up;

    if (!$value$plusargs("bp=%d", bp_percent)) begin
      bp_percent = 0;
    end
    void'($value$plusargs("watchdog=%d", watchdog));
    out_fd = $fopen("actual.txt", "w");
    exp_fd = $fopen("expect.txt", "r");
    if (exp_fd == 0) begin
      $fatal(1, "expect.txt missing");
    end
    load_expect();
    sc           = '0;
    dump_valid   = 1'b0;
    dump         = '0;
    lcfg_we      = 1'b0;
    lcfg_ch      = '0;
    lcfg         = '0;
    reinit_valid = 1'b0;
    reinit_ch    = '0;
    reinit_gen   = '0;
    reinit_nco   = '0;
    reinit_keep  = 1'b0;
    ho_valid     = 1'b0;
    ho           = '0;
    seed_valid   = 1'b0;
    seed         = '0;
    stat_req     = 1'b0;
    stat_ch      = '0;
    sec_code     = '0;
    sec_len      = '0;
    jump_limit   = BUMP_W'(JUMP_LIMIT_RESET);

    // Random state words, as a RAM may hold after power-up
    power_up     = $test$plusargs("power_up");
    // The macro build replaces the wrapper's own array, which the fill writes
    if (power_up) begin
`ifdef GNL_ASAP7_MACROS
      $fatal(1, "+power_up needs the RAM wrapper's own model, not the macros");
`else
      foreach (dut.u_state_ram.g_model.mem[k]) begin
        dut.u_state_ram.g_model.mem[k] = {$urandom(), $urandom()};
      end
`endif
    end
    wait_cycles(5);
    rst_n = 1'b1;

    // The reset sweep runs first, or with +power_up the commands start as soon as
    // the loop configuration is cleared
    if (power_up) begin
      while (dut.filling) @(posedge clk);
    end else begin
      wait_cycles(20);
      while (dut.disp_r != 2'd0 || dut.ri_any) @(posedge clk);
    end

    cmd_fd = $fopen("cmds.txt", "r");
    if (cmd_fd == 0) begin
      $fatal(1, "cmds.txt missing");
    end
    while ($fgets(
        line, cmd_fd
    )) begin
      if (line.len() < 2) continue;
      case (line[0])
        "C": begin
          n = $sscanf(line, "C %d %d %d %d %d %d %d %d", a[0], a[1], a[2], a[3], a[4], a[5], a[6],
                      a[7]);
          @(negedge clk);
          lcfg_we          = 1'b1;
          lcfg_ch          = CH_W'(a[0]);
          lcfg.pll_k1      = 16'(a[1]);
          lcfg.pll_k2      = 16'(a[2]);
          lcfg.fll_k1      = 16'(a[3]);
          lcfg.dll_k1      = 16'(a[4]);
          lcfg.alpha_log2  = 4'(a[5]);
          lcfg.lock_thresh = 16'(a[6]);
          lcfg.fll_en      = a[7][0];
          @(negedge clk);
          lcfg_we = 1'b0;
        end
        "R": begin
          n = $sscanf(line, "R %d %d %d %d", a[0], a[1], a[2], a[3]);
          @(negedge clk);
          reinit_valid         = 1'b1;
          reinit_ch            = CH_W'(a[0]);
          reinit_gen           = GEN_W'(a[1]);
          reinit_nco           = '0;
          reinit_nco.carr_rate = a[2];
          reinit_nco.code_rate = a[3];
          @(negedge clk);
          reinit_valid = 1'b0;
        end
        "K": begin
          // Keep reinit of a configuration commit, no rates
          n = $sscanf(line, "K %d %d", a[0], a[1]);
          @(negedge clk);
          reinit_valid = 1'b1;
          reinit_keep  = 1'b1;
          reinit_ch    = CH_W'(a[0]);
          reinit_gen   = GEN_W'(a[1]);
          reinit_nco   = '0;
          @(negedge clk);
          reinit_valid = 1'b0;
          reinit_keep  = 1'b0;
        end
        "X": begin
          // Reset in mid-traffic: whatever was still due is dropped
          n = $sscanf(line, "X %d", a[0]);
          wait_cycles(a[0]);
          @(negedge clk);
          rst_n = 1'b0;
          for (int p = 0; p < 5; p++) begin
            exp_q[p].delete();
          end
          load_expect();
          wait_cycles(4);
          @(negedge clk);
          rst_n = 1'b1;
          resets++;
          while (dut.filling) @(posedge clk);
        end
        "W": begin
          n = $sscanf(line, "W %d", a[0]);
          wait_cycles(a[0]);
        end
        "G": begin
          n = $sscanf(line, "G %d %d %d", a[0], a[1], a[2]);
          wait_cycles(GLOBALS_QUIET);
          @(negedge clk);
          sec_code   = a[0];
          sec_len    = SEC_LEN_W'(a[1]);
          jump_limit = BUMP_W'(a[2]);
        end
        "B": begin
          n = $sscanf(line, "B %d", a[0]);
          back_to_back = (a[0] != 0);
        end
        "D": begin
          n = $sscanf(
              line,
              "D %d %d %d %d %h %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              a[0],
              a[1],
              a[2],
              a[3],
              wide0,
              a[4],
              a[5],
              a[20],
              a[6],
              a[7],
              a[8],
              a[9],
              a[10],
              a[11],
              a[12],
              a[13],
              a[14],
              a[15],
              a[16],
              a[17],
              a[18],
              a[19],
              a[21],
              a[22],
              a[23],
              a[24],
              e1_count
          );
          if (n != 27) $fatal(1, "bad dump line %s", line);
          @(negedge clk);
          dump_valid      = 1'b1;
          dump.ch         = CH_W'(a[0]);
          dump.gen        = GEN_W'(a[1]);
          dump.band       = a[2][0];
          dump.partial    = a[3][0];
          dump.sc         = wide0;
          dump.ms_count   = a[4];
          dump.carr_phase = a[5];
          dump.code_frac  = a[20];
          dump.sig        = sig_type_e'(a[21][1:0]);
          dump.quarter    = QUARTER_W'(a[22]);
          dump.jump       = a[23][0];
          dump.jump_dir   = jump_dir_e'(a[24][0]);
          dump.sec_count  = SEC_W'(e1_count);
          for (int k = 0; k < NUM_TAPS; k++) begin
            dump.tap_i[k] = TAP_W'(a[6+k]);
            dump.tap_q[k] = TAP_W'(a[13+k]);
          end
          @(posedge clk);
          while (!dump_ready) @(posedge clk);
          @(negedge clk);
          dump_valid = 1'b0;
        end
        "H": begin
          n = $sscanf(line, "H %d %d %d %d %d %h %h", a[0], a[1], a[2], a[3], a[4], wide0, wide1);
          @(negedge clk);
          ho_valid       = 1'b1;
          ho             = '0;
          ho.job         = JOB_W'(a[0]);
          ho.ch          = CH_W'(a[1]);
          ho.code_bin    = BIN_W'(a[2]);
          ho.dopp_bin    = DOPP_W'(a[3]);
          ho.centre_rate = a[4];
          ho.snap_sc     = wide0;
          sc             = wide1;
          @(posedge clk);
          while (!ho_ready) @(posedge clk);
          @(negedge clk);
          ho_valid = 1'b0;
        end
        "S": begin
          n = $sscanf(line, "S %d %d %d %d %h", a[0], a[1], a[2], a[3], wide1);
          @(negedge clk);
          seed_valid     = 1'b1;
          seed.l1_ch     = CH_W'(a[0]);
          seed.l5_ch     = CH_W'(a[1]);
          seed.l5_gen    = GEN_W'(a[2]);
          seed.code_bias = a[3];
          sc             = wide1;
          @(posedge clk);
          while (!seed_ready) @(posedge clk);
          @(negedge clk);
          seed_valid = 1'b0;
        end
        "T": begin
          n = $sscanf(line, "T %d", a[0]);
          while (dut.stat_pend_r) @(posedge clk);
          @(negedge clk);
          stat_req = 1'b1;
          stat_ch  = CH_W'(a[0]);
          @(negedge clk);
          stat_req = 1'b0;
          // A host read waits for its answer, and a later reinit would win
          while (!stat_valid) @(posedge clk);
        end
        default: $fatal(1, "bad command %s", line);
      endcase
    end
    $fclose(cmd_fd);

    // Drain
    while (left() != 0 && cycle < watchdog) begin
      @(posedge clk);
    end
    wait_cycles(50);

    if (intervals > 0) begin
      $display("update interval: %0d dumps, mean %0d cycles, max %0d cycles, budget %0d",
               intervals, interval_sum / intervals, interval_max, BUDGET);
      if (interval_max > BUDGET) begin
        errors++;
        $error("update interval over budget");
      end
    end
    $display("checked %0d records, %0d upd %0d corr %0d conf %0d start %0d stat left", checked,
             exp_q[P_UPD].size(), exp_q[P_CORR].size(), exp_q[P_CONF].size(),
             exp_q[P_START].size(), exp_q[P_STAT].size());
    if (resets > 0) begin
      $display("%0d resets in mid-traffic", resets);
    end
    if (left() != 0) begin
      errors++;
      $error("expected records never came");
    end
    $fclose(out_fd);
    if (errors == 0 && checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  // Watchdog, +watchdog=N cycles for long runs
  always @(posedge clk) begin
    if (cycle > watchdog + 1000) begin
      $display("TEST FAILED (watchdog)");
      $fatal(1, "watchdog");
    end
  end

endmodule

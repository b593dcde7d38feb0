// Unit testbench for gnl_dec; outputs go to files that dec_check.py compares with the model
module tb_dec #(
    parameter bit EN_L5 = 1'b1
);
  import gnl_pkg::*;

  localparam int unsigned PAIR_LAT = 3;
  localparam int unsigned MAX_TABLE = 65536;
  localparam int unsigned RESET_CYCLES = 4;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  dec_cfg_t                      cfg;
  dec_status_t                   status;
  logic                          in_valid = 1'b0;
  iq_t                           l1 = '0;
  logic                          l1_blank = 1'b0;
  iq_t                           l5 = '0;
  logic                          l5_blank = 1'b0;
  logic                          restart = 1'b0;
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

  always #1 clk = ~clk;

  gnl_dec #(
      .EN_L5(EN_L5)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .o_status        (status),
      .i_l1_valid      (in_valid),
      .i_l1            (l1),
      .i_l1_blank      (l1_blank),
      .i_l5_valid      (in_valid),
      .i_l5            (l5),
      .i_l5_blank      (l5_blank),
      .i_sample_restart(restart),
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

  // Stimulus table, replayed cyclically
  int table_size;
  int gap_tab[MAX_TABLE];
  int l1i_tab[MAX_TABLE];
  int l1q_tab[MAX_TABLE];
  int l1b_tab[MAX_TABLE];
  int l5i_tab[MAX_TABLE];
  int l5q_tab[MAX_TABLE];
  int l5b_tab[MAX_TABLE];
  longint num_samples;
  longint cap_at[2];
  longint restart_at;
  longint reset_at;
  int restart_tight;
  int reset_capture;
  longint seg_base = 0;
  longint in_cycle[];
  longint cycle = 0;
  int errors = 0;
  int l1_fd;
  int l5_fd;
  int ev_fd;
  longint l1_pairs = 0;
  longint l5_pairs = 0;
  logic [SNAP_WORD_W-1:0] snap_ram[SNAP_DEPTH];
  int next_addr = 0;
  int writes = 0;

  task automatic fail(string text);
    $error("%s", text);
    errors++;
  endtask

  task automatic load_files();
    int fd;
    int fields[4];
    fd = $fopen("dec_tab.txt", "r");
    if (fd == 0) $fatal(1, "dec_tab.txt missing");
    void'($fscanf(fd, "%d", table_size));
    for (int k = 0; k < table_size; k++) begin
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d",
              gap_tab[k],
              l1i_tab[k],
              l1q_tab[k],
              l1b_tab[k],
              l5i_tab[k],
              l5q_tab[k],
              l5b_tab[k]
          ) != 7)
        $fatal(1, "short table");
    end
    $fclose(fd);
    fd = $fopen("dec_ctl.txt", "r");
    if (fd == 0) $fatal(1, "dec_ctl.txt missing");
    if ($fscanf(
            fd,
            "%d %d %d %d %d %d %d",
            num_samples,
            cap_at[0],
            restart_at,
            cap_at[1],
            reset_at,
            restart_tight,
            reset_capture
        ) != 7)
      $fatal(1, "short control line");
    cfg = '0;
    for (int s = 0; s < 3; s++) begin
      rq_cfg_t rq;
      void'($fscanf(fd, "%d %d %d %d", fields[0], fields[1], fields[2], fields[3]));
      rq.rq_loop_log2 = fields[0][3:0];
      rq.rq_target    = fields[1][15:0];
      rq.rq_freeze    = fields[2][0];
      rq.rq_manual    = fields[3][7:0];
      if (s == 0) cfg.l1_trk = rq;
      else if (s == 1) cfg.l1_acq = rq;
      else cfg.l5_trk = rq;
    end
    $fclose(fd);
    in_cycle = new[num_samples];
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Pairs: SC phase, order and latency
  always @(posedge clk) begin
    if (rst_n && l1_pair_valid) begin
      if (l1_pair_sc != SC_W'(l1_pairs * L1_PAIR_SAMPLES))
        fail($sformatf("L1 pair sc %0d", l1_pair_sc));
      else if (cycle - in_cycle[seg_base+l1_pair_sc+L1_PAIR_SAMPLES-1] != PAIR_LAT)
        fail($sformatf("L1 pair latency %0d", cycle - in_cycle[seg_base+l1_pair_sc+L1_PAIR_SAMPLES-1]));
      $fdisplay(l1_fd, "%0d %0d", l1_pair_sc, l1_pair);
      l1_pairs++;
    end
    if (rst_n && l5_pair_valid) begin
      if (!EN_L5) fail("L5 pair in an L1-only build");
      if (l5_pair_sc != SC_W'(l5_pairs * L5_PAIR_SAMPLES))
        fail($sformatf("L5 pair sc %0d", l5_pair_sc));
      else if (cycle - in_cycle[seg_base+l5_pair_sc+L5_PAIR_SAMPLES-1] != PAIR_LAT)
        fail($sformatf("L5 pair latency %0d", cycle - in_cycle[seg_base+l5_pair_sc+L5_PAIR_SAMPLES-1]));
      $fdisplay(l5_fd, "%0d %0d", l5_pair_sc, l5_pair);
      l5_pairs++;
    end
  end

  // Snapshot RAM and capture events
  logic busy_d = 1'b0;

  always @(posedge clk) begin
    busy_d <= cap_busy;
    if (rst_n && snap_we) begin
      if (int'(snap_addr) != next_addr)
        fail($sformatf("snapshot address %0d, expected %0d", snap_addr, next_addr));
      snap_ram[snap_addr] <= snap_wdata;
      next_addr++;
      writes++;
    end
    if (rst_n && cap_done) begin
      if (cap_busy) fail("busy with done");
      if (!busy_d) fail("done without busy");
      if (writes != (SNAP_SAMPLES + SNAP_BYTES_PER_WORD - 1) / SNAP_BYTES_PER_WORD)
        fail($sformatf("%0d snapshot writes", writes));
      $fdisplay(ev_fd, "done %0d", cap_sc);
    end
    if (rst_n && cap_abort) begin
      if (cap_busy) fail("busy with abort");
      if (!busy_d) fail("abort without busy");
      $fdisplay(ev_fd, "abort %0d", writes);
    end
  end

  initial begin
    #(2 * 64'd40_000_000);
    $error("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    int snap_fd;
    load_files();
    foreach (snap_ram[a]) snap_ram[a] = '0;
    l1_fd = $fopen("dec_l1.txt", "w");
    l5_fd = $fopen("dec_l5.txt", "w");
    ev_fd = $fopen("dec_events.txt", "w");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (longint s = 0; s < num_samples; s++) begin
      int k;
      k = int'(s % table_size);
      for (int c = 0; c < 2; c++) begin
        if (s == cap_at[c]) begin
          cap_start <= 1'b1;
          @(posedge clk);
          cap_start <= 1'b0;
          $fdisplay(ev_fd, "start %0d", s - seg_base);
          if (!cap_busy) begin
            @(posedge clk);
            if (!cap_busy) fail("busy did not rise after start");
          end
          next_addr = 0;
          writes = 0;
        end
      end

      // Sample restart, optionally with the next sample in the first cycle after the pulse
      if (s == restart_at) begin
        if (restart_tight != 0) @(posedge clk);
        restart <= 1'b1;
        @(posedge clk);
        restart <= 1'b0;
        $fdisplay(ev_fd, "restart %0d", s - seg_base);
      end

      // Core reset in the cycle after the previous sample, then sample s (and
      // optionally a capture start) in the first cycle out of reset
      if (s == reset_at) begin
        rst_n <= 1'b0;
        repeat (RESET_CYCLES) @(posedge clk);
        seg_base = s;
        l1_pairs = 0;
        l5_pairs = 0;
        next_addr = 0;
        writes = 0;
        $fdisplay(l1_fd, "reset");
        $fdisplay(l5_fd, "reset");
        $fdisplay(ev_fd, "reset %0d", s);
        rst_n <= 1'b1;
        if (reset_capture != 0) begin
          cap_start <= 1'b1;
          $fdisplay(ev_fd, "start 1");
        end
      end else if (!(s == restart_at && restart_tight != 0)) begin
        repeat (gap_tab[k] - 1) @(posedge clk);
      end
      in_valid <= 1'b1;
      l1.i     <= SMP_W'(l1i_tab[k]);
      l1.q     <= SMP_W'(l1q_tab[k]);
      l1_blank <= l1b_tab[k][0];
      l5.i     <= SMP_W'(l5i_tab[k]);
      l5.q     <= SMP_W'(l5q_tab[k]);
      l5_blank <= l5b_tab[k][0];
      in_cycle[s] = cycle + 1;
      @(posedge clk);
      in_valid <= 1'b0;
      if (s == reset_at) cap_start <= 1'b0;
    end
    repeat (20) @(posedge clk);

    $fdisplay(ev_fd, "levels %0d %0d %0d", status.l1_trk_level, status.l1_acq_level,
              status.l5_trk_level);
    $fdisplay(ev_fd, "busy %0d", cap_busy);
    snap_fd = $fopen("dec_snap.txt", "w");
    for (int a = 0; a < SNAP_DEPTH; a++) $fdisplay(snap_fd, "%h", snap_ram[a]);
    $fclose(snap_fd);
    $fclose(l1_fd);
    $fclose(l5_fd);
    $fclose(ev_fd);
    $display("L1 pairs %0d, L5 pairs %0d, errors %0d", l1_pairs, l5_pairs, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

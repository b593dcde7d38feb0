// Scoreboard test of gnl_async_fifo under unrelated clocks, overflow and resets
`timescale 1ps / 1ps
module tb_async_fifo #(
    parameter int unsigned DEPTH = 16
);

  localparam int unsigned WIDTH = 24;

  // Knobs
  int unsigned             wr_period = 10000;
  int unsigned             rd_period = 7300;
  int unsigned             rd_ready_pct = 60;
  int unsigned             wr_valid_pct = 100;
  int unsigned             resets = 6;
  int unsigned             wr_cycles = 40000;
  int unsigned             seed = 1;
  int unsigned             min_drops = 0;

  logic                    wr_clk = 1'b0;
  logic                    rd_clk = 1'b0;
  logic                    wr_rst_n = 1'b0;
  logic                    rd_rst_n = 1'b0;
  logic                    wr_valid;
  logic        [WIDTH-1:0] wr_data;
  logic                    wr_ready;
  logic                    wr_overflow;
  logic                    wr_run;
  logic                    rd_valid;
  logic        [WIDTH-1:0] rd_data;
  logic                    rd_lost;
  logic                    rd_ready;
  logic                    rd_restart;

  gnl_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_wr_clk     (wr_clk),
      .i_wr_rst_n   (wr_rst_n),
      .i_wr_valid   (wr_valid),
      .i_wr_data    (wr_data),
      .o_wr_ready   (wr_ready),
      .o_wr_overflow(wr_overflow),
      .o_wr_run     (wr_run),
      .i_rd_clk     (rd_clk),
      .i_rd_rst_n   (rd_rst_n),
      .o_rd_valid   (rd_valid),
      .o_rd_data    (rd_data),
      .o_rd_lost    (rd_lost),
      .i_rd_ready   (rd_ready),
      .o_rd_restart (rd_restart)
  );

  // Clocks
  initial begin
    void'($value$plusargs("wr_period=%d", wr_period));
    void'($value$plusargs("rd_period=%d", rd_period));
    void'($value$plusargs("rd_ready_pct=%d", rd_ready_pct));
    void'($value$plusargs("wr_valid_pct=%d", wr_valid_pct));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("wr_cycles=%d", wr_cycles));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("min_drops=%d", min_drops));
    process::self().srandom(seed);
    fork
      forever #(wr_period / 2) wr_clk = ~wr_clk;
      begin
        #(rd_period / 3);
        forever #(rd_period / 2) rd_clk = ~rd_clk;
      end
    join_none
  end

  // Scoreboard state
  typedef struct {
    logic [WIDTH-1:0] data;
    int unsigned      segment;
    bit               lost;
    bit               first;
  } entry_t;

  entry_t                  expected_q             [$];
  int unsigned             segment = 0;
  bit                      wr_run_d = 1'b0;
  bit                      dropped = 1'b0;
  bit                      first_pending = 1'b0;
  int unsigned             accepted = 0;
  int unsigned             drops = 0;
  int unsigned             popped = 0;
  int unsigned             lost_flags = 0;
  int unsigned             restarts_seen = 0;
  int unsigned             errors = 0;
  int unsigned             last_segment = 0;
  bit                      restart_pending = 1'b1;
  bit                      stop_writes = 1'b0;
  bit                      stop_resets = 1'b0;
  bit                      drain = 1'b0;
  longint                  pop_times              [$];

  // Write side driver and monitor
  logic        [WIDTH-1:0] counter = '0;

  always @(posedge wr_clk) begin
    int unsigned occupancy;
    int unsigned recent;
    if (!wr_rst_n && (wr_ready || wr_run)) begin
      $error("write side offers a transfer in reset");
      errors++;
    end
    if (wr_run && !wr_run_d) begin
      segment++;
      dropped = 1'b0;
      first_pending = 1'b1;
    end
    wr_run_d = wr_run;
    if (wr_valid && wr_ready) begin
      expected_q.push_back('{data: wr_data, segment: segment, lost: dropped,
                           first: first_pending});
      dropped = 1'b0;
      first_pending = 1'b0;
      accepted++;
    end else if (wr_valid && wr_run) begin
      // A drop is legal only when the FIFO really holds about DEPTH entries of
      // this segment, allowing for pops still on their way to the write side.
      occupancy = 0;
      foreach (expected_q[k]) if (expected_q[k].segment == segment) occupancy++;
      recent = 0;
      foreach (pop_times[k]) if (pop_times[k] > $time - 4 * rd_period - 2 * wr_period) recent++;
      if (occupancy + recent < DEPTH) begin
        $error("write dropped with only %0d entries held and %0d recent pops", occupancy, recent);
        errors++;
      end
      dropped = 1'b1;
      drops++;
    end
    counter  <= counter + 1'b1;
    wr_data  <= counter;
    wr_valid <= !stop_writes && ($urandom_range(99) < wr_valid_pct);
  end

  // Read side driver and monitor
  always @(posedge rd_clk) begin
    entry_t head;
    if (!rd_rst_n && rd_valid) begin
      $error("read side offers a transfer in reset");
      errors++;
    end
    if (!rd_rst_n) restart_pending = 1'b1;
    if (rd_restart) begin
      restart_pending = 1'b1;
      restarts_seen++;
    end
    if (rd_valid && rd_ready) begin
      popped++;
      pop_times.push_back($time);
      while (pop_times.size() > 64) void'(pop_times.pop_front());
      if (restart_pending) begin
        while (expected_q.size() > 0 && expected_q[0].segment <= last_segment && popped > 1)
        void'(expected_q.pop_front());
        while (expected_q.size() > 0 && expected_q[0].data != rd_data && !expected_q[0].first)
        void'(expected_q.pop_front());
      end
      if (expected_q.size() == 0) begin
        $error("popped %h with nothing expected", rd_data);
        errors++;
      end else begin
        head = expected_q.pop_front();
        if (head.data != rd_data) begin
          $error("popped %h, expected %h (segment %0d)", rd_data, head.data, head.segment);
          errors++;
        end
        if (head.lost != rd_lost) begin
          $error("entry %h lost bit %0b, expected %0b", rd_data, rd_lost, head.lost);
          errors++;
        end
        if (restart_pending && !head.first) begin
          $error("first entry after a restart %h was not the first accepted", rd_data);
          errors++;
        end
        if (!restart_pending && head.segment != last_segment) begin
          $error("segment changed without a restart at %h", rd_data);
          errors++;
        end
        last_segment = head.segment;
        lost_flags += int'(rd_lost);
      end
      restart_pending = 1'b0;
    end
    rd_ready <= drain || ($urandom_range(99) < rd_ready_pct);
  end

  // Reset schedule
  int unsigned resets_done = 0;

  task automatic reset_write(int unsigned cycles);
    @(posedge wr_clk) wr_rst_n <= 1'b0;
    repeat (cycles) @(posedge wr_clk);
    wr_rst_n <= 1'b1;
  endtask

  task automatic reset_read(int unsigned cycles);
    @(posedge rd_clk) rd_rst_n <= 1'b0;
    repeat (cycles) @(posedge rd_clk);
    rd_rst_n <= 1'b1;
  endtask

  initial begin
    int unsigned kind;
    wr_valid = 1'b0;
    rd_ready = 1'b0;
    #1;
    fork
      reset_write(4);
      reset_read(4);
    join
    repeat (wr_cycles / (resets + 1)) @(posedge wr_clk);
    for (int unsigned r = 0; r < resets; r++) begin
      kind = r % 3;
      if (kind == 0) reset_write(1 + $urandom_range(7));
      else if (kind == 1) reset_read(1 + $urandom_range(7));
      else
        fork
          reset_write(1 + $urandom_range(5));
          reset_read(1 + $urandom_range(5));
        join
      resets_done++;
      repeat (wr_cycles / (resets + 1)) @(posedge wr_clk);
    end

    // Drain
    stop_writes = 1'b1;
    repeat (4) @(posedge wr_clk);
    drain = 1'b1;
    repeat (200) @(posedge rd_clk);
    repeat (8) @(posedge wr_clk);

    foreach (expected_q[k]) begin
      if (expected_q[k].segment == segment) begin
        $error("entry %h of the last segment never read", expected_q[k].data);
        errors++;
      end
    end
    if (segment != resets + 1) begin
      $error("%0d write segments for %0d resets", segment, resets);
      errors++;
    end
    if (drops < min_drops) begin
      $error("only %0d overflow drops, wanted at least %0d", drops, min_drops);
      errors++;
    end
    if (drops > 0 && lost_flags == 0) begin
      $error("overflow drops seen but no lost bit read");
      errors++;
    end
    if (popped < wr_cycles / 8) begin
      $error("only %0d entries read", popped);
      errors++;
    end
    $display("accepted %0d popped %0d drops %0d lost flags %0d segments %0d restarts %0d",
             accepted, popped, drops, lost_flags, segment, restarts_seen);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // Watchdog
  initial begin
    #(64'(wr_cycles) * wr_period * 3 + 64'd100_000_000);
    $error("watchdog expired");
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule

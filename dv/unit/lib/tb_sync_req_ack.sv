// Whole-word delivery through gnl_sync_req_ack under unrelated clocks and resets
`timescale 1ps / 1ps
module tb_sync_req_ack;

  localparam int unsigned WIDTH = 32;

  int unsigned             src_period = 2036;
  int unsigned             dst_period = 24440;
  int unsigned             words = 2000;
  int unsigned             resets = 8;
  int unsigned             seed = 1;
  int unsigned             offer_pct = 25;
  int unsigned             reset_side = 0;
  bit                      stall = 1'b0;

  logic                    src_clk = 1'b0;
  logic                    dst_clk = 1'b0;
  bit                      src_clk_run = 1'b1;
  bit                      dst_clk_run = 1'b1;
  logic                    src_rst_n = 1'b0;
  logic                    dst_rst_n = 1'b0;
  logic                    src_valid = 1'b0;
  logic        [WIDTH-1:0] src_data = '0;
  logic                    src_busy;
  logic                    dst_valid;
  logic        [WIDTH-1:0] dst_data;

  gnl_sync_req_ack #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_src_clk  (src_clk),
      .i_src_rst_n(src_rst_n),
      .i_src_valid(src_valid),
      .i_src_data (src_data),
      .o_src_busy (src_busy),
      .i_dst_clk  (dst_clk),
      .i_dst_rst_n(dst_rst_n),
      .o_dst_valid(dst_valid),
      .o_dst_data (dst_data)
  );

  // Clocks, each of which can be stopped at its current level
  initial begin
    void'($value$plusargs("src_period=%d", src_period));
    void'($value$plusargs("dst_period=%d", dst_period));
    void'($value$plusargs("words=%d", words));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("offer_pct=%d", offer_pct));
    void'($value$plusargs("reset_side=%d", reset_side));
    stall = $test$plusargs("stall");
    process::self().srandom(seed);
    fork
      forever begin
        #(src_period / 2);
        if (src_clk_run) src_clk = ~src_clk;
      end
      begin
        #(dst_period / 5);
        forever begin
          #(dst_period / 2);
          if (dst_clk_run) dst_clk = ~dst_clk;
        end
      end
    join_none
  end

  // Scoreboard. A word may be lost only if a reset of either side began
  // after it was accepted, or it was accepted before the source could have
  // seen the end of a reset (four cycles of each clock after the release).
  logic        [WIDTH-1:0] sent_q                [$];
  time                     sent_time_q           [$];
  int                      last_index = -1;
  int unsigned             received = 0;
  int unsigned             lost = 0;
  int unsigned             errors = 0;
  bit                      in_reset = 1'b0;
  time                     loss_window_end = 0;
  logic        [WIDTH-1:0] dst_data_d = '0;
  logic                    dst_rst_n_d = 1'b0;

  always @(posedge src_clk) begin
    if (src_rst_n && src_valid && !src_busy) begin
      sent_q.push_back(src_data);
      sent_time_q.push_back($time);
    end
    src_valid <= 1'b0;
    if (src_rst_n && !src_busy && !src_valid && $urandom_range(
            99
        ) < offer_pct && sent_q.size() < words) begin
      src_valid <= 1'b1;
      src_data  <= $urandom();
    end
  end

  function automatic bit loss_allowed(int index);
    return in_reset || sent_time_q[index] < loss_window_end;
  endfunction

  always @(posedge dst_clk) begin
    int found;
    if (dst_rst_n && dst_rst_n_d && !dst_valid && dst_data !== dst_data_d) begin
      $error("destination word changed without a valid strobe: %h -> %h", dst_data_d, dst_data);
      errors++;
    end
    if (dst_valid) begin
      found = -1;
      for (int k = (last_index < 0) ? 0 : last_index; k < sent_q.size(); k++) begin
        if (sent_q[k] == dst_data) begin
          found = k;
          break;
        end
      end
      if (found < 0) begin
        $error("received %h, which was never sent or is out of order", dst_data);
        errors++;
      end else if (found == last_index) begin
        $error("word %0d delivered twice", found);
        errors++;
      end else begin
        for (int k = last_index + 1; k < found; k++) begin
          if (!loss_allowed(k)) begin
            $error("word %0d lost outside a reset", k);
            errors++;
          end
          lost++;
        end
        last_index = found;
        received++;
      end
    end
    dst_data_d  = dst_data;
    dst_rst_n_d = dst_rst_n;
  end

  // Resets, optionally with the other side's clock stopped across them
  task automatic reset_src(int unsigned cycles);
    @(posedge src_clk) src_rst_n <= 1'b0;
    repeat (cycles) @(posedge src_clk);
    src_rst_n <= 1'b1;
  endtask

  task automatic reset_dst(int unsigned cycles);
    @(posedge dst_clk) dst_rst_n <= 1'b0;
    repeat (cycles) @(posedge dst_clk);
    dst_rst_n <= 1'b1;
  endtask

  task automatic reset_one(bit dst_side);
    bit stop_other;
    stop_other = stall && $urandom_range(1) == 1;
    in_reset   = 1'b1;
    if (dst_side) begin
      if (stop_other) src_clk_run = 1'b0;
      reset_dst(1 + $urandom_range(3));
      if (stop_other) begin
        #($urandom_range(dst_period * 6));
        src_clk_run = 1'b1;
      end
    end else begin
      if (stop_other) dst_clk_run = 1'b0;
      reset_src(1 + $urandom_range(6));
      if (stop_other) begin
        #($urandom_range(src_period * 6));
        dst_clk_run = 1'b1;
      end
    end
    loss_window_end = $time + 4 * (src_period + dst_period);
    in_reset = 1'b0;
  endtask

  initial begin
    fork
      reset_src(4);
      reset_dst(4);
    join
    for (int unsigned r = 0; r < resets; r++) begin
      wait (sent_q.size() >= words * (r + 1) / (resets + 1));
      #($urandom_range(dst_period * 4));
      case (reset_side)
        1: reset_one(1'b0);
        2: reset_one(1'b1);
        3: reset_one($urandom_range(1));
        default: reset_one(r % 2 == 1);
      endcase
    end
    wait (sent_q.size() >= words);
    repeat (10) @(posedge src_clk);
    repeat (20) @(posedge dst_clk);
    if (last_index != int'(sent_q.size()) - 1) begin
      $error("last word sent was %0d, last received %0d", sent_q.size() - 1, last_index);
      errors++;
    end
    if (received < words * 9 / 10) begin
      $error("only %0d of %0d words received", received, words);
      errors++;
    end
    $display("sent %0d received %0d lost in resets %0d", sent_q.size(), received, lost);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(64'(words) * (src_period + dst_period) * 20 + 64'd10_000_000);
    $error("watchdog expired");
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule

// Whole-word delivery through gnl_sync_req_ack under unrelated clocks and resets
`timescale 1ps / 1ps
module tb_sync_req_ack;

  localparam int unsigned WIDTH = 32;

  int unsigned             src_period = 2036;
  int unsigned             dst_period = 24440;
  int unsigned             words = 2000;
  int unsigned             resets = 8;
  int unsigned             seed = 1;

  logic                    src_clk = 1'b0;
  logic                    dst_clk = 1'b0;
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

  initial begin
    void'($value$plusargs("src_period=%d", src_period));
    void'($value$plusargs("dst_period=%d", dst_period));
    void'($value$plusargs("words=%d", words));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    fork
      forever #(src_period / 2) src_clk = ~src_clk;
      begin
        #(dst_period / 5);
        forever #(dst_period / 2) dst_clk = ~dst_clk;
      end
    join_none
  end

  // Scoreboard
  logic        [WIDTH-1:0] sent_q                [$];
  int                      last_index = -1;
  int unsigned             received = 0;
  int unsigned             errors = 0;
  bit                      src_reset_seen = 1'b0;
  bit                      dst_reset_seen = 1'b0;
  logic        [WIDTH-1:0] dst_data_d = '0;
  logic                    dst_rst_n_d = 1'b0;

  always @(posedge src_clk) begin
    if (!src_rst_n) src_reset_seen = 1'b1;
    if (src_rst_n && src_valid && !src_busy) sent_q.push_back(src_data);
    src_valid <= 1'b0;
    if (src_rst_n && !src_busy && !src_valid && $urandom_range(
            3
        ) == 0 && sent_q.size() < words) begin
      src_valid <= 1'b1;
      src_data  <= $urandom();
    end
  end

  always @(posedge dst_clk) begin
    int found;
    if (!dst_rst_n) dst_reset_seen = 1'b1;
    if (dst_rst_n && dst_rst_n_d && !dst_valid && dst_data !== dst_data_d) begin
      $error("destination word changed without a valid strobe: %h -> %h rst %b", dst_data_d,
             dst_data, dst_rst_n);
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
      end else if (found == last_index && !dst_reset_seen) begin
        $error("word %0d delivered twice", found);
        errors++;
      end else if (found > last_index + 1 && !src_reset_seen) begin
        $error("words %0d to %0d skipped", last_index + 1, found - 1);
        errors++;
      end else begin
        last_index = found;
        received++;
        src_reset_seen = 1'b0;
        dst_reset_seen = 1'b0;
      end
    end
    dst_data_d  = dst_data;
    dst_rst_n_d = dst_rst_n;
  end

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

  initial begin
    fork
      reset_src(4);
      reset_dst(4);
    join
    for (int unsigned r = 0; r < resets; r++) begin
      wait (sent_q.size() >= words * (r + 1) / (resets + 1));
      #($urandom_range(dst_period * 4));
      if (r % 2 == 0) reset_src(1 + $urandom_range(6));
      else reset_dst(1 + $urandom_range(3));
    end
    wait (sent_q.size() >= words);
    repeat (20) @(posedge dst_clk);
    if (last_index != int'(sent_q.size()) - 1) begin
      $error("last word sent was %0d, last received %0d", sent_q.size() - 1, last_index);
      errors++;
    end
    if (received < words * 9 / 10) begin
      $error("only %0d of %0d words received", received, words);
      errors++;
    end
    $display("sent %0d received %0d", sent_q.size(), received);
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

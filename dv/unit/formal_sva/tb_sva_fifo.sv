// Two-clock random traffic through gnl_async_fifo under the tagged-word properties
`timescale 1ps / 1ps
module tb_sva_fifo #(
    parameter int unsigned DEPTH = 16
);

  localparam int unsigned WIDTH = 16;
  localparam int unsigned INDEX_W = 10;
  localparam int unsigned SEG_W = WIDTH - INDEX_W;
  localparam logic [1:0] RD_RUN = 2'd3;

  int unsigned wr_period = 10000;
  int unsigned rd_period = 7300;
  int unsigned wr_cycles = 40000;
  int unsigned resets = 20;
  int unsigned seed = 1;

  logic             wr_clk = 1'b0;
  logic             rd_clk = 1'b0;
  logic             wr_rst_n = 1'b0;
  logic             rd_rst_n = 1'b0;
  logic             wr_valid = 1'b0;
  logic [WIDTH-1:0] wr_data;
  logic             wr_ready;
  logic             wr_overflow;
  logic             wr_run;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic             rd_lost;
  logic             rd_ready = 1'b0;
  logic             rd_restart;

  gnl_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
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

  // Write segments: every accepted word carries its segment and index
  logic [SEG_W-1:0]   segment = '0;
  logic [INDEX_W-1:0] wr_index = '0;
  logic               wr_dropped = 1'b0;
  logic               wr_run_prev = 1'b0;
  logic               lost_at[1 << INDEX_W];
  int unsigned        drops = 0;

  assign wr_data = {segment, wr_index};

  always @(posedge wr_clk) begin
    wr_run_prev <= wr_run;
    if (!wr_rst_n || (wr_run_prev && !wr_run)) segment <= segment + 1'b1;
    if (!wr_run) begin
      wr_index   <= '0;
      wr_dropped <= 1'b0;
    end else if (wr_valid && wr_ready) begin
      lost_at[wr_index] <= wr_dropped;
      wr_index <= wr_index + 1'b1;
      wr_dropped <= 1'b0;
    end else if (wr_valid) begin
      wr_dropped <= 1'b1;
    end
    if (wr_overflow) drops <= drops + 1;
  end

  // Read runs: tied to a segment once its request has been seen while the
  // read side waits or acknowledges
  logic [1:0][SEG_W-1:0] seen_segment;
  logic [SEG_W-1:0]      read_segment;
  logic                  associated = 1'b0;
  logic [INDEX_W-1:0]    rd_index = '0;
  int unsigned           checked = 0;

  always @(posedge rd_clk) begin
    seen_segment <= {seen_segment[0], segment};
    if (!rd_rst_n) associated <= 1'b0;
    else if (u_fifo.rd_state_r != RD_RUN && u_fifo.rd_wr_req_sync) begin
      associated   <= 1'b1;
      read_segment <= seen_segment[1];
    end
    if (!rd_rst_n || u_fifo.rd_state_r != RD_RUN) rd_index <= '0;
    else if (rd_valid && rd_ready) begin
      rd_index <= rd_index + 1'b1;
      if (associated && read_segment == segment) checked <= checked + 1;
    end
  end

  logic current;
  assign current = associated && read_segment == segment;

  a_word_in_order :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    rd_valid && rd_ready && current |-> rd_data == {segment, rd_index});
  a_lost_flag :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    rd_valid && rd_ready && current |-> rd_lost == lost_at[rd_index]);
  a_no_overrun :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    rd_valid && current |-> INDEX_W'(wr_index - rd_index) <= INDEX_W'(DEPTH) && wr_index != rd_index);

  // Pops of the current segment as the write side sees them, three write
  // edges late like its pointer synchronizer. A view left from another
  // segment only makes the drop check below weaker.
  logic [INDEX_W-1:0] popped;
  logic [INDEX_W-1:0] popped_view[3];

  assign popped = current ? rd_index : '0;

  always @(posedge wr_clk) popped_view <= '{popped, popped_view[0], popped_view[1]};

  a_drop_full :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
    wr_overflow |-> INDEX_W'(wr_index - popped_view[2]) >= INDEX_W'(DEPTH));

  // Clocks, stimulus and resets
  always #(wr_period / 2) wr_clk = ~wr_clk;
  always #(rd_period / 2) rd_clk = ~rd_clk;

  always @(posedge wr_clk) wr_valid <= ($urandom_range(3) != 0);
  always @(posedge rd_clk) rd_ready <= ($urandom_range(2) != 0);

  initial begin
    void'($value$plusargs("wr_period=%d", wr_period));
    void'($value$plusargs("rd_period=%d", rd_period));
    void'($value$plusargs("wr_cycles=%d", wr_cycles));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (4) @(posedge wr_clk);
    @(posedge rd_clk) rd_rst_n <= 1'b1;
    @(posedge wr_clk) wr_rst_n <= 1'b1;
  end

  // Resets of either side or both, at random points and lengths
  initial begin
    repeat (8) @(posedge wr_clk);
    for (int r = 0; r < resets; r++) begin
      int unsigned which;
      repeat ($urandom_range(wr_cycles / (resets + 1))) @(posedge wr_clk);
      which = $urandom_range(2);
      fork
        if (which != 1) begin
          @(posedge wr_clk) wr_rst_n <= 1'b0;
          repeat ($urandom_range(3)) @(posedge wr_clk);
          @(posedge wr_clk) wr_rst_n <= 1'b1;
        end
        if (which != 0) begin
          @(posedge rd_clk) rd_rst_n <= 1'b0;
          repeat ($urandom_range(3)) @(posedge rd_clk);
          @(posedge rd_clk) rd_rst_n <= 1'b1;
        end
      join
    end
  end

  initial begin
    #(longint'(wr_cycles) * wr_period);
    $display("%0d pops checked, %0d words dropped at a full FIFO", checked, drops);
    if (checked < wr_cycles / 8) begin
      $error("too few pops checked");
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  initial begin
    #(longint'(wr_cycles) * wr_period * 2 + 1000000);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule

// Read reset during the handshake, then a write reset that the read side misses
`timescale 1ps / 1ps
module tb_sva_fifo_stale_ack;

  localparam int unsigned WIDTH = 8;

  logic             wr_clk = 1'b0;
  logic             rd_clk = 1'b0;
  logic             wr_rst_n = 1'b0;
  logic             rd_rst_n = 1'b0;
  logic             wr_valid = 1'b0;
  logic [WIDTH-1:0] wr_data = '0;
  logic             wr_ready;
  logic             wr_overflow;
  logic             wr_run;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic             rd_lost;
  logic             rd_ready = 1'b0;
  logic             rd_restart;

  gnl_async_fifo #(
      .WIDTH(WIDTH)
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

  // Every accepted word may be popped at most once, so pops never outrun pushes
  int unsigned pushed = 0;
  int unsigned popped = 0;
  int unsigned errors = 0;

  always @(posedge wr_clk) begin
    if (wr_valid && wr_ready) begin
      pushed <= pushed + 1;
      wr_data <= wr_data + 1'b1;
    end
  end

  always @(posedge rd_clk) begin
    if (rd_valid && rd_ready) begin
      popped <= popped + 1;
      if (popped + 1 > pushed || $isunknown(rd_data)) begin
        $error("pop %0d with %0d words accepted, data %h", popped + 1, pushed, rd_data);
        errors <= errors + 1;
      end
    end
  end

  // One step of the formal trace. The inputs change well before the edges,
  // and clocks that tick in the same step rise together.
  task automatic step(input bit wr_edge, input bit rd_edge, input bit wr_rst_value, input bit rd_rst_value,
                      input bit valid, input bit ready);
    if (wr_edge) begin
      wr_rst_n = wr_rst_value;
      wr_valid = valid;
    end
    if (rd_edge) begin
      rd_rst_n = rd_rst_value;
      rd_ready = ready;
    end
    #1000;
    wr_clk = wr_edge;
    rd_clk = rd_edge;
    #1000;
    wr_clk = 1'b0;
    rd_clk = 1'b0;
  endtask

  initial begin
    // Both sides in reset, then the read side leaves reset and acknowledges
    step(1, 1, 0, 0, 0, 0);
    step(0, 1, 0, 1, 0, 0);
    step(0, 1, 0, 1, 0, 0);
    step(0, 1, 0, 1, 0, 0);

    // Read reset while in RD_ACK. The write side samples the acknowledge high,
    // low and high again, so it passes WR_RELEASE and enters WR_RUN while the
    // read side is back in RD_ACK.
    step(1, 1, 1, 0, 0, 0);
    step(0, 1, 0, 1, 0, 0);
    step(1, 1, 1, 1, 0, 0);
    step(0, 1, 0, 1, 0, 0);
    step(1, 1, 1, 1, 0, 0);
    step(1, 1, 1, 1, 0, 0);

    // One word, then a write reset while the read clock stalls. The write
    // side sees the old acknowledge at once, so its request is too short for
    // the read side to sample.
    step(1, 0, 1, 1, 1, 1);
    step(1, 1, 0, 1, 0, 1);
    step(1, 0, 1, 1, 0, 1);
    step(1, 0, 1, 1, 0, 1);
    step(1, 0, 1, 1, 0, 1);

    // Both clocks run and the read side pops
    repeat (20) step(1, 1, 1, 1, 0, 1);

    // Then words flow again, so the run also shows the FIFO recovered
    repeat (60) step(1, 1, 1, 1, 1, 1);
    repeat (20) step(1, 1, 1, 1, 0, 1);

    $display("%0d words accepted, %0d popped", pushed, popped);
    if (errors != 0 || popped > pushed || popped == 0) $display("TEST FAILED");
    else $display("TEST PASSED");
    $finish;
  end

endmodule

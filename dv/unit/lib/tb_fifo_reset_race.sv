// Read reset in mid-handshake, then a write reset while the read clock stalls
`timescale 1ps / 1ps
module tb_fifo_reset_race;

  localparam int unsigned WIDTH = 24;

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

  // Scoreboard. Every accepted word carries the next number, so the words
  // popped must be accepted ones, each at most once and in order. Words may
  // be lost at a reset but never invented or repeated.
  int unsigned accepted = 0;
  int unsigned popped = 0;
  int unsigned errors = 0;
  int          last_popped = -1;

  always @(posedge wr_clk) begin
    if (wr_valid && wr_ready) begin
      accepted <= accepted + 1;
      wr_data  <= wr_data + 1'b1;
    end
  end

  always @(posedge rd_clk) begin
    if (rd_valid && rd_ready) begin
      popped <= popped + 1;
      if ($isunknown(rd_data) || int'(rd_data) >= accepted || int'(rd_data) <= last_popped) begin
        $error("popped %h after %0d, with %0d words accepted", rd_data, last_popped, accepted);
        errors <= errors + 1;
      end
      last_popped <= int'(rd_data);
    end
  end

  // Clock edges are placed by hand, so a stall is simply a run of edges on
  // one side only. Inputs change halfway between edges.
  task automatic edges(input bit wr_edge, input bit rd_edge);
    #1000;
    wr_clk = wr_edge;
    rd_clk = rd_edge;
    #1000;
    wr_clk = 1'b0;
    rd_clk = 1'b0;
  endtask

  task automatic run_both(input int unsigned count);
    repeat (count) edges(1, 1);
  endtask

  // One edge of either clock or both, chosen at random
  task automatic random_edges(input int unsigned count);
    repeat (count) begin
      case ($urandom_range(2))
        0: edges(1, 0);
        1: edges(0, 1);
        default: edges(1, 1);
      endcase
    end
  endtask

  // One case: a fresh start, a one-edge read reset somewhere around the
  // read side's answer while the edges of both clocks interleave at random,
  // words pushed once the write side runs, then a write reset with the read
  // clock stopped for a number of write edges.
  task automatic race(input int unsigned reset_step, input int unsigned pushes, input int unsigned stall);
    int unsigned guard;

    wr_valid = 1'b0;
    rd_ready = 1'b0;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    run_both(2);
    rd_rst_n = 1'b1;
    wr_rst_n = 1'b1;

    // Wait for the read side's answer, then reset it in mid-handshake
    guard = 0;
    while (u_fifo.rd_req_r && guard < 200) begin
      random_edges(1);
      guard++;
    end
    random_edges(reset_step);
    rd_rst_n = 1'b0;
    edges($urandom_range(1), 1);
    rd_rst_n = 1'b1;
    random_edges(8);

    // Push once the write side runs, the read side not popping yet
    guard = 0;
    while (!wr_run && guard < 400) begin
      random_edges(1);
      guard++;
    end
    if (!wr_run) begin
      $error("write side did not run after the read reset");
      errors++;
    end
    wr_valid = 1'b1;
    random_edges(pushes);
    wr_valid = 1'b0;

    // Write reset with the read clock stalled, then both clocks run again
    wr_rst_n = 1'b0;
    edges(1, 0);
    wr_rst_n = 1'b1;
    repeat (stall) edges(1, 0);
    rd_ready = 1'b1;
    wr_valid = 1'b1;
    random_edges(160);
    wr_valid = 1'b0;
    random_edges(80);
  endtask

  initial begin
    int unsigned seed = 1;
    int unsigned cases = 2000;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cases=%d", cases));
    void'($urandom(seed));
    for (int unsigned index = 0; index < cases; index++) begin
      race($urandom_range(6), $urandom_range(1, 4), $urandom_range(8));
    end

    $display("%0d cases, %0d words accepted, %0d popped", cases, accepted, popped);
    if (errors != 0 || popped == 0) $display("TEST FAILED");
    else $display("TEST PASSED");
    $finish;
  end

endmodule

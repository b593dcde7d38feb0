// Two-tag proof harness for gnl_async_fifo
module gnl_fifo_order_check #(
    parameter int unsigned DEPTH = 4
) (
    input logic i_wr_clk,
    input logic i_rd_clk,
    input logic i_wr_rst_n,
    input logic i_rd_rst_n,
    input logic i_wr_valid,
    input logic i_rd_ready,
    input logic i_pick_first,
    input logic i_pick_second
);

  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned PW = AW + 1;
  localparam logic [1:0] MARK_NONE = 2'b00;
  localparam logic [1:0] MARK_FIRST = 2'b01;
  localparam logic [1:0] MARK_SECOND = 2'b10;

  // A clock input high in a solver step is a rising edge of that clock in
  // that step (see clock_tick.v), so both clocks are free and may also rise
  // together.
  logic wr_tick;
  logic rd_tick;

  assign wr_tick = i_wr_clk;
  assign rd_tick = i_rd_clk;

  logic [1:0] wr_data;
  logic       wr_ready;
  logic       wr_overflow;
  logic       wr_run;
  logic       rd_valid;
  logic [1:0] rd_data;
  logic       rd_lost;
  logic       rd_restart;

  gnl_async_fifo #(
      .WIDTH(2),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_wr_clk     (i_wr_clk),
      .i_wr_rst_n   (i_wr_rst_n),
      .i_wr_valid   (i_wr_valid),
      .i_wr_data    (wr_data),
      .o_wr_ready   (wr_ready),
      .o_wr_overflow(wr_overflow),
      .o_wr_run     (wr_run),
      .i_rd_clk     (i_rd_clk),
      .i_rd_rst_n   (i_rd_rst_n),
      .o_rd_valid   (rd_valid),
      .o_rd_data    (rd_data),
      .o_rd_lost    (rd_lost),
      .i_rd_ready   (i_rd_ready),
      .o_rd_restart (rd_restart)
  );

  // Both sides start in reset, and with ONE_RESET they are never reset again
  logic wr_reset_seen = 1'b0;
  logic rd_reset_seen = 1'b0;
  logic started;

  always_ff @(posedge i_wr_clk) if (!i_wr_rst_n) wr_reset_seen <= 1'b1;
  always_ff @(posedge i_rd_clk) if (!i_rd_rst_n) rd_reset_seen <= 1'b1;

  assign started = wr_reset_seen && rd_reset_seen;

`ifdef SKEW
  // The read pointer reaches the write side as a whole sample, new or one
  // edge late, and never late at two edges in a row. The read clock can move
  // it several steps between two write edges, and bits late on their own
  // would then mix samples into a pointer that it never held.
  logic [PW-1:0] rd_ptr_sample;
  logic [PW-1:0] rd_ptr_hold;
  logic [PW-1:0] rd_ptr_late;

  for (genvar bit_index = 0; bit_index < PW; bit_index++) begin : g_rd_ptr_sample
    assign rd_ptr_sample[bit_index] = u_fifo.g_wr_ptr_sync[bit_index].u_sync.sync_r[0];
    assign rd_ptr_hold[bit_index] = u_fifo.g_wr_ptr_sync[bit_index].u_sync.hold;
    assign rd_ptr_late[bit_index] = u_fifo.g_wr_ptr_sync[bit_index].u_sync.late_r;
  end

  always_comb begin
    assume (rd_ptr_hold == '0 || (rd_ptr_hold == (u_fifo.rd_gray_r ^ rd_ptr_sample) && rd_ptr_late == '0));
  end
`endif

  always_comb begin
    if (!started) assume (!i_wr_rst_n && !i_rd_rst_n);
    assume (wr_tick || rd_tick);
`ifdef ONE_RESET
    if (started) assume (i_wr_rst_n && i_rd_rst_n);
`endif
  end

  // Clock ratio. With READ_FAST a read edge comes after each write edge and
  // before or with the next one. The read side flips its mark on an edge once
  // the write side has seen the last flip, so the two differ while a read
  // edge is still unanswered.
  logic rd_mark = 1'b0;
  logic rd_mark_seen = 1'b0;
  logic rd_mark_next;

  assign rd_mark_next = rd_tick && rd_mark == rd_mark_seen ? !rd_mark : rd_mark;

  always_ff @(posedge i_wr_clk) rd_mark_seen <= rd_mark_next;
  always_ff @(posedge i_rd_clk) rd_mark <= rd_mark_next;

  always_comb begin
`ifdef READ_FAST
    if (wr_tick && !rd_tick) assume (rd_mark != rd_mark_seen);
`endif
  end

  // Tagged words. The solver picks two accepted words, the first and a later
  // second one, and every other word carries MARK_NONE.
  logic wr_push;
  logic wr_drop;
  logic rd_pop;
  logic pick_first;
  logic pick_second;

  assign wr_push = i_wr_valid && wr_ready;
  assign wr_drop = i_wr_valid && wr_overflow;
  assign rd_pop = rd_valid && i_rd_ready;

  logic first_taken = 1'b0;
  logic second_taken = 1'b0;

  assign pick_first = i_pick_first && !first_taken && wr_push;
  assign pick_second = i_pick_second && first_taken && !second_taken && wr_push;
  assign wr_data = pick_first ? MARK_FIRST : (pick_second ? MARK_SECOND : MARK_NONE);

  // Write segments. A segment ends at any write edge with o_wr_run low,
  // which only a reset or the handshake causes.
  logic [PW-1:0] wr_count = '0;
  logic          wr_dropped = 1'b0;
  logic          first_current = 1'b0;
  logic          first_lost = 1'b0;
  logic [PW-1:0] first_index = '0;
  logic [PW-1:0] after_first = '0;
  logic          second_same = 1'b0;
  logic [PW-1:0] second_index = '0;

  always_ff @(posedge i_wr_clk) begin
    if (!wr_run) begin
      wr_count      <= '0;
      wr_dropped    <= 1'b0;
      first_current <= 1'b0;
    end else if (wr_push) begin
      wr_count   <= wr_count + 1'b1;
      wr_dropped <= 1'b0;
      if (first_current && after_first != PW'(DEPTH)) after_first <= after_first + 1'b1;
    end else if (wr_drop) begin
      wr_dropped <= 1'b1;
    end

    if (pick_first) begin
      first_taken   <= 1'b1;
      first_current <= 1'b1;
      first_lost    <= wr_dropped;
      first_index   <= wr_count;
      after_first   <= '0;
    end
    if (pick_second) begin
      second_taken <= 1'b1;
      second_same  <= first_current;
      second_index <= wr_count;
    end
  end

  // Pops of the tagged words, and the write side's delayed view of the first.
  // The view is as old as the write side's pointer samples, which take one
  // edge more when a synchronizer sample may be late (SKEW).
`ifdef SKEW
  localparam int unsigned VIEW_EDGES = 4;
`else
  localparam int unsigned VIEW_EDGES = 3;
`endif

  logic                  first_popped = 1'b0;
  logic                  second_popped = 1'b0;
  logic [VIEW_EDGES-1:0] first_popped_view = '0;

  always_ff @(posedge i_rd_clk) begin
    if (rd_pop && rd_data == MARK_FIRST) first_popped <= 1'b1;
    if (rd_pop && rd_data == MARK_SECOND) second_popped <= 1'b1;
  end

  always_ff @(posedge i_wr_clk) first_popped_view <= {first_popped_view[VIEW_EDGES-2:0], first_popped};

  // Properties
  always_comb begin
    if (started && rd_tick && rd_pop) begin
      a_written : assert (rd_data != 2'b11);
      if (rd_data == MARK_FIRST) begin
        a_first_once : assert (first_taken && !first_popped);
        a_first_order : assert (!second_popped);
        a_first_lost : assert (rd_lost == first_lost);
      end
      if (rd_data == MARK_SECOND) begin
        a_second_once : assert (second_taken && !second_popped);
        a_second_after : assert (!second_same || first_popped);
      end
    end
    if (started && wr_tick && wr_drop) begin
      a_drop_full : assert (!(first_current && first_popped_view[VIEW_EDGES-1] && after_first < PW'(DEPTH)));
    end
  end

  // First wrap of each pointer
  logic wr_wrapped = 1'b0;
  logic rd_wrapped = 1'b0;

  always_ff @(posedge i_wr_clk) begin
    if (started && wr_push && u_fifo.wr_bin_r == '1) wr_wrapped <= 1'b1;
  end

  always_ff @(posedge i_rd_clk) begin
    if (started && rd_pop && u_fifo.rd_bin_r == '1) rd_wrapped <= 1'b1;
  end

  // Covers
  always_comb begin
    c_drop : cover (started && wr_tick && wr_drop);
    c_lost_pop : cover (started && rd_tick && rd_pop && rd_lost);
    c_wr_wrap : cover (wr_wrapped);
    c_rd_wrap : cover (rd_wrapped);
  end

endmodule

// Two-tag proof harness for gnl_sync_req_ack with free clocks and resets
module gnl_req_ack_check (
    input logic i_src_clk,
    input logic i_dst_clk,
    input logic i_src_rst_n,
    input logic i_dst_rst_n,
    input logic i_src_valid,
    input logic i_pick_first,
    input logic i_pick_second
);

  localparam logic [1:0] MARK_NONE = 2'b00;
  localparam logic [1:0] MARK_FIRST = 2'b01;
  localparam logic [1:0] MARK_SECOND = 2'b10;

  // A clock input high in a solver step is a rising edge of that clock in
  // that step (see clock_tick.v), so both clocks are free and may also rise
  // together or stop for any number of steps.
  logic src_tick;
  logic dst_tick;

  assign src_tick = i_src_clk;
  assign dst_tick = i_dst_clk;

  logic       src_valid;
  logic [1:0] src_data;
  logic       src_busy;
  logic       dst_valid;
  logic [1:0] dst_data;

  gnl_sync_req_ack #(
      .WIDTH(2)
  ) u_dut (
      .i_src_clk  (i_src_clk),
      .i_src_rst_n(i_src_rst_n),
      .i_src_valid(src_valid),
      .i_src_data (src_data),
      .o_src_busy (src_busy),
      .i_dst_clk  (i_dst_clk),
      .i_dst_rst_n(i_dst_rst_n),
      .o_dst_valid(dst_valid),
      .o_dst_data (dst_data)
  );

  // Both sides start in reset
  logic src_reset_seen = 1'b0;
  logic dst_reset_seen = 1'b0;
  logic started;

  always_ff @(posedge i_src_clk) if (!i_src_rst_n) src_reset_seen <= 1'b1;
  always_ff @(posedge i_dst_clk) if (!i_dst_rst_n) dst_reset_seen <= 1'b1;

  assign started = src_reset_seen && dst_reset_seen;

  always_comb begin
    if (!started) assume (!i_src_rst_n && !i_dst_rst_n);
    assume (src_tick || dst_tick);
  end

  // Tagged words. The solver picks two accepted words, the first and a later
  // second one, and every other word carries MARK_NONE.
  logic src_accept;
  logic pick_first;
  logic pick_second;
  logic first_taken = 1'b0;
  logic second_taken = 1'b0;

  assign src_valid = i_src_valid && !src_busy;
  assign src_accept = i_src_rst_n && src_valid;
  assign pick_first = i_pick_first && !first_taken && src_accept;
  assign pick_second = i_pick_second && first_taken && !second_taken && src_accept;
  assign src_data = pick_first ? MARK_FIRST : (pick_second ? MARK_SECOND : MARK_NONE);

  // Harness flops that watch both sides load on every solver step
  logic step_clk;

  assign step_clk = i_src_clk || i_dst_clk;

  // The first word may be lost only if a reset of either side comes after it
  // was accepted, or it was raised while the destination still held its
  // acknowledge high from a reset that the source had not yet seen.
  logic first_may_drop = 1'b0;
  logic first_pending = 1'b0;

  always_ff @(posedge i_src_clk) begin
    if (pick_first) first_taken <= 1'b1;
    if (pick_second) second_taken <= 1'b1;
  end

  always_ff @(posedge step_clk) begin
    if (src_tick && pick_first) begin
      first_pending  <= 1'b1;
      first_may_drop <= 1'b0;
    end
    if (src_tick && i_src_rst_n && u_dut.src_raise && first_pending) begin
      first_pending <= 1'b0;
      if (u_dut.ack_r) first_may_drop <= 1'b1;
    end
    if (first_taken && src_tick && !i_src_rst_n) first_may_drop <= 1'b1;
    if (first_taken && dst_tick && !i_dst_rst_n) first_may_drop <= 1'b1;
  end

  // Deliveries, and source writes since the last destination edge. A write in
  // the same step as a destination edge is checked against that edge alone.
  logic first_delivered = 1'b0;
  logic second_delivered = 1'b0;
  logic written_since_dst = 1'b0;
  logic dst_deliver;

  assign dst_deliver = i_dst_rst_n && dst_valid;

  always_ff @(posedge i_dst_clk) begin
    if (dst_deliver && dst_data == MARK_FIRST) first_delivered <= 1'b1;
    if (dst_deliver && dst_data == MARK_SECOND) second_delivered <= 1'b1;
  end

  always_ff @(posedge step_clk) begin
    if (dst_tick) written_since_dst <= 1'b0;
    else if (src_tick && src_accept) written_since_dst <= 1'b1;
  end

  // Rounds. A round ends at a destination edge that follows at least one
  // source edge, so every round gives each side an edge in that order. Any
  // reset starts the count again, and so does an accepted word.
  localparam int unsigned ROUND_W = 7;
  localparam int unsigned RESTART_ROUNDS = `RESTART_ROUNDS;
  localparam int unsigned WORD_ROUNDS = `WORD_ROUNDS;

  logic               src_ticked = 1'b0;
  logic [ROUND_W-1:0] rounds_since_reset = '0;
  logic [ROUND_W-1:0] rounds_since_accept = '0;
  logic               any_reset;
  logic               round_end;

  assign any_reset = (src_tick && !i_src_rst_n) || (dst_tick && !i_dst_rst_n);
  assign round_end = dst_tick && src_ticked;

  always_ff @(posedge step_clk) begin
    if (any_reset) begin
      src_ticked          <= 1'b0;
      rounds_since_reset  <= '0;
      rounds_since_accept <= '0;
    end else begin
      if (round_end) src_ticked <= src_tick;
      else if (src_tick) src_ticked <= 1'b1;
      if (round_end && !(&rounds_since_reset)) rounds_since_reset <= rounds_since_reset + 1'b1;
      if (src_tick && src_accept) rounds_since_accept <= '0;
      else if (round_end && !(&rounds_since_accept))
        rounds_since_accept <= rounds_since_accept + 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (started && dst_tick && i_dst_rst_n && u_dut.dst_take) begin
      a_word_settled : assert (!written_since_dst && !(src_tick && src_accept));
    end
    if (started && dst_tick && dst_deliver) begin
      a_written : assert (dst_data != 2'b11);
      if (dst_data == MARK_FIRST) begin
        a_first_once : assert (first_taken && !first_delivered);
        a_first_order : assert (!second_delivered);
      end
      if (dst_data == MARK_SECOND) begin
        a_second_once : assert (second_taken && !second_delivered);
        a_second_after : assert (first_delivered || first_may_drop);
      end
    end
  end

  always_comb begin
    if (started && rounds_since_reset >= ROUND_W'(RESTART_ROUNDS)) begin
      a_restart_ends : assert (!u_dut.src_restart_r && !u_dut.dst_restart_r);
    end
    if (started && rounds_since_reset >= ROUND_W'(RESTART_ROUNDS + WORD_ROUNDS) &&
        rounds_since_accept >= ROUND_W'(WORD_ROUNDS)) begin
      a_word_ends : assert (!src_busy);
    end
  end

`ifdef COVER
  always_comb begin
    if (started && dst_tick && dst_deliver) begin
      c_second_after_first : cover (dst_data == MARK_SECOND && first_delivered);
      c_second_after_drop : cover (dst_data == MARK_SECOND && !first_delivered);
    end
  end
`endif

endmodule

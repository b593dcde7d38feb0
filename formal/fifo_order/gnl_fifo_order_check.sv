// Two-tag proof harness for gnl_async_fifo
module gnl_fifo_order_check (
    input logic i_wr_clk,
    input logic i_rd_clk,
    input logic i_wr_rst_n,
    input logic i_rd_rst_n,
    input logic i_wr_valid,
    input logic i_rd_ready,
    input logic i_pick_first,
    input logic i_pick_second
);

  localparam int unsigned DEPTH = 16;
  localparam int unsigned PW = 5;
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
      .WIDTH(2)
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

  // Both sides start in reset
  logic wr_reset_seen = 1'b0;
  logic rd_reset_seen = 1'b0;
  logic started;

  always_ff @(posedge i_wr_clk) if (!i_wr_rst_n) wr_reset_seen <= 1'b1;
  always_ff @(posedge i_rd_clk) if (!i_rd_rst_n) rd_reset_seen <= 1'b1;

  assign started = wr_reset_seen && rd_reset_seen;

  always_comb begin
    if (!started) assume (!i_wr_rst_n && !i_rd_rst_n);
    assume (wr_tick || rd_tick);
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

  // Pops of the tagged words, and the write side's delayed view of the first
  logic       first_popped = 1'b0;
  logic       second_popped = 1'b0;
  logic [2:0] first_popped_view = '0;

  always_ff @(posedge i_rd_clk) begin
    if (rd_pop && rd_data == MARK_FIRST) first_popped <= 1'b1;
    if (rd_pop && rd_data == MARK_SECOND) second_popped <= 1'b1;
  end

  always_ff @(posedge i_wr_clk) first_popped_view <= {first_popped_view[1:0], first_popped};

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
      a_drop_full : assert (!(first_current && first_popped_view[2] && after_first < PW'(DEPTH)));
    end
  end

`ifdef HELPERS
  // Helper invariants for k-induction
  localparam int unsigned SW = 3;
  localparam logic [1:0] WR_REQ = 2'd0;
  localparam logic [1:0] WR_RUN = 2'd2;
  localparam logic [1:0] RD_WAIT = 2'd0;
  localparam logic [1:0] RD_ACK = 2'd1;
  localparam logic [1:0] RD_RUN = 2'd2;

  function automatic logic [PW-1:0] to_bin(input logic [PW-1:0] gray);
    logic [PW-1:0] bin;
    bin[PW-1] = gray[PW-1];
    for (int bit_index = PW - 2; bit_index >= 0; bit_index--) bin[bit_index] = bin[bit_index+1] ^ gray[bit_index];
    return bin;
  endfunction

  function automatic logic [PW-1:0] to_gray(input logic [PW-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  // One write step between an older and a newer sample of the write side
  function automatic logic write_step(input logic [SW-1:0] old_segment, input logic [PW-1:0] old_gray,
                                      input logic old_req, input logic [SW-1:0] new_segment,
                                      input logic [PW-1:0] new_gray, input logic new_req);
    if (new_segment == old_segment + 1'b1) return new_req && new_gray == '0;
    if (new_segment != old_segment) return 1'b0;
    return (old_gray == new_gray && old_req == new_req)
        || (!old_req && !new_req && to_bin(new_gray) == to_bin(old_gray) + 1'b1)
        || (old_req && !new_req && old_gray == '0 && new_gray == '0);
  endfunction

  // Write segments, counted at every pointer clear
  logic [SW-1:0] wr_segment = '0;
  logic [SW-1:0] first_segment = '0;
  logic          first_alive = 1'b0;
  logic [SW-1:0] second_segment = '0;
  logic          second_alive = 1'b0;
  logic          wr_clear;

  assign wr_clear = !i_wr_rst_n || (u_fifo.wr_state_r == WR_RUN && u_fifo.wr_rd_req_sync);

  always_ff @(posedge i_wr_clk) begin
    if (wr_clear) begin
      wr_segment <= wr_segment + 1'b1;
      if (SW'(wr_segment + 1'b1) == first_segment) first_alive <= 1'b0;
      if (SW'(wr_segment + 1'b1) == second_segment) second_alive <= 1'b0;
    end
    if (pick_first) begin
      first_segment <= wr_segment;
      first_alive   <= 1'b1;
    end
    if (pick_second) begin
      second_segment <= wr_segment;
      second_alive   <= 1'b1;
    end
  end

  // Read side view of the write side, one sample per stage
  logic [2:0][PW-1:0] rd_view_gray;
  logic [2:0]         rd_view_req;
  logic               rd_view_req_3 = 1'b0;
  logic [2:0][SW-1:0] rd_view_segment = '0;
  logic [2:0]         rd_view_valid = '0;
  logic [2:0]         rd_view_first = '0;
  logic [2:0]         rd_view_write_run = '0;
  logic [2:0]         rd_view_second = '0;
  logic [SW-1:0]      rd_segment = '0;
  logic               rd_running;

  for (genvar bit_index = 0; bit_index < PW; bit_index++) begin : g_rd_view
    for (genvar stage = 0; stage < 3; stage++) begin : g_stage
      assign rd_view_gray[stage][bit_index] = u_fifo.g_rd_ptr_sync[bit_index].u_sync.sync_r[stage];
    end
  end

  assign rd_view_req = {rd_view_req_3, u_fifo.u_rd_wr_req_sync.sync_r};
  assign rd_running  = u_fifo.rd_state_r == RD_RUN;

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_view_req_3 <= 1'b0;
      rd_view_valid <= '0;
    end else begin
      rd_view_req_3   <= rd_view_req[1];
      rd_view_valid   <= {rd_view_valid[1:0], 1'b1};
      rd_view_segment <= {rd_view_segment[1:0], wr_segment};
      rd_view_first   <= {rd_view_first[1:0], first_taken};
      rd_view_write_run <= {rd_view_write_run[1:0], u_fifo.wr_state_r == WR_RUN};
      rd_view_second  <= {rd_view_second[1:0], second_taken};
      if (u_fifo.rd_state_r == RD_ACK && !rd_view_req[1]) rd_segment <= rd_view_segment[1];
    end
  end

  // Write side view of the read side
  logic [2:0][PW-1:0] wr_view_gray;
  logic [2:0]         wr_view_running;
  logic [2:0][1:0]    wr_view_state = '0;
  logic [2:0][SW-1:0] wr_view_segment = '0;
  logic [2:0]         wr_view_valid = '0;

  for (genvar bit_index = 0; bit_index < PW; bit_index++) begin : g_wr_view
    for (genvar stage = 0; stage < 3; stage++) begin : g_stage
      assign wr_view_gray[stage][bit_index] = u_fifo.g_wr_ptr_sync[bit_index].u_sync.sync_r[stage];
    end
  end

  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_view_valid <= '0;
    end else begin
      wr_view_valid   <= {wr_view_valid[1:0], 1'b1};
      wr_view_state   <= {wr_view_state[1:0], u_fifo.rd_state_r};
      wr_view_segment <= {wr_view_segment[1:0], rd_segment};
    end
  end

  // Distances from the read pointer
  logic [PW-1:0] rd_bin;
  logic [PW-1:0] wr_bin;
  logic [PW-1:0] rd_limit;
  logic          same_segment;
  logic          first_here;
  logic          second_here;
  logic [2:0]    wr_view_ok;

  assign rd_bin = u_fifo.rd_bin_r;
  assign wr_bin = u_fifo.wr_bin_r;
  assign same_segment = rd_running && rd_segment == wr_segment;
  assign first_here = rd_running && first_taken && first_alive && first_segment == rd_segment;
  assign second_here = rd_running && second_taken && second_alive && second_segment == rd_segment;

  // Last pointer the write side reached in the read side's segment
  always_comb begin
    if (rd_segment == wr_segment) rd_limit = wr_bin;
    else if (rd_view_segment[0] == rd_segment) rd_limit = to_bin(rd_view_gray[0]);
    else if (rd_view_segment[1] == rd_segment) rd_limit = to_bin(rd_view_gray[1]);
    else rd_limit = to_bin(rd_view_gray[2]);
  end

  for (genvar stage = 0; stage < 3; stage++) begin : g_view_ok
    assign wr_view_running[stage] = wr_view_state[stage] == RD_RUN;
    assign wr_view_ok[stage] = wr_view_valid[stage] && wr_view_running[stage] && wr_view_segment[stage] == wr_segment;
  end

  logic memory_ok;
  logic [PW-1:0] position;
  logic [PW-1:0] held;

  assign held = rd_limit - rd_bin;

  always_comb begin
    memory_ok = 1'b1;
    for (int offset = 0; offset < DEPTH; offset++) begin
      position = rd_bin + PW'(offset);
      if (rd_running && PW'(offset) < held) begin
        if (u_fifo.mem_r[position[PW-2:0]][1:0] == 2'b11) memory_ok = 1'b0;
        if (u_fifo.mem_r[position[PW-2:0]][1:0] == MARK_FIRST
            && !(first_here && !first_popped && first_index == position && u_fifo.mem_r[position[PW-2:0]][2] == first_lost))
          memory_ok = 1'b0;
        if (u_fifo.mem_r[position[PW-2:0]][1:0] == MARK_SECOND && !(second_here && !second_popped && second_index == position))
          memory_ok = 1'b0;
      end
    end
  end

  // Before both sides have been reset, each side that has seen its reset
  // still holds it, and no word has moved
  always_comb begin
    if (!started) begin
      h_idle_tags : assert (!first_taken && !second_taken && !first_popped && !second_popped && !first_current
                            && first_popped_view == '0 && !first_alive && !second_alive);
      if (wr_reset_seen) h_wr_reset : assert (u_fifo.wr_state_r == WR_REQ && u_fifo.wr_req_r && wr_bin == '0
                                              && u_fifo.wr_gray_r == '0 && wr_view_valid == '0 && wr_view_gray == '0
                                              && !u_fifo.wr_ack_sync && u_fifo.u_wr_ack_sync.sync_r == '0
                                              && u_fifo.u_wr_rd_req_sync.sync_r == '0 && wr_count == '0);
      if (rd_reset_seen) h_rd_reset : assert (u_fifo.rd_state_r == RD_WAIT && u_fifo.rd_req_r && !u_fifo.rd_ack_r
                                              && rd_bin == '0 && u_fifo.rd_gray_r == '0 && rd_view_valid == '0
                                              && rd_view_gray == '0 && rd_view_req == '0);
    end
  end

  always_comb begin
    if (started) begin
      h_wr_state : assert (u_fifo.wr_state_r != 2'd3);
      h_rd_state : assert (u_fifo.rd_state_r != 2'd3);
      h_wr_req : assert (u_fifo.wr_req_r == (u_fifo.wr_state_r == WR_REQ));
      h_rd_req : assert (u_fifo.rd_req_r == (u_fifo.rd_state_r == RD_WAIT));
      h_rd_ack : assert (u_fifo.rd_ack_r == (u_fifo.rd_state_r == RD_ACK));
      h_wr_gray : assert (u_fifo.wr_gray_r == to_gray(wr_bin));
      h_rd_gray : assert (u_fifo.rd_gray_r == to_gray(rd_bin));
      h_wr_idle : assert (u_fifo.wr_state_r == WR_RUN || (wr_bin == '0 && !u_fifo.wr_lost_r));
      h_rd_idle : assert (rd_running || rd_bin == '0);
      h_wr_count : assert (wr_count == wr_bin);
      h_wr_lost : assert (wr_dropped == u_fifo.wr_lost_r);

      // Read view: consecutive samples one write step apart
      h_view_valid : assert (rd_view_valid == 3'b000 || rd_view_valid == 3'b001 || rd_view_valid == 3'b011 || rd_view_valid == 3'b111);
      if (!rd_view_valid[0]) h_view_0_clear : assert (rd_view_gray[0] == '0 && !rd_view_req[0]);
      if (!rd_view_valid[1]) h_view_1_clear : assert (rd_view_gray[1] == '0 && !rd_view_req[1]);
      if (!rd_view_valid[2]) h_view_2_clear : assert (rd_view_gray[2] == '0 && !rd_view_req[2]);
      if (rd_view_valid[0]) h_view_0 : assert (write_step(rd_view_segment[0], rd_view_gray[0], rd_view_req[0],
                                                          wr_segment, u_fifo.wr_gray_r, u_fifo.wr_req_r));
      if (rd_view_valid[1]) h_view_1 : assert (write_step(rd_view_segment[1], rd_view_gray[1], rd_view_req[1],
                                                          rd_view_segment[0], rd_view_gray[0], rd_view_req[0]));
      if (rd_view_valid[2]) h_view_2 : assert (write_step(rd_view_segment[2], rd_view_gray[2], rd_view_req[2],
                                                          rd_view_segment[1], rd_view_gray[1], rd_view_req[1]));

      if (u_fifo.wr_state_r != WR_RUN) begin
        if (rd_view_segment[0] == wr_segment) h_idle_view_0 : assert (rd_view_gray[0] == '0);
        if (rd_view_segment[1] == wr_segment) h_idle_view_1 : assert (rd_view_gray[1] == '0);
        if (rd_view_segment[2] == wr_segment) h_idle_view_2 : assert (rd_view_gray[2] == '0);
        if (rd_running && rd_segment == wr_segment) h_idle_read : assert (rd_bin == '0);
      end

      // Read run: its segment, its view and what it may read
      if (rd_running) begin
        h_run_valid : assert (rd_view_valid == 3'b111);
        h_run_view_2 : assert (rd_view_segment[2] == rd_segment);
        if (!rd_view_req[1]) h_run_view_1 : assert (rd_view_segment[1] == rd_segment);
        h_run_lag : assert (SW'(wr_segment - rd_segment) <= SW'(3));
        if (rd_segment == wr_segment) h_run_released : assert (u_fifo.wr_state_r != WR_REQ);
        h_run_limit : assert (held <= PW'(DEPTH));
        h_run_seen : assert (PW'(to_bin(rd_view_gray[2]) - rd_bin) <= held);
        h_memory : assert (memory_ok);
      end
      if (u_fifo.rd_state_r == RD_ACK) h_ack_view : assert (rd_view_valid[1:0] == 2'b11);

      // Write view: samples taken while the read side ran this segment
      if (!wr_view_valid[0]) h_wr_view_0_clear : assert (wr_view_gray[0] == '0);
      if (!wr_view_valid[1]) h_wr_view_1_clear : assert (wr_view_gray[1] == '0);
      if (!wr_view_valid[2]) h_wr_view_2_clear : assert (wr_view_gray[2] == '0);
      if (wr_view_ok[1] && wr_view_valid[0] && !wr_view_ok[0] && u_fifo.wr_state_r == WR_RUN)
        h_wr_view_left_0 : assert (u_fifo.rd_state_r == RD_WAIT && wr_view_state[0] == RD_WAIT);
      if (wr_view_ok[2] && wr_view_valid[1] && !wr_view_ok[1] && u_fifo.wr_state_r == WR_RUN)
        h_wr_view_left_1 : assert (u_fifo.rd_state_r == RD_WAIT && wr_view_state[1] == RD_WAIT);
      if (wr_view_ok[2] && wr_view_valid[0] && !wr_view_ok[0] && u_fifo.wr_state_r == WR_RUN)
        h_wr_view_left_2 : assert (u_fifo.rd_state_r == RD_WAIT && wr_view_state[0] == RD_WAIT);
      if (wr_view_valid[0]) begin
        h_wr_view_req_0 : assert (u_fifo.u_wr_rd_req_sync.sync_r[0] == (wr_view_state[0] == RD_WAIT));
        h_wr_view_ack_0 : assert (u_fifo.u_wr_ack_sync.sync_r[0] == (wr_view_state[0] == RD_ACK));
      end else begin
        h_wr_view_clear_0 : assert (!u_fifo.u_wr_rd_req_sync.sync_r[0] && !u_fifo.u_wr_ack_sync.sync_r[0]);
      end
      if (wr_view_valid[1]) begin
        h_wr_view_req_1 : assert (u_fifo.u_wr_rd_req_sync.sync_r[1] == (wr_view_state[1] == RD_WAIT));
        h_wr_view_ack_1 : assert (u_fifo.u_wr_ack_sync.sync_r[1] == (wr_view_state[1] == RD_ACK));
      end else begin
        h_wr_view_clear_1 : assert (!u_fifo.u_wr_rd_req_sync.sync_r[1] && !u_fifo.u_wr_ack_sync.sync_r[1]);
      end
      h_wr_view_state : assert (wr_view_state[0] != 2'd3 && wr_view_state[1] != 2'd3 && wr_view_state[2] != 2'd3);
      if (wr_view_valid[0] && wr_view_running[0]) h_wr_view_seg_0 : assert (SW'(wr_segment - wr_view_segment[0]) <= SW'(3));
      if (wr_view_valid[1] && wr_view_running[1]) h_wr_view_seg_1 : assert (SW'(wr_segment - wr_view_segment[1]) <= SW'(4));
      if (wr_view_valid[2] && wr_view_running[2]) h_wr_view_seg_2 : assert (SW'(wr_segment - wr_view_segment[2]) <= SW'(5));
      if (u_fifo.wr_state_r == WR_REQ) h_wr_view_req_state : assert (wr_view_ok == '0);
      h_wr_view_valid : assert (wr_view_valid == 3'b000 || wr_view_valid == 3'b001 || wr_view_valid == 3'b011 || wr_view_valid == 3'b111);
      if (wr_view_ok[2] && wr_view_ok[1] && u_fifo.wr_state_r == WR_RUN)
        h_wr_view_order : assert (PW'(to_bin(wr_view_gray[1]) - to_bin(wr_view_gray[2])) <= PW'(wr_bin - to_bin(wr_view_gray[2])));
      if (wr_view_ok[1] && wr_view_ok[0] && u_fifo.wr_state_r == WR_RUN)
        h_wr_view_order_0 : assert (PW'(to_bin(wr_view_gray[0]) - to_bin(wr_view_gray[1])) <= PW'(wr_bin - to_bin(wr_view_gray[1])));

      // Tagged words
      h_after_first_max : assert (after_first <= PW'(DEPTH));
      h_popped_view : assert ((!first_popped_view[2] || first_popped_view[1]) && (!first_popped_view[1] || first_popped_view[0])
                              && (!first_popped_view[0] || first_popped));
      h_alive : assert ((first_taken || !first_alive) && (second_taken || !second_alive));
      if (first_popped) h_first_popped : assert (first_taken);
      if (second_taken) h_second_taken : assert (first_taken);
      if (second_popped) h_second_popped : assert (second_taken);
      if (first_current) h_first_current : assert (first_taken && first_alive && first_segment == wr_segment
                                                   && u_fifo.wr_state_r == WR_RUN);
      if (first_alive && first_segment == wr_segment) h_first_in_segment : assert (first_current);
      if (second_alive && second_segment == wr_segment) h_second_in_segment : assert (u_fifo.wr_state_r == WR_RUN);
      if (first_current && !first_popped) h_first_room : assert (after_first < PW'(DEPTH));
      if (first_current && after_first < PW'(DEPTH)) h_after_first : assert (wr_bin == first_index + after_first + 1'b1);
      if (second_alive) h_second_alive : assert (first_taken && (!first_alive
                                                 || SW'(second_segment - first_segment) <= SW'(wr_segment - first_segment)));
      if (second_taken && first_alive) h_second_lives : assert (second_alive);
      if (second_alive && first_alive && second_segment == first_segment) h_second_same_segment : assert (second_same);
      if (second_taken && second_same && first_alive && !first_popped)
        h_second_distance : assert (PW'(second_index - first_index) != '0 && PW'(second_index - first_index) <= PW'(DEPTH));
      if (second_taken && second_same) h_second_same : assert (second_segment == first_segment && first_alive == second_alive);
      if (first_here && same_segment && !first_popped) h_first_ahead : assert (PW'(first_index - rd_bin) < PW'(wr_bin - rd_bin));
      if (first_here && first_popped && first_current && after_first < PW'(DEPTH))
        h_first_behind : assert (PW'(rd_bin - first_index - 1'b1) <= after_first);
      if (first_here && !first_popped) h_first_held : assert (PW'(first_index - rd_bin) < held);
      if (first_here && !first_popped) h_first_slot : assert (u_fifo.mem_r[first_index[PW-2:0]] == {first_lost, MARK_FIRST});
      if (second_here && !second_popped) h_second_slot : assert (u_fifo.mem_r[second_index[PW-2:0]][1:0] == MARK_SECOND);
      if (second_here && !second_popped) h_second_held : assert (PW'(second_index - rd_bin) < held);
      if (second_here && second_taken && second_same && first_here && !first_popped)
        h_second_after_first : assert (PW'(first_index - rd_bin) < PW'(second_index - rd_bin));
      if (second_popped && second_taken && second_same && first_here) h_first_gone : assert (first_popped);
    end
  end

  for (genvar stage = 0; stage < 3; stage++) begin : g_wr_view_check
    always_comb begin
      if (started && wr_view_ok[stage] && u_fifo.wr_state_r == WR_RUN) begin
        h_wr_view_room : assert (PW'(wr_bin - to_bin(wr_view_gray[stage])) <= PW'(DEPTH));
        if (same_segment) h_wr_view_rd : assert (PW'(rd_bin - to_bin(wr_view_gray[stage])) <= PW'(wr_bin - to_bin(wr_view_gray[stage])));
        if (first_current && !first_popped)
          h_wr_view_before_first : assert (PW'(first_index - to_bin(wr_view_gray[stage])) < PW'(wr_bin - to_bin(wr_view_gray[stage])));
        if (first_current && first_popped_view[stage] && after_first < PW'(DEPTH))
          h_wr_view_first : assert (PW'(to_bin(wr_view_gray[stage]) - first_index - 1'b1) <= after_first);
      end
    end
  end

  // Last pointer the write side reached in a segment that the read view holds
  function automatic logic [PW-1:0] segment_limit(input logic [SW-1:0] segment);
    if (segment == wr_segment) return wr_bin;
    if (rd_view_segment[0] == segment) return to_bin(rd_view_gray[0]);
    if (rd_view_segment[1] == segment) return to_bin(rd_view_gray[1]);
    return to_bin(rd_view_gray[2]);
  endfunction

  for (genvar stage = 0; stage < 3; stage++) begin : g_rd_view_tag
    logic [PW-1:0] sample;
    logic [PW-1:0] first_limit;
    logic [PW-1:0] second_limit;

    assign sample = to_bin(rd_view_gray[stage]);
    assign first_limit = segment_limit(first_segment);
    assign second_limit = segment_limit(second_segment);

    always_comb begin
      if (started && rd_view_valid[stage] && first_taken && first_alive && rd_view_segment[stage] == first_segment) begin
        if (!rd_view_first[stage]) h_first_later : assert (PW'(first_index - sample) < PW'(first_limit - sample));
        if (rd_view_first[stage]) h_first_run : assert (rd_view_write_run[stage]);
        if (rd_view_first[stage] && !first_popped && first_here) h_first_earlier : assert (PW'(sample - first_index - 1'b1) < PW'(DEPTH));
      end
      if (started && rd_view_valid[stage] && second_taken && second_alive && rd_view_segment[stage] == second_segment) begin
        if (!rd_view_second[stage]) h_second_later : assert (PW'(second_index - sample) < PW'(second_limit - sample));
        if (rd_view_second[stage]) h_second_run : assert (rd_view_write_run[stage]);
        if (rd_view_second[stage] && !second_popped && second_here) h_second_earlier : assert (PW'(sample - second_index - 1'b1) < PW'(DEPTH));
      end
    end
  end

  // Read resets since each write side sample. Both sides write these flops,
  // so they load at every edge of either clock.
  logic       any_edge;
  logic [2:0] rd_reset_since = '0;

  assign any_edge = i_wr_clk || i_rd_clk;

  always_ff @(posedge any_edge) begin
    if (wr_tick) rd_reset_since <= {rd_reset_since[1:0], 1'b0} | {3{rd_tick && !i_rd_rst_n}};
    else if (rd_tick && !i_rd_rst_n) rd_reset_since <= '1;
  end

  for (genvar stage = 0; stage < 3; stage++) begin : g_reset_check
    always_comb begin
      if (started && u_fifo.wr_state_r == WR_RUN && wr_view_ok[stage]) begin
        if (!rd_reset_since[stage]) h_no_reset_run : assert (same_segment);
        if (rd_reset_since[stage]) h_reset_view : assert (
            (!rd_view_valid[0] || rd_view_segment[0] != wr_segment || !rd_view_req[0])
            && (!rd_view_valid[1] || rd_view_segment[1] != wr_segment || !rd_view_req[1])
            && (!rd_view_valid[2] || rd_view_segment[2] != wr_segment || !rd_view_req[2]));
      end
    end
  end
`endif

endmodule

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

  // Both sides start in reset, and with ONE_RESET they are never reset again
  logic wr_reset_seen = 1'b0;
  logic rd_reset_seen = 1'b0;
  logic started;

  always_ff @(posedge i_wr_clk) if (!i_wr_rst_n) wr_reset_seen <= 1'b1;
  always_ff @(posedge i_rd_clk) if (!i_rd_rst_n) rd_reset_seen <= 1'b1;

  assign started = wr_reset_seen && rd_reset_seen;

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
  // Helper invariants for the induction, written for READ_FAST. They are
  // assertions, so the base case checks them too.
  localparam logic [1:0] WR_SETTLE = 2'd0;
  localparam logic [1:0] WR_RELEASE = 2'd2;
  localparam logic [1:0] WR_RUN = 2'd3;
  localparam logic [1:0] RD_SETTLE = 2'd0;
  localparam logic [1:0] RD_WAIT = 2'd1;
  localparam logic [1:0] RD_ACK = 2'd2;
  localparam logic [1:0] RD_RUN = 2'd3;

  function automatic logic [PW-1:0] to_gray(input logic [PW-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [PW-1:0] from_gray(input logic [PW-1:0] gray);
    logic [PW-1:0] bin;
    bin[PW-1] = gray[PW-1];
    for (int bit_index = PW - 2; bit_index >= 0; bit_index--) begin
      bin[bit_index] = bin[bit_index+1] ^ gray[bit_index];
    end
    return bin;
  endfunction

  // Entries written since the start
  logic [DEPTH-1:0] entry_written = '0;

  always_ff @(posedge i_wr_clk) begin
    if (wr_push) entry_written[u_fifo.wr_bin_r[3:0]] <= 1'b1;
  end

  // The last write segment as the read side may still see it. While the
  // write side runs these follow its pointer and tags, and once it stops they
  // hold, because the read side can go on popping until the request reaches
  // it. They start again when the write side enters WR_RUN.
  logic [PW-1:0] top_bin = '0;
  logic          top_lap = 1'b0;
  logic          first_live = 1'b0;
  logic          second_live = 1'b0;
  logic [PW-1:0] after_second = '0;
  logic          wr_starts;

  assign wr_starts = i_wr_rst_n && u_fifo.wr_state_r == WR_RELEASE && u_fifo.wr_echoed && !u_fifo.wr_after_reset_r;

  always_ff @(posedge i_wr_clk) begin
    if (!wr_reset_seen) begin
      top_bin <= '0;
    end else if (u_fifo.wr_state_r == WR_RUN) begin
      top_bin <= u_fifo.wr_bin_r + PW'(wr_push);
      if (wr_push && u_fifo.wr_bin_r[3:0] == 4'hf) top_lap <= 1'b1;
      if (pick_first) first_live <= 1'b1;
      if (pick_second) second_live <= 1'b1;
    end else if (wr_starts) begin
      top_bin     <= '0;
      top_lap     <= 1'b0;
      first_live  <= 1'b0;
      second_live <= 1'b0;
    end
    if (pick_second) begin
      after_second <= '0;
    end else if (wr_push && second_taken && after_second != PW'(DEPTH)) begin
      after_second <= after_second + 1'b1;
    end
  end

  // Synchronizer stages, first stage at index 0
  logic [PW-1:0] wr_view[3];
  logic [PW-1:0] rd_view[3];

  for (genvar bit_index = 0; bit_index < PW; bit_index++) begin : g_view
    for (genvar stage = 0; stage < 3; stage++) begin : g_stage
      assign wr_view[stage][bit_index] = u_fifo.g_wr_ptr_sync[bit_index].u_sync.sync_r[stage];
      assign rd_view[stage][bit_index] = u_fifo.g_rd_ptr_sync[bit_index].u_sync.sync_r[stage];
    end
  end

  logic [1:0] wr_state;
  logic [1:0] rd_state;
  logic [2:0] echo_chain;
  logic [1:0] rd_req_chain;
  logic [2:0] toggle_chain;
  logic [1:0] wr_req_chain;
  logic       toggle;
  logic [2:0] entry_data[DEPTH];

  assign wr_state = u_fifo.wr_state_r;
  assign rd_state = u_fifo.rd_state_r;
  assign echo_chain = u_fifo.u_wr_echo_sync.sync_r;
  assign rd_req_chain = u_fifo.u_wr_rd_req_sync.sync_r;
  assign toggle_chain = u_fifo.u_rd_toggle_sync.sync_r;
  assign wr_req_chain = u_fifo.u_rd_wr_req_sync.sync_r;
  assign toggle = u_fifo.wr_toggle_r;

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    assign entry_data[entry] = u_fifo.mem_r[entry];
  end

  always_comb begin
    // Bookkeeping before both resets
    if (!started) begin
      h_idle_tags : assert (!first_taken && !second_taken && !first_popped && !second_popped);
      h_idle_writes : assert (entry_written == '0 && wr_count == '0 && !wr_dropped && !first_current);
      h_idle_view : assert (first_popped_view == '0);
      h_idle_top : assert (top_bin == '0 && !top_lap && !first_live && !second_live && after_second == '0);
      if (wr_reset_seen) begin
        h_wr_held : assert (wr_state == WR_SETTLE && u_fifo.wr_settle_r == '0 && u_fifo.wr_after_reset_r && !toggle
            && echo_chain == '0 && rd_req_chain == '0 && !u_fifo.wr_rd_req_late_r && wr_view[0] == '0
            && wr_view[1] == '0 && wr_view[2] == '0);
      end
      if (rd_reset_seen) begin
        h_rd_held : assert (rd_state == RD_SETTLE && u_fifo.rd_settle_r == '0 && !u_fifo.rd_echo_r
            && toggle_chain == '0 && wr_req_chain == '0 && u_fifo.rd_bin_r == '0 && rd_view[0] == '0
            && rd_view[1] == '0 && rd_view[2] == '0);
      end
    end

    // Tag bookkeeping
    h_second_taken : assert (!second_taken || first_taken);
    h_first_popped : assert (!first_popped || first_taken);
    h_second_popped : assert (!second_popped || second_taken);
    h_popped_view : assert ((first_popped_view[0] || !first_popped_view[1])
        && (first_popped_view[1] || !first_popped_view[2]) && (first_popped || !first_popped_view[0]));
    h_after_first : assert (after_first <= PW'(DEPTH));
    if (first_current) begin
      h_first_current : assert (first_taken && wr_state == WR_RUN);
      if (after_first < PW'(DEPTH)) begin
        h_first_distance : assert (wr_count == first_index + after_first + 1'b1);
      end
    end

    if (started) begin
      // Write side
      h_wr_count : assert (wr_count == u_fifo.wr_bin_r);
      h_wr_dropped : assert (wr_dropped == u_fifo.wr_lost_r);
      h_wr_req : assert (u_fifo.wr_req_r == (wr_state != WR_RUN));
      h_wr_gray : assert (u_fifo.wr_gray_r == to_gray(u_fifo.wr_bin_r));
      if (wr_state != WR_RUN) begin
        h_wr_cleared : assert (u_fifo.wr_bin_r == '0 && !u_fifo.wr_lost_r);
      end
      h_wr_settle : assert (u_fifo.wr_settle_r == 4'b0000 || u_fifo.wr_settle_r == 4'b0001
          || u_fifo.wr_settle_r == 4'b0011 || u_fifo.wr_settle_r == 4'b0111 || u_fifo.wr_settle_r == 4'b1111);
      if (wr_state != WR_SETTLE) begin
        h_wr_settled : assert (u_fifo.wr_settle_r == 4'b1111);
      end else begin
        h_wr_after_reset : assert (u_fifo.wr_after_reset_r && !toggle);
      end
      if (wr_state == WR_RUN) begin
        h_wr_run_rounds : assert (!u_fifo.wr_after_reset_r);
      end

      // Read side
      h_rd_req : assert (u_fifo.rd_req_r == (rd_state == RD_SETTLE || rd_state == RD_WAIT));
      h_rd_gray : assert (u_fifo.rd_gray_r == to_gray(u_fifo.rd_bin_r));
      if (rd_state != RD_RUN) begin
        h_rd_cleared : assert (u_fifo.rd_bin_r == '0);
      end
      h_rd_settle : assert (u_fifo.rd_settle_r == 4'b0000 || u_fifo.rd_settle_r == 4'b0001
          || u_fifo.rd_settle_r == 4'b0011 || u_fifo.rd_settle_r == 4'b0111 || u_fifo.rd_settle_r == 4'b1111);
      if (rd_state != RD_SETTLE) begin
        h_rd_settled : assert (u_fifo.rd_settle_r == 4'b1111);
      end
    end
  end

  // Memory contents
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry_check
    always_comb begin
      if (entry_written[entry]) begin
        h_entry_value : assert (entry_data[entry][1:0] != 2'b11);
        if (entry_data[entry][1:0] == MARK_FIRST) begin
          h_entry_first : assert (first_taken && first_index[3:0] == 4'(entry) && entry_data[entry][2] == first_lost);
        end
        if (entry_data[entry][1:0] == MARK_SECOND) begin
          h_entry_second : assert (second_taken && second_index[3:0] == 4'(entry));
        end
      end
      if (started && (top_lap || 4'(entry) < top_bin[3:0])) begin
        h_entry_filled : assert (entry_written[entry]);
      end
    end
  end

  // Pointer distances from the last write segment
  logic [PW-1:0] lag_rd;
  logic [PW-1:0] lag_first;
  logic [PW-1:0] lag_second;
  logic [PW-1:0] lag_rd_view[3];
  logic [PW-1:0] lag_wr_view[3];
  logic [2:0]    rd_view_valid;
  logic [2:0]    wr_view_valid;
  logic          wr_running;
  logic          rd_in_segment;

  assign wr_running = wr_state == WR_RUN;
  assign lag_rd = top_bin - u_fifo.rd_bin_r;
  assign lag_first = top_bin - first_index;
  assign lag_second = top_bin - second_index;

  for (genvar stage = 0; stage < 3; stage++) begin : g_lag
    assign lag_rd_view[stage] = top_bin - from_gray(rd_view[stage]);
    assign lag_wr_view[stage] = top_bin - from_gray(wr_view[stage]);
  end

  // A pointer sample is from the last segment when the request level taken
  // with it was low. The third stages pair with the second request stage on
  // the read side and with the late request flop on the write side.
  assign rd_view_valid = wr_running ? 3'b111 : {!wr_req_chain[1], !wr_req_chain[1], !wr_req_chain[0]};
  assign wr_view_valid = {!u_fifo.wr_rd_req_late_r, !rd_req_chain[1], !rd_req_chain[0]};
  assign rd_in_segment = wr_running ? (rd_state == RD_ACK || rd_state == RD_RUN)
      : (rd_state == RD_RUN || rd_state == RD_ACK && !(wr_req_chain[0] && wr_req_chain[1]));

  always_comb begin
    if (started) begin
      // Last segment
      if (wr_running) begin
        h_top_bin : assert (top_bin == u_fifo.wr_bin_r && first_live == first_current);
      end
      h_top_lap : assert (top_lap || top_bin < PW'(DEPTH));
      h_second_live : assert (!second_live || second_taken && first_live == second_same);
      h_first_live : assert (!first_live || first_taken && (after_first == PW'(DEPTH) || lag_first == after_first + 1'b1));
      h_after_second : assert (after_second <= PW'(DEPTH));
      if (second_live) begin
        h_second_distance : assert (after_second == PW'(DEPTH) || lag_second == after_second + 1'b1);
      end
      if (first_live && second_taken) begin
        h_both_live : assert (second_live && second_same && (after_first == PW'(DEPTH) || after_second < after_first));
      end
      if (first_live && after_first != PW'(DEPTH)) begin
        h_first_stored : assert (entry_data[first_index[3:0]] == {first_lost, MARK_FIRST});
      end
      if (second_live && after_second != PW'(DEPTH)) begin
        h_second_stored : assert (entry_data[second_index[3:0]][1:0] == MARK_SECOND);
      end
      if (first_live && after_first == PW'(DEPTH)) begin
        h_first_gone : assert (entry_data[first_index[3:0]][1:0] != MARK_FIRST);
      end
      if (second_live && after_second == PW'(DEPTH)) begin
        h_second_gone : assert (entry_data[second_index[3:0]][1:0] != MARK_SECOND);
      end

      // Read side within the last segment
      if (rd_in_segment) begin
        h_rd_lag : assert (lag_rd <= PW'(DEPTH) && (top_lap || u_fifo.rd_bin_r <= top_bin));
        if (first_live) begin
          h_first_passed : assert (first_popped == (after_first == PW'(DEPTH) || lag_rd <= after_first));
        end
        if (second_live) begin
          h_second_passed : assert (second_popped == (after_second == PW'(DEPTH) || lag_rd <= after_second));
        end
      end

      // Handshake levels while the write side runs
      if (wr_running && (rd_state == RD_ACK || rd_state == RD_RUN)) begin
        h_run_rd_req : assert (rd_req_chain == 2'b00 && !u_fifo.wr_rd_req_late_r);
        h_run_wr_req : assert (!wr_req_chain[0] || wr_req_chain[1]);
        if (rd_state == RD_RUN) begin
          h_run_both : assert (wr_req_chain == 2'b00);
        end
      end
      if (wr_running && (rd_state == RD_SETTLE || rd_state == RD_WAIT)) begin
        h_run_rd_reset : assert ((rd_req_chain[0] || !rd_req_chain[1]) && (rd_req_chain[1] || !u_fifo.wr_rd_req_late_r));
        if (rd_state == RD_WAIT) begin
          h_run_rd_wait : assert (u_fifo.rd_echo_r == toggle && toggle_chain == {3{toggle}});
        end
      end
      if ((wr_state == WR_SETTLE && u_fifo.wr_settle_r[1] || !wr_running && wr_state != WR_SETTLE && u_fifo.wr_after_reset_r
          || wr_state == WR_RELEASE) && (rd_state == RD_ACK || rd_state == RD_RUN)) begin
        h_wr_req_seen : assert (wr_req_chain == 2'b11);
      end
      if (wr_state == WR_SETTLE && u_fifo.wr_settle_r[0] && (rd_state == RD_ACK || rd_state == RD_RUN)) begin
        h_wr_req_first : assert (wr_req_chain[0]);
      end
      if (rd_state == RD_RUN) begin
        h_rd_run_rd_req : assert (rd_req_chain == 2'b00 && !u_fifo.wr_rd_req_late_r);
      end
      if (!wr_running && wr_state != WR_SETTLE && rd_state == RD_RUN) begin
        h_old_echo : assert (u_fifo.rd_echo_r != toggle && u_fifo.wr_after_reset_r);
      end
      if (rd_state == RD_RUN && u_fifo.rd_echo_r != toggle_chain[2]) begin
        h_stop_toggle : assert (wr_req_chain[1]);
      end
    end
  end

  // Synchronizer stages
  for (genvar stage = 0; stage < 3; stage++) begin : g_stage_check
    always_comb begin
      if (started && rd_in_segment && rd_view_valid[stage]) begin
        h_rd_view : assert (lag_rd_view[stage] <= lag_rd && (top_lap || from_gray(rd_view[stage]) <= top_bin));
        if (stage < 2 && rd_view_valid[(stage+1)%3]) begin
          h_rd_view_order : assert (lag_rd_view[stage] <= lag_rd_view[(stage+1)%3]);
        end
      end

      if (started && wr_running && wr_view_valid[stage]) begin
        h_wr_view : assert (lag_wr_view[stage] <= PW'(DEPTH));
        if (rd_state == RD_ACK || rd_state == RD_RUN) begin
          h_wr_view_behind : assert (lag_rd <= lag_wr_view[stage]);
        end
        if (first_live && first_popped_view[stage] && after_first != PW'(DEPTH)) begin
          h_wr_view_first : assert (lag_wr_view[stage] <= after_first);
        end
        if (stage < 2 && wr_view_valid[(stage+1)%3]) begin
          h_wr_view_order : assert (lag_wr_view[stage] <= lag_wr_view[(stage+1)%3]);
        end
      end

      if (started && wr_running && rd_state == RD_SETTLE && u_fifo.rd_settle_r[stage]) begin
        h_run_rd_settle : assert (toggle_chain[stage] == toggle);
      end

      // The toggle moves only while the write request is high
      if (started && stage < 2 && u_fifo.rd_settle_r[(stage+1)%3] && toggle_chain[stage] != toggle_chain[(stage+1)%3]) begin
        h_toggle_with_req : assert (wr_req_chain[stage%2]);
      end

      // The read pointer never moves back within a segment
      if (started && rd_state == RD_RUN && rd_in_segment && wr_view_valid[stage] && u_fifo.wr_settle_r[stage]) begin
        h_rd_ahead : assert (lag_rd <= lag_wr_view[stage]);
      end

      // The read side keeps its echo while it runs
      if (started && rd_state == RD_RUN && wr_view_valid[stage] && echo_chain[stage] != u_fifo.rd_echo_r) begin
        h_rd_run_echo : assert (wr_view[stage] == '0);
      end

      // A read side that sees the write request high keeps its pointer. It may
      // still pop twice after a write reset, once on the edge that takes the
      // reset and once on the next.
      if (started && rd_state == RD_RUN && wr_view_valid[stage] && (wr_state == WR_SETTLE
          && u_fifo.wr_settle_r[(stage+2)%4] && stage < 2 || !wr_running && wr_state != WR_SETTLE)) begin
        h_old_frozen : assert (wr_view[stage] == u_fifo.rd_gray_r && echo_chain[stage] == u_fifo.rd_echo_r);
      end
      if (started && rd_state == RD_RUN && wr_view_valid[stage] && wr_state == WR_SETTLE && u_fifo.wr_settle_r[stage]) begin
        h_old_settle : assert (PW'(u_fifo.rd_bin_r - from_gray(wr_view[stage])) <= PW'(2));
      end

      // After a write reset the read pointer samples stay put or drop to zero
      if (started && stage < 2 && (!wr_running && wr_state != WR_SETTLE && u_fifo.wr_after_reset_r
          || wr_state == WR_SETTLE && u_fifo.wr_settle_r[3] && stage == 0)) begin
        h_reset_samples : assert (wr_view[stage] == '0 || wr_view[stage] == wr_view[(stage+1)%3]);
      end

      // A read side still running in the last segment has not answered
      if (started && !wr_running && wr_state != WR_SETTLE && rd_state == RD_RUN && wr_view_valid[stage]) begin
        h_old_echo_stage : assert (echo_chain[stage] != toggle);
      end

      // An echo that changes during the handshake comes with a cleared read pointer
      if (started && !wr_running && u_fifo.wr_settle_r[(stage+1)%3] && stage < 2 && wr_view_valid[stage]
          && echo_chain[stage] != echo_chain[(stage+1)%3]) begin
        h_echo_change : assert (wr_view[stage] == '0);
      end

      // Echoes during the handshake come with a cleared read pointer
      if (started && !wr_running && wr_state != WR_SETTLE && echo_chain[stage] == toggle && wr_view_valid[stage]
          && (!u_fifo.wr_after_reset_r || (stage == 0 ? !u_fifo.rd_req_r : wr_view_valid[(stage+2)%3]))) begin
        h_echo_cleared : assert (wr_view[stage] == '0);
      end
    end
  end

  // Entries in the read window
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_window_check
    logic [3:0] offset;
    assign offset = 4'(entry) - u_fifo.rd_bin_r[3:0];
    always_comb begin
      if (started && rd_in_segment && (lag_rd == PW'(DEPTH) || PW'(offset) < lag_rd)) begin
        if (entry_data[entry][1:0] == MARK_FIRST) begin
          h_window_first : assert (first_live && !first_popped);
        end
        if (entry_data[entry][1:0] == MARK_SECOND) begin
          h_window_second : assert (second_live && !second_popped);
        end
      end
    end
  end
`endif

endmodule

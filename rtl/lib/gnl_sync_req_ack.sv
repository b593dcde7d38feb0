// Word synchronizer with a four-phase request and acknowledge.
// The source holds the word in a register and raises a request level, and the
// destination takes the word on the synchronized rising edge of the request
// and returns its own level as the acknowledge. After a reset a side raises a
// restart level, the other side answers with a beat that toggles each time
// its last toggle has been seen, and the word handshake stays idle until
// enough beats have arrived to show that nothing from before the reset is
// still on its way.
module gnl_sync_req_ack #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             i_src_clk,
    input  logic             i_src_rst_n,
    input  logic             i_src_valid,
    input  logic [WIDTH-1:0] i_src_data,
    output logic             o_src_busy,
    input  logic             i_dst_clk,
    input  logic             i_dst_rst_n,
    output logic             o_dst_valid,
    output logic [WIDTH-1:0] o_dst_data
);

  // A restart waits for eight beat changes. The first change can come from
  // the synchronizer refilling after our reset, and every later one shows at
  // least one more edge of the other side after our reset. About five such
  // edges flush the other side's synchronizers, so eight leave a margin. The
  // beat waits for its echo before it toggles again, so a fast side cannot
  // alias it away.
  localparam int unsigned BEATS = 8;
  localparam int unsigned COUNT_W = $clog2(BEATS);

  // Source side
  logic               src_restart_r;
  logic               src_restart_nxt;
  logic [COUNT_W-1:0] src_count_r;
  logic [COUNT_W-1:0] src_count_nxt;
  logic               src_beat_r;
  logic               dst_beat_seen_r;
  logic               req_r;
  logic               req_nxt;
  logic               pending_r;
  logic               pending_nxt;
  logic [  WIDTH-1:0] data_r;
  logic               ack_sync;
  logic               dst_restart_sync;
  logic               dst_beat_sync;
  logic               src_beat_echo_sync;
  logic               src_accept;
  logic               src_raise;

  // Destination side
  logic               dst_restart_r;
  logic               dst_restart_nxt;
  logic [COUNT_W-1:0] dst_count_r;
  logic [COUNT_W-1:0] dst_count_nxt;
  logic               dst_beat_r;
  logic               src_beat_seen_r;
  logic               ack_r;
  logic               req_sync;
  logic               src_restart_sync;
  logic               src_beat_sync;
  logic               dst_beat_echo_sync;
  logic               dst_take;

  // Source synchronizers
  gnl_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_ack_sync (
      .i_clk  (i_src_clk),
      .i_rst_n(i_src_rst_n),
      .i_d    (ack_r),
      .o_q    (ack_sync)
  );

  gnl_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_dst_restart_sync (
      .i_clk  (i_src_clk),
      .i_rst_n(i_src_rst_n),
      .i_d    (dst_restart_r),
      .o_q    (dst_restart_sync)
  );

  gnl_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_dst_beat_sync (
      .i_clk  (i_src_clk),
      .i_rst_n(i_src_rst_n),
      .i_d    (dst_beat_r),
      .o_q    (dst_beat_sync)
  );

  gnl_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_src_beat_echo_sync (
      .i_clk  (i_src_clk),
      .i_rst_n(i_src_rst_n),
      .i_d    (src_beat_seen_r),
      .o_q    (src_beat_echo_sync)
  );

  // Source restart
  // The restart logic uses if statements so that an unknown beat from a
  // destination that has not had its first reset edge keeps us waiting in a
  // four-state simulation instead of making our state unknown.
  always_comb begin
    src_restart_nxt = src_restart_r;
    src_count_nxt   = src_count_r;
    if (src_restart_r && (dst_beat_sync != dst_beat_seen_r)) begin
      if (src_count_r == COUNT_W'(BEATS - 1)) begin
        src_restart_nxt = 1'b0;
      end else begin
        src_count_nxt = src_count_r + 1'b1;
      end
    end
  end

  // Source handshake
  // The request falls only on the acknowledge. A word accepted while the
  // acknowledge is still high waits in the holding register.
  assign o_src_busy  = src_restart_r || req_r || pending_r;
  assign src_accept  = i_src_valid && !o_src_busy;
  assign src_raise   = pending_r && !req_r && !ack_sync;
  assign pending_nxt = src_accept || (pending_r && !src_raise);

  always_comb begin
    req_nxt = req_r;
    if (req_r && ack_sync) begin
      req_nxt = 1'b0;
    end else if (src_raise) begin
      req_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      src_restart_r   <= 1'b1;
      src_count_r     <= '0;
      src_beat_r      <= 1'b0;
      dst_beat_seen_r <= 1'b0;
      req_r           <= 1'b0;
      pending_r       <= 1'b0;
    end else begin
      src_restart_r <= src_restart_nxt;
      src_count_r   <= src_count_nxt;
      if (dst_restart_sync && (src_beat_r == src_beat_echo_sync)) begin
        src_beat_r <= !src_beat_r;
      end
      dst_beat_seen_r <= dst_beat_sync;
      req_r           <= req_nxt;
      pending_r       <= pending_nxt;
    end
  end

  // The holding register has no reset. A source reset must not change the
  // word while the destination may still be taking it.
  always_ff @(posedge i_src_clk) begin
    if (i_src_rst_n && src_accept) begin
      data_r <= i_src_data;
    end
  end

  // Destination synchronizers
  gnl_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_req_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(i_dst_rst_n),
      .i_d    (req_r),
      .o_q    (req_sync)
  );

  gnl_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_src_restart_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(i_dst_rst_n),
      .i_d    (src_restart_r),
      .o_q    (src_restart_sync)
  );

  gnl_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_src_beat_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(i_dst_rst_n),
      .i_d    (src_beat_r),
      .o_q    (src_beat_sync)
  );

  gnl_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_dst_beat_echo_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(i_dst_rst_n),
      .i_d    (dst_beat_seen_r),
      .o_q    (dst_beat_echo_sync)
  );

  // Destination restart
  always_comb begin
    dst_restart_nxt = dst_restart_r;
    dst_count_nxt   = dst_count_r;
    if (dst_restart_r && (src_beat_sync != src_beat_seen_r)) begin
      if (dst_count_r == COUNT_W'(BEATS - 1)) begin
        dst_restart_nxt = 1'b0;
      end else begin
        dst_count_nxt = dst_count_r + 1'b1;
      end
    end
  end

  // Destination handshake
  // The acknowledge stays high through the restart, so the source raises no
  // new request, and a request still high when the restart ends is taken as
  // already answered.
  assign dst_take = !dst_restart_r && req_sync && !ack_r;

  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) begin
      dst_restart_r   <= 1'b1;
      dst_count_r     <= '0;
      dst_beat_r      <= 1'b0;
      src_beat_seen_r <= 1'b0;
      ack_r           <= 1'b1;
      o_dst_valid     <= 1'b0;
      o_dst_data      <= '0;
    end else begin
      dst_restart_r <= dst_restart_nxt;
      dst_count_r   <= dst_count_nxt;
      if (src_restart_sync && (dst_beat_r == dst_beat_echo_sync)) begin
        dst_beat_r <= !dst_beat_r;
      end
      src_beat_seen_r <= src_beat_sync;
      ack_r           <= dst_restart_r || req_sync;
      o_dst_valid     <= dst_take;
      if (dst_take) begin
        o_dst_data <= data_r;
      end
    end
  end

`ifndef SYNTHESIS
  // Source rules
  a_src_valid_not_busy :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) !(i_src_valid && o_src_busy))
  else $error("gnl_sync_req_ack: i_src_valid raised while busy");

  a_src_busy_rise :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) $past(
      i_src_rst_n && !o_src_busy
  ) && o_src_busy |-> $past(
      src_accept
  ))
  else $error("gnl_sync_req_ack: busy rose without an accepted word");

  a_src_data_held :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) $past(
      req_r || pending_r
  ) && (req_r || pending_r) |-> $stable(
      data_r
  ))
  else $error("gnl_sync_req_ack: word changed while it was offered");

  a_src_raise :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) $rose(
      req_r
  ) |-> $past(
      !src_restart_r && !ack_sync
  ))
  else $error("gnl_sync_req_ack: request raised over a high acknowledge or during a restart");

  a_src_req_held :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) i_src_rst_n && req_r && !ack_sync |=> req_r)
  else $error("gnl_sync_req_ack: request dropped before its acknowledge");

  a_src_idle_in_restart :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) src_restart_r |-> !req_r && !pending_r)
  else $error("gnl_sync_req_ack: word offered during a source restart");

  // Destination rules
  a_dst_valid_pulse :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) o_dst_valid |=> !o_dst_valid)
  else $error("gnl_sync_req_ack: destination valid longer than one cycle");

  a_dst_data_held :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) $past(
      i_dst_rst_n
  ) && !o_dst_valid |-> $stable(
      o_dst_data
  ))
  else $error("gnl_sync_req_ack: destination word changed without a valid strobe");

  a_dst_ack_in_restart :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) dst_restart_r |-> ack_r && !o_dst_valid)
  else $error("gnl_sync_req_ack: acknowledge low or word taken during a destination restart");

  a_dst_take_on_rise :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) o_dst_valid |-> $past(
      req_sync && !ack_r
  ))
  else $error("gnl_sync_req_ack: word taken without a rising request");
`endif

endmodule

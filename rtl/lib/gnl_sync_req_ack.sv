// Word synchronizer with a four-phase request and acknowledge.
// The source holds the word in a register and raises a request level, and the
// destination takes the word on the synchronized rising edge of the request
// and returns its own level as the acknowledge. A reset of either side starts
// a second handshake between the two sides, during which both keep the word
// handshake idle, so a level left over from before the reset is never taken
// for a new word.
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

  // Source side
  logic             req_r;
  logic             req_nxt;
  logic             pending_r;
  logic             pending_nxt;
  logic [WIDTH-1:0] data_r;
  logic             src_restart_r;
  logic             src_restart_nxt;
  logic             dst_restart_ack_r;
  logic             dst_restart_ack_nxt;
  logic             ack_sync;
  logic             dst_restart_sync;
  logic             src_restart_ack_sync;
  logic             src_accept;
  logic             src_raise;
  logic             src_link_up;

  // Destination side
  logic             ack_r;
  logic             ack_nxt;
  logic             dst_restart_r;
  logic             dst_restart_nxt;
  logic             src_restart_ack_r;
  logic             src_restart_ack_nxt;
  logic             req_sync;
  logic             src_restart_sync;
  logic             dst_restart_ack_sync;
  logic             dst_link_up;
  logic             dst_take;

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
  ) u_src_restart_ack_sync (
      .i_clk  (i_src_clk),
      .i_rst_n(i_src_rst_n),
      .i_d    (src_restart_ack_r),
      .o_q    (src_restart_ack_sync)
  );

  // Source handshake
  // A word accepted while the destination restarts waits in the holding
  // register. The destination takes no word until its restart has closed, so
  // the register may change as soon as the restart is seen here.
  assign src_link_up = !src_restart_r && !src_restart_ack_sync && !dst_restart_sync;
  assign o_src_busy  = src_restart_r || src_restart_ack_sync || req_r || pending_r;
  assign src_accept  = i_src_valid && !o_src_busy;
  assign src_raise   = src_link_up && pending_r && !req_r && !ack_sync;

  // A destination restart drops a raised request and its word. The word may
  // already have been taken, so offering it again could deliver it twice.
  always_comb begin
    req_nxt = req_r;
    if (!src_link_up || (req_r && ack_sync)) begin
      req_nxt = 1'b0;
    end else if (src_raise) begin
      req_nxt = 1'b1;
    end
  end

  assign pending_nxt = src_accept || (pending_r && !src_raise);

  // The restart flags are written with if statements on purpose. The other
  // side's flops are unknown until its first reset edge, and this keeps that
  // unknown from sticking in our flags in a four-state simulation.
  always_comb begin
    src_restart_nxt = src_restart_r;
    if (src_restart_ack_sync) begin
      src_restart_nxt = 1'b0;
    end
  end

  // The acknowledge of a destination restart waits for the request to fall, so
  // the destination sees the request low before it can leave its restart.
  always_comb begin
    dst_restart_ack_nxt = 1'b0;
    if (dst_restart_sync && !req_r) begin
      dst_restart_ack_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      req_r             <= 1'b0;
      pending_r         <= 1'b0;
      src_restart_r     <= 1'b1;
      dst_restart_ack_r <= 1'b0;
    end else begin
      req_r             <= req_nxt;
      pending_r         <= pending_nxt;
      src_restart_r     <= src_restart_nxt;
      dst_restart_ack_r <= dst_restart_ack_nxt;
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
  ) u_dst_restart_ack_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(i_dst_rst_n),
      .i_d    (dst_restart_ack_r),
      .o_q    (dst_restart_ack_sync)
  );

  // Destination handshake
  assign dst_link_up = !dst_restart_r && !dst_restart_ack_sync && !src_restart_sync;
  assign dst_take = dst_link_up && req_sync && !ack_r;
  assign ack_nxt = dst_link_up && req_sync;

  always_comb begin
    dst_restart_nxt = dst_restart_r;
    if (dst_restart_ack_sync) begin
      dst_restart_nxt = 1'b0;
    end
  end

  // The acknowledge of a source restart waits for our own acknowledge to fall,
  // so the source sees it low before it can leave its restart.
  always_comb begin
    src_restart_ack_nxt = 1'b0;
    if (src_restart_sync && !ack_r) begin
      src_restart_ack_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) begin
      ack_r             <= 1'b0;
      dst_restart_r     <= 1'b1;
      src_restart_ack_r <= 1'b0;
      o_dst_valid       <= 1'b0;
      o_dst_data        <= '0;
    end else begin
      ack_r             <= ack_nxt;
      dst_restart_r     <= dst_restart_nxt;
      src_restart_ack_r <= src_restart_ack_nxt;
      o_dst_valid       <= dst_take;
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
      src_link_up && !ack_sync
  ))
  else $error("gnl_sync_req_ack: request raised over a high acknowledge or a restart");

  a_src_req_held :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) i_src_rst_n && req_r && !ack_sync && src_link_up |=> req_r)
  else $error("gnl_sync_req_ack: request dropped before its acknowledge");

  a_src_restart_ack_order :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) dst_restart_ack_r |-> !req_r)
  else $error("gnl_sync_req_ack: destination restart acknowledged with the request high");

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

  a_dst_idle_in_restart :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) !dst_link_up |=> !ack_r && !o_dst_valid)
  else $error("gnl_sync_req_ack: word taken during a restart");

  a_dst_restart_ack_order :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) src_restart_ack_r |-> !ack_r)
  else $error("gnl_sync_req_ack: source restart acknowledged with the acknowledge high");
`endif

endmodule

// Asynchronous FIFO of DEPTH entries with Gray pointers and a whole-FIFO
// reset. Every write pointer clear flips a toggle bit, and the read side clears its
// own pointer and echoes the bit back. The write side runs only on two
// samples of its latest toggle echoed with no read request, so neither an
// old echo nor a read reset can close a handshake. A write into a full FIFO
// is dropped and marks the next accepted entry as following a loss.
module gnl_async_fifo #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 16
) (
    // Write side
    input  logic             i_wr_clk,
    input  logic             i_wr_rst_n,
    input  logic             i_wr_valid,
    input  logic [WIDTH-1:0] i_wr_data,
    output logic             o_wr_ready,
    output logic             o_wr_overflow,
    output logic             o_wr_run,
    // Read side
    input  logic             i_rd_clk,
    input  logic             i_rd_rst_n,
    output logic             o_rd_valid,
    output logic [WIDTH-1:0] o_rd_data,
    output logic             o_rd_lost,
    input  logic             i_rd_ready,
    output logic             o_rd_restart
);

  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned PW = AW + 1;

  function automatic logic [PW-1:0] bin2gray(input logic [PW-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [PW-1:0] gray2bin(input logic [PW-1:0] gray);
    logic [PW-1:0] bin;
    bin[PW-1] = gray[PW-1];
    for (int bit_index = PW - 2; bit_index >= 0; bit_index--) begin
      bin[bit_index] = bin[bit_index+1] ^ gray[bit_index];
    end
    return bin;
  endfunction

  // Storage, written in the write domain and read through the Gray pointers
  logic [DEPTH-1:0][WIDTH:0] mem_r;

  // Cross-domain levels. The pointers and the toggle and echo bits take one
  // flop more than the request levels, so a pointer that jumps to zero is
  // never used before the request that announces the jump, and a new toggle
  // is never seen before the write request that goes with it.
  localparam int unsigned REQ_STAGES = 2;
  localparam int unsigned PTR_STAGES = REQ_STAGES + 1;

  logic          wr_req_r;  // write side is not running
  logic          wr_toggle_r;  // flips at every write pointer clear
  logic          rd_req_r;  // read side was reset and waits for a new toggle
  logic          rd_echo_r;  // last toggle the read side has seen
  logic [PW-1:0] wr_gray_r;
  logic [PW-1:0] rd_gray_r;

  // ------------------------------------------------------------------
  // Write side
  // ------------------------------------------------------------------
  typedef enum logic [1:0] {
    WR_SETTLE,
    WR_REQ,
    WR_RELEASE,
    WR_RUN
  } wr_state_e;

  wr_state_e                wr_state_r;
  logic      [PTR_STAGES:0] wr_settle_r;
  logic      [      PW-1:0] wr_bin_r;
  logic                     wr_lost_r;
  logic                     wr_echo_sync;
  logic                     wr_rd_req_sync;
  logic                     wr_rd_req_late_r;
  logic                     wr_after_reset_r;
  logic      [      PW-1:0] wr_rd_gray_sync;
  logic                     wr_echoed;
  logic                     wr_full;
  logic                     wr_push;
  logic                     wr_drop;

  gnl_sync_bit #(
      .STAGES   (PTR_STAGES),
      .RESET_VAL(1'b0)
  ) u_wr_echo_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_d    (rd_echo_r),
      .o_q    (wr_echo_sync)
  );

  gnl_sync_bit #(
      .STAGES   (REQ_STAGES),
      .RESET_VAL(1'b0)
  ) u_wr_rd_req_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_d    (rd_req_r),
      .o_q    (wr_rd_req_sync)
  );

  for (genvar bit_index = 0; bit_index < PW; bit_index++) begin : g_wr_ptr_sync
    gnl_sync_bit #(
        .STAGES   (PTR_STAGES),
        .RESET_VAL(1'b0)
    ) u_sync (
        .i_clk  (i_wr_clk),
        .i_rst_n(i_wr_rst_n),
        .i_d    (rd_gray_r[bit_index]),
        .o_q    (wr_rd_gray_sync[bit_index])
    );
  end

  // The read request is also taken one flop later, at the age of the echo.
  // The read side changes both at one edge, and read at different ages they
  // could pair an old echo with a newer request level.
  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_rd_req_late_r <= 1'b0;
    end else begin
      wr_rd_req_late_r <= wr_rd_req_sync;
    end
  end

  assign wr_echoed = wr_echo_sync == wr_toggle_r && !wr_rd_req_late_r && !wr_rd_req_sync;
  assign wr_full = wr_gray_r == {~wr_rd_gray_sync[PW-1:PW-2], wr_rd_gray_sync[PW-3:0]};
  assign o_wr_run = i_wr_rst_n && (wr_state_r == WR_RUN) && !wr_rd_req_sync;
  assign o_wr_ready = o_wr_run && !wr_full;
  assign wr_push = i_wr_valid && o_wr_ready;
  assign wr_drop = i_wr_valid && o_wr_run && wr_full;
  assign o_wr_overflow = wr_drop;

  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_state_r  <= WR_SETTLE;
      wr_settle_r <= '0;
      wr_after_reset_r   <= 1'b1;
      wr_req_r    <= 1'b1;
      wr_toggle_r <= 1'b0;
      wr_bin_r    <= '0;
      wr_gray_r   <= '0;
      wr_lost_r   <= 1'b0;
    end else begin
      wr_settle_r <= {wr_settle_r[PTR_STAGES-1:0], 1'b1};
      unique case (wr_state_r)
        // After a reset the echo synchronizer is refilled, plus one edge
        // because its first sample may still resolve to the value from
        // before the reset. The toggle is then set against the echo so the
        // request is pending.
        WR_SETTLE: begin
          if (wr_settle_r[PTR_STAGES]) begin
            wr_state_r  <= WR_REQ;
            wr_toggle_r <= !wr_echo_sync;
          end
        end
        // A read request seen with the echo in place means the read side
        // took this toggle as its starting value after a reset, so it needs
        // one more.
        WR_REQ: begin
          if (wr_echo_sync == wr_toggle_r && wr_rd_req_late_r) begin
            wr_toggle_r <= !wr_toggle_r;
          end else if (wr_echoed) begin
            wr_state_r <= WR_RELEASE;
          end
        end
        // The two views can each resolve one edge late, and the echo leaves
        // the read side together with its pointer clear, whose synchronizer
        // is as deep. A second sample of the echo on the next edge covers
        // both. After a reset the echo may still answer a toggle sent before
        // it, so one more round is run, whose toggle has none other in
        // flight.
        WR_RELEASE: begin
          if (wr_echoed && wr_after_reset_r) begin
            wr_state_r <= WR_REQ;
            wr_after_reset_r <= 1'b0;
            wr_toggle_r <= !wr_toggle_r;
          end else if (wr_echoed) begin
            wr_state_r <= WR_RUN;
            wr_req_r   <= 1'b0;
          end else begin
            wr_state_r <= WR_REQ;
          end
        end
        WR_RUN: begin
          if (wr_rd_req_sync) begin
            wr_state_r  <= WR_REQ;
            wr_req_r    <= 1'b1;
            wr_toggle_r <= !wr_toggle_r;
            wr_bin_r    <= '0;
            wr_gray_r   <= '0;
            wr_lost_r   <= 1'b0;
          end else if (wr_push) begin
            wr_bin_r  <= wr_bin_r + 1'b1;
            wr_gray_r <= bin2gray(wr_bin_r + 1'b1);
            wr_lost_r <= 1'b0;
          end else if (wr_drop) begin
            wr_lost_r <= 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_wr_clk) begin
    if (wr_push) begin
      mem_r[wr_bin_r[AW-1:0]] <= {wr_lost_r, i_wr_data};
    end
  end

  // ------------------------------------------------------------------
  // Read side
  // ------------------------------------------------------------------
  typedef enum logic [1:0] {
    RD_SETTLE,
    RD_WAIT,
    RD_ACK,
    RD_RUN
  } rd_state_e;

  rd_state_e                rd_state_r;
  logic      [PTR_STAGES:0] rd_settle_r;
  logic      [      PW-1:0] rd_bin_r;
  logic                     rd_own_reset_r;
  logic                     rd_wr_req_sync;
  logic                     rd_toggle_sync;
  logic      [      PW-1:0] rd_wr_gray_sync;
  logic                     rd_new_toggle;
  logic                     rd_empty;
  logic                     rd_pop;

  gnl_sync_bit #(
      .STAGES   (REQ_STAGES),
      .RESET_VAL(1'b0)
  ) u_rd_wr_req_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_d    (wr_req_r),
      .o_q    (rd_wr_req_sync)
  );

  gnl_sync_bit #(
      .STAGES   (PTR_STAGES),
      .RESET_VAL(1'b0)
  ) u_rd_toggle_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_d    (wr_toggle_r),
      .o_q    (rd_toggle_sync)
  );

  for (genvar bit_index = 0; bit_index < PW; bit_index++) begin : g_rd_ptr_sync
    gnl_sync_bit #(
        .STAGES   (PTR_STAGES),
        .RESET_VAL(1'b0)
    ) u_sync (
        .i_clk  (i_rd_clk),
        .i_rst_n(i_rd_rst_n),
        .i_d    (wr_gray_r[bit_index]),
        .o_q    (rd_wr_gray_sync[bit_index])
    );
  end

  assign rd_new_toggle = rd_toggle_sync != rd_echo_r;
  assign rd_empty = rd_gray_r == rd_wr_gray_sync;
  assign o_rd_valid = i_rd_rst_n && (rd_state_r == RD_RUN) && !rd_wr_req_sync && !rd_new_toggle
      && !rd_empty;
  assign rd_pop = o_rd_valid && i_rd_ready;
  assign {o_rd_lost, o_rd_data} = mem_r[rd_bin_r[AW-1:0]];

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_state_r     <= RD_SETTLE;
      rd_settle_r    <= '0;
      rd_req_r       <= 1'b1;
      rd_echo_r      <= 1'b0;
      rd_bin_r       <= '0;
      rd_gray_r      <= '0;
      rd_own_reset_r <= 1'b1;
      o_rd_restart   <= 1'b0;
    end else begin
      rd_settle_r  <= {rd_settle_r[PTR_STAGES-1:0], 1'b1};
      o_rd_restart <= 1'b0;

      // A toggle is answered only while the write request is seen high. Every
      // real request raises the level no later than the toggle, so a toggle
      // that arrives with the level low is a late copy of one already
      // answered, and is followed without clearing the pointer.
      if (rd_new_toggle) begin
        rd_echo_r <= rd_toggle_sync;
      end

      unique case (rd_state_r)
        // After its own reset the read side takes the toggle it finds as a
        // starting value (settled as on the write side) and keeps asking
        // until the toggle moves, so only a toggle sent after the reset can
        // close the handshake.
        RD_SETTLE: begin
          rd_echo_r <= rd_toggle_sync;
          if (rd_settle_r[PTR_STAGES]) begin
            rd_state_r <= RD_WAIT;
          end
        end
        RD_WAIT: begin
          if (rd_new_toggle && rd_wr_req_sync) begin
            rd_state_r <= RD_ACK;
            rd_req_r   <= 1'b0;
          end
        end
        RD_ACK: begin
          if (!rd_new_toggle && !rd_wr_req_sync) begin
            rd_state_r     <= RD_RUN;
            rd_own_reset_r <= 1'b0;
            o_rd_restart   <= !rd_own_reset_r;
          end
        end
        RD_RUN: begin
          if (rd_new_toggle && rd_wr_req_sync) begin
            rd_state_r <= RD_ACK;
            rd_bin_r   <= '0;
            rd_gray_r  <= '0;
          end else if (rd_pop) begin
            rd_bin_r  <= rd_bin_r + 1'b1;
            rd_gray_r <= bin2gray(rd_bin_r + 1'b1);
          end
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  // Depth
  initial begin
    assert (DEPTH >= 4 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "gnl_async_fifo needs a power-of-two DEPTH of at least 4");
  end

  // Pointer and handshake invariants
  logic [PW-1:0] wr_used;
  logic [PW-1:0] rd_used;

  assign wr_used = wr_bin_r - gray2bin(wr_rd_gray_sync);
  assign rd_used = gray2bin(rd_wr_gray_sync) - rd_bin_r;

  a_wr_no_overflow :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) o_wr_run |-> (wr_used <= PW'(DEPTH)))
  else $error("gnl_async_fifo: write pointer ran %0d entries ahead", wr_used);

  a_rd_no_overflow :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) o_rd_valid |-> (rd_used <= PW'(DEPTH)))
  else $error("gnl_async_fifo: read side sees %0d entries", rd_used);

  a_no_read_empty :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) rd_pop |-> !rd_empty)
  else $error("gnl_async_fifo: pop while empty");

  a_no_write_full :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) wr_push |-> !wr_full)
  else $error("gnl_async_fifo: push while full");

  a_wr_gray_step :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) !wr_req_r && $past(
      !wr_req_r
  ) |-> $onehot0(
      wr_gray_r ^ $past(wr_gray_r)
  ))
  else $error("gnl_async_fifo: write Gray pointer changed by more than one bit");

  a_rd_gray_step :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) (rd_state_r == RD_RUN) && $past(
      rd_state_r == RD_RUN
  ) |-> $onehot0(
      rd_gray_r ^ $past(rd_gray_r)
  ))
  else $error("gnl_async_fifo: read Gray pointer changed by more than one bit");

  a_wr_idle_in_handshake :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) (wr_state_r != WR_RUN) |-> !o_wr_ready)
  else $error("gnl_async_fifo: write accepted during the reset handshake");

  a_rd_idle_in_handshake :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) (rd_state_r != RD_RUN) |-> !o_rd_valid)
  else $error("gnl_async_fifo: read offered during the reset handshake");

  // Handshake levels and pointers
  a_wr_req_level :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) wr_req_r == (wr_state_r != WR_RUN))
  else $error("gnl_async_fifo: write request level out of step with the state");

  a_wr_cleared :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) wr_req_r |-> wr_bin_r == '0 && wr_gray_r == '0)
  else $error("gnl_async_fifo: write pointer moved during the handshake");

  a_rd_req_level :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
    rd_req_r == (rd_state_r == RD_SETTLE || rd_state_r == RD_WAIT))
  else $error("gnl_async_fifo: read request level out of step with the state");

  a_rd_cleared :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) rd_state_r != RD_RUN |-> rd_bin_r == '0 && rd_gray_r == '0)
  else $error("gnl_async_fifo: read pointer moved during the handshake");

  // Toggles and echoes
  a_wr_toggle_in_request :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) $changed(wr_toggle_r) |-> wr_req_r)
  else $error("gnl_async_fifo: write toggle moved outside a request");

  a_wr_run_on_echo :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) $fell(
      wr_req_r
  ) |-> $past(
      wr_echoed, 1
  ) && $past(
      wr_echoed, 2
  ))
  else $error("gnl_async_fifo: write side ran without two samples of its toggle echoed");

  a_rd_req_held :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) $fell(
      rd_req_r
  ) |-> $past(
      rd_new_toggle && rd_wr_req_sync
  ))
  else $error("gnl_async_fifo: read request dropped without a new toggle");

  a_rd_answer_clears :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
    rd_new_toggle && rd_wr_req_sync && rd_state_r != RD_SETTLE |=> rd_state_r == RD_ACK && rd_bin_r == '0)
  else $error("gnl_async_fifo: toggle answered without a read pointer clear");

  a_rd_no_pop_pending :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) o_rd_valid |-> !rd_new_toggle && !rd_wr_req_sync)
  else $error("gnl_async_fifo: read offered with a write request pending");
`endif

endmodule

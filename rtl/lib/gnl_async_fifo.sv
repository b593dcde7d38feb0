// Sixteen-entry asynchronous FIFO with Gray pointers and a whole-FIFO reset.
// Either side's reset starts a request and acknowledge between the two sides.
// The write side clears its pointer and raises its request, the read side
// clears its own pointer and acknowledges, and writes resume only when both
// sides are out of reset and the handshake has closed. A write into a full
// FIFO is dropped and marks the next accepted entry as following a loss.
module gnl_async_fifo #(
    parameter int unsigned WIDTH = 16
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

  localparam int unsigned DEPTH = 16;
  localparam int unsigned AW = 4;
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

  // Cross-domain levels
  logic                      wr_req_r;  // write side holds the FIFO in reset
  logic                      rd_req_r;  // read side was reset and asks for a handshake
  logic                      rd_ack_r;  // read side has cleared its pointer
  logic [   PW-1:0]          wr_gray_r;
  logic [   PW-1:0]          rd_gray_r;

  // ------------------------------------------------------------------
  // Write side
  // ------------------------------------------------------------------
  typedef enum logic [1:0] {
    WR_REQ,
    WR_RELEASE,
    WR_RUN
  } wr_state_e;

  wr_state_e          wr_state_r;
  logic      [PW-1:0] wr_bin_r;
  logic               wr_lost_r;
  logic               wr_ack_sync;
  logic               wr_rd_req_sync;
  logic      [PW-1:0] wr_rd_gray_sync;
  logic               wr_full;
  logic               wr_push;
  logic               wr_drop;

  gnl_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_wr_ack_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_d    (rd_ack_r),
      .o_q    (wr_ack_sync)
  );

  gnl_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_wr_rd_req_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_d    (rd_req_r),
      .o_q    (wr_rd_req_sync)
  );

  // The pointers take one flop more than the request levels, so a pointer
  // that jumps to zero in a reset is never used before the request that
  // announces the jump.
  for (genvar bit_index = 0; bit_index < PW; bit_index++) begin : g_wr_ptr_sync
    gnl_sync_bit #(
        .STAGES   (3),
        .RESET_VAL(1'b0)
    ) u_sync (
        .i_clk  (i_wr_clk),
        .i_rst_n(i_wr_rst_n),
        .i_d    (rd_gray_r[bit_index]),
        .o_q    (wr_rd_gray_sync[bit_index])
    );
  end

  assign wr_full = wr_gray_r == {~wr_rd_gray_sync[PW-1:PW-2], wr_rd_gray_sync[PW-3:0]};
  assign o_wr_run = i_wr_rst_n && (wr_state_r == WR_RUN) && !wr_rd_req_sync;
  assign o_wr_ready = o_wr_run && !wr_full;
  assign wr_push = i_wr_valid && o_wr_ready;
  assign wr_drop = i_wr_valid && o_wr_run && wr_full;
  assign o_wr_overflow = wr_drop;

  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_state_r <= WR_REQ;
      wr_req_r   <= 1'b1;
      wr_bin_r   <= '0;
      wr_gray_r  <= '0;
      wr_lost_r  <= 1'b0;
    end else begin
      unique case (wr_state_r)
        WR_REQ: begin
          if (wr_ack_sync) begin
            wr_state_r <= WR_RELEASE;
            wr_req_r   <= 1'b0;
          end
        end
        WR_RELEASE: begin
          if (!wr_ack_sync) begin
            wr_state_r <= WR_RUN;
          end
        end
        WR_RUN: begin
          if (wr_rd_req_sync) begin
            wr_state_r <= WR_REQ;
            wr_req_r   <= 1'b1;
            wr_bin_r   <= '0;
            wr_gray_r  <= '0;
            wr_lost_r  <= 1'b0;
          end else if (wr_push) begin
            wr_bin_r  <= wr_bin_r + 1'b1;
            wr_gray_r <= bin2gray(wr_bin_r + 1'b1);
            wr_lost_r <= 1'b0;
          end else if (wr_drop) begin
            wr_lost_r <= 1'b1;
          end
        end
        default: begin
          wr_state_r <= WR_REQ;
          wr_req_r   <= 1'b1;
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
    RD_WAIT,
    RD_ACK,
    RD_RUN
  } rd_state_e;

  rd_state_e          rd_state_r;
  logic      [PW-1:0] rd_bin_r;
  logic               rd_own_reset_r;
  logic               rd_wr_req_sync;
  logic      [PW-1:0] rd_wr_gray_sync;
  logic               rd_empty;
  logic               rd_pop;

  gnl_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_rd_wr_req_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_d    (wr_req_r),
      .o_q    (rd_wr_req_sync)
  );

  for (genvar bit_index = 0; bit_index < PW; bit_index++) begin : g_rd_ptr_sync
    gnl_sync_bit #(
        .STAGES   (3),
        .RESET_VAL(1'b0)
    ) u_sync (
        .i_clk  (i_rd_clk),
        .i_rst_n(i_rd_rst_n),
        .i_d    (wr_gray_r[bit_index]),
        .o_q    (rd_wr_gray_sync[bit_index])
    );
  end

  assign rd_empty = rd_gray_r == rd_wr_gray_sync;
  assign o_rd_valid = i_rd_rst_n && (rd_state_r == RD_RUN) && !rd_wr_req_sync && !rd_empty;
  assign rd_pop = o_rd_valid && i_rd_ready;
  assign {o_rd_lost, o_rd_data} = mem_r[rd_bin_r[AW-1:0]];

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_state_r     <= RD_WAIT;
      rd_req_r       <= 1'b1;
      rd_ack_r       <= 1'b0;
      rd_bin_r       <= '0;
      rd_gray_r      <= '0;
      rd_own_reset_r <= 1'b1;
      o_rd_restart   <= 1'b0;
    end else begin
      o_rd_restart <= 1'b0;
      unique case (rd_state_r)
        // After its own reset the read side keeps asking until the write
        // side answers, however short the reset was.
        RD_WAIT: begin
          if (rd_wr_req_sync) begin
            rd_state_r <= RD_ACK;
            rd_req_r   <= 1'b0;
            rd_ack_r   <= 1'b1;
          end
        end
        RD_ACK: begin
          if (!rd_wr_req_sync) begin
            rd_state_r     <= RD_RUN;
            rd_ack_r       <= 1'b0;
            rd_own_reset_r <= 1'b0;
            o_rd_restart   <= !rd_own_reset_r;
          end
        end
        RD_RUN: begin
          if (rd_wr_req_sync) begin
            rd_state_r <= RD_ACK;
            rd_ack_r   <= 1'b1;
            rd_bin_r   <= '0;
            rd_gray_r  <= '0;
          end else if (rd_pop) begin
            rd_bin_r  <= rd_bin_r + 1'b1;
            rd_gray_r <= bin2gray(rd_bin_r + 1'b1);
          end
        end
        default: begin
          rd_state_r <= RD_WAIT;
          rd_req_r   <= 1'b1;
          rd_ack_r   <= 1'b0;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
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
`endif

endmodule

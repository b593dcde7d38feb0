// Word synchronizer with a four-phase request and acknowledge.
// The source holds the word in a register and raises a request level. The
// destination takes the word on the synchronized rising edge of the request
// and returns the level as its acknowledge. The source drops the request when
// the acknowledge arrives and is free again once the acknowledge has fallen.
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
  logic [WIDTH-1:0] data_r;
  logic             ack_sync;
  logic             ack_level;

  // The acknowledge synchronizer resets to one, so after a source reset the
  // source stays busy until it has seen the acknowledge low. Otherwise a short
  // source reset could drop and raise the request between two destination
  // edges, and the destination would miss the new word.
  gnl_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b1)
  ) u_ack_sync (
      .i_clk  (i_src_clk),
      .i_rst_n(i_src_rst_n),
      .i_d    (ack_level),
      .o_q    (ack_sync)
  );

  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      req_r <= 1'b0;
    end else if (i_src_valid && !o_src_busy) begin
      req_r <= 1'b1;
    end else if (req_r && ack_sync) begin
      req_r <= 1'b0;
    end
  end

  // The word register has no reset. A source reset while the destination is
  // still taking the word must not change it under the destination.
  always_ff @(posedge i_src_clk) begin
    if (i_src_rst_n && i_src_valid && !o_src_busy) begin
      data_r <= i_src_data;
    end
  end

  assign o_src_busy = req_r | ack_sync;

  // Destination side
  logic req_sync;
  logic req_seen_r;

  gnl_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_req_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(i_dst_rst_n),
      .i_d    (req_r),
      .o_q    (req_sync)
  );

  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) begin
      req_seen_r  <= 1'b0;
      o_dst_valid <= 1'b0;
      o_dst_data  <= '0;
    end else begin
      req_seen_r  <= req_sync;
      o_dst_valid <= req_sync && !req_seen_r;
      if (req_sync && !req_seen_r) begin
        o_dst_data <= data_r;
      end
    end
  end

  assign ack_level = req_seen_r;

`ifndef SYNTHESIS
  // Handshake rules
  a_src_valid_not_busy :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) !(i_src_valid && o_src_busy))
  else $error("gnl_sync_req_ack: i_src_valid raised while busy");

  a_src_data_held :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) req_r && $past(
      req_r
  ) |-> $stable(
      data_r
  ))
  else $error("gnl_sync_req_ack: word changed while the request was up");

  a_dst_valid_pulse :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) o_dst_valid |=> !o_dst_valid)
  else $error("gnl_sync_req_ack: destination valid longer than one cycle");
`endif

endmodule

// Reset synchronizer, two flops
module gnl_rst_sync (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  // Both flops clear at the first edge that samples the reset, so the output
  // is known one edge after power-up, and release still takes two edges. The
  // input must stay asserted for at least two clock edges.
  //
  // Only release is synchronized. An assertion that lands on the edge can
  // leave sync_r[1] undecided for that one cycle, which is harmless because
  // every flop of the domain is cleared again at the next edge. A release
  // always shifts in behind a cleared sync_r[0], so sync_r[1] never sees the
  // raw input change.
  logic [1:0] sync_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_r <= '0;
    end else begin
      sync_r <= {sync_r[0], 1'b1};
    end
  end

  assign o_rst_n = sync_r[1];

endmodule

// Reset synchronizer, two flops
module gnl_rst_sync (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  // These flops carry the reset itself, so they have no reset of their own.
  // The input must stay asserted for at least two clock edges.
  logic [1:0] sync_r;

  always_ff @(posedge i_clk) begin
    sync_r <= {sync_r[0], i_rst_n};
  end

  assign o_rst_n = sync_r[1];

endmodule

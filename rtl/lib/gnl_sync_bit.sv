// Level synchronizer for one bit
module gnl_sync_bit #(
    parameter int unsigned STAGES    = 2,
    parameter bit          RESET_VAL = 1'b0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_d,
    output logic o_q
);

  logic [STAGES-1:0] sync_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_r <= {STAGES{RESET_VAL}};
    end else begin
      sync_r <= {sync_r[STAGES-2:0], i_d};
    end
  end

  assign o_q = sync_r[STAGES-1];

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "gnl_sync_bit needs at least two stages");
  end
`endif

endmodule

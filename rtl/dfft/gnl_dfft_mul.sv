// Signed multiply in two stages, split on the low byte of the second operand
module gnl_dfft_mul #(
    parameter int unsigned A_W = 16,
    parameter int unsigned B_W = 16
) (
    input  logic                      i_clk,
    input  logic signed [    A_W-1:0] i_a,
    input  logic signed [    B_W-1:0] i_b,
    output logic signed [A_W+B_W-1:0] o_p
);

  localparam int unsigned LO_W = 8;
  localparam int unsigned HI_W = B_W - LO_W;

  logic signed [  A_W+LO_W:0] lo_r;
  logic signed [A_W+HI_W-1:0] hi_r;

  // Partial products
  always_ff @(posedge i_clk) begin
    lo_r <= i_a * $signed({1'b0, i_b[LO_W-1:0]});
    hi_r <= i_a * $signed(i_b[B_W-1:LO_W]);
  end

  // Recombine
  always_ff @(posedge i_clk) begin
    o_p <= $signed({hi_r, LO_W'(0)}) + (A_W + B_W)'(lo_r);
  end

endmodule

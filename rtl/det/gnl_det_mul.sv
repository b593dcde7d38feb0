// Signed multiply in three stages: byte-slice products, pair sums, total
module gnl_det_mul #(
    parameter int unsigned A_W = 32,
    parameter int unsigned B_W = 16
) (
    input  logic                      i_clk,
    input  logic signed [    A_W-1:0] i_a,
    input  logic signed [    B_W-1:0] i_b,
    output logic signed [A_W+B_W-1:0] o_p
);

  localparam int unsigned SLICES = (B_W + 7) / 8;
  localparam int unsigned P_W = A_W + B_W;

  logic signed [B_W+31:0] b_ext;
  logic signed [ P_W-1:0] part_r[4];
  logic signed [ P_W-1:0] pair_r[2];

  assign b_ext = (B_W + 32)'(i_b);

  // Slice products, the top slice carries the sign
  logic signed [A_W+8:0] prod[4];

  always_comb begin
    for (int s = 0; s < 4; s++) begin
      if (s >= SLICES) begin
        prod[s] = '0;
      end else if (s == SLICES - 1) begin
        prod[s] = i_a * $signed(b_ext[8*s+:9]);
      end else begin
        prod[s] = i_a * $signed({1'b0, b_ext[8*s+:8]});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < 4; s++) begin
      part_r[s] <= P_W'(prod[s]) <<< (8 * s);
    end
  end

  // The total's upper half is summed with and without a carry in and picked by
  // the carry of the lower half, because a single add of the whole word misses
  // the clock.
  localparam int unsigned LO_W = P_W / 2;
  localparam int unsigned HI_W = P_W - LO_W;

  logic [  LO_W:0] sum_lo;
  logic [HI_W-1:0] sum_hi;
  logic [HI_W-1:0] sum_hi_carry;

  assign sum_lo = {1'b0, pair_r[0][LO_W-1:0]} + {1'b0, pair_r[1][LO_W-1:0]};
  assign sum_hi = pair_r[0][P_W-1:LO_W] + pair_r[1][P_W-1:LO_W];
  assign sum_hi_carry = pair_r[0][P_W-1:LO_W] + pair_r[1][P_W-1:LO_W] + HI_W'(1);

  always_ff @(posedge i_clk) begin
    pair_r[0] <= part_r[0] + part_r[1];
    pair_r[1] <= part_r[2] + part_r[3];
    o_p       <= {sum_lo[LO_W] ? sum_hi_carry : sum_hi, sum_lo[LO_W-1:0]};
  end

`ifndef SYNTHESIS
  initial begin
    assert (B_W <= 32)
    else $fatal(1, "gnl_det_mul takes at most four byte slices");
  end
`endif

endmodule

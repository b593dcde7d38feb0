// Each flop loads only in solver steps where its clock input is high
(* techmap_celltype = "$dff" *)
module clock_tick_dff (
    CLK,
    D,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;
  input CLK;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;

  wire _TECHMAP_FAIL_ = !CLK_POLARITY;

  $ff #(
      .WIDTH(WIDTH)
  ) _TECHMAP_REPLACE_ (
      .D(CLK ? D : Q),
      .Q(Q)
  );
endmodule

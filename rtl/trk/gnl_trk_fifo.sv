// Dump FIFO towards the loop engine, drops and flags when full
module gnl_trk_fifo
  import gnl_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_push,
    input  dump_t i_data,
    output logic  o_drop,
    output logic  o_valid,
    output dump_t o_data,
    input  logic  i_ready
);

  dump_t [DEPTH-1:0] mem_r;
  logic [AW-1:0] wr_ptr_r;
  logic [AW-1:0] rd_ptr_r;
  logic [AW:0] count_r;
  logic full;
  logic push;
  logic pop;

  assign full = count_r == (AW + 1)'(DEPTH);
  assign push = i_push && !full;
  assign pop  = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      o_drop   <= 1'b0;
    end else begin
      o_drop <= i_push && full;
      if (push) wr_ptr_r <= AW'(wr_ptr_r + 1'b1);
      if (pop) rd_ptr_r <= AW'(rd_ptr_r + 1'b1);
      count_r <= (AW + 1)'(count_r + (AW + 1)'(push) - (AW + 1)'(pop));
    end
    if (push) mem_r[wr_ptr_r] <= i_data;
  end

  assign o_valid = count_r != '0;
  assign o_data  = mem_r[rd_ptr_r];

`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (AW + 1)'(DEPTH));
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> (o_valid && $stable(
      o_data
  )));
  a_drop_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_push && full) |=> o_drop);
`endif

endmodule

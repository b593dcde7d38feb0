// Dump FIFO towards the loop engine, drops and flags when full.
// The entries sit in a two-port RAM with one entry per channel, so a whole
// millisecond of dumps fits even when every channel's epoch falls in the same
// few pairs. The head is prefetched into an output register, so o_data is a
// flop and holds while the loop engine is busy.
module gnl_trk_fifo
  import gnl_pkg::*;
#(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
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

  localparam int unsigned DUMP_W = $bits(dump_t);

  logic [AW-1:0] wr_ptr_r;
  logic [AW-1:0] rd_ptr_r;
  logic [AW:0] ram_count_r;
  logic [AW:0] total_r;
  logic read_r;
  logic out_valid_r;
  dump_t out_r;
  logic [DUMP_W-1:0] ram_rdata;
  logic full;
  logic push;
  logic pop;
  logic fetch;

  // Occupancy counts the RAM and the output register together
  assign full  = total_r == (AW + 1)'(DEPTH);
  assign push  = i_push && !full;
  assign pop   = out_valid_r && i_ready;
  assign fetch = (ram_count_r != '0) && !out_valid_r && !read_r;

  // Entry store
  gnl_ram_1r1w #(
      .WIDTH(DUMP_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (push),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_data),
      .i_re   (fetch),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_rdata)
  );

  // Pointers and counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      ram_count_r <= '0;
      total_r     <= '0;
      read_r      <= 1'b0;
      out_valid_r <= 1'b0;
      o_drop      <= 1'b0;
    end else begin
      o_drop <= i_push && full;
      read_r <= fetch;

      if (push) begin
        wr_ptr_r <= (wr_ptr_r == AW'(DEPTH - 1)) ? '0 : AW'(wr_ptr_r + 1'b1);
      end
      if (fetch) begin
        rd_ptr_r <= (rd_ptr_r == AW'(DEPTH - 1)) ? '0 : AW'(rd_ptr_r + 1'b1);
      end
      ram_count_r <= (AW + 1)'(ram_count_r + (AW + 1)'(push) - (AW + 1)'(fetch));
      total_r     <= (AW + 1)'(total_r + (AW + 1)'(push) - (AW + 1)'(pop));

      if (read_r) begin
        out_valid_r <= 1'b1;
      end else if (pop) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  // Head register
  always_ff @(posedge i_clk) begin
    if (read_r) begin
      out_r <= dump_t'(ram_rdata);
    end
  end

  assign o_valid = out_valid_r;
  assign o_data  = out_r;

`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) total_r <= (AW + 1)'(DEPTH));
  a_count_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    total_r == ram_count_r + (AW + 1)'(out_valid_r) + (AW + 1)'(read_r));
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> (o_valid && $stable(
      o_data
  )));
  a_drop_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_push && full) |=> o_drop);
  a_no_pop_on_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r |-> !out_valid_r);
`endif

endmodule

// AXI4 write port between the record master and the memory model
interface gnl_tb_axi_if (
  input logic clk,
  input logic rst_n
);
  logic [ 3:0] awid;
  logic [31:0] awaddr;
  logic [ 7:0] awlen;
  logic [ 2:0] awsize;
  logic [ 1:0] awburst;
  logic [ 3:0] awcache;
  logic [ 2:0] awprot;
  logic        awvalid;
  logic        awready;
  logic [63:0] wdata;
  logic [ 7:0] wstrb;
  logic        wlast;
  logic        wvalid;
  logic        wready;
  logic [ 3:0] bid;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;

`ifndef SYNTHESIS
  // Master side of the handshakes
  a_awvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen, awsize, awburst}))
  else $error("AW channel dropped or changed before awready");

  a_wvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
  else $error("W channel dropped or changed before wready");

  // Record bursts are eight beats of 64 bits, INCR, inside one 4 KB page
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> awlen == 8'd7 && awsize == 3'd3 && awburst == 2'b01 && awaddr[5:0] == 6'd0)
  else $error("record burst is not 8 x 64 bits INCR on a 64-byte boundary");

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && $past(!rst_n, 1) && $past(!rst_n, 2) && $past(!rst_n, 3)
    |-> !awvalid && !wvalid)
  else $error("record master valid during core reset");
`endif
endinterface

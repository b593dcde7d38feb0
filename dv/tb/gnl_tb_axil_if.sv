// AXI4-Lite host port of the testbench
interface gnl_tb_axil_if (
  input logic clk,
  input logic rst_n
);
  logic [15:0] awaddr;
  logic [ 2:0] awprot;
  logic        awvalid;
  logic        awready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        wvalid;
  logic        wready;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [15:0] araddr;
  logic [ 2:0] arprot;
  logic        arvalid;
  logic        arready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rvalid;
  logic        rready;

`ifndef SYNTHESIS
  // Slave side of the handshakes
  a_bvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(bresp))
  else $error("B channel dropped or changed before bready");

  a_rvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rvalid && !rready |=> rvalid && $stable(rdata) && $stable(rresp))
  else $error("R channel dropped or changed before rready");

  // Nothing accepted or returned while the core is in reset. The reset passes
  // a synchronizer first, so we allow its first cycles.
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && $past(!rst_n, 1) && $past(!rst_n, 2) && $past(!rst_n, 3)
    |-> !awready && !wready && !arready && !bvalid && !rvalid)
  else $error("AXI4-Lite slave active during core reset");
`endif
endinterface

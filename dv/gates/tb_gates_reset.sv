// Gate-level reset check: every flop starts unknown, both resets are held,
// and after release every control output of the netlist must be known.
`timescale 1ps / 1ps
module tb_gates_reset;

  localparam int unsigned CORE_HALF_PS = 1018;
  localparam int unsigned SAMPLE_HALF_PS = 12219;
  localparam int unsigned RESET_CORE_CYCLES = 40;
  localparam int unsigned CHECK_CORE_CYCLES = 400;

  logic core_clk = 1'b0;
  logic sample_clk = 1'b0;
  logic core_rst_n = 1'b0;
  logic sample_rst_n = 1'b0;

  always #(CORE_HALF_PS) core_clk = !core_clk;
  always #(SAMPLE_HALF_PS) sample_clk = !sample_clk;

  logic [ 7:0] agc_l1;
  logic [ 7:0] agc_l5;
  logic        awready;
  logic        wready;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        arready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rvalid;
  logic [ 3:0] m_awid;
  logic [31:0] m_awaddr;
  logic [ 7:0] m_awlen;
  logic [ 2:0] m_awsize;
  logic [ 1:0] m_awburst;
  logic [ 3:0] m_awcache;
  logic [ 2:0] m_awprot;
  logic        m_awvalid;
  logic [63:0] m_wdata;
  logic [ 7:0] m_wstrb;
  logic        m_wlast;
  logic        m_wvalid;
  logic        m_bready;
  logic        irq;
  logic        pps;

  gnl_top_netlist u_dut (
      .i_sample_clk    (sample_clk),
      .i_sample_rst_n  (sample_rst_n),
      .i_l1_i          (4'd1),
      .i_l1_q          (4'd15),
      .i_l5_i          (4'd1),
      .i_l5_q          (4'd15),
      .i_time_mark     (1'b0),
      .o_agc_l1        (agc_l1),
      .o_agc_l5        (agc_l5),
      .i_core_clk      (core_clk),
      .i_core_rst_n    (core_rst_n),
      .i_s_axil_awaddr (16'h0),
      .i_s_axil_awprot (3'h0),
      .i_s_axil_awvalid(1'b0),
      .o_s_axil_awready(awready),
      .i_s_axil_wdata  (32'h0),
      .i_s_axil_wstrb  (4'h0),
      .i_s_axil_wvalid (1'b0),
      .o_s_axil_wready (wready),
      .o_s_axil_bresp  (bresp),
      .o_s_axil_bvalid (bvalid),
      .i_s_axil_bready (1'b1),
      .i_s_axil_araddr (16'h0),
      .i_s_axil_arprot (3'h0),
      .i_s_axil_arvalid(1'b0),
      .o_s_axil_arready(arready),
      .o_s_axil_rdata  (rdata),
      .o_s_axil_rresp  (rresp),
      .o_s_axil_rvalid (rvalid),
      .i_s_axil_rready (1'b1),
      .o_m_axi_awid    (m_awid),
      .o_m_axi_awaddr  (m_awaddr),
      .o_m_axi_awlen   (m_awlen),
      .o_m_axi_awsize  (m_awsize),
      .o_m_axi_awburst (m_awburst),
      .o_m_axi_awcache (m_awcache),
      .o_m_axi_awprot  (m_awprot),
      .o_m_axi_awvalid (m_awvalid),
      .i_m_axi_awready (1'b1),
      .o_m_axi_wdata   (m_wdata),
      .o_m_axi_wstrb   (m_wstrb),
      .o_m_axi_wlast   (m_wlast),
      .o_m_axi_wvalid  (m_wvalid),
      .i_m_axi_wready  (1'b1),
      .i_m_axi_bid     (4'h0),
      .i_m_axi_bresp   (2'h0),
      .i_m_axi_bvalid  (1'b0),
      .o_m_axi_bready  (m_bready),
      .o_irq           (irq),
      .o_pps           (pps)
  );

  // Control outputs, and the payload that goes with them
  logic [ 25:0] control;
  logic [255:0] payload;
  assign control = {
    awready,
    wready,
    bvalid,
    arready,
    rvalid,
    m_awvalid,
    m_wvalid,
    m_bready,
    irq,
    pps,
    agc_l1,
    agc_l5
  };
  assign payload = 256'({
    bresp,
    rdata,
    rresp,
    m_awid,
    m_awaddr,
    m_awlen,
    m_awsize,
    m_awburst,
    m_awcache,
    m_awprot,
    m_wdata,
    m_wstrb,
    m_wlast
  });

  int errors = 0;

  initial begin
    repeat (RESET_CORE_CYCLES) @(posedge core_clk);
    @(negedge core_clk);
    core_rst_n   = 1'b1;
    sample_rst_n = 1'b1;
    for (int cycle = 0; cycle < CHECK_CORE_CYCLES; cycle++) begin
      @(negedge core_clk);
      if ($isunknown(control)) begin
        errors++;
        if (errors <= 10) begin
          $display("cycle %0d after reset: control outputs unknown: %b", cycle, control);
        end
      end
    end
    if ($isunknown(payload)) begin
      $display("note: payload outputs still unknown after %0d cycles (%b)", CHECK_CORE_CYCLES,
               payload);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d cycles with unknown control outputs", errors);
    end
    $finish;
  end

endmodule

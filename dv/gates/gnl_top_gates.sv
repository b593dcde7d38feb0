// gnl_top for gate-level runs: the synthesized netlist (its top renamed
// gnl_top_netlist) inside a shell with the RTL's parameters and ports. The
// top testbench also probes internal nets, which a netlist does not keep, so
// the shell ties them off and the trace files of a gate-level run stay empty.
module gnl_top
  import gnl_pkg::*;
#(
    parameter int unsigned NUM_LANES  = 128,
    parameter int unsigned NUM_L1_CH  = 48,
    parameter int unsigned NUM_L5_CH  = 24,
    parameter bit          EN_L5      = 1'b1,
    parameter bit          EN_MPMON   = 1'b1,
    parameter int unsigned CODE_CHIPS = 1023,
    parameter int unsigned JOB_DEPTH  = 8,
    // The netlist was built with the package default, so this one is not used
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned CORE_MS_CYCLES = gnl_pkg::CORE_MS_CYCLES
    /* verilator lint_on VARHIDDEN */
) (
    input  logic             i_sample_clk,
    input  logic             i_sample_rst_n,
    input  logic [ADC_W-1:0] i_l1_i,
    input  logic [ADC_W-1:0] i_l1_q,
    input  logic [ADC_W-1:0] i_l5_i,
    input  logic [ADC_W-1:0] i_l5_q,
    input  logic             i_time_mark,
    output logic [AGC_W-1:0] o_agc_l1,
    output logic [AGC_W-1:0] o_agc_l5,

    input logic i_core_clk,
    input logic i_core_rst_n,

    input  logic [15:0] i_s_axil_awaddr,
    input  logic [ 2:0] i_s_axil_awprot,
    input  logic        i_s_axil_awvalid,
    output logic        o_s_axil_awready,
    input  logic [31:0] i_s_axil_wdata,
    input  logic [ 3:0] i_s_axil_wstrb,
    input  logic        i_s_axil_wvalid,
    output logic        o_s_axil_wready,
    output logic [ 1:0] o_s_axil_bresp,
    output logic        o_s_axil_bvalid,
    input  logic        i_s_axil_bready,
    input  logic [15:0] i_s_axil_araddr,
    input  logic [ 2:0] i_s_axil_arprot,
    input  logic        i_s_axil_arvalid,
    output logic        o_s_axil_arready,
    output logic [31:0] o_s_axil_rdata,
    output logic [ 1:0] o_s_axil_rresp,
    output logic        o_s_axil_rvalid,
    input  logic        i_s_axil_rready,

    output logic [ 3:0] o_m_axi_awid,
    output logic [31:0] o_m_axi_awaddr,
    output logic [ 7:0] o_m_axi_awlen,
    output logic [ 2:0] o_m_axi_awsize,
    output logic [ 1:0] o_m_axi_awburst,
    output logic [ 3:0] o_m_axi_awcache,
    output logic [ 2:0] o_m_axi_awprot,
    output logic        o_m_axi_awvalid,
    input  logic        i_m_axi_awready,
    output logic [63:0] o_m_axi_wdata,
    output logic [ 7:0] o_m_axi_wstrb,
    output logic        o_m_axi_wlast,
    output logic        o_m_axi_wvalid,
    input  logic        i_m_axi_wready,
    input  logic [ 3:0] i_m_axi_bid,
    input  logic [ 1:0] i_m_axi_bresp,
    input  logic        i_m_axi_bvalid,
    output logic        o_m_axi_bready,

    output logic o_irq,
    output logic o_pps
);

  localparam int unsigned LANE_W = $clog2(NUM_LANES);

  // Internal nets that the testbench probes
  logic                          acq_abort;
  logic                          cap_abort;
  logic                          cap_busy;
  logic                          cap_done;
  logic        [       SC_W-1:0] cap_sc;
  logic                          cap_start;
  trk_cmt_t                      cmt;
  logic                          cmt_ready;
  logic                          cmt_valid;
  logic        [     CHIP_W-1:0] cbuf_addr;
  logic                          cbuf_chip;
  logic                          cbuf_we;
  logic                          ct_first_ms;
  logic        [     LANE_W-1:0] ct_lane;
  logic                          ct_lane_mask;
  logic                          ct_last_ms;
  part_t       [    FFT_PAR-1:0] ct_pts;
  logic                          ct_valid;
  dump_t                         dump;
  logic                          dump_ready;
  logic                          dump_valid;
  iq_t                           fe_l1;
  iq_t                           fe_l5;
  logic                          fe_tmark;
  logic                          fe_valid;
  handoff_t                      ho;
  logic                          ho_ready;
  logic                          ho_valid;
  logic        [  NUM_BANDS-1:0] imit_blank;
  iq_t         [  NUM_BANDS-1:0] imit_smp;
  logic        [  NUM_BANDS-1:0] imit_valid;
  job_issue_t                    job;
  logic                          job_ready;
  logic                          job_valid;
  pair_t                         l1_pair;
  logic        [       SC_W-1:0] l1_pair_sc;
  logic                          l1_pair_valid;
  pair_t                         l5_pair;
  logic        [       SC_W-1:0] l5_pair_sc;
  logic                          l5_pair_valid;
  logic                          load_done;
  logic                          parity_err;
  acq_pass_t                     pass;
  logic                          pass_done;
  logic                          pass_ready;
  logic                          pass_valid;
  acq_result_t                   res;
  logic                          res_ready;
  logic                          res_valid;
  logic        [       SC_W-1:0] sc;
  logic        [    SNAP_AW-1:0] snap_addr;
  logic        [SNAP_WORD_W-1:0] snap_wdata;
  logic                          snap_we;
  start_req_t                    start;
  logic                          start_ready;
  logic                          start_valid;
  nco_upd_t                      upd;
  logic                          upd_ready;
  logic                          upd_valid;

  assign acq_abort     = 1'b0;
  assign cap_abort     = 1'b0;
  assign cap_busy      = 1'b0;
  assign cap_done      = 1'b0;
  assign cap_sc        = '0;
  assign cap_start     = 1'b0;
  assign cmt           = '0;
  assign cmt_ready     = 1'b0;
  assign cmt_valid     = 1'b0;
  assign cbuf_addr     = '0;
  assign cbuf_chip     = 1'b0;
  assign cbuf_we       = 1'b0;
  assign ct_first_ms   = 1'b0;
  assign ct_lane       = '0;
  assign ct_lane_mask  = 1'b0;
  assign ct_last_ms    = 1'b0;
  assign ct_pts        = '0;
  assign ct_valid      = 1'b0;
  assign dump          = '0;
  assign dump_ready    = 1'b0;
  assign dump_valid    = 1'b0;
  assign fe_l1         = '0;
  assign fe_l5         = '0;
  assign fe_tmark      = 1'b0;
  assign fe_valid      = 1'b0;
  assign ho            = '0;
  assign ho_ready      = 1'b0;
  assign ho_valid      = 1'b0;
  assign imit_blank    = '0;
  assign imit_smp      = '0;
  assign imit_valid    = '0;
  assign job           = '0;
  assign job_ready     = 1'b0;
  assign job_valid     = 1'b0;
  assign l1_pair       = '0;
  assign l1_pair_sc    = '0;
  assign l1_pair_valid = 1'b0;
  assign l5_pair       = '0;
  assign l5_pair_sc    = '0;
  assign l5_pair_valid = 1'b0;
  assign load_done     = 1'b0;
  assign parity_err    = 1'b0;
  assign pass          = '0;
  assign pass_done     = 1'b0;
  assign pass_ready    = 1'b0;
  assign pass_valid    = 1'b0;
  assign res           = '0;
  assign res_ready     = 1'b0;
  assign res_valid     = 1'b0;
  assign sc            = '0;
  assign snap_addr     = '0;
  assign snap_wdata    = '0;
  assign snap_we       = 1'b0;
  assign start         = '0;
  assign start_ready   = 1'b0;
  assign start_valid   = 1'b0;
  assign upd           = '0;
  assign upd_ready     = 1'b0;
  assign upd_valid     = 1'b0;

  // Stands in for the probed nets of gnl_time
  gnl_gates_time u_time ();

  gnl_top_netlist u_netlist (.*);

endmodule

// Cover points of the test plan, read back from the coverage database
module gnl_tb_cover
  import gnl_pkg::*;
  import gnl_reg_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_sample_rst_n,
    input logic [ REFUSE_W-1:0] i_refuse_set,
    input logic [NUM_RINGS-1:0] i_ring_stopped,
    input logic                 i_cap_busy,
    input logic                 i_smp_valid,
    input logic                 i_smp_tmark,
    input logic [     SC_W-1:0] i_sc,
    input logic                 i_awvalid,
    input logic                 i_awready,
    input logic                 i_wvalid,
    input logic                 i_wready,
    input logic                 i_wlast,
    input logic                 i_bvalid,
    input logic                 i_bready,
    input logic                 i_axil_awvalid,
    input logic                 i_axil_wvalid,
    input logic                 i_axil_arvalid,
    input logic [         15:0] i_axil_awaddr,
    input logic [         15:0] i_axil_araddr
);

  // Record master state seen at the ports
  logic       rst_n_d = 1'b0;
  logic       burst_open = 1'b0;
  logic [3:0] outstanding = '0;

  always @(posedge i_clk) begin
    rst_n_d <= i_rst_n;
    if (!i_rst_n) begin
      burst_open  <= 1'b0;
      outstanding <= '0;
    end else begin
      if (i_wvalid && i_wready) burst_open <= !i_wlast;
      outstanding <= outstanding + 4'(i_awvalid && i_awready) - 4'(i_bvalid && i_bready);
    end
  end

  // Every refusal cause. The coverage database merges the instances of a
  // generate loop, so each point is written out.
  `define GNL_COVER_REFUSE(cause) \
    c_refuse_``cause : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse_set[RF_``cause]);

  `GNL_COVER_REFUSE(PENDING)
  `GNL_COVER_REFUSE(MARGIN)
  `GNL_COVER_REFUSE(QUEUE_FULL)
  `GNL_COVER_REFUSE(NC)
  `GNL_COVER_REFUSE(VERIFY)
  `GNL_COVER_REFUSE(SPACING)
  `GNL_COVER_REFUSE(CODE_LEN)
  `GNL_COVER_REFUSE(BIT_SYNC)
  `GNL_COVER_REFUSE(HANDOFF)
  `GNL_COVER_REFUSE(RESERVED)
  `GNL_COVER_REFUSE(SEED_CH)
  `GNL_COVER_REFUSE(BAD_CMD)
  `GNL_COVER_REFUSE(RING_CFG)
  `GNL_COVER_REFUSE(VMS)
  `undef GNL_COVER_REFUSE

  // Each ring stopped by an error response, then re-armed
  `define GNL_COVER_RING(ring) \
    c_ring``ring``_stopped : cover property (@(posedge i_clk) disable iff (!i_rst_n) \
        $rose(i_ring_stopped[ring])); \
    c_ring``ring``_rearmed : cover property (@(posedge i_clk) disable iff (!i_rst_n) \
        $fell(i_ring_stopped[ring]));

  `GNL_COVER_RING(0)
  `GNL_COVER_RING(1)
  `GNL_COVER_RING(2)
  `undef GNL_COVER_RING

  c_burst_cut_by_reset :
  cover property (@(posedge i_clk) rst_n_d && !i_rst_n && burst_open);

  c_b_delayed_four_outstanding :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) outstanding == 4'd4 && !i_bvalid);

  c_sample_reset_in_capture :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_sample_rst_n && i_cap_busy);

  c_mark_first_of_pair :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_smp_valid && i_smp_tmark && i_sc % L1_PAIR_SAMPLES == 0);

  c_mark_last_of_pair :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_smp_valid && i_smp_tmark && i_sc % L1_PAIR_SAMPLES == L1_PAIR_SAMPLES - 1);

  c_axil_read_write_one_register :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_arvalid && i_axil_awvalid && i_axil_wvalid && i_axil_araddr == i_axil_awaddr);

endmodule

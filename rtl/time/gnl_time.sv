// Host interface, time base, job queue and record master of the baseband.
module gnl_time
  import gnl_pkg::*;
#(
    parameter  int unsigned NUM_L1_CH      = 48,
    parameter  int unsigned NUM_L5_CH      = 24,
    parameter  bit          EN_L5          = 1'b1,
    parameter  bit          EN_MPMON       = 1'b1,
    parameter  int unsigned NUM_LANES      = 128,
    parameter  int unsigned CODE_CHIPS     = 1023,
    parameter  int unsigned JOB_DEPTH      = 8,
    // The parameter takes the package default's name so that proofs can override it
    /* verilator lint_off VARHIDDEN */
    parameter  int unsigned CORE_MS_CYCLES = gnl_pkg::CORE_MS_CYCLES,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned NUM_CH         = NUM_L1_CH + (EN_L5 ? NUM_L5_CH : 0)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // AXI4-Lite slave
    input  logic            [         15:0] i_s_axil_awaddr,
    input  logic            [          2:0] i_s_axil_awprot,
    input  logic                            i_s_axil_awvalid,
    output logic                            o_s_axil_awready,
    input  logic            [         31:0] i_s_axil_wdata,
    input  logic            [          3:0] i_s_axil_wstrb,
    input  logic                            i_s_axil_wvalid,
    output logic                            o_s_axil_wready,
    output logic            [          1:0] o_s_axil_bresp,
    output logic                            o_s_axil_bvalid,
    input  logic                            i_s_axil_bready,
    input  logic            [         15:0] i_s_axil_araddr,
    input  logic            [          2:0] i_s_axil_arprot,
    input  logic                            i_s_axil_arvalid,
    output logic                            o_s_axil_arready,
    output logic            [         31:0] o_s_axil_rdata,
    output logic            [          1:0] o_s_axil_rresp,
    output logic                            o_s_axil_rvalid,
    input  logic                            i_s_axil_rready,
    // AXI4 write master
    output logic            [          3:0] o_m_axi_awid,
    output logic            [         31:0] o_m_axi_awaddr,
    output logic            [          7:0] o_m_axi_awlen,
    output logic            [          2:0] o_m_axi_awsize,
    output logic            [          1:0] o_m_axi_awburst,
    output logic            [          3:0] o_m_axi_awcache,
    output logic            [          2:0] o_m_axi_awprot,
    output logic                            o_m_axi_awvalid,
    input  logic                            i_m_axi_awready,
    output logic            [         63:0] o_m_axi_wdata,
    output logic            [          7:0] o_m_axi_wstrb,
    output logic                            o_m_axi_wlast,
    output logic                            o_m_axi_wvalid,
    input  logic                            i_m_axi_wready,
    input  logic            [          3:0] i_m_axi_bid,
    input  logic            [          1:0] i_m_axi_bresp,
    input  logic                            i_m_axi_bvalid,
    output logic                            o_m_axi_bready,
    output logic                            o_irq,
    output logic                            o_pps,
    output logic                            o_core_tick,
    // Sample path
    input  logic                            i_smp_valid,
    input  logic            [     SC_W-1:0] i_sc,
    input  logic                            i_smp_tmark,
    input  fe_evt_t                         i_fe_evt,
    input  fe_band_status_t [NUM_BANDS-1:0] i_fe_status,
    output fe_band_cfg_t    [NUM_BANDS-1:0] o_fe_cfg,
    input  imit_status_t    [NUM_BANDS-1:0] i_imit_status,
    output imit_cfg_t       [NUM_BANDS-1:0] o_imit_cfg,
    input  dec_status_t                     i_dec_status,
    output dec_cfg_t                        o_dec_cfg,
    // Code generation
    output logic                            o_cmem_we,
    output logic            [         11:0] o_cmem_addr,
    output logic            [         31:0] o_cmem_wdata,
    input  logic                            i_cmem_ready,
    output logic                            o_ccfg_we,
    output logic            [     CH_W-1:0] o_ccfg_ch,
    output code_cfg_t                       o_ccfg,
    // Acquisition jobs
    output logic                            o_job_valid,
    output job_issue_t                      o_job,
    input  logic                            i_job_ready,
    input  logic                            i_res_valid,
    input  acq_result_t                     i_res,
    output logic                            o_res_ready,
    input  logic                            i_det_busy,
    // Tracking
    output logic                            o_cmt_valid,
    output trk_cmt_t                        o_cmt,
    input  logic                            i_cmt_ready,
    input  logic                            i_cmt_done_valid,
    input  logic            [     CH_W-1:0] i_cmt_done_ch,
    input  logic            [    GEN_W-1:0] i_cmt_done_gen,
    input  logic            [   NUM_CH-1:0] i_ch_enabled,
    output logic                            o_meas_arm,
    output logic            [     SC_W-1:0] o_meas_sc,
    input  logic                            i_meas_valid,
    input  meas_t                           i_meas,
    input  logic                            i_meas_done,
    input  logic                            i_meas_abandon,
    input  logic            [NUM_BANDS-1:0] i_trk_overrun,
    input  logic                            i_trk_late_upd,
    input  logic                            i_trk_dump_drop,
    // Loop engine
    output logic                            o_lcfg_we,
    output logic            [     CH_W-1:0] o_lcfg_ch,
    output loop_cfg_t                       o_lcfg,
    output logic                            o_reinit_valid,
    output logic            [     CH_W-1:0] o_reinit_ch,
    output logic            [    GEN_W-1:0] o_reinit_gen,
    output nco_set_t                        o_reinit_nco,
    output logic                            o_reinit_keep,
    output logic                            o_seed_valid,
    output seed_req_t                       o_seed,
    input  logic                            i_seed_ready,
    input  logic                            i_start_valid,
    input  start_req_t                      i_start,
    output logic                            o_start_ready,
    input  logic                            i_confirm_valid,
    input  confirm_t                        i_confirm,
    input  logic                            i_corr_valid,
    input  corr_t                           i_corr,
    output logic                            o_stat_req,
    output logic            [     CH_W-1:0] o_stat_ch,
    input  logic                            i_stat_valid,
    input  ch_status_t                      i_stat,
    // Galileo E1 globals
    output logic            [         31:0] o_e1_sec_code,
    output logic            [SEC_LEN_W-1:0] o_e1_sec_len,
    output logic            [   BUMP_W-1:0] o_e1_jump_limit
);

  import gnl_reg_pkg::*;

  // Internal register bus
  logic [         15:0] bus_addr;
  logic [         31:0] bus_wdata;
  logic                 bus_write;
  logic                 base_req;
  logic                 chan_req;
  logic                 rec_req;
  logic                 base_ack;
  logic                 base_err;
  logic [         31:0] base_rdata;
  logic [ REFUSE_W-1:0] base_refuse;
  logic                 sec_busy;
  logic                 chan_ack;
  logic                 chan_err;
  logic [         31:0] chan_rdata;
  logic [ REFUSE_W-1:0] chan_refuse;
  logic                 rec_ack;
  logic                 rec_err;
  logic [         31:0] rec_rdata;
  logic [ REFUSE_W-1:0] rec_refuse;

  logic [ STATUS_W-1:0] events;
  logic                 meas_en;
  logic                 pps_en;

  logic                 submit_valid;
  job_t                 submit_job;
  logic                 jobq_full;
  logic [    JOB_W-1:0] jobq_last;
  logic [JOB_DEPTH-1:0] jobq_held;
  logic [   NUM_CH-1:0] ch_pending;
  logic [   NUM_CH-1:0] ch_reserved;
  logic [   NUM_CH-1:0] rec_corr;

  gnl_time_regs #(
      .NUM_L1_CH (NUM_L1_CH),
      .NUM_L5_CH (NUM_L5_CH),
      .EN_L5     (EN_L5),
      .EN_MPMON  (EN_MPMON),
      .NUM_LANES (NUM_LANES),
      .CODE_CHIPS(CODE_CHIPS),
      .JOB_DEPTH (JOB_DEPTH)
  ) u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_awaddr      (i_s_axil_awaddr),
      .i_awvalid     (i_s_axil_awvalid),
      .o_awready     (o_s_axil_awready),
      .i_wdata       (i_s_axil_wdata),
      .i_wstrb       (i_s_axil_wstrb),
      .i_wvalid      (i_s_axil_wvalid),
      .o_wready      (o_s_axil_wready),
      .o_bresp       (o_s_axil_bresp),
      .o_bvalid      (o_s_axil_bvalid),
      .i_bready      (i_s_axil_bready),
      .i_araddr      (i_s_axil_araddr),
      .i_arvalid     (i_s_axil_arvalid),
      .o_arready     (o_s_axil_arready),
      .o_rdata       (o_s_axil_rdata),
      .o_rresp       (o_s_axil_rresp),
      .o_rvalid      (o_s_axil_rvalid),
      .i_rready      (i_s_axil_rready),
      .o_bus_addr    (bus_addr),
      .o_bus_wdata   (bus_wdata),
      .o_bus_write   (bus_write),
      .o_base_req    (base_req),
      .o_chan_req    (chan_req),
      .o_rec_req     (rec_req),
      .i_base_ack    (base_ack),
      .i_base_err    (base_err),
      .i_base_rdata  (base_rdata),
      .i_base_refuse (base_refuse),
      .i_chan_ack    (chan_ack),
      .i_chan_err    (chan_err),
      .i_chan_rdata  (chan_rdata),
      .i_chan_refuse (chan_refuse),
      .i_rec_ack     (rec_ack),
      .i_rec_err     (rec_err),
      .i_rec_rdata   (rec_rdata),
      .i_rec_refuse  (rec_refuse),
      .i_events      (events),
      .o_irq         (o_irq),
      .o_meas_en     (meas_en),
      .o_pps_en      (pps_en),
      .i_fe_status   (i_fe_status),
      .o_fe_cfg      (o_fe_cfg),
      .i_imit_status (i_imit_status),
      .o_imit_cfg    (o_imit_cfg),
      .i_dec_status  (i_dec_status),
      .o_dec_cfg     (o_dec_cfg),
      .o_cmem_we     (o_cmem_we),
      .o_cmem_addr   (o_cmem_addr),
      .o_cmem_wdata  (o_cmem_wdata),
      .i_cmem_ready  (i_cmem_ready),
      .o_submit_valid(submit_valid),
      .o_submit_job  (submit_job),
      .i_jobq_full   (jobq_full),
      .i_jobq_last   (jobq_last),
      .i_jobq_held   (jobq_held),
      .i_det_busy    (i_det_busy),
      .i_ch_enabled  (i_ch_enabled),
      .i_ch_pending  (ch_pending),
      .i_ch_reserved (ch_reserved)
  );

  // Time base, PPS and measurement epochs
  logic             ms_tick;
  logic  [SC_W-1:0] sc_unused;
  logic             mrec_valid;
  meas_t            mrec;
  logic  [SC_W-1:0] mrec_sc;
  logic             mrec_ready;
  logic             evt_tmark;
  logic             evt_pps;
  logic             evt_meas_skip;
  logic             evt_meas_rec;

  gnl_time_base #(
      .NUM_CH(NUM_CH)
  ) u_base (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bus_addr      (bus_addr),
      .i_bus_wdata     (bus_wdata),
      .i_bus_write     (bus_write),
      .i_req           (base_req),
      .o_ack           (base_ack),
      .o_err           (base_err),
      .o_rdata         (base_rdata),
      .o_refuse        (base_refuse),
      .i_sec_busy      (sec_busy),
      .o_e1_sec_code   (o_e1_sec_code),
      .o_e1_sec_len    (o_e1_sec_len),
      .o_e1_jump_limit (o_e1_jump_limit),
      .i_meas_en       (meas_en),
      .i_pps_en        (pps_en),
      .i_smp_valid     (i_smp_valid),
      .i_sc            (i_sc),
      .i_smp_tmark     (i_smp_tmark),
      .i_sample_restart(i_fe_evt.sample_restart),
      .o_pps           (o_pps),
      .o_sc            (sc_unused),
      .o_ms_tick       (ms_tick),
      .o_meas_arm      (o_meas_arm),
      .o_meas_sc       (o_meas_sc),
      .i_meas_valid    (i_meas_valid),
      .i_meas          (i_meas),
      .i_meas_done     (i_meas_done),
      .i_meas_abandon  (i_meas_abandon),
      .o_mrec_valid    (mrec_valid),
      .o_mrec          (mrec),
      .o_mrec_sc       (mrec_sc),
      .i_mrec_ready    (mrec_ready),
      .o_evt_tmark     (evt_tmark),
      .o_evt_pps       (evt_pps),
      .o_evt_meas_skip (evt_meas_skip),
      .o_evt_meas_rec  (evt_meas_rec)
  );

  // Result input stage. gnl_det holds a result until it is taken, so the
  // queue sees it from its second cycle on through a registered copy, and
  // o_res_ready follows one cycle after the queue has taken it. Each result
  // bit then meets one flop at the port, and o_res_ready comes straight from a
  // flop, because the queue's own ready runs through the record master.
  logic        res_seen_r;
  logic        res_taken_r;
  acq_result_t res_r;
  logic        jobq_res_valid;
  logic        jobq_res_ready;

  assign jobq_res_valid = res_seen_r && !res_taken_r;
  assign o_res_ready = res_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_seen_r <= 1'b0;
      res_taken_r <= 1'b0;
      res_r <= '0;
    end else begin
      res_seen_r <= i_res_valid && !o_res_ready;
      res_taken_r <= jobq_res_valid && jobq_res_ready;
      res_r <= i_res;
    end
  end

  // Job queue
  logic                    reserve_valid;
  logic        [ CH_W-1:0] reserve_ch;
  logic        [JOB_W-1:0] reserve_job;
  logic                    release_valid;
  logic        [ CH_W-1:0] release_ch;
  logic                    fa_valid;
  logic        [ CH_W-1:0] fa_ch;
  logic                    fa_ready;
  logic        [JOB_W-1:0] job_index;
  code_cfg_t               job_code;
  logic                    arec_valid;
  acq_result_t             arec;
  logic                    arec_ho_en;
  logic        [ CH_W-1:0] arec_ho_ch;
  logic                    arec_ready;

  gnl_time_jobq #(
      .JOB_DEPTH     (JOB_DEPTH),
      .CORE_MS_CYCLES(CORE_MS_CYCLES)
  ) u_jobq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ms_tick      (ms_tick),
      .o_core_tick    (o_core_tick),
      .i_submit_valid (submit_valid),
      .i_submit_job   (submit_job),
      .o_full         (jobq_full),
      .o_held         (jobq_held),
      .o_last         (jobq_last),
      .o_reserve_valid(reserve_valid),
      .o_reserve_ch   (reserve_ch),
      .o_reserve_job  (reserve_job),
      .o_release_valid(release_valid),
      .o_release_ch   (release_ch),
      .o_fa_valid     (fa_valid),
      .o_fa_ch        (fa_ch),
      .i_fa_ready     (fa_ready),
      .i_job_index    (job_index),
      .o_job_code     (job_code),
      .o_job_valid    (o_job_valid),
      .o_job          (o_job),
      .i_job_ready    (i_job_ready),
      .i_res_valid    (jobq_res_valid),
      .i_res          (res_r),
      .o_res_ready    (jobq_res_ready),
      .i_confirm_valid(i_confirm_valid),
      .i_confirm      (i_confirm),
      .o_rec_valid    (arec_valid),
      .o_rec          (arec),
      .o_rec_ho_en    (arec_ho_en),
      .o_rec_ho_ch    (arec_ho_ch),
      .i_rec_ready    (arec_ready)
  );

  // Start input stage. A start is looked at from its second cycle on, through
  // a registered copy, so neither o_start_ready nor the start checks depend on
  // a port in their own cycle. gnl_loop holds the request stable until taken.
  logic       start_seen_r;
  start_req_t start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_seen_r <= 1'b0;
      start_r <= '0;
    end else begin
      start_seen_r <= i_start_valid && !o_start_ready;
      start_r <= i_start;
    end
  end

  // Channel programming
  logic evt_cmt_done;

  gnl_time_chan #(
      .NUM_L1_CH(NUM_L1_CH),
      .NUM_L5_CH(NUM_L5_CH),
      .EN_L5    (EN_L5),
      .EN_MPMON (EN_MPMON)
  ) u_chan (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bus_addr      (bus_addr),
      .i_bus_wdata     (bus_wdata),
      .i_bus_write     (bus_write),
      .i_req           (chan_req),
      .o_ack           (chan_ack),
      .o_err           (chan_err),
      .o_rdata         (chan_rdata),
      .o_refuse        (chan_refuse),
      .i_sc            (i_sc),
      .i_ch_enabled    (i_ch_enabled),
      .o_pending       (ch_pending),
      .o_reserved      (ch_reserved),
      .o_rec_corr      (rec_corr),
      .i_reserve_valid (reserve_valid),
      .i_reserve_ch    (reserve_ch),
      .i_reserve_job   (reserve_job),
      .i_release_valid (release_valid),
      .i_release_ch    (release_ch),
      .i_fa_valid      (fa_valid),
      .i_fa_ch         (fa_ch),
      .o_fa_ready      (fa_ready),
      .o_job_index     (job_index),
      .i_job_code      (job_code),
      .o_cmt_valid     (o_cmt_valid),
      .o_cmt           (o_cmt),
      .i_cmt_ready     (i_cmt_ready),
      .i_cmt_done_valid(i_cmt_done_valid),
      .i_cmt_done_ch   (i_cmt_done_ch),
      .i_cmt_done_gen  (i_cmt_done_gen),
      .o_ccfg_we       (o_ccfg_we),
      .o_ccfg_ch       (o_ccfg_ch),
      .o_ccfg          (o_ccfg),
      .o_lcfg_we       (o_lcfg_we),
      .o_lcfg_ch       (o_lcfg_ch),
      .o_lcfg          (o_lcfg),
      .o_reinit_valid  (o_reinit_valid),
      .o_reinit_ch     (o_reinit_ch),
      .o_reinit_gen    (o_reinit_gen),
      .o_reinit_nco    (o_reinit_nco),
      .o_reinit_keep   (o_reinit_keep),
      .o_seed_valid    (o_seed_valid),
      .o_seed          (o_seed),
      .i_seed_ready    (i_seed_ready),
      .i_start_valid   (start_seen_r),
      .i_start         (start_r),
      .o_start_ready   (o_start_ready),
      .o_stat_req      (o_stat_req),
      .o_stat_ch       (o_stat_ch),
      .i_stat_valid    (i_stat_valid),
      .i_stat          (i_stat),
      .o_evt_cmt_done  (evt_cmt_done),
      .o_sec_busy      (sec_busy)
  );

  // Record master
  logic [NUM_RINGS-1:0] evt_ring_err;
  logic                 evt_drop;
  logic                 evt_acq_rec;

  gnl_time_rec #(
      .NUM_CH(NUM_CH)
  ) u_rec (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_bus_addr    (bus_addr),
      .i_bus_wdata   (bus_wdata),
      .i_bus_write   (bus_write),
      .i_req         (rec_req),
      .o_ack         (rec_ack),
      .o_err         (rec_err),
      .o_rdata       (rec_rdata),
      .o_refuse      (rec_refuse),
      .i_acq_valid   (arec_valid),
      .i_acq         (arec),
      .i_acq_ho_en   (arec_ho_en),
      .i_acq_ho_ch   (arec_ho_ch),
      .o_acq_ready   (arec_ready),
      .i_meas_valid  (mrec_valid),
      .i_meas        (mrec),
      .i_meas_sc     (mrec_sc),
      .o_meas_ready  (mrec_ready),
      .i_corr_valid  (i_corr_valid),
      .i_corr        (i_corr),
      .i_rec_corr    (rec_corr),
      .o_awid        (o_m_axi_awid),
      .o_awaddr      (o_m_axi_awaddr),
      .o_awlen       (o_m_axi_awlen),
      .o_awsize      (o_m_axi_awsize),
      .o_awburst     (o_m_axi_awburst),
      .o_awcache     (o_m_axi_awcache),
      .o_awprot      (o_m_axi_awprot),
      .o_awvalid     (o_m_axi_awvalid),
      .i_awready     (i_m_axi_awready),
      .o_wdata       (o_m_axi_wdata),
      .o_wstrb       (o_m_axi_wstrb),
      .o_wlast       (o_m_axi_wlast),
      .o_wvalid      (o_m_axi_wvalid),
      .i_wready      (i_m_axi_wready),
      .i_bid         (i_m_axi_bid),
      .i_bresp       (i_m_axi_bresp),
      .i_bvalid      (i_m_axi_bvalid),
      .o_bready      (o_m_axi_bready),
      .o_evt_ring_err(evt_ring_err),
      .o_evt_drop    (evt_drop),
      .o_evt_acq_rec (evt_acq_rec)
  );

  logic unused_inputs;
  assign unused_inputs = ^{i_s_axil_awprot, i_s_axil_arprot, i_fe_evt.tmark};

  // Sticky status sources
  always_comb begin
    events = '0;
    events[ST_SAMPLE_RESTART] = i_fe_evt.sample_restart;
    events[ST_SAMPLES_LOST] = i_fe_evt.samples_lost;
    events[ST_TRK_OVERRUN_L1] = i_trk_overrun[BAND_L1];
    events[ST_TRK_OVERRUN_L5] = i_trk_overrun[BAND_L5];
    events[ST_LATE_UPD] = i_trk_late_upd;
    events[ST_DUMP_DROP] = i_trk_dump_drop;
    events[ST_ACQ_RING_ERR] = evt_ring_err[RING_ACQ];
    events[ST_MEAS_RING_ERR] = evt_ring_err[RING_MEAS];
    events[ST_CORR_RING_ERR] = evt_ring_err[RING_CORR];
    events[ST_RING_DROP] = evt_drop;
    events[ST_ACQ_REC] = evt_acq_rec;
    events[ST_MEAS_REC] = evt_meas_rec;
    events[ST_MEAS_SKIP] = evt_meas_skip;
    events[ST_TMARK] = evt_tmark;
    events[ST_PPS] = evt_pps;
    events[ST_CMT_DONE] = evt_cmt_done;
  end

`ifndef SYNTHESIS
  // The result must hold while it waits, because the queue sees its registered copy
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_res_valid && !o_res_ready |=> i_res_valid && $stable(
      i_res
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_seen_r |-> i_res_valid && res_r == i_res);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_ready |-> i_res_valid);

  // Likewise the start request, because ready is built from its registered copy
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start_valid && !o_start_ready |=> i_start_valid && $stable(
      i_start
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   start_seen_r |-> i_start_valid && start_r == i_start);
`endif

endmodule

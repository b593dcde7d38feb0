// Gunnel-GNSS baseband top level.
//
// We keep this level to wiring: both resets are synchronized here in their own
// domains, and every unit below sees only the synchronized versions. The sample
// path runs fe, imit and dec, which feed the acquisition engine (acq, dfft, det)
// and the tracking engine (code, trk, loop). gnl_time owns the host interface,
// the time base, the job queue and the record master.
module gnl_top
  import gnl_pkg::*;
#(
  parameter int unsigned NUM_LANES      = 128,
  parameter int unsigned NUM_L1_CH      = 48,
  parameter int unsigned NUM_L5_CH      = 24,
  parameter bit          EN_L5          = 1'b1,
  parameter bit          EN_MPMON       = 1'b1,
  parameter int unsigned CODE_CHIPS     = 1023,
  parameter int unsigned JOB_DEPTH      = 8,
  // Core cycles per core millisecond of the wait bounds, made small by tests
  /* verilator lint_off VARHIDDEN */
  parameter int unsigned CORE_MS_CYCLES = gnl_pkg::CORE_MS_CYCLES
  /* verilator lint_on VARHIDDEN */
) (
  // Sample domain
  input  logic             i_sample_clk,
  input  logic             i_sample_rst_n,
  input  logic [ADC_W-1:0] i_l1_i,
  input  logic [ADC_W-1:0] i_l1_q,
  input  logic [ADC_W-1:0] i_l5_i,
  input  logic [ADC_W-1:0] i_l5_q,
  input  logic             i_time_mark,
  output logic [AGC_W-1:0] o_agc_l1,
  output logic [AGC_W-1:0] o_agc_l5,

  // Core domain
  input  logic i_core_clk,
  input  logic i_core_rst_n,

  // AXI4-Lite slave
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

  // AXI4 write master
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

  localparam int unsigned NUM_CH = NUM_L1_CH + (EN_L5 ? NUM_L5_CH : 0);

  // Reset synchronizers
  logic sample_rst_n;
  logic core_rst_n;

  gnl_rst_sync u_sample_rst_sync (
    .i_clk  (i_sample_clk),
    .i_rst_n(i_sample_rst_n),
    .o_rst_n(sample_rst_n)
  );

  gnl_rst_sync u_core_rst_sync (
    .i_clk  (i_core_clk),
    .i_rst_n(i_core_rst_n),
    .o_rst_n(core_rst_n)
  );

  // Front end
  adc_iq_t                         l1_adc;
  adc_iq_t                         l5_adc;
  fe_band_cfg_t    [NUM_BANDS-1:0] fe_cfg;
  fe_band_status_t [NUM_BANDS-1:0] fe_status;
  fe_evt_t                         fe_evt;
  logic                            fe_valid;
  iq_t                             fe_l1;
  iq_t                             fe_l5;
  logic            [     SC_W-1:0] sc;
  logic                            fe_tmark;
  logic            [NUM_BANDS-1:0] blank_fb_valid;
  logic            [NUM_BANDS-1:0] blank_fb;

  assign l1_adc = '{i: i_l1_i, q: i_l1_q};
  assign l5_adc = '{i: i_l5_i, q: i_l5_q};

  gnl_fe #(
    .EN_L5(EN_L5)
  ) u_fe (
    .i_sample_clk  (i_sample_clk),
    .i_sample_rst_n(sample_rst_n),
    .i_l1          (l1_adc),
    .i_l5          (l5_adc),
    .i_time_mark   (i_time_mark),
    .o_agc_l1      (o_agc_l1),
    .o_agc_l5      (o_agc_l5),
    .i_clk         (i_core_clk),
    .i_rst_n       (core_rst_n),
    .i_cfg         (fe_cfg),
    .o_status      (fe_status),
    .o_evt         (fe_evt),
    .o_smp_valid   (fe_valid),
    .o_smp_l1      (fe_l1),
    .o_smp_l5      (fe_l5),
    .o_sc          (sc),
    .o_smp_tmark   (fe_tmark),
    .i_blank_valid (blank_fb_valid),
    .i_blank       (blank_fb)
  );

  // Interference mitigation, one instance per band
  imit_cfg_t    [NUM_BANDS-1:0] imit_cfg;
  imit_status_t [NUM_BANDS-1:0] imit_status;
  logic         [NUM_BANDS-1:0] imit_valid;
  iq_t          [NUM_BANDS-1:0] imit_smp;
  logic         [NUM_BANDS-1:0] imit_blank;

  gnl_imit u_imit_l1 (
    .i_clk        (i_core_clk),
    .i_rst_n      (core_rst_n),
    .i_cfg        (imit_cfg[BAND_L1]),
    .o_status     (imit_status[BAND_L1]),
    .i_valid      (fe_valid),
    .i_smp        (fe_l1),
    .o_blank_valid(blank_fb_valid[BAND_L1]),
    .o_blank      (blank_fb[BAND_L1]),
    .o_valid      (imit_valid[BAND_L1]),
    .o_smp        (imit_smp[BAND_L1]),
    .o_smp_blank  (imit_blank[BAND_L1])
  );

  if (EN_L5) begin : g_imit_l5
    gnl_imit u_imit_l5 (
      .i_clk        (i_core_clk),
      .i_rst_n      (core_rst_n),
      .i_cfg        (imit_cfg[BAND_L5]),
      .o_status     (imit_status[BAND_L5]),
      .i_valid      (fe_valid),
      .i_smp        (fe_l5),
      .o_blank_valid(blank_fb_valid[BAND_L5]),
      .o_blank      (blank_fb[BAND_L5]),
      .o_valid      (imit_valid[BAND_L5]),
      .o_smp        (imit_smp[BAND_L5]),
      .o_smp_blank  (imit_blank[BAND_L5])
    );
  end else begin : g_no_imit_l5
    assign imit_status[BAND_L5]    = '0;
    assign blank_fb_valid[BAND_L5] = 1'b0;
    assign blank_fb[BAND_L5]       = 1'b0;
    assign imit_valid[BAND_L5]     = 1'b0;
    assign imit_smp[BAND_L5]       = '0;
    assign imit_blank[BAND_L5]     = 1'b0;
  end

  // Decimation and snapshot writer
  dec_cfg_t                    dec_cfg;
  dec_status_t                 dec_status;
  logic                        l1_pair_valid;
  pair_t                       l1_pair;
  logic        [    SC_W-1:0]  l1_pair_sc;
  logic                        l5_pair_valid;
  pair_t                       l5_pair;
  logic        [    SC_W-1:0]  l5_pair_sc;
  logic                        cap_start;
  logic                        cap_busy;
  logic                        cap_done;
  logic                        cap_abort;
  logic        [    SC_W-1:0]  cap_sc;
  logic                        snap_we;
  logic        [ SNAP_AW-1:0]  snap_addr;
  logic        [SNAP_WORD_W-1:0] snap_wdata;

  gnl_dec #(
    .EN_L5(EN_L5)
  ) u_dec (
    .i_clk           (i_core_clk),
    .i_rst_n         (core_rst_n),
    .i_cfg           (dec_cfg),
    .o_status        (dec_status),
    .i_l1_valid      (imit_valid[BAND_L1]),
    .i_l1            (imit_smp[BAND_L1]),
    .i_l1_blank      (imit_blank[BAND_L1]),
    .i_l5_valid      (imit_valid[BAND_L5]),
    .i_l5            (imit_smp[BAND_L5]),
    .i_l5_blank      (imit_blank[BAND_L5]),
    .i_sample_restart(fe_evt.sample_restart),
    .o_l1_pair_valid (l1_pair_valid),
    .o_l1_pair       (l1_pair),
    .o_l1_pair_sc    (l1_pair_sc),
    .o_l5_pair_valid (l5_pair_valid),
    .o_l5_pair       (l5_pair),
    .o_l5_pair_sc    (l5_pair_sc),
    .i_cap_start     (cap_start),
    .o_cap_busy      (cap_busy),
    .o_cap_done      (cap_done),
    .o_cap_abort     (cap_abort),
    .o_cap_sc        (cap_sc),
    .o_snap_we       (snap_we),
    .o_snap_addr     (snap_addr),
    .o_snap_wdata    (snap_wdata)
  );

  // Code generation
  logic                   cmem_we;
  logic [           11:0] cmem_addr;
  logic [           31:0] cmem_wdata;
  logic                   cmem_ready;
  logic                   ccfg_we;
  logic [       CH_W-1:0] ccfg_ch;
  code_cfg_t              ccfg;
  logic                   load_valid;
  code_cfg_t              load_code;
  logic                   load_done;
  logic                   cbuf_we;
  logic [     CHIP_W-1:0] cbuf_addr;
  logic                   cbuf_chip;
  chip_req_t              chip_req;
  logic                   chip_valid;
  logic [            1:0] chips;

  gnl_code #(
    .NUM_CH    (NUM_CH),
    .CODE_CHIPS(CODE_CHIPS)
  ) u_code (
    .i_clk       (i_core_clk),
    .i_rst_n     (core_rst_n),
    .i_cmem_we   (cmem_we),
    .i_cmem_addr (cmem_addr),
    .i_cmem_wdata(cmem_wdata),
    .o_cmem_ready(cmem_ready),
    .i_ccfg_we   (ccfg_we),
    .i_ccfg_ch   (ccfg_ch),
    .i_ccfg      (ccfg),
    .i_load_valid(load_valid),
    .i_load_code (load_code),
    .o_load_done (load_done),
    .o_cbuf_we   (cbuf_we),
    .o_cbuf_addr (cbuf_addr),
    .o_cbuf_chip (cbuf_chip),
    .i_chip_req  (chip_req),
    .o_chip_valid(chip_valid),
    .o_chips     (chips)
  );

  // Acquisition correlator
  localparam int unsigned LANE_W = $clog2(NUM_LANES);

  logic                           pass_valid;
  acq_pass_t                      pass;
  logic                           pass_ready;
  logic                           pass_done;
  logic                           parity_err;
  logic                           acq_abort;
  logic                           ct_valid;
  part_t     [FFT_PAR-1:0]        ct_pts;
  logic      [LANE_W-1:0]         ct_lane;
  logic                           ct_first_ms;
  logic                           ct_last_ms;
  logic                           ct_lane_mask;

  gnl_acq #(
    .NUM_LANES (NUM_LANES),
    .CODE_CHIPS(CODE_CHIPS)
  ) u_acq (
    .i_clk        (i_core_clk),
    .i_rst_n      (core_rst_n),
    .i_snap_we    (snap_we),
    .i_snap_addr  (snap_addr),
    .i_snap_wdata (snap_wdata),
    .i_cbuf_we    (cbuf_we),
    .i_cbuf_addr  (cbuf_addr),
    .i_cbuf_chip  (cbuf_chip),
    .i_pass_valid (pass_valid),
    .i_pass       (pass),
    .o_pass_ready (pass_ready),
    .o_pass_done  (pass_done),
    .o_parity_err (parity_err),
    .i_abort      (acq_abort),
    .o_ct_valid   (ct_valid),
    .o_ct_pts     (ct_pts),
    .o_ct_lane    (ct_lane),
    .o_ct_first_ms(ct_first_ms),
    .o_ct_last_ms (ct_last_ms),
    .o_ct_lane_mask(ct_lane_mask)
  );

  // Doppler FFT and NC accumulation
  logic                ev_valid;
  nc_word_t            ev_cells;
  logic [LANE_W-1:0]   ev_lane;
  logic [2:0]          ev_word;
  logic                ev_sat;
  logic                ev_mask;
  logic                ev_last;
  logic                dfft_flush;
  logic                dfft_idle;
  logic                fl_valid;
  logic [NC_SUM_W-1:0] fl_sum;
  logic [LANE_W:0]     fl_lanes;

  gnl_dfft #(
    .NUM_LANES(NUM_LANES)
  ) u_dfft (
    .i_clk         (i_core_clk),
    .i_rst_n       (core_rst_n),
    .i_ct_valid    (ct_valid),
    .i_ct_pts      (ct_pts),
    .i_ct_lane     (ct_lane),
    .i_ct_first_ms (ct_first_ms),
    .i_ct_last_ms  (ct_last_ms),
    .i_ct_lane_mask(ct_lane_mask),
    .i_flush       (dfft_flush),
    .i_abort       (acq_abort),
    .o_ev_valid    (ev_valid),
    .o_ev_cells    (ev_cells),
    .o_ev_lane     (ev_lane),
    .o_ev_word     (ev_word),
    .o_ev_sat      (ev_sat),
    .o_ev_mask     (ev_mask),
    .o_ev_last     (ev_last),
    .o_fl_valid    (fl_valid),
    .o_fl_sum      (fl_sum),
    .o_fl_lanes    (fl_lanes),
    .o_idle        (dfft_idle)
  );

  // Detection and job control
  logic        job_valid;
  job_issue_t  job;
  logic        job_ready;
  logic        res_valid;
  acq_result_t res;
  logic        res_ready;
  logic        ho_valid;
  handoff_t    ho;
  logic        ho_ready;
  logic        det_busy;
  logic        core_tick;

  gnl_det #(
    .NUM_LANES (NUM_LANES),
    .CODE_CHIPS(CODE_CHIPS)
  ) u_det (
    .i_clk       (i_core_clk),
    .i_rst_n     (core_rst_n),
    .i_core_tick (core_tick),
    .i_job_valid (job_valid),
    .i_job       (job),
    .o_job_ready (job_ready),
    .o_cap_start (cap_start),
    .i_cap_busy  (cap_busy),
    .i_cap_done  (cap_done),
    .i_cap_abort (cap_abort),
    .i_cap_sc    (cap_sc),
    .o_load_valid(load_valid),
    .o_load_code (load_code),
    .i_load_done (load_done),
    .o_pass_valid(pass_valid),
    .o_pass      (pass),
    .i_pass_ready(pass_ready),
    .i_pass_done (pass_done),
    .i_parity_err(parity_err),
    .o_acq_abort (acq_abort),
    .o_flush     (dfft_flush),
    .i_dfft_idle (dfft_idle),
    .i_fl_valid  (fl_valid),
    .i_fl_sum    (fl_sum),
    .i_fl_lanes  (fl_lanes),
    .i_ev_valid  (ev_valid),
    .i_ev_cells  (ev_cells),
    .i_ev_lane   (ev_lane),
    .i_ev_word   (ev_word),
    .i_ev_sat    (ev_sat),
    .i_ev_mask   (ev_mask),
    .i_ev_last   (ev_last),
    .o_res_valid (res_valid),
    .o_res       (res),
    .i_res_ready (res_ready),
    .o_ho_valid  (ho_valid),
    .o_ho        (ho),
    .i_ho_ready  (ho_ready),
    .o_busy      (det_busy)
  );

  // Galileo E1 globals from gnl_time
  logic [         31:0] e1_sec_code;
  logic [SEC_LEN_W-1:0] e1_sec_len;
  logic [   BUMP_W-1:0] e1_jump_limit;

  // Tracking datapath
  logic                  cmt_valid;
  trk_cmt_t              cmt;
  logic                  cmt_ready;
  logic                  cmt_done_valid;
  logic [      CH_W-1:0] cmt_done_ch;
  logic [     GEN_W-1:0] cmt_done_gen;
  logic                  upd_valid;
  nco_upd_t              upd;
  logic                  upd_ready;
  logic                  dump_valid;
  dump_t                 dump;
  logic                  dump_ready;
  logic                  meas_arm;
  logic [      SC_W-1:0] meas_sc;
  logic                  meas_valid;
  meas_t                 meas;
  logic                  meas_done;
  logic                  meas_abandon;
  logic [NUM_BANDS-1:0]  trk_overrun;
  logic                  trk_late_upd;
  logic                  trk_dump_drop;
  logic [   NUM_CH-1:0]  ch_enabled;

  gnl_trk #(
    .NUM_L1_CH(NUM_L1_CH),
    .NUM_L5_CH(NUM_L5_CH),
    .EN_L5    (EN_L5),
    .EN_MPMON (EN_MPMON)
  ) u_trk (
    .i_clk           (i_core_clk),
    .i_rst_n         (core_rst_n),
    .i_l1_pair_valid (l1_pair_valid),
    .i_l1_pair       (l1_pair),
    .i_l1_pair_sc    (l1_pair_sc),
    .i_l5_pair_valid (l5_pair_valid),
    .i_l5_pair       (l5_pair),
    .i_l5_pair_sc    (l5_pair_sc),
    .i_cmt_valid     (cmt_valid),
    .i_cmt           (cmt),
    .o_cmt_ready     (cmt_ready),
    .o_cmt_done_valid(cmt_done_valid),
    .o_cmt_done_ch   (cmt_done_ch),
    .o_cmt_done_gen  (cmt_done_gen),
    .i_upd_valid     (upd_valid),
    .i_upd           (upd),
    .o_upd_ready     (upd_ready),
    .o_chip_req      (chip_req),
    .i_chip_valid    (chip_valid),
    .i_chips         (chips),
    .o_dump_valid    (dump_valid),
    .o_dump          (dump),
    .i_dump_ready    (dump_ready),
    .i_meas_arm      (meas_arm),
    .i_meas_sc       (meas_sc),
    .o_meas_valid    (meas_valid),
    .o_meas          (meas),
    .o_meas_done     (meas_done),
    .o_meas_abandon  (meas_abandon),
    .o_overrun       (trk_overrun),
    .o_late_upd      (trk_late_upd),
    .o_dump_drop     (trk_dump_drop),
    .o_ch_enabled    (ch_enabled),
    .i_sec_len       (e1_sec_len)
  );

  // Loop engine
  logic                lcfg_we;
  logic [  CH_W-1:0]   lcfg_ch;
  loop_cfg_t           lcfg;
  logic                reinit_valid;
  logic [  CH_W-1:0]   reinit_ch;
  logic [ GEN_W-1:0]   reinit_gen;
  nco_set_t            reinit_nco;
  logic                reinit_keep;
  logic                seed_valid;
  seed_req_t           seed;
  logic                seed_ready;
  logic                start_valid;
  start_req_t          start;
  logic                start_ready;
  logic                confirm_valid;
  confirm_t            confirm;
  logic                corr_valid;
  corr_t               corr;
  logic                stat_req;
  logic [  CH_W-1:0]   stat_ch;
  logic                stat_valid;
  ch_status_t          stat;

  gnl_loop #(
    .NUM_L1_CH(NUM_L1_CH),
    .NUM_L5_CH(NUM_L5_CH),
    .EN_L5    (EN_L5),
    .EN_MPMON (EN_MPMON)
  ) u_loop (
    .i_clk         (i_core_clk),
    .i_rst_n       (core_rst_n),
    .i_sc          (sc),
    .i_dump_valid  (dump_valid),
    .i_dump        (dump),
    .o_dump_ready  (dump_ready),
    .o_upd_valid   (upd_valid),
    .o_upd         (upd),
    .i_upd_ready   (upd_ready),
    .i_lcfg_we     (lcfg_we),
    .i_lcfg_ch     (lcfg_ch),
    .i_lcfg        (lcfg),
    .i_reinit_valid(reinit_valid),
    .i_reinit_ch   (reinit_ch),
    .i_reinit_gen  (reinit_gen),
    .i_reinit_nco  (reinit_nco),
    .i_reinit_keep (reinit_keep),
    .i_ho_valid    (ho_valid),
    .i_ho          (ho),
    .o_ho_ready    (ho_ready),
    .i_seed_valid  (seed_valid),
    .i_seed        (seed),
    .o_seed_ready  (seed_ready),
    .o_start_valid (start_valid),
    .o_start       (start),
    .i_start_ready (start_ready),
    .o_confirm_valid(confirm_valid),
    .o_confirm     (confirm),
    .o_corr_valid  (corr_valid),
    .o_corr        (corr),
    .i_stat_req    (stat_req),
    .i_stat_ch     (stat_ch),
    .o_stat_valid  (stat_valid),
    .o_stat        (stat),
    .i_sec_code    (e1_sec_code),
    .i_sec_len     (e1_sec_len),
    .i_jump_limit  (e1_jump_limit)
  );

  // Host interface, time base and records
  gnl_time #(
    .NUM_L1_CH     (NUM_L1_CH),
    .NUM_L5_CH     (NUM_L5_CH),
    .EN_L5         (EN_L5),
    .EN_MPMON      (EN_MPMON),
    .NUM_LANES     (NUM_LANES),
    .CODE_CHIPS    (CODE_CHIPS),
    .JOB_DEPTH     (JOB_DEPTH),
    .CORE_MS_CYCLES(CORE_MS_CYCLES)
  ) u_time (
    .i_clk           (i_core_clk),
    .i_rst_n         (core_rst_n),
    .i_s_axil_awaddr (i_s_axil_awaddr),
    .i_s_axil_awprot (i_s_axil_awprot),
    .i_s_axil_awvalid(i_s_axil_awvalid),
    .o_s_axil_awready(o_s_axil_awready),
    .i_s_axil_wdata  (i_s_axil_wdata),
    .i_s_axil_wstrb  (i_s_axil_wstrb),
    .i_s_axil_wvalid (i_s_axil_wvalid),
    .o_s_axil_wready (o_s_axil_wready),
    .o_s_axil_bresp  (o_s_axil_bresp),
    .o_s_axil_bvalid (o_s_axil_bvalid),
    .i_s_axil_bready (i_s_axil_bready),
    .i_s_axil_araddr (i_s_axil_araddr),
    .i_s_axil_arprot (i_s_axil_arprot),
    .i_s_axil_arvalid(i_s_axil_arvalid),
    .o_s_axil_arready(o_s_axil_arready),
    .o_s_axil_rdata  (o_s_axil_rdata),
    .o_s_axil_rresp  (o_s_axil_rresp),
    .o_s_axil_rvalid (o_s_axil_rvalid),
    .i_s_axil_rready (i_s_axil_rready),
    .o_m_axi_awid    (o_m_axi_awid),
    .o_m_axi_awaddr  (o_m_axi_awaddr),
    .o_m_axi_awlen   (o_m_axi_awlen),
    .o_m_axi_awsize  (o_m_axi_awsize),
    .o_m_axi_awburst (o_m_axi_awburst),
    .o_m_axi_awcache (o_m_axi_awcache),
    .o_m_axi_awprot  (o_m_axi_awprot),
    .o_m_axi_awvalid (o_m_axi_awvalid),
    .i_m_axi_awready (i_m_axi_awready),
    .o_m_axi_wdata   (o_m_axi_wdata),
    .o_m_axi_wstrb   (o_m_axi_wstrb),
    .o_m_axi_wlast   (o_m_axi_wlast),
    .o_m_axi_wvalid  (o_m_axi_wvalid),
    .i_m_axi_wready  (i_m_axi_wready),
    .i_m_axi_bid     (i_m_axi_bid),
    .i_m_axi_bresp   (i_m_axi_bresp),
    .i_m_axi_bvalid  (i_m_axi_bvalid),
    .o_m_axi_bready  (o_m_axi_bready),
    .o_irq           (o_irq),
    .o_pps           (o_pps),
    .o_core_tick     (core_tick),
    .i_smp_valid     (fe_valid),
    .i_sc            (sc),
    .i_smp_tmark     (fe_tmark),
    .i_fe_evt        (fe_evt),
    .i_fe_status     (fe_status),
    .o_fe_cfg        (fe_cfg),
    .i_imit_status   (imit_status),
    .o_imit_cfg      (imit_cfg),
    .i_dec_status    (dec_status),
    .o_dec_cfg       (dec_cfg),
    .o_cmem_we       (cmem_we),
    .o_cmem_addr     (cmem_addr),
    .o_cmem_wdata    (cmem_wdata),
    .i_cmem_ready    (cmem_ready),
    .o_ccfg_we       (ccfg_we),
    .o_ccfg_ch       (ccfg_ch),
    .o_ccfg          (ccfg),
    .o_job_valid     (job_valid),
    .o_job           (job),
    .i_job_ready     (job_ready),
    .i_res_valid     (res_valid),
    .i_res           (res),
    .o_res_ready     (res_ready),
    .i_det_busy      (det_busy),
    .o_cmt_valid     (cmt_valid),
    .o_cmt           (cmt),
    .i_cmt_ready     (cmt_ready),
    .i_cmt_done_valid(cmt_done_valid),
    .i_cmt_done_ch   (cmt_done_ch),
    .i_cmt_done_gen  (cmt_done_gen),
    .i_ch_enabled    (ch_enabled),
    .o_meas_arm      (meas_arm),
    .o_meas_sc       (meas_sc),
    .i_meas_valid    (meas_valid),
    .i_meas          (meas),
    .i_meas_done     (meas_done),
    .i_meas_abandon  (meas_abandon),
    .i_trk_overrun   (trk_overrun),
    .i_trk_late_upd  (trk_late_upd),
    .i_trk_dump_drop (trk_dump_drop),
    .o_lcfg_we       (lcfg_we),
    .o_lcfg_ch       (lcfg_ch),
    .o_lcfg          (lcfg),
    .o_reinit_valid  (reinit_valid),
    .o_reinit_ch     (reinit_ch),
    .o_reinit_gen    (reinit_gen),
    .o_reinit_nco    (reinit_nco),
    .o_reinit_keep   (reinit_keep),
    .o_seed_valid    (seed_valid),
    .o_seed          (seed),
    .i_seed_ready    (seed_ready),
    .i_start_valid   (start_valid),
    .i_start         (start),
    .o_start_ready   (start_ready),
    .i_confirm_valid (confirm_valid),
    .i_confirm       (confirm),
    .i_corr_valid    (corr_valid),
    .i_corr          (corr),
    .o_stat_req      (stat_req),
    .o_stat_ch       (stat_ch),
    .i_stat_valid    (stat_valid),
    .i_stat          (stat),
    .o_e1_sec_code   (e1_sec_code),
    .o_e1_sec_len    (e1_sec_len),
    .o_e1_jump_limit (e1_jump_limit)
  );

endmodule

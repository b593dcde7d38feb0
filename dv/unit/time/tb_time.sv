// Unit testbench of gnl_time: AXI4-Lite host tasks, an AXI4 memory model and
// simple stand-ins for gnl_det, gnl_trk and gnl_loop. +test=NAME picks the test.
module tb_time
  import gnl_pkg::*;
  import gnl_reg_pkg::*;
#(
    parameter int unsigned CORE_MS  = gnl_pkg::CORE_MS_CYCLES,
    parameter bit          EN_MPMON = 1'b1
);

  localparam int unsigned NUM_L1_CH = 4;
  localparam int unsigned NUM_L5_CH = 2;
  localparam int unsigned NUM_CH = NUM_L1_CH + NUM_L5_CH;
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned CODE_CHIPS = 1023;
  localparam int unsigned NUM_LANES = 8;
  localparam longint WATCHDOG = 4_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT signals
  logic [15:0] awaddr;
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
  logic        arvalid;
  logic        arready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rvalid;
  logic        rready;

  logic [ 3:0] m_awid;
  logic [31:0] m_awaddr;
  logic [ 7:0] m_awlen;
  logic [ 2:0] m_awsize;
  logic [ 1:0] m_awburst;
  logic [ 3:0] m_awcache;
  logic [ 2:0] m_awprot;
  logic        m_awvalid;
  logic        m_awready;
  logic [63:0] m_wdata;
  logic [ 7:0] m_wstrb;
  logic        m_wlast;
  logic        m_wvalid;
  logic        m_wready;
  logic [ 3:0] m_bid;
  logic [ 1:0] m_bresp;
  logic        m_bvalid;
  logic        m_bready;
  logic        irq;
  logic        pps;
  logic        core_tick;

  logic                            smp_valid;
  logic [SC_W-1:0]                 sc;
  logic                            smp_tmark;
  fe_evt_t                         fe_evt;
  fe_band_status_t [NUM_BANDS-1:0] fe_status;
  fe_band_cfg_t    [NUM_BANDS-1:0] fe_cfg;
  imit_status_t    [NUM_BANDS-1:0] imit_status;
  imit_cfg_t       [NUM_BANDS-1:0] imit_cfg;
  dec_status_t                     dec_status;
  dec_cfg_t                        dec_cfg;
  logic                            cmem_we;
  logic [11:0]                     cmem_addr;
  logic [31:0]                     cmem_wdata;
  logic                            cmem_ready = 1'b1;
  logic                            ccfg_we;
  logic [CH_W-1:0]                 ccfg_ch;
  code_cfg_t                       ccfg;
  logic                            job_valid;
  job_issue_t                      job;
  logic                            job_ready;
  logic                            res_valid;
  acq_result_t                     res;
  logic                            res_ready;
  logic                            cmt_valid;
  trk_cmt_t                        cmt;
  logic                            cmt_ready;
  logic                            cmt_done_valid;
  logic [CH_W-1:0]                 cmt_done_ch;
  logic [GEN_W-1:0]                cmt_done_gen;
  logic [NUM_CH-1:0]               ch_enabled;
  logic                            meas_arm;
  logic [SC_W-1:0]                 meas_sc;
  logic                            meas_valid;
  meas_t                           meas;
  logic                            meas_done;
  logic                            meas_abandon;
  logic                            lcfg_we;
  logic [CH_W-1:0]                 lcfg_ch;
  loop_cfg_t                       lcfg;
  logic                            reinit_valid;
  logic [CH_W-1:0]                 reinit_ch;
  logic [GEN_W-1:0]                reinit_gen;
  nco_set_t                        reinit_nco;
  logic                            reinit_keep;
  logic                            seed_valid;
  seed_req_t                       seed;
  logic                            seed_ready;
  logic                            start_valid;
  start_req_t                      start;
  logic                            start_ready;
  logic                            confirm_valid;
  confirm_t                        confirm;
  logic                            corr_valid;
  corr_t                           corr;
  logic                            stat_req;
  logic [CH_W-1:0]                 stat_ch;
  logic                            stat_valid;
  ch_status_t                      stat;
  logic [31:0]                     e1_sec_code;
  logic [SEC_LEN_W-1:0]            e1_sec_len;
  logic [BUMP_W-1:0]               e1_jump_limit;

  gnl_time #(
    .NUM_L1_CH (NUM_L1_CH),
    .NUM_L5_CH (NUM_L5_CH),
    .EN_L5     (1'b1),
    .EN_MPMON  (EN_MPMON),
    .NUM_LANES (NUM_LANES),
    .CODE_CHIPS(CODE_CHIPS),
    .JOB_DEPTH (JOB_DEPTH),
    .CORE_MS_CYCLES(CORE_MS)
  ) dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_s_axil_awaddr (awaddr),
    .i_s_axil_awprot (3'd0),
    .i_s_axil_awvalid(awvalid),
    .o_s_axil_awready(awready),
    .i_s_axil_wdata  (wdata),
    .i_s_axil_wstrb  (wstrb),
    .i_s_axil_wvalid (wvalid),
    .o_s_axil_wready (wready),
    .o_s_axil_bresp  (bresp),
    .o_s_axil_bvalid (bvalid),
    .i_s_axil_bready (bready),
    .i_s_axil_araddr (araddr),
    .i_s_axil_arprot (3'd0),
    .i_s_axil_arvalid(arvalid),
    .o_s_axil_arready(arready),
    .o_s_axil_rdata  (rdata),
    .o_s_axil_rresp  (rresp),
    .o_s_axil_rvalid (rvalid),
    .i_s_axil_rready (rready),
    .o_m_axi_awid    (m_awid),
    .o_m_axi_awaddr  (m_awaddr),
    .o_m_axi_awlen   (m_awlen),
    .o_m_axi_awsize  (m_awsize),
    .o_m_axi_awburst (m_awburst),
    .o_m_axi_awcache (m_awcache),
    .o_m_axi_awprot  (m_awprot),
    .o_m_axi_awvalid (m_awvalid),
    .i_m_axi_awready (m_awready),
    .o_m_axi_wdata   (m_wdata),
    .o_m_axi_wstrb   (m_wstrb),
    .o_m_axi_wlast   (m_wlast),
    .o_m_axi_wvalid  (m_wvalid),
    .i_m_axi_wready  (m_wready),
    .i_m_axi_bid     (m_bid),
    .i_m_axi_bresp   (m_bresp),
    .i_m_axi_bvalid  (m_bvalid),
    .o_m_axi_bready  (m_bready),
    .o_irq           (irq),
    .o_pps           (pps),
    .o_core_tick     (core_tick),
    .i_smp_valid     (smp_valid),
    .i_sc            (sc),
    .i_smp_tmark     (smp_tmark),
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
    .i_det_busy      (1'b0),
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
    .i_trk_overrun   (2'b00),
    .i_trk_late_upd  (1'b0),
    .i_trk_dump_drop (1'b0),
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

  // Bookkeeping
  int errors = 0;
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  task automatic check(input bit cond, input string what);
    if (!cond) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  // Core millisecond tick: one cycle in every CORE_MS, the first in the
  // CORE_MS-th cycle after reset
  longint core_count = 0;
  int     core_ticks = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      core_count <= 0;
    end else begin
      check(core_tick == ((core_count % CORE_MS) == CORE_MS - 1),
            $sformatf("o_core_tick is %0b in cycle %0d after reset", core_tick, core_count));
      if (core_tick) core_ticks++;
      core_count <= core_count + 1;
    end
  end

  task automatic tick(input int n = 1);
    repeat (n) @(posedge clk);
  endtask

  // Sample counter, one sample every third cycle unless stopped
  logic       smp_stop = 1'b0;
  logic [1:0] smp_phase;
  logic       sc_jump_req = 1'b0;
  logic [SC_W-1:0] sc_jump_val;
  logic       tmark_req = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      smp_phase <= '0;
      smp_valid <= 1'b0;
      smp_tmark <= 1'b0;
    end else begin
      smp_phase <= (smp_phase == 2) ? 2'd0 : smp_phase + 2'd1;
      smp_valid <= (smp_phase == 2) && !smp_stop;
      smp_tmark <= (smp_phase == 2) && !smp_stop && tmark_req;
      if (smp_valid) sc <= sc + 1;
      if (sc_jump_req) sc <= sc_jump_val;
    end
  end

  initial sc = '0;

  // AXI4-Lite host
  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            output logic [1:0] resp, input logic [3:0] strb = 4'hF);
    @(negedge clk);
    awaddr = addr;
    awvalid = 1'b1;
    wdata = data;
    wstrb = strb;
    wvalid = 1'b1;
    do @(posedge clk); while (!(awready && wready));
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    @(negedge clk);
    araddr = addr;
    arvalid = 1'b1;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    rready = 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data,
                    input logic [1:0] expect_resp = 2'b00);
    logic [1:0] resp;
    axil_write(addr, data, resp);
    check(resp == expect_resp, $sformatf("write 0x%04h resp %0d, expected %0d", addr, resp,
                                         expect_resp));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data,
                    input logic [1:0] expect_resp = 2'b00);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    check(resp == expect_resp, $sformatf("read 0x%04h resp %0d, expected %0d", addr, resp,
                                         expect_resp));
  endtask

  task automatic rd_check(input logic [15:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    rd(addr, data);
    check(data == expected, $sformatf("%s: read 0x%08h, expected 0x%08h", what, data, expected));
  endtask

  function automatic logic [15:0] ch_reg(input int ch, input logic [15:0] off);
    return REG_CH_BASE + 16'(ch) * REG_CH_STRIDE + off;
  endfunction

  function automatic logic [15:0] ring_reg(input int ring, input logic [15:0] off);
    return REG_RING_BASE + 16'(ring) * REG_RING_STRIDE + off;
  endfunction

  // Refusal check: clears REFUSE, runs a write that must fail, compares the causes
  task automatic expect_refusal(input logic [15:0] addr, input logic [31:0] data,
                                input logic [REFUSE_W-1:0] causes, input string what);
    logic [31:0] value;
    wr(REG_REFUSE, '1);
    wr(REG_STATUS, 32'(1) << ST_REFUSED);
    if (verbose) $display("[%0d] refusal case: %s", cycle, what);
    wr(addr, data, 2'b10);
    rd(REG_REFUSE, value);
    check(value == 32'(causes), $sformatf("%s: REFUSE 0x%0h, expected 0x%0h", what, value, causes));
    rd(REG_STATUS, value);
    check(value[ST_REFUSED], $sformatf("%s: STATUS.REFUSED not set", what));
  endtask

  // AXI4 memory model with response control
  byte unsigned mem[int unsigned];
  int          mem_lat = 4;
  int          bursts_done = 0;
  int          err_on_burst = -1;
  int          hold_b = 0;
  int          aw_seen = 0;
  logic [31:0] aw_q[$];
  logic [1:0]  b_q[$];
  int          b_due[$];
  logic [31:0] cur_addr;
  int          beat = 0;
  bit          in_burst = 0;

  assign m_awready = rst_n;
  assign m_wready = rst_n && in_burst;
  assign m_bid = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_bvalid <= 1'b0;
      m_bresp <= '0;
      in_burst = 0;
      beat = 0;
      aw_q.delete();
      b_q.delete();
      b_due.delete();
    end else begin
      if (m_awvalid && m_awready) begin
        aw_q.push_back(m_awaddr);
        aw_seen++;
        check(m_awlen == 8'd7 && m_awsize == 3'd3 && m_awburst == 2'b01, "burst attributes");
        check(m_awaddr[5:0] == 6'd0, "record address aligned to 64 bytes");
      end
      if (!in_burst && aw_q.size() > 0) begin
        cur_addr = aw_q.pop_front();
        in_burst = 1;
        beat = 0;
      end else if (in_burst && m_wvalid && m_wready) begin
        for (int b = 0; b < 8; b++) mem[cur_addr + 8 * beat + b] = m_wdata[8*b+:8];
        check(m_wlast == (beat == 7), "wlast on the eighth beat");
        check(m_wstrb == 8'hFF, "full strobes");
        beat++;
        if (beat == 8) begin
          in_burst = 0;
          b_q.push_back((bursts_done == err_on_burst) ? 2'b10 : 2'b00);
          b_due.push_back(int'(cycle) + mem_lat);
          bursts_done++;
        end
      end
      if (m_bvalid && m_bready) m_bvalid <= 1'b0;
      if ((!m_bvalid || m_bready) && b_q.size() > 0 && b_due[0] <= cycle && hold_b == 0) begin
        m_bvalid <= 1'b1;
        m_bresp <= b_q.pop_front();
        void'(b_due.pop_front());
      end
    end
  end

  // Tracking stand-in: accepts commits, reports done after a delay, with the
  // generation of the commit it answers
  trk_cmt_t cmt_log[$];
  int       cmt_done_delay = 20;
  bit       cmt_auto_done = 1;
  int       done_due[$];
  logic [CH_W-1:0] done_ch_q[$];
  cmt_kind_e done_kind_q[$];
  logic [GEN_W-1:0] done_gen_q[$];

  assign cmt_ready = rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      ch_enabled <= '0;
      cmt_done_valid <= 1'b0;
      cmt_done_ch <= '0;
      cmt_done_gen <= '0;
      done_due.delete();
      done_gen_q.delete();
      done_ch_q.delete();
      done_kind_q.delete();
    end else begin
      cmt_done_valid <= 1'b0;
      if (verbose && cmt_done_valid) begin
        $display("[%0d] done ch %0d gen %0d", cycle, cmt_done_ch, cmt_done_gen);
      end
      if (cmt_valid && cmt_ready) begin
        if (verbose) $display("[%0d] commit kind %0d ch %0d gen %0d", cycle, cmt.kind, cmt.ch, cmt.gen);
        cmt_log.push_back(cmt);
        if (cmt_auto_done) begin
          done_due.push_back(int'(cycle) + cmt_done_delay);
          done_ch_q.push_back(cmt.ch);
          done_kind_q.push_back(cmt.kind);
          done_gen_q.push_back(cmt.gen);
        end
      end
      if (done_due.size() > 0 && done_due[0] <= cycle) begin
        void'(done_due.pop_front());
        cmt_done_valid <= 1'b1;
        cmt_done_ch <= done_ch_q[0];
        cmt_done_gen <= done_gen_q[0];
        void'(done_gen_q.pop_front());
        if (done_kind_q[0] == CMT_START) ch_enabled[done_ch_q[0]] <= 1'b1;
        if (done_kind_q[0] == CMT_DISABLE) ch_enabled[done_ch_q[0]] <= 1'b0;
        void'(done_ch_q.pop_front());
        void'(done_kind_q.pop_front());
      end
    end
  end

  // Loop stand-in: status reads, seeds, starts and confirmations
  logic [NUM_CH-1:0] bit_sync = '0;
  ch_status_t stat_e1 = '0;
  seed_req_t seed_log[$];
  int        reinit_count = 0;
  logic [CH_W+GEN_W+$bits(nco_set_t)-1:0] reinit_log[$];
  bit        reinit_keep_log[$];
  bit        verbose = 0;
  int        lcfg_count = 0;
  int        ccfg_count = 0;

  assign seed_ready = rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_valid <= 1'b0;
      stat <= '0;
    end else begin
      stat_valid <= stat_req;
      if (stat_req) begin
        stat <= '0;
        stat.bit_sync <= bit_sync[stat_ch];
        stat.cn0 <= 16'(stat_ch) + 16'd100;
        stat.prompt_i <= -24'sd5;
        stat.jumps <= stat_e1.jumps;
        stat.jump_dir <= stat_e1.jump_dir;
        stat.bump <= stat_e1.bump;
        stat.sec_known <= stat_e1.sec_known;
        stat.sec_chip <= stat_e1.sec_chip;
      end
      if (seed_valid && seed_ready) seed_log.push_back(seed);
      if (reinit_valid) begin
        reinit_count++;
        reinit_log.push_back({reinit_ch, reinit_gen, reinit_nco});
        reinit_keep_log.push_back(reinit_keep);
      end
      if (lcfg_we) lcfg_count++;
      if (ccfg_we) ccfg_count++;
    end
  end

  // Detection stand-in: the test drives job_ready and results
  job_issue_t issued[$];

  always @(posedge clk) begin
    if (rst_n && job_valid && job_ready) issued.push_back(job);
  end

  task automatic send_result(input acq_result_t r);
    @(negedge clk);
    res = r;
    res_valid = 1'b1;
    do @(posedge clk); while (!res_ready);
    @(negedge clk);
    res_valid = 1'b0;
  endtask

  task automatic send_start(input start_req_t s);
    @(negedge clk);
    start = s;
    start_valid = 1'b1;
    do @(posedge clk); while (!start_ready);
    @(negedge clk);
    start_valid = 1'b0;
  endtask

  task automatic send_confirm(input logic [JOB_W-1:0] index, input logic locked);
    @(negedge clk);
    confirm.job = index;
    confirm.locked = locked;
    confirm_valid = 1'b1;
    @(negedge clk);
    confirm_valid = 1'b0;
  endtask

  task automatic wait_for(ref logic sig, input int limit, input string what);
    int n = 0;
    while (!sig && n < limit) begin
      @(posedge clk);
      n++;
    end
    check(sig, $sformatf("timed out waiting for %s", what));
  endtask

  // Expected record bytes, written from the record tables of the interface spec
  function automatic void put(ref byte unsigned bytes[64], input int offset, input int count,
                              input logic [63:0] value);
    for (int b = 0; b < count; b++) bytes[offset+b] = value[8*b+:8];
  endfunction

  function automatic void expect_acq(ref byte unsigned bytes[64], input acq_result_t r,
                                     input acq_status_e status, input bit ho_en,
                                     input int ho_ch);
    for (int b = 0; b < 64; b++) bytes[b] = 0;
    put(bytes, 0, 1, 64'h01);
    put(bytes, 1, 1, 64'(status));
    put(bytes, 2, 1, 64'(r.job) | (64'(r.attempt) << 4));
    put(bytes, 3, 1, 64'(r.saturated) | (64'(r.handoff) << 1) | (64'(r.peaks_verified) << 2));
    put(bytes, 4, 2, 64'(r.tag));
    put(bytes, 6, 1, 64'(ho_ch) | (64'(ho_en) << 7));
    put(bytes, 7, 1, 64'(r.tests_run) | (64'(r.tests_passed) << 3));
    put(bytes, 8, 8, r.capture_sc);
    put(bytes, 16, 4, 64'(r.floor));
    put(bytes, 20, 4, 64'(r.threshold));
    put(bytes, 24, 4, 64'(r.crossings));
    put(bytes, 28, 4, 64'(r.cycles));
    for (int k = 0; k < 4; k++) begin
      peak_t p;
      p = peak_t'(r.peaks[k]);
      put(bytes, 32 + 8 * k, 4, 64'(p.value));
      put(bytes, 36 + 8 * k, 2, 64'(p.bin));
      put(bytes, 38 + 8 * k, 1, 64'(unsigned'(8'(signed'(p.dopp)))));
    end
  endfunction

  task automatic check_record(input logic [31:0] addr, input byte unsigned bytes[64],
                              input string what);
    for (int b = 0; b < 64; b++) begin
      if (!mem.exists(addr + b) || mem[addr+b] != bytes[b]) begin
        check(0, $sformatf("%s: byte %0d at 0x%08h is 0x%02h, expected 0x%02h", what, b,
                           addr + b, mem.exists(addr + b) ? mem[addr+b] : 8'hxx, bytes[b]));
        return;
      end
    end
  endtask

  function automatic acq_result_t make_result(input int index, input int tag, input bit handoff,
                                             input int seed);
    acq_result_t r;
    r = '0;
    r.job = JOB_W'(index);
    r.tag = TAG_W'(tag);
    r.status = handoff ? ACQ_VERIFIED : ACQ_NOT_FOUND;
    r.attempt = 4'd1;
    r.handoff = handoff;
    r.saturated = seed[0];
    r.capture_sc = 64'h0123_4567_89AB_0000 + 64'(seed);
    for (int k = 0; k < 4; k++) begin
      peak_t p;
      p.bin = BIN_W'(100 * k + seed);
      p.dopp = DOPP_W'(-k - 1);
      p.value = 32'h1000_0000 + 32'(k * 7 + seed);
      r.peaks[k] = p;
    end
    r.floor = 32'd5000 + 32'(seed);
    r.threshold = 32'd22000 + 32'(seed);
    r.crossings = 32'(seed * 3);
    r.tests_run = 3'd3;
    r.tests_passed = 3'd2;
    r.peaks_verified = 3'd1;
    r.cycles = 32'd354300 + 32'(seed);
    return r;
  endfunction

  // Common setup
  task automatic reset_dut(input int cycles = 10);
    @(negedge clk);
    rst_n = 1'b0;
    tick(cycles);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_sweep();
    logic [31:0] value;
    rd(ch_reg(0, CH_STATE), value);
  endtask

  task automatic ring_setup(input int ring, input logic [31:0] base, input int log2);
    wr(ring_reg(ring, RING_ADDR), base);
    wr(ring_reg(ring, RING_SIZE), 32'(log2));
    wr(ring_reg(ring, RING_CTRL), 32'h1);
  endtask

  task automatic submit_job(input int tag, input bit handoff_en, input int ho_ch,
                            input logic [1:0] expect_resp = 2'b00);
    logic [31:0] ctrl;
    ctrl = 32'h0000_0100 | (32'(handoff_en) << JOB_CTRL_HANDOFF_EN_BIT)
           | (32'(ho_ch) << JOB_CTRL_HANDOFF_CH_LSB);
    wr(REG_JOB_CTRL, ctrl);
    wr(REG_JOB_TAG, 32'(tag));
    wr(REG_JOB_SUBMIT, 32'h1, expect_resp);
  endtask

  // Program a channel's shadow with valid values and start it
  task automatic start_channel(input int ch, input logic [1:0] expect_resp = 2'b00);
    logic [31:0] lo;
    logic [31:0] hi;
    lo = sc[31:0] + 32'd20000;
    hi = sc[63:32];
    wr(ch_reg(ch, CH_START_LO), lo);
    wr(ch_reg(ch, CH_START_HI), hi);
    wr(ch_reg(ch, CH_CMD), 32'(1) << CH_CMD_START_BIT, expect_resp);
  endtask

  task automatic wait_not_pending(input int ch);
    logic [31:0] value;
    int n = 0;
    do begin
      rd(ch_reg(ch, CH_STATE), value);
      n++;
    end while (value[CH_STATE_PENDING_BIT] && n < 200);
    check(!value[CH_STATE_PENDING_BIT], $sformatf("channel %0d still pending", ch));
  endtask

  // Tests
  `include "tb_time_tests.svh"

  initial begin
    string name;
    awvalid = 0;
    wvalid = 0;
    bready = 0;
    arvalid = 0;
    rready = 0;
    awaddr = 0;
    araddr = 0;
    wdata = 0;
    wstrb = 4'hF;
    job_ready = 0;
    res_valid = 0;
    res = '0;
    start_valid = 0;
    start = '0;
    confirm_valid = 0;
    confirm = '0;
    corr_valid = 0;
    corr = '0;
    meas_valid = 0;
    meas = '0;
    meas_done = 0;
    meas_abandon = 0;
    fe_evt = '0;
    fe_status = '0;
    imit_status = '0;
    dec_status = '0;
    sc_jump_val = '0;

    if (!$value$plusargs("test=%s", name)) name = "regs";
    verbose = $test$plusargs("verbose");
    reset_dut();

    case (name)
      "regs": test_regs();
      "same_cycle": test_same_cycle();
      "refusals": test_refusals();
      "commit": test_commit();
      "queue_full": test_queue_full();
      "ring_error": test_ring_error();
      "ring_okay": test_ring_okay();
      "ring_four": test_ring_four();
      "corr_stop": test_corr_stop();
      "meas_stop": test_meas_stop();
      "acq_full": test_acq_full();
      "handoff": test_handoff();
      "reset": test_reset();
      "meas": test_meas();
      "abandon": test_abandon();
      "corr": test_corr();
      "cancel": test_cancel();
      "reserved": test_reserved();
      "cmem_hold": test_cmem_hold();
      "wait_bound": test_wait_bound();
      "e1_refusals": test_e1_refusals();
      "e1_sec_cfg": test_e1_sec_cfg();
      "e1_handoff": test_e1_handoff();
      "e1_status": test_e1_status();
      "e1_l1only": test_e1_l1only();
      default: check(0, {"unknown test ", name});
    endcase

    tick(10);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Cover points of the test plan that the host interface reaches on its own
  gnl_tb_cover u_cover (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_sample_rst_n(1'b1),
    .i_refuse_set  (dut.u_regs.refuse_set),
    .i_ring_stopped(dut.u_rec.stopped_r),
    .i_cap_busy    (1'b0),
    .i_smp_valid   (smp_valid),
    .i_smp_tmark   (smp_tmark),
    .i_sc          (sc),
    .i_awvalid     (m_awvalid),
    .i_awready     (m_awready),
    .i_wvalid      (m_wvalid),
    .i_wready      (m_wready),
    .i_wlast       (m_wlast),
    .i_bvalid      (m_bvalid),
    .i_bready      (m_bready),
    .i_axil_awvalid(awvalid),
    .i_axil_wvalid (wvalid),
    .i_axil_arvalid(arvalid),
    .i_axil_awaddr (awaddr),
    .i_axil_araddr (araddr)
  );

endmodule

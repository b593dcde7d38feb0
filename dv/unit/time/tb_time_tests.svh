// Test bodies of tb_time, included inside the module

task automatic test_regs();
  logic [31:0] value;
  wait_sweep();

  // Identification and build
  rd_check(REG_ID, 32'h474E_4C53, "ID");
  rd_check(REG_VERSION, 32'h0001_0001, "VERSION");
  rd_check(REG_BUILD0, 32'h0204_0008, "BUILD0");
  rd_check(REG_BUILD1, 32'h0304_03FF, "BUILD1");

  // Reset values
  rd_check(REG_CTRL, 0, "CTRL reset");
  rd_check(REG_STATUS, 0, "STATUS reset");
  rd_check(REG_IRQ_MASK, 0, "IRQ_MASK reset");
  rd_check(REG_REFUSE, 0, "REFUSE reset");
  rd_check(REG_TIMEBASE, 0, "TIMEBASE reset");
  rd_check(REG_PPS_PERIOD, 40_920_000, "PPS_PERIOD reset");
  rd_check(REG_PPS_WIDTH, 4_092_000, "PPS_WIDTH reset");
  rd_check(REG_MEAS_PERIOD, 204_600, "MEAS_PERIOD reset");
  rd_check(REG_JOB_CTRL, 32'h0000_0100, "JOB_CTRL reset");
  rd_check(REG_JOB_CODE_LEN, 32'h03FF_0000, "JOB_CODE_LEN reset");
  rd_check(REG_JOB_BINS, 32'h07FE_0000, "JOB_BINS reset");
  rd_check(REG_JOB_DWELL, 32'h0203_230A, "JOB_DWELL reset");
  rd_check(REG_JOB_TIMING, 32'h07D0_0064, "JOB_TIMING reset");
  rd_check(ring_reg(2, RING_SIZE), 1, "RING_SIZE reset");
  rd_check(ring_reg(1, RING_CTRL), 0, "RING_CTRL reset");
  rd_check(ch_reg(5, CH_TAP01), 32'h0080_0100, "CH_TAP01 reset");
  rd_check(ch_reg(5, CH_TAP23), 32'h0000_0080, "CH_TAP23 reset");
  rd_check(ch_reg(0, CH_TAP45), 32'h0380_0380, "CH_TAP45 reset");
  rd_check(ch_reg(3, CH_TAP6), 32'h0000_0300, "CH_TAP6 reset");
  rd_check(ch_reg(2, CH_CODE_LEN), 32'h03FF_0000, "CH_CODE_LEN reset");
  rd_check(ch_reg(2, CH_CARR_RATE), 0, "CH_CARR_RATE reset");
  rd_check(ch_reg(1, CH_STATE), 0, "CH_STATE reset");
  rd_check(REG_E1_SEC_CODE, 0, "E1_SEC_CODE reset");
  rd_check(REG_E1_SEC_LEN, 0, "E1_SEC_LEN reset");
  rd_check(REG_E1_JUMP_LIMIT, 6, "E1_JUMP_LIMIT reset");
  check(e1_sec_code == 0 && e1_sec_len == 0 && e1_jump_limit == 6, "E1 globals at the ports after reset");

  // Loop gains by band. The L5 set is the loop specification's, named in the register package.
  rd_check(ch_reg(0, CH_LOOP_PLL), 32'h25FD_0E1C, "CH_LOOP_PLL reset, L1");
  rd_check(ch_reg(NUM_L1_CH - 1, CH_LOOP_FD), 32'h0042_0520, "CH_LOOP_FD reset, L1");
  rd_check(ch_reg(2, CH_LOOP_CTRL), 32'h0015_8000, "CH_LOOP_CTRL reset, L1");
  rd_check(ch_reg(NUM_L1_CH, CH_LOOP_PLL), CH_LOOP_PLL_RESET_L5, "CH_LOOP_PLL reset, L5");
  rd_check(ch_reg(NUM_CH - 1, CH_LOOP_FD), CH_LOOP_FD_RESET_L5, "CH_LOOP_FD reset, L5");
  rd_check(ch_reg(NUM_L1_CH, CH_LOOP_CTRL), CH_LOOP_CTRL_RESET_L5, "CH_LOOP_CTRL reset, L5");

  // Plain read and write, with the field reaching the unit
  wr(REG_FE_BASE + REG_FE_STRIDE + FE_CFG0, 32'hA5_01_7_3_2_1);
  rd_check(REG_FE_BASE + REG_FE_STRIDE + FE_CFG0, 32'hA501_7321, "FE_CFG0 L5");
  check(fe_cfg[BAND_L5].agc_manual == 8'hA5 && fe_cfg[BAND_L5].dc_shift == 4'h1
        && fe_cfg[BAND_L5].agc_win_log2 == 4'h2 && fe_cfg[BAND_L5].agc_en
        && fe_cfg[BAND_L5].agc_step == 3'h7, "FE_CFG0 fields at the port");
  wr(ch_reg(4, CH_CODE_RATE), 32'hDEAD_BEEF);
  rd_check(ch_reg(4, CH_CODE_RATE), 32'hDEAD_BEEF, "shadow word");

  // Errors: unmapped, read-only, partial strobes, absent channel
  rd(16'h0800, value, 2'b10);
  rd(16'h00FC, value, 2'b10);
  rd(ch_reg(NUM_CH, CH_TAP01), value, 2'b10);
  rd(ch_reg(0, 16'h004C), value, 2'b10);
  wr(REG_ID, 32'h1, 2'b10);
  wr(REG_SC_LO, 32'h1, 2'b10);
  wr(ring_reg(0, RING_WP), 32'h1, 2'b10);
  wr(ch_reg(0, CH_STATE), 32'h1, 2'b10);
  begin
    logic [1:0] resp;
    axil_write(REG_IRQ_MASK, 32'hFFFF, resp, 4'h3);
    check(resp == 2'b10, "partial strobes refused");
    rd_check(REG_IRQ_MASK, 0, "partial write changed nothing");
  end
  rd_check(REG_REFUSE, 0, "protocol errors set no cause");

  // Sticky status, mask and interrupt
  tmark_req = 1'b1;
  tick(6);
  tmark_req = 1'b0;
  rd(REG_STATUS, value);
  check(value[ST_TMARK], "TMARK status set");
  check(!irq, "no interrupt while masked");
  wr(REG_IRQ_MASK, 32'(1) << ST_TMARK);
  tick(2);
  check(irq, "interrupt with the bit unmasked");
  wr(REG_STATUS, 32'(1) << ST_TMARK);
  tick(2);
  check(!irq, "interrupt cleared by W1C");
  rd_check(REG_STATUS, 0, "STATUS after W1C");

  // SC latch
  @(negedge clk);
  sc_jump_val = 64'h0000_0012_3450_0000;
  sc_jump_req = 1'b1;
  @(negedge clk);
  sc_jump_req = 1'b0;
  rd(REG_SC_LO, value);
  check(value[31:20] == 12'h345, "SC_LO");
  rd_check(REG_SC_HI, 32'h12, "SC_HI latched by the SC_LO read");

  // Code memory window
  wr(REG_CMEM_ADDR, 32'd5);
  fork
    wr(REG_CMEM_DATA, 32'hCAFE_F00D);
    begin
      wait_for(cmem_we, 50, "code memory write");
      check(cmem_addr == 12'd5 && cmem_wdata == 32'hCAFE_F00D, "code memory write contents");
    end
  join
  rd_check(REG_CMEM_ADDR, 32'd6, "CMEM_ADDR increments");
  rd_check(REG_CMEM_DATA, 32'd0, "CMEM_DATA reads zero");
endtask

// Read and write of one register issued in the same cycle
task automatic same_cycle(input logic [15:0] addr, input logic [31:0] data,
                          output logic [31:0] read_value);
  logic [31:0] got;
  @(negedge clk);
  araddr = addr;
  arvalid = 1'b1;
  awaddr = addr;
  wdata = data;
  wstrb = 4'hF;
  awvalid = 1'b1;
  wvalid = 1'b1;
  rready = 1'b1;
  bready = 1'b1;
  fork
    begin
      do @(posedge clk); while (!arready);
      @(negedge clk) arvalid = 1'b0;
      do @(posedge clk); while (!rvalid);
      got = rdata;
    end
    begin
      do @(posedge clk); while (!awready);
      @(negedge clk);
      awvalid = 1'b0;
      wvalid = 1'b0;
      do @(posedge clk); while (!bvalid);
      check(bresp == 2'b00, "same-cycle write OKAY");
    end
  join
  @(negedge clk);
  rready = 1'b0;
  bready = 1'b0;
  read_value = got;
endtask

task automatic test_same_cycle();
  logic [31:0] value;

  // Last request served was a write (reset), so the read goes first
  wr(REG_IRQ_MASK, 32'h11);
  same_cycle(REG_IRQ_MASK, 32'h22, value);
  check(value == 32'h11, $sformatf("read first after a write: got 0x%0h", value));
  rd_check(REG_IRQ_MASK, 32'h22, "write landed");

  // Last request served was a read, so the write goes first
  same_cycle(REG_IRQ_MASK, 32'h33, value);
  check(value == 32'h33, $sformatf("write first after a read: got 0x%0h", value));

  // Same on a channel shadow word, which the register bus forwards
  wait_sweep();
  wr(ch_reg(1, CH_CARR_RATE), 32'h100);
  same_cycle(ch_reg(1, CH_CARR_RATE), 32'h200, value);
  check(value == 32'h100, $sformatf("shadow read first: got 0x%0h", value));
  rd(REG_ID, value);
  same_cycle(ch_reg(1, CH_CARR_RATE), 32'h300, value);
  check(value == 32'h300, $sformatf("shadow write first: got 0x%0h", value));
endtask

task automatic test_refusals();
  logic [31:0] value;
  wait_sweep();
  ring_setup(RING_ACQ, 32'h0001_0000, 4);

  // MARGIN: a start only 100 samples ahead
  wr(ch_reg(1, CH_START_LO), sc[31:0] + 32'd100);
  wr(ch_reg(1, CH_START_HI), sc[63:32]);
  expect_refusal(ch_reg(1, CH_CMD), 32'(1) << CH_CMD_START_BIT, REFUSE_W'(1) << RF_MARGIN, "MARGIN");

  // BAD_CMD: two command bits
  expect_refusal(ch_reg(1, CH_CMD), 32'h3, REFUSE_W'(1) << RF_BAD_CMD, "BAD_CMD two bits");

  // SPACING: early tap too close, late tap past a chip, multipath tap too far
  wr(ch_reg(2, CH_TAP23), 32'h0000_0005);
  expect_refusal(ch_reg(2, CH_CMD), 32'h1, REFUSE_W'(1) << RF_SPACING, "SPACING early");
  wr(ch_reg(2, CH_TAP23), 32'h0000_0380);
  expect_refusal(ch_reg(2, CH_CMD), 32'h1, REFUSE_W'(1) << RF_SPACING, "SPACING early sign");
  wr(ch_reg(2, CH_TAP23), 32'h0000_0080);
  wr(ch_reg(2, CH_TAP45), 32'h0380_02FF);
  expect_refusal(ch_reg(2, CH_CMD), 32'h1, REFUSE_W'(1) << RF_SPACING, "SPACING late");
  wr(ch_reg(2, CH_TAP45), 32'h0380_0080);
  expect_refusal(ch_reg(2, CH_CMD), 32'h1, REFUSE_W'(1) << RF_SPACING, "SPACING late sign");
  wr(ch_reg(2, CH_TAP45), 32'h02E0_0380);
  expect_refusal(ch_reg(2, CH_CMD), 32'h1, REFUSE_W'(1) << RF_SPACING, "SPACING multipath");
  wr(ch_reg(2, CH_TAP45), 32'h0380_0380);

  // CODE_LEN on a channel: zero and one past 10,230
  wr(ch_reg(2, CH_CODE_LEN), 32'h0000_0000);
  expect_refusal(ch_reg(2, CH_CMD), 32'h1, REFUSE_W'(1) << RF_CODE_LEN, "CODE_LEN zero");
  wr(ch_reg(2, CH_CODE_LEN), 32'd10231 << 16);
  expect_refusal(ch_reg(2, CH_CMD), 32'h1, REFUSE_W'(1) << RF_CODE_LEN, "CODE_LEN long");
  wr(ch_reg(2, CH_CODE_LEN), 32'd10230 << 16);
  wr(ch_reg(2, CH_CMD), 32'h1);
  wait_not_pending(2);

  // PENDING: hold the done back, then write again
  cmt_auto_done = 0;
  start_channel(0);
  expect_refusal(ch_reg(0, CH_TAP01), 32'h0080_0100, REFUSE_W'(1) << RF_PENDING, "PENDING shadow");
  expect_refusal(ch_reg(0, CH_CMD), 32'h2, REFUSE_W'(1) << RF_PENDING, "PENDING command");

  // HANDOFF: pending channel, L5 channel, absent channel, enabled channel
  job_ctrl_handoff(0);
  expect_refusal(REG_JOB_SUBMIT, 1, REFUSE_W'(1) << RF_HANDOFF, "HANDOFF pending");
  rd(REG_JOBQ_STATUS, value);
  check(value[3:0] == 0, "refused jobs take no entry");
  job_ctrl_handoff(4);
  expect_refusal(REG_JOB_SUBMIT, 1, REFUSE_W'(1) << RF_HANDOFF, "HANDOFF not L1");
  job_ctrl_handoff(9);
  expect_refusal(REG_JOB_SUBMIT, 1, REFUSE_W'(1) << RF_HANDOFF, "HANDOFF absent");

  // CANCEL is the one command taken while pending
  wr(ch_reg(0, CH_CMD), 32'(1) << CH_CMD_CANCEL_BIT);
  check(cmt_log[$].kind == CMT_DISABLE && cmt_log[$].ch == 0, "cancel sends a disable");
  manual_done(0);
  wait_not_pending(0);
  cmt_auto_done = 1;

  start_channel(1);
  wait_not_pending(1);
  check(ch_enabled[1], "channel 1 running");
  job_ctrl_handoff(1);
  expect_refusal(REG_JOB_SUBMIT, 1, REFUSE_W'(1) << RF_HANDOFF, "HANDOFF enabled");

  // BAD_CMD: start of an enabled channel
  wr(ch_reg(1, CH_START_LO), sc[31:0] + 32'd20000);
  wr(ch_reg(1, CH_START_HI), sc[63:32]);
  expect_refusal(ch_reg(1, CH_CMD), 32'(1) << CH_CMD_START_BIT, REFUSE_W'(1) << RF_BAD_CMD,
                 "BAD_CMD start while enabled");

  // HANDOFF: reserved by an earlier job, and RESERVED on a command
  job_ctrl_handoff(3);
  wr(REG_JOB_SUBMIT, 1);
  expect_refusal(REG_JOB_SUBMIT, 1, REFUSE_W'(1) << RF_HANDOFF, "HANDOFF reserved");
  expect_refusal(ch_reg(3, CH_CMD), 32'h1, REFUSE_W'(1) << RF_RESERVED, "RESERVED");
  wr(REG_JOB_CTRL, 32'h100);

  // NC, VERIFY and CODE_LEN on a job
  wr(REG_JOB_DWELL, 32'h0203_2300);
  expect_refusal(REG_JOB_SUBMIT, 1, REFUSE_W'(1) << RF_NC, "NC zero");
  wr(REG_JOB_DWELL, 32'h0203_2341);
  expect_refusal(REG_JOB_SUBMIT, 1, REFUSE_W'(1) << RF_NC, "NC 65");
  wr(REG_JOB_DWELL, 32'h0203_2340);
  wr(REG_JOB_SUBMIT, 1);
  wr(REG_JOB_DWELL, 32'h0203_320A);
  expect_refusal(REG_JOB_SUBMIT, 1, REFUSE_W'(1) << RF_VERIFY, "VERIFY B above A");
  wr(REG_JOB_DWELL, 32'h0203_200A);
  expect_refusal(REG_JOB_SUBMIT, 1, REFUSE_W'(1) << RF_VERIFY, "VERIFY A zero");
  wr(REG_JOB_DWELL, 32'h0503_230A);
  expect_refusal(REG_JOB_SUBMIT, 1, REFUSE_W'(1) << RF_VERIFY, "VERIFY five peaks");
  wr(REG_JOB_DWELL, 32'h0200_230A);
  expect_refusal(REG_JOB_SUBMIT, 1, REFUSE_W'(1) << RF_VERIFY, "VERIFY V zero");
  wr(REG_JOB_DWELL, 32'h0203_230A);
  wr(REG_JOB_CODE_LEN, 32'd1024 << 16);
  expect_refusal(REG_JOB_SUBMIT, 1, REFUSE_W'(1) << RF_CODE_LEN, "CODE_LEN job");
  wr(REG_JOB_CODE_LEN, 32'd1023 << 16);

  // Two causes at once
  wr(REG_JOB_DWELL, 32'h0203_3200);
  expect_refusal(REG_JOB_SUBMIT, 1, (REFUSE_W'(1) << RF_NC) | (REFUSE_W'(1) << RF_VERIFY), "NC and VERIFY");
  wr(REG_JOB_DWELL, 32'h0203_230A);

  // VMS: V of 21 and 31 refused, 20 taken, and a capture job ignores V
  wr(REG_JOB_DWELL, 32'h0215_230A);
  expect_refusal(REG_JOB_SUBMIT, 1, REFUSE_W'(1) << RF_VMS, "VMS 21");
  wr(REG_JOB_DWELL, 32'h021F_230A);
  expect_refusal(REG_JOB_SUBMIT, 1, REFUSE_W'(1) << RF_VMS, "VMS 31");
  wr(REG_JOB_DWELL, 32'h021F_320A);
  expect_refusal(REG_JOB_SUBMIT, 1, (REFUSE_W'(1) << RF_VMS) | (REFUSE_W'(1) << RF_VERIFY),
                 "VMS and VERIFY");
  wr(REG_JOB_DWELL, 32'h0214_230A);
  wr(REG_JOB_SUBMIT, 1);
  wr(REG_JOB_CTRL, 32'h101);
  wr(REG_JOB_DWELL, 32'h0215_230A);
  wr(REG_JOB_SUBMIT, 1);
  wr(REG_JOB_CTRL, 32'h100);
  wr(REG_JOB_DWELL, 32'h0203_230A);

  // QUEUE_FULL: the four jobs taken above fill the queue
  rd(REG_JOBQ_STATUS, value);
  check(value[JOBQ_STATUS_FULL_BIT] && value[3:0] == 4'd4, "queue full");
  expect_refusal(REG_JOB_SUBMIT, 1, REFUSE_W'(1) << RF_QUEUE_FULL, "QUEUE_FULL");

  // Seeds: no bit sync, wrong channels
  expect_refusal(REG_SEED_REQ, 32'h0000_0401, REFUSE_W'(1) << RF_BIT_SYNC, "BIT_SYNC");
  bit_sync[1] = 1'b1;
  expect_refusal(REG_SEED_REQ, 32'h0000_0404, REFUSE_W'(1) << RF_SEED_CH, "SEED_CH L1 as L5");
  expect_refusal(REG_SEED_REQ, 32'h0000_0504, REFUSE_W'(1) << RF_SEED_CH, "SEED_CH L5 as L1");
  expect_refusal(REG_SEED_REQ, 32'h0000_0601, REFUSE_W'(1) << RF_SEED_CH, "SEED_CH absent L5");
  wr(REG_SEED_BIAS, 32'h1234);
  wr(REG_SEED_REQ, 32'h0000_0401);
  check(seed_log.size() == 1 && seed_log[0].l1_ch == 1 && seed_log[0].l5_ch == 4
        && seed_log[0].code_bias == 32'h1234, "seed request issued");

  // Ring configuration
  expect_refusal(ring_reg(RING_ACQ, RING_ADDR), 32'h2000, REFUSE_W'(1) << RF_RING_CFG, "RING_CFG addr");
  expect_refusal(ring_reg(RING_MEAS, RING_SIZE), 0, REFUSE_W'(1) << RF_RING_CFG, "RING_CFG size 0");
  expect_refusal(ring_reg(RING_MEAS, RING_SIZE), 17, REFUSE_W'(1) << RF_RING_CFG, "RING_CFG size 17");
  wr(ring_reg(RING_MEAS, RING_SIZE), 16);
endtask

task automatic job_ctrl_handoff(input int ch);
  wr(REG_JOB_CTRL, 32'h100 | (32'(1) << JOB_CTRL_HANDOFF_EN_BIT)
                   | (32'(ch) << JOB_CTRL_HANDOFF_CH_LSB));
endtask

// A done from the tracking stand-in for the last commit it took for the channel
task automatic manual_done(input int ch);
  logic [GEN_W-1:0] gen;
  gen = '0;
  foreach (cmt_log[k]) if (cmt_log[k].ch == CH_W'(ch)) gen = cmt_log[k].gen;
  manual_done_gen(ch, gen);
endtask

task automatic manual_done_gen(input int ch, input logic [GEN_W-1:0] gen);
  @(negedge clk);
  force cmt_done_valid = 1'b1;
  force cmt_done_ch = CH_W'(ch);
  force cmt_done_gen = gen;
  @(negedge clk);
  release cmt_done_valid;
  release cmt_done_ch;
  release cmt_done_gen;
endtask

task automatic test_commit();
  logic [31:0] value;
  trk_cmt_t    last;
  int          lcfg_before;
  int          ccfg_before;
  int          reinit_before;
  wait_sweep();

  // Shadow contents
  wr(ch_reg(1, CH_TAP01), 32'h0070_00F0);
  wr(ch_reg(1, CH_TAP23), 32'h0000_0040);
  wr(ch_reg(1, CH_TAP45), 32'h0390_03C0);
  wr(ch_reg(1, CH_TAP6), 32'h0003_0310);
  wr(ch_reg(1, CH_CODE_POLY), 32'h0204_03A6);
  wr(ch_reg(1, CH_CODE_INIT), 32'h03FF_03FF);
  wr(ch_reg(1, CH_CODE_CTRL), 32'h0000_00AA);
  wr(ch_reg(1, CH_LOOP_PLL), 32'h0022_0011);
  wr(ch_reg(1, CH_LOOP_FD), 32'h0044_0033);
  wr(ch_reg(1, CH_LOOP_CTRL), 32'h0015_0055);
  wr(ch_reg(1, CH_CARR_RATE), 32'h1111_1111);
  wr(ch_reg(1, CH_CODE_RATE), 32'h2222_2222);
  wr(ch_reg(1, CH_CARR_PHASE), 32'h3333_3333);
  wr(ch_reg(1, CH_CODE_FRAC), 32'h4444_4444);

  // Configuration commit leaves the NCO alone
  lcfg_before = lcfg_count;
  ccfg_before = ccfg_count;
  reinit_before = reinit_count;
  cmt_done_delay = 200;
  wr(ch_reg(1, CH_CMD), 32'h1);
  last = cmt_log[$];
  check(last.kind == CMT_CFG && last.ch == 1 && last.gen == 1, "CFG commit kind and generation");
  check(last.cfg.tap_off[0] == 10'h0F0 && last.cfg.tap_off[1] == 10'h070
        && last.cfg.tap_off[2] == 10'h040 && last.cfg.tap_off[4] == 10'h3C0
        && last.cfg.tap_off[5] == 10'h390 && last.cfg.tap_off[6] == 10'h310
        && last.cfg.rec_corr && last.cfg.rec_meas && last.cfg.code_len == 14'd1023,
        "CFG commit fields");
  check(last.nco == '0 && last.start_sc == '0, "CFG commit carries no NCO");
  check(lcfg_count == lcfg_before + 1 && lcfg.pll_k1 == 16'h11 && lcfg.pll_k2 == 16'h22
        && lcfg.fll_k1 == 16'h33 && lcfg.dll_k1 == 16'h44 && lcfg.lock_thresh == 16'h55
        && lcfg.alpha_log2 == 4'h5 && lcfg.fll_en, "loop configuration written");
  check(ccfg_count == ccfg_before + 1 && ccfg_ch == 1 && ccfg.poly_a == 14'h3A6
        && ccfg.poly_b == 14'h204 && ccfg.stages_a == 4'hA && ccfg.stages_b == 4'hA
        && ccfg.code_len == 14'd1023, "code setup written to a disabled channel");
  check(reinit_count == reinit_before + 1 && reinit_keep_log[$]
        && reinit_log[$] == {7'd1, 4'd1, nco_set_t'('0)},
        "keep reinit with the configuration commit's generation");
  rd(ch_reg(1, CH_STATE), value);
  check(value[CH_STATE_PENDING_BIT] && value[CH_STATE_GEN_LSB+:4] == 4'd1, "pending after commit");
  wr(ch_reg(1, CH_CARR_RATE), 32'h5, 2'b10);
  wait_not_pending(1);

  // NCO commit carries the rates and phases and reinitializes the loop
  wr(ch_reg(1, CH_CMD), 32'h2);
  last = cmt_log[$];
  check(last.kind == CMT_NCO && last.gen == 2 && last.nco.carr_rate == 32'h1111_1111
        && last.nco.code_rate == 32'h2222_2222 && last.nco.carr_phase == 32'h3333_3333
        && last.nco.code_frac == 32'h4444_4444 && last.cfg == '0, "NCO commit fields");
  check(reinit_count == reinit_before + 2 && !reinit_keep_log[$]
        && reinit_log[$] == {7'd1, 4'd2, last.nco}, "reinit with the committed NCO");
  check(lcfg_count == lcfg_before + 1, "NCO commit leaves the loop configuration");
  wait_not_pending(1);

  // Start
  cmt_done_delay = 20;
  start_channel(1);
  last = cmt_log[$];
  check(last.kind == CMT_START && last.gen == 3, "START kind and generation");
  check(last.nco.carr_rate == 32'h1111_1111 && last.cfg.tap_off[2] == 10'h040, "START fields");
  wait_not_pending(1);
  check(ch_enabled[1], "channel enabled after start");

  check(reinit_count == reinit_before + 3 && !reinit_keep_log[$]
        && reinit_log[$] == {7'd1, 4'd3, last.nco}, "full reinit with the start");

  // Configuration commit on a running channel leaves gnl_code alone
  ccfg_before = ccfg_count;
  wr(ch_reg(1, CH_CMD), 32'h1);
  check(ccfg_count == ccfg_before, "no code write to an enabled channel");
  check(reinit_count == reinit_before + 4 && reinit_keep_log[$]
        && reinit_log[$] == {7'd1, 4'd4, nco_set_t'('0)}, "keep reinit on a running channel");
  wait_not_pending(1);

  // Cancel a pending NCO commit
  cmt_auto_done = 0;
  wr(ch_reg(1, CH_CMD), 32'h2);
  expect_refusal(ch_reg(1, CH_CMD), 32'h2, REFUSE_W'(1) << RF_PENDING, "second commit while pending");
  wr(ch_reg(1, CH_CMD), 32'(1) << CH_CMD_CANCEL_BIT);
  last = cmt_log[$];
  check(last.kind == CMT_DISABLE && last.gen == 4'd6, "cancel is a disable with a new generation");
  check(reinit_count == reinit_before + 6 && !reinit_keep_log[$]
        && reinit_log[$] == {7'd1, 4'd6, nco_set_t'('0)}, "full reinit with zero rates on a disable");
  rd(ch_reg(1, CH_STATE), value);
  check(value[CH_STATE_PENDING_BIT], "pending until the disable is done");
  manual_done(1);
  wait_not_pending(1);
  rd(ch_reg(1, CH_STATE), value);
  check(value[CH_STATE_GEN_LSB+:4] == 4'd6 && value[CH_STATE_KIND_LSB+:2] == 2'(CMT_DISABLE),
        "generation and last kind");

  // Loop start for an L5 channel with a stale generation is dropped
  begin
    start_req_t s;
    int         count_before;
    count_before = cmt_log.size();
    s = '0;
    s.ch = 4;
    s.gen = 4'd3;
    s.start_sc = 64'd123456;
    send_start(s);
    tick(30);
    check(cmt_log.size() == count_before, "stale L5 start dropped");
    s.gen = 4'd0;
    cmt_auto_done = 1;
    send_start(s);
    tick(60);
    check(cmt_log.size() == count_before + 1 && cmt_log[$].kind == CMT_START && cmt_log[$].ch == 4
          && cmt_log[$].gen == 4'd1 && cmt_log[$].start_sc == 64'd123456, "L5 start passed");
    check(lcfg_ch == 4 && lcfg == loop_words(CH_LOOP_PLL_RESET_L5, CH_LOOP_FD_RESET_L5,
                                              CH_LOOP_CTRL_RESET_L5), "L5 loop start at L5 reset gains");
  end

  // A host start of an L1 channel at its reset values carries the L1 gains
  lcfg_before = lcfg_count;
  start_channel(2);
  check(lcfg_count == lcfg_before + 1 && lcfg_ch == 2
        && lcfg == loop_words(32'h25FD_0E1C, 32'h0042_0520, 32'h0015_8000),
        "L1 start at L1 reset gains");
endtask

// Loop configuration from the three loop words of the register table
function automatic loop_cfg_t loop_words(input logic [31:0] pll, input logic [31:0] fd,
                                         input logic [31:0] ctrl);
  loop_cfg_t cfg;
  cfg = '0;
  cfg.pll_k1 = pll[15:0];
  cfg.pll_k2 = pll[31:16];
  cfg.fll_k1 = fd[15:0];
  cfg.dll_k1 = fd[31:16];
  cfg.lock_thresh = ctrl[15:0];
  cfg.alpha_log2 = ctrl[19:16];
  cfg.fll_en = ctrl[20];
  return cfg;
endfunction

task automatic test_queue_full();
  logic [31:0] value;
  acq_result_t r;
  wait_sweep();
  ring_setup(RING_ACQ, 32'h0002_0000, 4);
  for (int j = 0; j < JOB_DEPTH; j++) submit_job(j, 0, 0);
  rd(REG_JOBQ_STATUS, value);
  check(value[3:0] == 4'd4 && value[JOBQ_STATUS_FULL_BIT], "four jobs held");
  expect_refusal(REG_JOB_SUBMIT, 1, REFUSE_W'(1) << RF_QUEUE_FULL, "QUEUE_FULL");

  // One job ends, one entry frees
  run_jobs(1, 0);
  r = make_result(issued[0].index, issued[0].job.tag, 0, 3);
  send_result(r);
  tick(40);
  rd(REG_JOBQ_STATUS, value);
  check(value[3:0] == 4'd3 && !value[JOBQ_STATUS_FULL_BIT], "entry released by its record");
  submit_job(9, 0, 0);
endtask

// Lets gnl_time issue exactly count jobs; job_ready only changes on the falling edge
task automatic run_jobs(input int count, input int seed_base);
  int target;
  int n;
  target = issued.size() + count;
  n = 0;
  @(negedge clk);
  job_ready = 1;
  while (issued.size() < target && n < 1000) begin
    @(negedge clk);
    n++;
  end
  job_ready = 0;
  check(issued.size() == target, "jobs issued");
endtask

task automatic test_ring_error();
  logic [31:0] value;
  acq_result_t r[5];
  byte unsigned bytes[64];
  wait_sweep();
  ring_setup(RING_ACQ, 32'h0003_0000, 4);
  wr(REG_IRQ_MASK, 32'(1) << ST_ACQ_RING_ERR);
  err_on_burst = 1;
  hold_b = 1;

  for (int j = 0; j < 3; j++) submit_job(20 + j, 0, 0);
  run_jobs(3, 0);
  for (int j = 0; j < 3; j++) begin
    r[j] = make_result(issued[j].index, issued[j].job.tag, 0, 10 + j);
    send_result(r[j]);
  end
  tick(60);
  rd_check(ring_reg(RING_ACQ, RING_WP), 0, "no write pointer move before responses");
  hold_b = 0;
  tick(60);

  rd_check(ring_reg(RING_ACQ, RING_WP), 1, "write pointer stops at the failed record");
  rd(ring_reg(RING_ACQ, RING_STATUS), value);
  check(value[RING_STATUS_STOPPED_BIT], "ring stopped");
  rd_check(ring_reg(RING_ACQ, RING_ERRORS), 1, "one error");
  rd_check(ring_reg(RING_ACQ, RING_DROPS), 1, "record behind the error dropped");
  rd(REG_STATUS, value);
  check(value[ST_ACQ_RING_ERR] && value[ST_RING_DROP], "error and drop status");
  check(irq, "ring error interrupt");
  rd(REG_JOBQ_STATUS, value);
  check(value[3:0] == 0, "all three jobs ended");

  // A record for the stopped ring is dropped and its job still ends
  submit_job(30, 0, 0);
  run_jobs(1, 0);
  r[3] = make_result(issued[3].index, 30, 0, 13);
  send_result(r[3]);
  tick(20);
  rd_check(ring_reg(RING_ACQ, RING_DROPS), 2, "record to a stopped ring dropped");
  rd(REG_JOBQ_STATUS, value);
  check(value[3:0] == 0, "job ended on a stopped ring");
  check(aw_seen == 3, "no burst for a stopped ring");

  // Re-arm and write again into the failed slot
  wr(ring_reg(RING_ACQ, RING_CTRL), 32'h3);
  tick(4);
  rd(ring_reg(RING_ACQ, RING_STATUS), value);
  check(!value[RING_STATUS_STOPPED_BIT], "re-armed");
  rd_check(ring_reg(RING_ACQ, RING_DROPS), 0, "drops cleared by re-arm");
  rd_check(ring_reg(RING_ACQ, RING_ERRORS), 0, "errors cleared by re-arm");
  submit_job(31, 0, 0);
  run_jobs(1, 0);
  r[4] = make_result(issued[4].index, 31, 0, 14);
  send_result(r[4]);
  tick(60);
  rd_check(ring_reg(RING_ACQ, RING_WP), 2, "write pointer after re-arm");

  expect_acq(bytes, r[0], ACQ_NOT_FOUND, 0, 0);
  check_record(32'h0003_0000, bytes, "record 0");
  expect_acq(bytes, r[4], ACQ_NOT_FOUND, 0, 0);
  check_record(32'h0003_0040, bytes, "record in the re-armed slot");
endtask

task automatic test_ring_okay();
  acq_result_t r;
  logic [31:0] value;
  wait_sweep();
  ring_setup(RING_ACQ, 32'h0004_0000, 3);
  hold_b = 1;
  submit_job(40, 0, 0);
  run_jobs(1, 0);
  r = make_result(issued[0].index, 40, 0, 1);
  send_result(r);
  wait_for(m_bready, 200, "burst sent");
  tick(300);
  rd_check(ring_reg(RING_ACQ, RING_WP), 0, "write pointer holds while the response is out");
  rd(REG_STATUS, value);
  check(!value[ST_ACQ_REC], "no record status before OKAY");
  rd(ring_reg(RING_ACQ, RING_STATUS), value);
  check(value[RING_STATUS_INFLIGHT_LSB+:3] == 3'd1, "one burst in flight");
  hold_b = 0;
  tick(20);
  rd_check(ring_reg(RING_ACQ, RING_WP), 1, "write pointer after OKAY");
  rd(REG_STATUS, value);
  check(value[ST_ACQ_REC], "record status after OKAY");
endtask

// A record for every queue entry with every B response held: all four bursts
// go out and stay outstanding, and all land in order once the responses flow
task automatic test_ring_four();
  acq_result_t r[JOB_DEPTH];
  byte unsigned bytes[64];
  logic [31:0] value;
  wait_sweep();
  ring_setup(RING_ACQ, 32'h0006_0000, 3);
  hold_b = 1;
  for (int j = 0; j < JOB_DEPTH; j++) submit_job(60 + j, 0, 0);
  run_jobs(JOB_DEPTH, 0);
  for (int j = 0; j < JOB_DEPTH; j++) begin
    r[j] = make_result(issued[j].index, issued[j].job.tag, 0, 20 + j);
    send_result(r[j]);
  end
  tick(400);
  check(aw_seen == 4, "four bursts outstanding");
  rd(ring_reg(RING_ACQ, RING_STATUS), value);
  check(value[RING_STATUS_INFLIGHT_LSB+:3] == 3'd4, "four bursts in flight");
  rd_check(ring_reg(RING_ACQ, RING_WP), 0, "write pointer holds while the responses are out");
  hold_b = 0;
  tick(200);
  rd_check(ring_reg(RING_ACQ, RING_WP), JOB_DEPTH, "write pointer after the responses");
  rd(REG_JOBQ_STATUS, value);
  check(value[3:0] == 0, "every job ended");
  for (int j = 0; j < JOB_DEPTH; j++) begin
    expect_acq(bytes, r[j], ACQ_NOT_FOUND, 0, 0);
    check_record(32'h0006_0000 + 32'(64 * j), bytes, $sformatf("record %0d", j));
  end
endtask

// An error response stops the correlation ring, and after re-arm the next
// record is written into the failed slot
task automatic test_corr_stop();
  logic [31:0] value;
  corr_t c[2];
  byte unsigned bytes[64];
  wait_sweep();
  ring_setup(RING_CORR, 32'h000A_0000, 2);
  wr(ch_reg(1, CH_TAP6), 32'h0001_0300);
  wr(ch_reg(1, CH_CMD), 32'h1);
  wait_not_pending(1);
  err_on_burst = 0;
  for (int k = 0; k < 2; k++) begin
    c[k] = '0;
    c[k].dump.ch = 7'd1;
    c[k].dump.gen = 4'd1;
    c[k].dump.sc = 64'h0000_0002_0000_0000 + 64'(k * 40920);
    c[k].dump.ms_count = 32'(10 + k);
    c[k].dump.carr_phase = 32'h4000_0000 + 32'(k);
    for (int t = 0; t < 7; t++) begin
      c[k].dump.tap_i[t] = 24'(500 * t + k);
      c[k].dump.tap_q[t] = 24'(-700 * t - k);
    end
    c[k].locked = 1'b1;
    c[k].cn0 = 16'd4000 + 16'(k);
  end

  @(negedge clk);
  corr = c[0];
  corr_valid = 1'b1;
  @(negedge clk);
  corr_valid = 1'b0;
  tick(80);
  rd(ring_reg(RING_CORR, RING_STATUS), value);
  check(value[RING_STATUS_STOPPED_BIT], "correlation ring stopped");
  rd_check(ring_reg(RING_CORR, RING_ERRORS), 1, "one error");
  rd_check(ring_reg(RING_CORR, RING_WP), 0, "write pointer stops at the failed record");

  wr(ring_reg(RING_CORR, RING_CTRL), 32'h3);
  tick(4);
  rd(ring_reg(RING_CORR, RING_STATUS), value);
  check(!value[RING_STATUS_STOPPED_BIT], "correlation ring re-armed");
  @(negedge clk);
  corr = c[1];
  corr_valid = 1'b1;
  @(negedge clk);
  corr_valid = 1'b0;
  tick(80);
  rd_check(ring_reg(RING_CORR, RING_WP), 1, "write pointer after re-arm");
  expect_corr(bytes, c[1]);
  check_record(32'h000A_0000, bytes, "record in the re-armed slot");
endtask

// An error response stops the measurement ring, and after re-arm the record
// of the next epoch is written into the failed slot
task automatic test_meas_stop();
  logic [31:0] value;
  logic [63:0] pair;
  logic [63:0] epoch;
  meas_t       m;
  byte unsigned bytes[64];
  wait_sweep();
  ring_setup(RING_MEAS, 32'h000B_0000, 2);
  wr(REG_TIMEBASE, 32'(1) << TIMEBASE_REARM_BIT);
  pair = sc / 20 + 100;
  epoch = pair * 20;
  wr(REG_MEAS_PERIOD, 200);
  wr(REG_MEAS_NEXT_LO, pair[31:0]);
  wr(REG_MEAS_NEXT_HI, pair[63:32]);
  wr(REG_CTRL, 32'(1) << CTRL_MEAS_EN_BIT);
  err_on_burst = 0;

  for (int k = 0; k < 2; k++) begin
    wait_for(meas_arm, 100, "epoch armed");
    check(meas_sc == epoch + 64'(4000 * k), $sformatf("epoch SC %0d", meas_sc));
    while (sc < epoch + 64'(4000 * k) + 2) tick(1);
    m = '0;
    m.ch = CH_W'(1);
    m.gen = GEN_W'(3);
    m.code_chip = CHIP_W'(200 + k);
    m.code_frac = 32'h5000_0000 + 32'(k);
    m.carr_phase = 32'h2222_0000 + 32'(k);
    m.carr_cycles = 32'd50 + 32'(k);
    m.carr_rate = 32'h0123_4567 + 32'(k);
    m.code_rate = 32'h4000_0000 + 32'(k);
    m.ms_count = 32'd500 + 32'(k);
    @(negedge clk);
    meas = m;
    meas_valid = 1'b1;
    @(negedge clk);
    meas_valid = 1'b0;
    meas_done = 1'b1;
    @(negedge clk);
    meas_done = 1'b0;
    tick(100);
    if (k == 0) begin
      rd(ring_reg(RING_MEAS, RING_STATUS), value);
      check(value[RING_STATUS_STOPPED_BIT], "measurement ring stopped");
      rd_check(ring_reg(RING_MEAS, RING_ERRORS), 1, "one error");
      rd_check(ring_reg(RING_MEAS, RING_WP), 0, "write pointer stops at the failed record");
      wr(ring_reg(RING_MEAS, RING_CTRL), 32'h3);
      tick(4);
      rd(ring_reg(RING_MEAS, RING_STATUS), value);
      check(!value[RING_STATUS_STOPPED_BIT], "measurement ring re-armed");
    end
  end
  rd_check(ring_reg(RING_MEAS, RING_WP), 1, "write pointer after re-arm");
  expect_meas(bytes, m, epoch + 4000);
  check_record(32'h000B_0000, bytes, "record in the re-armed slot");
endtask

task automatic test_acq_full();
  acq_result_t r[2];
  byte unsigned bytes[64];
  int held;
  wait_sweep();
  ring_setup(RING_ACQ, 32'h0005_0000, 1);
  submit_job(50, 0, 0);
  submit_job(51, 0, 0);
  run_jobs(2, 0);
  r[0] = make_result(issued[0].index, 50, 0, 5);
  send_result(r[0]);
  tick(30);
  rd_check(ring_reg(RING_ACQ, RING_WP), 1, "first record written");

  // The ring holds one record, so the second result waits
  r[1] = make_result(issued[1].index, 51, 0, 6);
  @(negedge clk);
  res = r[1];
  res_valid = 1'b1;
  held = 0;
  repeat (500) begin
    @(posedge clk);
    if (!res_ready) held++;
  end
  check(held == 500, "engine held while the acquisition ring is full");
  fork
    begin
      do @(posedge clk); while (!res_ready);
      @(negedge clk);
      res_valid = 1'b0;
    end
  join_none
  wr(ring_reg(RING_ACQ, RING_RP), 1);
  tick(20);
  check(!res_valid, "result taken after the host read");
  tick(40);
  rd_check(ring_reg(RING_ACQ, RING_WP), 0, "second record wrapped");
  rd_check(ring_reg(RING_ACQ, RING_DROPS), 0, "nothing dropped");
  expect_acq(bytes, r[1], ACQ_NOT_FOUND, 0, 0);
  check_record(32'h0005_0040, bytes, "second record");
endtask

task automatic test_handoff();
  logic [31:0] value;
  acq_result_t r;
  byte unsigned bytes[64];
  int n;
  wait_sweep();
  ring_setup(RING_ACQ, 32'h0006_0000, 4);
  wr(REG_JOB_TIMING, 32'h0001_0001);
  wr(REG_JOB_CODE_POLY, 32'h0204_03A6);

  // Reservation at acceptance, visible to the very next command
  wr(REG_JOB_CTRL, 32'h200 | (32'(1) << JOB_CTRL_HANDOFF_EN_BIT) | (32'(2) << 16));
  wr(REG_JOB_TAG, 32'd60);
  wr(REG_JOB_SUBMIT, 1);
  expect_refusal(ch_reg(2, CH_CMD), 32'h2, REFUSE_W'(1) << RF_RESERVED, "commit to reserved channel");
  rd(ch_reg(2, CH_STATE), value);
  check(value[CH_STATE_RESERVED_BIT] && value[CH_STATE_JOB_LSB+:3] == 3'd0, "reserved by job 0");
  expect_refusal(REG_JOB_SUBMIT, 1, REFUSE_W'(1) << RF_HANDOFF, "second job on the channel");
  wr(ch_reg(2, CH_TAP01), 32'h0080_0100);

  // First attempt: verified, started, then the loop reports no lock
  run_jobs(1, 0);
  check(issued[0].attempt == 1 && !issued[0].force_capture, "first attempt");
  r = make_result(issued[0].index, 60, 1, 7);
  send_result(r);
  rd(REG_JOBQ_STATUS, value);
  check(value[3:0] == 1, "job held while waiting for confirmation");
  begin
    start_req_t s;
    s = '0;
    s.job = issued[0].index;
    s.ch = 2;
    s.start_sc = sc + 64'd8000;
    s.nco.carr_rate = 32'h77;
    send_start(s);
    tick(40);
    check(cmt_log[$].kind == CMT_START && cmt_log[$].ch == 2 && cmt_log[$].nco.carr_rate == 32'h77,
          "hand-off start passed to the datapath");
    check(ccfg.poly_a == 14'h3A6 && ccfg.poly_b == 14'h204 && ccfg_ch == 2,
          "hand-off code comes from the job");
  end
  tick(40);
  send_confirm(issued[0].index, 0);
  tick(10);
  check(cmt_log[$].kind == CMT_DISABLE && cmt_log[$].ch == 2, "false alarm disables the channel");

  // Second attempt after the penalty, with a forced capture
  n = 0;
  @(negedge clk);
  job_ready = 1;
  while (issued.size() < 2 && n < 400_000) begin
    @(negedge clk);
    n++;
  end
  job_ready = 0;
  check(issued.size() == 2 && issued[1].attempt == 2 && issued[1].force_capture,
        "re-issued with a forced capture");
  rd(ch_reg(2, CH_STATE), value);
  check(value[CH_STATE_RESERVED_BIT], "still reserved during retries");

  // No confirmation at all: the window expires and the attempts are used up
  r = make_result(issued[1].index, 60, 1, 8);
  r.attempt = 2;
  send_result(r);
  n = 0;
  do begin
    tick(1000);
    rd(ring_reg(RING_ACQ, RING_WP), value);
    n++;
  end while (value == 0 && n < 400);
  check(value == 1, "false alarm record written");
  expect_acq(bytes, r, ACQ_FALSE_ALARM, 1, 2);
  check_record(32'h0006_0000, bytes, "false alarm record");
  rd(ch_reg(2, CH_STATE), value);
  check(!value[CH_STATE_RESERVED_BIT], "reservation released with the record");

  // A second job locks on channel 3
  wr(REG_JOB_CTRL, 32'h100 | (32'(1) << JOB_CTRL_HANDOFF_EN_BIT) | (32'(3) << 16));
  wr(REG_JOB_TAG, 32'd61);
  wr(REG_JOB_SUBMIT, 1);
  run_jobs(1, 0);
  r = make_result(issued[2].index, 61, 1, 9);
  send_result(r);
  tick(20);
  send_confirm(issued[2].index, 1);
  tick(60);
  rd_check(ring_reg(RING_ACQ, RING_WP), 2, "acquired record written");
  expect_acq(bytes, r, ACQ_ACQUIRED, 1, 3);
  check_record(32'h0006_0040, bytes, "acquired record");
endtask

task automatic test_reset();
  logic [31:0] value;
  acq_result_t r;
  int beats;
  wait_sweep();
  ring_setup(RING_ACQ, 32'h0007_0000, 4);
  wr(REG_IRQ_MASK, 32'hFFFF);

  // Core reset with three beats of a burst sent
  submit_job(70, 0, 0);
  run_jobs(1, 0);
  r = make_result(issued[0].index, 70, 0, 2);
  fork
    send_result(r);
  join_none
  beats = 0;
  while (beats < 3) begin
    @(posedge clk);
    if (m_wvalid && m_wready) beats++;
  end
  @(negedge clk);
  rst_n = 1'b0;
  res_valid = 1'b0;
  disable fork;
  awvalid = 1'b1;
  wvalid = 1'b1;
  arvalid = 1'b1;
  awaddr = REG_IRQ_MASK;
  araddr = REG_ID;
  wdata = 32'h5;
  repeat (8) begin
    @(negedge clk);
    check(!awready && !wready && !arready && !bvalid && !rvalid, "no slave handshake in reset");
    check(!m_awvalid && !m_wvalid && !m_bready, "no master valid in reset");
    check(!cmt_valid && !job_valid && !irq, "no outputs in reset");
  end
  awvalid = 1'b0;
  wvalid = 1'b0;

  // A read waiting at reset release is taken in the first cycle
  @(negedge clk);
  rst_n = 1'b1;
  @(posedge clk);
  check(arready, "read accepted in the first cycle after reset");
  @(negedge clk);
  arvalid = 1'b0;
  rready = 1'b1;
  do @(posedge clk); while (!rvalid);
  check(rdata == 32'h474E_4C53 && rresp == 2'b00, "first read after reset");
  @(negedge clk);
  rready = 1'b0;

  // State is back at reset values
  rd_check(REG_IRQ_MASK, 0, "mask reset");
  rd_check(ring_reg(RING_ACQ, RING_CTRL), 0, "ring disabled by reset");
  rd_check(ring_reg(RING_ACQ, RING_WP), 0, "write pointer reset");
  rd_check(REG_JOBQ_STATUS, 0, "queue empty after reset");

  // A write waiting at reset release is taken in the first cycle
  @(negedge clk);
  rst_n = 1'b0;
  awaddr = REG_IRQ_MASK;
  wdata = 32'h9;
  wstrb = 4'hF;
  awvalid = 1'b1;
  wvalid = 1'b1;
  tick(4);
  @(negedge clk);
  rst_n = 1'b1;
  @(posedge clk);
  check(awready && wready, "write accepted in the first cycle after reset");
  @(negedge clk);
  awvalid = 1'b0;
  wvalid = 1'b0;
  bready = 1'b1;
  do @(posedge clk); while (!bvalid);
  check(bresp == 2'b00, "first write after reset");
  @(negedge clk);
  bready = 1'b0;
  rd_check(REG_IRQ_MASK, 32'h9, "first write landed");

  // The ring works again after the reset
  wait_sweep();
  ring_setup(RING_ACQ, 32'h0007_0000, 4);
  issued.delete();
  submit_job(71, 0, 0);
  run_jobs(1, 0);
  r = make_result(issued[0].index, 71, 0, 4);
  send_result(r);
  tick(60);
  rd_check(ring_reg(RING_ACQ, RING_WP), 1, "record after reset");
endtask

function automatic void expect_meas(ref byte unsigned bytes[64], input meas_t m,
                                    input logic [63:0] epoch);
  for (int b = 0; b < 64; b++) bytes[b] = 0;
  put(bytes, 0, 1, 64'h02);
  put(bytes, 1, 1, 64'(m.band));
  put(bytes, 2, 1, 64'(m.ch));
  put(bytes, 3, 1, 64'(m.gen) | (64'(m.sig) << 4));
  put(bytes, 4, 4, 64'(m.ms_count));
  put(bytes, 8, 8, epoch);
  put(bytes, 16, 2, 64'(m.code_chip));
  put(bytes, 18, 1, 64'(m.sec_chip) | (64'(m.sec_known) << 7));
  put(bytes, 20, 4, 64'(m.code_frac));
  put(bytes, 24, 4, 64'(m.carr_phase));
  put(bytes, 28, 4, 64'(m.carr_cycles));
  put(bytes, 32, 4, 64'(m.carr_rate));
  put(bytes, 36, 4, 64'(m.code_rate));
endfunction

function automatic void expect_corr(ref byte unsigned bytes[64], input corr_t c);
  for (int b = 0; b < 64; b++) bytes[b] = 0;
  put(bytes, 0, 1, 64'h03);
  put(bytes, 1, 1, 64'(c.dump.band) | (64'(c.dump.partial) << 1) | (64'(c.locked) << 2)
                   | (64'(c.dump.jump) << 3) | (64'(c.dump.jump_dir) << 4)
                   | (64'(c.dump.quarter) << 5));
  put(bytes, 2, 1, 64'(c.dump.ch));
  put(bytes, 3, 1, 64'(c.dump.gen) | (64'(c.dump.sig) << 4));
  put(bytes, 4, 4, 64'(c.dump.ms_count));
  put(bytes, 8, 8, c.dump.sc);
  put(bytes, 16, 4, 64'(c.dump.carr_phase));
  put(bytes, 20, 2, 64'(c.cn0));
  for (int k = 0; k < 7; k++) begin
    put(bytes, 22 + 6 * k, 3, 64'(c.dump.tap_i[k]));
    put(bytes, 25 + 6 * k, 3, 64'(c.dump.tap_q[k]));
  end
endfunction

task automatic test_meas();
  logic [31:0] value;
  logic [63:0] pair;
  logic [63:0] epoch;
  meas_t       m[3];
  byte unsigned bytes[64];
  wait_sweep();
  ring_setup(RING_MEAS, 32'h0008_0000, 4);
  wr(REG_TIMEBASE, 32'(1) << TIMEBASE_REARM_BIT);
  rd_check(REG_TIMEBASE, 1, "time base valid after re-arm");

  // PPS 300 samples ahead, 50 samples wide
  wr(REG_PPS_WIDTH, 50);
  wr(REG_PPS_NEXT_LO, sc[31:0] + 32'd300);
  wr(REG_PPS_NEXT_HI, sc[63:32]);
  wr(REG_CTRL, 32'(1) << CTRL_PPS_EN_BIT);
  wait_for(pps, 2000, "PPS edge");
  rd(REG_STATUS, value);
  check(value[ST_PPS], "PPS status");
  tick(3 * 50 + 10);
  check(!pps, "PPS width");

  // First epoch 100 pairs ahead, period 200 pairs
  pair = sc / 20 + 100;
  epoch = pair * 20;
  wr(REG_MEAS_PERIOD, 200);
  wr(REG_MEAS_NEXT_LO, pair[31:0]);
  wr(REG_MEAS_NEXT_HI, pair[63:32]);
  wr(REG_CTRL, 32'(1) << CTRL_MEAS_EN_BIT);
  wait_for(meas_arm, 100, "epoch armed");
  check(meas_sc == epoch, $sformatf("epoch SC %0d, expected %0d", meas_sc, epoch));
  rd_check(REG_MEAS_NEXT_LO, 32'(pair + 200), "MEAS_NEXT advanced");
  while (sc < epoch + 2) tick(1);
  for (int k = 0; k < 3; k++) begin
    m[k] = '0;
    m[k].ch = CH_W'(k + 1);
    m[k].gen = GEN_W'(k + 5);
    m[k].band = k[0];
    m[k].code_chip = CHIP_W'(100 * k + 7);
    m[k].code_frac = 32'hA000_0000 + 32'(k);
    m[k].carr_phase = 32'h1234_0000 + 32'(k);
    m[k].carr_cycles = 32'd77 + 32'(k);
    m[k].carr_rate = 32'h0BAD_F00D + 32'(k);
    m[k].code_rate = 32'h4000_0000 + 32'(k);
    m[k].ms_count = 32'd1000 + 32'(k);
    @(negedge clk);
    meas = m[k];
    meas_valid = 1'b1;
    @(negedge clk);
    meas_valid = 1'b0;
  end
  @(negedge clk);
  meas_done = 1'b1;
  @(negedge clk);
  meas_done = 1'b0;
  tick(200);
  check(!meas_arm || meas_sc == epoch + 4000, "arm dropped or moved to the next epoch");
  rd_check(ring_reg(RING_MEAS, RING_WP), 3, "three measurement records");
  for (int k = 0; k < 3; k++) begin
    expect_meas(bytes, m[k], epoch);
    check_record(32'h0008_0000 + 32'(64 * k), bytes, $sformatf("measurement record %0d", k));
  end
  rd(REG_STATUS, value);
  check(value[ST_MEAS_REC], "measurement status");

  // Hold the next epoch open past the one after it, which is skipped
  wait_for(meas_arm, 100, "second epoch armed");
  while (sc < epoch + 4000 + 4000 + 100) tick(50);
  rd(REG_MEAS_SKIPPED, value);
  check(value == 1, $sformatf("one epoch skipped, read %0d", value));
  rd(REG_STATUS, value);
  check(value[ST_MEAS_SKIP], "skip status");
  @(negedge clk);
  meas_done = 1'b1;
  @(negedge clk);
  meas_done = 1'b0;
  tick(50);
  rd_check(ring_reg(RING_MEAS, RING_WP), 3, "an empty epoch writes nothing");
endtask

// An abandoned epoch leaves nothing in the ring, counts as skipped, and the
// next epoch is recorded in full
task automatic test_abandon();
  logic  [31:0] value;
  logic  [63:0] pair;
  logic  [63:0] epoch;
  meas_t        m[2];
  byte unsigned bytes[64];
  wait_sweep();
  ring_setup(RING_MEAS, 32'h0008_0000, 4);
  wr(REG_TIMEBASE, 32'(1) << TIMEBASE_REARM_BIT);
  pair = sc / 20 + 100;
  epoch = pair * 20;
  wr(REG_MEAS_PERIOD, 200);
  wr(REG_MEAS_NEXT_LO, pair[31:0]);
  wr(REG_MEAS_NEXT_HI, pair[63:32]);
  wr(REG_CTRL, 32'(1) << CTRL_MEAS_EN_BIT);
  wait_for(meas_arm, 100, "epoch armed");
  for (int k = 0; k < 2; k++) begin
    m[k] = '0;
    m[k].ch = CH_W'(3 * k + 2);
    m[k].gen = GEN_W'(k + 9);
    m[k].band = k[0];
    m[k].code_chip = CHIP_W'(40 * k + 11);
    m[k].code_frac = 32'h5000_0000 + 32'(k);
    m[k].carr_phase = 32'h0777_0000 + 32'(k);
    m[k].carr_cycles = 32'd5 + 32'(k);
    m[k].carr_rate = 32'hFFFF_F000 + 32'(k);
    m[k].code_rate = 32'h4000_1000 + 32'(k);
    m[k].ms_count = 32'd300 + 32'(k);
  end

  // L1 writes its record, then the epoch ends abandoned
  while (sc < epoch + 2) tick(1);
  @(negedge clk);
  meas = m[0];
  meas_valid = 1'b1;
  @(negedge clk);
  meas_valid = 1'b0;
  rd(REG_MEAS_STATUS, value);
  check(value[MEAS_STATUS_COUNT_LSB+:MEAS_STATUS_COUNT_W] == 1, "one record latched");
  @(negedge clk);
  meas_done = 1'b1;
  meas_abandon = 1'b1;
  @(negedge clk);
  meas_done = 1'b0;
  meas_abandon = 1'b0;
  tick(200);
  rd_check(ring_reg(RING_MEAS, RING_WP), 0, "an abandoned epoch writes nothing");
  rd(REG_MEAS_SKIPPED, value);
  check(value == 1, $sformatf("abandoned epoch counted as skipped, read %0d", value));
  rd(REG_STATUS, value);
  check(value[ST_MEAS_SKIP], "skip status");
  check(!value[ST_MEAS_REC], "no measurement status");
  check(meas_arm && meas_sc == epoch + 4000, "next epoch armed");
  rd(REG_MEAS_STATUS, value);
  check(value[MEAS_STATUS_COUNT_LSB+:MEAS_STATUS_COUNT_W] == 0, "latch buffer emptied");

  // The next epoch completes with both records
  while (sc < epoch + 4000 + 2) tick(1);
  for (int k = 0; k < 2; k++) begin
    @(negedge clk);
    meas = m[k];
    meas_valid = 1'b1;
    @(negedge clk);
    meas_valid = 1'b0;
  end
  @(negedge clk);
  meas_done = 1'b1;
  @(negedge clk);
  meas_done = 1'b0;
  tick(200);
  rd_check(ring_reg(RING_MEAS, RING_WP), 2, "two measurement records");
  for (int k = 0; k < 2; k++) begin
    expect_meas(bytes, m[k], epoch + 4000);
    check_record(32'h0008_0000 + 32'(64 * k), bytes, $sformatf("measurement record %0d", k));
  end
  rd(REG_MEAS_SKIPPED, value);
  check(value == 1, $sformatf("no further epoch skipped, read %0d", value));
endtask

task automatic test_corr();
  logic [31:0] value;
  corr_t c[4];
  byte unsigned bytes[64];
  wait_sweep();
  ring_setup(RING_CORR, 32'h0009_0000, 1);
  wr(ch_reg(1, CH_TAP6), 32'h0001_0300);
  wr(ch_reg(1, CH_CMD), 32'h1);
  wait_not_pending(1);
  for (int k = 0; k < 4; k++) begin
    c[k] = '0;
    c[k].dump.ch = (k == 1) ? 7'd2 : 7'd1;
    c[k].dump.gen = 4'd1;
    c[k].dump.band = 1'b0;
    c[k].dump.partial = (k == 0);
    c[k].dump.sc = 64'h0000_0001_0000_0000 + 64'(k * 40920);
    c[k].dump.ms_count = 32'(k);
    c[k].dump.carr_phase = 32'h8000_0000 + 32'(k);
    for (int t = 0; t < 7; t++) begin
      c[k].dump.tap_i[t] = 24'(-1000 * t - k);
      c[k].dump.tap_q[t] = 24'(1000 * t + 3 * k);
    end
    c[k].locked = 1'b1;
    c[k].cn0 = 16'd4500 + 16'(k);
  end

  // Channel 2 has no correlation records, and the ring of two slots holds one
  for (int k = 0; k < 4; k++) begin
    @(negedge clk);
    corr = c[k];
    corr_valid = 1'b1;
    @(negedge clk);
    corr_valid = 1'b0;
    tick(30);
  end
  tick(50);
  rd_check(ring_reg(RING_CORR, RING_WP), 1, "one correlation record");
  rd_check(ring_reg(RING_CORR, RING_DROPS), 2, "full ring drops two");
  expect_corr(bytes, c[0]);
  check_record(32'h0009_0000, bytes, "correlation record");
  rd(REG_STATUS, value);
  check(value[ST_RING_DROP], "drop status");
endtask

// A start far ahead is cancelled, and a hand-off start is replaced by the
// false-alarm disable. The done of the replaced start must not clear pending.
task automatic test_cancel();
  logic [31:0] value;
  logic [GEN_W-1:0] start_gen;
  acq_result_t r;
  wait_sweep();
  cmt_auto_done = 0;

  // Host start 2^40 samples ahead, so gnl_trk keeps it pending
  wr(ch_reg(1, CH_START_LO), sc[31:0]);
  wr(ch_reg(1, CH_START_HI), sc[63:32] + 32'h100);
  wr(ch_reg(1, CH_CMD), 32'(1) << CH_CMD_START_BIT);
  check(cmt_log[$].kind == CMT_START && cmt_log[$].ch == 1, "far start sent");
  start_gen = cmt_log[$].gen;
  tick(50);
  rd(ch_reg(1, CH_STATE), value);
  check(value[CH_STATE_PENDING_BIT], "far start pending");
  expect_refusal(ch_reg(1, CH_CMD), 32'(1) << CH_CMD_DISABLE_BIT, REFUSE_W'(1) << RF_PENDING,
                 "plain disable refused while pending");

  // The cancel goes out as a disable with the next generation
  wr(ch_reg(1, CH_CMD), 32'(1) << CH_CMD_CANCEL_BIT);
  check(cmt_log[$].kind == CMT_DISABLE && cmt_log[$].ch == 1 && cmt_log[$].gen == start_gen + 1'b1,
        "cancel sends a disable with the next generation");
  rd(ch_reg(1, CH_STATE), value);
  check(value[CH_STATE_PENDING_BIT], "pending after the cancel");

  // A done for the replaced start leaves the channel pending and raises nothing
  wr(REG_STATUS, 32'(1) << ST_CMT_DONE);
  manual_done_gen(1, start_gen);
  tick(5);
  rd(ch_reg(1, CH_STATE), value);
  check(value[CH_STATE_PENDING_BIT], "a done for the replaced start keeps the channel pending");
  rd(REG_STATUS, value);
  check(!value[ST_CMT_DONE], "no CMT_DONE for the replaced start");
  expect_refusal(ch_reg(1, CH_CMD), 32'(1) << CH_CMD_COMMIT_NCO_BIT, REFUSE_W'(1) << RF_PENDING,
                 "still pending after the stale done");

  // The done of the disable clears it
  manual_done_gen(1, start_gen + 1'b1);
  tick(5);
  rd(ch_reg(1, CH_STATE), value);
  check(!value[CH_STATE_PENDING_BIT], "the disable's done clears pending");
  check(value[CH_STATE_GEN_LSB+:4] == 4'(start_gen + 1'b1)
        && value[CH_STATE_KIND_LSB+:2] == 2'(CMT_DISABLE), "generation and kind after cancel");
  rd(REG_STATUS, value);
  check(value[ST_CMT_DONE], "CMT_DONE for the disable");
  cmt_auto_done = 1;
  start_channel(1);
  check(cmt_log[$].kind == CMT_START && cmt_log[$].gen == start_gen + 2'd2, "channel free again");
  wait_not_pending(1);

  // Hand-off start far ahead on channel 2, then a false alarm
  cmt_auto_done = 0;
  wr(REG_JOB_TIMING, 32'h0064_0001);
  submit_job(70, 1, 2);
  run_jobs(1, 0);
  r = make_result(issued[$].index, 70, 1, 3);
  send_result(r);
  begin
    start_req_t s;
    s = '0;
    s.job = issued[$].index;
    s.ch = 2;
    s.start_sc = sc + 64'h100_0000_0000;
    send_start(s);
  end
  tick(40);
  check(cmt_log[$].kind == CMT_START && cmt_log[$].ch == 2, "hand-off start sent");
  start_gen = cmt_log[$].gen;
  send_confirm(issued[$].index, 0);
  tick(20);
  check(cmt_log[$].kind == CMT_DISABLE && cmt_log[$].ch == 2 && cmt_log[$].gen == start_gen + 1'b1,
        "false alarm sends a disable while the start is pending");
  manual_done_gen(2, start_gen);
  tick(5);
  rd(ch_reg(2, CH_STATE), value);
  check(value[CH_STATE_PENDING_BIT], "hand-off channel pending until the disable is done");
  manual_done_gen(2, start_gen + 1'b1);
  tick(5);
  rd(ch_reg(2, CH_STATE), value);
  check(!value[CH_STATE_PENDING_BIT], "hand-off channel free after the disable's done");
  cmt_auto_done = 1;
endtask

typedef struct {
  logic [15:0] addr;
  logic [31:0] mask;
} reg_mask_t;

// Read-write registers keep their field bits only
task automatic test_reserved();
  reg_mask_t regs[$];
  logic [31:0] value;
  wait_sweep();

  // Field masks typed from the register tables
  regs.push_back('{REG_CTRL, 32'h0000_0003});
  regs.push_back('{REG_IRQ_MASK, 32'h0001_FFFF});
  for (int band = 0; band < 2; band++) begin
    regs.push_back('{REG_FE_BASE + 16'(band) * REG_FE_STRIDE + FE_CFG0, 32'hFF01_7FFF});
    regs.push_back('{REG_FE_BASE + 16'(band) * REG_FE_STRIDE + FE_CFG1, 32'h00FF_FFFF});
    regs.push_back('{REG_IMIT_BASE + 16'(band) * REG_IMIT_STRIDE + IMIT_CFG0, 32'hFF0F_FF1F});
    regs.push_back('{REG_IMIT_BASE + 16'(band) * REG_IMIT_STRIDE + IMIT_CFG1, 32'h0000_01FF});
    regs.push_back('{REG_IMIT_BASE + 16'(band) * REG_IMIT_STRIDE + IMIT_NOTCH_INIT, 32'hFFFF_FFFF});
  end
  regs.push_back('{REG_DEC_L1_TRK, 32'hFF1F_FFFF});
  regs.push_back('{REG_DEC_L1_ACQ, 32'hFF1F_FFFF});
  regs.push_back('{REG_DEC_L5_TRK, 32'hFF1F_FFFF});
  regs.push_back('{REG_CMEM_ADDR, 32'h0000_0FFF});
  regs.push_back('{REG_JOB_CTRL, 32'h007F_0F1F});
  regs.push_back('{REG_JOB_TAG, 32'h0000_FFFF});
  regs.push_back('{REG_JOB_CODE_POLY, 32'h3FFF_3FFF});
  regs.push_back('{REG_JOB_CODE_INIT, 32'h3FFF_3FFF});
  regs.push_back('{REG_JOB_CODE_LEN, 32'h3FFF_3FFF});
  regs.push_back('{REG_JOB_CODE_CTRL, 32'h0FFF_03FF});
  regs.push_back('{REG_JOB_CENTRE_RATE, 32'hFFFF_FFFF});
  regs.push_back('{REG_JOB_BINS, 32'h7FFF_7FFF});
  regs.push_back('{REG_JOB_DWELL, 32'h071F_777F});
  regs.push_back('{REG_JOB_ALPHA, 32'h0000_FFFF});
  regs.push_back('{REG_JOB_TIMING, 32'hFFFF_FFFF});
  regs.push_back('{REG_E1_SEC_CODE, 32'hFFFF_FFFF});
  regs.push_back('{REG_E1_JUMP_LIMIT, 32'h0000_000F});
  regs.push_back('{ring_reg(1, RING_ADDR), 32'hFFFF_FFC0});
  regs.push_back('{ring_reg(1, RING_RP), 32'h0000_0001});
  for (int ch = 0; ch < NUM_CH; ch += 5) begin
    regs.push_back('{ch_reg(ch, CH_TAP01), 32'h03FF_03FF});
    regs.push_back('{ch_reg(ch, CH_TAP23), 32'h03FF_03FF});
    regs.push_back('{ch_reg(ch, CH_TAP45), 32'h03FF_03FF});
    regs.push_back('{ch_reg(ch, CH_TAP6), 32'h0003_03FF});
    regs.push_back('{ch_reg(ch, CH_CODE_POLY), 32'h3FFF_3FFF});
    regs.push_back('{ch_reg(ch, CH_CODE_INIT), 32'h3FFF_3FFF});
    regs.push_back('{ch_reg(ch, CH_CODE_LEN), 32'h3FFF_3FFF});
    regs.push_back('{ch_reg(ch, CH_CODE_CTRL), 32'h0FFF_0FFF});
    regs.push_back('{ch_reg(ch, CH_LOOP_PLL), 32'hFFFF_FFFF});
    regs.push_back('{ch_reg(ch, CH_LOOP_FD), 32'hFFFF_FFFF});
    regs.push_back('{ch_reg(ch, CH_LOOP_CTRL), 32'h001F_FFFF});
    regs.push_back('{ch_reg(ch, CH_CARR_RATE), 32'hFFFF_FFFF});
    regs.push_back('{ch_reg(ch, CH_START_HI), 32'hFFFF_FFFF});
  end

  // All ones keep the fields, reserved bits alone read as zero
  foreach (regs[k]) begin
    wr(regs[k].addr, 32'hFFFF_FFFF);
    rd_check(regs[k].addr, regs[k].mask, $sformatf("all ones at 0x%04h", regs[k].addr));
    wr(regs[k].addr, ~regs[k].mask);
    rd_check(regs[k].addr, 32'h0, $sformatf("reserved bits at 0x%04h", regs[k].addr));
  end

  // E1_SEC_LEN refuses a length above 32, so its field is filled with 32 only
  wr(REG_E1_SEC_LEN, 32'hFFFF_FFE0);
  rd_check(REG_E1_SEC_LEN, 32'h0000_0020, "E1_SEC_LEN keeps its field");
  wr(REG_E1_SEC_LEN, 32'hFFFF_FFC0);
  rd_check(REG_E1_SEC_LEN, 32'h0, "E1_SEC_LEN reserved bits");

  // Reserved bits never reach a field
  wr(REG_FE_BASE + FE_CFG0, 32'h00FE_8000);
  check(fe_cfg[BAND_L1] == '0, "FE_CFG0 reserved bits reach no field");
  wr(ch_reg(0, CH_TAP6), 32'hFFFC_FC00 | 32'h0000_0100);
  rd_check(ch_reg(0, CH_TAP6), 32'h0000_0100, "CH_TAP6 keeps tap 6 only");
endtask

// Code memory writes held while gnl_code's write buffer is full
int cmem_fill = 0;
int cmem_drain_gap = 0;

always @(posedge clk) begin
  if (cmem_drain_gap == 0) begin
    cmem_fill <= 0;
  end else begin
    cmem_fill <= cmem_fill + int'(cmem_we)
                 - ((cmem_fill > 0 && cycle % longint'(cmem_drain_gap) == 0) ? 1 : 0);
  end
end

task automatic test_cmem_hold();
  logic [31:0] value;
  logic [31:0] seen_data[$];
  logic [11:0] seen_addr[$];
  bit released = 0;
  wait_sweep();
  wr(REG_CMEM_ADDR, 32'd40);

  // Buffer full: the write, its response and a read behind it all wait
  @(negedge clk) cmem_ready = 1'b0;
  fork
    wr(REG_CMEM_DATA, 32'h1111_2222);
    begin
      tick(20);
      rd(REG_CMEM_ADDR, value);
      check(released, "read behind a held write returned early");
      check(value == 32'd41, $sformatf("read behind the held write: CMEM_ADDR %0d", value));
    end
    begin
      repeat (300) begin
        @(posedge clk);
        check(!cmem_we, "code memory written while the buffer is full");
        check(!bvalid, "write response while the buffer is full");
        check(!rvalid, "read served while a write is held");
      end
      @(negedge clk);
      released = 1;
      cmem_ready = 1'b1;
      wait_for(cmem_we, 10, "held code memory write");
      check(cmem_addr == 12'd40 && cmem_wdata == 32'h1111_2222, "held write contents");
    end
  join

  // A burst of twelve against a buffer of four that drains every 37 cycles
  cmem_drain_gap = 37;
  fork
    begin
      for (int w = 0; w < 12; w++) wr(REG_CMEM_DATA, 32'hC0DE_0000 + 32'(w));
    end
    begin
      while (seen_data.size() < 12) begin
        @(posedge clk);
        if (cmem_we) begin
          check(cmem_fill < 4, "write into a full buffer");
          seen_data.push_back(cmem_wdata);
          seen_addr.push_back(cmem_addr);
        end
      end
    end
    begin
      forever begin
        @(negedge clk);
        cmem_ready = cmem_fill < 4;
      end
    end
  join_any
  disable fork;
  @(negedge clk) cmem_ready = 1'b1;
  cmem_drain_gap = 0;
  for (int w = 0; w < 12; w++) begin
    check(seen_data[w] == 32'hC0DE_0000 + 32'(w) && seen_addr[w] == 12'(41 + w),
          $sformatf("burst word %0d: 0x%08h at %0d", w, seen_data[w], seen_addr[w]));
  end
  rd_check(REG_CMEM_ADDR, 32'd53, "CMEM_ADDR after the burst");
endtask

// Confirmation and penalty waits with the samples stopped
task automatic wait_record(input int count, input int limit, input string what);
  logic [31:0] value;
  int n = 0;
  do begin
    tick(500);
    rd(ring_reg(RING_ACQ, RING_WP), value);
    n += 500;
  end while (int'(value) < count && n < limit);
  check(int'(value) == count, $sformatf("%s: RING_WP %0d, expected %0d", what, value, count));
endtask

task automatic submit_ho(input int tag, input int ch, input int attempts);
  wr(REG_JOB_CTRL, (32'(attempts) << JOB_CTRL_ATTEMPTS_LSB)
                   | (32'(1) << JOB_CTRL_HANDOFF_EN_BIT) | (32'(ch) << JOB_CTRL_HANDOFF_CH_LSB));
  wr(REG_JOB_TAG, 32'(tag));
  wr(REG_JOB_SUBMIT, 1);
endtask

function automatic int disables(input int ch);
  int count = 0;
  foreach (cmt_log[i]) if (cmt_log[i].kind == CMT_DISABLE && cmt_log[i].ch == CH_W'(ch)) count++;
  return count;
endfunction

task automatic wait_core_tick(input int index, input int left);
  do @(negedge clk);
  while (!(dut.u_jobq.core_tick && int'(dut.u_jobq.wait_r[index]) == left));
endtask

task automatic test_wait_bound();
  logic [31:0] value;
  acq_result_t r;
  byte unsigned bytes[64];
  longint t0;
  longint elapsed;
  int idx;
  int jobs;
  // A 1 ms window of samples every third cycle lasts 122,760 cycles, within two core ms
  check(2 * CORE_MS > 125_000 && CORE_MS < 122_760, "core millisecond out of the test's range");
  wait_sweep();
  ring_setup(RING_ACQ, 32'h0008_0000, 4);
  wr(REG_JOB_TIMING, 32'h0001_0001);

  // Confirmation wait, samples stopped: disable, timeout record, release
  submit_ho(80, 1, 2);
  run_jobs(1, 0);
  idx = issued[0].index;
  r = make_result(idx, 80, 1, 11);
  @(negedge clk) smp_stop = 1'b1;
  send_result(r);
  t0 = cycle;
  wait_record(1, 5 * CORE_MS, "confirmation timeout record");
  elapsed = cycle - t0;
  check(elapsed > 2 * CORE_MS && elapsed < 3 * CORE_MS + 2000,
        $sformatf("confirmation bound after %0d cycles", elapsed));
  expect_acq(bytes, r, ACQ_ABORT_TIMEOUT, 1, 1);
  check_record(32'h0008_0000, bytes, "confirmation timeout record");
  check(disables(1) == 1, "timed-out confirmation disables the channel once");
  rd(ch_reg(1, CH_STATE), value);
  check(!value[CH_STATE_RESERVED_BIT] && !value[CH_STATE_ENABLED_BIT],
        "channel released and disabled");
  rd(REG_JOBQ_STATUS, value);
  check(value[3:0] == 0, "entry freed");
  check(issued.size() == 1, "no retry after a timeout");

  // Penalty wait, samples stopped after the false alarm: no second disable
  @(negedge clk) smp_stop = 1'b0;
  submit_ho(81, 2, 2);
  run_jobs(1, 0);
  idx = issued[1].index;
  r = make_result(idx, 81, 1, 12);
  send_result(r);
  tick(20);
  send_confirm(JOB_W'(idx), 0);
  tick(30);
  check(disables(2) == 1, "false alarm disables channel 2");
  @(negedge clk) smp_stop = 1'b1;
  t0 = cycle;
  wait_record(2, 5 * CORE_MS, "penalty timeout record");
  elapsed = cycle - t0;
  check(elapsed > 2 * CORE_MS && elapsed < 3 * CORE_MS + 2000,
        $sformatf("penalty bound after %0d cycles", elapsed));
  expect_acq(bytes, r, ACQ_ABORT_TIMEOUT, 1, 2);
  check_record(32'h0008_0040, bytes, "penalty timeout record");
  check(disables(2) == 1, "a penalty timeout sends no second disable");
  check(issued.size() == 2, "no retry after a penalty timeout");
  rd(ch_reg(2, CH_STATE), value);
  check(!value[CH_STATE_RESERVED_BIT], "channel 2 released");

  // Samples running: the one-millisecond window ends before the bound
  @(negedge clk) smp_stop = 1'b0;
  submit_ho(82, 3, 1);
  run_jobs(1, 0);
  idx = issued[2].index;
  r = make_result(idx, 82, 1, 13);
  send_result(r);
  wait_record(3, 4 * CORE_MS, "false alarm record");
  expect_acq(bytes, r, ACQ_FALSE_ALARM, 1, 3);
  check_record(32'h0008_0080, bytes, "window ends first");

  // Window end and bound in one cycle: the window wins and the penalty follows
  submit_ho(83, 1, 2);
  run_jobs(1, 0);
  idx = issued[3].index;
  r = make_result(idx, 83, 1, 14);
  @(negedge clk) smp_stop = 1'b1;
  send_result(r);
  wait_core_tick(idx, 1);
  check(int'(dut.u_jobq.timer_r[idx]) == 1, "confirmation timer still running");
  force dut.ms_tick = 1'b1;
  @(negedge clk);
  release dut.ms_tick;
  check(int'(dut.u_jobq.wait_r[idx]) == 0 && int'(dut.u_jobq.timer_r[idx]) == 0,
        "window end and bound in one cycle");
  tick(30);
  check(disables(1) == 2, "the window's false alarm disables channel 1");
  t0 = cycle;
  wait_record(4, 5 * CORE_MS, "timeout record after the penalty");
  elapsed = cycle - t0;
  check(elapsed > 2 * CORE_MS, $sformatf("record %0d cycles after the window, not at once", elapsed));
  check(issued.size() == 4, "the penalty wait timed out before a retry");
  expect_acq(bytes, r, ACQ_ABORT_TIMEOUT, 1, 1);
  check_record(32'h0008_00C0, bytes, "penalty after a same-cycle window end");

  // Lock and bound in one cycle: the lock wins
  submit_ho(84, 2, 2);
  run_jobs(1, 0);
  idx = issued[4].index;
  r = make_result(idx, 84, 1, 15);
  send_result(r);
  wait_core_tick(idx, 1);
  @(negedge clk);
  confirm.job = JOB_W'(idx);
  confirm.locked = 1'b1;
  confirm_valid = 1'b1;
  check(int'(dut.u_jobq.wait_r[idx]) == 0, "lock in the bound's cycle");
  @(negedge clk);
  confirm_valid = 1'b0;
  wait_record(5, 20_000, "acquired record");
  expect_acq(bytes, r, ACQ_ACQUIRED, 1, 2);
  check_record(32'h0008_0100, bytes, "lock wins over the bound");
  jobs = disables(2);
  check(jobs == 1, $sformatf("no disable for the locked channel (%0d in all)", jobs));
  @(negedge clk) smp_stop = 1'b0;
endtask

// Galileo E1 channels

function automatic logic [REFUSE_W-1:0] cause(input int unsigned bit_index);
  return REFUSE_W'(1) << bit_index;
endfunction

function automatic logic [31:0] tap_word(input int low, input int high);
  logic [9:0] low_bits;
  logic [9:0] high_bits;
  low_bits  = 10'(low);
  high_bits = 10'(high);
  return {6'd0, high_bits, 6'd0, low_bits};
endfunction

// Shadow of an E1 setup: signal type, early and late taps, code length, stored code
task automatic e1_shadow(input int ch, input int sig, input int early, input int late,
                         input int len);
  wr(ch_reg(ch, CH_TAP23), tap_word(early, 0));
  wr(ch_reg(ch, CH_TAP45), tap_word(late, -128));
  wr(ch_reg(ch, CH_CODE_LEN), 32'(len) << 16);
  wr(ch_reg(ch, CH_CODE_CTRL), (32'(sig) << 10) | (32'(1) << 9) | (32'(128 * ch) << 16));
endtask

task automatic start_at_margin(input int ch, input int ahead);
  wr(ch_reg(ch, CH_START_LO), sc[31:0] + 32'(ahead));
  wr(ch_reg(ch, CH_START_HI), sc[63:32]);
endtask

task automatic check_state_sig(input int ch, input int sig, input string what);
  logic [31:0] value;
  rd(ch_reg(ch, CH_STATE), value);
  check(value[17:16] == 2'(sig), $sformatf("%s: CH_STATE signal type %0d, expected %0d", what,
                                           value[17:16], sig));
endtask

task automatic test_e1_refusals();
  trk_cmt_t last;
  int       count;
  wait_sweep();

  // SIG_TYPE: type 3 with the C/A limits, which these taps and length meet
  e1_shadow(0, 3, 200, -200, 10000);
  expect_refusal(ch_reg(0, CH_CMD), 32'h1, cause(RF_SIG_TYPE), "SIG_TYPE type 3 commit");
  start_at_margin(0, 20000);
  expect_refusal(ch_reg(0, CH_CMD), 32'h4, cause(RF_SIG_TYPE), "SIG_TYPE type 3 start");

  // SIG_TYPE: E1 on an L5 channel, alone and with the E1 limits broken
  e1_shadow(4, 1, 26, -26, 4092);
  expect_refusal(ch_reg(4, CH_CMD), 32'h1, cause(RF_SIG_TYPE), "SIG_TYPE E1-B on L5");
  start_at_margin(4, 20000);
  expect_refusal(ch_reg(4, CH_CMD), 32'h4, cause(RF_SIG_TYPE), "SIG_TYPE E1-B start on L5");
  e1_shadow(4, 2, 128, -128, 1023);
  expect_refusal(ch_reg(4, CH_CMD), 32'h1,
                 cause(RF_SIG_TYPE) | cause(RF_SPACING) | cause(RF_CODE_LEN),
                 "SIG_TYPE E1-C on L5 with C/A taps and code");
  e1_shadow(4, 0, 128, -128, 1023);
  wr(ch_reg(4, CH_CMD), 32'h1);
  wait_not_pending(4);

  // SPACING on E1: early +13 to +85, late -85 to -13
  e1_shadow(1, 1, 86, -26, 4092);
  expect_refusal(ch_reg(1, CH_CMD), 32'h1, cause(RF_SPACING), "SPACING E1 early +86");
  e1_shadow(1, 1, 26, -86, 4092);
  expect_refusal(ch_reg(1, CH_CMD), 32'h1, cause(RF_SPACING), "SPACING E1 late -86");
  e1_shadow(1, 2, 12, -26, 4092);
  expect_refusal(ch_reg(1, CH_CMD), 32'h1, cause(RF_SPACING), "SPACING E1 early +12");
  e1_shadow(1, 2, 26, -12, 4092);
  expect_refusal(ch_reg(1, CH_CMD), 32'h1, cause(RF_SPACING), "SPACING E1 late -12");
  e1_shadow(1, 1, 128, -128, 4092);
  expect_refusal(ch_reg(1, CH_CMD), 32'h1, cause(RF_SPACING), "SPACING E1 at the reset taps");
  start_at_margin(1, 20000);
  expect_refusal(ch_reg(1, CH_CMD), 32'h4, cause(RF_SPACING), "SPACING E1 start at the reset taps");

  // The edges are accepted, and a commit to a never started channel carries C/A
  e1_shadow(1, 2, 85, -85, 4092);
  count = cmt_log.size();
  wr(ch_reg(1, CH_CMD), 32'h1);
  check(cmt_log.size() == count + 1, "E1 commit at +85 and -85 accepted");
  last = cmt_log[$];
  check(last.kind == CMT_CFG && last.cfg.sig == SIG_CA && last.cfg.code_len == 14'd4092
        && last.cfg.tap_off[2] == 10'(85) && last.cfg.tap_off[4] == 10'(-85),
        "commit carries the channel's own type, C/A before any start");
  wait_not_pending(1);
  e1_shadow(1, 1, 13, -13, 4092);
  wr(ch_reg(1, CH_CMD), 32'h1);
  wait_not_pending(1);

  // Monitor taps keep their plus or minus 256 on E1
  wr(ch_reg(1, CH_TAP01), tap_word(-256, 257));
  expect_refusal(ch_reg(1, CH_CMD), 32'h1, cause(RF_SPACING), "SPACING E1 tap 1 at +257");
  wr(ch_reg(1, CH_TAP01), tap_word(-256, 256));
  wr(ch_reg(1, CH_CMD), 32'h1);
  wait_not_pending(1);
  wr(ch_reg(1, CH_TAP01), 32'h0080_0100);

  // CODE_LEN on E1: exactly 4,092
  e1_shadow(1, 1, 26, -26, 4091);
  expect_refusal(ch_reg(1, CH_CMD), 32'h1, cause(RF_CODE_LEN), "CODE_LEN E1 4091");
  e1_shadow(1, 2, 26, -26, 4093);
  expect_refusal(ch_reg(1, CH_CMD), 32'h1, cause(RF_CODE_LEN), "CODE_LEN E1 4093");
  e1_shadow(1, 1, 26, -26, 1023);
  expect_refusal(ch_reg(1, CH_CMD), 32'h1, cause(RF_CODE_LEN), "CODE_LEN E1 1023");
  e1_shadow(1, 2, 26, -26, 10230);
  start_at_margin(1, 20000);
  expect_refusal(ch_reg(1, CH_CMD), 32'h4, cause(RF_CODE_LEN), "CODE_LEN E1 start 10230");

  // Several causes at once
  e1_shadow(1, 2, 100, -26, 1023);
  start_at_margin(1, 100);
  expect_refusal(ch_reg(1, CH_CMD), 32'h4, cause(RF_SPACING) | cause(RF_CODE_LEN) | cause(RF_MARGIN),
                 "SPACING, CODE_LEN and MARGIN on an E1 start");

  // Start as E1-B, then the type and length are fixed while enabled
  e1_shadow(0, 1, 26, -26, 4092);
  start_channel(0);
  last = cmt_log[$];
  check(last.kind == CMT_START && last.ch == 0 && last.cfg.sig == SIG_E1B
        && last.cfg.code_len == 14'd4092, "E1-B start carries its type and length");
  check(ccfg_ch == 0 && ccfg.use_mem && ccfg.code_len == 14'd4092 && ccfg.mem_base == 12'd0,
        "E1-B code setup from the shadow");
  wait_not_pending(0);
  check(ch_enabled[0], "channel 0 running");
  check_state_sig(0, 1, "E1-B start");
  e1_shadow(0, 1, 40, -40, 4092);
  count = cmt_log.size();
  wr(ch_reg(0, CH_CMD), 32'h1);
  check(cmt_log.size() == count + 1 && cmt_log[$].cfg.sig == SIG_E1B
        && cmt_log[$].cfg.tap_off[2] == 10'(40), "taps change on a running E1-B channel");
  wait_not_pending(0);
  e1_shadow(0, 2, 40, -40, 4092);
  expect_refusal(ch_reg(0, CH_CMD), 32'h1, cause(RF_SIG_FIXED), "SIG_FIXED E1-B to E1-C");
  e1_shadow(0, 0, 40, -40, 4092);
  expect_refusal(ch_reg(0, CH_CMD), 32'h1, cause(RF_SIG_FIXED), "SIG_FIXED E1-B to C/A");
  e1_shadow(0, 1, 40, -40, 4091);
  expect_refusal(ch_reg(0, CH_CMD), 32'h1, cause(RF_SIG_FIXED) | cause(RF_CODE_LEN),
                 "SIG_FIXED and CODE_LEN on a length change");
  e1_shadow(0, 3, 40, -40, 4092);
  expect_refusal(ch_reg(0, CH_CMD), 32'h1, cause(RF_SIG_FIXED) | cause(RF_SIG_TYPE),
                 "SIG_FIXED and SIG_TYPE on type 3");
  e1_shadow(0, 1, 40, -40, 4092);
  wr(ch_reg(0, CH_CMD), 32'h2);
  wait_not_pending(0);
  check_state_sig(0, 1, "NCO commit keeps the type");

  // SIG_FIXED holds for C/A channels too
  start_channel(2);
  check(cmt_log[$].cfg.sig == SIG_CA && cmt_log[$].cfg.code_len == 14'd1023, "C/A start");
  wait_not_pending(2);
  check_state_sig(2, 0, "C/A start");
  wr(ch_reg(2, CH_CODE_LEN), 32'd1000 << 16);
  expect_refusal(ch_reg(2, CH_CMD), 32'h1, cause(RF_SIG_FIXED), "SIG_FIXED C/A length change");
  wr(ch_reg(2, CH_CODE_LEN), 32'd1023 << 16);
  wr(ch_reg(2, CH_CMD), 32'h1);
  wait_not_pending(2);

  // On a disabled channel another type waits for the next start
  wr(ch_reg(0, CH_CMD), 32'(1) << CH_CMD_DISABLE_BIT);
  wait_not_pending(0);
  check(!ch_enabled[0], "channel 0 stopped");
  e1_shadow(0, 2, 26, -26, 4092);
  count = cmt_log.size();
  wr(ch_reg(0, CH_CMD), 32'h1);
  check(cmt_log.size() == count + 1 && cmt_log[$].kind == CMT_CFG && cmt_log[$].cfg.sig == SIG_E1B,
        "commit to a disabled channel keeps the last start's type");
  wait_not_pending(0);
  check_state_sig(0, 1, "type after a commit with another type");
  start_channel(0);
  check(cmt_log[$].cfg.sig == SIG_E1C, "E1-C start");
  wait_not_pending(0);
  check_state_sig(0, 2, "E1-C start");

  // SEED_CH: an L1 channel last started as E1, running or not
  bit_sync[0] = 1'b1;
  expect_refusal(REG_SEED_REQ, 32'h0000_0400, cause(RF_SEED_CH), "SEED_CH from E1-C");
  bit_sync[0] = 1'b0;
  expect_refusal(REG_SEED_REQ, 32'h0000_0400, cause(RF_SEED_CH) | cause(RF_BIT_SYNC),
                 "SEED_CH and BIT_SYNC from E1-C");
  bit_sync[0] = 1'b1;
  wr(ch_reg(0, CH_CMD), 32'(1) << CH_CMD_DISABLE_BIT);
  wait_not_pending(0);
  expect_refusal(REG_SEED_REQ, 32'h0000_0400, cause(RF_SEED_CH), "SEED_CH from a stopped E1 channel");
  e1_shadow(0, 0, 128, -128, 1023);
  start_channel(0);
  wait_not_pending(0);
  check_state_sig(0, 0, "C/A again");
  count = seed_log.size();
  wr(REG_SEED_REQ, 32'h0000_0400);
  check(seed_log.size() == count + 1 && seed_log[$].l1_ch == 0, "seed from the channel as C/A");
endtask

task automatic test_e1_sec_cfg();
  int count;
  wait_sweep();

  // Written freely while no E1-C channel runs, and seen at the ports
  wr(REG_E1_SEC_CODE, 32'h0134_5ACF);
  wr(REG_E1_SEC_LEN, 25);
  wr(REG_E1_JUMP_LIMIT, 9);
  rd_check(REG_E1_SEC_CODE, 32'h0134_5ACF, "E1_SEC_CODE");
  rd_check(REG_E1_SEC_LEN, 25, "E1_SEC_LEN");
  rd_check(REG_E1_JUMP_LIMIT, 9, "E1_JUMP_LIMIT");
  check(e1_sec_code == 32'h0134_5ACF && e1_sec_len == 6'd25 && e1_jump_limit == 4'd9,
        "E1 globals at the ports");

  // Length: 32 at most, reserved bits ignored
  wr(REG_E1_SEC_LEN, 32);
  expect_refusal(REG_E1_SEC_LEN, 33, cause(RF_SEC_CFG), "SEC_CFG length 33");
  expect_refusal(REG_E1_SEC_LEN, 63, cause(RF_SEC_CFG), "SEC_CFG length 63");
  rd_check(REG_E1_SEC_LEN, 32, "refused lengths leave the register");
  wr(REG_E1_SEC_LEN, 32'h40);
  rd_check(REG_E1_SEC_LEN, 0, "length bits only");
  wr(REG_E1_SEC_LEN, 25);

  // A running E1-B channel does not lock them
  e1_shadow(1, 1, 26, -26, 4092);
  start_channel(1);
  wait_not_pending(1);
  wr(REG_E1_SEC_CODE, 32'h00AB_CDEF);
  check(e1_sec_code == 32'h00AB_CDEF, "written while E1-B runs");

  // An E1-C start locks them from the moment it is pending
  cmt_auto_done = 0;
  e1_shadow(2, 2, 26, -26, 4092);
  start_channel(2);
  expect_refusal(REG_E1_SEC_CODE, 32'h1, cause(RF_SEC_CFG), "SEC_CFG code with an E1-C start pending");
  expect_refusal(REG_E1_SEC_LEN, 4, cause(RF_SEC_CFG), "SEC_CFG length with an E1-C start pending");
  expect_refusal(REG_E1_SEC_LEN, 40, cause(RF_SEC_CFG), "SEC_CFG pending and too long");
  wr(REG_E1_JUMP_LIMIT, 3);
  check(e1_jump_limit == 4'd3, "jump limit written while E1-C starts");

  // A cancelled E1-C start keeps them locked until the disable is done
  wr(ch_reg(2, CH_CMD), 32'(1) << CH_CMD_CANCEL_BIT);
  expect_refusal(REG_E1_SEC_CODE, 32'h2, cause(RF_SEC_CFG), "SEC_CFG with the cancel pending");
  manual_done(2);
  wait_not_pending(2);
  wr(REG_E1_SEC_LEN, 24);
  check(e1_sec_len == 6'd24, "written after the cancel is done");
  cmt_auto_done = 1;

  // And while the E1-C channel runs, until it is disabled
  start_channel(2);
  wait_not_pending(2);
  check(ch_enabled[2], "E1-C channel running");
  expect_refusal(REG_E1_SEC_CODE, 32'h3, cause(RF_SEC_CFG), "SEC_CFG code while E1-C runs");
  expect_refusal(REG_E1_SEC_LEN, 25, cause(RF_SEC_CFG), "SEC_CFG length while E1-C runs");
  check(e1_sec_code == 32'h00AB_CDEF && e1_sec_len == 6'd24, "refused writes change nothing");
  rd_check(REG_E1_SEC_CODE, 32'h00AB_CDEF, "E1_SEC_CODE kept");
  wr(REG_E1_JUMP_LIMIT, 0);
  check(e1_jump_limit == 4'd0, "jump limit written while E1-C runs");
  wr(ch_reg(2, CH_CMD), 32'(1) << CH_CMD_DISABLE_BIT);
  wait_not_pending(2);
  check(!ch_enabled[2], "E1-C channel stopped");
  count = cmt_log.size();
  wr(REG_E1_SEC_CODE, 32'h0000_0005);
  wr(REG_E1_SEC_LEN, 3);
  check(e1_sec_code == 32'h5 && e1_sec_len == 6'd3, "written after the disable");
  check(cmt_log.size() == count, "register writes send no commit");
endtask

// A hand-off always starts C/A with the job's code, and a seeded start is C/A
task automatic test_e1_handoff();
  logic [31:0] value;
  acq_result_t r;
  start_req_t  s;
  trk_cmt_t    last;
  wait_sweep();
  ring_setup(RING_ACQ, 32'h0006_0000, 4);
  wr(REG_JOB_TIMING, 32'h0001_0001);
  wr(REG_JOB_CODE_POLY, 32'h0204_03A6);

  e1_shadow(2, 2, 26, -26, 4092);
  submit_job(80, 1, 2);
  run_jobs(1, 0);
  r = make_result(issued[0].index, 80, 1, 5);
  send_result(r);
  s = '0;
  s.job = issued[0].index;
  s.ch = 2;
  s.start_sc = sc + 64'd8000;
  send_start(s);
  tick(40);
  last = cmt_log[$];
  check(last.kind == CMT_START && last.ch == 2, "hand-off start sent");
  check(last.cfg.sig == SIG_CA && last.cfg.code_len == 14'd1023,
        "hand-off start is C/A with the job's code length");
  check(last.cfg.tap_off[2] == 10'(26) && last.cfg.tap_off[4] == 10'(-26),
        "hand-off start takes the shadow's taps");
  check(ccfg_ch == 2 && !ccfg.use_mem && ccfg.poly_a == 14'h3A6 && ccfg.code_len == 14'd1023,
        "hand-off code from the job");
  wait_not_pending(2);
  check_state_sig(2, 0, "hand-off start");
  rd_check(ch_reg(2, CH_CODE_CTRL), (32'(2) << 10) | (32'(1) << 9) | (32'(256) << 16),
           "shadow keeps its E1 setup");
  send_confirm(issued[0].index, 1);
  tick(60);
  rd_check(ring_reg(RING_ACQ, RING_WP), 1, "acquired record written");

  // The C/A channel locks no secondary code and seeds an L5 channel
  wr(REG_E1_SEC_LEN, 25);
  check(e1_sec_len == 6'd25, "secondary code written while the hand-off channel runs");
  wr(ch_reg(4, CH_CODE_CTRL), 32'(1) << 10);
  bit_sync[2] = 1'b1;
  wr(REG_SEED_REQ, 32'h0000_0402);
  check(seed_log.size() == 1 && seed_log[0].l1_ch == 2 && seed_log[0].l5_ch == 4,
        "seed from the hand-off channel");
  s = '0;
  s.ch = 4;
  s.gen = seed_log[0].l5_gen;
  s.start_sc = sc + 64'd8000;
  send_start(s);
  tick(40);
  last = cmt_log[$];
  check(last.kind == CMT_START && last.ch == 4 && last.cfg.sig == SIG_CA,
        "seeded start is C/A whatever the shadow holds");
  wait_not_pending(4);
  check_state_sig(4, 0, "seeded start");
endtask

// CH_STAT_E1 and the E1 record fields
task automatic test_e1_status();
  logic [63:0] pair;
  logic [63:0] epoch;
  meas_t       m[3];
  corr_t       c[2];
  byte unsigned bytes[64];
  wait_sweep();

  stat_e1 = '0;
  stat_e1.jumps = 16'hBEEF;
  stat_e1.jump_dir = JUMP_LATE;
  stat_e1.sec_known = 1'b1;
  stat_e1.bump = 4'hA;
  stat_e1.sec_chip = 5'h13;
  rd_check(ch_reg(1, CH_STAT_E1), 32'h13A3_BEEF, "CH_STAT_E1 fields");
  stat_e1.jumps = 16'hFFFF;
  stat_e1.jump_dir = JUMP_EARLY;
  stat_e1.sec_known = 1'b0;
  stat_e1.bump = 4'hF;
  stat_e1.sec_chip = 5'h1F;
  rd_check(ch_reg(5, CH_STAT_E1), 32'h1FF0_FFFF, "CH_STAT_E1 second pattern");
  stat_e1 = '0;
  rd_check(ch_reg(0, CH_STAT_E1), 32'h0, "CH_STAT_E1 zero");
  wr(ch_reg(0, CH_STAT_E1), 32'h1, 2'b10);
  rd_check(REG_REFUSE, 0, "a write of the status word is no refusal");
  rd_check(ch_reg(0, CH_STAT_FLAGS), 32'h0064_0000, "status word before CH_STAT_E1 unchanged");

  // Measurement records of an E1-C, an E1-B and a C/A channel
  ring_setup(RING_MEAS, 32'h0008_0000, 4);
  wr(REG_TIMEBASE, 32'(1) << TIMEBASE_REARM_BIT);
  pair = sc / 20 + 100;
  epoch = pair * 20;
  wr(REG_MEAS_PERIOD, 200);
  wr(REG_MEAS_NEXT_LO, pair[31:0]);
  wr(REG_MEAS_NEXT_HI, pair[63:32]);
  wr(REG_CTRL, 32'(1) << CTRL_MEAS_EN_BIT);
  wait_for(meas_arm, 100, "epoch armed");
  while (sc < epoch + 2) tick(1);
  for (int k = 0; k < 3; k++) begin
    m[k] = '0;
    m[k].ch = CH_W'(k);
    m[k].gen = GEN_W'(k + 9);
    m[k].code_chip = CHIP_W'(4091 - k);
    m[k].code_frac = 32'hC000_0000 + 32'(k);
    m[k].ms_count = 32'd4000 + 32'(k);
    m[k].sig = (k == 0) ? SIG_E1C : (k == 1) ? SIG_E1B : SIG_CA;
    m[k].sec_known = (k == 0);
    m[k].sec_chip = (k == 0) ? 5'd24 : 5'd0;
    @(negedge clk);
    meas = m[k];
    meas_valid = 1'b1;
    @(negedge clk);
    meas_valid = 1'b0;
  end
  @(negedge clk);
  meas_done = 1'b1;
  @(negedge clk);
  meas_done = 1'b0;
  tick(200);
  rd_check(ring_reg(RING_MEAS, RING_WP), 3, "three measurement records");
  for (int k = 0; k < 3; k++) begin
    expect_meas(bytes, m[k], epoch);
    check_record(32'h0008_0000 + 32'(64 * k), bytes, $sformatf("E1 measurement record %0d", k));
  end
  check(bytes[3] == 8'h0B && bytes[18] == 8'h00, "C/A measurement record bytes 3 and 18");
  expect_meas(bytes, m[0], epoch);
  check(bytes[3] == 8'h29 && bytes[18] == 8'h98, "E1-C measurement record bytes 3 and 18");
  wr(REG_CTRL, 0);

  // Correlation records with a move and the quarter index
  ring_setup(RING_CORR, 32'h0009_0000, 4);
  wr(ch_reg(1, CH_TAP6), 32'h0001_0300);
  wr(ch_reg(1, CH_CMD), 32'h1);
  wait_not_pending(1);
  for (int k = 0; k < 2; k++) begin
    c[k] = '0;
    c[k].dump.ch = 7'd1;
    c[k].dump.gen = 4'd1;
    c[k].dump.sig = (k == 0) ? SIG_E1C : SIG_E1B;
    c[k].dump.quarter = (k == 0) ? 2'd3 : 2'd1;
    c[k].dump.jump = (k == 0);
    c[k].dump.jump_dir = (k == 0) ? JUMP_LATE : JUMP_EARLY;
    c[k].dump.sc = 64'h0000_0002_0000_0000 + 64'(k * 40920);
    c[k].dump.ms_count = 32'(k + 7);
    for (int t = 0; t < 7; t++) begin
      c[k].dump.tap_i[t] = 24'(500 * t - k);
      c[k].dump.tap_q[t] = 24'(-500 * t + k);
    end
    c[k].locked = (k == 1);
    c[k].cn0 = 16'd3500;
    @(negedge clk);
    corr = c[k];
    corr_valid = 1'b1;
    @(negedge clk);
    corr_valid = 1'b0;
    tick(40);
  end
  tick(50);
  rd_check(ring_reg(RING_CORR, RING_WP), 2, "two correlation records");
  for (int k = 0; k < 2; k++) begin
    expect_corr(bytes, c[k]);
    check_record(32'h0009_0000 + 32'(64 * k), bytes, $sformatf("E1 correlation record %0d", k));
  end
  expect_corr(bytes, c[0]);
  check(bytes[1] == 8'h78 && bytes[3] == 8'h21, "E1-C correlation record bytes 1 and 3");
  expect_corr(bytes, c[1]);
  check(bytes[1] == 8'h24 && bytes[3] == 8'h11, "E1-B correlation record bytes 1 and 3");
endtask

// Built with EN_MPMON = 0: no E1 channel at all
task automatic test_e1_l1only();
  wait_sweep();
  rd_check(REG_BUILD1, 32'h0104_03FF, "BUILD1 without the multipath taps");

  e1_shadow(0, 1, 26, -26, 4092);
  expect_refusal(ch_reg(0, CH_CMD), 32'h1, cause(RF_SIG_TYPE), "SIG_TYPE E1-B commit");
  start_at_margin(0, 20000);
  expect_refusal(ch_reg(0, CH_CMD), 32'h4, cause(RF_SIG_TYPE), "SIG_TYPE E1-B start");
  e1_shadow(0, 2, 26, -26, 4092);
  expect_refusal(ch_reg(0, CH_CMD), 32'h4, cause(RF_SIG_TYPE), "SIG_TYPE E1-C start");
  e1_shadow(0, 2, 128, -128, 4092);
  expect_refusal(ch_reg(0, CH_CMD), 32'h1, cause(RF_SIG_TYPE) | cause(RF_SPACING),
                 "SIG_TYPE and SPACING with the reset taps");
  e1_shadow(0, 1, 26, -26, 1023);
  expect_refusal(ch_reg(0, CH_CMD), 32'h1, cause(RF_SIG_TYPE) | cause(RF_CODE_LEN),
                 "SIG_TYPE and CODE_LEN");
  e1_shadow(0, 3, 26, -26, 1023);
  expect_refusal(ch_reg(0, CH_CMD), 32'h1, cause(RF_SIG_TYPE), "SIG_TYPE type 3");

  // The same taps on C/A are fine
  e1_shadow(0, 0, 26, -26, 1023);
  start_channel(0);
  check(cmt_log[$].kind == CMT_START && cmt_log[$].cfg.sig == SIG_CA, "C/A start");
  wait_not_pending(0);
  check_state_sig(0, 0, "C/A start");

  // The E1 registers are there, and nothing locks them
  rd_check(REG_E1_JUMP_LIMIT, 6, "E1_JUMP_LIMIT reset");
  wr(REG_E1_SEC_CODE, 32'h0000_FFFF);
  wr(REG_E1_SEC_LEN, 16);
  check(e1_sec_code == 32'h0000_FFFF && e1_sec_len == 6'd16, "E1 globals written");
endtask

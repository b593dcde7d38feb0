// Measurement epochs through gnl_trk and the latch buffer of gnl_time_base
`timescale 1ns / 1ps
module tb_sva_meas_epoch;
  import gnl_pkg::*;
  import gnl_reg_pkg::*;
  import gnl_trk_pkg::*;

  localparam int unsigned NUM_L1_CH = 2;
  localparam int unsigned NUM_L5_CH = 1;
  localparam int unsigned NUM_CH = NUM_L1_CH + NUM_L5_CH;
  localparam int unsigned CODE_LEN = 31;
  localparam int unsigned SAMPLES = 60000;
  localparam int unsigned MEAS_PERIOD_PAIRS = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Samples, one every third cycle, and the pairs they complete
  logic [SC_W-1:0]   sc;
  logic              smp_valid;
  logic              l1_valid;
  logic [SC_W-1:0]   l1_sc;
  logic              l5_valid;
  logic [SC_W-1:0]   l5_sc;
  logic [1:0]        smp_phase;
  logic [4:0]        burst_left;
  logic              burst_done;
  bit                refuse_epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sc        <= '0;
      smp_phase <= '0;
      smp_valid <= 1'b0;
      l1_valid  <= 1'b0;
      l5_valid  <= 1'b0;
      burst_left <= '0;
      burst_done <= 1'b0;
    end else begin
      smp_phase <= smp_phase == 2'd2 ? 2'd0 : smp_phase + 2'd1;
      smp_valid <= smp_phase == 2'd0;
      l1_valid  <= 1'b0;
      l5_valid  <= 1'b0;
      // With +refuse_epoch, extra L5 pairs fill the ring just before one
      // epoch pair, so that pair is refused
      if (burst_left != 0 && !(smp_phase == 2'd0 && sc % 4 == 2)) begin
        burst_left <= burst_left - 1;
        l5_valid   <= 1'b1;
        l5_sc      <= meas_sc + 1'b1;
      end
      if (refuse_epoch && !burst_done && meas_arm && sc > SC_W'(SAMPLES / 4)
          && smp_phase == 2'd0 && sc + 2 == meas_sc) begin
        burst_left <= 5'd14;
        burst_done <= 1'b1;
      end
      if (smp_phase == 2'd0) begin
        sc <= sc + 1'b1;
        // A pair lands with its second sample
        if (sc % 20 == 10) begin
          l1_valid <= 1'b1;
          l1_sc    <= sc - 10;
        end
        if (sc % 4 == 2) begin
          l5_valid <= 1'b1;
          l5_sc    <= sc - 2;
        end
      end
    end
  end

  // Register bus of the time base
  logic [15:0]     bus_addr;
  logic [31:0]     bus_wdata;
  logic            bus_write;
  logic            bus_req;
  logic            bus_ack;
  logic            bus_err;
  logic [31:0]     bus_rdata;
  logic            meas_en;
  logic            pps;
  logic [SC_W-1:0] sc_out;
  logic            ms_tick;
  logic            meas_arm;
  logic [SC_W-1:0] meas_sc;
  logic            mrec_valid;
  meas_t           mrec;
  logic [SC_W-1:0] mrec_sc;
  logic            mrec_ready;
  logic            evt_tmark;
  logic            evt_pps;
  logic            evt_meas_skip;
  logic            evt_meas_rec;

  // Tracking
  `include "tb_sva_trk_ports.svh"

  assign upd_valid = 1'b0;
  assign upd = '0;

  gnl_trk #(
      .NUM_L1_CH(NUM_L1_CH),
      .NUM_L5_CH(NUM_L5_CH),
      .EN_L5    (1'b1),
      .EN_MPMON (1'b0)
  ) u_trk (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_l1_pair_valid (l1_valid),
      .i_l1_pair       (pair_t'($urandom)),
      .i_l1_pair_sc    (l1_sc),
      .i_l5_pair_valid (l5_valid),
      .i_l5_pair       (pair_t'($urandom)),
      .i_l5_pair_sc    (l5_sc),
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
      .i_dump_ready    (1'b1),
      .i_meas_arm      (meas_arm),
      .i_meas_sc       (meas_sc),
      .o_meas_valid    (meas_valid),
      .o_meas          (meas),
      .o_meas_done     (meas_done),
      .o_meas_abandon  (meas_abandon),
      .o_overrun       (overrun),
      .o_late_upd      (late_upd),
      .o_dump_drop     (dump_drop),
      .o_ch_enabled    (ch_enabled),
      .i_sec_len       ('0)
  );

  gnl_time_base #(
      .NUM_CH(NUM_CH)
  ) u_base (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_bus_addr      (bus_addr),
      .i_bus_wdata     (bus_wdata),
      .i_bus_write     (bus_write),
      .i_req           (bus_req),
      .o_ack           (bus_ack),
      .o_err           (bus_err),
      .o_rdata         (bus_rdata),
      .i_meas_en       (meas_en),
      .i_pps_en        (1'b0),
      .i_smp_valid     (smp_valid),
      .i_sc            (sc),
      .i_smp_tmark     (1'b0),
      .i_sample_restart(1'b0),
      .o_pps           (pps),
      .o_sc            (sc_out),
      .o_ms_tick       (ms_tick),
      .o_meas_arm      (meas_arm),
      .o_meas_sc       (meas_sc),
      .i_meas_valid    (meas_valid),
      .i_meas          (meas),
      .i_meas_done     (meas_done),
      .i_meas_abandon  (meas_abandon),
      .o_mrec_valid    (mrec_valid),
      .o_mrec          (mrec),
      .o_mrec_sc       (mrec_sc),
      .i_mrec_ready    (mrec_ready),
      .o_evt_tmark     (evt_tmark),
      .o_evt_pps       (evt_pps),
      .o_evt_meas_skip (evt_meas_skip),
      .o_evt_meas_rec  (evt_meas_rec)
  );

  // Chip service and a record port that stalls at random
  logic [2:0] chip_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) chip_pipe <= '0;
    else chip_pipe <= {chip_pipe[1:0], chip_req.valid};
    chips <= 2'($urandom);
    mrec_ready <= $urandom_range(3) != 0;
  end

  assign chip_valid = chip_pipe[2];

  // Epoch bookkeeping: open from the arm to the completion, the epoch pair
  // of each band and whether o_overrun refused it, the channels that wrote
  // and the records in write order. An abandoned epoch forgets its records.
  localparam int unsigned MEAS_END_BOUND = (2 * RING_DEPTH + 1) * (NUM_CH + 12) + 16;

  logic              arm_q;
  logic              open_r;
  logic              done_seen;
  logic              done_q;
  logic              abandoned;
  logic [1:0]        landed;
  logic [1:0]        land_q;
  logic [1:0]        accepted;
  logic [1:0]        refused;
  int unsigned       wait_cycles;
  logic [NUM_CH-1:0] wrote;
  logic [NUM_CH-1:0] held;
  logic [NUM_CH-1:0] held_next;
  logic [NUM_CH-1:0] enabled_q;
  logic [1:0]        epoch_land;
  logic              arm_rise;
  logic [SC_W-1:0]   epoch_sc;
  meas_t             written[$];
  int unsigned       shown;
  int unsigned       epochs;
  int unsigned       records;
  int unsigned       partial_epochs;
  int unsigned       abandoned_epochs;
  int unsigned       dropped_records;
  int unsigned       kept_after_refusal;
  int unsigned       records_after_refusal;

  assign arm_rise = meas_arm && !arm_q;
  assign epoch_land[BAND_L1] = l1_valid && meas_arm && l1_sc == meas_sc;
  assign epoch_land[BAND_L5] = l5_valid && meas_arm && l5_sc == meas_sc;

  always_comb begin
    held_next = held & ch_enabled;
    if (epoch_land[BAND_L1]) held_next = (held_next & 3'b100) | (ch_enabled & 3'b011);
    if (epoch_land[BAND_L5]) held_next = (held_next & 3'b011) | (ch_enabled & 3'b100);
  end

  // The first refused L5 epoch pair
  bit epoch_refused = 1'b0;

  always_ff @(posedge clk) begin
    if (land_q[BAND_L5] && overrun[BAND_L5]) epoch_refused <= 1'b1;
  end

  logic shown_ok;

  always_comb begin
    shown_ok = 1'b1;
    if (mrec_valid) begin
      shown_ok = shown < written.size() && mrec == written[shown] && mrec_sc == epoch_sc;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_q <= 1'b0;
      open_r <= 1'b0;
      done_seen <= 1'b0;
      done_q <= 1'b0;
      abandoned <= 1'b0;
      landed <= '0;
      land_q <= '0;
      accepted <= '0;
      refused <= '0;
      wait_cycles <= 0;
      wrote <= '0;
      held <= '0;
      enabled_q <= '0;
      shown <= 0;
      epochs <= 0;
      records <= 0;
      partial_epochs <= 0;
      abandoned_epochs <= 0;
      dropped_records <= 0;
      kept_after_refusal <= 0;
      records_after_refusal <= 0;
    end else begin
      arm_q <= meas_arm;
      done_q <= meas_done;
      enabled_q <= ch_enabled;
      land_q <= epoch_land;
      if (arm_rise) begin
        open_r <= 1'b1;
        done_seen <= 1'b0;
        abandoned <= 1'b0;
        landed <= '0;
        accepted <= '0;
        refused <= '0;
        wait_cycles <= 0;
        wrote <= '0;
        held <= '0;
        epoch_sc <= meas_sc;
        written.delete();
        shown <= 0;
      end else begin
        if (meas_done) begin
          done_seen <= 1'b1;
          open_r <= 1'b0;
          epochs <= epochs + 1;
          if (ch_enabled != '0 && ch_enabled != '1) partial_epochs <= partial_epochs + 1;
          if (meas_abandon) abandoned_epochs <= abandoned_epochs + 1;
          else if (epoch_refused) kept_after_refusal <= kept_after_refusal + 1;
        end
        if (meas_done && meas_abandon) begin
          abandoned <= 1'b1;
          dropped_records <= dropped_records + written.size();
          written.delete();
        end else if (meas_valid) begin
          wrote[meas.ch[1:0]] <= 1'b1;
          written.push_back(meas);
        end
        landed <= landed | epoch_land;
        accepted <= accepted | (land_q & ~overrun);
        refused <= refused | (land_q & overrun);
        held <= held_next;
        if (landed == 2'b11 && !done_seen && !meas_done) wait_cycles <= wait_cycles + 1;
        if (mrec_valid && mrec_ready) begin
          shown <= shown + 1;
          records <= records + 1;
          if (epoch_refused) records_after_refusal <= records_after_refusal + 1;
        end
      end
    end
  end

  // gnl_trk writes only the armed epoch, once per channel, after its pair
  a_write_armed :
  assert property (@(posedge clk) disable iff (!rst_n) meas_valid |-> meas_arm && open_r && !meas_done);
  a_write_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) meas_valid |-> accepted[meas.band]);
  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) meas_valid |-> !wrote[meas.ch[1:0]]);
  a_write_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    meas_valid |-> ch_enabled[meas.ch[1:0]] || enabled_q[meas.ch[1:0]]);
  // Completion after both epoch pairs, abandoned exactly when one was refused,
  // and otherwise with every channel enabled at the epoch written
  a_done_landed :
  assert property (@(posedge clk) disable iff (!rst_n) meas_done |-> open_r && landed == 2'b11);
  a_abandon_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) meas_abandon |-> meas_done);
  a_abandon_refused :
  assert property (@(posedge clk) disable iff (!rst_n) meas_done |-> meas_abandon == (refused != '0));
  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    meas_done && !meas_abandon |-> (held & ~wrote) == '0);
  a_epoch_ends :
  assert property (@(posedge clk) disable iff (!rst_n) wait_cycles < MEAS_END_BOUND);
  // The buffer is shown only after completion, in write order, with the epoch SC
  a_shown_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) mrec_valid |-> !open_r && !abandoned);
  a_shown_record :
  assert property (@(posedge clk) disable iff (!rst_n) mrec_valid |-> shown_ok);
  a_all_shown :
  assert property (@(posedge clk) disable iff (!rst_n) arm_rise |-> shown == written.size());
  a_arm_held :
  assert property (@(posedge clk) disable iff (!rst_n) arm_q && open_r |-> meas_arm && meas_sc == epoch_sc);
  a_arm_drop :
  assert property (@(posedge clk) disable iff (!rst_n) done_q |-> !meas_arm);
  a_abandon_skip :
  assert property (@(posedge clk) disable iff (!rst_n) done_q && abandoned |-> evt_meas_skip && !evt_meas_rec);

  // Host: registers, then starts and disables at random
  task automatic bus_write_reg(input logic [15:0] addr, input logic [31:0] data);
    @(negedge clk);
    bus_req = 1'b1;
    bus_write = 1'b1;
    bus_addr = addr;
    bus_wdata = data;
    @(negedge clk);
    bus_req = 1'b0;
  endtask

  logic [NUM_CH-1:0]            pend;
  logic [NUM_CH-1:0][GEN_W-1:0] gen;

  always @(posedge clk) begin
    if (rst_n && cmt_done_valid && int'(cmt_done_ch) < NUM_CH && cmt_done_gen == gen[cmt_done_ch]) begin
      pend[cmt_done_ch] <= 1'b0;
    end
  end

  initial begin
    trk_cmt_t word;
    int unsigned c;
    bus_req = 1'b0;
    bus_write = 1'b0;
    bus_addr = '0;
    bus_wdata = '0;
    meas_en = 1'b0;
    cmt_valid = 1'b0;
    cmt = '0;
    pend = '0;
    gen = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    bus_write_reg(REG_TIMEBASE, 32'(1) << TIMEBASE_REARM_BIT);
    bus_write_reg(REG_MEAS_PERIOD, MEAS_PERIOD_PAIRS);
    bus_write_reg(REG_MEAS_NEXT_LO, 32'd5);
    bus_write_reg(REG_MEAS_NEXT_HI, 32'd0);
    @(negedge clk);
    meas_en = 1'b1;
    forever begin
      repeat ($urandom_range(10, 120)) @(posedge clk);
      c = $urandom_range(NUM_CH - 1);
      if (!pend[c]) begin
        word = '0;
        word.ch = CH_W'(c);
        word.gen = GEN_W'(gen[c] + 1'b1);
        word.cfg.code_len = CHIP_W'(CODE_LEN);
        word.nco.code_rate = 32'h4000_0000;
        if (ch_enabled[c]) begin
          word.kind = CMT_DISABLE;
        end else begin
          word.kind = CMT_START;
          // A start a few pairs ahead, sometimes on an epoch pair
          word.start_sc = SC_W'(((sc + 40) / 20 + $urandom_range(3)) * 20);
        end
        gen[c] = word.gen;
        pend[c] = 1'b1;
        send_commit(word);
      end
    end
  end

  initial begin
    refuse_epoch = $test$plusargs("refuse_epoch");
    wait (rst_n);
    wait (sc == SC_W'(SAMPLES));
    repeat (200) @(posedge clk);
    $display("%0d epochs, %0d with some channels enabled, %0d records shown", epochs, partial_epochs, records);
    if (refuse_epoch) begin
      // Epochs after the refused pair must still be measured
      $display("%0d epochs abandoned with %0d records dropped", abandoned_epochs, dropped_records);
      $display("%0d epochs completed and %0d records shown after the refused epoch pair",
               kept_after_refusal, records_after_refusal);
      if (!epoch_refused || abandoned_epochs == 0 || dropped_records == 0) begin
        $error("no epoch pair was refused, or its epoch dropped no record");
        $display("TEST FAILED");
      end else if (kept_after_refusal < 100 || records_after_refusal < 100) begin
        $error("measurement epochs stopped after a refused epoch pair");
        $display("TEST FAILED");
      end else begin
        $display("TEST PASSED");
      end
    end else if (epochs < 300 || partial_epochs < 50 || records < 300 || abandoned_epochs != 0) begin
      $error("too few epochs or records");
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  initial begin
    #(2 * 3 * SAMPLES + 20000);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule

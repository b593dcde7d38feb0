// Time base, PPS, time marks and measurement epochs. SC comes from the front
// end with every popped sample. We arm one epoch at a time in gnl_trk, collect
// the channels' latched state in a buffer, and hand the buffer to the record
// master only after gnl_trk reports the epoch complete. An epoch that comes up
// while the buffer still holds the previous one is skipped and counted, and so
// is an epoch that gnl_trk abandons, whose records are dropped from the buffer.
module gnl_time_base
  import gnl_pkg::*;
  import gnl_reg_pkg::*;
#(
    parameter int unsigned NUM_CH = 72
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // Register bus
    input  logic  [         15:0] i_bus_addr,
    input  logic  [         31:0] i_bus_wdata,
    input  logic                  i_bus_write,
    input  logic                  i_req,
    output logic                  o_ack,
    output logic                  o_err,
    output logic  [         31:0] o_rdata,
    output logic  [ REFUSE_W-1:0] o_refuse,
    input  logic                  i_meas_en,
    input  logic                  i_pps_en,
    // Samples
    input  logic                  i_smp_valid,
    input  logic  [     SC_W-1:0] i_sc,
    input  logic                  i_smp_tmark,
    input  logic                  i_sample_restart,
    output logic                  o_pps,
    output logic  [     SC_W-1:0] o_sc,
    output logic                  o_ms_tick,
    // Measurement epochs
    output logic                  o_meas_arm,
    output logic  [     SC_W-1:0] o_meas_sc,
    input  logic                  i_meas_valid,
    input  meas_t                 i_meas,
    input  logic                  i_meas_done,
    input  logic                  i_meas_abandon,
    output logic                  o_mrec_valid,
    output meas_t                 o_mrec,
    output logic  [     SC_W-1:0] o_mrec_sc,
    input  logic                  i_mrec_ready,
    // Events
    output logic                  o_evt_tmark,
    output logic                  o_evt_pps,
    output logic                  o_evt_meas_skip,
    output logic                  o_evt_meas_rec,
    // Galileo E1 globals
    input  logic                  i_sec_busy,
    output logic  [         31:0] o_e1_sec_code,
    output logic  [SEC_LEN_W-1:0] o_e1_sec_len,
    output logic  [   BUMP_W-1:0] o_e1_jump_limit
);

  localparam int unsigned BUF_AW = $clog2(NUM_CH + 1);
  localparam int unsigned MS_SAMPLES = CAPTURE_ALIGN;

  // Register access
  logic       wr;
  logic       rd;
  logic [7:0] offset;
  assign offset = i_bus_addr[7:0];
  assign wr = i_req && i_bus_write;
  assign rd = i_req && !i_bus_write;

  logic            valid_r;
  logic [    31:0] sc_hi_latch_r;
  logic [SC_W-1:0] tmark_r;
  logic [    31:0] tmark_hi_latch_r;
  logic [    31:0] pps_next_lo_stage_r;
  logic [SC_W-1:0] pps_next_r;
  logic [    31:0] pps_period_r;
  logic [    31:0] pps_width_r;
  logic [    31:0] pps_left_r;
  logic [    31:0] meas_next_lo_stage_r;
  logic [SC_W-1:0] meas_next_r;
  logic [    31:0] meas_period_r;
  logic [    31:0] meas_skipped_r;

  typedef enum logic [1:0] {
    M_IDLE,
    M_ARMED,
    M_DRAIN
  } meas_state_e;

  meas_state_e              mstate_r;
  logic        [BUF_AW-1:0] fill_r;
  logic        [BUF_AW-1:0] drain_r;

  logic        [      31:0] rdata;
  logic                     err;
  logic                     sec_refused;

  always_comb begin
    rdata = '0;
    err   = 1'b0;
    unique case (offset)
      REG_SC_LO[7:0]: begin
        rdata = i_sc[31:0];
        err   = i_bus_write;
      end
      REG_SC_HI[7:0]: begin
        rdata = sc_hi_latch_r;
        err   = i_bus_write;
      end
      REG_TIMEBASE[7:0]: rdata = 32'(valid_r);
      REG_PPS_NEXT_LO[7:0]: rdata = pps_next_r[31:0];
      REG_PPS_NEXT_HI[7:0]: rdata = pps_next_r[63:32];
      REG_PPS_PERIOD[7:0]: rdata = pps_period_r;
      REG_PPS_WIDTH[7:0]: rdata = pps_width_r;
      REG_TMARK_LO[7:0]: begin
        rdata = tmark_r[31:0];
        err   = i_bus_write;
      end
      REG_TMARK_HI[7:0]: begin
        rdata = tmark_hi_latch_r;
        err   = i_bus_write;
      end
      REG_MEAS_NEXT_LO[7:0]: rdata = meas_next_r[31:0];
      REG_MEAS_NEXT_HI[7:0]: rdata = meas_next_r[63:32];
      REG_MEAS_PERIOD[7:0]: rdata = meas_period_r;
      REG_MEAS_SKIPPED[7:0]: begin
        rdata = meas_skipped_r;
        err   = i_bus_write;
      end
      REG_MEAS_STATUS[7:0]: begin
        rdata[MEAS_STATUS_ARMED_BIT] = (mstate_r == M_ARMED);
        rdata[MEAS_STATUS_DRAIN_BIT] = (mstate_r == M_DRAIN);
        rdata[MEAS_STATUS_COUNT_LSB+:MEAS_STATUS_COUNT_W] = 8'(fill_r - drain_r);
        err = i_bus_write;
      end
      REG_E1_SEC_CODE[7:0]: rdata = o_e1_sec_code;
      REG_E1_SEC_LEN[7:0]: rdata = 32'(o_e1_sec_len);
      REG_E1_JUMP_LIMIT[7:0]: rdata = 32'(o_e1_jump_limit);
      default: err = 1'b1;
    endcase
    if (i_bus_addr[15:8] != 8'h00) err = 1'b1;
  end

  // Secondary code writes are refused while an E1-C channel can be using the code
  assign sec_refused = wr && !err && (offset == REG_E1_SEC_CODE[7:0] || offset == REG_E1_SEC_LEN[7:0])
      && (i_sec_busy || (offset == REG_E1_SEC_LEN[7:0]
      && 32'(i_bus_wdata[E1_SEC_LEN_LSB+:E1_SEC_LEN_W]) > E1_SEC_LEN_MAX));

  logic write_ok;
  assign write_ok = wr && !err && !sec_refused;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ack    <= 1'b0;
      o_err    <= 1'b0;
      o_rdata  <= '0;
      o_refuse <= '0;
    end else begin
      o_ack    <= i_req;
      o_err    <= err || sec_refused;
      o_rdata  <= (err || i_bus_write) ? '0 : rdata;
      o_refuse <= '0;
      o_refuse[RF_SEC_CFG] <= sec_refused;
    end
  end

  // Galileo E1 globals
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_e1_sec_code   <= '0;
      o_e1_sec_len    <= '0;
      o_e1_jump_limit <= BUMP_W'(E1_JUMP_LIMIT_RESET);
    end else if (write_ok) begin
      if (offset == REG_E1_SEC_CODE[7:0]) o_e1_sec_code <= i_bus_wdata;
      if (offset == REG_E1_SEC_LEN[7:0]) begin
        o_e1_sec_len <= i_bus_wdata[E1_SEC_LEN_LSB+:E1_SEC_LEN_W];
      end
      if (offset == REG_E1_JUMP_LIMIT[7:0]) begin
        o_e1_jump_limit <= i_bus_wdata[E1_JUMP_LIMIT_LSB+:E1_JUMP_LIMIT_W];
      end
    end
  end

  // SC, read latches and time marks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sc_hi_latch_r <= '0;
      tmark_r <= '0;
      tmark_hi_latch_r <= '0;
      o_evt_tmark <= 1'b0;
    end else begin
      if (rd && offset == REG_SC_LO[7:0]) sc_hi_latch_r <= i_sc[63:32];
      if (rd && offset == REG_TMARK_LO[7:0]) tmark_hi_latch_r <= tmark_r[63:32];
      o_evt_tmark <= i_smp_valid && i_smp_tmark;
      if (i_smp_valid && i_smp_tmark) tmark_r <= i_sc;
    end
  end

  assign o_sc = i_sc;

  // Time-base valid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (i_sample_restart) begin
      valid_r <= 1'b0;
    end else if (write_ok && offset == REG_TIMEBASE[7:0] && i_bus_wdata[TIMEBASE_REARM_BIT]) begin
      valid_r <= 1'b1;
    end
  end

  // Millisecond tick for the job timers, one per 40,920 samples
  logic [15:0] ms_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ms_count_r <= '0;
      o_ms_tick  <= 1'b0;
    end else begin
      o_ms_tick <= 1'b0;
      if (i_smp_valid) begin
        if (32'(ms_count_r) == MS_SAMPLES - 1) begin
          ms_count_r <= '0;
          o_ms_tick  <= 1'b1;
        end else begin
          ms_count_r <= ms_count_r + 16'd1;
        end
      end
    end
  end

  // PPS
  logic pps_hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pps_next_lo_stage_r <= '0;
      pps_next_r <= '0;
      pps_period_r <= PPS_PERIOD_RESET;
      pps_width_r <= PPS_WIDTH_RESET;
      pps_left_r <= '0;
      pps_hit_r <= 1'b0;
      o_pps <= 1'b0;
      o_evt_pps <= 1'b0;
    end else begin
      pps_hit_r <= i_smp_valid && i_pps_en && valid_r && (i_sc == pps_next_r);
      o_evt_pps <= 1'b0;

      if (pps_hit_r) begin
        pps_next_r <= pps_next_r + SC_W'(pps_period_r);
        pps_left_r <= pps_width_r;
        o_pps <= (pps_width_r != '0);
        o_evt_pps <= 1'b1;
      end else if (i_smp_valid && pps_left_r != '0) begin
        pps_left_r <= pps_left_r - 32'd1;
        if (pps_left_r == 32'd1) o_pps <= 1'b0;
      end

      if (write_ok) begin
        unique case (offset)
          REG_PPS_NEXT_LO[7:0]: pps_next_lo_stage_r <= i_bus_wdata;
          REG_PPS_NEXT_HI[7:0]: pps_next_r <= {i_bus_wdata, pps_next_lo_stage_r};
          REG_PPS_PERIOD[7:0]: pps_period_r <= i_bus_wdata;
          REG_PPS_WIDTH[7:0]: pps_width_r <= i_bus_wdata;
          default: ;
        endcase
      end
    end
  end

  // Measurement epochs. The epoch SC is kept registered one cycle behind the
  // pair count, so we make no decision in the cycle after the count moves.
  // SC is registered before the lead add, because the 64-bit carry chain does
  // not fit behind a port. The lead therefore compares an SC two cycles old.
  logic [SC_W-1:0] sc_r;
  logic [SC_W-1:0] next_sc_r;
  logic            next_stale_r;
  logic [SC_W-1:0] sc_lead_r;
  logic            meas_en_r;
  logic            too_late;
  logic            abandon;
  logic [     1:0] skip_count;
  logic [    32:0] skipped_sum;
  logic            advance;
  logic            arm;
  logic            enabled;

  assign enabled = i_meas_en && valid_r;
  assign too_late = enabled && !next_stale_r && (next_sc_r <= sc_lead_r);
  assign arm = (mstate_r == M_IDLE) && enabled && !next_stale_r && !too_late;
  assign advance = arm || too_late;
  assign abandon = (mstate_r == M_ARMED) && i_meas_done && i_meas_abandon;

  // A late epoch and an abandoned one can be counted in the same cycle
  assign skip_count = 2'(too_late) + 2'(abandon);
  assign skipped_sum = {1'b0, meas_skipped_r} + 33'(skip_count);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meas_next_lo_stage_r <= '0;
      meas_next_r <= '0;
      meas_period_r <= MEAS_PERIOD_RESET;
      meas_skipped_r <= '0;
      next_sc_r <= '0;
      next_stale_r <= 1'b1;
      sc_r <= '0;
      sc_lead_r <= '0;
      meas_en_r <= 1'b0;
      o_meas_arm <= 1'b0;
      o_meas_sc <= '0;
      o_evt_meas_skip <= 1'b0;
    end else begin
      next_sc_r <= (meas_next_r << 4) + (meas_next_r << 2);
      next_stale_r <= advance || (write_ok && offset == REG_MEAS_NEXT_HI[7:0]);
      sc_r <= i_sc;
      sc_lead_r <= sc_r + SC_W'(MEAS_LEAD);
      meas_en_r <= i_meas_en;
      if (arm) o_meas_arm <= 1'b1;
      else if (i_meas_done) o_meas_arm <= 1'b0;
      o_evt_meas_skip <= too_late || abandon;

      if (arm) o_meas_sc <= next_sc_r;

      if (i_meas_en && !meas_en_r) begin
        meas_skipped_r <= '0;
      end else begin
        meas_skipped_r <= skipped_sum[32] ? '1 : skipped_sum[31:0];
      end

      if (write_ok && offset == REG_MEAS_NEXT_HI[7:0]) begin
        meas_next_r <= {i_bus_wdata, meas_next_lo_stage_r};
      end else if (advance) begin
        meas_next_r <= meas_next_r + SC_W'(meas_period_r);
      end

      if (write_ok) begin
        if (offset == REG_MEAS_NEXT_LO[7:0]) meas_next_lo_stage_r <= i_bus_wdata;
        if (offset == REG_MEAS_PERIOD[7:0]) meas_period_r <= i_bus_wdata;
      end
    end
  end

  // Latch buffer. A record is written one cycle after it arrives, so each
  // input bit meets one flop at the port rather than every buffer word. gnl_trk
  // raises done at least one cycle after its last record, so the write lands
  // by the time the drain starts.
  logic  meas_valid_r;
  meas_t meas_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meas_valid_r <= 1'b0;
      meas_r <= '0;
    end else begin
      meas_valid_r <= i_meas_valid;
      if (i_meas_valid) meas_r <= i_meas;
    end
  end

  logic  buf_re;
  meas_t buf_rdata;
  logic  rd_pending_r;
  logic  out_valid_r;
  logic  drain_done;

  gnl_ram_1r1w #(
      .WIDTH($bits(meas_t)),
      .DEPTH(NUM_CH)
  ) u_latch_buf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (meas_valid_r),
      .i_waddr(fill_r[$clog2(NUM_CH)-1:0]),
      .i_wdata(meas_r),
      .i_re   (buf_re),
      .i_raddr(drain_r[$clog2(NUM_CH)-1:0]),
      .o_rdata(buf_rdata)
  );

  assign buf_re = (mstate_r == M_DRAIN) && !rd_pending_r && !out_valid_r && (drain_r != fill_r);
  assign drain_done = (mstate_r == M_DRAIN) && !rd_pending_r && !out_valid_r && (drain_r == fill_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mstate_r <= M_IDLE;
      fill_r <= '0;
      drain_r <= '0;
      rd_pending_r <= 1'b0;
      out_valid_r <= 1'b0;
      o_mrec <= '0;
      o_mrec_sc <= '0;
      o_evt_meas_rec <= 1'b0;
    end else begin
      o_evt_meas_rec <= 1'b0;
      if (meas_valid_r) fill_r <= fill_r + 1'b1;

      rd_pending_r <= buf_re;
      if (buf_re) drain_r <= drain_r + 1'b1;
      if (rd_pending_r) begin
        o_mrec <= buf_rdata;
        out_valid_r <= 1'b1;
      end else if (out_valid_r && i_mrec_ready) begin
        out_valid_r <= 1'b0;
      end

      unique case (mstate_r)
        M_IDLE: begin
          if (arm) mstate_r <= M_ARMED;
          fill_r  <= '0;
          drain_r <= '0;
        end
        M_ARMED: begin
          o_mrec_sc <= o_meas_sc;
          if (abandon) mstate_r <= M_IDLE;
          else if (i_meas_done) mstate_r <= M_DRAIN;
        end
        M_DRAIN: begin
          if (drain_done) begin
            mstate_r <= M_IDLE;
            o_evt_meas_rec <= (fill_r != '0);
          end
        end
        default: mstate_r <= M_IDLE;
      endcase
    end
  end

  assign o_mrec_valid = out_valid_r;

`ifndef SYNTHESIS
  // The latch buffer is written only for an armed epoch and never overfills
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_meas_valid |-> mstate_r == M_ARMED);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) meas_valid_r |-> mstate_r == M_ARMED);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_meas_valid |-> !i_meas_done);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fill_r) <= NUM_CH);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_mrec_valid && !i_mrec_ready |=> o_mrec_valid && $stable(
      o_mrec
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_meas_done |-> mstate_r == M_ARMED);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_meas_abandon |-> i_meas_done);
  // An abandoned epoch never reaches the record master
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   abandon |=> mstate_r == M_IDLE && !o_mrec_valid);
`endif

endmodule

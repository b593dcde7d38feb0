// Record master. Three sources (acquisition results, measurement epochs and
// correlation dumps) are formatted into 64-byte records and written as single
// 8-beat bursts into their rings, with up to four bursts waiting for their
// responses. A ring's write pointer moves only on an OKAY response, in order.
// An error response stops the ring until the host re-arms it, and everything
// meant for a stopped ring is counted and dropped, so no source ever waits on it.
module gnl_time_rec
  import gnl_pkg::*;
  import gnl_reg_pkg::*;
#(
    parameter int unsigned NUM_CH = 72
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Register bus
    input  logic        [         15:0] i_bus_addr,
    input  logic        [         31:0] i_bus_wdata,
    input  logic                        i_bus_write,
    input  logic                        i_req,
    output logic                        o_ack,
    output logic                        o_err,
    output logic        [         31:0] o_rdata,
    output logic        [ REFUSE_W-1:0] o_refuse,
    // Sources
    input  logic                        i_acq_valid,
    input  acq_result_t                 i_acq,
    input  logic                        i_acq_ho_en,
    input  logic        [     CH_W-1:0] i_acq_ho_ch,
    output logic                        o_acq_ready,
    input  logic                        i_meas_valid,
    input  meas_t                       i_meas,
    input  logic        [     SC_W-1:0] i_meas_sc,
    output logic                        o_meas_ready,
    input  logic                        i_corr_valid,
    input  corr_t                       i_corr,
    input  logic        [   NUM_CH-1:0] i_rec_corr,
    // AXI4 write master
    output logic        [          3:0] o_awid,
    output logic        [         31:0] o_awaddr,
    output logic        [          7:0] o_awlen,
    output logic        [          2:0] o_awsize,
    output logic        [          1:0] o_awburst,
    output logic        [          3:0] o_awcache,
    output logic        [          2:0] o_awprot,
    output logic                        o_awvalid,
    input  logic                        i_awready,
    output logic        [         63:0] o_wdata,
    output logic        [          7:0] o_wstrb,
    output logic                        o_wlast,
    output logic                        o_wvalid,
    input  logic                        i_wready,
    input  logic        [          3:0] i_bid,
    input  logic        [          1:0] i_bresp,
    input  logic                        i_bvalid,
    output logic                        o_bready,
    // Events
    output logic        [NUM_RINGS-1:0] o_evt_ring_err,
    output logic                        o_evt_drop,
    output logic                        o_evt_acq_rec
);

  localparam int unsigned MAX_BURSTS = 4;
  localparam int unsigned CORR_DEPTH = 4;
  localparam int unsigned PTR_W = RING_PTR_W;
  localparam int unsigned RING_SLOTS = 4;

  // Record layouts
  function automatic rec_t format_acq(input acq_result_t res, input logic ho_en,
                                      input logic [CH_W-1:0] ho_ch);
    rec_t rec;
    rec = '0;
    rec[8*0+:8] = REC_ACQ;
    rec[8*1+:8] = res.status;
    rec[8*2+:8] = {res.attempt, 1'b0, res.job};
    rec[8*3+:8] = {3'd0, res.peaks_verified, res.handoff, res.saturated};
    rec[8*4+:16] = res.tag;
    rec[8*6+:8] = {ho_en, ho_ch};
    rec[8*7+:8] = {2'd0, res.tests_passed, res.tests_run};
    rec[8*8+:64] = res.capture_sc;
    rec[8*16+:32] = res.floor;
    rec[8*20+:32] = res.threshold;
    rec[8*24+:32] = res.crossings;
    rec[8*28+:32] = res.cycles;
    for (int k = 0; k < MAX_PEAKS; k++) begin
      peak_t peak;
      peak = peak_t'(res.peaks[k]);
      rec[8*(32+8*k)+:32] = peak.value;
      rec[8*(36+8*k)+:16] = 16'(peak.bin);
      rec[8*(38+8*k)+:8] = 8'(peak.dopp);
    end
    return rec;
  endfunction

  function automatic rec_t format_meas(input meas_t meas, input logic [SC_W-1:0] sc);
    rec_t rec;
    rec = '0;
    rec[8*0+:8] = REC_MEAS;
    rec[8*1+:8] = {7'd0, meas.band};
    rec[8*2+:8] = 8'(meas.ch);
    rec[8*3+:8] = {2'd0, meas.sig, meas.gen};
    rec[8*4+:32] = meas.ms_count;
    rec[8*8+:64] = sc;
    rec[8*16+:16] = 16'(meas.code_chip);
    rec[8*18+:8] = {meas.sec_known, 2'd0, meas.sec_chip};
    rec[8*20+:32] = meas.code_frac;
    rec[8*24+:32] = meas.carr_phase;
    rec[8*28+:32] = meas.carr_cycles;
    rec[8*32+:32] = meas.carr_rate;
    rec[8*36+:32] = meas.code_rate;
    return rec;
  endfunction

  function automatic rec_t format_corr(input corr_t corr);
    rec_t rec;
    rec = '0;
    rec[8*0+:8] = REC_CORR;
    rec[8*1+:8] = {
      1'b0,
      corr.dump.quarter,
      corr.dump.jump_dir,
      corr.dump.jump,
      corr.locked,
      corr.dump.partial,
      corr.dump.band
    };
    rec[8*2+:8] = 8'(corr.dump.ch);
    rec[8*3+:8] = {2'd0, corr.dump.sig, corr.dump.gen};
    rec[8*4+:32] = corr.dump.ms_count;
    rec[8*8+:64] = corr.dump.sc;
    rec[8*16+:32] = corr.dump.carr_phase;
    rec[8*20+:16] = corr.cn0;
    for (int k = 0; k < NUM_TAPS; k++) begin
      rec[8*(22+6*k)+:24] = corr.dump.tap_i[k];
      rec[8*(25+6*k)+:24] = corr.dump.tap_q[k];
    end
    return rec;
  endfunction

  // Ring registers
  logic [NUM_RINGS-1:0][     31:0] base_r;
  logic [NUM_RINGS-1:0][      4:0] log2_r;
  logic [NUM_RINGS-1:0][PTR_W-1:0] wp_r;
  logic [NUM_RINGS-1:0][PTR_W-1:0] alloc_r;
  logic [NUM_RINGS-1:0][PTR_W-1:0] rp_r;
  logic [NUM_RINGS-1:0]            enable_r;
  logic [NUM_RINGS-1:0]            stopped_r;
  logic [NUM_RINGS-1:0]            arm_pend_r;
  logic [NUM_RINGS-1:0]            arm_reset_r;
  logic [NUM_RINGS-1:0][      2:0] inflight_r;
  logic [NUM_RINGS-1:0][     31:0] drops_r;
  logic [NUM_RINGS-1:0][     31:0] errors_r;

  logic [NUM_RINGS-1:0][PTR_W-1:0] mask;
  logic [NUM_RINGS-1:0]            full;
  logic [NUM_RINGS-1:0]            accepting;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      mask[r] = PTR_W'((32'd1 << log2_r[r]) - 32'd1);
      full[r] = (((alloc_r[r] + 1'b1) & mask[r]) == rp_r[r]);
      accepting[r] = enable_r[r] && !stopped_r[r] && !arm_pend_r[r];
    end
  end

  logic [(1 << CH_W)-1:0] rec_corr_all;
  logic                   corr_pop;
  assign rec_corr_all = (1 << CH_W)'(i_rec_corr);

  // Correlation input register. Each dump goes through one register before the
  // FIFO, so an input bit meets one flop rather than every FIFO entry and hold
  // repair at the port stays small. The record option is read on arrival.
  logic  corr_in_valid_r;
  corr_t corr_in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_in_valid_r <= 1'b0;
      corr_in_r <= '0;
    end else begin
      corr_in_valid_r <= i_corr_valid && rec_corr_all[i_corr.dump.ch];
      if (i_corr_valid) corr_in_r <= i_corr;
    end
  end

  // Correlation FIFO, filled without backpressure
  corr_t [CORR_DEPTH-1:0] cfifo_r;
  logic  [           1:0] cf_rd_r;
  logic  [           1:0] cf_wr_r;
  logic  [           2:0] cf_count_r;
  logic                   corr_take;
  logic                   corr_push;
  logic                   corr_overflow;

  assign corr_take = corr_in_valid_r;
  assign corr_overflow = corr_take && (cf_count_r == 3'(CORR_DEPTH)) && !corr_pop;
  assign corr_push = corr_take && !corr_overflow;

  // Source arbitration
  logic [2:0] src_valid;
  logic [2:0] src_drop;
  logic [2:0] src_eligible;
  logic [2:0] grant;
  logic [1:0] rr_r;
  logic       engine_free;
  logic [2:0] total_inflight;

  assign total_inflight = inflight_r[0] + inflight_r[1] + inflight_r[2];
  assign src_valid = {cf_count_r != '0, i_meas_valid, i_acq_valid};

  // Eligible sources widened to every ring number, so any index is in range
  logic [RING_SLOTS-1:0] eligible_all;

  assign eligible_all = RING_SLOTS'(src_eligible);

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      src_drop[r] = !accepting[r] || (full[r] && r != RING_ACQ);
      src_eligible[r] = src_valid[r] && (src_drop[r] || (!full[r] && engine_free));
    end

    grant = '0;
    for (int step = NUM_RINGS; step >= 1; step--) begin
      logic [2:0] slot;
      slot = 3'(rr_r) + 3'(step);
      if (slot >= 3'(NUM_RINGS)) slot = slot - 3'(NUM_RINGS);
      if (eligible_all[slot[1:0]]) grant = 3'(1 << slot);
    end
  end

  assign o_acq_ready = grant[RING_ACQ];
  assign o_meas_ready = grant[RING_MEAS];
  assign corr_pop = grant[RING_CORR];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfifo_r <= '0;
      cf_rd_r <= '0;
      cf_wr_r <= '0;
      cf_count_r <= '0;
    end else begin
      if (corr_push) begin
        cfifo_r[cf_wr_r] <= corr_in_r;
        cf_wr_r <= cf_wr_r + 2'd1;
      end
      if (corr_pop) cf_rd_r <= cf_rd_r + 2'd1;
      cf_count_r <= cf_count_r + 3'(corr_push) - 3'(corr_pop);
    end
  end

  // Burst engine
  logic             launch;
  logic [      1:0] launch_ring;
  logic             aw_pend_r;
  logic             w_active_r;
  logic [      2:0] beat_r;
  rec_t             data_r;
  logic [     31:0] awaddr_r;

  logic [     31:6] launch_base;
  logic [PTR_W-1:0] launch_alloc;
  logic             launch_drop;

  // The granted ring's fields, picked with constant indices
  always_comb begin
    launch_ring  = 2'd0;
    launch_base  = '0;
    launch_alloc = '0;
    launch_drop  = 1'b0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (grant[r]) begin
        launch_ring  = 2'(r);
        launch_base  = base_r[r][31:6];
        launch_alloc = alloc_r[r];
        launch_drop  = src_drop[r];
      end
    end
  end

  assign engine_free = !aw_pend_r && !w_active_r && (32'(total_inflight) < MAX_BURSTS);
  assign launch = (grant != '0) && !launch_drop;

  rec_t launch_data;
  always_comb begin
    unique case (launch_ring)
      2'd0: launch_data = format_acq(i_acq, i_acq_ho_en, i_acq_ho_ch);
      2'd1: launch_data = format_meas(i_meas, i_meas_sc);
      default: launch_data = format_corr(cfifo_r[cf_rd_r]);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_pend_r <= 1'b0;
      w_active_r <= 1'b0;
      beat_r <= '0;
      data_r <= '0;
      awaddr_r <= '0;
    end else begin
      if (launch) begin
        aw_pend_r <= 1'b1;
        w_active_r <= 1'b1;
        beat_r <= '0;
        data_r <= launch_data;
        awaddr_r <= {launch_base, 6'd0} + {10'd0, launch_alloc, 6'd0};
      end else begin
        if (aw_pend_r && i_awready) aw_pend_r <= 1'b0;
        if (w_active_r && i_wready) begin
          beat_r <= beat_r + 3'd1;
          if (beat_r == 3'd7) w_active_r <= 1'b0;
        end
      end
    end
  end

  assign o_awid = '0;
  assign o_awaddr = awaddr_r;
  assign o_awlen = 8'(REC_BEATS - 1);
  assign o_awsize = 3'd3;
  assign o_awburst = 2'b01;
  assign o_awcache = 4'b0011;
  assign o_awprot = '0;
  assign o_awvalid = i_rst_n && aw_pend_r;
  assign o_wdata = data_r[64*beat_r+:64];
  assign o_wstrb = '1;
  assign o_wlast = (beat_r == 3'd7);
  assign o_wvalid = i_rst_n && w_active_r;

  // Responses return in order on one ID
  logic [MAX_BURSTS-1:0][1:0] bq_r;
  logic [           1:0]      bq_rd_r;
  logic [           1:0]      bq_wr_r;
  logic [           1:0]      b_ring;
  logic                       b_fire;
  logic                       b_ok;

  assign o_bready = i_rst_n && (total_inflight != '0);
  assign b_fire = i_bvalid && o_bready;
  assign b_ring = bq_r[bq_rd_r];
  assign b_ok = (i_bresp == 2'b00) || (i_bresp == 2'b01);

  // Register access
  logic [         1:0] reg_ring;
  logic [         4:0] reg_off;
  logic                reg_bad;
  logic                wr_ok;
  logic [        31:0] rdata;
  logic                err;
  logic [REFUSE_W-1:0] refuse;

  assign reg_ring = i_bus_addr[6:5];
  assign reg_off  = i_bus_addr[4:0];
  assign reg_bad  = (i_bus_addr[15:8] != 8'h07) || (i_bus_addr[7:5] >= 3'(NUM_RINGS));

  always_comb begin
    rdata = '0;
    err = reg_bad;
    refuse = '0;
    // Ring registers are picked with constant indices, so no read passes the end
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (!reg_bad && 32'(reg_ring) == r) begin
        unique case (reg_off)
          RING_ADDR[4:0]: begin
            rdata = {base_r[r][31:6], 6'd0};
            if (i_bus_write && enable_r[r]) refuse[RF_RING_CFG] = 1'b1;
          end
          RING_SIZE[4:0]: begin
            rdata = 32'(log2_r[r]);
            if (i_bus_write && (enable_r[r] || i_bus_wdata < RING_LOG2_MIN
                                || i_bus_wdata > RING_LOG2_MAX)) begin
              refuse[RF_RING_CFG] = 1'b1;
            end
          end
          RING_WP[4:0]: begin
            rdata = 32'(wp_r[r]);
            err   = i_bus_write;
          end
          RING_RP[4:0]: rdata = 32'(rp_r[r]);
          RING_CTRL[4:0]: rdata = 32'(enable_r[r]);
          RING_STATUS[4:0]: begin
            rdata[RING_STATUS_STOPPED_BIT] = stopped_r[r];
            rdata[RING_STATUS_FULL_BIT] = full[r];
            rdata[RING_STATUS_REARM_BIT] = arm_pend_r[r];
            rdata[RING_STATUS_INFLIGHT_LSB+:3] = inflight_r[r];
            err = i_bus_write;
          end
          RING_DROPS[4:0]: begin
            rdata = drops_r[r];
            err   = i_bus_write;
          end
          RING_ERRORS[4:0]: begin
            rdata = errors_r[r];
            err   = i_bus_write;
          end
          default: err = 1'b1;
        endcase
      end
    end
    if (refuse != '0) err = 1'b1;
  end

  assign wr_ok = i_req && i_bus_write && !err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ack <= 1'b0;
      o_err <= 1'b0;
      o_rdata <= '0;
      o_refuse <= '0;
    end else begin
      o_ack <= i_req;
      o_err <= err;
      o_rdata <= (err || i_bus_write) ? '0 : rdata;
      o_refuse <= i_req ? refuse : '0;
    end
  end

  // Ring state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r <= '0;
      log2_r <= {NUM_RINGS{5'd1}};
      wp_r <= '0;
      alloc_r <= '0;
      rp_r <= '0;
      enable_r <= '0;
      stopped_r <= '0;
      arm_pend_r <= '0;
      arm_reset_r <= '0;
      inflight_r <= '0;
      drops_r <= '0;
      errors_r <= '0;
      bq_r <= '0;
      bq_rd_r <= '0;
      bq_wr_r <= '0;
      rr_r <= '0;
      o_evt_ring_err <= '0;
      o_evt_drop <= 1'b0;
      o_evt_acq_rec <= 1'b0;
    end else begin
      o_evt_ring_err <= '0;
      o_evt_drop <= 1'b0;
      o_evt_acq_rec <= 1'b0;

      if (grant != '0) rr_r <= launch_ring;

      if (launch) begin
        bq_r[bq_wr_r] <= launch_ring;
        bq_wr_r <= bq_wr_r + 2'd1;
      end
      if (b_fire) bq_rd_r <= bq_rd_r + 2'd1;

      for (int r = 0; r < NUM_RINGS; r++) begin
        logic [1:0] drop_inc;
        logic       inc;
        logic       dec;
        drop_inc = '0;
        inc = launch && (32'(launch_ring) == r);
        dec = b_fire && (32'(b_ring) == r);
        inflight_r[r] <= inflight_r[r] + 3'(inc) - 3'(dec);
        if (inc) alloc_r[r] <= (alloc_r[r] + 1'b1) & mask[r];

        if (grant[r] && src_drop[r]) drop_inc = drop_inc + 2'd1;
        if (r == RING_CORR && corr_overflow) drop_inc = drop_inc + 2'd1;

        if (dec) begin
          if (stopped_r[r]) begin
            drop_inc = drop_inc + 2'd1;
            if (!b_ok && errors_r[r] != '1) errors_r[r] <= errors_r[r] + 32'd1;
          end else if (b_ok) begin
            wp_r[r] <= (wp_r[r] + 1'b1) & mask[r];
            if (r == RING_ACQ) o_evt_acq_rec <= 1'b1;
          end else begin
            stopped_r[r] <= 1'b1;
            o_evt_ring_err[r] <= 1'b1;
            if (errors_r[r] != '1) errors_r[r] <= errors_r[r] + 32'd1;
          end
        end

        if (drop_inc != '0) begin
          o_evt_drop <= 1'b1;
          drops_r[r] <= (drops_r[r] > 32'hFFFF_FFFF - 32'(drop_inc)) ? '1
                        : drops_r[r] + 32'(drop_inc);
        end

        // Enable and re-arm wait for the ring's bursts to drain
        if (arm_pend_r[r] && inflight_r[r] == '0) begin
          arm_pend_r[r] <= 1'b0;
          stopped_r[r] <= 1'b0;
          drops_r[r] <= '0;
          errors_r[r] <= '0;
          if (arm_reset_r[r]) begin
            wp_r[r] <= '0;
            alloc_r[r] <= '0;
            rp_r[r] <= '0;
          end else begin
            alloc_r[r] <= wp_r[r];
          end
        end
      end

      for (int r = 0; r < NUM_RINGS; r++) begin
        if (wr_ok && 32'(reg_ring) == r) begin
          unique case (reg_off)
            RING_ADDR[4:0]: base_r[r] <= i_bus_wdata;
            RING_SIZE[4:0]: log2_r[r] <= i_bus_wdata[4:0];
            RING_RP[4:0]: rp_r[r] <= i_bus_wdata[PTR_W-1:0] & mask[r];
            RING_CTRL[4:0]: begin
              enable_r[r] <= i_bus_wdata[RING_CTRL_ENABLE_BIT];
              if (i_bus_wdata[RING_CTRL_ENABLE_BIT] && !enable_r[r]) begin
                arm_pend_r[r]  <= 1'b1;
                arm_reset_r[r] <= 1'b1;
              end else if (i_bus_wdata[RING_CTRL_REARM_BIT] && i_bus_wdata[RING_CTRL_ENABLE_BIT]) begin
                arm_pend_r[r]  <= 1'b1;
                arm_reset_r[r] <= 1'b0;
              end
            end
            default: ;
          endcase
        end
      end
    end
  end

`ifndef SYNTHESIS
  // AXI handshakes hold, bursts stay within four outstanding, responses match a burst
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awaddr
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wlast
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(total_inflight) <= MAX_BURSTS);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> total_inflight != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> i_bid == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(cf_count_r) <= CORR_DEPTH);
`endif

endmodule

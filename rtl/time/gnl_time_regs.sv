// AXI4-Lite slave and the block's own registers. We serve one request at a
// time: a request is decoded to a local register or forwarded on the internal
// register bus to the unit that owns the address, and the response waits for
// that unit's acknowledge. The job descriptor and its submit checks live here
// because the hand-off check and the channel reservation must happen in the same
// cycle, with no host commit in between.
module gnl_time_regs
  import gnl_pkg::*;
  import gnl_reg_pkg::*;
#(
    parameter  int unsigned NUM_L1_CH  = 48,
    parameter  int unsigned NUM_L5_CH  = 24,
    parameter  bit          EN_L5      = 1'b1,
    parameter  bit          EN_MPMON   = 1'b1,
    parameter  int unsigned NUM_LANES  = 128,
    parameter  int unsigned CODE_CHIPS = 1023,
    parameter  int unsigned JOB_DEPTH  = 8,
    localparam int unsigned NUM_CH     = NUM_L1_CH + (EN_L5 ? NUM_L5_CH : 0)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // AXI4-Lite slave
    input  logic            [         15:0] i_awaddr,
    input  logic                            i_awvalid,
    output logic                            o_awready,
    input  logic            [         31:0] i_wdata,
    input  logic            [          3:0] i_wstrb,
    input  logic                            i_wvalid,
    output logic                            o_wready,
    output logic            [          1:0] o_bresp,
    output logic                            o_bvalid,
    input  logic                            i_bready,
    input  logic            [         15:0] i_araddr,
    input  logic                            i_arvalid,
    output logic                            o_arready,
    output logic            [         31:0] o_rdata,
    output logic            [          1:0] o_rresp,
    output logic                            o_rvalid,
    input  logic                            i_rready,
    // Internal register bus
    output logic            [         15:0] o_bus_addr,
    output logic            [         31:0] o_bus_wdata,
    output logic                            o_bus_write,
    output logic                            o_base_req,
    output logic                            o_chan_req,
    output logic                            o_rec_req,
    input  logic                            i_base_ack,
    input  logic                            i_base_err,
    input  logic            [         31:0] i_base_rdata,
    input  logic            [ REFUSE_W-1:0] i_base_refuse,
    input  logic                            i_chan_ack,
    input  logic                            i_chan_err,
    input  logic            [         31:0] i_chan_rdata,
    input  logic            [ REFUSE_W-1:0] i_chan_refuse,
    input  logic                            i_rec_ack,
    input  logic                            i_rec_err,
    input  logic            [         31:0] i_rec_rdata,
    input  logic            [ REFUSE_W-1:0] i_rec_refuse,
    // Status events and interrupt
    input  logic            [ STATUS_W-1:0] i_events,
    output logic                            o_irq,
    output logic                            o_meas_en,
    output logic                            o_pps_en,
    // Unit configuration and status
    input  fe_band_status_t [NUM_BANDS-1:0] i_fe_status,
    output fe_band_cfg_t    [NUM_BANDS-1:0] o_fe_cfg,
    input  imit_status_t    [NUM_BANDS-1:0] i_imit_status,
    output imit_cfg_t       [NUM_BANDS-1:0] o_imit_cfg,
    input  dec_status_t                     i_dec_status,
    output dec_cfg_t                        o_dec_cfg,
    output logic                            o_cmem_we,
    output logic            [         11:0] o_cmem_addr,
    output logic            [         31:0] o_cmem_wdata,
    input  logic                            i_cmem_ready,
    // Job submit
    output logic                            o_submit_valid,
    output job_t                            o_submit_job,
    input  logic                            i_jobq_full,
    input  logic            [    JOB_W-1:0] i_jobq_last,
    input  logic            [JOB_DEPTH-1:0] i_jobq_held,
    input  logic                            i_det_busy,
    input  logic            [   NUM_CH-1:0] i_ch_enabled,
    input  logic            [   NUM_CH-1:0] i_ch_pending,
    input  logic            [   NUM_CH-1:0] i_ch_reserved
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_EXEC,
    ST_WAIT,
    ST_RESP
  } state_e;

  typedef enum logic [1:0] {
    TGT_LOCAL,
    TGT_BASE,
    TGT_CHAN,
    TGT_REC
  } target_e;

  state_e         state_r;
  target_e        target_r;
  logic           is_write_r;
  logic           last_was_read_r;
  logic    [15:0] addr_r;
  logic    [31:0] wdata_r;
  logic           strobe_ok_r;
  logic    [ 1:0] resp_r;
  logic    [31:0] rdata_r;

  logic           take_read;
  logic           take_write;
  logic           both_waiting;

  // Arbitration: the channel not served last goes first when both wait
  assign both_waiting = i_arvalid && i_awvalid && i_wvalid;
  assign take_read = i_rst_n && (state_r == ST_IDLE) && i_arvalid
                     && (!both_waiting || !last_was_read_r);
  assign take_write = i_rst_n && (state_r == ST_IDLE) && i_awvalid && i_wvalid && !take_read;

  assign o_arready = take_read;
  assign o_awready = take_write;
  assign o_wready = take_write;

  assign o_bvalid = i_rst_n && (state_r == ST_RESP) && is_write_r;
  assign o_bresp = resp_r;
  assign o_rvalid = i_rst_n && (state_r == ST_RESP) && !is_write_r;
  assign o_rresp = resp_r;
  assign o_rdata = rdata_r;

  // Address decode
  function automatic target_e decode(input logic [15:0] addr);
    if (addr[15:14] == 2'b01 || addr[15:8] == 8'h06) return TGT_CHAN;
    if (addr[15:8] == 8'h07) return TGT_REC;
    if (addr[15:8] == 8'h00 && addr[7:0] >= REG_SC_LO[7:0]) return TGT_BASE;
    return TGT_LOCAL;
  endfunction

  logic [15:0] req_addr;
  assign req_addr = take_read ? i_araddr : i_awaddr;

  assign o_bus_addr = addr_r;
  assign o_bus_wdata = wdata_r;
  assign o_bus_write = is_write_r;
  assign o_base_req = (state_r == ST_EXEC) && (target_r == TGT_BASE) && strobe_ok_r;
  assign o_chan_req = (state_r == ST_EXEC) && (target_r == TGT_CHAN) && strobe_ok_r;
  assign o_rec_req = (state_r == ST_EXEC) && (target_r == TGT_REC) && strobe_ok_r;

  // Field bits of the read-write words, the rest are reserved and read as zero
  localparam logic [31:0] JOB_CTRL_MASK = 32'h007F_0F1F;
  localparam logic [31:0] JOB_HALF_MASK = 32'h0000_FFFF;
  localparam logic [31:0] JOB_CODE_MASK = 32'h3FFF_3FFF;
  localparam logic [31:0] JOB_CODE_CTRL_MASK = 32'h0FFF_03FF;
  localparam logic [31:0] JOB_BINS_MASK = 32'h7FFF_7FFF;
  localparam logic [31:0] JOB_DWELL_MASK = 32'h071F_777F;

  // Local registers
  logic [STATUS_W-1:0] status_r;
  logic [STATUS_W-1:0] irq_mask_r;
  logic [REFUSE_W-1:0] refuse_r;
  logic [         1:0] ctrl_r;
  logic [        11:0] cmem_addr_r;
  logic [        31:0] job_ctrl_r;
  logic [        31:0] job_tag_r;
  logic [        31:0] job_poly_r;
  logic [        31:0] job_init_r;
  logic [        31:0] job_len_r;
  logic [        31:0] job_code_ctrl_r;
  logic [        31:0] job_rate_r;
  logic [        31:0] job_bins_r;
  logic [        31:0] job_dwell_r;
  logic [        31:0] job_alpha_r;
  logic [        31:0] job_timing_r;

  logic                local_ok;
  logic                local_ro;
  logic [        31:0] local_rdata;
  logic                local_we;
  logic                submit_hit;
  logic [REFUSE_W-1:0] submit_refuse;

  // Job descriptor as staged
  job_t                staged_job;

  always_comb begin
    staged_job = '0;
    staged_job.kind = job_kind_e'(job_ctrl_r[JOB_CTRL_KIND_LSB+:2]);
    staged_job.new_capture = job_ctrl_r[JOB_CTRL_NEW_CAPTURE_BIT];
    staged_job.search_thresh_en = job_ctrl_r[JOB_CTRL_SEARCH_THRESH_EN_BIT];
    staged_job.handoff_en = job_ctrl_r[JOB_CTRL_HANDOFF_EN_BIT];
    staged_job.attempts = job_ctrl_r[JOB_CTRL_ATTEMPTS_LSB+:4];
    staged_job.handoff_ch = job_ctrl_r[JOB_CTRL_HANDOFF_CH_LSB+:CH_W];
    staged_job.tag = job_tag_r[TAG_W-1:0];
    staged_job.code = unpack_code(job_poly_r, job_init_r, job_len_r, job_code_ctrl_r);
    staged_job.centre_rate = job_rate_r;
    staged_job.start_bin = job_bins_r[JOB_BINS_START_LSB+:BIN_W];
    staged_job.bin_count = job_bins_r[JOB_BINS_COUNT_LSB+:BIN_W];
    staged_job.nc_ms = job_dwell_r[JOB_DWELL_NC_LSB+:7];
    staged_job.a_tests = job_dwell_r[JOB_DWELL_A_LSB+:3];
    staged_job.b_needed = job_dwell_r[JOB_DWELL_B_LSB+:3];
    staged_job.v_ms = job_dwell_r[JOB_DWELL_V_LSB+:5];
    staged_job.verify_peaks = job_dwell_r[JOB_DWELL_PEAKS_LSB+:3];
    staged_job.alpha = job_alpha_r[15:0];
    staged_job.penalty_ms = job_timing_r[JOB_TIMING_PENALTY_LSB+:16];
    staged_job.confirm_ms = job_timing_r[JOB_TIMING_CONFIRM_LSB+:16];
  end

  // Submit checks
  localparam int unsigned CH_SLOTS = 1 << CH_W;

  logic                handoff_bad;
  logic [CH_SLOTS-1:0] enabled_all;
  logic [CH_SLOTS-1:0] pending_all;
  logic [CH_SLOTS-1:0] reserved_all;
  assign enabled_all  = CH_SLOTS'(i_ch_enabled);
  assign pending_all  = CH_SLOTS'(i_ch_pending);
  assign reserved_all = CH_SLOTS'(i_ch_reserved);

  always_comb begin
    handoff_bad = 1'b0;
    if (staged_job.handoff_en) begin
      if (32'(staged_job.handoff_ch) >= NUM_L1_CH) begin
        handoff_bad = 1'b1;
      end else begin
        handoff_bad = enabled_all[staged_job.handoff_ch] || pending_all[staged_job.handoff_ch]
                      || reserved_all[staged_job.handoff_ch];
      end
    end

    submit_refuse = '0;
    submit_refuse[RF_QUEUE_FULL] = i_jobq_full;
    submit_refuse[RF_HANDOFF] = handoff_bad;
    if (staged_job.kind == JOB_SEARCH) begin
      submit_refuse[RF_NC] = (staged_job.nc_ms == '0) || (32'(staged_job.nc_ms) > NC_MAX);
      submit_refuse[RF_VERIFY] = (staged_job.a_tests == '0) || (staged_job.b_needed == '0)
                                 || (staged_job.b_needed > staged_job.a_tests)
                                 || (staged_job.v_ms == '0) || (staged_job.verify_peaks == '0)
                                 || (32'(staged_job.verify_peaks) > VERIFY_PEAKS_MAX);
      submit_refuse[RF_VMS] = 32'(staged_job.v_ms) > V_MS_MAX;
      submit_refuse[RF_CODE_LEN] = (staged_job.code.code_len == '0)
                                   || (32'(staged_job.code.code_len) > CODE_CHIPS);
    end
  end

  // Local read and write decode
  localparam int unsigned L5_CH_COUNT = EN_L5 ? NUM_L5_CH : 0;

  logic        unit_ok;
  logic        unit_ro;
  logic [31:0] unit_rdata;

  gnl_time_unit_regs u_unit_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_addr       (addr_r),
      .i_wdata      (wdata_r),
      .i_we         (local_we),
      .o_rdata      (unit_rdata),
      .o_ok         (unit_ok),
      .o_ro         (unit_ro),
      .i_fe_status  (i_fe_status),
      .o_fe_cfg     (o_fe_cfg),
      .i_imit_status(i_imit_status),
      .o_imit_cfg   (o_imit_cfg),
      .i_dec_status (i_dec_status),
      .o_dec_cfg    (o_dec_cfg)
  );

  always_comb begin
    local_ok = 1'b1;
    local_ro = 1'b0;
    local_rdata = '0;
    submit_hit = 1'b0;
    unique case (addr_r[15:8])
      8'h00: begin
        unique case (addr_r[7:0])
          REG_ID[7:0]: begin
            local_rdata = ID_VALUE;
            local_ro = 1'b1;
          end
          REG_VERSION[7:0]: begin
            local_rdata = VERSION_VALUE;
            local_ro = 1'b1;
          end
          REG_BUILD0[7:0]: begin
            local_rdata = {8'(L5_CH_COUNT), 8'(NUM_L1_CH), 16'(NUM_LANES)};
            local_ro = 1'b1;
          end
          REG_BUILD1[7:0]: begin
            local_rdata = {6'd0, EN_MPMON, EN_L5, 4'd0, 4'(JOB_DEPTH), 16'(CODE_CHIPS)};
            local_ro = 1'b1;
          end
          REG_CTRL[7:0]: local_rdata = 32'(ctrl_r);
          REG_STATUS[7:0]: local_rdata = 32'(status_r);
          REG_IRQ_MASK[7:0]: local_rdata = 32'(irq_mask_r);
          REG_REFUSE[7:0]: local_rdata = 32'(refuse_r);
          default: local_ok = 1'b0;
        endcase
      end
      8'h01, 8'h02, 8'h03: begin
        local_rdata = unit_rdata;
        local_ok = unit_ok;
        local_ro = unit_ro;
      end
      8'h04: begin
        unique case (addr_r[7:0])
          REG_CMEM_ADDR[7:0]: local_rdata = 32'(cmem_addr_r);
          REG_CMEM_DATA[7:0]: local_rdata = '0;
          default: local_ok = 1'b0;
        endcase
      end
      8'h05: begin
        unique case (addr_r[7:0])
          REG_JOB_CTRL[7:0]: local_rdata = job_ctrl_r;
          REG_JOB_TAG[7:0]: local_rdata = job_tag_r;
          REG_JOB_CODE_POLY[7:0]: local_rdata = job_poly_r;
          REG_JOB_CODE_INIT[7:0]: local_rdata = job_init_r;
          REG_JOB_CODE_LEN[7:0]: local_rdata = job_len_r;
          REG_JOB_CODE_CTRL[7:0]: local_rdata = job_code_ctrl_r;
          REG_JOB_CENTRE_RATE[7:0]: local_rdata = job_rate_r;
          REG_JOB_BINS[7:0]: local_rdata = job_bins_r;
          REG_JOB_DWELL[7:0]: local_rdata = job_dwell_r;
          REG_JOB_ALPHA[7:0]: local_rdata = job_alpha_r;
          REG_JOB_TIMING[7:0]: local_rdata = job_timing_r;
          REG_JOB_SUBMIT[7:0]: submit_hit = 1'b1;
          REG_JOBQ_STATUS[7:0]: begin
            local_rdata[JOBQ_STATUS_COUNT_LSB+:4] = 4'($countones(i_jobq_held));
            local_rdata[JOBQ_STATUS_VALID_LSB+:8] = 8'(i_jobq_held);
            local_rdata[JOBQ_STATUS_ENGINE_BUSY_BIT] = i_det_busy;
            local_rdata[JOBQ_STATUS_FULL_BIT] = i_jobq_full;
            local_ro = 1'b1;
          end
          REG_JOBQ_LAST[7:0]: begin
            local_rdata = 32'(i_jobq_last);
            local_ro = 1'b1;
          end
          default: local_ok = 1'b0;
        endcase
      end
      default: local_ok = 1'b0;
    endcase
  end

  // Request pipeline
  logic                exec_local;
  logic                local_err;
  logic                submit_go;
  logic [REFUSE_W-1:0] refuse_set;

  // A code memory write waits here while gnl_code's write buffer is full
  logic                cmem_hold;

  assign exec_local = (state_r == ST_EXEC) && (target_r == TGT_LOCAL) && strobe_ok_r;
  assign local_err = !local_ok || (is_write_r && local_ro);
  assign cmem_hold = is_write_r && addr_r == REG_CMEM_DATA && !i_cmem_ready;
  assign local_we = exec_local && is_write_r && !local_err && !cmem_hold;
  assign submit_go = local_we && submit_hit && (submit_refuse == '0);
  assign o_submit_valid = submit_go;
  assign o_submit_job = staged_job;

  always_comb begin
    refuse_set = '0;
    if (local_we && submit_hit) refuse_set = submit_refuse;
    if (i_base_ack) refuse_set = refuse_set | i_base_refuse;
    if (i_chan_ack) refuse_set = refuse_set | i_chan_refuse;
    if (i_rec_ack) refuse_set = refuse_set | i_rec_refuse;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      target_r <= TGT_LOCAL;
      is_write_r <= 1'b0;
      last_was_read_r <= 1'b0;
      addr_r <= '0;
      wdata_r <= '0;
      strobe_ok_r <= 1'b0;
      resp_r <= RESP_OKAY;
      rdata_r <= '0;
    end else begin
      unique case (state_r)
        ST_IDLE: begin
          if (take_read || take_write) begin
            state_r <= ST_EXEC;
            target_r <= decode(req_addr);
            is_write_r <= take_write;
            last_was_read_r <= take_read;
            addr_r <= req_addr;
            wdata_r <= i_wdata;
            strobe_ok_r <= take_read || (i_wstrb == 4'hF);
          end
        end
        ST_EXEC: begin
          if (!strobe_ok_r || addr_r[1:0] != 2'b00) begin
            resp_r  <= RESP_SLVERR;
            rdata_r <= '0;
            state_r <= ST_RESP;
          end else if (target_r == TGT_LOCAL && cmem_hold) begin
            state_r <= ST_EXEC;
          end else if (target_r == TGT_LOCAL) begin
            resp_r <= (local_err || (submit_hit && is_write_r && submit_refuse != '0))
                      ? RESP_SLVERR : RESP_OKAY;
            rdata_r <= local_err ? '0 : local_rdata;
            state_r <= ST_RESP;
          end else begin
            state_r <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (i_base_ack || i_chan_ack || i_rec_ack) begin
            unique case (target_r)
              TGT_BASE: begin
                resp_r  <= i_base_err ? RESP_SLVERR : RESP_OKAY;
                rdata_r <= i_base_rdata;
              end
              TGT_CHAN: begin
                resp_r  <= i_chan_err ? RESP_SLVERR : RESP_OKAY;
                rdata_r <= i_chan_rdata;
              end
              default: begin
                resp_r  <= i_rec_err ? RESP_SLVERR : RESP_OKAY;
                rdata_r <= i_rec_rdata;
              end
            endcase
            state_r <= ST_RESP;
          end
        end
        ST_RESP: begin
          if ((is_write_r && i_bready) || (!is_write_r && i_rready)) state_r <= ST_IDLE;
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // Sticky status, refusal causes and interrupt
  logic [STATUS_W-1:0] status_clear;
  logic [REFUSE_W-1:0] refuse_clear;
  logic [STATUS_W-1:0] events;

  assign status_clear = (local_we && addr_r == REG_STATUS) ? wdata_r[STATUS_W-1:0] : '0;
  assign refuse_clear = (local_we && addr_r == REG_REFUSE) ? wdata_r[REFUSE_W-1:0] : '0;

  always_comb begin
    events = i_events;
    events[ST_REFUSED] = i_events[ST_REFUSED] || (refuse_set != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
      refuse_r <= '0;
      o_irq <= 1'b0;
    end else begin
      status_r <= (status_r & ~status_clear) | events;
      refuse_r <= (refuse_r & ~refuse_clear) | refuse_set;
      o_irq <= |(((status_r & ~status_clear) | events) & irq_mask_r);
    end
  end

  // Plain registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r <= '0;
      irq_mask_r <= '0;
      cmem_addr_r <= '0;
      job_ctrl_r <= JOB_CTRL_RESET;
      job_tag_r <= '0;
      job_poly_r <= '0;
      job_init_r <= '0;
      job_len_r <= JOB_CODE_LEN_RESET;
      job_code_ctrl_r <= '0;
      job_rate_r <= '0;
      job_bins_r <= JOB_BINS_RESET;
      job_dwell_r <= JOB_DWELL_RESET;
      job_alpha_r <= JOB_ALPHA_RESET;
      job_timing_r <= JOB_TIMING_RESET;
    end else if (local_we) begin
      unique case (addr_r[15:8])
        8'h00: begin
          if (addr_r[7:0] == REG_CTRL[7:0]) ctrl_r <= wdata_r[1:0];
          if (addr_r[7:0] == REG_IRQ_MASK[7:0]) irq_mask_r <= wdata_r[STATUS_W-1:0];
        end
        8'h04: begin
          if (addr_r[7:0] == REG_CMEM_ADDR[7:0]) cmem_addr_r <= wdata_r[11:0];
          if (addr_r[7:0] == REG_CMEM_DATA[7:0]) cmem_addr_r <= cmem_addr_r + 12'd1;
        end
        8'h05: begin
          unique case (addr_r[7:0])
            REG_JOB_CTRL[7:0]: job_ctrl_r <= wdata_r & JOB_CTRL_MASK;
            REG_JOB_TAG[7:0]: job_tag_r <= wdata_r & JOB_HALF_MASK;
            REG_JOB_CODE_POLY[7:0]: job_poly_r <= wdata_r & JOB_CODE_MASK;
            REG_JOB_CODE_INIT[7:0]: job_init_r <= wdata_r & JOB_CODE_MASK;
            REG_JOB_CODE_LEN[7:0]: job_len_r <= wdata_r & JOB_CODE_MASK;
            REG_JOB_CODE_CTRL[7:0]: job_code_ctrl_r <= wdata_r & JOB_CODE_CTRL_MASK;
            REG_JOB_CENTRE_RATE[7:0]: job_rate_r <= wdata_r;
            REG_JOB_BINS[7:0]: job_bins_r <= wdata_r & JOB_BINS_MASK;
            REG_JOB_DWELL[7:0]: job_dwell_r <= wdata_r & JOB_DWELL_MASK;
            REG_JOB_ALPHA[7:0]: job_alpha_r <= wdata_r & JOB_HALF_MASK;
            REG_JOB_TIMING[7:0]: job_timing_r <= wdata_r;
            default: ;
          endcase
        end
        default: ;
      endcase
    end
  end

  // Code memory port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cmem_we <= 1'b0;
      o_cmem_addr <= '0;
      o_cmem_wdata <= '0;
    end else begin
      o_cmem_we <= local_we && (addr_r == REG_CMEM_DATA);
      o_cmem_addr <= cmem_addr_r;
      o_cmem_wdata <= wdata_r;
    end
  end

  // Control outputs
  assign o_meas_en = ctrl_r[CTRL_MEAS_EN_BIT];
  assign o_pps_en  = ctrl_r[CTRL_PPS_EN_BIT];

  function automatic code_cfg_t unpack_code(input logic [31:0] poly, input logic [31:0] init,
                                            input logic [31:0] len, input logic [31:0] ctrl);
    code_cfg_t code;
    logic unused_bits;
    unused_bits = ^{poly[31:30], poly[15:14], init[31:30], init[15:14], len[31:30], len[15:14]};
    code = '0;
    code.poly_a = poly[CODE_A_LSB+:CHIP_W];
    code.poly_b = poly[CODE_B_LSB+:CHIP_W];
    code.init_a = init[CODE_A_LSB+:CHIP_W];
    code.init_b = init[CODE_B_LSB+:CHIP_W];
    code.len_a = len[CODE_A_LSB+:CHIP_W];
    code.code_len = len[CODE_B_LSB+:CHIP_W];
    code.stages_a = ctrl[CODE_CTRL_STAGES_A_LSB+:4];
    code.stages_b = ctrl[CODE_CTRL_STAGES_B_LSB+:4];
    code.out_inv = ctrl[CODE_CTRL_OUT_INV_BIT];
    code.use_mem = ctrl[CODE_CTRL_USE_MEM_BIT];
    code.mem_base = ctrl[CODE_CTRL_MEM_BASE_LSB+:12];
    return code;
  endfunction

`ifndef SYNTHESIS
  // One request at a time, and the AXI handshakes hold while waiting
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_arready && o_awready));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_bvalid && !i_bready |=> o_bvalid && $stable(
      o_bresp
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rvalid && !i_rready |=> o_rvalid && $stable(
      o_rdata
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_bvalid && o_rvalid));
  assert property (@(posedge i_clk) $onehot0({o_base_req, o_chan_req, o_rec_req}));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmem_we |-> $past(i_cmem_ready));
`endif

endmodule

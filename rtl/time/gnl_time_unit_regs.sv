// Front-end, mitigation and decimator configuration registers with their status words
module gnl_time_unit_regs
  import gnl_pkg::*;
  import gnl_reg_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic            [         15:0] i_addr,
    input  logic            [         31:0] i_wdata,
    input  logic                            i_we,
    output logic            [         31:0] o_rdata,
    output logic                            o_ok,
    output logic                            o_ro,
    input  fe_band_status_t [NUM_BANDS-1:0] i_fe_status,
    output fe_band_cfg_t    [NUM_BANDS-1:0] o_fe_cfg,
    input  imit_status_t    [NUM_BANDS-1:0] i_imit_status,
    output imit_cfg_t       [NUM_BANDS-1:0] o_imit_cfg,
    input  dec_status_t                     i_dec_status,
    output dec_cfg_t                        o_dec_cfg
);

  // Field bits of the read-write words, the rest are reserved and read as zero
  localparam logic [31:0] FE_CFG0_MASK = 32'hFF01_7FFF;
  localparam logic [31:0] FE_CFG1_MASK = 32'h00FF_FFFF;
  localparam logic [31:0] IMIT_CFG0_MASK = 32'hFF0F_FF1F;
  localparam logic [31:0] IMIT_CFG1_MASK = 32'h0000_01FF;
  localparam logic [31:0] DEC_RQ_MASK = 32'hFF1F_FFFF;

  logic [NUM_BANDS-1:0][31:0] fe_cfg0_r;
  logic [NUM_BANDS-1:0][31:0] fe_cfg1_r;
  logic [NUM_BANDS-1:0][31:0] imit_cfg0_r;
  logic [NUM_BANDS-1:0][31:0] imit_cfg1_r;
  logic [NUM_BANDS-1:0][31:0] imit_init_r;
  logic [          2:0][31:0] dec_r;

  logic                       band_sel;
  logic [          5:0]       band_off;

  assign band_sel = i_addr[6];
  assign band_off = i_addr[5:0];

  // Read decode
  always_comb begin
    o_ok = 1'b1;
    o_ro = 1'b0;
    o_rdata = '0;
    unique case (i_addr[15:8])
      8'h01: begin
        unique case (band_off)
          FE_CFG0[5:0]: o_rdata = fe_cfg0_r[band_sel];
          FE_CFG1[5:0]: o_rdata = fe_cfg1_r[band_sel];
          FE_STATUS[5:0]: begin
            o_rdata = {
              14'd0,
              i_fe_status[band_sel].dc_escape,
              i_fe_status[band_sel].saturated,
              i_fe_status[band_sel].stuck,
              i_fe_status[band_sel].agc_word
            };
            o_ro = 1'b1;
          end
          FE_DC[5:0]: begin
            o_rdata = {16'(i_fe_status[band_sel].dc_q), 16'(i_fe_status[band_sel].dc_i)};
            o_ro = 1'b1;
          end
          FE_HIST01[5:0], FE_HIST23[5:0], FE_HIST45[5:0], FE_HIST67[5:0]: begin
            o_rdata = {
              i_fe_status[band_sel].hist[{band_off[3:2], 1'b1}],
              i_fe_status[band_sel].hist[{band_off[3:2], 1'b0}]
            };
            o_ro = 1'b1;
          end
          default: o_ok = 1'b0;
        endcase
        if (i_addr[7]) o_ok = 1'b0;
      end
      8'h02: begin
        unique case (band_off)
          IMIT_CFG0[5:0]: o_rdata = imit_cfg0_r[band_sel];
          IMIT_CFG1[5:0]: o_rdata = imit_cfg1_r[band_sel];
          IMIT_NOTCH_INIT[5:0]: o_rdata = imit_init_r[band_sel];
          IMIT_BLANK_COUNT[5:0]: begin
            o_rdata = i_imit_status[band_sel].blank_count;
            o_ro = 1'b1;
          end
          IMIT_NOTCH_FREQ[5:0]: begin
            o_rdata = i_imit_status[band_sel].notch_freq;
            o_ro = 1'b1;
          end
          IMIT_NOTCH_DEPTH[5:0]: begin
            o_rdata = i_imit_status[band_sel].notch_depth;
            o_ro = 1'b1;
          end
          default: o_ok = 1'b0;
        endcase
        if (i_addr[7]) o_ok = 1'b0;
      end
      8'h03: begin
        unique case (i_addr[7:0])
          REG_DEC_L1_TRK[7:0]: o_rdata = dec_r[0];
          REG_DEC_L1_ACQ[7:0]: o_rdata = dec_r[1];
          REG_DEC_L5_TRK[7:0]: o_rdata = dec_r[2];
          REG_DEC_STATUS[7:0]: begin
            o_rdata = {
              8'd0, i_dec_status.l5_trk_level, i_dec_status.l1_acq_level, i_dec_status.l1_trk_level
            };
            o_ro = 1'b1;
          end
          default: o_ok = 1'b0;
        endcase
      end
      default: o_ok = 1'b0;
    endcase
  end

  // Writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fe_cfg0_r <= '0;
      fe_cfg1_r <= '0;
      imit_cfg0_r <= '0;
      imit_cfg1_r <= '0;
      imit_init_r <= '0;
      dec_r <= '0;
    end else if (i_we) begin
      unique case (i_addr[15:8])
        8'h01: begin
          if (band_off == FE_CFG0[5:0]) fe_cfg0_r[band_sel] <= i_wdata & FE_CFG0_MASK;
          if (band_off == FE_CFG1[5:0]) fe_cfg1_r[band_sel] <= i_wdata & FE_CFG1_MASK;
        end
        8'h02: begin
          if (band_off == IMIT_CFG0[5:0]) imit_cfg0_r[band_sel] <= i_wdata & IMIT_CFG0_MASK;
          if (band_off == IMIT_CFG1[5:0]) imit_cfg1_r[band_sel] <= i_wdata & IMIT_CFG1_MASK;
          if (band_off == IMIT_NOTCH_INIT[5:0]) imit_init_r[band_sel] <= i_wdata;
        end
        8'h03: begin
          if (i_addr[7:0] == REG_DEC_L1_TRK[7:0]) dec_r[0] <= i_wdata & DEC_RQ_MASK;
          if (i_addr[7:0] == REG_DEC_L1_ACQ[7:0]) dec_r[1] <= i_wdata & DEC_RQ_MASK;
          if (i_addr[7:0] == REG_DEC_L5_TRK[7:0]) dec_r[2] <= i_wdata & DEC_RQ_MASK;
        end
        default: ;
      endcase
    end
  end

  // Configuration outputs
  always_comb begin
    o_fe_cfg   = '0;
    o_imit_cfg = '0;
    o_dec_cfg  = '0;
    for (int band = 0; band < NUM_BANDS; band++) begin
      o_fe_cfg[band].dc_shift = fe_cfg0_r[band][FE_CFG0_DC_SHIFT_LSB+:4];
      o_fe_cfg[band].agc_win_log2 = fe_cfg0_r[band][FE_CFG0_AGC_WIN_LOG2_LSB+:4];
      o_fe_cfg[band].stuck_win_log2 = fe_cfg0_r[band][FE_CFG0_STUCK_WIN_LOG2_LSB+:4];
      o_fe_cfg[band].agc_step = fe_cfg0_r[band][FE_CFG0_AGC_STEP_LSB+:3];
      o_fe_cfg[band].agc_en = fe_cfg0_r[band][FE_CFG0_AGC_EN_BIT];
      o_fe_cfg[band].agc_manual = fe_cfg0_r[band][FE_CFG0_AGC_MANUAL_LSB+:AGC_W];
      o_fe_cfg[band].agc_target = fe_cfg1_r[band][FE_CFG1_AGC_TARGET_LSB+:HIST_W];
      o_fe_cfg[band].agc_blank_limit = fe_cfg1_r[band][FE_CFG1_AGC_BLANK_LIMIT_LSB+:8];

      o_imit_cfg[band].blank_en = imit_cfg0_r[band][IMIT_CFG0_BLANK_EN_BIT];
      o_imit_cfg[band].notch_en = imit_cfg0_r[band][IMIT_CFG0_NOTCH_EN_LSB+:NUM_NOTCH];
      o_imit_cfg[band].notch_track = imit_cfg0_r[band][IMIT_CFG0_NOTCH_TRACK_LSB+:NUM_NOTCH];
      o_imit_cfg[band].blank_frac_log2 = imit_cfg0_r[band][IMIT_CFG0_BLANK_FRAC_LOG2_LSB+:4];
      o_imit_cfg[band].notch_mu_log2 = imit_cfg0_r[band][IMIT_CFG0_NOTCH_MU_LOG2_LSB+:4];
      o_imit_cfg[band].notch_rho_log2 = imit_cfg0_r[band][IMIT_CFG0_NOTCH_RHO_LOG2_LSB+:4];
      o_imit_cfg[band].blank_holdoff = imit_cfg0_r[band][IMIT_CFG0_BLANK_HOLDOFF_LSB+:8];
      o_imit_cfg[band].blank_thresh = imit_cfg1_r[band][IMIT_CFG1_BLANK_THRESH_LSB+:SMP_W-1];
      o_imit_cfg[band].notch_freq_init = imit_init_r[band];
    end

    o_dec_cfg.l1_trk = unpack_rq(dec_r[0]);
    o_dec_cfg.l1_acq = unpack_rq(dec_r[1]);
    o_dec_cfg.l5_trk = unpack_rq(dec_r[2]);
  end

  function automatic rq_cfg_t unpack_rq(input logic [31:0] word);
    rq_cfg_t cfg;
    cfg = '0;
    cfg.rq_target = word[DEC_RQ_TARGET_LSB+:16];
    cfg.rq_loop_log2 = word[DEC_RQ_LOOP_LOG2_LSB+:4];
    cfg.rq_freeze = word[DEC_RQ_FREEZE_BIT];
    cfg.rq_manual = word[DEC_RQ_MANUAL_LSB+:8];
    return cfg;
  endfunction

endmodule

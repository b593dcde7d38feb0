// Proof harness for the measurement latch buffer of gnl_time_base
module gnl_meas_latch_check
  import gnl_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic [15:0]     i_bus_addr,
    input logic [31:0]     i_bus_wdata,
    input logic            i_bus_write,
    input logic            i_req,
    input logic            i_meas_en,
    input logic            i_smp_valid,
    input logic [SC_W-1:0] i_sc,
    input logic            i_sample_restart,
    input logic            i_meas_valid,
    input meas_t           i_meas,
    input logic            i_meas_done,
    input logic            i_meas_abandon,
    input logic            i_mrec_ready,
    // Free values, held by the registers they load below
    input logic [1:0]      i_tag_index
);

  localparam int unsigned NUM_CH = 3;

  logic            ack;
  logic            err;
  logic [31:0]     rdata;
  logic            pps;
  logic [SC_W-1:0] sc;
  logic            ms_tick;
  logic            meas_arm;
  logic [SC_W-1:0] meas_sc;
  logic            mrec_valid;
  meas_t           mrec;
  logic [SC_W-1:0] mrec_sc;
  logic            evt_tmark;
  logic            evt_pps;
  logic            evt_meas_skip;
  logic            evt_meas_rec;

  gnl_time_base #(
      .NUM_CH(NUM_CH)
  ) u_base (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bus_addr      (i_bus_addr),
      .i_bus_wdata     (i_bus_wdata),
      .i_bus_write     (i_bus_write),
      .i_req           (i_req),
      .o_ack           (ack),
      .o_err           (err),
      .o_rdata         (rdata),
      .i_meas_en       (i_meas_en),
      .i_pps_en        (1'b0),
      .i_smp_valid     (i_smp_valid),
      .i_sc            (i_sc),
      .i_smp_tmark     (1'b0),
      .i_sample_restart(i_sample_restart),
      .o_pps           (pps),
      .o_sc            (sc),
      .o_ms_tick       (ms_tick),
      .o_meas_arm      (meas_arm),
      .o_meas_sc       (meas_sc),
      .i_meas_valid    (i_meas_valid),
      .i_meas          (i_meas),
      .i_meas_done     (i_meas_done),
      .i_meas_abandon  (i_meas_abandon),
      .o_mrec_valid    (mrec_valid),
      .o_mrec          (mrec),
      .o_mrec_sc       (mrec_sc),
      .i_mrec_ready    (i_mrec_ready),
      .o_evt_tmark     (evt_tmark),
      .o_evt_pps       (evt_pps),
      .o_evt_meas_skip (evt_meas_skip),
      .o_evt_meas_rec  (evt_meas_rec)
  );

  // One reset at the start, none after
  logic started = 1'b0;

  always_ff @(posedge i_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Epoch bookkeeping. An epoch opens when o_meas_arm rises and closes with
  // i_meas_done. Its records are numbered as written and as presented. An
  // abandoned epoch forgets its records, since none of them may be presented.
  logic            arm_q;
  logic            open_r;
  logic            done_q;
  logic            abandoned_r;
  logic            dropped_r;
  logic            after_abandon_r;
  logic [2:0]      written;
  logic [2:0]      shown;
  logic [SC_W-1:0] epoch_sc;
  logic            arm_rise;
  logic            shown_fire;
  logic            abandon;

  assign arm_rise   = meas_arm && !arm_q;
  assign shown_fire = mrec_valid && i_mrec_ready;
  assign abandon    = i_meas_done && i_meas_abandon;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_q           <= 1'b0;
      open_r          <= 1'b0;
      done_q          <= 1'b0;
      abandoned_r     <= 1'b0;
      dropped_r       <= 1'b0;
      after_abandon_r <= 1'b0;
      written         <= '0;
      shown           <= '0;
    end else begin
      arm_q  <= meas_arm;
      done_q <= i_meas_done;
      if (arm_rise) begin
        open_r          <= 1'b1;
        abandoned_r     <= 1'b0;
        after_abandon_r <= abandoned_r && dropped_r;
        written         <= 3'(i_meas_valid);
        shown           <= '0;
        epoch_sc        <= meas_sc;
      end else begin
        if (i_meas_done) open_r <= 1'b0;
        if (abandon) begin
          abandoned_r <= 1'b1;
          dropped_r   <= written != '0;
          written     <= '0;
        end else if (i_meas_valid) begin
          written <= written + 3'd1;
        end
        if (shown_fire) shown <= shown + 3'd1;
      end
    end
  end

  // gnl_trk side: it writes and completes only the armed epoch, at most one
  // record per channel, completes it once and abandons only with completion
  always_comb begin
    if (started && i_rst_n) begin
      if (i_meas_valid) assume (meas_arm && (open_r || arm_rise) && !i_meas_done && written < 3'(NUM_CH));
      if (i_meas_done) assume (meas_arm && open_r);
      if (i_meas_abandon) assume (i_meas_done);
    end
  end

  // Tagged record: index K of its epoch, with the fields that tell records apart
  logic [1:0]         tag_index;
  logic               tag_valid;
  logic [CH_W-1:0]    tag_ch;
  logic               tag_band;
  logic [GEN_W-1:0]   tag_gen;
  logic [31:0]        tag_ms;

  always_ff @(posedge i_clk) if (!started) tag_index <= i_tag_index;

  logic [2:0] write_index;

  assign write_index = arm_rise ? 3'd0 : written;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid <= 1'b0;
    end else if (i_meas_valid && write_index == 3'(tag_index)) begin
      tag_valid <= 1'b1;
      tag_ch    <= i_meas.ch;
      tag_band  <= i_meas.band;
      tag_gen   <= i_meas.gen;
      tag_ms    <= i_meas.ms_count;
    end else if (arm_rise || abandon) begin
      tag_valid <= 1'b0;
    end
  end

  // Properties
  always @(posedge i_clk) begin
    if (started && i_rst_n) begin
      // The buffer is shown only after its epoch completed without abandon
      a_shown_after_done : assert (!(mrec_valid && open_r));
      a_shown_kept : assert (!(mrec_valid && abandoned_r));
      a_shown_written : assert (!mrec_valid || shown < written);
      a_shown_sc : assert (!mrec_valid || mrec_sc == epoch_sc);
      if (mrec_valid && shown == 3'(tag_index)) begin
        a_tag_valid : assert (tag_valid);
        a_tag_record : assert (mrec.ch == tag_ch && mrec.band == tag_band && mrec.gen == tag_gen
                               && mrec.ms_count == tag_ms);
      end
      // Every record of a kept epoch is shown before the next one opens
      if (arm_rise) a_all_shown : assert (shown == written);
      // The request holds until completion, with a steady epoch SC, and
      // drops in the cycle after it
      if (arm_q && open_r) a_arm_held : assert (meas_arm && meas_sc == epoch_sc);
      if (done_q) a_arm_drop : assert (!meas_arm);
      // An abandoned epoch is counted as skipped
      if (done_q && abandoned_r) a_abandon_skip : assert (evt_meas_skip && !evt_meas_rec);
      c_three : cover (shown_fire && shown == 3'd2);
      c_two_epochs : cover (arm_rise && written == 3'd2);
      c_abandon : cover (abandon && written == 3'd2);
      c_after_abandon : cover (shown_fire && shown == 3'd1 && after_abandon_r);
    end
  end

endmodule

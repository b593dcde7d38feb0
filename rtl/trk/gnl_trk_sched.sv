// Tracking scheduler. Landed pairs queue as passes in arrival order, each
// band holding at most RING_DEPTH pairs. A pass serves every channel of its
// band that is enabled or waiting to start, one channel per cycle, skipping
// past channels whose previous service is still in the pipeline.
module gnl_trk_sched
  import gnl_pkg::*;
  import gnl_trk_pkg::*;
#(
    parameter  int unsigned NUM_L1_CH = 48,
    parameter  int unsigned NUM_CH    = 72,
    parameter  bit          EN_L5     = 1'b1,
    localparam int unsigned AW        = $clog2(NUM_CH)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_l1_pair_valid,
    input  pair_t                 i_l1_pair,
    input  logic  [     SC_W-1:0] i_l1_pair_sc,
    input  logic                  i_l5_pair_valid,
    input  pair_t                 i_l5_pair,
    input  logic  [     SC_W-1:0] i_l5_pair_sc,
    input  logic                  i_meas_arm,
    input  logic  [     SC_W-1:0] i_meas_sc,
    input  logic  [   NUM_CH-1:0] i_serve,
    input  logic                  i_retire_valid,
    input  logic  [       AW-1:0] i_retire_ch,
    output logic                  o_iss_valid,
    output logic  [       AW-1:0] o_iss_ch,
    output pass_t                 o_iss_pass,
    output logic                  o_iss_meas_last,
    output logic                  o_meas_empty_valid,
    output logic                  o_meas_empty_band,
    output logic  [NUM_BANDS-1:0] o_meas_refused,
    output logic  [NUM_BANDS-1:0] o_overrun
);

  localparam int unsigned QDEPTH = 2 * RING_DEPTH;
  localparam int unsigned QAW = $clog2(QDEPTH);

  // Channel range of each band
  function automatic logic [NUM_CH-1:0] band_mask(input logic band);
    logic [NUM_CH-1:0] m;
    for (int c = 0; c < NUM_CH; c++) m[c] = band ? (c >= NUM_L1_CH) : (c < NUM_L1_CH);
    return m;
  endfunction

  pass_t [QDEPTH-1:0] queue_r;
  logic [QAW-1:0] wr_ptr_r;
  logic [QAW-1:0] rd_ptr_r;
  logic [QAW:0] queue_count_r;
  logic [NUM_BANDS-1:0][PAIR_CNT_W-1:0] band_count_r;
  logic [NUM_BANDS-1:0] overrun_r;
  logic [NUM_BANDS-1:0] meas_refused_r;

  logic pass_active_r;
  pass_t pass_r;
  logic [NUM_CH-1:0] mask_r;
  logic [NUM_CH-1:0] inflight_r;

  logic [NUM_BANDS-1:0] land;
  logic [NUM_BANDS-1:0] accept;
  logic [NUM_BANDS-1:0] land_meas;
  pass_t [NUM_BANDS-1:0] landing;
  logic [1:0] push_count;
  logic load;
  logic [NUM_CH-1:0] load_mask;
  logic [NUM_CH-1:0] candidates;
  logic pick_valid;
  logic [AW-1:0] pick;
  logic [NUM_CH-1:0] pick_bit;
  logic [NUM_CH-1:0] mask_left;
  logic pass_end;
  logic [NUM_BANDS-1:0] band_done;

  // Landing
  assign land[BAND_L1] = i_l1_pair_valid;
  assign land[BAND_L5] = i_l5_pair_valid && EN_L5;

  always_comb begin
    landing[BAND_L1].band = 1'b0;
    landing[BAND_L1].pair = i_l1_pair;
    landing[BAND_L1].sc   = i_l1_pair_sc;
    landing[BAND_L1].meas = i_meas_arm && (i_l1_pair_sc == i_meas_sc);
    landing[BAND_L5].band = 1'b1;
    landing[BAND_L5].pair = i_l5_pair;
    landing[BAND_L5].sc   = i_l5_pair_sc;
    landing[BAND_L5].meas = i_meas_arm && (i_l5_pair_sc == i_meas_sc);
  end

  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_accept
    assign accept[b]    = land[b] && (band_count_r[b] != PAIR_CNT_W'(RING_DEPTH));
    assign land_meas[b] = land[b] && landing[b].meas;
  end

  assign push_count = 2'(accept[BAND_L1]) + 2'(accept[BAND_L5]);

  // Pass selection
  assign load = !pass_active_r && (queue_count_r != '0);

  always_comb begin
    load_mask  = i_serve & band_mask(queue_r[rd_ptr_r].band);
    candidates = mask_r & ~inflight_r;
    pick_valid = pass_active_r && (candidates != '0);
    pick       = '0;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      if (candidates[c]) pick = AW'(c);
    end
    pick_bit  = pick_valid ? (NUM_CH'(1) << pick) : '0;
    mask_left = mask_r & ~pick_bit;
    pass_end  = (pass_active_r && mask_r == '0) || (pick_valid && mask_left == '0);
  end

  always_comb begin
    band_done = '0;
    if (pass_end) band_done[pass_r.band] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r       <= '0;
      rd_ptr_r       <= '0;
      queue_count_r  <= '0;
      band_count_r   <= '0;
      overrun_r      <= '0;
      meas_refused_r <= '0;
      pass_active_r  <= 1'b0;
      mask_r         <= '0;
      inflight_r     <= '0;
    end else begin
      overrun_r <= land & ~accept;
      meas_refused_r <= land_meas & ~accept;

      // Queue in arrival order, L1 ahead of L5 in a tie
      if (accept[BAND_L1]) begin
        queue_r[wr_ptr_r] <= landing[BAND_L1];
      end
      if (accept[BAND_L5]) begin
        queue_r[QAW'(wr_ptr_r+QAW'(accept[BAND_L1]))] <= landing[BAND_L5];
      end
      wr_ptr_r <= QAW'(wr_ptr_r + QAW'(push_count));
      queue_count_r <= (QAW + 1)'(queue_count_r + (QAW + 1)'(push_count) - (QAW + 1)'(load));
      if (load) begin
        rd_ptr_r <= QAW'(rd_ptr_r + 1'b1);
      end

      for (int b = 0; b < NUM_BANDS; b++) begin
        band_count_r[b] <= PAIR_CNT_W'(band_count_r[b] + PAIR_CNT_W'(accept[b])
                                       - PAIR_CNT_W'(band_done[b]));
      end

      // Pass in progress
      if (load) begin
        pass_active_r <= 1'b1;
        pass_r        <= queue_r[rd_ptr_r];
        mask_r        <= load_mask;
      end else begin
        mask_r <= mask_left;
        if (pass_end) pass_active_r <= 1'b0;
      end

      // A channel stays blocked from issue until its write-back
      inflight_r <= (inflight_r | pick_bit)
                    & ~((i_retire_valid ? NUM_CH'(1) : NUM_CH'(0)) << i_retire_ch);
    end
  end

  assign o_iss_valid        = pick_valid;
  assign o_iss_ch           = pick;
  assign o_iss_pass         = pass_r;
  assign o_iss_meas_last    = pick_valid && pass_r.meas && (mask_left == '0);
  assign o_meas_empty_valid = pass_active_r && (mask_r == '0) && pass_r.meas;
  assign o_meas_empty_band  = pass_r.band;
  assign o_meas_refused     = meas_refused_r;
  assign o_overrun          = overrun_r;

`ifndef SYNTHESIS
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count_r <= (QAW + 1)'(QDEPTH));
  a_band_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    band_count_r[0] <= PAIR_CNT_W'(RING_DEPTH) && band_count_r[1] <= PAIR_CNT_W'(RING_DEPTH));
  a_issue_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_iss_valid |-> !inflight_r[o_iss_ch]);
  a_retire_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_retire_valid |-> inflight_r[i_retire_ch]);
  a_overrun_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (land[0] && !accept[0]) |=> o_overrun[0]);
  a_refused_is_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_meas_refused & ~o_overrun) == '0);
`endif

endmodule

// Evaluation of the NC cells: noise floor, CFAR threshold, crossings and peaks.
// A pass's floor arrives from the FFT just before its cells, so we hold the cells
// back EV_DELAY cycles while the floor and threshold are computed.
// Each lane is reduced to its largest cell, which then updates the peak list.
module gnl_det_eval
  import gnl_pkg::*;
#(
    parameter  int unsigned NUM_LANES  = 128,
    parameter  int unsigned CODE_CHIPS = 1023,
    parameter  int unsigned EV_DELAY   = 20,
    localparam int unsigned LANE_W     = $clog2(NUM_LANES)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_clear,
    input  logic     [         15:0]           i_alpha,
    input  logic     [    BIN_W-1:0]           i_bin_count,
    input  logic                               i_search_thresh_en,
    input  logic                               i_pd_push,
    input  logic                               i_pd_verify,
    input  logic     [    BIN_W-1:0]           i_pd_offset,
    input  logic     [    BIN_W-1:0]           i_pd_start,
    input  logic     [   DOPP_W-1:0]           i_pd_k,
    input  logic     [     SC_W-1:0]           i_pd_sc,
    output logic                               o_pd_room,
    input  logic                               i_fl_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the mean drops the six bits of the 64 cells per lane
    input  logic     [ NC_SUM_W-1:0]           i_fl_sum,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [     LANE_W:0]           i_fl_lanes,
    input  logic                               i_ev_valid,
    input  nc_word_t                           i_ev_cells,
    input  logic     [   LANE_W-1:0]           i_ev_lane,
    input  logic     [          2:0]           i_ev_word,
    input  logic                               i_ev_sat,
    input  logic                               i_ev_mask,
    input  logic                               i_ev_last,
    output logic                               o_pass_eval,
    output logic                               o_pass_cross,
    output peak_t    [MAX_PEAKS-1:0]           o_peaks,
    output logic     [MAX_PEAKS-1:0]           o_peak_valid,
    output logic     [MAX_PEAKS-1:0][NC_W-1:0] o_peak_floor,
    output logic     [MAX_PEAKS-1:0][NC_W-1:0] o_peak_thresh,
    output logic     [MAX_PEAKS-1:0][SC_W-1:0] o_peak_sc,
    output logic     [         31:0]           o_crossings,
    output logic                               o_saturated,
    output logic                               o_idle
);

  localparam int unsigned CODE_BINS = 2 * CODE_CHIPS;
  localparam int unsigned RECIP_FRAC = 24;
  localparam int unsigned RECIP_W = RECIP_FRAC + 1;
  localparam int unsigned MEAN_W = NC_SUM_W - 6;
  localparam int unsigned ALPHA_FRAC = 12;
  localparam logic [NC_W-1:0] NC_FULL = '1;

  // round(2^24 / n) for n unmasked lanes
  typedef logic [RECIP_W-1:0] recip_table_t[NUM_LANES+1];

  function automatic recip_table_t recip_table();
    recip_table_t values;
    values[0] = '0;
    for (int n = 1; n <= NUM_LANES; n++) begin
      values[n] = RECIP_W'(((64'd1 << RECIP_FRAC) + 64'(n / 2)) / 64'(n));
    end
    return values;
  endfunction

  localparam recip_table_t RECIP = recip_table();

  // Pass descriptors, in evaluation order
  typedef struct packed {
    logic              verify;
    logic [BIN_W-1:0]  offset;
    logic [BIN_W-1:0]  start;
    logic [DOPP_W-1:0] k;
    logic [SC_W-1:0]   sc;
  } pd_t;

  pd_t  [3:0] pd_r;
  logic [2:0] pd_count_r;
  logic       pd_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pd_r       <= '0;
      pd_count_r <= '0;
    end else begin
      if (pd_pop) begin
        pd_r <= {pd_t'(0), pd_r[3:1]};
      end
      if (i_pd_push) begin
        pd_r[pd_count_r-3'(pd_pop)] <= '{
            verify: i_pd_verify,
            offset: i_pd_offset,
            start: i_pd_start,
            k: i_pd_k,
            sc: i_pd_sc
        };
      end
      pd_count_r <= pd_count_r + 3'(i_pd_push) - 3'(pd_pop);
    end
  end

  // At NC = 1 with the FFT setting the pace, gnl_acq frees a slot for pass p+4 about 150 cycles
  // before the evaluation of pass p ends. The next pass waits for that entry instead of overflowing.
  assign o_pd_room = pd_count_r != 3'd4;

  // Floor and threshold
  logic        [          MEAN_W:0] mean_in_r;
  logic        [         RECIP_W:0] recip_r;
  logic        [               7:0] fl_stage_r;
  /* verilator lint_off UNUSEDSIGNAL */  // fraction bits below the floor and the threshold are dropped
  logic signed [MEAN_W+RECIP_W+1:0] mean_prod;
  logic signed [         NC_W+17:0] thresh_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [          NC_W-1:0] floor_r;
  logic        [          NC_W-1:0] floor_hold_r[4];

  always_ff @(posedge i_clk) begin
    mean_in_r <= {1'b0, i_fl_sum[NC_SUM_W-1:6]};
    recip_r   <= {1'b0, (32'(i_fl_lanes) <= NUM_LANES) ? RECIP[i_fl_lanes] : RECIP_W'(0)};
  end

  gnl_det_mul #(
      .A_W(MEAN_W + 1),
      .B_W(RECIP_W + 1)
  ) u_mean (
      .i_clk(i_clk),
      .i_a  (mean_in_r),
      .i_b  (recip_r),
      .o_p  (mean_prod)
  );

  always_ff @(posedge i_clk) begin
    if (|mean_prod[MEAN_W+RECIP_W+1:RECIP_FRAC+NC_W]) begin
      floor_r <= NC_FULL;
    end else begin
      floor_r <= mean_prod[RECIP_FRAC+:NC_W];
    end
  end

  gnl_det_mul #(
      .A_W(NC_W + 1),
      .B_W(17)
  ) u_thresh (
      .i_clk(i_clk),
      .i_a  ({1'b0, floor_r}),
      .i_b  ({1'b0, i_alpha}),
      .o_p  (thresh_prod)
  );

  always_ff @(posedge i_clk) begin
    floor_hold_r[0] <= floor_r;
    for (int s = 1; s < 4; s++) begin
      floor_hold_r[s] <= floor_hold_r[s-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      fl_stage_r <= '0;
    end else begin
      fl_stage_r <= {fl_stage_r[6:0], i_fl_valid};
    end
  end

  // Thresholds wait here for their pass's cells
  typedef struct packed {
    logic [NC_W-1:0] floor;
    logic [NC_W-1:0] thresh;
  } th_t;

  th_t  [1:0] th_r;
  logic [1:0] th_count_r;
  logic       th_push;
  th_t        th_new;
  logic       th_pop;

  // fl_stage_r[7] marks the cycle the threshold product is ready
  assign th_push = fl_stage_r[7];
  always_comb begin
    th_new.floor = floor_hold_r[2];
    if (|thresh_prod[NC_W+17:ALPHA_FRAC+NC_W]) begin
      th_new.thresh = NC_FULL;
    end else begin
      th_new.thresh = thresh_prod[ALPHA_FRAC+:NC_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      th_r       <= '0;
      th_count_r <= '0;
    end else begin
      if (th_pop) begin
        th_r[0] <= th_r[1];
      end
      if (th_push) begin
        th_r[th_count_r-2'(th_pop)] <= th_new;
      end
      th_count_r <= th_count_r + 2'(th_push) - 2'(th_pop);
    end
  end

  // Cells wait EV_DELAY cycles
  typedef struct packed {
    logic              valid;
    nc_word_t          cells;
    logic [LANE_W-1:0] lane;
    logic [2:0]        word;
    logic              sat;
    logic              mask;
    logic              last;
  } ev_t;

  ev_t ev_in;
  ev_t ev_d;
  ev_t ev_r;

  assign ev_in = '{
          valid: i_ev_valid,
          cells: i_ev_cells,
          lane: i_ev_lane,
          word: i_ev_word,
          sat: i_ev_sat,
          mask: i_ev_mask,
          last: i_ev_last
      };

  gnl_delay #(
      .WIDTH($bits(ev_t)),
      .DEPTH(EV_DELAY)
  ) u_ev_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (ev_in),
      .o_q    (ev_d)
  );

  // Words already in the delay line at a clear belong to the old job
  logic [$clog2(EV_DELAY+1)-1:0] drain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= '0;
    end else if (i_clear) begin
      drain_r <= ($clog2(EV_DELAY + 1))'(EV_DELAY);
    end else if (drain_r != '0) begin
      drain_r <= drain_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ev_r <= '0;
    end else begin
      ev_r       <= ev_d;
      ev_r.valid <= ev_d.valid && drain_r == '0;
    end
  end

  assign pd_pop = ev_r.valid && ev_r.last;
  assign th_pop = pd_pop;

  // Stage 1: lane bin, mask, compares and first max level
  typedef struct packed {
    logic             valid;
    logic             last;
    logic             verify;
    logic             masked;
    logic             sat;
    logic             vcross;
    logic [BIN_W-1:0] bin;
    logic [2:0]       word;
    logic [NC_W-1:0]  floor;
    logic [NC_W-1:0]  thresh;
    logic [SC_W-1:0]  sc;
  } word_t;

  word_t                                   w1_r;
  logic  [NC_CELLS_PER_WORD-1:0]           cross1_r;
  logic  [                  3:0][NC_W-1:0] max1_r;
  logic  [                  3:0]           idx1_r;
  logic  [              BIN_W:0]           bin_sum;
  logic  [              BIN_W:0]           lane_offset;

  assign bin_sum     = {1'b0, pd_r[0].start} + (BIN_W + 1)'(ev_r.lane);
  assign lane_offset = {1'b0, pd_r[0].offset} + (BIN_W + 1)'(ev_r.lane);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      w1_r <= '0;
    end else begin
      w1_r.valid <= ev_r.valid;
      w1_r.last <= ev_r.last;
      w1_r.verify <= pd_r[0].verify;
      w1_r.masked <= ev_r.mask || (!pd_r[0].verify && lane_offset >= (BIN_W + 1)'(i_bin_count));
      w1_r.sat <= ev_r.sat;
      w1_r.vcross <= ev_r.lane == LANE_W'(NUM_LANES / 2) && ev_r.word == pd_r[0].k[5:3]
                     && ev_r.cells[pd_r[0].k[2:0]] > th_r[0].thresh;
      w1_r.bin    <= (bin_sum >= (BIN_W + 1)'(CODE_BINS)) ? BIN_W'(bin_sum - (BIN_W + 1)'(CODE_BINS))
                                                          : BIN_W'(bin_sum);
      w1_r.word <= ev_r.word;
      w1_r.floor <= th_r[0].floor;
      w1_r.thresh <= th_r[0].thresh;
      w1_r.sc <= pd_r[0].sc;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NC_CELLS_PER_WORD; c++) begin
      cross1_r[c] <= ev_r.cells[c] > th_r[0].thresh;
    end
    for (int p = 0; p < 4; p++) begin
      if (ev_r.cells[2*p+1] > ev_r.cells[2*p]) begin
        max1_r[p] <= ev_r.cells[2*p+1];
        idx1_r[p] <= 1'b1;
      end else begin
        max1_r[p] <= ev_r.cells[2*p];
        idx1_r[p] <= 1'b0;
      end
    end
  end

  // Stage 2: second max level, crossing count
  word_t                 w2_r;
  logic  [1:0][NC_W-1:0] max2_r;
  logic  [1:0][     1:0] idx2_r;
  logic  [3:0]           cross2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      w2_r <= '0;
    end else begin
      w2_r <= w1_r;
    end
    cross2_r <= 4'($countones(cross1_r));
    for (int p = 0; p < 2; p++) begin
      if (max1_r[2*p+1] > max1_r[2*p]) begin
        max2_r[p] <= max1_r[2*p+1];
        idx2_r[p] <= {1'b1, idx1_r[2*p+1]};
      end else begin
        max2_r[p] <= max1_r[2*p];
        idx2_r[p] <= {1'b0, idx1_r[2*p]};
      end
    end
  end

  // Stage 3: word maximum, lane maximum over the lane's eight words
  /* verilator lint_off UNUSEDSIGNAL */  // sat and vcross are consumed in stages 1 and 2
  word_t            w3_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [NC_W-1:0] word_max;
  logic  [     2:0] word_idx;
  logic  [NC_W-1:0] lane_max_r;
  logic  [     5:0] lane_k_r;
  logic  [NC_W-1:0] lane_max;
  logic  [     5:0] lane_k;

  always_comb begin
    if (max2_r[1] > max2_r[0]) begin
      word_max = max2_r[1];
      word_idx = {1'b1, idx2_r[1]};
    end else begin
      word_max = max2_r[0];
      word_idx = {1'b0, idx2_r[0]};
    end
    if (w2_r.word == 3'd0 || word_max > lane_max_r) begin
      lane_max = word_max;
      lane_k   = {w2_r.word, word_idx};
    end else begin
      lane_max = lane_max_r;
      lane_k   = lane_k_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      w3_r        <= '0;
      lane_max_r  <= '0;
      lane_k_r    <= '0;
      o_crossings <= '0;
      o_saturated <= 1'b0;
    end else begin
      w3_r <= w2_r;
      if (w2_r.valid) begin
        lane_max_r <= lane_max;
        lane_k_r   <= lane_k;
        if (!w2_r.masked && !w2_r.verify) begin
          o_crossings <= o_crossings + 32'(cross2_r);
        end
        if (!w2_r.masked && w2_r.sat) begin
          o_saturated <= 1'b1;
        end
      end
    end
  end

  // Candidate per lane
  typedef struct packed {
    logic             valid;
    logic [BIN_W-1:0] bin;
    logic [5:0]       k;
    logic [NC_W-1:0]  value;
    logic [NC_W-1:0]  floor;
    logic [NC_W-1:0]  thresh;
    logic [SC_W-1:0]  sc;
  } cand_t;

  cand_t cand_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      cand_r <= '0;
    end else begin
      cand_r.valid  <= w3_r.valid && w3_r.word == 3'd7 && !w3_r.masked && !w3_r.verify
                       && (!i_search_thresh_en || lane_max_r > w3_r.thresh);
      cand_r.bin <= w3_r.bin;
      cand_r.k <= lane_k_r;
      cand_r.value <= lane_max_r;
      cand_r.floor <= w3_r.floor;
      cand_r.thresh <= w3_r.thresh;
      cand_r.sc <= w3_r.sc;
    end
  end

  // Peak list, step 1: neighbours, larger, smallest entry
  cand_t                 upd_r;
  logic  [MAX_PEAKS-1:0] near_r;
  logic  [MAX_PEAKS-1:0] larger_r;
  logic  [          1:0] low_pair_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      upd_r <= '0;
    end else begin
      upd_r <= cand_r;
    end
    for (int i = 0; i < MAX_PEAKS; i++) begin
      logic signed [BIN_W:0] bin_gap;
      bin_gap = $signed({1'b0, cand_r.bin}) - $signed({1'b0, o_peaks[i].bin});
      near_r[i] <= o_peak_valid[i] && (bin_gap == 0 || bin_gap == 1 || bin_gap == -1
                   || bin_gap == (BIN_W + 1)'(CODE_BINS - 1) || bin_gap == -(BIN_W + 1)'(CODE_BINS - 1));
      larger_r[i] <= cand_r.value > o_peaks[i].value;
    end
    // Smaller of each pair, an empty slot counting as smallest
    for (int p = 0; p < 2; p++) begin
      if (!o_peak_valid[2*p]) begin
        low_pair_r[p] <= 2'(2 * p);
      end else if (!o_peak_valid[2*p+1]) begin
        low_pair_r[p] <= 2'(2 * p + 1);
      end else if (o_peaks[2*p+1].value < o_peaks[2*p].value) begin
        low_pair_r[p] <= 2'(2 * p + 1);
      end else begin
        low_pair_r[p] <= 2'(2 * p);
      end
    end
  end

  // Peak list, step 2: replace a neighbour or the smallest entry
  logic [1:0] target;
  logic       take;

  always_comb begin
    logic [     1:0] low;
    logic            low_empty;
    logic [NC_W-1:0] low_value;
    low = low_pair_r[0];
    if (!o_peak_valid[low_pair_r[0]]) begin
      low = low_pair_r[0];
    end else if (!o_peak_valid[low_pair_r[1]]) begin
      low = low_pair_r[1];
    end else if (o_peaks[low_pair_r[1]].value < o_peaks[low_pair_r[0]].value) begin
      low = low_pair_r[1];
    end
    low_empty = !o_peak_valid[low];
    low_value = o_peaks[low].value;
    target = low;
    take = 1'b0;
    if (near_r != '0) begin
      for (int i = MAX_PEAKS - 1; i >= 0; i--) begin
        if (near_r[i]) begin
          target = 2'(i);
        end
      end
      take = larger_r[target];
    end else begin
      take = low_empty || upd_r.value > low_value;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_peaks       <= '0;
      o_peak_valid  <= '0;
      o_peak_floor  <= '0;
      o_peak_thresh <= '0;
      o_peak_sc     <= '0;
    end else if (upd_r.valid && take) begin
      o_peaks[target]       <= '{bin: upd_r.bin, dopp: $signed(upd_r.k), value: upd_r.value};
      o_peak_valid[target]  <= 1'b1;
      o_peak_floor[target]  <= upd_r.floor;
      o_peak_thresh[target] <= upd_r.thresh;
      o_peak_sc[target]     <= upd_r.sc;
    end
  end

  // Pass result once the last word has left the pipeline
  logic [2:0] done_r;
  logic       vcross_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      done_r       <= '0;
      vcross_r     <= 1'b0;
      o_pass_eval  <= 1'b0;
      o_pass_cross <= 1'b0;
    end else begin
      done_r       <= {done_r[1:0], w3_r.valid && w3_r.last};
      o_pass_eval  <= done_r[2];
      o_pass_cross <= vcross_r;
      if (w1_r.valid && w1_r.verify && w1_r.vcross) begin
        vcross_r <= 1'b1;
      end
      if (done_r[2]) begin
        vcross_r <= 1'b0;
      end
    end
  end

  assign o_idle = drain_r == '0 && pd_count_r == 0 && th_count_r == 0 && fl_stage_r == '0 && !ev_r.valid
                  && !w1_r.valid && !w2_r.valid && !w3_r.valid && !cand_r.valid && !upd_r.valid
                  && done_r == '0 && !o_pass_eval;

`ifndef SYNTHESIS
  // The threshold of a pass is ready before its first delayed cell
  a_thresh_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    ev_r.valid |-> th_count_r != 0);

  a_pass_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    ev_r.valid |-> pd_count_r != 0);

  a_pd_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_pd_push |-> pd_count_r != 3'd4 || pd_pop);

  a_th_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    th_push |-> th_count_r != 2'd2 || th_pop);
`endif

endmodule

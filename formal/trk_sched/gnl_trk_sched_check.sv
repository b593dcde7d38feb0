// Proof harness for gnl_trk_sched at two L1 channels and one L5 channel
module gnl_trk_sched_check
  import gnl_pkg::*;
  import gnl_trk_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_l1_pair_valid,
    input pair_t       i_l1_pair,
    input logic        i_l5_pair_valid,
    input pair_t       i_l5_pair,
    input logic [2:0]  i_serve,
    input logic        i_tag_pick,
    // Free value, held by the register it loads below
    input logic [1:0]  i_tag_ch
);

  localparam int unsigned NUM_L1_CH = 2;
  localparam int unsigned NUM_CH = 3;
  localparam int unsigned AW = 2;
  localparam int unsigned RETIRE_LAT = 10;
  // A pass ends within PASS_LIMIT cycles of its load. With at most seven
  // passes queued ahead, a landed pair is served within 8 x (PASS_LIMIT + 1).
  localparam int unsigned PASS_LIMIT = 13;

  // Pair marks, in the two lowest pair bits. The scheduler never reads pair
  // contents, so the other bits are left free and fall out of the proof.
  localparam logic [1:0] MARK_EARLIER = 2'd0;
  localparam logic [1:0] MARK_TAG = 2'd1;
  localparam logic [1:0] MARK_LATER = 2'd2;

  logic          iss_valid;
  logic [AW-1:0] iss_ch;
  pass_t         iss_pass;
  logic          iss_meas_last;
  logic          meas_empty_valid;
  logic          meas_empty_band;
  logic [1:0]    overrun;
  logic          retire_valid;
  logic [AW-1:0] retire_ch;

  gnl_trk_sched #(
      .NUM_L1_CH(NUM_L1_CH),
      .NUM_CH   (NUM_CH),
      .EN_L5    (1'b1)
  ) u_sched (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_l1_pair_valid   (i_l1_pair_valid),
      .i_l1_pair         (i_l1_pair),
      .i_l1_pair_sc      ('0),
      .i_l5_pair_valid   (i_l5_pair_valid),
      .i_l5_pair         (i_l5_pair),
      .i_l5_pair_sc      ('0),
      .i_meas_arm        (1'b0),
      .i_meas_sc         ('0),
      .i_serve           (i_serve),
      .i_retire_valid    (retire_valid),
      .i_retire_ch       (retire_ch),
      .o_iss_valid       (iss_valid),
      .o_iss_ch          (iss_ch),
      .o_iss_pass        (iss_pass),
      .o_iss_meas_last   (iss_meas_last),
      .o_meas_empty_valid(meas_empty_valid),
      .o_meas_empty_band (meas_empty_band),
      .o_overrun         (overrun)
  );

  // Datapath write-back, exactly RETIRE_LAT cycles after issue
  logic [RETIRE_LAT-1:0]         pipe_valid;
  logic [RETIRE_LAT-1:0][AW-1:0] pipe_ch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pipe_valid <= '0;
    else pipe_valid <= {pipe_valid[RETIRE_LAT-2:0], iss_valid};
    pipe_ch <= {pipe_ch[RETIRE_LAT-2:0], iss_ch};
  end

  assign retire_valid = pipe_valid[RETIRE_LAT-1];
  assign retire_ch    = pipe_ch[RETIRE_LAT-1];

  // A channel is busy until its write-back
  logic in_pipe;

  always_comb begin
    in_pipe = 1'b0;
    for (int stage = 0; stage < RETIRE_LAT; stage++) begin
      if (pipe_valid[stage] && pipe_ch[stage] == iss_ch) in_pipe = 1'b1;
    end
  end

  // One reset at the start, none after
  logic started = 1'b0;

  always_ff @(posedge i_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Tagged channel, fixed for the whole run
  logic [AW-1:0] tag_ch;
  logic          tag_band;

  always_ff @(posedge i_clk) if (!started) tag_ch <= i_tag_ch;

  always_comb if (started) assume (tag_ch < AW'(NUM_CH));

  assign tag_band = tag_ch >= AW'(NUM_L1_CH);

  // The tagged pair is one landing of the tagged channel's band. Pairs of
  // that band before it are marked earlier and pairs after it later.
  logic       land;
  logic [1:0] land_mark;
  logic       tag_landed;
  logic       tag_now;

  assign land      = tag_band ? i_l5_pair_valid : i_l1_pair_valid;
  assign land_mark = tag_band ? i_l5_pair[1:0] : i_l1_pair[1:0];
  assign tag_now   = started && i_rst_n && land && !tag_landed && i_tag_pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tag_landed <= 1'b0;
    else if (tag_now) tag_landed <= 1'b1;
  end

  always_comb begin
    if (started && land) begin
      if (tag_now) assume (land_mark == MARK_TAG);
      else if (tag_landed) assume (land_mark == MARK_LATER);
      else assume (land_mark == MARK_EARLIER);
    end
  end

  // Bookkeeping from the tagged landing on. serve_held is the channel's
  // serve bit held high since the landing, serve_seen the bit seen high.
  logic       refused;
  logic       refusal_known;
  logic       served;
  logic       served_later;
  logic       serve_held;
  logic       serve_seen;
  logic       band_issue;
  logic       tag_issue;
  logic       later_issue;
  logic       earlier_issue;

  assign band_issue    = iss_valid && iss_pass.band == tag_band;
  assign tag_issue     = band_issue && iss_pass.pair[1:0] == MARK_TAG;
  assign later_issue   = band_issue && iss_pass.pair[1:0] == MARK_LATER;
  assign earlier_issue = band_issue && iss_pass.pair[1:0] == MARK_EARLIER;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refusal_known <= 1'b0;
      refused       <= 1'b0;
      served        <= 1'b0;
      served_later  <= 1'b0;
      serve_held    <= 1'b0;
      serve_seen    <= 1'b0;
    end else if (tag_now) begin
      serve_held <= i_serve[tag_ch];
      serve_seen <= i_serve[tag_ch];
    end else if (tag_landed) begin
      if (!refusal_known) begin
        refusal_known <= 1'b1;
        refused       <= overrun[tag_band];
      end
      serve_held <= serve_held && i_serve[tag_ch];
      serve_seen <= serve_seen || i_serve[tag_ch];
      if (tag_issue && iss_ch == tag_ch) served <= 1'b1;
      if (later_issue && iss_ch == tag_ch) served_later <= 1'b1;
    end
  end

  // Helper invariants over the pass queue, so that induction closes. They
  // name scheduler registers but state only what the properties rely on.
  localparam int unsigned QDEPTH = 2 * RING_DEPTH;

  logic [QDEPTH-1:0]      in_queue;
  logic [QDEPTH-1:0][2:0] queue_pos;
  logic [QDEPTH-1:0]      queue_tag_band;
  logic [QDEPTH-1:0][1:0] queue_mark;
  logic [1:0][3:0]        queued_of_band;
  logic [NUM_CH-1:0]      pipe_set;
  logic                   pipe_ok;
  logic                   active_tag_band;
  logic [1:0]             active_mark;
  logic                   tag_queued;
  logic                   tag_active;
  logic                   earlier_left;
  logic                   later_left;
  logic                   order_ok;
  logic                   marks_ok;

  always_comb begin
    queued_of_band = '0;
    tag_queued = 1'b0;
    earlier_left = 1'b0;
    later_left = 1'b0;
    marks_ok = 1'b1;
    for (int slot = 0; slot < QDEPTH; slot++) begin
      queue_pos[slot] = 3'(slot - int'(u_sched.rd_ptr_r));
      in_queue[slot] = 4'(queue_pos[slot]) < u_sched.queue_count_r;
      queue_tag_band[slot] = in_queue[slot] && u_sched.queue_r[slot].band == tag_band;
      queue_mark[slot] = u_sched.queue_r[slot].pair[1:0];
      if (in_queue[slot] && !u_sched.queue_r[slot].band) queued_of_band[0] = queued_of_band[0] + 4'd1;
      if (in_queue[slot] && u_sched.queue_r[slot].band) queued_of_band[1] = queued_of_band[1] + 4'd1;
      if (queue_tag_band[slot]) begin
        if (queue_mark[slot] == MARK_TAG) tag_queued = 1'b1;
        if (queue_mark[slot] == MARK_EARLIER) earlier_left = 1'b1;
        if (queue_mark[slot] == MARK_LATER) later_left = 1'b1;
        if (queue_mark[slot] == 2'd3) marks_ok = 1'b0;
        if (!tag_landed && queue_mark[slot] != MARK_EARLIER) marks_ok = 1'b0;
      end
    end

    active_tag_band = u_sched.pass_active_r && u_sched.pass_r.band == tag_band;
    active_mark = u_sched.pass_r.pair[1:0];
    tag_active = active_tag_band && active_mark == MARK_TAG;
    if (active_tag_band && active_mark == MARK_EARLIER) earlier_left = 1'b1;
    if (active_tag_band && active_mark == MARK_LATER) later_left = 1'b1;
    if (active_tag_band && (active_mark == 2'd3 || (!tag_landed && active_mark != MARK_EARLIER))) marks_ok = 1'b0;

    // Marks never fall along the queue, and the tag appears once
    order_ok = 1'b1;
    for (int first = 0; first < QDEPTH; first++) begin
      for (int second = 0; second < QDEPTH; second++) begin
        if (queue_tag_band[first] && queue_tag_band[second] && queue_pos[first] < queue_pos[second]) begin
          if (queue_mark[first] > queue_mark[second]) order_ok = 1'b0;
          if (queue_mark[first] == MARK_TAG && queue_mark[second] == MARK_TAG) order_ok = 1'b0;
        end
      end
      if (active_tag_band && queue_tag_band[first]) begin
        if (active_mark > queue_mark[first]) order_ok = 1'b0;
        if (active_mark == MARK_TAG && queue_mark[first] == MARK_TAG) order_ok = 1'b0;
      end
    end

    pipe_set = '0;
    pipe_ok = 1'b1;
    for (int stage = 0; stage < RETIRE_LAT; stage++) begin
      if (pipe_valid[stage]) pipe_set[pipe_ch[stage]] = 1'b1;
      if (pipe_valid[stage] && pipe_ch[stage] >= AW'(NUM_CH)) pipe_ok = 1'b0;
      for (int later = stage + 1; later < RETIRE_LAT; later++) begin
        if (pipe_valid[stage] && pipe_valid[later] && pipe_ch[stage] == pipe_ch[later]) pipe_ok = 1'b0;
      end
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      h_queue_count : assert (u_sched.queue_count_r <= 4'(QDEPTH));
      h_band_bound : assert (u_sched.band_count_r[0] <= 3'(RING_DEPTH) && u_sched.band_count_r[1] <= 3'(RING_DEPTH));
      h_queue_ptr : assert (u_sched.wr_ptr_r == 3'(u_sched.rd_ptr_r + 3'(u_sched.queue_count_r)));
      h_band_count_0 : assert (4'(u_sched.band_count_r[0]) == queued_of_band[0]
                               + 4'(u_sched.pass_active_r && u_sched.pass_r.band == 1'b0));
      h_band_count_1 : assert (4'(u_sched.band_count_r[1]) == queued_of_band[1]
                               + 4'(u_sched.pass_active_r && u_sched.pass_r.band == 1'b1));
      h_inflight : assert (u_sched.inflight_r == pipe_set);
      h_pipe : assert (pipe_ok);
      h_mask_band : assert (!u_sched.pass_active_r
                            || (u_sched.mask_r & (u_sched.pass_r.band ? 3'b100 : 3'b011)) == u_sched.mask_r);
      h_marks : assert (marks_ok);
      if (!tag_landed) h_before_tag : assert (!refusal_known && !refused && !served && !served_later);
      if (refused) h_refused_known : assert (refusal_known);
      h_order : assert (order_ok);
      if (tag_queued) h_tag_waits : assert (!served && !served_later);
      if (tag_landed && !refusal_known) begin
        h_fresh : assert (!later_left && !served && !served_later && !tag_active);
      end
      if (tag_active) begin
        h_active_seen : assert (!u_sched.mask_r[tag_ch] || serve_seen);
        h_active_later : assert (!served_later);
        h_active_mask : assert (served ? !u_sched.mask_r[tag_ch] : (!serve_held || u_sched.mask_r[tag_ch]));
      end
      if (served || served_later) h_earlier_gone : assert (!earlier_left);
      if (served_later) h_tag_gone : assert (!tag_queued && !tag_active);
      if (tag_landed && !refusal_known) h_refusal : assert (overrun[tag_band] == !tag_queued);
      if (refusal_known && refused) h_refused_gone : assert (!tag_queued && !tag_active && !served);
      if (refusal_known && !refused && !tag_queued && !tag_active)
        h_tag_finished : assert (served || !serve_held);
    end
  end

  // Cycles since the present pass was loaded. A pass channel still in the
  // pipe at stage k can be issued in 10 - k cycles, so the stay, that wait
  // and the channels left never add up to more than the limit.
  logic [3:0] pass_stay;
  logic [1:0] mask_left_count;
  logic       stay_wait_ok;

  always_comb begin
    mask_left_count = 2'(u_sched.mask_r[0]) + 2'(u_sched.mask_r[1]) + 2'(u_sched.mask_r[2]);
    stay_wait_ok = 1'b1;
    for (int stage = 0; stage < RETIRE_LAT; stage++) begin
      if (pipe_valid[stage] && u_sched.mask_r[pipe_ch[stage]]
          && 6'(pass_stay) + 6'(RETIRE_LAT - stage) + 6'(mask_left_count) > 6'(PASS_LIMIT)) begin
        stay_wait_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || u_sched.load) pass_stay <= '0;
    else if (u_sched.pass_active_r && pass_stay != '1) pass_stay <= pass_stay + 4'd1;
  end

  // Properties
  always @(posedge i_clk) begin
    if (i_rst_n && iss_valid) begin
      a_issue_band : assert ((iss_ch >= AW'(NUM_L1_CH)) == iss_pass.band && iss_ch < AW'(NUM_CH));
      a_issue_free : assert (!in_pipe);
    end
    if (i_rst_n && !tag_landed) begin
      a_no_tag_early : assert (!tag_issue && !later_issue);
    end
    if (i_rst_n && tag_landed && iss_ch == tag_ch) begin
      if (tag_issue) begin
        a_tag_once : assert (!served);
        a_tag_enabled : assert (serve_seen);
        a_tag_before_later : assert (!served_later);
        a_tag_accepted : assert (!(refusal_known && refused));
      end
      if (earlier_issue) begin
        a_earlier_first : assert (!served && !served_later);
      end
    end
    if (i_rst_n && tag_landed && later_issue) begin
      a_tag_done_first : assert (served || !serve_held || (refusal_known && refused));
    end
`ifdef BOUNDED_PROGRESS
    if (i_rst_n && u_sched.pass_active_r) begin
      a_pass_stay : assert (pass_stay < 4'(PASS_LIMIT));
      h_stay_left : assert (5'(pass_stay) + 5'(mask_left_count) <= 5'(PASS_LIMIT));
      h_stay_wait : assert (stay_wait_ok);
    end
`endif
    if (i_rst_n) begin
      c_tag_served : cover (tag_issue && iss_ch == tag_ch && serve_held);
      c_tag_refused : cover (refusal_known && refused && later_issue && iss_ch == tag_ch);
    end
  end

endmodule

// Proof harness for gnl_trk_sched at two L1 channels and one L5 channel
module gnl_trk_sched_check
  import gnl_pkg::*;
  import gnl_trk_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_l1_pair_valid,
    input pair_t                i_l1_pair,
    input logic                 i_l5_pair_valid,
    input pair_t                i_l5_pair,
    input logic [2:0]           i_serve,
    input logic                 i_tag_pick,
    // Free values, held constant by the registers they load below
    input logic                 i_tag_band,
    input pair_t                i_tag_pair,
    input pair_t                i_later_pair
);

  localparam int unsigned NUM_L1_CH = 2;
  localparam int unsigned NUM_CH = 3;
  localparam int unsigned AW = 2;
  localparam int unsigned RETIRE_LAT = 10;
  localparam int unsigned BOUND = 112;

  logic              iss_valid;
  logic [AW-1:0]     iss_ch;
  pass_t             iss_pass;
  logic              iss_meas_last;
  logic              meas_empty_valid;
  logic              meas_empty_band;
  logic [1:0]        overrun;
  logic              retire_valid;
  logic [AW-1:0]     retire_ch;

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

  // Chosen values, fixed for the whole run
  logic  tag_band;
  pair_t tag_pair;
  pair_t later_pair;

  always_ff @(posedge i_clk) begin
    if (!started) begin
      tag_band   <= i_tag_band;
      tag_pair   <= i_tag_pair;
      later_pair <= i_later_pair;
    end
  end

  always_comb begin
    if (started) assume (tag_pair != later_pair);
  end

  // The tagged pair is one landing of the chosen band. Pairs of that band
  // before it carry neither chosen value, pairs after it carry later_pair.
  logic  land;
  pair_t land_pair;
  logic  tag_landed;
  logic  tag_now;

  assign land = tag_band ? i_l5_pair_valid : i_l1_pair_valid;
  assign land_pair = tag_band ? i_l5_pair : i_l1_pair;
  assign tag_now = started && i_rst_n && land && !tag_landed && i_tag_pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tag_landed <= 1'b0;
    else if (tag_now) tag_landed <= 1'b1;
  end

  always_comb begin
    if (started && land) begin
      if (tag_now) assume (land_pair == tag_pair);
      else if (tag_landed) assume (land_pair == later_pair);
      else assume (land_pair != tag_pair && land_pair != later_pair);
    end
  end

  // Bookkeeping from the tagged landing on
  logic            tag_refused;
  logic            refusal_known;
  logic [NUM_CH-1:0] band_channels;
  logic [NUM_CH-1:0] served;
  logic [NUM_CH-1:0] served_later;
  logic [NUM_CH-1:0] serve_held;
  logic [NUM_CH-1:0] serve_seen;
  logic [7:0]      age;
  logic            is_tag_issue;
  logic            is_later_issue;
  logic            is_earlier_issue;
  logic [NUM_CH-1:0] issue_bit;

  assign band_channels = tag_band ? 3'b100 : 3'b011;
  assign issue_bit = iss_valid ? (NUM_CH'(1) << iss_ch) : '0;
  assign is_tag_issue = iss_valid && iss_pass.band == tag_band && iss_pass.pair == tag_pair;
  assign is_later_issue = iss_valid && iss_pass.band == tag_band && iss_pass.pair == later_pair;
  assign is_earlier_issue = iss_valid && iss_pass.band == tag_band && !is_tag_issue && !is_later_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refusal_known <= 1'b0;
      tag_refused   <= 1'b0;
      served        <= '0;
      served_later  <= '0;
      serve_held    <= '0;
      serve_seen    <= '0;
      age           <= '0;
    end else if (tag_now) begin
      serve_held <= i_serve & band_channels;
      serve_seen <= i_serve & band_channels;
    end else if (tag_landed) begin
      if (!refusal_known) begin
        refusal_known <= 1'b1;
        tag_refused   <= overrun[tag_band];
      end
      if (age != 8'hff) age <= age + 8'd1;
      serve_held <= serve_held & i_serve;
      serve_seen <= serve_seen | (i_serve & band_channels);
      if (is_tag_issue) served <= served | issue_bit;
      if (is_later_issue) served_later <= served_later | issue_bit;
    end
  end

  // Properties
  always @(posedge i_clk) begin
    if (i_rst_n && iss_valid) begin
      a_issue_band : assert ((iss_ch >= AW'(NUM_L1_CH)) == iss_pass.band && iss_ch < AW'(NUM_CH));
      a_issue_free : assert (!in_pipe);
    end
    if (i_rst_n && tag_landed) begin
      if (is_tag_issue) begin
        a_tag_once : assert (!served[iss_ch]);
        a_tag_enabled : assert (serve_seen[iss_ch]);
        a_tag_before_later : assert (!served_later[iss_ch]);
        a_tag_accepted : assert (!(refusal_known && tag_refused));
      end
      if (is_earlier_issue) begin
        a_earlier_first : assert (!served[iss_ch] && !served_later[iss_ch]);
      end
      if (is_later_issue) begin
        a_tag_done_first : assert ((served & serve_held) == serve_held);
      end
`ifdef BOUNDED_PROGRESS
      if (refusal_known && !tag_refused && age >= 8'(BOUND)) begin
        a_tag_complete : assert ((served & serve_held) == serve_held);
      end
`endif
    end
  end

endmodule

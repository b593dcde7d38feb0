// Random landings through gnl_trk_sched under the serve-once properties
`timescale 1ns / 1ps
module tb_sva_trk_sched;
  import gnl_pkg::*;
  import gnl_trk_pkg::*;

  localparam int unsigned NUM_L1_CH = 2;
  localparam int unsigned NUM_CH = 3;
  localparam int unsigned AW = 2;
  localparam int unsigned RETIRE_LAT = 10;
  localparam int unsigned BOUND = 112;
  localparam int unsigned CYCLES = 200000;
  // Sequence numbers stand in for the pair contents, per band
  localparam int unsigned SEQ_W = 14;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic              l1_valid;
  pair_t             l1_pair;
  logic              l5_valid;
  pair_t             l5_pair;
  logic [NUM_CH-1:0] serve;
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
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_l1_pair_valid   (l1_valid),
      .i_l1_pair         (l1_pair),
      .i_l1_pair_sc      ('0),
      .i_l5_pair_valid   (l5_valid),
      .i_l5_pair         (l5_pair),
      .i_l5_pair_sc      ('0),
      .i_meas_arm        (1'b0),
      .i_meas_sc         ('0),
      .i_serve           (serve),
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

  // Write-back RETIRE_LAT cycles after issue
  logic [RETIRE_LAT-1:0]         pipe_valid;
  logic [RETIRE_LAT-1:0][AW-1:0] pipe_ch;

  always_ff @(posedge clk) begin
    if (!rst_n) pipe_valid <= '0;
    else pipe_valid <= {pipe_valid[RETIRE_LAT-2:0], iss_valid};
    pipe_ch <= {pipe_ch[RETIRE_LAT-2:0], iss_ch};
  end

  assign retire_valid = pipe_valid[RETIRE_LAT-1];
  assign retire_ch    = pipe_ch[RETIRE_LAT-1];

  // Stimulus: numbered pairs, bursts that sometimes overrun, a slowly moving mask
  logic [1:0][SEQ_W-1:0] next_seq;
  int unsigned           gap;

  always @(negedge clk) begin
    gap = $urandom_range(99);
    l1_valid <= rst_n && ($urandom_range(gap < 3 ? 1 : 39) == 0);
    l5_valid <= rst_n && ($urandom_range(gap < 3 ? 1 : 13) == 0);
    l1_pair  <= pair_t'(next_seq[0]);
    l5_pair  <= pair_t'(next_seq[1]);
    if ($urandom_range(63) == 0) serve <= NUM_CH'($urandom);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) next_seq <= '0;
    else begin
      if (l1_valid) next_seq[0] <= next_seq[0] + 1'b1;
      if (l5_valid) next_seq[1] <= next_seq[1] + 1'b1;
    end
  end

  // Per channel: the last pair served, and per pair of each band what was
  // enabled throughout since landing
  logic [NUM_CH-1:0]            served_any;
  logic [NUM_CH-1:0][SEQ_W-1:0] served_seq;
  logic [SEQ_W-1:0]             iss_seq;
  int unsigned                  issues;
  int unsigned                  refusals;

  assign iss_seq = SEQ_W'(iss_pass.pair);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      served_any <= '0;
      issues     <= 0;
      refusals   <= 0;
    end else begin
      if (iss_valid) begin
        served_any[iss_ch] <= 1'b1;
        served_seq[iss_ch] <= iss_seq;
        issues <= issues + 1;
      end
      if (|overrun) refusals <= refusals + 1;
    end
  end

  // Properties
  logic in_pipe;

  always_comb begin
    in_pipe = 1'b0;
    for (int stage = 0; stage < RETIRE_LAT; stage++) begin
      if (pipe_valid[stage] && pipe_ch[stage] == iss_ch) in_pipe = 1'b1;
    end
  end

  a_issue_band :
  assert property (@(posedge clk) disable iff (!rst_n)
    iss_valid |-> (iss_ch >= AW'(NUM_L1_CH)) == iss_pass.band && iss_ch < AW'(NUM_CH));
  a_issue_free :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid |-> !in_pipe);
  // Once and in pair order: each service of a channel is for a later pair.
  // The numbers wrap, so the difference is taken as signed.
  logic signed [SEQ_W-1:0] seq_step;
  assign seq_step = $signed(iss_seq - served_seq[iss_ch]);

  a_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    iss_valid && served_any[iss_ch] |-> seq_step > 0);

  // Tracked landings: one per band at a time, to keep the bookkeeping small
  for (genvar band = 0; band < 2; band++) begin : g_band
    logic              track;
    logic [SEQ_W-1:0]  track_seq;
    logic [NUM_CH-1:0] held_mask;
    logic [NUM_CH-1:0] done_mask;
    logic [7:0]        age;
    logic              refused;
    logic              land;
    logic [NUM_CH-1:0] band_channels;

    assign land = band ? l5_valid : l1_valid;
    assign band_channels = band ? 3'b100 : 3'b011;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        track <= 1'b0;
      end else if (!track && land && $urandom_range(3) == 0) begin
        track     <= 1'b1;
        track_seq <= next_seq[band];
        held_mask <= serve & band_channels;
        done_mask <= '0;
        age       <= '0;
        refused   <= 1'b0;
      end else if (track) begin
        age <= age + 8'd1;
        held_mask <= held_mask & serve;
        if (age == 8'd0) refused <= overrun[band];
        if (iss_valid && iss_pass.band == 1'(band) && iss_seq == track_seq) begin
          done_mask[iss_ch] <= 1'b1;
        end
        if (age == 8'(BOUND)) track <= 1'b0;
      end
    end

    a_refused_not_served :
    assert property (@(posedge clk) disable iff (!rst_n)
      track && age > 8'd0 && refused && iss_valid && iss_pass.band == 1'(band) |-> iss_seq != track_seq);
    a_served_in_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      track && age == 8'(BOUND) && !refused |-> (done_mask & held_mask) == held_mask);
  end

  initial begin
    serve = 3'b111;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("%0d issues, %0d refused pairs", issues, refusals);
    if (issues < 10000 || refusals < 10) begin
      $error("too little traffic");
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  initial begin
    #(4 * CYCLES + 1000);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule

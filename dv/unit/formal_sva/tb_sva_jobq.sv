// Random traffic through gnl_time_jobq under the job-end properties
`timescale 1ns / 1ps
module tb_sva_jobq;
  import gnl_pkg::*;

  localparam int unsigned JOB_DEPTH = 2;
  localparam int unsigned DET_LAT = 3;
  localparam int unsigned READY_GAP = 2;
  localparam int unsigned TICK_GAP = 3;
  localparam int unsigned MAX_MS = 2;
  localparam int unsigned MAX_ATTEMPTS = 2;
`ifdef CORE_MS_BOUND
  // Samples stop for long stretches, and core-clock milliseconds end the waits
  localparam int unsigned CORE_MS = 4;
  localparam int unsigned BOUND = 200;
`else
  localparam int unsigned BOUND = 100;
`endif
  localparam int unsigned CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                 ms_tick;
  logic                 submit_valid;
  job_t                 submit_job;
  logic                 full;
  logic [JOB_DEPTH-1:0] held;
  logic [JOB_W-1:0]     last;
  logic                 reserve_valid;
  logic [CH_W-1:0]      reserve_ch;
  logic [JOB_W-1:0]     reserve_job;
  logic                 release_valid;
  logic [CH_W-1:0]      release_ch;
  logic                 fa_valid;
  logic [CH_W-1:0]      fa_ch;
  logic                 fa_ready;
  code_cfg_t            job_code;
  logic                 job_valid;
  job_issue_t           job;
  logic                 job_ready;
  logic                 res_valid;
  acq_result_t          res;
  logic                 res_ready;
  logic                 confirm_valid;
  confirm_t             confirm;
  logic                 rec_valid;
  acq_result_t          rec;
  logic                 rec_ho_en;
  logic [CH_W-1:0]      rec_ho_ch;
  logic                 rec_ready;

  gnl_time_jobq #(
`ifdef CORE_MS_BOUND
      .CORE_MS_CYCLES(CORE_MS),
`endif
      .JOB_DEPTH(JOB_DEPTH)
  ) u_jobq (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_ms_tick      (ms_tick),
      .i_submit_valid (submit_valid),
      .i_submit_job   (submit_job),
      .o_full         (full),
      .o_held         (held),
      .o_last         (last),
      .o_reserve_valid(reserve_valid),
      .o_reserve_ch   (reserve_ch),
      .o_reserve_job  (reserve_job),
      .o_release_valid(release_valid),
      .o_release_ch   (release_ch),
      .o_fa_valid     (fa_valid),
      .o_fa_ch        (fa_ch),
      .i_fa_ready     (fa_ready),
      .i_job_index    ('0),
      .o_job_code     (job_code),
      .o_job_valid    (job_valid),
      .o_job          (job),
      .i_job_ready    (job_ready),
      .i_res_valid    (res_valid),
      .i_res          (res),
      .o_res_ready    (res_ready),
      .i_confirm_valid(confirm_valid),
      .i_confirm      (confirm),
      .o_rec_valid    (rec_valid),
      .o_rec          (rec),
      .o_rec_ho_en    (rec_ho_en),
      .o_rec_ho_ch    (rec_ho_ch),
      .i_rec_ready    (rec_ready)
  );

  // Detection engine model, one result per issued job within DET_LAT cycles
  logic [JOB_DEPTH-1:0]      running;
  logic [JOB_DEPTH-1:0][2:0] run_age;
  logic [JOB_DEPTH-1:0][2:0] run_due;
  logic [JOB_DEPTH-1:0]      run_handoff;
  logic [1:0]                rec_gap;
  logic [1:0]                fa_gap;
  logic [1:0]                job_gap;
  logic [1:0]                tick_gap;
  int unsigned               records;
  int unsigned               retries;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running  <= '0;
      run_age  <= '0;
      records  <= 0;
      retries  <= 0;
      rec_gap  <= '0;
      fa_gap   <= '0;
      job_gap  <= '0;
      tick_gap <= '0;
    end else begin
      for (int e = 0; e < JOB_DEPTH; e++) begin
        if (running[e]) run_age[e] <= run_age[e] + 3'd1;
      end
      if (job_valid && job_ready) begin
        running[job.index]     <= 1'b1;
        run_age[job.index]     <= '0;
        run_due[job.index]     <= 3'($urandom_range(DET_LAT));
        run_handoff[job.index] <= 1'($urandom);
        if (job.attempt > 4'd1) retries <= retries + 1;
      end
      if (res_valid && res_ready) running[res.job] <= 1'b0;
      if (rec_valid && rec_ready) records <= records + 1;
      rec_gap  <= rec_ready ? 2'd0 : rec_gap + 2'd1;
      fa_gap   <= fa_ready ? 2'd0 : fa_gap + 2'd1;
      job_gap  <= job_ready ? 2'd0 : job_gap + 2'd1;
      tick_gap <= ms_tick ? 2'd0 : tick_gap + 2'd1;
    end
  end

  // A due job is offered and held until it is taken
  logic             offer_valid;
  logic [JOB_W-1:0] offer_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_valid <= 1'b0;
    end else if (!offer_valid || res_ready) begin
      offer_valid <= 1'b0;
      for (int e = JOB_DEPTH - 1; e >= 0; e--) begin
        if (running[e] && run_age[e] >= run_due[e] && !(offer_valid && offer_job == JOB_W'(e))) begin
          offer_valid <= 1'b1;
          offer_job   <= JOB_W'(e);
        end
      end
    end
  end

  always_comb begin
    res_valid   = offer_valid;
    res         = '0;
    res.job     = offer_job;
    res.handoff = run_handoff[offer_job[0]];
    res.status  = ACQ_VERIFIED;
  end

  // Samples run and stop in turns of 2,000 cycles
  logic        samples_on;
  int unsigned aborts;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      samples_on <= 1'b1;
      aborts <= 0;
    end else begin
      if ($urandom_range(1999) == 0) samples_on <= !samples_on;
`ifdef CORE_MS_BOUND
      if (rec_valid && rec_ready && rec.status == ACQ_ABORT_TIMEOUT) aborts <= aborts + 1;
`endif
    end
  end

  // Host and the other ready signals
  always @(negedge clk) begin
    submit_valid <= rst_n && !full && ($urandom_range(3) == 0);
    submit_job <= '0;
    submit_job.attempts <= 4'($urandom_range(MAX_ATTEMPTS));
    submit_job.confirm_ms <= 16'($urandom_range(MAX_MS));
    submit_job.penalty_ms <= 16'($urandom_range(MAX_MS));
    submit_job.handoff_en <= 1'($urandom);
    rec_ready <= (rec_gap >= 2'(READY_GAP)) || ($urandom_range(1) == 0);
    fa_ready <= (fa_gap >= 2'(READY_GAP)) || ($urandom_range(1) == 0);
    job_ready <= (job_gap >= 2'(READY_GAP)) || ($urandom_range(1) == 0);
`ifdef CORE_MS_BOUND
    ms_tick <= samples_on && ((tick_gap >= 2'(TICK_GAP)) || ($urandom_range(3) == 0));
`else
    ms_tick <= (tick_gap >= 2'(TICK_GAP)) || ($urandom_range(3) == 0);
`endif
    confirm_valid <= ($urandom_range(7) == 0);
    confirm.job <= JOB_W'($urandom_range(JOB_DEPTH - 1));
    confirm.locked <= 1'($urandom);
  end

  // Properties, one set per entry
  logic rec_fire;
  assign rec_fire = rec_valid && rec_ready;

  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n) rec_fire |-> held[rec.job[0]]);

  for (genvar e = 0; e < JOB_DEPTH; e++) begin : g_entry
    logic [7:0] age;

    always_ff @(posedge clk) begin
      if (!rst_n || !held[e]) age <= '0;
      else if (age != 8'hff) age <= age + 8'd1;
    end

    a_record_ends_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      rec_fire && rec.job == JOB_W'(e) |=> !held[e]);
    a_freed_by_record :
    assert property (@(posedge clk) disable iff (!rst_n)
      held[e] ##1 !held[e] |-> $past(rec_fire && rec.job == JOB_W'(e)));
    a_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) age < 8'(BOUND));
  end

  initial begin
    void'($urandom(7));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("%0d records, %0d retried attempts, %0d timeouts", records, retries, aborts);
`ifdef CORE_MS_BOUND
    if (aborts < 10) begin
      $error("too few timeouts");
      $display("TEST FAILED");
    end else
`endif
    if (records < 1000 || retries < 10) begin
      $error("too little traffic");
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(4 * CYCLES + 1000);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule

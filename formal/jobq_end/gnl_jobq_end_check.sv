// Proof harness for gnl_time_jobq with the detection engine as free inputs
module gnl_jobq_end_check
  import gnl_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_ms_tick,
    input logic             i_submit_valid,
    input job_t             i_submit_job,
    input logic             i_fa_ready,
    input logic             i_job_ready,
    input logic             i_res_valid,
    input acq_result_t      i_res,
    input logic             i_confirm_valid,
    input confirm_t         i_confirm,
    input logic             i_rec_ready,
    input logic [JOB_W-1:0] i_tag_entry
);

  localparam int unsigned JOB_DEPTH = 2;
  // Environment limits, in cycles and milliseconds
  localparam int unsigned DET_LAT = 3;
  localparam int unsigned READY_GAP = 2;
  localparam int unsigned TICK_GAP = 3;
  localparam int unsigned MAX_MS = 2;
  localparam int unsigned MAX_ATTEMPTS = 2;
  // Longest stay of the tagged entry in each state, in cycles
  localparam int unsigned STAY_QUEUED = 12;
  localparam int unsigned STAY_RUN = 12;
  localparam int unsigned STAY_FALSE_ALARM = 8;
  localparam int unsigned STAY_FINAL = 8;
`ifdef CORE_MS_BOUND
  // Core-clock milliseconds end every wait, so the sample tick is left free.
  // We take a period that is not a power of two, so the prescaler has to end
  // its own count instead of wrapping.
  localparam int unsigned CORE_MS = 5;
`else
  // A tick at least every TICK_GAP + 1 cycles ends a wait of MAX_MS ticks
  localparam int unsigned STAY_WAIT = (MAX_MS + 1) * (TICK_GAP + 1) + 2;
`endif

  logic                 core_tick;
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
  code_cfg_t            job_code;
  logic                 job_valid;
  job_issue_t           job;
  logic                 res_ready;
  logic                 rec_valid;
  acq_result_t          rec;
  logic                 rec_ho_en;
  logic [CH_W-1:0]      rec_ho_ch;

  gnl_time_jobq #(
`ifdef CORE_MS_BOUND
      .CORE_MS_CYCLES(CORE_MS),
`endif
      .JOB_DEPTH(JOB_DEPTH)
  ) u_jobq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ms_tick      (i_ms_tick),
      .o_core_tick    (core_tick),
      .i_submit_valid (i_submit_valid),
      .i_submit_job   (i_submit_job),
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
      .i_fa_ready     (i_fa_ready),
      .i_job_index    ('0),
      .o_job_code     (job_code),
      .o_job_valid    (job_valid),
      .o_job          (job),
      .i_job_ready    (i_job_ready),
      .i_res_valid    (i_res_valid),
      .i_res          (i_res),
      .o_res_ready    (res_ready),
      .i_confirm_valid(i_confirm_valid),
      .i_confirm      (i_confirm),
      .o_rec_valid    (rec_valid),
      .o_rec          (rec),
      .o_rec_ho_en    (rec_ho_en),
      .o_rec_ho_ch    (rec_ho_ch),
      .i_rec_ready    (i_rec_ready)
  );

  // One reset at the start, none after
  logic started = 1'b0;

  always_ff @(posedge i_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Host: submits only when an entry is free, with small limits
  always_comb begin
    if (i_submit_valid) begin
      assume (!full);
      assume (i_submit_job.attempts <= 4'(MAX_ATTEMPTS));
      assume (i_submit_job.confirm_ms <= 16'(MAX_MS));
      assume (i_submit_job.penalty_ms <= 16'(MAX_MS));
    end
  end

  // Detection engine: answers only jobs it holds, exactly once each, holds an
  // offered result until it is taken, and answers within DET_LAT cycles.
  logic [JOB_DEPTH-1:0]      running;
  logic [JOB_DEPTH-1:0][2:0] run_age;
  logic                      res_wait;
  acq_result_t               res_last;
  logic                      res_take;

  assign res_take = i_res_valid && res_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running  <= '0;
      run_age  <= '0;
      res_wait <= 1'b0;
    end else begin
      for (int e = 0; e < JOB_DEPTH; e++) begin
        if (running[e] && run_age[e] != 3'd7) run_age[e] <= run_age[e] + 3'd1;
      end
      if (job_valid && i_job_ready) begin
        running[job.index[0]] <= 1'b1;
        run_age[job.index[0]] <= '0;
      end
      if (res_take) running[i_res.job[0]] <= 1'b0;
      res_wait <= i_res_valid && !res_ready;
      res_last <= i_res;
    end
  end

  always_comb begin
    if (started && i_rst_n) begin
      if (i_res_valid) assume (i_res.job < JOB_W'(JOB_DEPTH) && running[i_res.job[0]]);
      if (res_wait) assume (i_res_valid && i_res == res_last);
      for (int e = 0; e < JOB_DEPTH; e++) begin
        if (running[e] && run_age[e] >= 3'(DET_LAT) && !res_wait)
          assume (i_res_valid && i_res.job == JOB_W'(e));
      end
      if (i_confirm_valid) assume (i_confirm.job < JOB_W'(JOB_DEPTH));
    end
  end

  // Ready signals and the millisecond tick come round within a few cycles
  logic [1:0] rec_gap;
  logic [1:0] fa_gap;
  logic [1:0] job_gap;
  logic [1:0] tick_gap;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_gap  <= '0;
      fa_gap   <= '0;
      job_gap  <= '0;
      tick_gap <= '0;
    end else begin
      rec_gap  <= i_rec_ready ? 2'd0 : rec_gap + 2'd1;
      fa_gap   <= i_fa_ready ? 2'd0 : fa_gap + 2'd1;
      job_gap  <= i_job_ready ? 2'd0 : job_gap + 2'd1;
      tick_gap <= i_ms_tick ? 2'd0 : tick_gap + 2'd1;
    end
  end

  always_comb begin
    if (rec_gap >= 2'(READY_GAP)) assume (i_rec_ready);
    if (fa_gap >= 2'(READY_GAP)) assume (i_fa_ready);
    if (job_gap >= 2'(READY_GAP)) assume (i_job_ready);
`ifdef SAMPLE_TICK
    if (tick_gap >= 2'(TICK_GAP)) assume (i_ms_tick);
`endif
  end

`ifdef CORE_MS_BOUND
  // Cycles since reset or since the last core tick
  logic [2:0] tick_age;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || core_tick) tick_age <= '0;
    else tick_age <= tick_age + 3'd1;
  end
`endif

  // Tagged entry, chosen once
  logic [JOB_W-1:0] tag;

  always_ff @(posedge i_clk) if (!started) tag <= i_tag_entry;

  always_comb if (started) assume (tag < JOB_W'(JOB_DEPTH));

  logic       tag_held;
  logic       tag_held_q;
  logic [1:0] records;
  logic       rec_fire;
  logic       rec_tag;

  assign tag_held = held[tag[0]];
  assign rec_fire = rec_valid && i_rec_ready;
  assign rec_tag  = rec_fire && rec.job == tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_held_q <= 1'b0;
      records    <= '0;
    end else begin
      tag_held_q <= tag_held;
      if (tag_held && !tag_held_q) begin
        records <= 2'(rec_tag);
      end else begin
        if (rec_tag && records != 2'd3) records <= records + 2'd1;
      end
    end
  end

  // Stay of the tagged entry in its present state. The bound on the whole
  // life of an entry follows from these stays and the attempt limit.
  logic [2:0]  tag_state;
  logic [2:0]  tag_state_q;
  logic [5:0]  stay;
  logic [5:0]  stay_limit;
  logic [5:0]  stay_wait;
  logic        tag_waiting;
  logic [15:0] tag_window;

  assign tag_state = 3'(u_jobq.state_r[tag[0]]);
  assign tag_waiting = tag_state == 3'd3 || tag_state == 3'd5;
  assign tag_window = (tag_state == 3'd3) ? u_jobq.job_r[tag[0]].confirm_ms
                                          : u_jobq.job_r[tag[0]].penalty_ms;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_state_q <= '0;
      stay <= '0;
    end else begin
      tag_state_q <= tag_state;
      if (tag_state != tag_state_q) stay <= '0;
      else if (stay != '1) stay <= stay + 6'd1;
    end
  end

`ifdef CORE_MS_BOUND
  // The wait bound of the interface, window_ms + 2 core milliseconds
  assign stay_wait = 6'(CORE_MS * (int'(tag_window) + 2));
`else
  assign stay_wait = 6'(STAY_WAIT);
`endif

  always_comb begin
    unique case (tag_state)
      3'd1: stay_limit = 6'(STAY_QUEUED);
      3'd2: stay_limit = 6'(STAY_RUN);
      3'd3, 3'd5: stay_limit = stay_wait;
      3'd4: stay_limit = 6'(STAY_FALSE_ALARM);
      3'd6: stay_limit = 6'(STAY_FINAL);
      default: stay_limit = '1;
    endcase
  end

  // Wait helpers. Each tick takes one from the counter, so the cycles since
  // the wait began never exceed the ticks used times the tick period plus the
  // cycles since the last tick.
  int unsigned tag_budget;
  int unsigned tag_used;

`ifdef CORE_MS_BOUND
  assign tag_budget = CORE_MS * (int'(tag_window) + 2) + int'(u_jobq.prescale_r);
  assign tag_used = int'(stay) + 1 + CORE_MS * int'(u_jobq.wait_r[tag[0]]);
`else
  assign tag_budget = (TICK_GAP + 1) * int'(tag_window) + int'(tick_gap);
  assign tag_used = int'(stay) + 1 + (TICK_GAP + 1) * int'(u_jobq.timer_r[tag[0]]);
`endif

  // Properties
  always @(posedge i_clk) begin
    if (started && i_rst_n) begin
      if (rec_fire) a_record_held : assert (rec.job < JOB_W'(JOB_DEPTH) && held[rec.job[0]]);
      if (tag_held_q && !tag_held) a_freed_by_record : assert (records == 2'd1);
      a_one_record : assert (records <= 2'd1);
      c_record : cover (rec_tag);
      c_retry : cover (job_valid && i_job_ready && job.attempt == 4'd2);
`ifdef BOUNDED_PROGRESS
      a_stay : assert (tag_state == 3'd0 || tag_state != tag_state_q || stay < stay_limit);
      a_attempts : assert (u_jobq.attempt_r[tag[0]] <= 4'(MAX_ATTEMPTS));
      if (tag_waiting && tag_state == tag_state_q) h_wait_used : assert (tag_used <= tag_budget);
`endif
`ifdef CORE_MS_BOUND
      h_prescale : assert (u_jobq.prescale_r < CORE_MS);
      a_core_tick : assert (core_tick == (tick_age == 3'(CORE_MS - 1)));
      if (tag_waiting && tag_state != tag_state_q)
        h_wait_start : assert (u_jobq.wait_r[tag[0]] == 17'(tag_window) + 17'd2);
      c_abort : cover (rec_tag && tag_state == 3'd6 && rec.status == ACQ_ABORT_TIMEOUT);
      c_wait_full : cover (tag_waiting && tag_state == tag_state_q && stay == stay_limit - 6'd1);
`elsif SAMPLE_TICK
      if (tag_waiting && tag_state != tag_state_q)
        h_wait_start : assert (u_jobq.timer_r[tag[0]] == tag_window);
`endif
    end
  end

`ifdef BOUNDED_PROGRESS
  // Every entry keeps the host's limits, and no wait counter exceeds its start
  for (genvar e = 0; e < JOB_DEPTH; e++) begin : g_entry
    logic [15:0] window;

    assign window = (u_jobq.state_r[e] == 3'd3) ? u_jobq.job_r[e].confirm_ms
                                                : u_jobq.job_r[e].penalty_ms;

    always @(posedge i_clk) begin
      if (started && i_rst_n) begin
        h_limits : assert (u_jobq.job_r[e].confirm_ms <= 16'(MAX_MS)
                           && u_jobq.job_r[e].penalty_ms <= 16'(MAX_MS)
                           && u_jobq.job_r[e].attempts <= 4'(MAX_ATTEMPTS));
        if (u_jobq.state_r[e] == 3'd3 || u_jobq.state_r[e] == 3'd5) begin
`ifdef CORE_MS_BOUND
          h_wait_max : assert (u_jobq.wait_r[e] <= 17'(window) + 17'd2);
`else
          h_wait_max : assert (u_jobq.timer_r[e] <= window);
`endif
        end
      end
    end
  end
`endif

endmodule

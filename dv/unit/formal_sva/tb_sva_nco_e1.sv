// E1 dump boundaries and half-chip moves through gnl_trk, chained record by record
`timescale 1ns / 1ps
module tb_sva_nco_e1;
  import gnl_pkg::*;
  import gnl_trk_pkg::*;

  localparam int unsigned NUM_L1_CH = 2;
  localparam int unsigned NUM_L5_CH = 1;
  localparam int unsigned NUM_CH = NUM_L1_CH + NUM_L5_CH;
  localparam int unsigned CODE_LEN = 4 * E1_DUMP_CHIPS;
  localparam int unsigned SEC_LEN = 25;
  localparam int unsigned PAIRS = 60000;
  localparam int unsigned START_PAIR = 6;
  localparam int unsigned CHIP_LAT = 3;
  localparam longint unsigned HALF = 10;
  localparam bit EN_MPMON = 1'b1;

  `include "tb_sva_nco.svh"

  // Rates that the next dump boundary of a channel applies
  typedef struct packed {
    logic [31:0] carr_rate;
    logic [31:0] code_rate;
    logic        move;
    jump_dir_e   move_dir;
  } plan_t;

  function automatic logic [31:0] step_rate(plan_t plan);
    if (!plan.move) return plan.code_rate;
    return plan.move_dir == JUMP_LATE ? plan.code_rate - JUMP_RATE : plan.code_rate + JUMP_RATE;
  endfunction

  function automatic int unsigned quarter_of(logic [CHIP_W-1:0] chip);
    return int'(chip) / E1_DUMP_CHIPS;
  endfunction

  // A dump boundary ends the current quarter, or the code after the last
  // one. Only the code epoch wraps the chip.
  function automatic step_t plan_step(meas_t from, plan_t plan);
    int unsigned quarter;
    quarter = quarter_of(from.code_chip);
    return pair_step(from, quarter < 3 ? E1_DUMP_CHIPS * (quarter + 1) : CODE_LEN, plan.carr_rate,
                     step_rate(plan));
  endfunction

  function automatic logic [31:0] random_code_rate();
    // 0.35 to 0.49 chips per sample, below the E1 limit of half a chip, so a
    // quarter takes about 1,200 pairs
    return 32'($urandom_range(32'h7D70_A3D7, 32'h5999_999A));
  endfunction

  // Host and loop side
  plan_t    [NUM_L1_CH-1:0]            plan;
  logic     [NUM_L1_CH-1:0][GEN_W-1:0] gen;
  nco_set_t [NUM_L1_CH-1:0]            sent;
  logic     [NUM_L1_CH-1:0]            started;
  int unsigned                         planned[NUM_L1_CH];

  // Records of each channel, checked against the previous one. At each dump
  // the plan of the boundary is kept until the record after it arrives.
  meas_t    [NUM_L1_CH-1:0] prev;
  logic     [NUM_L1_CH-1:0] have_prev;
  logic     [NUM_L1_CH-1:0] crossed;
  plan_t    [NUM_L1_CH-1:0] crossing;
  logic     [NUM_L1_CH-1:0] moved;
  jump_dir_e                moved_dir    [NUM_L1_CH];
  int unsigned              sec_count    [NUM_L1_CH];
  int unsigned              records      [NUM_L1_CH];
  int unsigned              epochs       [NUM_L1_CH];
  int unsigned              dumps        [NUM_L1_CH];
  int unsigned              quarter_seen [4];
  int unsigned              split_quarter[4];
  int unsigned              moves;
  int unsigned              stale_in_move;
  int unsigned              nco_drops;
  step_t                    want;
  logic                     check_meas;
  logic                     meas_ok;
  logic                     start_ok;
  logic                     cross_ok;
  int unsigned              ch_index;

  always_comb begin
    ch_index = int'(meas.ch);
    check_meas = 1'b0;
    meas_ok = 1'b1;
    start_ok = 1'b1;
    cross_ok = 1'b1;
    want = '{default: '0};
    if (rst_n && meas_valid && ch_index < NUM_L1_CH) begin
      if (have_prev[ch_index]) begin
        check_meas = 1'b1;
        want = plan_step(prev[ch_index], crossing[ch_index]);
        meas_ok = step_matches(meas, want);
        cross_ok = crossed[ch_index] == want.epoch;
      end else begin
        start_ok = start_matches(meas, sent[ch_index]);
      end
    end
  end

  a_start_state :
  assert property (@(posedge clk) disable iff (!rst_n) meas_valid && !check_meas |-> start_ok);
  a_pair_step :
  assert property (@(posedge clk) disable iff (!rst_n) check_meas |-> meas_ok);
  a_boundary_dumped :
  assert property (@(posedge clk) disable iff (!rst_n) check_meas |-> cross_ok);

  // Expected dump of the pair that ended at the last record
  step_t           dump_want;
  logic [SC_W-1:0] dump_sc_want;
  logic            dump_ok;
  logic            dump_move_ok;
  int unsigned     dump_ch;

  always_comb begin
    dump_ch = int'(dump.ch);
    dump_ok = 1'b1;
    dump_move_ok = 1'b1;
    dump_want = '{default: '0};
    dump_sc_want = '0;
    if (dump_valid && dump_ch < NUM_L1_CH) begin
      dump_want = plan_step(prev[dump_ch], plan[dump_ch]);
      dump_sc_want = SC_W'(20 * (START_PAIR + records[dump_ch] - 1)) + (dump_want.split ? HALF : 2 * HALF);
      dump_ok = dump_want.epoch && dump.sc == dump_sc_want && dump.carr_phase == dump_want.dump_carr
                && dump.code_frac == dump_want.dump_frac && dump.ms_count == prev[dump_ch].ms_count
                && dump.partial == (prev[dump_ch].ms_count == '0)
                && 32'(dump.quarter) == quarter_of(prev[dump_ch].code_chip)
                && dump.sig == (dump_ch == 0 ? SIG_E1B : SIG_E1C)
                && 32'(dump.sec_count) == sec_count[dump_ch];
      dump_move_ok = dump.jump == moved[dump_ch]
                     && dump.jump_dir == (moved[dump_ch] ? moved_dir[dump_ch] : JUMP_EARLY);
    end
  end

  a_dump :
  assert property (@(posedge clk) disable iff (!rst_n) dump_valid && dump.ch < NUM_L1_CH |-> dump_ok);
  // A dump reports a move exactly when an update with a move was applied at
  // the boundary that opened its interval
  a_move_one_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
    dump_valid && dump.ch < NUM_L1_CH |-> dump_move_ok);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      have_prev <= '0;
      crossed <= '0;
      moved <= '0;
      moves <= 0;
      for (int c = 0; c < NUM_L1_CH; c++) begin
        records[c] <= 0;
        epochs[c] <= 0;
        dumps[c] <= 0;
        sec_count[c] <= 0;
      end
      for (int q = 0; q < 4; q++) begin
        quarter_seen[q] <= 0;
        split_quarter[q] <= 0;
      end
    end else begin
      if (meas_valid && ch_index < NUM_L1_CH) begin
        prev[ch_index] <= meas;
        have_prev[ch_index] <= 1'b1;
        records[ch_index] <= records[ch_index] + 1;
        if (check_meas && want.epoch) begin
          epochs[ch_index] <= epochs[ch_index] + 1;
          crossed[ch_index] <= 1'b0;
        end
      end
      if (dump_valid && dump_ch < NUM_L1_CH) begin
        dumps[dump_ch] <= dumps[dump_ch] + 1;
        crossed[dump_ch] <= 1'b1;
        crossing[dump_ch] <= plan[dump_ch];
        moved[dump_ch] <= plan[dump_ch].move;
        moved_dir[dump_ch] <= plan[dump_ch].move_dir;
        if (plan[dump_ch].move) moves <= moves + 1;
        quarter_seen[dump.quarter] <= quarter_seen[dump.quarter] + 1;
        if (dump_want.split) split_quarter[dump.quarter] <= split_quarter[dump.quarter] + 1;
        if (dump_ch == 1 && dump.quarter == 2'd3) sec_count[dump_ch] <= (sec_count[dump_ch] + 1) % SEC_LEN;
      end
    end
  end

  initial begin
    send_pairs();
    repeat (60) @(posedge clk);
    for (int c = 0; c < NUM_L1_CH; c++) begin
      $display("channel %0d: %0d records, %0d boundaries, %0d dumps", c, records[c], epochs[c], dumps[c]);
    end
    $display("dumps per quarter %0d %0d %0d %0d, splits %0d %0d %0d %0d", quarter_seen[0],
             quarter_seen[1], quarter_seen[2], quarter_seen[3], split_quarter[0], split_quarter[1],
             split_quarter[2], split_quarter[3]);
    $display("%0d moves, %0d stale updates in a moved interval, %0d moves dropped by an NCO commit",
             moves, stale_in_move, nco_drops);
    if (records[0] + records[1] != 2 * (PAIRS - START_PAIR)) begin
      $error("record count %0d, expected %0d", records[0] + records[1], 2 * (PAIRS - START_PAIR));
      $display("TEST FAILED");
    end else if ((dumps[0] != epochs[0] && dumps[0] != epochs[0] + 1)
                 || (dumps[1] != epochs[1] && dumps[1] != epochs[1] + 1)) begin
      $error("dump count differs from the boundary count");
      $display("TEST FAILED");
    end else if (moves < 8 || stale_in_move < 4 || nco_drops < 4 || quarter_seen[3] < 3
                 || split_quarter[0] == 0 || split_quarter[1] == 0 || split_quarter[2] == 0
                 || split_quarter[3] == 0) begin
      $error("too few moves, stale updates, dropped moves or code epochs");
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  // Driven like a commit, at the falling edge
  task automatic send_update(input nco_upd_t word);
    @(negedge clk);
    upd_valid = 1'b1;
    upd = word;
    while (!upd_ready) @(negedge clk);
    @(negedge clk);
    upd_valid = 1'b0;
  endtask

  // After each dump the loop sends an update for the next boundary, with or
  // without a move, and the host may follow it with a commit. A configuration
  // commit leaves the update stale, and an NCO commit replaces it.
  task automatic plan_boundary(input int unsigned c);
    nco_upd_t update;
    trk_cmt_t word;
    int unsigned action;
    plan[c] = '{carr_rate: crossing[c].carr_rate, code_rate: crossing[c].code_rate, move: 1'b0,
                move_dir: JUMP_EARLY};
    action = $urandom_range(9);
    if (moved[c] && $urandom_range(1) == 1) action = $urandom_range(7, 5);

    // Every dump but the first gets its update, or later ones count as late
    update = '0;
    update.ch = CH_W'(c);
    update.gen = gen[c];
    update.carr_rate = action == 0 ? crossing[c].carr_rate : random_carr_rate();
    update.code_rate = action == 0 ? crossing[c].code_rate : random_code_rate();
    update.jump = action >= 5 || (action != 0 && $urandom_range(1) == 1);
    update.jump_dir = jump_dir_e'($urandom_range(1));
    send_update(update);
    if (action < 5) begin
      plan[c] = '{carr_rate: update.carr_rate, code_rate: update.code_rate, move: update.jump,
                  move_dir: update.jump_dir};
      return;
    end

    word = '0;
    word.ch = CH_W'(c);
    word.gen = GEN_W'(gen[c] + 1'b1);
    word.cfg.code_len = CHIP_W'(CODE_LEN);
    word.cfg.sig = c == 0 ? SIG_E1B : SIG_E1C;
    gen[c] = word.gen;
    if (action < 8) begin
      word.kind = CMT_CFG;
      if (moved[c]) stale_in_move++;
    end else begin
      word.kind = CMT_NCO;
      word.nco.carr_rate = random_carr_rate();
      word.nco.code_rate = random_code_rate();
      plan[c].carr_rate = word.nco.carr_rate;
      plan[c].code_rate = word.nco.code_rate;
      nco_drops++;
    end
    send_commit(word);
  endtask

  initial begin
    trk_cmt_t word;
    cmt_valid = 1'b0;
    cmt = '0;
    upd_valid = 1'b0;
    upd = '0;
    gen = '0;
    started = '0;
    stale_in_move = 0;
    nco_drops = 0;
    for (int c = 0; c < NUM_L1_CH; c++) planned[c] = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int c = 0; c < NUM_L1_CH; c++) begin
      word = '0;
      word.kind = CMT_START;
      word.ch = CH_W'(c);
      word.gen = GEN_W'(1);
      word.cfg.code_len = CHIP_W'(CODE_LEN);
      word.cfg.sig = c == 0 ? SIG_E1B : SIG_E1C;
      word.nco.carr_rate = random_carr_rate();
      word.nco.code_rate = random_code_rate();
      word.nco.carr_phase = 32'($urandom);
      word.nco.code_frac = 32'($urandom);
      word.start_sc = SC_W'(20 * START_PAIR);
      sent[c] = word.nco;
      gen[c] = GEN_W'(1);
      plan[c] = '{carr_rate: word.nco.carr_rate, code_rate: word.nco.code_rate, move: 1'b0,
                  move_dir: JUMP_EARLY};
      send_commit(word);
    end

    // Each dump is planned for once the rising edge that took the old plan
    // has passed. Two channels can dump while a plan is being sent.
    forever begin
      @(negedge clk);
      for (int c = 0; c < NUM_L1_CH; c++) begin
        if (planned[c] < dumps[c]) begin
          planned[c]++;
          plan_boundary(c);
        end
      end
    end
  end

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) overrun == '0);
  a_no_dump_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !dump_drop);
  a_no_late_update :
  assert property (@(posedge clk) disable iff (!rst_n) !late_upd);

  initial begin
    #(2 * 45 * PAIRS + 2000);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule

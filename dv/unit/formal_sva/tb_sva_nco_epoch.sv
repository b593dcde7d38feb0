// NCO commits at code epochs through gnl_trk, chained record by record
`timescale 1ns / 1ps
module tb_sva_nco_epoch;
  import gnl_pkg::*;
  import gnl_trk_pkg::*;

  localparam int unsigned NUM_L1_CH = 2;
  localparam int unsigned NUM_L5_CH = 1;
  localparam int unsigned NUM_CH = NUM_L1_CH + NUM_L5_CH;
  localparam int unsigned CODE_LEN = 31;
  localparam int unsigned PAIRS = 4000;
  localparam int unsigned START_PAIR = 6;
  localparam int unsigned CHIP_LAT = 3;
  localparam longint unsigned HALF = 10;
  localparam bit EN_MPMON = 1'b0;
  localparam int unsigned SEC_LEN = 0;

  `include "tb_sva_nco.svh"

  assign upd_valid = 1'b0;
  assign upd = '0;

  // Host side: start both L1 channels, then NCO commits at random
  logic [NUM_L1_CH-1:0]             pend;
  logic [NUM_L1_CH-1:0][GEN_W-1:0]  gen;
  nco_set_t [NUM_L1_CH-1:0]         sent;
  logic [NUM_L1_CH-1:0]             started;

  function automatic logic [31:0] random_code_rate();
    // 0.3 to 0.9 chips per sample, so epochs come every few pairs
    return 32'(64'h4CCC_CCCC + 64'($urandom_range(32'h9999_9999)));
  endfunction

  // Records of each channel, checked against the previous one
  meas_t [NUM_L1_CH-1:0]     prev;
  logic [NUM_L1_CH-1:0]      have_prev;
  logic [NUM_L1_CH-1:0]      applied;
  logic [NUM_L1_CH-1:0][31:0] apply_carr;
  logic [NUM_L1_CH-1:0][31:0] apply_code;
  int unsigned               records[NUM_L1_CH];
  int unsigned               epochs[NUM_L1_CH];
  int unsigned               dumps[NUM_L1_CH];
  int unsigned               applied_count;
  int unsigned               down_wraps;
  step_t                     want;
  logic                      check_meas;
  logic                      meas_ok;
  logic                      start_ok;
  logic                      apply_ok;
  int unsigned               ch_index;

  always_comb begin
    ch_index = int'(meas.ch);
    check_meas = 1'b0;
    meas_ok = 1'b1;
    start_ok = 1'b1;
    apply_ok = 1'b1;
    want = '{default: '0};
    if (rst_n && meas_valid && ch_index < NUM_L1_CH) begin
      if (have_prev[ch_index]) begin
        check_meas = 1'b1;
        want = pair_step(prev[ch_index], CODE_LEN,
                         applied[ch_index] ? apply_carr[ch_index] : prev[ch_index].carr_rate,
                         applied[ch_index] ? apply_code[ch_index] : prev[ch_index].code_rate);
        meas_ok = step_matches(meas, want);
        apply_ok = !applied[ch_index] || want.epoch;
      end else begin
        start_ok = start_matches(meas, sent[ch_index]);
      end
    end
  end

  a_start_state :
  assert property (@(posedge clk) disable iff (!rst_n) meas_valid && !check_meas |-> start_ok);
  a_pair_step :
  assert property (@(posedge clk) disable iff (!rst_n) check_meas |-> meas_ok);
  a_commit_at_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) check_meas |-> apply_ok);

  // Expected dump of the pair that ended at the last record
  step_t           dump_want;
  logic [SC_W-1:0] dump_sc_want;
  logic            dump_ok;
  int unsigned     dump_ch;

  always_comb begin
    dump_ch = int'(dump.ch);
    dump_ok = 1'b1;
    dump_want = '{default: '0};
    dump_sc_want = '0;
    if (dump_valid && dump_ch < NUM_L1_CH) begin
      dump_want = pair_step(prev[dump_ch], CODE_LEN,
                            applied[dump_ch] ? apply_carr[dump_ch] : prev[dump_ch].carr_rate,
                            applied[dump_ch] ? apply_code[dump_ch] : prev[dump_ch].code_rate);
      dump_sc_want = SC_W'(20 * (START_PAIR + records[dump_ch] - 1)) + (dump_want.split ? HALF : 2 * HALF);
      dump_ok = dump_want.epoch && dump.sc == dump_sc_want && dump.carr_phase == dump_want.dump_carr
                && dump.ms_count == prev[dump_ch].ms_count && dump.partial == (prev[dump_ch].ms_count == '0);
    end
  end

  a_dump :
  assert property (@(posedge clk) disable iff (!rst_n) dump_valid && dump.ch < NUM_L1_CH |-> dump_ok);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      have_prev <= '0;
      applied <= '0;
      applied_count <= 0;
      down_wraps <= 0;
      for (int c = 0; c < NUM_L1_CH; c++) begin
        records[c] <= 0;
        epochs[c] <= 0;
        dumps[c] <= 0;
      end
    end else begin
      // A record first, then a completion of the same cycle, which belongs
      // to the service that wrote the record
      if (meas_valid && ch_index < NUM_L1_CH) begin
        prev[ch_index] <= meas;
        have_prev[ch_index] <= 1'b1;
        applied[ch_index] <= 1'b0;
        records[ch_index] <= records[ch_index] + 1;
        if (check_meas && want.epoch) epochs[ch_index] <= epochs[ch_index] + 1;
        if (check_meas && want.cycles != prev[ch_index].carr_cycles
            && $signed(want.cycles - prev[ch_index].carr_cycles) < 0) begin
          down_wraps <= down_wraps + 1;
        end
      end
      if (cmt_done_valid && int'(cmt_done_ch) < NUM_L1_CH && started[cmt_done_ch]
          && have_prev[cmt_done_ch]) begin
        applied[cmt_done_ch] <= 1'b1;
        apply_carr[cmt_done_ch] <= sent[cmt_done_ch].carr_rate;
        apply_code[cmt_done_ch] <= sent[cmt_done_ch].code_rate;
        applied_count <= applied_count + 1;
      end
      if (dump_valid && int'(dump.ch) < NUM_L1_CH) dumps[dump.ch] <= dumps[dump.ch] + 1;
    end
  end

  initial begin
    send_pairs();
    repeat (40) @(posedge clk);
    for (int c = 0; c < NUM_L1_CH; c++) begin
      $display("channel %0d: %0d records, %0d epochs, %0d dumps", c, records[c], epochs[c], dumps[c]);
    end
    $display("%0d NCO commits applied, %0d falling carrier wraps", applied_count, down_wraps);
    if (records[0] + records[1] != 2 * (PAIRS - START_PAIR)) begin
      $error("record count %0d, expected %0d", records[0] + records[1], 2 * (PAIRS - START_PAIR));
      $display("TEST FAILED");
    end else if (epochs[0] != dumps[0] || epochs[1] != dumps[1]) begin
      $error("dump count differs from the epoch count");
      $display("TEST FAILED");
    end else if (applied_count < 100 || down_wraps < 100) begin
      $error("too few commits or falling wraps");
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  // Host: the failing case of the first proof run starts channel 0 with a
  // small carrier phase and a falling carrier, so its first pair wraps down
  initial begin
    trk_cmt_t word;
    cmt_valid = 1'b0;
    cmt = '0;
    pend = '0;
    gen = '0;
    started = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int c = 0; c < NUM_L1_CH; c++) begin
      word = '0;
      word.kind = CMT_START;
      word.ch = CH_W'(c);
      word.gen = GEN_W'(1);
      word.cfg.code_len = CHIP_W'(CODE_LEN);
      word.nco.carr_rate = c == 0 ? 32'hF000_0000 : random_carr_rate();
      word.nco.code_rate = random_code_rate();
      word.nco.carr_phase = c == 0 ? 32'h0000_0100 : 32'($urandom);
      word.nco.code_frac = 32'($urandom);
      word.start_sc = SC_W'(20 * START_PAIR);
      sent[c] = word.nco;
      gen[c] = GEN_W'(1);
      pend[c] = 1'b1;
      send_commit(word);
    end
    forever begin
      @(posedge clk);
      for (int c = 0; c < NUM_L1_CH; c++) begin
        if (!pend[c] && started[c] && $urandom_range(15) == 0) begin
          word = '0;
          word.kind = CMT_NCO;
          word.ch = CH_W'(c);
          word.gen = GEN_W'(gen[c] + 1'b1);
          word.cfg.code_len = CHIP_W'(CODE_LEN);
          word.nco.carr_rate = random_carr_rate();
          word.nco.code_rate = random_code_rate();
          gen[c] = word.gen;
          pend[c] = 1'b1;
          sent[c].carr_rate = word.nco.carr_rate;
          sent[c].code_rate = word.nco.code_rate;
          send_commit(word);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && cmt_done_valid && int'(cmt_done_ch) < NUM_L1_CH && cmt_done_gen == gen[cmt_done_ch]) begin
      pend[cmt_done_ch] <= 1'b0;
      started[cmt_done_ch] <= 1'b1;
    end
  end

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) overrun == '0);
  a_no_dump_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !dump_drop);

  initial begin
    #(2 * 45 * PAIRS + 2000);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule

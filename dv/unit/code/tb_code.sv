// Unit testbench for gnl_code: chip service traffic, code memory and loads.
module tb_code;
  import gnl_pkg::*;

  parameter int unsigned NUM_CH = 8;
  parameter int unsigned NUM_CFG = 12;
  parameter int unsigned WATCHDOG = 400000;
  localparam int unsigned CODE_CHIPS = 1023;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   cmem_we = 1'b0;
  logic      [      11:0] cmem_addr = '0;
  logic      [      31:0] cmem_wdata = '0;
  logic                   ccfg_we = 1'b0;
  logic      [  CH_W-1:0] ccfg_ch = '0;
  code_cfg_t              ccfg = '0;
  logic                   load_valid = 1'b0;
  code_cfg_t              load_code = '0;
  logic                   load_done;
  logic                   cbuf_we;
  logic      [CHIP_W-1:0] cbuf_addr;
  logic                   cbuf_chip;
  logic                   cmem_ready;
  chip_req_t              chip_req = '0;
  logic                   chip_valid;
  logic      [       1:0] chips;

  always #1 clk = !clk;

  logic                   hold_writing = 1'b0;
  logic                   hold_we;
  logic      [      11:0] hold_addr;
  logic      [      31:0] hold_wdata;

  gnl_code #(
      .NUM_CH    (NUM_CH),
      .CODE_CHIPS(CODE_CHIPS)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cmem_we   (hold_writing ? hold_we : cmem_we),
      .i_cmem_addr (hold_writing ? hold_addr : cmem_addr),
      .i_cmem_wdata(hold_writing ? hold_wdata : cmem_wdata),
      .o_cmem_ready(cmem_ready),
      .i_ccfg_we   (ccfg_we),
      .i_ccfg_ch   (ccfg_ch),
      .i_ccfg      (ccfg),
      .i_load_valid(load_valid),
      .i_load_code (load_code),
      .o_load_done (load_done),
      .o_cbuf_we   (cbuf_we),
      .o_cbuf_addr (cbuf_addr),
      .o_cbuf_chip (cbuf_chip),
      .i_chip_req  (chip_req),
      .o_chip_valid(chip_valid),
      .o_chips     (chips)
  );

  code_cfg_t                   cfg_table           [   NUM_CFG];
  logic                        cbuf                [CODE_CHIPS];
  int                          errors = 0;
  int                          chip_checks = 0;
  int                          load_checks = 0;
  int                          done_pulses = 0;

  // Every done pulse must answer a load
  always @(posedge clk) begin
    if (rst_n && load_done) done_pulses++;
  end
  int                          cycle = 0;

  // Expected chips, CHIP_LAT cycles after each request
  logic      [CHIP_LAT:0]      exp_valid_pipe = '0;
  logic      [CHIP_LAT:0][1:0] exp_chips_pipe = '0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog expired");
      $display("TEST FAILED");
      $finish;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (chip_valid !== exp_valid_pipe[CHIP_LAT]) begin
        $error("cycle %0d: chip valid %b, expected %b", cycle, chip_valid,
               exp_valid_pipe[CHIP_LAT]);
        errors++;
      end else if (chip_valid) begin
        chip_checks++;
        if (chips !== exp_chips_pipe[CHIP_LAT]) begin
          if (errors < 20) begin
            $error("cycle %0d: chips %b, expected %b", cycle, chips, exp_chips_pipe[CHIP_LAT]);
          end
          errors++;
        end
      end
    end
    if (cbuf_we) begin
      cbuf[cbuf_addr] <= cbuf_chip;
    end
  end

  // Loads complete in order, each checked against its line
  int load_file;
  int load_count;
  int load_index;
  string load_bits;

  task automatic read_load();
    void'($fscanf(load_file, "%h %s\n", load_index, load_bits));
  endtask

  task automatic check_load();
    int mismatches;
    @(posedge clk);
    mismatches = 0;
    for (int k = 0; k < CODE_CHIPS; k++) begin
      if (cbuf[k] !== logic'(load_bits[k] == "1")) begin
        mismatches++;
      end
    end
    if (mismatches != 0) begin
      $error("load of configuration %0d: %0d chips differ", load_index, mismatches);
      errors++;
    end
    load_checks++;
  endtask

  // Host writes held off by a full write buffer, first with the chip service
  // reading their bank every cycle, then at the full tracking load
  localparam int unsigned HOLD_WRITES = 16;
  localparam int unsigned HOLD_LIMIT = 124;

  function automatic logic [31:0] word_data(input int word);
    return 32'(word) * 32'h9E37_79B9 ^ 32'h5A5A_0F0F;
  endfunction

  function automatic code_cfg_t one_word_cfg(input int word);
    code_cfg_t cfg;
    cfg = '0;
    cfg.use_mem = 1'b1;
    cfg.mem_base = 12'(word);
    cfg.code_len = CHIP_W'(32);
    return cfg;
  endfunction

  // One cycle of requests with their expected chips
  task automatic step(input logic valid, input int ch, input logic [1:0] advance,
                      input logic restart, input logic [1:0] expect_chips);
    chip_req.valid   <= valid;
    chip_req.ch      <= CH_W'(ch);
    chip_req.advance <= advance;
    chip_req.restart <= restart;
    exp_valid_pipe   <= {exp_valid_pipe[CHIP_LAT-1:0], valid};
    exp_chips_pipe   <= {exp_chips_pipe[CHIP_LAT-1:0], expect_chips};
    @(posedge clk);
  endtask

  int hold_sent = 0;
  int hold_wait = 0;
  int hold_phase = 0;
  int hold_last_phase = 0;
  int hold_worst[2] = '{0, 0};

  // Host side: the next word goes as soon as the buffer has room. A hold is
  // counted from the cycle a word is ready until the cycle it is taken.
  always @(posedge clk) begin
    hold_last_phase <= hold_phase;
    if (hold_writing && hold_sent < HOLD_WRITES) begin
      if (hold_we) begin
        hold_sent <= hold_sent + 1;
        hold_wait <= 0;
      end else if (hold_phase != hold_last_phase) begin
        hold_wait <= 1;
      end else begin
        hold_wait <= hold_wait + 1;
        if (hold_wait + 1 > hold_worst[hold_phase]) hold_worst[hold_phase] <= hold_wait + 1;
      end
    end
  end

  // A write may follow any cycle in which o_cmem_ready was high
  logic ready_q = 1'b0;

  always @(posedge clk) ready_q <= rst_n && cmem_ready;

  always_comb begin
    hold_we    = hold_writing && hold_sent < HOLD_WRITES && ready_q;
    hold_addr  = 12'(200 + 2 * hold_sent);
    hold_wdata = word_data(200 + 2 * hold_sent);
  end

  task automatic test_cmem_hold();
    int queue;
    int busy;
    int run;
    int worst_run;
    int stalled;
    logic [31:0] data;

    // Eight channels, each parked on chip 0 of its own even word
    for (int ch = 0; ch < NUM_CH; ch++) begin
      ccfg_we <= 1'b1;
      ccfg_ch <= CH_W'(ch);
      ccfg    <= one_word_cfg(100 + 2 * ch);
      @(posedge clk);
    end
    ccfg_we <= 1'b0;
    for (int w = 100; w < 116; w++) begin
      cmem_we    <= 1'b1;
      cmem_addr  <= 12'(w);
      cmem_wdata <= word_data(w);
      @(posedge clk);
    end
    cmem_we <= 1'b0;
    repeat (10) @(posedge clk);

    // Bank 0 read every cycle: four words enter the buffer, the rest wait. The
    // writer starts once the first read reaches the bank.
    for (int t = 0; t < 400; t++) begin
      int ch;
      if (t == 2) begin
        @(negedge clk);
        hold_writing = 1'b1;
      end
      ch = t % NUM_CH;
      data = word_data(100 + 2 * ch);
      step(1'b1, ch, 2'd0, t < NUM_CH, {data[1], data[0]});
    end
    if (hold_sent != 4 || cmem_ready) begin
      $error("with bank 0 busy: %0d writes taken, ready %b", hold_sent, cmem_ready);
      errors++;
    end
    stalled = hold_worst[0];
    hold_phase = 1;

    // Full tracking load: an L1 pair of 48 services every 240 cycles, an L5 pair of 24 every 48
    queue = 0;
    worst_run = 0;
    run = 0;
    for (int t = 0; t < 2400; t++) begin
      int ch;
      if (t % 240 == 0) queue += 48;
      if (t % 48 == 0) queue += 24;
      busy = queue > 0;
      if (busy) queue--;
      run = busy ? run + 1 : 0;
      if (run > worst_run) worst_run = run;
      ch = t % NUM_CH;
      data = word_data(100 + 2 * ch);
      step(logic'(busy), ch, 2'd0, 1'b0, busy ? {data[1], data[0]} : 2'b00);
    end
    step(1'b0, 0, 2'd0, 1'b0, 2'b00);
    repeat (CHIP_LAT + 2) step(1'b0, 0, 2'd0, 1'b0, 2'b00);
    hold_writing = 1'b0;
    $display("held %0d cycles with bank 0 busy, longest hold %0d at full load (longest request run %0d)",
             stalled, hold_worst[1], worst_run);
    if (hold_sent != HOLD_WRITES || hold_worst[1] > HOLD_LIMIT) begin
      $error("at full load: %0d of %0d writes taken, longest hold %0d", hold_sent, HOLD_WRITES,
             hold_worst[1]);
      errors++;
    end

    // Every held word reached the memory, read back through the chip service
    for (int n = 0; n < HOLD_WRITES; n++) begin
      int word;
      word = 200 + 2 * n;
      data = word_data(word);
      ccfg_we <= 1'b1;
      ccfg_ch <= '0;
      ccfg    <= one_word_cfg(word);
      step(1'b0, 0, 2'd0, 1'b0, 2'b00);
      ccfg_we <= 1'b0;
      for (int k = 0; k < 32; k += 2) begin
        step(1'b1, 0, 2'd2, k == 0, {data[k+1], data[k]});
        repeat (3) step(1'b0, 0, 2'd0, 1'b0, 2'b00);
      end
    end
    repeat (CHIP_LAT + 1) step(1'b0, 0, 2'd0, 1'b0, 2'b00);
  endtask

  initial begin
    int cfg_file;
    int cmem_file;
    int traffic_file;
    logic [127:0] cfg_bits;
    int word;
    int data;
    int fields[15];

    if ($test$plusargs("cmem_hold")) begin
      repeat (5) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      test_cmem_hold();
      $display("%0d chip responses checked, %0d errors", chip_checks, errors);
      if (errors == 0 && chip_checks > 2000) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
      wait (1'b0);
    end

    cfg_file = $fopen("cfg.hex", "r");
    cmem_file = $fopen("cmem.hex", "r");
    traffic_file = $fopen("traffic.txt", "r");
    load_file = $fopen("loads.txt", "r");
    if (cfg_file == 0 || cmem_file == 0 || traffic_file == 0 || load_file == 0) begin
      $error("vector files missing");
      $display("TEST FAILED");
      $finish;
    end
    for (int k = 0; k < NUM_CFG; k++) begin
      void'($fscanf(cfg_file, "%h\n", cfg_bits));
      cfg_table[k] = code_cfg_t'(cfg_bits);
    end
    void'($fscanf(load_file, "%d\n", load_count));

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Configuration and code memory, one write a cycle
    for (int ch = 0; ch < NUM_CH; ch++) begin
      ccfg_we <= 1'b1;
      ccfg_ch <= CH_W'(ch);
      ccfg    <= cfg_table[ch];
      @(posedge clk);
    end
    ccfg_we <= 1'b0;
    while ($fscanf(
        cmem_file, "%h %h\n", word, data
    ) == 2) begin
      cmem_we    <= 1'b1;
      cmem_addr  <= 12'(word);
      cmem_wdata <= data;
      @(posedge clk);
    end
    cmem_we <= 1'b0;
    repeat (10) @(posedge clk);

    // Traffic
    read_load();
    fork
      begin
        while ($fscanf(
            traffic_file,
            "%d %h %d %d %d %h %h %d %h %h %d %h %d %d %d\n",
            fields[0],
            fields[1],
            fields[2],
            fields[3],
            fields[4],
            fields[5],
            fields[6],
            fields[7],
            fields[8],
            fields[9],
            fields[10],
            fields[11],
            fields[12],
            fields[13],
            fields[14]
        ) == 15) begin
          rst_n            <= !fields[14][0];
          chip_req.valid   <= fields[0][0];
          chip_req.ch      <= CH_W'(fields[1]);
          chip_req.advance <= 2'(fields[2]);
          chip_req.restart <= fields[3][0];
          ccfg_we          <= fields[4][0];
          ccfg_ch          <= CH_W'(fields[5]);
          ccfg             <= cfg_table[fields[6]];
          cmem_we          <= fields[7][0];
          cmem_addr        <= 12'(fields[8]);
          cmem_wdata       <= fields[9];
          if (fields[14][0]) begin
            load_valid <= 1'b0;
          end else if (fields[10][0]) begin
            load_valid <= 1'b1;
            load_code  <= cfg_table[fields[11]];
          end else if (load_done) begin
            load_valid <= 1'b0;
          end
          // A reset drops every request in flight
          if (fields[14][0]) begin
            exp_valid_pipe <= '0;
            exp_chips_pipe <= '0;
          end else begin
            exp_valid_pipe <= {exp_valid_pipe[CHIP_LAT-1:0], fields[12][0]};
            exp_chips_pipe <= {exp_chips_pipe[CHIP_LAT-1:0], 2'(fields[13])};
          end
          @(posedge clk);
        end
        chip_req <= '0;
        ccfg_we  <= 1'b0;
        cmem_we  <= 1'b0;
        for (int k = 0; k <= CHIP_LAT; k++) begin
          exp_valid_pipe <= {exp_valid_pipe[CHIP_LAT-1:0], 1'b0};
          exp_chips_pipe <= {exp_chips_pipe[CHIP_LAT-1:0], 2'b00};
          @(posedge clk);
        end
      end
      begin
        // The load started during traffic
        @(posedge load_done);
        check_load();
      end
    join
    load_valid <= 1'b0;

    // Quiet loads, the request held until done or a single-cycle pulse in turn
    for (int k = 1; k < load_count; k++) begin
      read_load();
      load_valid <= 1'b1;
      load_code  <= cfg_table[load_index];
      @(posedge clk);
      if (k % 2 == 0) begin
        load_valid <= 1'b0;
      end
      while (!load_done) @(posedge clk);
      // A held request stays up a few cycles past done and must not load twice
      if (k % 2 == 1) begin
        repeat (3) @(posedge clk);
      end
      load_valid <= 1'b0;
      @(posedge clk);
      check_load();
    end

    if (done_pulses != load_checks) begin
      $error("%0d done pulses for %0d loads", done_pulses, load_checks);
      errors++;
    end

    if (chip_checks < 40000 || load_checks != load_count) begin
      $error("only %0d chip checks and %0d loads", chip_checks, load_checks);
      errors++;
    end
    $display("%0d chip responses and %0d loads checked, %0d errors", chip_checks, load_checks,
             errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

// Unit testbench for gnl_imit, checked against the model's expected file
module tb_imit;
  import gnl_pkg::*;

  localparam int unsigned IMIT_LAT = 9;
  localparam int unsigned MAX_SAMPLES = 65536;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  imit_cfg_t    cfg;
  imit_status_t status;
  logic         in_valid = 1'b0;
  iq_t          in_smp = '0;
  logic         blank_valid;
  logic         blank;
  logic         out_valid;
  iq_t          out_smp;
  logic         out_blank;

  always #1 clk = ~clk;

  gnl_imit dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .o_status     (status),
      .i_valid      (in_valid),
      .i_smp        (in_smp),
      .o_blank_valid(blank_valid),
      .o_blank      (blank),
      .o_valid      (out_valid),
      .o_smp        (out_smp),
      .o_smp_blank  (out_blank)
  );

  // Stimulus and expected values
  int     num_samples;
  int     stim_gap        [MAX_SAMPLES];
  int     stim_i          [MAX_SAMPLES];
  int     stim_q          [MAX_SAMPLES];
  int     exp_blank       [MAX_SAMPLES];
  int     exp_i           [MAX_SAMPLES];
  int     exp_q           [MAX_SAMPLES];
  int     exp_status      [          5];
  int     errors = 0;
  longint cycle = 0;
  longint in_cycle        [          $];
  longint out_cycle       [          $];
  int     blank_index = 0;
  int     out_index = 0;
  bit     checking = 1'b0;
  int     trace_fd;
  int     out_fd;

  task automatic load_files();
    int fd;
    int fields[12];
    fd = $fopen("imit_cfg.txt", "r");
    if (fd == 0) $fatal(1, "imit_cfg.txt missing");
    for (int k = 0; k < 12; k++) void'($fscanf(fd, "%d", fields[k]));
    $fclose(fd);
    cfg                    = '0;
    cfg.blank_en           = fields[0][0];
    cfg.blank_thresh       = fields[1][8:0];
    cfg.blank_holdoff      = fields[2][7:0];
    cfg.notch_en           = {fields[4][0], fields[3][0]};
    cfg.notch_track        = {fields[6][0], fields[5][0]};
    cfg.notch_freq_init[0] = fields[7][15:0];
    cfg.notch_freq_init[1] = fields[8][15:0];
    cfg.notch_mu_log2      = fields[9][3:0];
    cfg.notch_rho_log2     = fields[10][3:0];
    num_samples            = fields[11];
    if (num_samples > MAX_SAMPLES) $fatal(1, "too many samples");

    fd = $fopen("imit_stim.txt", "r");
    if (fd == 0) $fatal(1, "imit_stim.txt missing");
    for (int k = 0; k < num_samples; k++) begin
      if ($fscanf(fd, "%d %d %d", stim_gap[k], stim_i[k], stim_q[k]) != 3)
        $fatal(1, "short stimulus");
    end
    $fclose(fd);

    fd = $fopen("imit_exp.txt", "r");
    if (fd == 0) $fatal(1, "imit_exp.txt missing");
    for (int k = 0; k < num_samples; k++) begin
      if ($fscanf(fd, "%d %d %d", exp_blank[k], exp_i[k], exp_q[k]) != 3)
        $fatal(1, "short expected file");
    end
    for (int k = 0; k < 5; k++) void'($fscanf(fd, "%d", exp_status[k]));
    $fclose(fd);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Blank feedback, exactly BLANK_LAT after the sample
  always @(posedge clk) begin
    if (rst_n && blank_valid && checking) begin
      if (in_cycle.size() == 0) begin
        $error("blank decision without a sample");
        errors++;
      end else begin
        longint t_in;
        t_in = in_cycle.pop_front();
        if (cycle - t_in != BLANK_LAT) begin
          $error("blank latency %0d at sample %0d", cycle - t_in, blank_index);
          errors++;
        end
        if (int'(blank) != exp_blank[blank_index]) begin
          $error("blank %0b, expected %0d at sample %0d", blank, exp_blank[blank_index],
                 blank_index);
          errors++;
        end
      end
      blank_index++;
    end
  end

  // Output samples
  always @(posedge clk) begin
    if (rst_n && out_valid && checking) begin
      longint t_in;
      t_in = out_cycle.pop_front();
      if (cycle - t_in != IMIT_LAT) begin
        $error("output latency %0d at sample %0d", cycle - t_in, out_index);
        errors++;
      end
      if (int'(out_smp.i) != exp_i[out_index] || int'(out_smp.q) != exp_q[out_index]
          || int'(out_blank) != exp_blank[out_index]) begin
        if (errors < 20) begin
          $error("sample %0d: got %0d %0d %0b, expected %0d %0d %0d", out_index, out_smp.i,
                 out_smp.q, out_blank, exp_i[out_index], exp_q[out_index], exp_blank[out_index]);
        end
        errors++;
      end
      $fdisplay(out_fd, "%0d %0d %0d", out_blank, int'(out_smp.i), int'(out_smp.q));
      $fdisplay(trace_fd, "%0d %0d %0d %0d", status.notch_freq[0], status.notch_freq[1],
                status.notch_depth[0], status.notch_depth[1]);
      out_index++;
    end
  end

  task automatic drive(int count, bit record);
    for (int k = 0; k < count; k++) begin
      repeat (stim_gap[k] - 1) @(posedge clk);
      in_valid <= 1'b1;
      in_smp.i <= SMP_W'(stim_i[k]);
      in_smp.q <= SMP_W'(stim_q[k]);
      if (record) begin
        in_cycle.push_back(cycle + 1);
        out_cycle.push_back(cycle + 1);
      end
      @(posedge clk);
      in_valid <= 1'b0;
    end
  endtask

  // Watchdog
  initial begin
    #(2 * (64'd200 * MAX_SAMPLES + 100000));
    $error("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    int mid_reset;
    load_files();
    out_fd   = $fopen("imit_out.txt", "w");
    trace_fd = $fopen("imit_trace.txt", "w");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Optional reset in mid-traffic, then the checked run from a clean state
    if ($value$plusargs("midreset=%d", mid_reset)) begin
      drive(mid_reset, 1'b0);
      rst_n <= 1'b0;
      @(posedge clk);
      rst_n <= 1'b1;
    end

    checking = 1'b1;
    drive(num_samples, 1'b1);
    repeat (60) @(posedge clk);

    if (out_index != num_samples || blank_index != num_samples) begin
      $error("saw %0d outputs and %0d blank decisions for %0d samples", out_index, blank_index,
             num_samples);
      errors++;
    end
    if (int'(status.blank_count) != exp_status[0]) begin
      $error("blank_count %0d, expected %0d", status.blank_count, exp_status[0]);
      errors++;
    end
    for (int n = 0; n < NUM_NOTCH; n++) begin
      if (int'(status.notch_freq[n]) != exp_status[1+n]) begin
        $error("notch %0d freq %0d, expected %0d", n, status.notch_freq[n], exp_status[1+n]);
        errors++;
      end
      if (int'(status.notch_depth[n]) != exp_status[3+n]) begin
        $error("notch %0d depth %0d, expected %0d", n, status.notch_depth[n], exp_status[3+n]);
        errors++;
      end
    end
    $display("samples %0d blank_count %0d freq %0d %0d depth %0d %0d errors %0d", num_samples,
             status.blank_count, status.notch_freq[0], status.notch_freq[1], status.notch_depth[0],
             status.notch_depth[1], errors);
    $fclose(out_fd);
    $fclose(trace_fd);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

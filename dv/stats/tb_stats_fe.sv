// Sample path harness for the interference trials, several trials side by side on shared clocks.
module tb_stats_fe #(
    parameter int unsigned PATHS = 4
);

  // The sample clock is a little slower than a third of the core clock, so the
  // FIFO never fills and its phase walks through every core edge.
  logic core_clk = 1'b0;
  logic sample_clk = 1'b0;
  logic core_rst_n_in = 1'b0;
  logic sample_rst_n_in = 1'b0;

  always #1018 core_clk = !core_clk;
  always begin
    #3058 sample_clk = 1'b1;
    #3057 sample_clk = 1'b0;
  end

  // Trials FIRST to FIRST + COUNT - 1, one per path. A path is a whole sample
  // path of its own, so every trial runs exactly as it would alone, and the
  // paths share only the clocks and the scheduling cost of each edge.
  int first_trial;
  int count;
  logic [PATHS-1:0] active;
  logic [PATHS-1:0] done;
  logic [PATHS-1:0] failed;

  initial begin
    if (!$value$plusargs("TRIAL=%d", first_trial)) first_trial = 0;
    if (!$value$plusargs("COUNT=%d", count)) count = 1;
    if (count < 1 || count > int'(PATHS)) $fatal(1, "COUNT=%0d, the harness has %0d paths", count, PATHS);
    for (int p = 0; p < int'(PATHS); p++) active[p] = p < count;
  end

  for (genvar p = 0; p < PATHS; p++) begin : g_path
    tb_stats_fe_path #(
        .INDEX(p)
    ) u_path (
        .i_core_clk    (core_clk),
        .i_sample_clk  (sample_clk),
        .i_core_rst_n  (core_rst_n_in),
        .i_sample_rst_n(sample_rst_n_in),
        .o_done        (done[p]),
        .o_failed      (failed[p])
    );
  end

  initial begin
    repeat (8) @(posedge core_clk);
    core_rst_n_in   <= 1'b1;
    sample_rst_n_in <= 1'b1;

    wait ((done | ~active) == '1);
    if ((failed & active) != '0) $display("TEST FAILED: trials %b of %0d from %0d", failed & active, count,
                                          first_trial);
    else $display("TEST PASSED");
    $finish;
  end

endmodule

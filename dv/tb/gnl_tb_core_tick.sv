// Core millisecond tick for harnesses without gnl_time, made as gnl_time makes it in gnl_top
module gnl_tb_core_tick #(
    parameter int unsigned PERIOD = gnl_pkg::CORE_MS_CYCLES
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_tick
);

  int unsigned count = 0;
  int unsigned period = PERIOD;

  // +CORE_MS=N sets the period at run time, so that one build serves tests of several periods
  initial void'($value$plusargs("CORE_MS=%d", period));

  assign o_tick = count == period - 1;

  always @(posedge i_clk) begin
    if (!i_rst_n || o_tick) count <= 0;
    else count <= count + 1;
  end

endmodule

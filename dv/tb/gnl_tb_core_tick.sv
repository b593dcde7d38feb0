// Core millisecond tick for harnesses without gnl_time, made as gnl_time makes it in gnl_top
module gnl_tb_core_tick #(
    parameter int unsigned PERIOD = gnl_pkg::CORE_MS_CYCLES
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_tick
);

  int unsigned count = 0;

  assign o_tick = count == PERIOD - 1;

  always @(posedge i_clk) begin
    if (!i_rst_n || o_tick) count <= 0;
    else count <= count + 1;
  end

endmodule

// Proof model of gnl_sync_bit whose first flop may resolve a fresh change late
module gnl_sync_bit #(
    parameter int unsigned STAGES    = 2,
    parameter bit          RESET_VAL = 1'b0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_d,
    output logic o_q
);

  logic [STAGES-1:0] sync_r;

  // The input as it was one solver step ago. This flop has a constant clock,
  // which clock_tick.v turns into a flop that loads in every step.
  logic step_clk;
  logic d_before;

  assign step_clk = 1'b1;

  always_ff @(posedge step_clk) d_before <= i_d;

  // Left undriven, and the script's setundef makes it a free input, so a
  // change made in the step just before an edge may be taken one edge late.
  logic late;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_r <= {STAGES{RESET_VAL}};
    end else begin
      sync_r <= {sync_r[STAGES-2:0], late ? d_before : i_d};
    end
  end

  assign o_q = sync_r[STAGES-1];

endmodule

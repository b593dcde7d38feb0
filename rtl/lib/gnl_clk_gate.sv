// Integrated clock gate model
module gnl_clk_gate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_gclk
);

  // The enable latch is intended. It is open while the clock is low, so the
  // gated clock never glitches, and it stands for the library's gating cell.
  // It must stay the only latch in the design.
  logic en_latch;

  always_latch begin
    if (!i_clk) begin
      en_latch = i_en | i_test_en;
    end
  end

  assign o_gclk = i_clk & en_latch;

endmodule

// Proof model of gnl_sync_bit whose first stage may see a change one edge late
module gnl_sync_bit #(
    parameter int unsigned STAGES    = 2,
    parameter bit          RESET_VAL = 1'b0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_d,
    output logic o_q
);

  (* anyseq *)logic              late;

  logic [STAGES-1:0] sync_r;
  logic              late_r;
  logic              hold;

  // A first stage that went metastable may settle to the old value, but the
  // new value is caught at the next edge.
  assign hold = late && !late_r && (i_d != sync_r[0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_r <= {STAGES{RESET_VAL}};
      late_r <= 1'b0;
    end else begin
      sync_r <= {sync_r[STAGES-2:0], hold ? sync_r[0] : i_d};
      late_r <= hold;
    end
  end

  assign o_q = sync_r[STAGES-1];

endmodule

// Behavioural model of an ASAP7 fakeram: one port, no write mask. The read
// word is good for one cycle after a read only, and unknown after a write or
// an idle cycle, so a wrapper that relies on the output holding fails.
module gnl_tb_fakeram #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned BITS  = 32,
    parameter string       NAME  = "fakeram"
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(WORDS)-1:0] addr_in,
    input  logic [         BITS-1:0] wd_in,
    output logic [         BITS-1:0] rd_out
);

  logic [BITS-1:0] mem[WORDS];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end else begin
      rd_out <= 'x;
    end
  end

  // Pin checks
  a_known_ce :
  assert property (@(posedge clk) !$isunknown(ce_in) || $isunknown($past(ce_in)))
  else $error("%s %m: ce_in unknown", NAME);

  a_known_access :
  assert property (@(posedge clk) (ce_in === 1'b1) |-> !$isunknown({we_in, addr_in}))
  else $error("%s %m: access with unknown we_in or addr_in", NAME);

endmodule

// Behavioural model of an ASAP7 fakeregfile: one write port with a bit mask
// and one read port. The read word is good for one cycle after a read only,
// and a read of the word written in the same cycle returns unknown data.
module gnl_tb_fakeregfile #(
    parameter int unsigned WORDS = 128,
    parameter int unsigned BITS  = 64,
    parameter string       NAME  = "fakeregfile"
) (
    input  logic                     wclk,
    input  logic                     rclk,
    input  logic                     wen_in,
    input  logic                     ren_in,
    input  logic [$clog2(WORDS)-1:0] waddr_in,
    input  logic [$clog2(WORDS)-1:0] raddr_in,
    input  logic [         BITS-1:0] wdata_in,
    input  logic [         BITS-1:0] wmask_in,
    output logic [         BITS-1:0] rdata_out
);

  logic [BITS-1:0] mem[WORDS];

  // Write port
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // Read port
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  // Pin checks
  a_known_enables :
  assert property (@(posedge wclk) !$isunknown(
      {wen_in, ren_in}
  ) || $isunknown(
      $past({wen_in, ren_in})
  ))
  else $error("%s %m: enable unknown", NAME);

  a_known_write :
  assert property (@(posedge wclk) (wen_in === 1'b1) |-> !$isunknown({waddr_in, wmask_in}))
  else $error("%s %m: write with unknown address or mask", NAME);

  a_known_read :
  assert property (@(posedge rclk) (ren_in === 1'b1) |-> !$isunknown(raddr_in))
  else $error("%s %m: read with unknown address", NAME);

endmodule

// Simulation model of fakeregfile_64x64, with the macro's own ports
module fakeregfile_64x64 (
    input  logic        wclk,
    input  logic        rclk,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 5:0] waddr_in,
    input  logic [ 5:0] raddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  gnl_tb_fakeregfile #(
      .WORDS(64),
      .BITS (64),
      .NAME ("fakeregfile_64x64")
  ) u_model (
      .wclk     (wclk),
      .rclk     (rclk),
      .wen_in   (wen_in),
      .ren_in   (ren_in),
      .waddr_in (waddr_in),
      .raddr_in (raddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rdata_out(rdata_out)
  );

endmodule

// Simulation model of fakeregfile_32x46, with the macro's own ports
module fakeregfile_32x46 (
    input  logic        wclk,
    input  logic        rclk,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 4:0] waddr_in,
    input  logic [ 4:0] raddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    output logic [45:0] rdata_out
);

  gnl_tb_fakeregfile #(
      .WORDS(32),
      .BITS (46),
      .NAME ("fakeregfile_32x46")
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

// Simulation model of the PDK macro fakeregfile_64x64
module fakeregfile_64x64 (
    input         rclk,
    input         wclk,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out
);

  kn_fakeregfile_model #(
      .BITS (64),
      .DEPTH(64)
  ) model (
      .rclk     (rclk),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule

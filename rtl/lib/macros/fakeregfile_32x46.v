// Simulation model of the PDK macro fakeregfile_32x46
module fakeregfile_32x46 (
    input         rclk,
    input         wclk,
    input         wen_in,
    input  [ 4:0] waddr_in,
    input  [45:0] wdata_in,
    input  [45:0] wmask_in,
    input         ren_in,
    input  [ 4:0] raddr_in,
    output [45:0] rdata_out
);

  kn_fakeregfile_model #(
      .BITS (46),
      .DEPTH(32)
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

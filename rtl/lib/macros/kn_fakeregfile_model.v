// Behaviour shared by the macro simulation models; the output goes unknown
// on every cycle without a read, so the wrappers never rely on a held output
module kn_fakeregfile_model #(
    parameter BITS  = 64,
    parameter DEPTH = 64
) (
    input                          rclk,
    input                          wclk,
    input                          wen_in,
    input      [$clog2(DEPTH)-1:0] waddr_in,
    input      [         BITS-1:0] wdata_in,
    input      [         BITS-1:0] wmask_in,
    input                          ren_in,
    input      [$clog2(DEPTH)-1:0] raddr_in,
    output reg [         BITS-1:0] rdata_out
);

  reg [BITS-1:0] memory[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= memory[raddr_in];
    else rdata_out <= {BITS{1'bx}};
  end

endmodule

// One fakeregfile tile of kn_ram_1r1w, picked by shape number
module kn_ram_1r1w_tile #(
    parameter SHAPE = 0
) (
    input                                 clk,
    input                                 wen,
    input  [  ((SHAPE == 0) ? 6 : 5)-1:0] waddr,
    input  [((SHAPE == 0) ? 64 : 46)-1:0] wdata,
    input                                 ren,
    input  [  ((SHAPE == 0) ? 6 : 5)-1:0] raddr,
    output [((SHAPE == 0) ? 64 : 46)-1:0] rdata
);

  // Every bit is written, so the mask is tied high
  generate
    case (SHAPE)
      0: begin : g_64x64
        fakeregfile_64x64 macro (
            .rclk     (clk),
            .wclk     (clk),
            .wen_in   (wen),
            .waddr_in (waddr),
            .wdata_in (wdata),
            .wmask_in ({64{1'b1}}),
            .ren_in   (ren),
            .raddr_in (raddr),
            .rdata_out(rdata)
        );
      end
      default:
      begin : g_32x46
        fakeregfile_32x46 macro (
            .rclk     (clk),
            .wclk     (clk),
            .wen_in   (wen),
            .waddr_in (waddr),
            .wdata_in (wdata),
            .wmask_in ({46{1'b1}}),
            .ren_in   (ren),
            .raddr_in (raddr),
            .rdata_out(rdata)
        );
      end
    endcase
  endgenerate

endmodule

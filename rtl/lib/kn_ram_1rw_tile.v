// One fakeram tile of kn_ram_1rw, picked by shape number
module kn_ram_1rw_tile #(
    parameter SHAPE = 0
) (
    input clk,
    input ce,
    input we,
    input [((SHAPE == 0) ? 11 : (SHAPE == 2) ? 6 : (SHAPE == 3) ? 7 : 8)-1:0] addr,
    input  [((SHAPE == 0) ? 39 : (SHAPE == 3) ? 64 : (SHAPE == 4) ? 32 : (SHAPE == 5) ? 34 : 256)-1:0] wdata,
    output [((SHAPE == 0) ? 39 : (SHAPE == 3) ? 64 : (SHAPE == 4) ? 32 : (SHAPE == 5) ? 34 : 256)-1:0] rdata
);

  generate
    case (SHAPE)
      0: begin : g_2048x39
        fakeram7_2048x39 macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      1: begin : g_256x256
        fakeram7_256x256 macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      2: begin : g_64x256
        fakeram7_64x256 macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      3: begin : g_128x64
        fakeram7_128x64 macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      4: begin : g_256x32
        fakeram7_256x32 macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      default:
      begin : g_256x34
        fakeram7_256x34 macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
    endcase
  endgenerate

endmodule

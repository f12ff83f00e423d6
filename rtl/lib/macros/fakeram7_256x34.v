// Simulation model of the PDK macro fakeram7_256x34
module fakeram7_256x34 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 7:0] addr_in,
    input  [33:0] wd_in,
    output [33:0] rd_out
);

  kn_fakeram_model #(
      .BITS (34),
      .DEPTH(256)
  ) model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

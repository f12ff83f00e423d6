// Checker bound to kn_host: AXI4-Lite handshakes and register write rules
module kn_host_chk (
    input        clk,
    input        rst_n,
    input        s_axil_awready,
    input        s_axil_wready,
    input        s_axil_bvalid,
    input        s_axil_bready,
    input [ 1:0] s_axil_bresp,
    input        s_axil_arready,
    input        s_axil_rvalid,
    input        s_axil_rready,
    input [31:0] s_axil_rdata,
    input [15:0] ring_enable,
    input [15:0] ring_busy,
    input [15:0] ring_clear,
    input        engine_idle,
    input        cfg_invalidate
);

  // No transfer is accepted or offered in reset
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready &&
                   !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid)
  else $error("kn_host_chk: a ready or valid is high in reset");

  // Responses are held until taken
  kn_hs_chk #(
      .WIDTH(2)
  ) write_response (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_axil_bvalid),
      .ready(s_axil_bready),
      .data (s_axil_bresp)
  );

  kn_hs_chk #(
      .WIDTH(32)
  ) read_response (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_axil_rvalid),
      .ready(s_axil_rready),
      .data (s_axil_rdata)
  );

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bresp != 2'b01 && s_axil_bresp != 2'b11)
  else $error("kn_host_chk: write response is neither OKAY nor SLVERR");

  // A ring is cleared only while disabled and idle
  for (genvar q = 0; q < 16; q++) begin : g_ring
    assert property (@(posedge clk) disable iff (!rst_n) ring_clear[q] |-> $past(
        !ring_enable[q] && !ring_busy[q]
    ))
    else $error("kn_host_chk: ring %0d cleared while enabled or busy", q);
  end

  // Index writes land only while the engine is idle
  assert property (@(posedge clk) disable iff (!rst_n) cfg_invalidate |-> $past(engine_idle))
  else $error("kn_host_chk: index write accepted while the engine was busy");

endmodule

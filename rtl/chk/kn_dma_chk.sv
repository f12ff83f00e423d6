// Checker bound to kn_dma: host AXI4 rules and the internal hand-offs
`include "kn_defs.vh"

module kn_dma_chk (
    input                       clk,
    input                       rst_n,
    input                       awvalid,
    input                       awready,
    input [`KN_HOST_ADDR_W-1:0] awaddr,
    input [  `KN_HOST_ID_W-1:0] awid,
    input [                7:0] awlen,
    input [                2:0] awsize,
    input [                1:0] awburst,
    input                       wvalid,
    input                       wready,
    input [`KN_HOST_DATA_W-1:0] wdata,
    input [`KN_HOST_STRB_W-1:0] wstrb,
    input                       wlast,
    input                       bready,
    input                       arvalid,
    input                       arready,
    input [`KN_HOST_ADDR_W-1:0] araddr,
    input [  `KN_HOST_ID_W-1:0] arid,
    input [                7:0] arlen,
    input [                2:0] arsize,
    input [                1:0] arburst,
    input                       rready,
    input                       alloc_valid,
    input                       alloc_ready,
    input [     `KN_RING_W-1:0] alloc_ring,
    input                       desc_valid,
    input                       desc_ready,
    input [     `KN_RING_W-1:0] desc_ring,
    input [     `KN_RIDX_W-1:0] desc_seq,
    input [    `KN_EPOCH_W-1:0] desc_epoch,
    input [     `KN_DESC_W-1:0] desc_data,
    input                       desc_error,
    input                       rdata_valid,
    input                       rdata_ready,
    input [`KN_HOST_DATA_W-1:0] rdata_data,
    input                       rdata_last,
    input                       rdata_error,
    input                       rd_valid,
    input                       rd_ready,
    input [`KN_HOST_ADDR_W-1:0] rd_addr,
    input [                4:0] rd_beats,
    input                       wr_valid,
    input                       wr_ready,
    input                       err_valid,
    input [      `KN_RINGS-1:0] ring_fetching
);

  // Handshakes
  kn_hs_chk #(
      .WIDTH(`KN_HOST_ADDR_W + `KN_HOST_ID_W + 13)
  ) aw_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(awvalid),
      .ready(awready),
      .data ({awaddr, awid, awlen, awsize, awburst})
  );

  kn_hs_chk #(
      .WIDTH(`KN_HOST_DATA_W + `KN_HOST_STRB_W + 1)
  ) w_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(wvalid),
      .ready(wready),
      .data ({wdata, wstrb, wlast})
  );

  kn_hs_chk #(
      .WIDTH(`KN_HOST_ADDR_W + `KN_HOST_ID_W + 13)
  ) ar_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(arvalid),
      .ready(arready),
      .data ({araddr, arid, arlen, arsize, arburst})
  );

  kn_hs_chk #(
      .WIDTH(`KN_RING_W)
  ) alloc_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(alloc_valid),
      .ready(alloc_ready),
      .data (alloc_ring)
  );

  kn_hs_chk #(
      .WIDTH(`KN_RING_W + `KN_RIDX_W + `KN_EPOCH_W + `KN_DESC_W + 1)
  ) desc_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(desc_valid),
      .ready(desc_ready),
      .data ({desc_ring, desc_seq, desc_epoch, desc_data, desc_error})
  );

  kn_hs_chk #(
      .WIDTH(`KN_HOST_DATA_W + 2)
  ) rdata_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rdata_valid),
      .ready(rdata_ready),
      .data ({rdata_data, rdata_last, rdata_error})
  );

  // Burst shape: 32-byte beats, INCR, at most 16, never across 4 KB
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arsize == 3'd5 && arburst == 2'b01 && arlen < 8'd16)
  else $error("kn_dma_chk: AR size, burst or length out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> araddr[4:0] == 5'd0 &&
      ({1'b0, araddr[11:0]} + ({5'd0, arlen} + 13'd1) * 13'd32) <= 13'd4096)
  else $error("kn_dma_chk: read burst at %h, %0d beats, crosses 4 KB", araddr, arlen + 1);

  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid && arid != 0 |-> arlen == 8'd1 && araddr[5:0] == 6'd0)
  else $error("kn_dma_chk: descriptor read is not one aligned 64-byte burst");

  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awlen == 8'd0 && awsize == 3'd5 && awburst == 2'b01 && awaddr[4:0] == 5'd0)
  else $error("kn_dma_chk: write is not one aligned 32-byte beat");

  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wlast)
  else $error("kn_dma_chk: single-beat write without WLAST");

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> rd_beats >= 5'd1 && rd_beats <= 5'd16 && rd_addr[4:0] == 5'd0)
  else $error("kn_dma_chk: decoder read of %0d beats", rd_beats);

  // B is never stalled once out of reset
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> bready)
  else $error("kn_dma_chk: BREADY low outside reset");

  // Nothing is offered or taken in reset, from the second reset cycle on
  bit clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  assert property (@(posedge clk) clocked && !rst_n && $past(
      !rst_n
  ) |-> !awvalid && !wvalid && !arvalid && !rready && !bready && !alloc_valid && !desc_valid &&
      !rdata_valid && !rd_ready && !wr_ready && !err_valid)
  else $error("kn_dma_chk: valid or ready high in reset");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        awvalid,
        wvalid,
        arvalid,
        rready,
        bready,
        alloc_valid,
        desc_valid,
        rdata_valid,
        err_valid,
        ring_fetching
      }
  ))
  else $error("kn_dma_chk: control output unknown");

  // A ring has at most one descriptor in flight, so it keeps fetching until handed off
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> ring_fetching[alloc_ring])
  else $error("kn_dma_chk: allocation for a ring not marked fetching");

  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> ring_fetching[desc_ring])
  else $error("kn_dma_chk: descriptor for a ring not marked fetching");

  // Coverage of the interesting corners
  cover property (@(posedge clk) disable iff (!rst_n) arvalid && !arready);
  cover property (@(posedge clk) disable iff (!rst_n) awvalid && !awready && wvalid && wready);
  cover property (@(posedge clk) disable iff (!rst_n) rdata_valid && !rdata_ready);
  cover property (@(posedge clk) disable iff (!rst_n) wr_valid && !wr_ready);

endmodule

bind kn_dma kn_dma_chk dma_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .awvalid      (m_axi_host_awvalid),
    .awready      (m_axi_host_awready),
    .awaddr       (m_axi_host_awaddr),
    .awid         (m_axi_host_awid),
    .awlen        (m_axi_host_awlen),
    .awsize       (m_axi_host_awsize),
    .awburst      (m_axi_host_awburst),
    .wvalid       (m_axi_host_wvalid),
    .wready       (m_axi_host_wready),
    .wdata        (m_axi_host_wdata),
    .wstrb        (m_axi_host_wstrb),
    .wlast        (m_axi_host_wlast),
    .bready       (m_axi_host_bready),
    .arvalid      (m_axi_host_arvalid),
    .arready      (m_axi_host_arready),
    .araddr       (m_axi_host_araddr),
    .arid         (m_axi_host_arid),
    .arlen        (m_axi_host_arlen),
    .arsize       (m_axi_host_arsize),
    .arburst      (m_axi_host_arburst),
    .rready       (m_axi_host_rready),
    .alloc_valid  (m_alloc_valid),
    .alloc_ready  (m_alloc_ready),
    .alloc_ring   (m_alloc_ring),
    .desc_valid   (m_desc_valid),
    .desc_ready   (m_desc_ready),
    .desc_ring    (m_desc_ring),
    .desc_seq     (m_desc_seq),
    .desc_epoch   (m_desc_epoch),
    .desc_data    (m_desc_data),
    .desc_error   (m_desc_error),
    .rdata_valid  (m_rdata_valid),
    .rdata_ready  (m_rdata_ready),
    .rdata_data   (m_rdata_data),
    .rdata_last   (m_rdata_last),
    .rdata_error  (m_rdata_error),
    .rd_valid     (s_rd_valid),
    .rd_ready     (s_rd_ready),
    .rd_addr      (s_rd_addr),
    .rd_beats     (s_rd_beats),
    .wr_valid     (s_wr_valid),
    .wr_ready     (s_wr_ready),
    .err_valid    (m_err_valid),
    .ring_fetching(ring_fetching)
);

// Kennet-FMI top-level testbench
`include "kn_defs.vh"

`ifdef TB_SMALL
`ifndef TB_CONTEXTS
`define TB_CONTEXTS 4
`endif
`ifndef TB_PORT_IDS
`define TB_PORT_IDS 8
`endif
`ifndef TB_MSHRS
`define TB_MSHRS 2
`endif
`ifndef TB_EPOCHS
`define TB_EPOCHS 8
`endif
`ifndef TB_WALKS
`define TB_WALKS 4
`endif
`endif

`ifndef TB_CLUSTERS
`define TB_CLUSTERS 4
`endif
`ifndef TB_CONTEXTS
`define TB_CONTEXTS 512
`endif
`ifndef TB_LIST_DEPTH
`define TB_LIST_DEPTH 64
`endif
`ifndef TB_LINES
`define TB_LINES 1024
`endif
`ifndef TB_MSHRS
`define TB_MSHRS 64
`endif
`ifndef TB_PORT_IDS
`define TB_PORT_IDS 256
`endif
`ifndef TB_WALKS
`define TB_WALKS 512
`endif
`ifndef TB_EPOCHS
`define TB_EPOCHS 128
`endif
`ifndef TB_CONTIGS
`define TB_CONTIGS 16384
`endif

module tb;
  import tb_pkg::*;

  localparam int CLUSTERS = `TB_CLUSTERS;
  localparam int CONTEXTS = `TB_CONTEXTS;
  localparam int LIST_DEPTH = `TB_LIST_DEPTH;
  localparam int LINES = `TB_LINES;
  localparam int MSHRS = `TB_MSHRS;
  localparam int PORT_IDS = `TB_PORT_IDS;
  localparam int WALKS = `TB_WALKS;
  localparam int EPOCHS = `TB_EPOCHS;
  localparam int CONTIGS = `TB_CONTIGS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic strict_reset = 1'b0;
  always #1 clk = !clk;

  // The cycle count moves on the falling edge so every rising-edge process sees one value
  always @(negedge clk) cycle++;

  // Register bus
  wire        s_axil_awvalid;
  wire        s_axil_awready;
  wire [15:0] s_axil_awaddr;
  wire [2:0]  s_axil_awprot;
  wire        s_axil_wvalid;
  wire        s_axil_wready;
  wire [31:0] s_axil_wdata;
  wire [3:0]  s_axil_wstrb;
  wire        s_axil_bvalid;
  wire        s_axil_bready;
  wire [1:0]  s_axil_bresp;
  wire        s_axil_arvalid;
  wire        s_axil_arready;
  wire [15:0] s_axil_araddr;
  wire [2:0]  s_axil_arprot;
  wire        s_axil_rvalid;
  wire        s_axil_rready;
  wire [31:0] s_axil_rdata;
  wire [1:0]  s_axil_rresp;

  // Host memory
  wire         host_awvalid;
  wire         host_awready;
  wire [63:0]  host_awaddr;
  wire [7:0]   host_awid;
  wire [7:0]   host_awlen;
  wire [2:0]   host_awsize;
  wire [1:0]   host_awburst;
  wire [3:0]   host_awcache;
  wire [2:0]   host_awprot;
  wire         host_wvalid;
  wire         host_wready;
  wire [255:0] host_wdata;
  wire [31:0]  host_wstrb;
  wire         host_wlast;
  wire         host_bvalid;
  wire         host_bready;
  wire [7:0]   host_bid;
  wire [1:0]   host_bresp;
  wire         host_arvalid;
  wire         host_arready;
  wire [63:0]  host_araddr;
  wire [7:0]   host_arid;
  wire [7:0]   host_arlen;
  wire [2:0]   host_arsize;
  wire [1:0]   host_arburst;
  wire [3:0]   host_arcache;
  wire [2:0]   host_arprot;
  wire         host_rvalid;
  wire         host_rready;
  wire [255:0] host_rdata;
  wire [7:0]   host_rid;
  wire [1:0]   host_rresp;
  wire         host_rlast;

  // DRAM ports
  wire         mem_arvalid[4];
  wire         mem_arready[4];
  wire [39:0]  mem_araddr [4];
  wire [7:0]   mem_arid   [4];
  wire [7:0]   mem_arlen  [4];
  wire [2:0]   mem_arsize [4];
  wire [1:0]   mem_arburst[4];
  wire         mem_rvalid [4];
  wire         mem_rready [4];
  wire [511:0] mem_rdata  [4];
  wire [7:0]   mem_rid    [4];
  wire [1:0]   mem_rresp  [4];
  wire         mem_rlast  [4];

  wire irq;

  kn_top #(
      .CLUSTERS  (CLUSTERS),
      .CONTEXTS  (CONTEXTS),
      .LIST_DEPTH(LIST_DEPTH),
      .LINES     (LINES),
      .MSHRS     (MSHRS),
      .PORT_IDS  (PORT_IDS),
      .WALKS     (WALKS),
      .EPOCHS    (EPOCHS),
      .CONTIGS   (CONTIGS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .m_axi_host_awvalid(host_awvalid),
      .m_axi_host_awready(host_awready),
      .m_axi_host_awaddr (host_awaddr),
      .m_axi_host_awid   (host_awid),
      .m_axi_host_awlen  (host_awlen),
      .m_axi_host_awsize (host_awsize),
      .m_axi_host_awburst(host_awburst),
      .m_axi_host_awcache(host_awcache),
      .m_axi_host_awprot (host_awprot),
      .m_axi_host_wvalid (host_wvalid),
      .m_axi_host_wready (host_wready),
      .m_axi_host_wdata  (host_wdata),
      .m_axi_host_wstrb  (host_wstrb),
      .m_axi_host_wlast  (host_wlast),
      .m_axi_host_bvalid (host_bvalid),
      .m_axi_host_bready (host_bready),
      .m_axi_host_bid    (host_bid),
      .m_axi_host_bresp  (host_bresp),
      .m_axi_host_arvalid(host_arvalid),
      .m_axi_host_arready(host_arready),
      .m_axi_host_araddr (host_araddr),
      .m_axi_host_arid   (host_arid),
      .m_axi_host_arlen  (host_arlen),
      .m_axi_host_arsize (host_arsize),
      .m_axi_host_arburst(host_arburst),
      .m_axi_host_arcache(host_arcache),
      .m_axi_host_arprot (host_arprot),
      .m_axi_host_rvalid (host_rvalid),
      .m_axi_host_rready (host_rready),
      .m_axi_host_rdata  (host_rdata),
      .m_axi_host_rid    (host_rid),
      .m_axi_host_rresp  (host_rresp),
      .m_axi_host_rlast  (host_rlast),
      .m_axi_mem0_arvalid(mem_arvalid[0]),
      .m_axi_mem0_arready(mem_arready[0]),
      .m_axi_mem0_araddr (mem_araddr[0]),
      .m_axi_mem0_arid   (mem_arid[0]),
      .m_axi_mem0_arlen  (mem_arlen[0]),
      .m_axi_mem0_arsize (mem_arsize[0]),
      .m_axi_mem0_arburst(mem_arburst[0]),
      .m_axi_mem0_rvalid (mem_rvalid[0]),
      .m_axi_mem0_rready (mem_rready[0]),
      .m_axi_mem0_rdata  (mem_rdata[0]),
      .m_axi_mem0_rid    (mem_rid[0]),
      .m_axi_mem0_rresp  (mem_rresp[0]),
      .m_axi_mem0_rlast  (mem_rlast[0]),
      .m_axi_mem1_arvalid(mem_arvalid[1]),
      .m_axi_mem1_arready(mem_arready[1]),
      .m_axi_mem1_araddr (mem_araddr[1]),
      .m_axi_mem1_arid   (mem_arid[1]),
      .m_axi_mem1_arlen  (mem_arlen[1]),
      .m_axi_mem1_arsize (mem_arsize[1]),
      .m_axi_mem1_arburst(mem_arburst[1]),
      .m_axi_mem1_rvalid (mem_rvalid[1]),
      .m_axi_mem1_rready (mem_rready[1]),
      .m_axi_mem1_rdata  (mem_rdata[1]),
      .m_axi_mem1_rid    (mem_rid[1]),
      .m_axi_mem1_rresp  (mem_rresp[1]),
      .m_axi_mem1_rlast  (mem_rlast[1]),
      .m_axi_mem2_arvalid(mem_arvalid[2]),
      .m_axi_mem2_arready(mem_arready[2]),
      .m_axi_mem2_araddr (mem_araddr[2]),
      .m_axi_mem2_arid   (mem_arid[2]),
      .m_axi_mem2_arlen  (mem_arlen[2]),
      .m_axi_mem2_arsize (mem_arsize[2]),
      .m_axi_mem2_arburst(mem_arburst[2]),
      .m_axi_mem2_rvalid (mem_rvalid[2]),
      .m_axi_mem2_rready (mem_rready[2]),
      .m_axi_mem2_rdata  (mem_rdata[2]),
      .m_axi_mem2_rid    (mem_rid[2]),
      .m_axi_mem2_rresp  (mem_rresp[2]),
      .m_axi_mem2_rlast  (mem_rlast[2]),
      .m_axi_mem3_arvalid(mem_arvalid[3]),
      .m_axi_mem3_arready(mem_arready[3]),
      .m_axi_mem3_araddr (mem_araddr[3]),
      .m_axi_mem3_arid   (mem_arid[3]),
      .m_axi_mem3_arlen  (mem_arlen[3]),
      .m_axi_mem3_arsize (mem_arsize[3]),
      .m_axi_mem3_arburst(mem_arburst[3]),
      .m_axi_mem3_rvalid (mem_rvalid[3]),
      .m_axi_mem3_rready (mem_rready[3]),
      .m_axi_mem3_rdata  (mem_rdata[3]),
      .m_axi_mem3_rid    (mem_rid[3]),
      .m_axi_mem3_rresp  (mem_rresp[3]),
      .m_axi_mem3_rlast  (mem_rlast[3]),
      .irq               (irq)
  );

  // Bus models
  tb_axil axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  tb_host_mem host (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(host_awvalid),
      .awready(host_awready),
      .awaddr (host_awaddr),
      .awid   (host_awid),
      .awlen  (host_awlen),
      .wvalid (host_wvalid),
      .wready (host_wready),
      .wdata  (host_wdata),
      .wstrb  (host_wstrb),
      .wlast  (host_wlast),
      .bvalid (host_bvalid),
      .bready (host_bready),
      .bid    (host_bid),
      .bresp  (host_bresp),
      .arvalid(host_arvalid),
      .arready(host_arready),
      .araddr (host_araddr),
      .arid   (host_arid),
      .arlen  (host_arlen),
      .rvalid (host_rvalid),
      .rready (host_rready),
      .rdata  (host_rdata),
      .rid    (host_rid),
      .rresp  (host_rresp),
      .rlast  (host_rlast)
  );

  for (genvar p = 0; p < 4; p++) begin : g_port
    tb_dram #(
        .PORT(p)
    ) dram (
        .clk    (clk),
        .rst_n  (rst_n),
        .arvalid(mem_arvalid[p]),
        .arready(mem_arready[p]),
        .araddr (mem_araddr[p]),
        .arid   (mem_arid[p]),
        .arlen  (mem_arlen[p]),
        .arsize (mem_arsize[p]),
        .arburst(mem_arburst[p]),
        .rvalid (mem_rvalid[p]),
        .rready (mem_rready[p]),
        .rdata  (mem_rdata[p]),
        .rid    (mem_rid[p]),
        .rresp  (mem_rresp[p]),
        .rlast  (mem_rlast[p])
    );

    tb_chk_dram #(
        .PORT(p)
    ) dram_chk (
        .clk    (clk),
        .rst_n  (rst_n),
        .arvalid(mem_arvalid[p]),
        .arready(mem_arready[p]),
        .araddr (mem_araddr[p]),
        .arid   (mem_arid[p]),
        .arlen  (mem_arlen[p]),
        .arsize (mem_arsize[p]),
        .arburst(mem_arburst[p]),
        .rvalid (mem_rvalid[p]),
        .rready (mem_rready[p]),
        .rid    (mem_rid[p]),
        .rlast  (mem_rlast[p])
    );

    tb_chk_stable #(
        .W   (40 + 8 + 8 + 3 + 2),
        .NAME("DRAM AR")
    ) ar_stable (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (mem_arvalid[p]),
        .ready  (mem_arready[p]),
        .payload({mem_araddr[p], mem_arid[p], mem_arlen[p], mem_arsize[p], mem_arburst[p]})
    );

    tb_chk_stable #(
        .W   (512 + 8 + 2 + 1),
        .NAME("DRAM R")
    ) r_stable (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (mem_rvalid[p]),
        .ready  (mem_rready[p]),
        .payload({mem_rdata[p], mem_rid[p], mem_rresp[p], mem_rlast[p]})
    );
  end

  // Protocol checkers
  tb_chk_host host_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(host_awvalid),
      .awready(host_awready),
      .awaddr (host_awaddr),
      .awid   (host_awid),
      .awlen  (host_awlen),
      .awsize (host_awsize),
      .awburst(host_awburst),
      .awcache(host_awcache),
      .awprot (host_awprot),
      .wvalid (host_wvalid),
      .wready (host_wready),
      .wlast  (host_wlast),
      .bvalid (host_bvalid),
      .bready (host_bready),
      .bid    (host_bid),
      .arvalid(host_arvalid),
      .arready(host_arready),
      .araddr (host_araddr),
      .arid   (host_arid),
      .arlen  (host_arlen),
      .arsize (host_arsize),
      .arburst(host_arburst),
      .arcache(host_arcache),
      .arprot (host_arprot),
      .rvalid (host_rvalid),
      .rready (host_rready),
      .rid    (host_rid),
      .rlast  (host_rlast)
  );

  tb_chk_stable #(
      .W   (64 + 8 + 8 + 3 + 2 + 4 + 3),
      .NAME("host AW")
  ) host_aw_stable (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (host_awvalid),
      .ready  (host_awready),
      .payload({host_awaddr, host_awid, host_awlen, host_awsize, host_awburst, host_awcache,
                host_awprot})
  );

  tb_chk_stable #(
      .W   (256 + 32 + 1),
      .NAME("host W")
  ) host_w_stable (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (host_wvalid),
      .ready  (host_wready),
      .payload({host_wdata, host_wstrb, host_wlast})
  );

  tb_chk_stable #(
      .W   (8 + 2),
      .NAME("host B")
  ) host_b_stable (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (host_bvalid),
      .ready  (host_bready),
      .payload({host_bid, host_bresp})
  );

  tb_chk_stable #(
      .W   (64 + 8 + 8 + 3 + 2 + 4 + 3),
      .NAME("host AR")
  ) host_ar_stable (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (host_arvalid),
      .ready  (host_arready),
      .payload({host_araddr, host_arid, host_arlen, host_arsize, host_arburst, host_arcache,
                host_arprot})
  );

  tb_chk_stable #(
      .W   (256 + 8 + 2 + 1),
      .NAME("host R")
  ) host_r_stable (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (host_rvalid),
      .ready  (host_rready),
      .payload({host_rdata, host_rid, host_rresp, host_rlast})
  );

  tb_chk_axil axil_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready)
  );

  tb_chk_stable #(
      .W   (16 + 3),
      .NAME("AXI-Lite AW")
  ) axil_aw_stable (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axil_awvalid),
      .ready  (s_axil_awready),
      .payload({s_axil_awaddr, s_axil_awprot})
  );

  tb_chk_stable #(
      .W   (32 + 4),
      .NAME("AXI-Lite W")
  ) axil_w_stable (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axil_wvalid),
      .ready  (s_axil_wready),
      .payload({s_axil_wdata, s_axil_wstrb})
  );

  tb_chk_stable #(
      .W   (2),
      .NAME("AXI-Lite B")
  ) axil_b_stable (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axil_bvalid),
      .ready  (s_axil_bready),
      .payload(s_axil_bresp)
  );

  tb_chk_stable #(
      .W   (16 + 3),
      .NAME("AXI-Lite AR")
  ) axil_ar_stable (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axil_arvalid),
      .ready  (s_axil_arready),
      .payload({s_axil_araddr, s_axil_arprot})
  );

  tb_chk_stable #(
      .W   (32 + 2),
      .NAME("AXI-Lite R")
  ) axil_r_stable (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axil_rvalid),
      .ready  (s_axil_rready),
      .payload({s_axil_rdata, s_axil_rresp})
  );

  // Every VALID and READY output of the engine is low in reset
  tb_chk_reset_quiet #(
      .N   (5 + 8 + 3 + 2),
      .NAME("engine")
  ) reset_quiet (
      .clk    (clk),
      .rst_n  (rst_n),
      .strict (strict_reset),
      .signals({
        s_axil_awready,
        s_axil_wready,
        s_axil_bvalid,
        s_axil_arready,
        s_axil_rvalid,
        mem_arvalid[0],
        mem_arvalid[1],
        mem_arvalid[2],
        mem_arvalid[3],
        mem_rready[0],
        mem_rready[1],
        mem_rready[2],
        mem_rready[3],
        host_awvalid,
        host_wvalid,
        host_arvalid,
        host_bready,
        host_rready
      })
  );

  // Every VALID and READY of the bus models is low in reset
  tb_chk_reset_quiet #(
      .N   (5 + 8 + 5),
      .NAME("bus models")
  ) reset_quiet_models (
      .clk    (clk),
      .rst_n  (rst_n),
      .strict (1'b0),
      .signals({
        s_axil_awvalid,
        s_axil_wvalid,
        s_axil_bready,
        s_axil_arvalid,
        s_axil_rready,
        mem_arready[0],
        mem_arready[1],
        mem_arready[2],
        mem_arready[3],
        mem_rvalid[0],
        mem_rvalid[1],
        mem_rvalid[2],
        mem_rvalid[3],
        host_awready,
        host_wready,
        host_arready,
        host_bvalid,
        host_rvalid
      })
  );

  `include "tb_env.svh"
  `include "tb_cover.svh"
  `include "tb_tests.svh"
  `include "tb_tests_locate.svh"
  `include "tb_tests_perf.svh"
  `include "tb_tests_cover.svh"
  `include "tb_tests_load.svh"
  `include "tb_tests_slowport.svh"
  `include "tb_tests_reseed.svh"
  `include "tb_tests_reseed_err.svh"

endmodule

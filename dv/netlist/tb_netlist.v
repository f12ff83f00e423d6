// Count job on the synthesized top, in plain Verilog for any simulator
`timescale 1ns / 1ps
`include "kn_defs.vh"

module tb_netlist;
  localparam HALF = 5;
  localparam DRAM_LATENCY = 24;
  localparam DRAM_QUEUE = 8;
  localparam WATCHDOG = 200000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #HALF clk = !clk;

  integer cycle = 0;
  always @(posedge clk) cycle = cycle + 1;

  // Every handshake is judged one nanosecond before the rising edge, once all
  // outputs have settled, and the testbench drives its inputs on the falling
  // edge. This keeps the gate models' flip-flops out of any race.
  event sample;
  always @(negedge clk) begin
    #(HALF - 1);
    ->sample;
  end

  integer errors = 0;
  task fail;
    input [8*96-1:0] what;
    begin
      $display("ERROR: %0s (cycle %0d)", what, cycle);
      errors = errors + 1;
    end
  endtask

  // Register bus
  reg         s_axil_awvalid = 1'b0;
  wire        s_axil_awready;
  reg  [15:0] s_axil_awaddr = 16'd0;
  reg         s_axil_wvalid = 1'b0;
  wire        s_axil_wready;
  reg  [31:0] s_axil_wdata = 32'd0;
  wire        s_axil_bvalid;
  reg         s_axil_bready = 1'b0;
  wire [ 1:0] s_axil_bresp;
  reg         s_axil_arvalid = 1'b0;
  wire        s_axil_arready;
  reg  [15:0] s_axil_araddr = 16'd0;
  wire        s_axil_rvalid;
  reg         s_axil_rready = 1'b0;
  wire [31:0] s_axil_rdata;
  wire [ 1:0] s_axil_rresp;

  // Host memory
  wire         host_awvalid;
  reg          host_awready = 1'b0;
  wire [ 63:0] host_awaddr;
  wire [  7:0] host_awid;
  wire [  7:0] host_awlen;
  wire [  2:0] host_awsize;
  wire [  1:0] host_awburst;
  wire [  3:0] host_awcache;
  wire [  2:0] host_awprot;
  wire         host_wvalid;
  reg          host_wready = 1'b0;
  wire [255:0] host_wdata;
  wire [ 31:0] host_wstrb;
  wire         host_wlast;
  reg          host_bvalid = 1'b0;
  wire         host_bready;
  reg  [  7:0] host_bid = 8'd0;
  wire         host_arvalid;
  reg          host_arready = 1'b0;
  wire [ 63:0] host_araddr;
  wire [  7:0] host_arid;
  wire [  7:0] host_arlen;
  wire [  2:0] host_arsize;
  wire [  1:0] host_arburst;
  wire [  3:0] host_arcache;
  wire [  2:0] host_arprot;
  reg          host_rvalid = 1'b0;
  wire         host_rready;
  reg  [255:0] host_rdata = 256'd0;
  reg  [  7:0] host_rid = 8'd0;
  reg          host_rlast = 1'b0;

  // DRAM ports, four of each signal side by side
  wire [   3:0] mem_arvalid;
  reg  [   3:0] mem_arready = 4'd0;
  wire [ 159:0] mem_araddr;
  wire [  31:0] mem_arid;
  wire [  31:0] mem_arlen;
  wire [  11:0] mem_arsize;
  wire [   7:0] mem_arburst;
  reg  [   3:0] mem_rvalid = 4'd0;
  wire [   3:0] mem_rready;
  reg  [2047:0] mem_rdata = 2048'd0;
  reg  [  31:0] mem_rid = 32'd0;
  reg  [   3:0] mem_rlast = 4'd0;

  wire irq;

  // Design under test
`ifdef TB_RTL
  // The make rule defines these from the netlist's own parameter list
  kn_top #(
      .CLUSTERS  (`NETLIST_CLUSTERS),
      .CONTEXTS  (`NETLIST_CONTEXTS),
      .LIST_DEPTH(`NETLIST_LIST_DEPTH),
      .LINES     (`NETLIST_LINES),
      .MSHRS     (`NETLIST_MSHRS),
      .PORT_IDS  (`NETLIST_PORT_IDS),
      .WALKS     (`NETLIST_WALKS),
      .EPOCHS    (`NETLIST_EPOCHS),
      .CONTIGS   (`NETLIST_CONTIGS)
  ) dut (
`else
  kn_top dut (
`endif
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (3'd0),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (4'hf),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (3'd0),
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
      .m_axi_host_bresp  (2'b00),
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
      .m_axi_host_rresp  (2'b00),
      .m_axi_host_rlast  (host_rlast),
      .m_axi_mem0_arvalid(mem_arvalid[0]),
      .m_axi_mem0_arready(mem_arready[0]),
      .m_axi_mem0_araddr (mem_araddr[0+:40]),
      .m_axi_mem0_arid   (mem_arid[0+:8]),
      .m_axi_mem0_arlen  (mem_arlen[0+:8]),
      .m_axi_mem0_arsize (mem_arsize[0+:3]),
      .m_axi_mem0_arburst(mem_arburst[0+:2]),
      .m_axi_mem0_rvalid (mem_rvalid[0]),
      .m_axi_mem0_rready (mem_rready[0]),
      .m_axi_mem0_rdata  (mem_rdata[0+:512]),
      .m_axi_mem0_rid    (mem_rid[0+:8]),
      .m_axi_mem0_rresp  (2'b00),
      .m_axi_mem0_rlast  (mem_rlast[0]),
      .m_axi_mem1_arvalid(mem_arvalid[1]),
      .m_axi_mem1_arready(mem_arready[1]),
      .m_axi_mem1_araddr (mem_araddr[40+:40]),
      .m_axi_mem1_arid   (mem_arid[8+:8]),
      .m_axi_mem1_arlen  (mem_arlen[8+:8]),
      .m_axi_mem1_arsize (mem_arsize[3+:3]),
      .m_axi_mem1_arburst(mem_arburst[2+:2]),
      .m_axi_mem1_rvalid (mem_rvalid[1]),
      .m_axi_mem1_rready (mem_rready[1]),
      .m_axi_mem1_rdata  (mem_rdata[512+:512]),
      .m_axi_mem1_rid    (mem_rid[8+:8]),
      .m_axi_mem1_rresp  (2'b00),
      .m_axi_mem1_rlast  (mem_rlast[1]),
      .m_axi_mem2_arvalid(mem_arvalid[2]),
      .m_axi_mem2_arready(mem_arready[2]),
      .m_axi_mem2_araddr (mem_araddr[80+:40]),
      .m_axi_mem2_arid   (mem_arid[16+:8]),
      .m_axi_mem2_arlen  (mem_arlen[16+:8]),
      .m_axi_mem2_arsize (mem_arsize[6+:3]),
      .m_axi_mem2_arburst(mem_arburst[4+:2]),
      .m_axi_mem2_rvalid (mem_rvalid[2]),
      .m_axi_mem2_rready (mem_rready[2]),
      .m_axi_mem2_rdata  (mem_rdata[1024+:512]),
      .m_axi_mem2_rid    (mem_rid[16+:8]),
      .m_axi_mem2_rresp  (2'b00),
      .m_axi_mem2_rlast  (mem_rlast[2]),
      .m_axi_mem3_arvalid(mem_arvalid[3]),
      .m_axi_mem3_arready(mem_arready[3]),
      .m_axi_mem3_araddr (mem_araddr[120+:40]),
      .m_axi_mem3_arid   (mem_arid[24+:8]),
      .m_axi_mem3_arlen  (mem_arlen[24+:8]),
      .m_axi_mem3_arsize (mem_arsize[9+:3]),
      .m_axi_mem3_arburst(mem_arburst[6+:2]),
      .m_axi_mem3_rvalid (mem_rvalid[3]),
      .m_axi_mem3_rready (mem_rready[3]),
      .m_axi_mem3_rdata  (mem_rdata[1536+:512]),
      .m_axi_mem3_rid    (mem_rid[24+:8]),
      .m_axi_mem3_rresp  (2'b00),
      .m_axi_mem3_rlast  (mem_rlast[3]),
      .irq               (irq)
  );

  reg [255:0] host_mem[0:2047];

  // Index, host memory image and expected results
`include "netlist_count.vh"

  // Control outputs known from the end of reset on
  wire [21:0] controls = {
    s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
    host_awvalid, host_wvalid, host_bready, host_arvalid, host_rready,
    mem_arvalid, mem_rready, irq
  };
  reg reset_done = 1'b0;
  always @(sample)
    if (reset_done && ^controls === 1'bx) begin
      $display("controls %b", controls);
      fail("a control output is unknown after reset");
    end

  // Register bus master
  // The tasks wait for bus_sampled, not sample, so that they never read the
  // handshake flags before this block has set them. Simulators order the two
  // wake-ups differently, which cost one cycle per access in one of them.
  event bus_sampled;
  reg aw_fire, w_fire, b_fire, ar_fire, r_fire;
  always @(sample) begin
    aw_fire = s_axil_awvalid && s_axil_awready === 1'b1;
    w_fire = s_axil_wvalid && s_axil_wready === 1'b1;
    b_fire = s_axil_bready && s_axil_bvalid === 1'b1;
    ar_fire = s_axil_arvalid && s_axil_arready === 1'b1;
    r_fire = s_axil_rready && s_axil_rvalid === 1'b1;
    ->bus_sampled;
  end

  task axil_write;
    input [15:0] address;
    input [31:0] data;
    reg [1:0] response;
    begin
      @(negedge clk);
      s_axil_awvalid = 1'b1;
      s_axil_awaddr = address;
      s_axil_wvalid = 1'b1;
      s_axil_wdata = data;
      while (s_axil_awvalid || s_axil_wvalid) begin
        @(negedge clk);
        if (aw_fire) s_axil_awvalid = 1'b0;
        if (w_fire) s_axil_wvalid = 1'b0;
      end
      s_axil_bready = 1'b1;
      @(bus_sampled);
      while (!b_fire) @(bus_sampled);
      response = s_axil_bresp;
      @(negedge clk);
      s_axil_bready = 1'b0;
      if (response !== 2'b00) begin
        $display("write of 0x%08h to 0x%04h answered %b", data, address, response);
        fail("register write refused");
      end
    end
  endtask

  task axil_read;
    input [15:0] address;
    output [31:0] data;
    begin
      @(negedge clk);
      s_axil_arvalid = 1'b1;
      s_axil_araddr = address;
      while (s_axil_arvalid) begin
        @(negedge clk);
        if (ar_fire) s_axil_arvalid = 1'b0;
      end
      s_axil_rready = 1'b1;
      @(bus_sampled);
      while (!r_fire) @(bus_sampled);
      data = s_axil_rdata;
      if (s_axil_rresp !== 2'b00) fail("register read refused");
      @(negedge clk);
      s_axil_rready = 1'b0;
    end
  endtask

  // Host memory: one read burst and one write burst at a time
  reg         host_reading = 1'b0;
  reg  [63:0] host_read_address;
  reg  [ 7:0] host_read_left;
  reg         host_writing = 1'b0;
  reg  [63:0] host_write_address;
  reg         host_ar_fire, host_r_fire, host_aw_fire, host_w_fire, host_b_fire;
  reg         host_w_last;
  reg  [63:0] host_ar_address;
  reg  [ 7:0] host_ar_length;
  reg  [ 7:0] host_ar_id;
  reg  [63:0] host_aw_address;
  reg  [ 7:0] host_aw_id;
  reg [255:0] host_w_data;
  reg [ 31:0] host_w_strb;
  integer     byte_index;

  always @(sample) begin
    host_ar_fire = host_arvalid === 1'b1 && host_arready;
    host_r_fire = host_rvalid && host_rready === 1'b1;
    host_aw_fire = host_awvalid === 1'b1 && host_awready;
    host_w_fire = host_wvalid === 1'b1 && host_wready;
    host_b_fire = host_bvalid && host_bready === 1'b1;
    host_w_last = host_wlast;
    host_w_data = host_wdata;
    host_w_strb = host_wstrb;
    host_ar_address = host_araddr;
    host_ar_length = host_arlen;
    host_ar_id = host_arid;
    host_aw_address = host_awaddr;
    host_aw_id = host_awid;
  end

  function host_inside;
    input [63:0] address;
    begin
      host_inside = address < 32 * 2048;
    end
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      host_reading = 1'b0;
      host_writing = 1'b0;
      host_rvalid = 1'b0;
      host_wready = 1'b0;
      host_bvalid = 1'b0;
    end else begin
      // Reads
      if (host_r_fire) begin
        host_read_address = host_read_address + 32;
        host_read_left = host_read_left - 1;
        if (host_rlast) begin
          host_reading = 1'b0;
          host_rvalid = 1'b0;
        end
      end
      if (host_ar_fire) begin
        host_reading = 1'b1;
        host_read_address = host_ar_address & ~64'd31;
        host_read_left = host_ar_length;
        host_rid = host_ar_id;
        if (!host_inside(host_ar_address) || !host_inside(host_ar_address + 32 * host_ar_length))
          fail("host read outside the image");
      end
      if (host_reading) begin
        host_rvalid = 1'b1;
        host_rdata = host_mem[host_read_address[15:5]];
        host_rlast = host_read_left == 0;
      end
      host_arready = !host_reading && !host_ar_fire;

      // Writes
      if (host_b_fire) begin
        host_bvalid = 1'b0;
        host_writing = 1'b0;
      end
      if (host_w_fire) begin
        if (!((host_write_address >= WINDOW_BASE && host_write_address < WINDOW_LIMIT) ||
              (host_write_address >= CPL_BASE && host_write_address < CPL_BASE + 32 * 4)))
          fail("host write outside the result window and completion ring");
        else
          for (byte_index = 0; byte_index < 32; byte_index = byte_index + 1)
            if (host_w_strb[byte_index])
              host_mem[host_write_address[15:5]][8*byte_index+:8] = host_w_data[8*byte_index+:8];
        host_write_address = host_write_address + 32;
        if (host_w_last) begin
          host_wready = 1'b0;
          host_bvalid = 1'b1;
        end
      end
      if (host_aw_fire) begin
        host_writing = 1'b1;
        host_write_address = host_aw_address & ~64'd31;
        host_bid = host_aw_id;
        host_wready = 1'b1;
      end
      host_awready = !host_writing && !host_aw_fire;
    end
  end

  // DRAM: each port answers single-beat reads in order after a fixed latency
  genvar port;
  generate
    for (port = 0; port < 4; port = port + 1) begin : dram
      reg [33:0] queue_line[0:DRAM_QUEUE-1];
      reg [ 7:0] queue_id  [0:DRAM_QUEUE-1];
      integer    queue_due [0:DRAM_QUEUE-1];
      integer head = 0;
      integer count = 0;
      reg ar_fire, r_fire;
      reg [33:0] ar_line;
      reg [7:0] ar_id, ar_length;
      reg [512:0] line;

      always @(sample) begin
        ar_fire = mem_arvalid[port] === 1'b1 && mem_arready[port];
        r_fire = mem_rvalid[port] && mem_rready[port] === 1'b1;
        ar_line = mem_araddr[40*port+6+:34];
        ar_id = mem_arid[8*port+:8];
        ar_length = mem_arlen[8*port+:8];
      end

      always @(negedge clk) begin
        if (!rst_n) begin
          head = 0;
          count = 0;
          mem_rvalid[port] = 1'b0;
        end else begin
          if (r_fire) begin
            mem_rvalid[port] = 1'b0;
            head = (head + 1) % DRAM_QUEUE;
            count = count - 1;
          end
          if (ar_fire) begin
            if (ar_length !== 8'd0) fail("DRAM read of more than one beat");
            queue_line[(head+count)%DRAM_QUEUE] = ar_line;
            queue_id[(head+count)%DRAM_QUEUE] = ar_id;
            queue_due[(head+count)%DRAM_QUEUE] = cycle + DRAM_LATENCY;
            count = count + 1;
          end
          if (!mem_rvalid[port] && count > 0 && queue_due[head] <= cycle) begin
            line = dram_line(queue_line[head]);
            if (!line[512]) begin
              $display("DRAM line 0x%09h is not in the image", queue_line[head]);
              fail("DRAM read outside the index image");
            end
            mem_rvalid[port] = 1'b1;
            mem_rdata[512*port+:512] = line[511:0];
            mem_rid[8*port+:8] = queue_id[head];
            mem_rlast[port] = 1'b1;
          end
          mem_arready[port] = count < DRAM_QUEUE - 1;
        end
      end
    end
  endgenerate

  // Test
  integer i;
  reg [31:0] value;
  reg [127:0] summary;
  reg [255:0] completion;

  // An SMEM descriptor on read 0 of the count job, faulty only in its job byte
  localparam [7:0] FAULT_JOB = 8'h8c;
  localparam [63:0] FAULT_TAG = 64'h6e65746c69737432;
  localparam [31:0] FAULT_RESULT_SIZE = 32'd64;

  // The same descriptor again, with a valid job byte but a nonzero byte 0x3F
  localparam [7:0] RESERVED_BYTE = 8'h80;
  localparam [63:0] RESERVED_TAG = 64'h6e65746c69737433;

  reg [511:0] fault_descriptor;
  reg [63:0] fault_result;
  reg [255:0] fault_completion;
  initial begin
    for (i = 0; i < 2048; i = i + 1) host_mem[i] = 256'd0;
    load_host;

    // Reset from unknown state
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    reset_done = 1'b1;

    axil_read(`KN_REG_ID, value);
    if (value !== `KN_ID_VALUE) fail("ID register");
    program_index;

    // Ring 0: four descriptors, four completions, completion interrupt on
    axil_write(`KN_REG_RING_BASE + `KN_RREG_BASE_LO, RING_BASE[31:0]);
    axil_write(`KN_REG_RING_BASE + `KN_RREG_BASE_HI, RING_BASE[63:32]);
    axil_write(`KN_REG_RING_BASE + `KN_RREG_SIZE, 32'd2);
    axil_write(`KN_REG_RING_BASE + `KN_RREG_CPL_BASE_LO, CPL_BASE[31:0]);
    axil_write(`KN_REG_RING_BASE + `KN_RREG_CPL_BASE_HI, CPL_BASE[63:32]);
    axil_write(`KN_REG_RING_BASE + `KN_RREG_CPL_SIZE, 32'd2);
    axil_write(`KN_REG_RING_BASE + `KN_RREG_WIN_BASE_LO, WINDOW_BASE[31:0]);
    axil_write(`KN_REG_RING_BASE + `KN_RREG_WIN_BASE_HI, WINDOW_BASE[63:32]);
    axil_write(`KN_REG_RING_BASE + `KN_RREG_WIN_LIMIT_LO, WINDOW_LIMIT[31:0]);
    axil_write(`KN_REG_RING_BASE + `KN_RREG_WIN_LIMIT_HI, WINDOW_LIMIT[63:32]);
    axil_write(`KN_REG_RING_BASE + `KN_RREG_CONTROL, 32'd1);
    axil_write(`KN_REG_IRQ_ENABLE, 32'd1);
    axil_write(`KN_REG_RING_BASE + `KN_RREG_PROD, 32'd1);

    while (irq !== 1'b1 && cycle < WATCHDOG) @(negedge clk);
    if (irq !== 1'b1) begin
      fail("no completion within the watchdog");
      $display("TEST FAILED: watchdog");
      $finish;
    end
    $display("completion interrupt at cycle %0d", cycle);

    axil_read(`KN_REG_RING_BASE + `KN_RREG_CPL_PROD, value);
    if (value[15:0] !== 16'd1) fail("CPL_PROD is not 1");
    completion = host_mem[CPL_BASE[15:5]];
    if (completion !== EXPECT_COMPLETION) begin
      $display("completion %h, expected %h", completion, EXPECT_COMPLETION);
      fail("completion record");
    end
    for (i = 0; i < READS; i = i + 1) begin
      summary = host_mem[(RESULT_BASE[15:0] + 16 * i) >> 5][128*(i%2)+:128];
      if (summary !== expect_summary(i)) begin
        $display("read %0d summary %h, expected %h", i, summary, expect_summary(i));
        fail("summary entry");
      end
    end

    axil_write(`KN_REG_IRQ_STATUS, 32'd1);
    repeat (4) @(negedge clk);
    if (irq !== 1'b0) fail("irq still high after IRQ_STATUS was cleared");

    // Second descriptor in slot 1, placed after the count job's result area
    fault_result = host_mem[RING_BASE[15:5]][255:192] + host_mem[RING_BASE[15:5] + 1][31:0];
    fault_descriptor = 512'd0;
    fault_descriptor[`KN_DESC_TYPE] = FAULT_JOB;
    fault_descriptor[`KN_DESC_MINLEN] = 16'd19;
    fault_descriptor[`KN_DESC_COUNT] = 16'd1;
    fault_descriptor[`KN_DESC_READ_ADDR] = host_mem[RING_BASE[15:5]][127:64];
    fault_descriptor[`KN_DESC_LEN_ADDR] = host_mem[RING_BASE[15:5]][191:128];
    fault_descriptor[`KN_DESC_RES_ADDR] = fault_result;
    fault_descriptor[`KN_DESC_RES_SIZE] = FAULT_RESULT_SIZE;
    fault_descriptor[`KN_DESC_TAG] = FAULT_TAG;
    value = host_mem[fault_descriptor[`KN_DESC_LEN_ADDR] >> 5][15:0];
    if (value < 20 || value > 40 || fault_result + FAULT_RESULT_SIZE > WINDOW_LIMIT)
      fail("case no longer gives a valid SMEM descriptor for the job byte check");
    host_mem[RING_BASE[15:5] + 2] = fault_descriptor[255:0];
    host_mem[RING_BASE[15:5] + 3] = fault_descriptor[511:256];

    fault_completion = 256'd0;
    fault_completion[63:0] = FAULT_TAG;
    fault_completion[79:64] = 16'd1;
    fault_completion[87:80] = 8'h07;
    fault_completion[95:88] = FAULT_JOB;

    axil_write(`KN_REG_RING_BASE + `KN_RREG_CPL_CONS, 32'd1);
    axil_write(`KN_REG_RING_BASE + `KN_RREG_PROD, 32'd2);
    while (irq !== 1'b1 && cycle < WATCHDOG) @(negedge clk);
    if (irq !== 1'b1) begin
      fail("no DESC_FAULT completion within the watchdog");
      $display("TEST FAILED: watchdog");
      $finish;
    end
    $display("DESC_FAULT completion interrupt at cycle %0d", cycle);

    axil_read(`KN_REG_RING_BASE + `KN_RREG_CPL_PROD, value);
    if (value[15:0] !== 16'd2) fail("CPL_PROD is not 2 after the faulty descriptor");
    completion = host_mem[CPL_BASE[15:5] + 1];
    if (completion !== fault_completion) begin
      $display("completion %h, expected %h", completion, fault_completion);
      if (completion[87:80] !== 8'h07)
        $display("batch status 0x%02h, expected DESC_FAULT (0x07)", completion[87:80]);
      if (completion[95:88] !== FAULT_JOB)
        $display("job type 0x%02h, expected the descriptor's job byte 0x%02h",
                 completion[95:88], FAULT_JOB);
      fail("DESC_FAULT completion record");
    end
    if (host_mem[fault_result[15:5]] !== 256'd0 || host_mem[fault_result[15:5] + 1] !== 256'd0)
      fail("result area of the faulty descriptor written");

    // Error code and error interrupt of the fault, then both interrupts cleared
    axil_read(`KN_REG_RING_BASE + `KN_RREG_STATUS, value);
    if (value[15:8] !== 8'h07 || value[1] !== 1'b0) begin
      $display("ring STATUS 0x%08h", value);
      fail("ring STATUS after DESC_FAULT");
    end
    axil_read(`KN_REG_IRQ_STATUS, value);
    if (value !== 32'h0001_0001) begin
      $display("IRQ_STATUS 0x%08h, expected 0x00010001", value);
      fail("IRQ_STATUS after DESC_FAULT");
    end
    axil_write(`KN_REG_IRQ_STATUS, 32'h0001_0001);
    repeat (4) @(negedge clk);
    if (irq !== 1'b0) fail("irq still high after IRQ_STATUS was cleared");

    // Second fault on the same ring, in slot 2
    fault_descriptor[`KN_DESC_TYPE] = {6'd0, `KN_JOB_SMEM};
    fault_descriptor[`KN_DESC_TAG] = RESERVED_TAG;
    fault_descriptor[511:504] = RESERVED_BYTE;
    host_mem[RING_BASE[15:5] + 4] = fault_descriptor[255:0];
    host_mem[RING_BASE[15:5] + 5] = fault_descriptor[511:256];

    fault_completion = 256'd0;
    fault_completion[63:0] = RESERVED_TAG;
    fault_completion[79:64] = 16'd2;
    fault_completion[87:80] = 8'h07;
    fault_completion[95:88] = fault_descriptor[`KN_DESC_TYPE];

    // Only the error interrupt is enabled, so that irq can rise only through
    // bit 16. Unlike the waits above, a missing interrupt does not end the test.
    axil_write(`KN_REG_IRQ_ENABLE, 32'h0001_0000);
    axil_write(`KN_REG_RING_BASE + `KN_RREG_CPL_CONS, 32'd2);
    axil_write(`KN_REG_RING_BASE + `KN_RREG_PROD, 32'd3);
    while (irq !== 1'b1 && cycle < WATCHDOG) @(sample);
    if (irq !== 1'b1) fail("no error interrupt for the second DESC_FAULT within the watchdog");
    else $display("second DESC_FAULT error interrupt at cycle %0d", cycle);

    // The error bit may be set before CPL_PROD moves, so CPL_PROD is polled
    axil_read(`KN_REG_RING_BASE + `KN_RREG_CPL_PROD, value);
    while (value[15:0] !== 16'd3 && cycle < WATCHDOG)
      axil_read(`KN_REG_RING_BASE + `KN_RREG_CPL_PROD, value);
    if (value[15:0] !== 16'd3) fail("CPL_PROD is not 3 after the second faulty descriptor");
    completion = host_mem[CPL_BASE[15:5] + 2];
    if (completion !== fault_completion) begin
      $display("completion %h, expected %h", completion, fault_completion);
      fail("second DESC_FAULT completion record");
    end
    if (host_mem[fault_result[15:5]] !== 256'd0 || host_mem[fault_result[15:5] + 1] !== 256'd0)
      fail("result area of the second faulty descriptor written");

    // First error code kept, error interrupt raised again
    axil_read(`KN_REG_RING_BASE + `KN_RREG_STATUS, value);
    if (value[15:8] !== 8'h07 || value[1] !== 1'b0) begin
      $display("ring STATUS 0x%08h", value);
      fail("ring STATUS after the second DESC_FAULT");
    end
    axil_read(`KN_REG_IRQ_STATUS, value);
    if (value !== 32'h0001_0001) begin
      $display("IRQ_STATUS 0x%08h, expected 0x00010001", value);
      fail("IRQ_STATUS after the second DESC_FAULT");
    end
    axil_write(`KN_REG_IRQ_STATUS, 32'h0001_0001);
    repeat (4) @(negedge clk);
    if (irq !== 1'b0) fail("irq still high after IRQ_STATUS was cleared");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule

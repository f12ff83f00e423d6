// AXI4-Lite master for register accesses
module tb_axil (
    input  logic        clk,
    input  logic        rst_n,
    output logic        awvalid,
    input  logic        awready,
    output logic [15:0] awaddr,
    output logic [2:0]  awprot,
    output logic        wvalid,
    input  logic        wready,
    output logic [31:0] wdata,
    output logic [3:0]  wstrb,
    input  logic        bvalid,
    output logic        bready,
    input  logic [1:0]  bresp,
    output logic        arvalid,
    input  logic        arready,
    output logic [15:0] araddr,
    output logic [2:0]  arprot,
    input  logic        rvalid,
    output logic        rready,
    input  logic [31:0] rdata,
    input  logic [1:0]  rresp
);
  import tb_pkg::*;

  // Random gaps before a request and before taking a response
  int delay_max = 2;
  bit write_busy;
  bit read_busy;
  bit aborted;

  initial begin
    awvalid = 0;
    awaddr = 0;
    awprot = 0;
    wvalid = 0;
    wdata = 0;
    wstrb = 0;
    bready = 0;
    arvalid = 0;
    araddr = 0;
    arprot = 0;
    rready = 0;
  end

  // Drop everything in flight when the engine resets
  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 0;
      wvalid <= 0;
      bready <= 0;
      arvalid <= 0;
      rready <= 0;
    end
  end

  task automatic write_strb(input logic [15:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [1:0] response,
                            input bit no_delay = 0);
    bit aw_done;
    bit w_done;
    while (write_busy) @(posedge clk);
    write_busy = 1;
    if (!no_delay) repeat ($urandom_range(delay_max)) @(posedge clk);
    awvalid <= 1;
    awaddr <= address;
    awprot <= 3'($urandom_range(7));
    wvalid <= 1;
    wdata <= data;
    wstrb <= strobe;
    bready <= ($urandom_range(3) != 0);
    aw_done = 0;
    w_done = 0;
    response = 2'bxx;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        response = 2'b11;
        break;
      end
      if (awvalid && awready) aw_done = 1;
      if (wvalid && wready) w_done = 1;
      if (bvalid && bready) begin
        response = bresp;
        if (!(aw_done && w_done)) fail("AXI-Lite B before its AW and W");
        break;
      end
      if (aw_done) awvalid <= 0;
      if (w_done) wvalid <= 0;
      bready <= ($urandom_range(3) != 0);
    end
    // Clear only what is still set. Verilator commits the nonblocking writes of one
    // process in statement order, so a redundant clear here would cancel the set
    // of a write that starts in the same time step.
    if (awvalid) awvalid <= 0;
    if (wvalid) wvalid <= 0;
    bready <= 0;
    write_busy = 0;
  endtask

  task automatic write_resp(input logic [15:0] address, input logic [31:0] data,
                            output logic [1:0] response);
    write_strb(address, data, 4'hf, response);
  endtask

  // Write with an expected response code
  task automatic write(input logic [15:0] address, input logic [31:0] data,
                       input logic [1:0] expect_resp = 2'b00);
    logic [1:0] response;
    write_strb(address, data, 4'hf, response);
    if (response !== expect_resp)
      fail($sformatf("register write 0x%04h = 0x%08h answered %0d, expected %0d",
                     address, data, response, expect_resp));
  endtask

  task automatic read_resp(input logic [15:0] address, output logic [31:0] data,
                           output logic [1:0] response, input bit no_delay = 0);
    while (read_busy) @(posedge clk);
    read_busy = 1;
    if (!no_delay) repeat ($urandom_range(delay_max)) @(posedge clk);
    arvalid <= 1;
    araddr <= address;
    arprot <= 3'($urandom_range(7));
    rready <= ($urandom_range(3) != 0);
    response = 2'bxx;
    data = 'x;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        response = 2'b11;
        break;
      end
      if (arvalid && arready) arvalid <= 0;
      if (rvalid && rready) begin
        data = rdata;
        response = rresp;
        break;
      end
      rready <= ($urandom_range(3) != 0);
    end
    if (arvalid) arvalid <= 0;
    rready <= 0;
    read_busy = 0;
  endtask

  task automatic read(input logic [15:0] address, output logic [31:0] data,
                      input logic [1:0] expect_resp = 2'b00);
    logic [1:0] response;
    read_resp(address, data, response);
    if (response !== expect_resp)
      fail($sformatf("register read 0x%04h answered %0d, expected %0d", address, response,
                     expect_resp));
  endtask

  task automatic read_check(input logic [15:0] address, input logic [31:0] expect_data,
                            input logic [31:0] mask = 32'hffff_ffff);
    logic [31:0] data;
    read(address, data);
    if ((data & mask) !== (expect_data & mask))
      fail($sformatf("register 0x%04h reads 0x%08h, expected 0x%08h (mask 0x%08h)", address,
                     data, expect_data, mask));
  endtask

endmodule

// Data array of one bucket-cache bank, with the line writes that wait for its port
//
// The array has one port, which a hit in the data stage always gets. A fill
// that reaches the data stage beside a hit, or behind writes still waiting,
// queues its write, and the queue writes in order in the first cycles without
// a hit. A hit whose way has a write queued, or is filled in its own slot,
// takes the line from the fill buffer instead of the array, from the youngest
// such write.
module kn_ocache_data #(
    parameter SET_W  = 7,
    parameter DEPTH  = 512,
    parameter FILL_W = 3,
    parameter DATA_W = 512,
    parameter WRITES = 4
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // data stage
    input  wire                          read_valid,
    input  wire [           SET_W-1:0]   read_set,
    input  wire [                 1:0]   read_way,
    input  wire                          fill_valid,
    input  wire [           SET_W-1:0]   fill_set,
    input  wire [                 1:0]   fill_way,
    input  wire [          FILL_W-1:0]   fill_index,
    // the fill-buffer line of the write
    output wire                          write_valid,
    output wire [          FILL_W-1:0]   write_index,
    input  wire [          DATA_W-1:0]   write_data,
    // writes queued
    output wire [$clog2(WRITES+1)-1:0]   write_count,
    // hit data in the output stage, from the array or the fill buffer
    output wire [          FILL_W-1:0]   forward_index,
    input  wire [          DATA_W-1:0]   forward_data,
    output wire [          DATA_W-1:0]   read_data
);

  localparam COUNT_W = $clog2(WRITES + 1);
  localparam ADDR_W = SET_W + 2;
  localparam RAM_ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [COUNT_W-1:0] ONE = 1;

  integer i;

  // Write queue, oldest in entry 0
  reg  [COUNT_W-1:0] count_reg;
  reg  [ ADDR_W-1:0] queue_addr_reg [0:WRITES-1];
  reg  [ FILL_W-1:0] queue_index_reg[0:WRITES-1];

  wire               queued = count_reg != {COUNT_W{1'b0}};
  wire               port_free = !read_valid;
  wire               write_queued = port_free && queued;
  wire               write_direct = port_free && !queued && fill_valid;
  wire               push = fill_valid && !write_direct;
  wire [ADDR_W-1:0] fill_addr = {fill_set, fill_way};

  assign write_valid = write_queued || write_direct;
  assign write_index = queued ? queue_index_reg[0] : fill_index;
  assign write_count = count_reg;

  wire [ADDR_W-1:0] write_addr = queued ? queue_addr_reg[0] : fill_addr;

  // The slot after the pop is where a push lands
  wire [COUNT_W-1:0] push_at = write_queued ? count_reg - ONE : count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= count_reg - (write_queued ? ONE : {COUNT_W{1'b0}}) +
          (push ? ONE : {COUNT_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < WRITES; i = i + 1) begin
      if (push && push_at == i[COUNT_W-1:0]) begin
        queue_addr_reg[i]  <= fill_addr;
        queue_index_reg[i] <= fill_index;
      end else if (write_queued && i < WRITES - 1) begin
        queue_addr_reg[i]  <= queue_addr_reg[i+1];
        queue_index_reg[i] <= queue_index_reg[i+1];
      end
    end
  end

  // Youngest write of the hit's way: the fill of its own slot, else the
  // latest queued entry
  wire [ADDR_W-1:0] read_addr = {read_set, read_way};
  reg               forward;
  reg [FILL_W-1:0]  forward_from;

  always @* begin
    forward = 1'b0;
    forward_from = fill_index;
    for (i = 0; i < WRITES; i = i + 1) begin
      if (i[COUNT_W-1:0] < count_reg && queue_addr_reg[i] == read_addr) begin
        forward = 1'b1;
        forward_from = queue_index_reg[i];
      end
    end
    if (fill_valid && fill_addr == read_addr) begin
      forward = 1'b1;
      forward_from = fill_index;
    end
  end

  reg              forward_reg;
  reg [FILL_W-1:0] forward_index_reg;

  always @(posedge clk) begin
    forward_reg       <= read_valid && forward;
    forward_index_reg <= forward_from;
  end

  assign forward_index = forward_index_reg;

  wire [DATA_W-1:0] ram_rdata;

  kn_ram_1rw #(
      .WIDTH(DATA_W),
      .DEPTH(DEPTH)
  ) array (
      .clk  (clk),
      .en   (read_valid || write_valid),
      .we   (write_valid),
      .addr (read_valid ? read_addr[RAM_ADDR_W-1:0] : write_addr[RAM_ADDR_W-1:0]),
      .wdata(write_data),
      .rdata(ram_rdata)
  );

  assign read_data = forward_reg ? forward_data : ram_rdata;

endmodule

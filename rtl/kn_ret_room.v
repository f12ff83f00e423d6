// Result writer per-epoch room: record slots left, slots taken, the batch's
// reads and the job
//
// Each row holds the batch's reads, the record room left and the slots taken.
// A row is written at setup and by every record written in stage C, never
// both in one cycle, because the setup write comes four cycles after the
// setup and selection is held around it. Three copies of the row RAM serve
// the placement, the completion records and the epoch accounting, one read
// each a cycle.
`include "kn_defs.vh"

module kn_ret_room #(
    parameter EPOCHS = 128,
    parameter EW     = 7
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // job at setup, for records waiting in the input slots
    input  wire                      area_valid,
    input  wire [            EW-1:0] area_epoch,
    input  wire [     `KN_JOB_W-1:0] area_job,
    // row at setup: the batch's reads and its room, no slots taken
    input  wire                      start_valid,
    input  wire [            EW-1:0] start_epoch,
    input  wire [`KN_READ_CNT_W-1:0] start_reads,
    input  wire [ `KN_REC_IDX_W-1:0] start_room,
    // a written record's room left and slots taken
    input  wire                      write_valid,
    input  wire [            EW-1:0] write_epoch,
    input  wire [`KN_READ_CNT_W-1:0] write_reads,
    input  wire [ `KN_REC_IDX_W-1:0] write_left,
    input  wire [ `KN_REC_IDX_W-1:0] write_taken,
    // placement read, data a cycle later
    input  wire                      read_valid,
    input  wire [            EW-1:0] read_epoch,
    output wire [`KN_READ_CNT_W-1:0] read_reads,
    output wire [ `KN_REC_IDX_W-1:0] read_room,
    output wire [ `KN_REC_IDX_W-1:0] read_taken,
    // completion record read, data a cycle later
    input  wire                      query_valid,
    input  wire [            EW-1:0] query_epoch,
    output wire [ `KN_REC_IDX_W-1:0] query_records,
    // epoch accounting read, data a cycle later
    input  wire                      count_valid,
    input  wire [            EW-1:0] count_epoch,
    output wire [`KN_READ_CNT_W-1:0] count_reads,
    output wire [ `KN_REC_IDX_W-1:0] count_records,
    output wire [        EPOCHS-1:0] locate
);

  localparam REC_W = `KN_REC_IDX_W;
  localparam READS_W = `KN_READ_CNT_W;
  localparam ROW_W = READS_W + 2 * REC_W;

  reg [EPOCHS-1:0] locate_reg;

  assign locate = locate_reg;

  always @(posedge clk) begin
    if (!rst_n) locate_reg <= {EPOCHS{1'b0}};
    else if (area_valid) locate_reg[area_epoch] <= (area_job == `KN_JOB_LOCATE);
  end

  // Row writes
  wire row_wen = start_valid || write_valid;
  wire [EW-1:0] row_waddr = start_valid ? start_epoch : write_epoch;
  wire [ROW_W-1:0] row_wdata = start_valid ? {start_reads, start_room, {REC_W{1'b0}}} :
      {write_reads, write_left, write_taken};

  // Row copies
  wire [ROW_W-1:0] place_row;
  wire [ROW_W-1:0] query_row;
  wire [ROW_W-1:0] count_row;

  kn_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(EPOCHS)
  ) place_ram (
      .clk  (clk),
      .wen  (row_wen),
      .waddr(row_waddr),
      .wdata(row_wdata),
      .ren  (read_valid),
      .raddr(read_epoch),
      .rdata(place_row)
  );

  kn_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(EPOCHS)
  ) query_ram (
      .clk  (clk),
      .wen  (row_wen),
      .waddr(row_waddr),
      .wdata(row_wdata),
      .ren  (query_valid),
      .raddr(query_epoch),
      .rdata(query_row)
  );

  kn_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(EPOCHS)
  ) count_ram (
      .clk  (clk),
      .wen  (row_wen),
      .waddr(row_waddr),
      .wdata(row_wdata),
      .ren  (count_valid),
      .raddr(count_epoch),
      .rdata(count_row)
  );

  assign {read_reads, read_room, read_taken} = place_row;
  assign query_records = query_row[REC_W-1:0];
  assign {count_reads, count_records} = {count_row[ROW_W-1-:READS_W], count_row[REC_W-1:0]};

  wire unused_bits = |{query_row[ROW_W-1:REC_W], count_row[2*REC_W-1:REC_W]};

endmodule

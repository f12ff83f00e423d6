// Result writer per-epoch room: record slots left, slots taken, and the job
`include "kn_defs.vh"

module kn_ret_room #(
    parameter EPOCHS = 128,
    parameter EW     = 7
) (
    input  wire                              clk,
    input  wire                              rst_n,
    // allocation clears the slots taken, setup sets the room and the job
    input  wire                              alloc_fire,
    input  wire [                    EW-1:0] alloc_epoch,
    input  wire                              area_valid,
    input  wire [                    EW-1:0] area_epoch,
    input  wire [             `KN_JOB_W-1:0] area_job,
    input  wire [         `KN_REC_IDX_W-1:0] area_room,
    // a written record's room left and slots taken
    input  wire                              write_valid,
    input  wire [                    EW-1:0] write_epoch,
    input  wire [         `KN_REC_IDX_W-1:0] write_left,
    input  wire [         `KN_REC_IDX_W-1:0] write_taken,
    // lookups
    input  wire [                EPOCHS-1:0] read_hot,
    output reg  [         `KN_REC_IDX_W-1:0] read_room,
    output reg  [         `KN_REC_IDX_W-1:0] read_taken,
    output wire [                EPOCHS-1:0] locate,
    output wire [  EPOCHS*`KN_REC_IDX_W-1:0] epoch_records,
    input  wire [                    EW-1:0] query_epoch,
    output wire [         `KN_REC_IDX_W-1:0] query_records
);

  localparam REC_W = `KN_REC_IDX_W;

  reg [ REC_W-1:0] room_reg   [0:EPOCHS-1];
  reg [ REC_W-1:0] records_reg[0:EPOCHS-1];
  reg [EPOCHS-1:0] locate_reg;

  assign locate = locate_reg;
  assign query_records = records_reg[query_epoch];

  genvar e;
  generate
    for (e = 0; e < EPOCHS; e = e + 1) begin : g_records_out
      assign epoch_records[e*REC_W+:REC_W] = records_reg[e];
    end
  endgenerate

  // One-hot read, decoded a stage early by the caller
  integer row;

  always @* begin
    read_room  = {REC_W{1'b0}};
    read_taken = {REC_W{1'b0}};
    for (row = 0; row < EPOCHS; row = row + 1) begin
      if (read_hot[row]) begin
        read_room  = read_room | room_reg[row];
        read_taken = read_taken | records_reg[row];
      end
    end
  end

  // The clear waits a cycle, since no item of a new epoch comes that soon
  reg          clear_valid_reg;
  reg [EW-1:0] clear_epoch_reg;

  always @(posedge clk) begin
    if (!rst_n) clear_valid_reg <= 1'b0;
    else clear_valid_reg <= alloc_fire;
  end

  always @(posedge clk) clear_epoch_reg <= alloc_epoch;

  integer epoch;
  always @(posedge clk) begin
    if (!rst_n) begin
      locate_reg <= {EPOCHS{1'b0}};
      for (epoch = 0; epoch < EPOCHS; epoch = epoch + 1) begin
        room_reg[epoch]    <= {REC_W{1'b0}};
        records_reg[epoch] <= {REC_W{1'b0}};
      end
    end else begin
      if (clear_valid_reg) records_reg[clear_epoch_reg] <= {REC_W{1'b0}};
      if (area_valid) begin
        room_reg[area_epoch]   <= area_room;
        locate_reg[area_epoch] <= (area_job == `KN_JOB_LOCATE);
      end
      if (write_valid) begin
        room_reg[write_epoch]    <= write_left;
        records_reg[write_epoch] <= write_taken;
      end
    end
  end

endmodule

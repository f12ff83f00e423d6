// Result writer epoch table: ownership, batch status and the settled test
//
// An epoch can complete once every read has a placed summary, every write
// has its response and every reserved record slot is filled. The sum of
// those three is the batch's reads plus its reserved slots, less its data
// responses and dropped positions: a summary and a written position each
// finish one thing and start a write, so they leave it alone. The placement
// unit keeps the reserved slots, and here each epoch counts its responses
// and dropped positions, starting from minus its reads at setup. Every part
// of the sum is never negative, so the epoch has settled exactly when the
// two are equal.
`include "kn_defs.vh"

module kn_ret_epoch #(
    parameter EPOCHS = 128,
    parameter EW     = 7
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // allocation and release
    input  wire                        alloc_fire,
    input  wire [              EW-1:0] alloc_epoch,
    input  wire [      `KN_RING_W-1:0] alloc_ring,
    input  wire                        retire_fire,
    input  wire [              EW-1:0] retire_epoch,
    // setup
    input  wire                        setup_valid,
    input  wire [              EW-1:0] setup_epoch,
    input  wire [    `KN_STATUS_W-1:0] setup_status,
    input  wire [   `KN_READ_CNT_W-1:0] setup_reads,
    // placed summaries and written records
    input  wire                        place_summary,
    input  wire [              EW-1:0] place_epoch,
    input  wire [    `KN_STATUS_W-1:0] place_status,
    input  wire [EPOCHS*`KN_REC_IDX_W-1:0] epoch_records,
    // positions, written or dropped
    input  wire                        pos_valid,
    input  wire [              EW-1:0] pos_epoch,
    input  wire                        pos_dropped,
    // data write responses, registered by the caller
    input  wire                        ack_data,
    input  wire [              EW-1:0] ack_epoch,
    input  wire                        ack_error,
    // ring state and lookups
    input  wire [       `KN_RINGS-1:0] ring_drop,
    output wire [EPOCHS*`KN_RING_W-1:0] epoch_ring,
    output wire [          EPOCHS-1:0] epoch_drop,
    output wire [          EPOCHS-1:0] allocated,
    output wire [          EPOCHS-1:0] settled,
    output wire [      `KN_RING_W-1:0] ack_ring,
    output wire                        ack_first_error,
    output wire [      `KN_RING_W-1:0] place_ring,
    output wire [      `KN_RING_W-1:0] pos_ring,
    input  wire [              EW-1:0] query_epoch,
    output wire [    `KN_STATUS_W-1:0] query_status,
    output wire [   `KN_READ_CNT_W-1:0] query_ok,
    output wire [EPOCHS*(`KN_REC_IDX_W+1)-1:0] pending
);

  localparam RW = `KN_RING_W;
  localparam REMAIN_W = `KN_READ_CNT_W;
  localparam REC_W = `KN_REC_IDX_W;
  localparam PENDING_W = REC_W + 1;
  localparam [EPOCHS-1:0] EPOCH_ONE = {{(EPOCHS - 1) {1'b0}}, 1'b1};

  reg  [      EPOCHS-1:0] allocated_reg;
  reg  [      EPOCHS-1:0] setup_reg;
  reg  [      EPOCHS-1:0] write_error_reg;
  reg  [      EPOCHS-1:0] settled_reg;
  reg  [          RW-1:0] ring_of_reg     [0:EPOCHS-1];
  reg  [`KN_STATUS_W-1:0] status_reg      [0:EPOCHS-1];
  reg  [    REMAIN_W-1:0] ok_reg          [0:EPOCHS-1];
  reg  [   PENDING_W-1:0] done_reg        [0:EPOCHS-1];

  genvar e;
  generate
    for (e = 0; e < EPOCHS; e = e + 1) begin : g_epoch_out
      assign epoch_ring[e*RW+:RW] = ring_of_reg[e];
      assign epoch_drop[e] = write_error_reg[e] || ring_drop[ring_of_reg[e]];
      assign pending[e*PENDING_W+:PENDING_W] = {1'b0, epoch_records[e*REC_W+:REC_W]} -
          done_reg[e];
    end
  endgenerate

  assign allocated = allocated_reg;
  assign settled = settled_reg;
  assign ack_ring = ring_of_reg[ack_epoch];
  assign ack_first_error = ack_data && ack_error && !write_error_reg[ack_epoch];
  assign place_ring = ring_of_reg[place_epoch];
  assign pos_ring = ring_of_reg[pos_epoch];
  assign query_status = status_reg[query_epoch];
  assign query_ok = ok_reg[query_epoch];

  // One-hot decodes of every table access
  wire [EPOCHS-1:0] alloc_hot = alloc_fire ? (EPOCH_ONE << alloc_epoch) : {EPOCHS{1'b0}};
  wire [EPOCHS-1:0] retire_hot = retire_fire ? (EPOCH_ONE << retire_epoch) : {EPOCHS{1'b0}};
  wire [EPOCHS-1:0] setup_hot = setup_valid ? (EPOCH_ONE << setup_epoch) : {EPOCHS{1'b0}};
  wire [EPOCHS-1:0] data_ack_hot = ack_data ? (EPOCH_ONE << ack_epoch) : {EPOCHS{1'b0}};

  // Count updates one cycle after their events, decoded into registers so
  // that only the counters remain in the update path
  reg [EPOCHS-1:0] sum_hot_reg;
  reg [EPOCHS-1:0] drop_hot_reg;
  reg [EPOCHS-1:0] data_ack_hot_reg;
  reg [EPOCHS-1:0] alloc_hot_reg;
  reg [      RW-1:0] alloc_ring_reg;
  reg              sum_ok_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_hot_reg      <= {EPOCHS{1'b0}};
      drop_hot_reg     <= {EPOCHS{1'b0}};
      data_ack_hot_reg <= {EPOCHS{1'b0}};
      alloc_hot_reg    <= {EPOCHS{1'b0}};
    end else begin
      sum_hot_reg <= place_summary ? (EPOCH_ONE << place_epoch) : {EPOCHS{1'b0}};
      drop_hot_reg <= (pos_valid && pos_dropped) ? (EPOCH_ONE << pos_epoch) : {EPOCHS{1'b0}};
      data_ack_hot_reg <= data_ack_hot;
      alloc_hot_reg <= alloc_hot;
    end
  end

  always @(posedge clk) begin
    sum_ok_reg     <= (place_status == `KN_ST_OK);
    alloc_ring_reg <= alloc_ring;
  end

  // Setup starts the count at minus the batch's reads
  wire [PENDING_W-1:0] setup_start = {PENDING_W{1'b0}} -
      {{(PENDING_W - REMAIN_W) {1'b0}}, setup_reads};

  integer epoch;
  always @(posedge clk) begin
    if (!rst_n) begin
      allocated_reg   <= {EPOCHS{1'b0}};
      setup_reg       <= {EPOCHS{1'b0}};
      write_error_reg <= {EPOCHS{1'b0}};
      settled_reg     <= {EPOCHS{1'b0}};
      for (epoch = 0; epoch < EPOCHS; epoch = epoch + 1) begin
        done_reg[epoch]    <= {PENDING_W{1'b0}};
        ok_reg[epoch]      <= {REMAIN_W{1'b0}};
        status_reg[epoch]  <= `KN_ST_OK;
        ring_of_reg[epoch] <= {RW{1'b0}};
      end
    end else begin
      for (epoch = 0; epoch < EPOCHS; epoch = epoch + 1) begin
        settled_reg[epoch] <= allocated_reg[epoch] && setup_reg[epoch] &&
            ({1'b0, epoch_records[epoch*REC_W+:REC_W]} == done_reg[epoch]);

        if (alloc_hot[epoch]) begin
          allocated_reg[epoch]   <= 1'b1;
          setup_reg[epoch]       <= 1'b0;
          write_error_reg[epoch] <= 1'b0;
        end
        if (retire_hot[epoch]) allocated_reg[epoch] <= 1'b0;

        // The ring is set a cycle after the allocation, before any event of
        // the new batch can reach it. Setup comes before any event of the
        // batch, so it loads the count.
        if (alloc_hot_reg[epoch]) ring_of_reg[epoch] <= alloc_ring_reg;
        if (setup_hot[epoch]) begin
          done_reg[epoch] <= setup_start;
        end else begin
          done_reg[epoch] <= done_reg[epoch] + {{(PENDING_W - 1) {1'b0}}, drop_hot_reg[epoch]} +
              {{(PENDING_W - 1) {1'b0}}, data_ack_hot_reg[epoch]};
        end

        if (setup_hot[epoch]) begin
          setup_reg[epoch]  <= 1'b1;
          status_reg[epoch] <= setup_status;
          ok_reg[epoch]     <= {REMAIN_W{1'b0}};
        end else if (sum_hot_reg[epoch] && sum_ok_reg) begin
          ok_reg[epoch] <= ok_reg[epoch] + 1'b1;
        end

        if (data_ack_hot[epoch] && ack_error) begin
          write_error_reg[epoch] <= 1'b1;
          if (status_reg[epoch] == `KN_ST_OK) status_reg[epoch] <= `KN_ST_WRITE_ERROR;
        end
      end
    end
  end

endmodule

// Result writer epoch table: ownership, batch status and the settled test
//
// An epoch can complete once every read has a placed summary, every write
// has its response and every reserved record slot is filled. That sum is the
// batch's reads plus its reserved slots, less its data responses and dropped
// positions, because a summary and a written position each finish one thing
// and start a write. The reads and slots live in the room rows, and here a
// RAM counts each epoch's responses and dropped positions, one update a
// cycle. Only those updates can bring the sum to zero, so each one reads the
// epoch's room row as well and sets the epoch's settled bit, two cycles
// later, once the two sides are equal.
`include "kn_defs.vh"

module kn_ret_epoch #(
    parameter EPOCHS     = 128,
    parameter EW         = 7,
    parameter DROP_DEPTH = 8
) (
    input  wire                            clk,
    input  wire                            rst_n,
    // allocation and release
    input  wire                            alloc_fire,
    input  wire [                  EW-1:0] alloc_epoch,
    input  wire [          `KN_RING_W-1:0] alloc_ring,
    input  wire                            retire_fire,
    input  wire [                  EW-1:0] retire_epoch,
    // setup, and its room row four cycles later
    input  wire                            setup_valid,
    input  wire [                  EW-1:0] setup_epoch,
    input  wire                            start_valid,
    input  wire [                  EW-1:0] start_epoch,
    input  wire                            start_empty,
    // placed summaries
    input  wire                            place_summary,
    input  wire [                  EW-1:0] place_epoch,
    input  wire [        `KN_STATUS_W-1:0] place_status,
    // positions, written or dropped
    input  wire                            pos_valid,
    input  wire [                  EW-1:0] pos_epoch,
    input  wire                            pos_dropped,
    output wire [$clog2(DROP_DEPTH+1)-1:0] drops_queued,
    output wire                            drop_stalled,
    // data write responses, registered by the caller
    input  wire                            ack_data,
    input  wire [                  EW-1:0] ack_epoch,
    input  wire                            ack_error,
    // room row reads, data a cycle later
    output wire                            count_valid,
    output wire [                  EW-1:0] count_epoch,
    input  wire [      `KN_READ_CNT_W-1:0] count_reads,
    input  wire [       `KN_REC_IDX_W-1:0] count_records,
    // ring state and lookups
    input  wire [           `KN_RINGS-1:0] ring_drop,
    output wire [   EPOCHS*`KN_RING_W-1:0] epoch_ring,
    output wire [              EPOCHS-1:0] epoch_drop,
    output wire [              EPOCHS-1:0] allocated,
    output wire [              EPOCHS-1:0] settled,
    output wire [          `KN_RING_W-1:0] ack_ring,
    output wire                            ack_first_error,
    output wire [          `KN_RING_W-1:0] place_ring,
    output wire [          `KN_RING_W-1:0] pos_ring,
    // completion record lookups, data a cycle later
    input  wire                            query_valid,
    input  wire [                  EW-1:0] query_epoch,
    output reg                             query_error,
    output reg  [      `KN_READ_CNT_W-1:0] query_ok
);

  localparam RW = `KN_RING_W;
  localparam REMAIN_W = `KN_READ_CNT_W;
  localparam REC_W = `KN_REC_IDX_W;
  localparam DONE_W = REC_W + 1;

  reg [  EPOCHS-1:0] allocated_reg;
  reg [  EPOCHS-1:0] setup_reg;
  reg [  EPOCHS-1:0] write_error_reg;
  reg [  EPOCHS-1:0] settled_reg;
  reg [  EPOCHS-1:0] counted_reg;
  reg [      RW-1:0] ring_of_reg     [0:EPOCHS-1];
  reg [REMAIN_W-1:0] ok_reg          [0:EPOCHS-1];

  genvar e;
  generate
    for (e = 0; e < EPOCHS; e = e + 1) begin : g_epoch_out
      assign epoch_ring[e*RW+:RW] = ring_of_reg[e];
      assign epoch_drop[e] = write_error_reg[e] || ring_drop[ring_of_reg[e]];
    end
  endgenerate

  assign allocated = allocated_reg;
  assign settled = settled_reg;
  assign ack_ring = ring_of_reg[ack_epoch];
  assign ack_first_error = ack_data && ack_error && !write_error_reg[ack_epoch];
  assign place_ring = ring_of_reg[place_epoch];
  assign pos_ring = ring_of_reg[pos_epoch];

  // A completion record is issued only after its epoch settled, when both
  // are final
  always @(posedge clk) begin
    if (query_valid) begin
      query_error <= write_error_reg[query_epoch];
      query_ok    <= ok_reg[query_epoch];
    end
  end

  // Ownership, ring and write errors. The ring is set a cycle after the
  // allocation, before any event of the new batch can reach it.
  reg          alloc1_valid_reg;
  reg [EW-1:0] alloc1_epoch_reg;
  reg [RW-1:0] alloc1_ring_reg;

  always @(posedge clk) begin
    if (!rst_n) alloc1_valid_reg <= 1'b0;
    else alloc1_valid_reg <= alloc_fire;
  end

  always @(posedge clk) begin
    alloc1_epoch_reg <= alloc_epoch;
    alloc1_ring_reg  <= alloc_ring;
  end

  integer epoch;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (epoch = 0; epoch < EPOCHS; epoch = epoch + 1) ring_of_reg[epoch] <= {RW{1'b0}};
    end else if (alloc1_valid_reg) begin
      ring_of_reg[alloc1_epoch_reg] <= alloc1_ring_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      allocated_reg   <= {EPOCHS{1'b0}};
      setup_reg       <= {EPOCHS{1'b0}};
      write_error_reg <= {EPOCHS{1'b0}};
    end else begin
      if (alloc_fire) begin
        allocated_reg[alloc_epoch]   <= 1'b1;
        setup_reg[alloc_epoch]       <= 1'b0;
        write_error_reg[alloc_epoch] <= 1'b0;
      end
      if (retire_fire) allocated_reg[retire_epoch] <= 1'b0;
      if (setup_valid) setup_reg[setup_epoch] <= 1'b1;
      if (ack_data && ack_error) write_error_reg[ack_epoch] <= 1'b1;
    end
  end

  // Summaries that read OK, counted a cycle after their events
  reg          ok1_valid_reg;
  reg [EW-1:0] ok1_epoch_reg;

  always @(posedge clk) begin
    if (!rst_n) ok1_valid_reg <= 1'b0;
    else ok1_valid_reg <= place_summary && (place_status == `KN_ST_OK);
  end

  always @(posedge clk) begin
    ok1_epoch_reg <= place_epoch;
    if (setup_valid) ok_reg[setup_epoch] <= {REMAIN_W{1'b0}};
    if (ok1_valid_reg && !(setup_valid && (setup_epoch == ok1_epoch_reg)))
      ok_reg[ok1_epoch_reg] <= ok_reg[ok1_epoch_reg] + 1'b1;
  end

  // Dropped positions wait here while a response takes the count; the
  // position port holds back new positions to leave room for them
  wire          drop_valid;
  wire [EW-1:0] drop_epoch;
  wire          drop_ready;
  wire          take_drop = drop_valid && (!ack_data || (drop_epoch == ack_epoch));

  kn_fifo #(
      .WIDTH(EW),
      .DEPTH(DROP_DEPTH)
  ) drops (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(pos_valid && pos_dropped),
      .s_ready(drop_ready),
      .s_data (pos_epoch),
      .m_valid(drop_valid),
      .m_ready(take_drop),
      .m_data (drop_epoch),
      .count  (drops_queued)
  );

  // A response of another epoch can come in every cycle for as long as
  // another ring writes a beat a cycle. So a dropped position that has waited
  // DROP_PATIENCE cycles stops the write port until it is counted.
  localparam DROP_PATIENCE = 15;
  localparam PATIENCE_W = $clog2(DROP_PATIENCE + 1);
  localparam [PATIENCE_W-1:0] PATIENCE_LIMIT = DROP_PATIENCE[PATIENCE_W-1:0];

  reg [PATIENCE_W-1:0] drop_wait_reg;

  always @(posedge clk) begin
    if (!rst_n || !drop_valid || take_drop) drop_wait_reg <= {PATIENCE_W{1'b0}};
    else if (drop_wait_reg != PATIENCE_LIMIT) drop_wait_reg <= drop_wait_reg + 1'b1;
  end

  assign drop_stalled = (drop_wait_reg == PATIENCE_LIMIT);

  // Count update: read the count and the room row now, add a cycle later
  // and write the sum back a cycle after that. The two updates before are
  // not in the RAM yet, so they come from their registers; a count not
  // written since setup is zero.
  assign count_valid = ack_data || drop_valid;
  assign count_epoch = ack_data ? ack_epoch : drop_epoch;

  reg               c1_valid_reg;
  reg  [    EW-1:0] c1_epoch_reg;
  reg  [       1:0] c1_step_reg;
  reg               c1_near_reg;
  reg               c1_next_reg;
  reg               c1_fresh_reg;
  reg               c2_valid_reg;
  reg  [    EW-1:0] c2_epoch_reg;
  reg  [DONE_W-1:0] c2_done_reg;
  reg  [DONE_W-1:0] c2_owed_reg;
  reg  [DONE_W-1:0] c3_done_reg;
  wire [DONE_W-1:0] done_rdata;

  always @(posedge clk) begin
    if (!rst_n) begin
      c1_valid_reg <= 1'b0;
      c2_valid_reg <= 1'b0;
    end else begin
      c1_valid_reg <= count_valid;
      c2_valid_reg <= c1_valid_reg;
    end
  end

  always @(posedge clk) begin
    c1_epoch_reg <= count_epoch;
    c1_step_reg  <= {1'b0, ack_data} + {1'b0, take_drop};
    c1_near_reg  <= c1_valid_reg && (c1_epoch_reg == count_epoch);
    c1_next_reg  <= c2_valid_reg && (c2_epoch_reg == count_epoch);
    c1_fresh_reg <= !counted_reg[count_epoch];
  end

  wire [DONE_W-1:0] c1_before = c1_near_reg ? c2_done_reg : c1_next_reg ? c3_done_reg :
      c1_fresh_reg ? {DONE_W{1'b0}} : done_rdata;
  wire [DONE_W-1:0] c1_done = c1_before + {{(DONE_W - 2) {1'b0}}, c1_step_reg};
  wire [DONE_W-1:0] c1_owed = {{(DONE_W - REMAIN_W) {1'b0}}, count_reads} + {1'b0, count_records};

  always @(posedge clk) begin
    c2_epoch_reg <= c1_epoch_reg;
    c2_done_reg  <= c1_done;
    c2_owed_reg  <= c1_owed;
    c3_done_reg  <= c2_done_reg;
  end

  kn_ram_1r1w #(
      .WIDTH(DONE_W),
      .DEPTH(EPOCHS)
  ) done_ram (
      .clk  (clk),
      .wen  (c2_valid_reg),
      .waddr(c2_epoch_reg),
      .wdata(c2_done_reg),
      .ren  (count_valid),
      .raddr(count_epoch),
      .rdata(done_rdata)
  );

  // Settled bits: a batch without reads settles as its room row is written
  always @(posedge clk) begin
    if (!rst_n) begin
      settled_reg <= {EPOCHS{1'b0}};
      counted_reg <= {EPOCHS{1'b0}};
    end else begin
      if (setup_valid) counted_reg[setup_epoch] <= 1'b0;
      if (c2_valid_reg) counted_reg[c2_epoch_reg] <= 1'b1;
      if (alloc_fire) settled_reg[alloc_epoch] <= 1'b0;
      if (start_valid && start_empty) settled_reg[start_epoch] <= 1'b1;
      if (c2_valid_reg && (c2_done_reg == c2_owed_reg)) settled_reg[c2_epoch_reg] <= 1'b1;
    end
  end

  wire unused_bits = |{drop_ready, setup_reg};

endmodule

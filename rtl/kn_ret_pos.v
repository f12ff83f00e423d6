// Result writer positions: each position record goes to its reserved slot
//
// A position is taken whenever the write queue has room for it, whatever the
// record path and the locate work streams are doing. It is written at the
// record base plus its slot, or counted and dropped when its ring is dropped
// or its batch had a write error. Every position is reported as an epoch
// event so that the epoch's walk count goes down.
`include "kn_defs.vh"

module kn_ret_pos #(
    parameter EPOCHS    = 128,
    parameter EW        = 7,
    parameter POS_DEPTH = 8
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           live,
    // record base of each epoch, written as the epoch is set up
    input  wire                           area_valid,
    input  wire [                 EW-1:0] area_epoch,
    input  wire [    `KN_HOST_ADDR_W-1:0] area_base,
    input  wire [             EPOCHS-1:0] epoch_drop,
    // positions from the contig stage
    input  wire                           s_pos_valid,
    output wire                           s_pos_ready,
    input  wire [        `KN_EPOCH_W-1:0] s_pos_epoch,
    input  wire [      `KN_REC_IDX_W-1:0] s_pos_slot,
    input  wire [       `KN_RECORD_W-1:0] s_pos_data,
    // writes
    output wire                           m_pos_valid,
    output wire [    `KN_HOST_ADDR_W-1:0] m_pos_addr,
    output wire [       `KN_RECORD_W-1:0] m_pos_data,
    output wire [                 EW-1:0] m_pos_epoch,
    input  wire [$clog2(POS_DEPTH+1)-1:0] pos_queued,
    input  wire [$clog2(POS_DEPTH+1)-1:0] drops_queued,
    // epoch accounting: one walk back, written or dropped
    output wire                           event_valid,
    output wire [                 EW-1:0] event_epoch,
    output wire                           event_dropped,
    output wire [       `KN_STATUS_W-1:0] event_status,
    output wire                           busy
);

  localparam ADDR_W = `KN_HOST_ADDR_W;
  localparam REC_W = `KN_REC_IDX_W;

  reg           p1_valid_reg;
  reg           busy_reg;
  reg           p2_valid_reg;
  reg           p3_valid_reg;
  wire          fire = s_pos_valid && s_pos_ready;
  wire [EW-1:0] epoch = s_pos_epoch[EW-1:0];

  // Queue space, registered: the queue, the dropped positions waiting to be
  // counted, the stages and the position taken now, with the cycle's pops
  // ignored, so the bit is never optimistic
  reg           space_reg;

  always @(posedge clk) begin
    if (!rst_n) space_reg <= 1'b0;
    else
      space_reg <= ({2'b0, pos_queued} + {2'b0, drops_queued} + p1_valid_reg + p2_valid_reg +
          p3_valid_reg + fire) < POS_DEPTH;
  end

  assign s_pos_ready = live && space_reg;

  // Record base of the position's batch. The write waits a cycle in
  // registers, so that the RAM pins see no input port; no position of the
  // batch comes before its records are placed.
  wire [ADDR_W-1:0] base;
  reg               base_wen_reg;
  reg  [    EW-1:0] base_epoch_reg;
  reg  [ADDR_W-1:0] base_data_reg;

  always @(posedge clk) begin
    if (!rst_n) base_wen_reg <= 1'b0;
    else base_wen_reg <= area_valid;
  end

  always @(posedge clk) begin
    base_epoch_reg <= area_epoch;
    base_data_reg  <= area_base;
  end

  kn_ram_1r1w #(
      .WIDTH(ADDR_W),
      .DEPTH(EPOCHS)
  ) base_ram (
      .clk  (clk),
      .wen  (base_wen_reg),
      .waddr(base_epoch_reg),
      .wdata(base_data_reg),
      .ren  (fire),
      .raddr(epoch),
      .rdata(base)
  );

  // Stage 1: slot address, lower half, and the drop decision
  reg [          EW-1:0] p1_epoch_reg;
  reg [       REC_W-1:0] p1_slot_reg;
  reg [`KN_RECORD_W-1:0] p1_data_reg;
  reg                    p1_drop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
      busy_reg     <= 1'b0;
    end else begin
      p1_valid_reg <= fire;
      busy_reg     <= fire || p1_valid_reg || p2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (fire) begin
      p1_epoch_reg <= epoch;
      p1_slot_reg  <= s_pos_slot;
      p1_data_reg  <= s_pos_data;
      p1_drop_reg  <= epoch_drop[epoch];
    end
  end

  // The address add is split over three stages, one adder each, because
  // its operand comes straight from the RAM
  wire [            16:0] p1_low = {1'b0, base[15:0]} + {1'b0, p1_slot_reg[10:0], 5'd0};

  // Stage 2: middle part, and the epoch event
  reg  [          EW-1:0] p2_epoch_reg;
  reg  [            47:0] p2_base_reg;
  reg  [            15:0] p2_slot_reg;
  reg  [            16:0] p2_low_reg;
  reg  [`KN_RECORD_W-1:0] p2_data_reg;
  reg                     p2_drop_reg;
  reg  [`KN_STATUS_W-1:0] p2_status_reg;

  always @(posedge clk) begin
    if (!rst_n) p2_valid_reg <= 1'b0;
    else p2_valid_reg <= p1_valid_reg;
  end

  always @(posedge clk) begin
    if (p1_valid_reg) begin
      p2_epoch_reg  <= p1_epoch_reg;
      p2_base_reg   <= base[ADDR_W-1:16];
      p2_slot_reg   <= p1_slot_reg[REC_W-1:11];
      p2_low_reg    <= p1_low;
      p2_data_reg   <= p1_data_reg;
      p2_drop_reg   <= p1_drop_reg;
      p2_status_reg <= p1_data_reg[`KN_POS_STATUS];
    end
  end

  wire [16:0] p2_middle = {1'b0, p2_base_reg[15:0]} + {1'b0, p2_slot_reg} + {16'd0, p2_low_reg[16]};

  // Stage 3: upper part, into the write queue
  reg [EW-1:0] p3_epoch_reg;
  reg [31:0] p3_high_reg;
  reg [32:0] p3_low_reg;
  reg [`KN_RECORD_W-1:0] p3_data_reg;

  always @(posedge clk) begin
    if (!rst_n) p3_valid_reg <= 1'b0;
    else p3_valid_reg <= p2_valid_reg && !p2_drop_reg;
  end

  always @(posedge clk) begin
    if (p2_valid_reg) begin
      p3_epoch_reg <= p2_epoch_reg;
      p3_high_reg  <= p2_base_reg[47:16];
      p3_low_reg   <= {p2_middle, p2_low_reg[15:0]};
      p3_data_reg  <= p2_data_reg;
    end
  end

  assign m_pos_valid = p3_valid_reg;
  assign m_pos_addr = {p3_high_reg + {31'd0, p3_low_reg[32]}, p3_low_reg[31:0]};
  assign m_pos_data = p3_data_reg;
  assign m_pos_epoch = p3_epoch_reg;

  // Every position counts once it has its slot, written or dropped; the
  // count comes before the write, so never after its response
  assign event_valid = p2_valid_reg;
  assign event_epoch = p2_epoch_reg;
  assign event_dropped = p2_drop_reg;
  assign event_status = p2_status_reg;
  assign busy = busy_reg;

  // The epoch port is wider than the table when EPOCHS is small
  wire unused_bits = |{s_pos_epoch};

endmodule

// LF request side of the occurrence unit: two lanes, pairing and issue queues by bank
`include "kn_defs.vh"

// Lane b takes the LF steps of walks with bit 0 = b, one a cycle while its
// credit allows. A step goes through three stages that find its bucket line,
// writes the LF table of response lane b, and waits in the issue queue of its
// lane and cache bank, so a step for a busy bank never holds up the other
// bank. Two steps taken in one cycle in one bucket are paired: the step of the
// carrying lane takes both offsets into one lookup and the other step makes
// none. Its answer crosses to its own lane through a queue of CROSS_DEPTH
// places, and a pair is formed only while that queue has a place for it.
module kn_occ_lf #(
    parameter CONTEXTS    = 512,
    parameter CROSS_DEPTH = 16,
    parameter ID_W        = $clog2(CONTEXTS)
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [`KN_ROW_W-`KN_BUCKET_OFS_W-1:0] primary_bucket,
    input  wire [        `KN_LINE_W-1:0] base_line,
    // LF steps, lane b for walks with bit 0 = b
    input  wire [                   1:0] s_lf_valid,
    output wire [                   1:0] s_lf_ready,
    input  wire [            2*ID_W-1:0] s_lf_walk,
    input  wire [       2*`KN_ROW_W-1:0] s_lf_row,
    // LF table writes, lane b to response lane b
    output wire [                   1:0] table_wen,
    output wire [        2*(ID_W-1)-1:0] table_waddr,
    output wire [                   1:0] table_primary,
    output wire [2*`KN_BUCKET_OFS_W-1:0] table_offset,
    output wire [                   1:0] table_pair,
    output wire [        2*(ID_W-1)-1:0] table_partner,
    output wire [2*`KN_BUCKET_OFS_W-1:0] table_partner_offset,
    // issue queue heads, index 2 * lane + bank
    output wire [                   3:0] head_valid,
    output wire [            4*ID_W-1:0] head_walk,
    output wire [      4*`KN_LINE_W-1:0] head_line,
    output wire [                   7:0] head_port,
    input  wire [                   3:0] head_taken,
    // crossing answers delivered, by destination lane
    input  wire [                   1:0] cross_done
);

  localparam ROW_W = `KN_ROW_W;
  localparam LINE_W = `KN_LINE_W;
  localparam OFS_W = `KN_BUCKET_OFS_W;
  localparam BUCKET_W = ROW_W - OFS_W;
  localparam HIGH_ID_W = ID_W - 1;
  localparam LO_W = ROW_W / 2;
  localparam HI_W = ROW_W - LO_W;
  localparam BASE_LO_W = LO_W - OFS_W;
  localparam BASE_HI_W = LINE_W - BASE_LO_W;
  localparam ISSUE_DEPTH = 8;
  localparam ISSUE_COUNT_W = $clog2(ISSUE_DEPTH + 1);
  localparam [ISSUE_COUNT_W-1:0] ISSUE_LIMIT = ISSUE_DEPTH;
  localparam CROSS_COUNT_W = $clog2(CROSS_DEPTH + 1);
  localparam [CROSS_COUNT_W-1:0] CROSS_LIMIT = CROSS_DEPTH;
  localparam ISSUE_W = ID_W + 1 + LINE_W + 2;

  wire [BASE_HI_W-1:0] base_high = base_line[LINE_W-1:BASE_LO_W];

  integer i;
  genvar lane;
  genvar queue;

  // Credits
  //
  // A lane's credit covers its steps from accept until their lookup is sent.
  // A paired step is carried by the other lane's lookup and gives its credit
  // back when that lookup is sent, so a lane can get back up to four in one
  // cycle. Each issue queue holds only steps of its own lane, so no queue can
  // overflow. Credits come back a cycle after the pick, from a register, to
  // keep the port room and the pick off the counter's adder.
  reg  [                1:0] enable_reg;
  reg  [2*ISSUE_COUNT_W-1:0] queued_reg;
  wire [2*ISSUE_COUNT_W-1:0] queued_next;
  wire [                1:0] take = s_lf_valid & s_lf_ready;
  wire [                3:0] head_pair;
  reg  [                3:0] taken_reg;
  reg  [                3:0] paired_taken_reg;

  assign s_lf_ready = enable_reg;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_credit
      localparam OTHER = 1 - lane;
      wire [ISSUE_COUNT_W-1:0] released = {{(ISSUE_COUNT_W - 1) {1'b0}}, taken_reg[2*lane]} +
          {{(ISSUE_COUNT_W - 1) {1'b0}}, taken_reg[2*lane+1]} +
          {{(ISSUE_COUNT_W - 1) {1'b0}}, paired_taken_reg[2*OTHER]} +
          {{(ISSUE_COUNT_W - 1) {1'b0}}, paired_taken_reg[2*OTHER+1]};
      assign queued_next[lane*ISSUE_COUNT_W+:ISSUE_COUNT_W] =
          queued_reg[lane*ISSUE_COUNT_W+:ISSUE_COUNT_W] +
          {{(ISSUE_COUNT_W - 1) {1'b0}}, take[lane]} - released;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg <= 2'b00;
      queued_reg <= {(2 * ISSUE_COUNT_W) {1'b0}};
      taken_reg <= 4'b0000;
      paired_taken_reg <= 4'b0000;
    end else begin
      taken_reg <= head_taken;
      paired_taken_reg <= head_taken & head_pair;
      for (i = 0; i < 2; i = i + 1) begin
        enable_reg[i] <= (queued_next[i*ISSUE_COUNT_W+:ISSUE_COUNT_W] != ISSUE_LIMIT);
      end
      queued_reg <= queued_next;
    end
  end

  // Accept
  reg [        1:0] accept_valid_reg;
  reg [ 2*ID_W-1:0] accept_walk_reg;
  reg [2*ROW_W-1:0] accept_row_reg;

  always @(posedge clk) begin
    if (!rst_n) accept_valid_reg <= 2'b00;
    else accept_valid_reg <= take;
  end

  always @(posedge clk) begin
    for (i = 0; i < 2; i = i + 1) begin
      if (take[i]) begin
        accept_walk_reg[i*ID_W+:ID_W]  <= s_lf_walk[i*ID_W+:ID_W];
        accept_row_reg[i*ROW_W+:ROW_W] <= s_lf_row[i*ROW_W+:ROW_W];
      end
    end
  end

  // Pairing
  //
  // The carrier sends the other step's answer to the other lane, so it needs
  // a place in that lane's crossing queue. The turn bit names the carrier
  // when both queues have room, and flips after each pair to share the work
  // of the response lanes.
  reg  [2*CROSS_COUNT_W-1:0] cross_count_reg;
  reg                        turn_reg;
  wire [                1:0] cross_room;
  wire [BUCKET_W-1:0] bucket0 = accept_row_reg[OFS_W+:BUCKET_W];
  wire [BUCKET_W-1:0] bucket1 = accept_row_reg[ROW_W+OFS_W+:BUCKET_W];
  wire same_bucket = (accept_valid_reg == 2'b11) && (bucket0 == bucket1);
  wire carrier = cross_room[!turn_reg] ? turn_reg : !turn_reg;
  wire pair = same_bucket && (cross_room != 2'b00);
  wire [1:0] formed = {pair && !carrier, pair && carrier};

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_cross
      assign cross_room[lane] = (cross_count_reg[lane*CROSS_COUNT_W+:CROSS_COUNT_W] != CROSS_LIMIT);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      cross_count_reg <= {(2 * CROSS_COUNT_W) {1'b0}};
      turn_reg        <= 1'b0;
    end else begin
      for (i = 0; i < 2; i = i + 1) begin
        cross_count_reg[i*CROSS_COUNT_W+:CROSS_COUNT_W] <=
            cross_count_reg[i*CROSS_COUNT_W+:CROSS_COUNT_W] +
            {{(CROSS_COUNT_W - 1) {1'b0}}, formed[i]} - {{(CROSS_COUNT_W - 1) {1'b0}}, cross_done[i]};
      end
      if (pair) turn_reg <= !carrier;
    end
  end

  // Position: line sums split at the step path's bit, PRIMARY's bucket, and
  // the partner of a pair. The step that a pair leaves behind ends here.
  reg [           1:0] position_valid_reg;
  reg [    2*ID_W-1:0] position_walk_reg;
  reg [     2*OFS_W-1:0] position_offset_reg;
  reg [           1:0] position_primary_reg;
  reg [2*(BASE_LO_W+1)-1:0] position_line_low_reg;
  reg [ 2*BASE_HI_W-1:0] position_line_high_reg;
  reg [           1:0] position_pair_reg;
  reg [2*HIGH_ID_W-1:0] position_partner_reg;
  reg [     2*OFS_W-1:0] position_partner_offset_reg;

  wire [1:0] position_keep;
  wire [2*(BASE_LO_W+1)-1:0] line_low;
  wire [2*BASE_HI_W-1:0] line_high;
  wire [1:0] row_primary;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_position
      localparam [0:0] LANE_BIT = lane;
      wire [BUCKET_W-1:0] bucket = accept_row_reg[lane*ROW_W+OFS_W+:BUCKET_W];
      assign position_keep[lane] = accept_valid_reg[lane] && !(pair && (carrier != LANE_BIT));
      assign line_low[lane*(BASE_LO_W+1)+:BASE_LO_W+1] = {1'b0, base_line[BASE_LO_W-1:0]} +
          {1'b0, bucket[BASE_LO_W-1:0]};
      assign line_high[lane*BASE_HI_W+:BASE_HI_W] = base_high +
          {{(BASE_HI_W - HI_W) {1'b0}}, bucket[BUCKET_W-1:BASE_LO_W]};
      assign row_primary[lane] = (bucket == primary_bucket);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) position_valid_reg <= 2'b00;
    else position_valid_reg <= position_keep;
  end

  always @(posedge clk) begin
    for (i = 0; i < 2; i = i + 1) begin
      if (accept_valid_reg[i]) begin
        position_walk_reg[i*ID_W+:ID_W] <= accept_walk_reg[i*ID_W+:ID_W];
        position_offset_reg[i*OFS_W+:OFS_W] <= accept_row_reg[i*ROW_W+:OFS_W];
        position_primary_reg[i] <= row_primary[i];
        position_line_low_reg[i*(BASE_LO_W+1)+:BASE_LO_W+1] <=
            line_low[i*(BASE_LO_W+1)+:BASE_LO_W+1];
        position_line_high_reg[i*BASE_HI_W+:BASE_HI_W] <= line_high[i*BASE_HI_W+:BASE_HI_W];
        position_pair_reg[i] <= pair;
        position_partner_reg[i*HIGH_ID_W+:HIGH_ID_W] <= accept_walk_reg[(1-i)*ID_W+1+:HIGH_ID_W];
        position_partner_offset_reg[i*OFS_W+:OFS_W] <= accept_row_reg[(1-i)*ROW_W+:OFS_W];
      end
    end
  end

  // Bucket: the line is finished, the table written and the step queued
  reg [           1:0] bucket_valid_reg;
  reg [    2*ID_W-1:0] bucket_walk_reg;
  reg [     2*OFS_W-1:0] bucket_offset_reg;
  reg [           1:0] bucket_primary_reg;
  reg [  2*LINE_W-1:0] bucket_line_reg;
  reg [           1:0] bucket_pair_reg;
  reg [2*HIGH_ID_W-1:0] bucket_partner_reg;
  reg [     2*OFS_W-1:0] bucket_partner_offset_reg;

  always @(posedge clk) begin
    if (!rst_n) bucket_valid_reg <= 2'b00;
    else bucket_valid_reg <= position_valid_reg;
  end

  always @(posedge clk) begin
    for (i = 0; i < 2; i = i + 1) begin
      if (position_valid_reg[i]) begin
        bucket_walk_reg[i*ID_W+:ID_W] <= position_walk_reg[i*ID_W+:ID_W];
        bucket_offset_reg[i*OFS_W+:OFS_W] <= position_offset_reg[i*OFS_W+:OFS_W];
        bucket_primary_reg[i] <= position_primary_reg[i];
        bucket_line_reg[i*LINE_W+:LINE_W] <= {
          position_line_high_reg[i*BASE_HI_W+:BASE_HI_W] +
              {{(BASE_HI_W - 1) {1'b0}}, position_line_low_reg[i*(BASE_LO_W+1)+BASE_LO_W]},
          position_line_low_reg[i*(BASE_LO_W+1)+:BASE_LO_W]
        };
        bucket_pair_reg[i] <= position_pair_reg[i];
        bucket_partner_reg[i*HIGH_ID_W+:HIGH_ID_W] <= position_partner_reg[i*HIGH_ID_W+:HIGH_ID_W];
        bucket_partner_offset_reg[i*OFS_W+:OFS_W] <= position_partner_offset_reg[i*OFS_W+:OFS_W];
      end
    end
  end

  // The table is written as a step enters its queue, so the entry is in
  // place before its lookup can return.
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_table
      assign table_waddr[lane*HIGH_ID_W+:HIGH_ID_W] = bucket_walk_reg[lane*ID_W+1+:HIGH_ID_W];
    end
  endgenerate

  assign table_wen = bucket_valid_reg;
  assign table_primary = bucket_primary_reg;
  assign table_offset = bucket_offset_reg;
  assign table_pair = bucket_pair_reg;
  assign table_partner = bucket_partner_reg;
  assign table_partner_offset = bucket_partner_offset_reg;

  // Issue queues, one per lane and bank, with their heads in registers to
  // keep the queue's read select off the lookup ports. The port of the line
  // is folded on the way in.
  reg [            3:0] head_valid_reg;
  reg [ 4*ISSUE_W-1:0] head_data_reg;
  wire [            3:0] queue_valid;
  wire [            3:0] queue_pop;
  wire [ 4*ISSUE_W-1:0] queue_data;

  generate
    for (queue = 0; queue < 4; queue = queue + 1) begin : g_queue
      localparam LANE = queue / 2;
      localparam [0:0] BANK = (queue % 2 == 1) ? 1'b1 : 1'b0;
      wire [LINE_W-1:0] line = bucket_line_reg[LANE*LINE_W+:LINE_W];
      wire push = bucket_valid_reg[LANE] && (line[0] == BANK);
      wire queue_ready;
      wire [ISSUE_COUNT_W-1:0] queue_count;

      kn_fifo #(
          .WIDTH(ISSUE_W),
          .DEPTH(ISSUE_DEPTH)
      ) u_issue_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(push),
          .s_ready(queue_ready),
          .s_data ({bucket_walk_reg[LANE*ID_W+:ID_W], bucket_pair_reg[LANE], line, `KN_PORT_FOLD(line)}),
          .m_valid(queue_valid[queue]),
          .m_ready(queue_pop[queue]),
          .m_data (queue_data[queue*ISSUE_W+:ISSUE_W]),
          .count  (queue_count)
      );

      // The lane credit keeps the queue from filling, so its ready and count are not needed
      wire unused_queue = &{1'b0, queue_ready, queue_count};

      assign queue_pop[queue] = queue_valid[queue] && (!head_valid_reg[queue] || head_taken[queue]);
      assign head_walk[queue*ID_W+:ID_W] = head_data_reg[queue*ISSUE_W+LINE_W+3+:ID_W];
      assign head_pair[queue] = head_data_reg[queue*ISSUE_W+LINE_W+2];
      assign head_line[queue*LINE_W+:LINE_W] = head_data_reg[queue*ISSUE_W+2+:LINE_W];
      assign head_port[queue*2+:2] = head_data_reg[queue*ISSUE_W+:2];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) head_valid_reg <= 4'b0000;
    else head_valid_reg <= queue_pop | (head_valid_reg & ~head_taken);
  end

  always @(posedge clk) begin
    for (i = 0; i < 4; i = i + 1) begin
      if (queue_pop[i]) head_data_reg[i*ISSUE_W+:ISSUE_W] <= queue_data[i*ISSUE_W+:ISSUE_W];
    end
  end

  assign head_valid = head_valid_reg;

endmodule

// LF request side of the occurrence unit: two lanes, pairing and ready lists by bank and port
`include "kn_defs.vh"

// Lane b takes the LF steps of walks with bit 0 = b, one a cycle. A step goes
// through three stages that find its bucket line, writes the LF table of
// response lane b, and waits in its lane's ready lists, one list per cache
// bank and port, so a step for a busy bank or a closed port never holds up
// another. Two steps taken in one cycle in one bucket are paired before they
// reach the lists: the step of the carrying lane takes both offsets into one
// entry and one lookup, and the other step makes none. Its answer crosses to
// its own lane through a queue of CROSS_DEPTH places, and a pair is formed
// only while that queue has a place for it.
module kn_occ_lf #(
    parameter CONTEXTS    = 512,
    parameter CROSS_DEPTH = 16,
    parameter ID_W        = $clog2(CONTEXTS)
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire [`KN_ROW_W-`KN_BUCKET_OFS_W-1:0] primary_bucket,
    input  wire [                 `KN_LINE_W-1:0] base_line,
    // LF steps, lane b for walks with bit 0 = b
    input  wire [                            1:0] s_lf_valid,
    output wire [                            1:0] s_lf_ready,
    input  wire [                     2*ID_W-1:0] s_lf_walk,
    input  wire [                2*`KN_ROW_W-1:0] s_lf_row,
    // LF table writes, lane b to response lane b
    output wire [                            1:0] table_wen,
    output wire [                 2*(ID_W-1)-1:0] table_waddr,
    output wire [                            1:0] table_primary,
    output wire [         2*`KN_BUCKET_OFS_W-1:0] table_offset,
    output wire [                            1:0] table_pair,
    output wire [                 2*(ID_W-1)-1:0] table_partner,
    output wire [         2*`KN_BUCKET_OFS_W-1:0] table_partner_offset,
    // list heads, index 8 * lane + 4 * bank + port
    output wire [                           15:0] head_valid,
    output wire [                    16*ID_W-1:0] head_walk,
    output wire [              16*`KN_LINE_W-1:0] head_line,
    input  wire [                           15:0] head_take,
    // crossing answers delivered, by destination lane
    input  wire [                            1:0] cross_done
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
  localparam CROSS_COUNT_W = $clog2(CROSS_DEPTH + 1);
  localparam [CROSS_COUNT_W-1:0] CROSS_LIMIT = CROSS_DEPTH;

  wire [BASE_HI_W-1:0] base_high = base_line[LINE_W-1:BASE_LO_W];

  integer i;
  genvar lane;
  genvar queue;

  // A walk has at most one LF step here and each lane's lists hold an entry
  // for every walk of the lane, so the input never waits and its ready is a
  // register.
  reg [1:0] enable_reg;
  wire [1:0] take = s_lf_valid & s_lf_ready;

  assign s_lf_ready = enable_reg;

  always @(posedge clk) begin
    if (!rst_n) enable_reg <= 2'b00;
    else enable_reg <= 2'b11;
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

  // Ready lists, one store per lane with a list per bank and port. The
  // port of the line is folded on the way in, and the list number carries
  // it and the bank to the pick.
  localparam LISTS = 8;
  localparam LIST_W = 3;
  localparam ENTRIES = CONTEXTS / 2;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lists
      wire [LINE_W-1:0] line = bucket_line_reg[lane*LINE_W+:LINE_W];
      wire [1:0] port = `KN_PORT_FOLD(line);
      wire [LISTS*HIGH_ID_W-1:0] list_id;
      wire [HIGH_ID_W:0] list_count;
      wire list_busy;
      // Bit 0 of the walk is the lane
      wire unused_lists = &{1'b0, list_count, list_busy, bucket_walk_reg[lane*ID_W]};

      kn_ready_lists #(
          .ENTRIES(ENTRIES),
          .LISTS  (LISTS),
          .WIDTH  (LINE_W)
      ) u_lists (
          .clk         (clk),
          .rst_n       (rst_n),
          .push_valid  (bucket_valid_reg[lane]),
          .push_id     (bucket_walk_reg[lane*ID_W+1+:HIGH_ID_W]),
          .push_list   ({line[0], port}),
          .push_data   (line),
          .head_valid  (head_valid[lane*LISTS+:LISTS]),
          .head_id     (list_id),
          .head_data   (head_line[lane*LISTS*LINE_W+:LISTS*LINE_W]),
          .head_take   (head_take[lane*LISTS+:LISTS]),
          .head_move   ({LISTS{1'b0}}),
          .head_move_to({(LISTS * LIST_W) {1'b0}}),
          .count       (list_count),
          .busy        (list_busy)
      );

      for (queue = 0; queue < LISTS; queue = queue + 1) begin : g_head
        localparam [0:0] LANE_BIT = lane;
        assign head_walk[(lane*LISTS+queue)*ID_W+:ID_W] = {
          list_id[queue*HIGH_ID_W+:HIGH_ID_W], LANE_BIT
        };
      end
    end
  endgenerate

endmodule

// Occurrence counting: bucket requests, popcount, bidirectional update, LF step
`include "kn_defs.vh"

// A step or LF request is accepted into a three-stage request pipeline that
// finds the rows x-1 and x+s-1, their bucket lines and the sentinel term,
// writes what the response needs into the step table of the requester's lane,
// and queues the step to send its one or two lookups to the cache banks. The
// pipeline never stalls: a request is taken only while the issue queue has
// room for everything in flight. Each of the two response lanes (kn_occ_lane)
// counts one returned line a cycle and never stalls.
module kn_occ #(
    parameter CONTEXTS = 512,
    parameter SLOT_W   = $clog2(CONTEXTS) + 2
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [    `KN_MEM_ADDR_W-1:0] cfg_bucket_base,
    input  wire [         `KN_ROW_W-1:0] cfg_primary,
    input  wire [       4*`KN_ROW_W-1:0] cfg_c_count,
    input  wire [         `KN_ROW_W-1:0] cfg_text_len,
    // extension steps from the contexts
    input  wire                          s_step_valid,
    output wire                          s_step_ready,
    input  wire [  $clog2(CONTEXTS)-1:0] s_step_ctx,
    input  wire                          s_step_dir,
    input  wire [         `KN_SYM_W-1:0] s_step_sym,
    input  wire [         `KN_IVL_W-1:0] s_step_ivl,
    // LF steps from the walk engine
    input  wire                          s_lf_valid,
    output wire                          s_lf_ready,
    input  wire [  $clog2(CONTEXTS)-1:0] s_lf_walk,
    input  wire [         `KN_ROW_W-1:0] s_lf_row,
    // bucket lookups, one port per cache bank (bank = line bit 0)
    output wire [                   1:0] m_lk_valid,
    input  wire [                   1:0] m_lk_ready,
    output wire [      2*`KN_LINE_W-1:0] m_lk_line,
    output wire [          2*SLOT_W-1:0] m_lk_slot,
    // bucket lines from the cache, one lane each, never stalled
    input  wire [                   1:0] s_rsp_valid,
    input  wire [          2*SLOT_W-1:0] s_rsp_slot,
    input  wire [  2*`KN_MEM_DATA_W-1:0] s_rsp_data,
    input  wire [      2*`KN_MERR_W-1:0] s_rsp_err,
    // step results to the contexts, one lane each, never stalled
    output wire [                   1:0] m_res_valid,
    output wire [2*$clog2(CONTEXTS)-1:0] m_res_ctx,
    output wire [       2*`KN_IVL_W-1:0] m_res_ivl,
    output wire [    2*`KN_STATUS_W-1:0] m_res_status,
    // LF results to the walk engine, one lane each, never stalled
    output wire [                   1:0] m_lf_valid,
    output wire [2*$clog2(CONTEXTS)-1:0] m_lf_walk,
    output wire [       2*`KN_ROW_W-1:0] m_lf_row,
    output wire [    2*`KN_STATUS_W-1:0] m_lf_status,
    output wire                          busy
);

  localparam ID_W = $clog2(CONTEXTS);
  localparam ROW_W = `KN_ROW_W;
  localparam LINE_W = `KN_LINE_W;
  localparam OFS_W = `KN_BUCKET_OFS_W;
  localparam BUCKET_W = ROW_W - OFS_W;
  localparam INFLIGHT_W = ID_W + 2;

  // Positions never pass n, and bucket lines are 64-byte aligned
  wire unused_inputs = &{1'b0, cfg_text_len, cfg_bucket_base[5:0]};

  // Local copies of the index registers, which change only while the engine is idle
  reg  [`KN_ROW_W-1:0] primary_reg;
  reg  [   LINE_W-1:0] base_line_reg;
  reg  [4*ROW_W-1:0]   c_count_reg;

  always @(posedge clk) begin
    primary_reg   <= cfg_primary;
    base_line_reg <= cfg_bucket_base[`KN_MEM_ADDR_W-1:6];
    c_count_reg   <= cfg_c_count;
  end

  // Accept: one step or LF request a cycle, round-robin
  //
  // The stages behind accept never stall, so ready comes from a register: a
  // request is taken only while the issue queue can hold every request in
  // flight. That keeps the cache's ready and the stage enables off s_*_ready.
  localparam ISSUE_DEPTH = 8;
  localparam ISSUE_COUNT_W = $clog2(ISSUE_DEPTH + 1);
  localparam [ISSUE_COUNT_W-1:0] ISSUE_LIMIT = ISSUE_DEPTH;

  reg                      accept_enable_reg;
  reg                      accept_valid_reg;
  reg                      accept_lf_reg;
  reg  [         ID_W-1:0] accept_id_reg;
  reg                      accept_dir_reg;
  reg  [              1:0] accept_sym_reg;
  reg  [        ROW_W-1:0] accept_x_reg;
  reg  [        ROW_W-1:0] accept_other_reg;
  reg  [        ROW_W-1:0] accept_size_reg;
  reg                      accept_empty_reg;
  reg  [ISSUE_COUNT_W-1:0] queued_reg;

  wire                     issue_pop;
  wire                     accept_ready = accept_enable_reg;
  wire [              1:0] arb_grant;
  wire                     arb_index;

  kn_rr_arb #(
      .N(2)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        ({s_lf_valid, s_step_valid}),
      .grant      (arb_grant),
      .grant_index(arb_index),
      .advance    (accept_ready)
  );

  wire take_step = s_step_valid && s_step_ready;
  wire take_lf = s_lf_valid && s_lf_ready;
  wire take = take_step || take_lf;
  wire [ISSUE_COUNT_W-1:0] queued_next = queued_reg + {{(ISSUE_COUNT_W - 1) {1'b0}}, take} -
      {{(ISSUE_COUNT_W - 1) {1'b0}}, issue_pop};

  assign s_step_ready = accept_ready && arb_grant[0];
  assign s_lf_ready   = accept_ready && arb_grant[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      accept_enable_reg <= 1'b0;
      accept_valid_reg  <= 1'b0;
      queued_reg        <= {ISSUE_COUNT_W{1'b0}};
    end else begin
      accept_enable_reg <= (queued_next != ISSUE_LIMIT);
      accept_valid_reg  <= take;
      queued_reg        <= queued_next;
    end
  end

  // A forward step is the backward step of (l, k, s) by the complement symbol
  always @(posedge clk) begin
    if (take) begin
      accept_lf_reg <= arb_index;
      if (arb_index) begin
        accept_id_reg    <= s_lf_walk;
        accept_dir_reg   <= 1'b0;
        accept_sym_reg   <= 2'd0;
        accept_x_reg     <= s_lf_row;
        accept_other_reg <= {ROW_W{1'b0}};
        accept_size_reg  <= {{(ROW_W - 1) {1'b0}}, 1'b1};
        accept_empty_reg <= 1'b0;
      end else begin
        accept_id_reg <= s_step_ctx;
        accept_dir_reg <= s_step_dir;
        accept_sym_reg <= s_step_dir ? ~s_step_sym : s_step_sym;
        accept_x_reg <= s_step_dir ? s_step_ivl[`KN_IVL_L] : s_step_ivl[`KN_IVL_K];
        accept_other_reg <= s_step_dir ? s_step_ivl[`KN_IVL_K] : s_step_ivl[`KN_IVL_L];
        accept_size_reg <= s_step_ivl[`KN_IVL_S];
        accept_empty_reg <= (s_step_ivl[`KN_IVL_S] == {ROW_W{1'b0}}) &&
            ((s_step_dir ? s_step_ivl[`KN_IVL_L] : s_step_ivl[`KN_IVL_K]) == {ROW_W{1'b0}});
      end
    end
  end

  // Position: low halves of x-1, x+s-1, both lines and PRIMARY - x, with their carries
  //
  // Each 40-bit sum is split at bit 20, and the high half is finished one
  // stage later from the registered carry, because a whole 40-bit carry chain
  // does not fit in one cycle. A line is formed as (base << 7) + row in the
  // same split adders instead of adding base to the bucket afterwards. The
  // -1 of x+s-1 is added as all ones, so every operand stays unsigned.
  localparam LO_W = ROW_W / 2;
  localparam HI_W = ROW_W - LO_W;
  localparam BASE_LO_W = LO_W - OFS_W;
  localparam BASE_HI_W = LINE_W - BASE_LO_W;

  wire [LO_W-1:0] x_low = accept_x_reg[LO_W-1:0];
  wire [LO_W-1:0] size_low = accept_size_reg[LO_W-1:0];
  wire [LO_W-1:0] primary_low = primary_reg[LO_W-1:0];
  wire [LO_W-1:0] base_low = {base_line_reg[BASE_LO_W-1:0], {OFS_W{1'b0}}};
  wire [LO_W-1:0] step_back_low = {LO_W{!accept_empty_reg}};
  wire [LO_W-1:0] ones_low = {LO_W{1'b1}};

  wire [LO_W:0] low_row_low = {1'b0, x_low} + {1'b0, ones_low};
  wire [LO_W+1:0] high_row_low = {2'b00, x_low} + {2'b00, size_low} + {2'b00, step_back_low};
  wire [LO_W+1:0] low_line_low = {2'b00, base_low} + {2'b00, x_low} + {2'b00, ones_low};
  wire [ LO_W+1:0] high_line_low = {2'b00, base_low} + {2'b00, x_low} + {2'b00, size_low} +
      {2'b00, step_back_low};
  wire [LO_W:0] order_low = {1'b0, primary_low} - {1'b0, x_low};
  wire [LO_W+1:0] distance_low = {2'b00, primary_low} - {2'b00, x_low} - {2'b00, size_low};

  // The offset bits of a line sum repeat the row's, and the low bits of
  // PRIMARY - x - s never decide its sign, so only the rest goes on.
  wire unused_low_bits = &{1'b0, low_line_low[OFS_W-1:0], high_line_low[OFS_W-1:0], distance_low[LO_W-1:0]};

  // The high halves of x + s and of their sums with the base line and
  // PRIMARY do not wait for any carry, so they are formed beside the low
  // halves and leave only the carries for the next stage.
  wire [HI_W-1:0] primary_high = primary_reg[ROW_W-1:LO_W];
  wire [BASE_HI_W-1:0] base_high = base_line_reg[LINE_W-1:BASE_LO_W];
  wire [HI_W-1:0] accept_x_high = accept_x_reg[ROW_W-1:LO_W];
  wire [HI_W:0] accept_x_size_high = {1'b0, accept_x_high} + {1'b0, accept_size_reg[ROW_W-1:LO_W]};

  reg position_valid_reg;
  reg position_lf_reg;
  reg [ID_W-1:0] position_id_reg;
  reg position_dir_reg;
  reg [1:0] position_sym_reg;
  reg [ROW_W-1:0] position_other_reg;
  reg [HI_W-1:0] position_x_reg;
  reg [HI_W:0] position_x_size_reg;
  reg [BASE_HI_W-1:0] position_base_x_reg;
  reg [BASE_HI_W-1:0] position_base_x_size_reg;
  reg [HI_W:0] position_primary_x_reg;
  reg [HI_W+1:0] position_primary_x_size_reg;
  reg position_empty_reg;
  reg [LO_W:0] position_low_row_reg;
  reg [LO_W+1:0] position_high_row_reg;
  reg [LO_W+1:OFS_W] position_low_line_reg;
  reg [LO_W+1:OFS_W] position_high_line_reg;
  reg position_order_reg;
  reg [1:0] position_distance_reg;

  always @(posedge clk) begin
    if (!rst_n) position_valid_reg <= 1'b0;
    else position_valid_reg <= accept_valid_reg;
  end

  always @(posedge clk) begin
    if (accept_valid_reg) begin
      position_lf_reg             <= accept_lf_reg;
      position_id_reg             <= accept_id_reg;
      position_dir_reg            <= accept_dir_reg;
      position_sym_reg            <= accept_sym_reg;
      position_other_reg          <= accept_other_reg;
      position_x_reg              <= accept_x_high;
      position_x_size_reg         <= accept_x_size_high;
      position_base_x_reg         <= base_high + {1'b0, accept_x_high};
      position_base_x_size_reg    <= base_high + accept_x_size_high;
      position_primary_x_reg      <= {1'b0, primary_high} - {1'b0, accept_x_high};
      position_primary_x_size_reg <= {2'b00, primary_high} - {1'b0, accept_x_size_high};
      position_empty_reg          <= accept_empty_reg;
      position_low_row_reg        <= low_row_low;
      position_high_row_reg       <= high_row_low;
      position_low_line_reg       <= low_line_low[LO_W+1:OFS_W];
      position_high_line_reg      <= high_line_low[LO_W+1:OFS_W];
      position_order_reg          <= order_low[LO_W];
      position_distance_reg       <= distance_low[LO_W+1:LO_W];
    end
  end

  // Bucket: high halves, and the sentinel term
  wire [HI_W-1:0] x_high = position_x_reg;
  wire step_back = !position_empty_reg;
  wire [HI_W+1:0] distance_carry = {{HI_W{position_distance_reg[1]}}, position_distance_reg};

  // The top bit is the carry of x + (2^40 - 1), so it is clear only for x = 0
  wire [       HI_W:0] low_row_high = {1'b0, x_high} + {1'b0, {HI_W{1'b1}}} +
      {{HI_W{1'b0}}, position_low_row_reg[LO_W]};
  wire [     HI_W+1:0] high_row_high = {1'b0, position_x_size_reg} + {2'b00, {HI_W{step_back}}} +
      {{HI_W{1'b0}}, position_high_row_reg[LO_W+1:LO_W]};
  wire [BASE_HI_W-1:0] low_line_high = position_base_x_reg + {BASE_HI_W{1'b1}} +
      {{(BASE_HI_W - 2) {1'b0}}, position_low_line_reg[LO_W+1:LO_W]};
  wire [BASE_HI_W-1:0] high_line_high = position_base_x_size_reg + {BASE_HI_W{step_back}} +
      {{(BASE_HI_W - 2) {1'b0}}, position_high_line_reg[LO_W+1:LO_W]};
  wire [HI_W:0] order_high = position_primary_x_reg - {{HI_W{1'b0}}, position_order_reg};
  wire [HI_W+1:0] distance_high = position_primary_x_size_reg + distance_carry;

  // x+s-1 wraps past 2^40 only for rows outside any index. The line then
  // takes bit 33 back, so it still equals base plus the wrapped bucket.
  wire high_wrap = high_row_high[HI_W+1] || (high_row_high[HI_W] && !step_back);

  reg bucket_valid_reg;
  reg bucket_lf_reg;
  reg [ID_W-1:0] bucket_id_reg;
  reg bucket_dir_reg;
  reg [1:0] bucket_sym_reg;
  reg [ROW_W-1:0] bucket_other_reg;
  reg bucket_has_low_reg;
  reg bucket_has_high_reg;
  reg [ROW_W-1:0] bucket_low_reg;
  reg [ROW_W-1:0] bucket_high_reg;
  reg [LINE_W-1:0] bucket_low_line_reg;
  reg [LINE_W-1:0] bucket_high_line_reg;
  reg bucket_sent_reg;

  always @(posedge clk) begin
    if (!rst_n) bucket_valid_reg <= 1'b0;
    else bucket_valid_reg <= position_valid_reg;
  end

  // x-1 = -1 reads nothing. x+s-1 = -1 only for s = 0 at x = 0, which reads
  // bucket 0 and counts nothing there.
  always @(posedge clk) begin
    if (position_valid_reg) begin
      bucket_lf_reg <= position_lf_reg;
      bucket_id_reg <= position_id_reg;
      bucket_dir_reg <= position_dir_reg;
      bucket_sym_reg <= position_sym_reg;
      bucket_other_reg <= position_other_reg;
      bucket_has_low_reg <= low_row_high[HI_W] && !position_lf_reg;
      bucket_has_high_reg <= !position_empty_reg;
      bucket_low_reg <= {low_row_high[HI_W-1:0], position_low_row_reg[LO_W-1:0]};
      bucket_high_reg <= {high_row_high[HI_W-1:0], position_high_row_reg[LO_W-1:0]};
      bucket_low_line_reg <= {low_line_high, position_low_line_reg[LO_W-1:OFS_W]};
      bucket_high_line_reg <= {
        high_line_high[BASE_HI_W-1] ^ high_wrap,
        high_line_high[BASE_HI_W-2:0],
        position_high_line_reg[LO_W-1:OFS_W]
      };
      bucket_sent_reg <= !order_high[HI_W] && distance_high[HI_W+1] && !position_lf_reg;
    end
  end

  // Buckets, and the table entry
  wire [BUCKET_W-1:0] primary_bucket = primary_reg[ROW_W-1:OFS_W];
  wire [BUCKET_W-1:0] low_bucket = bucket_low_reg[ROW_W-1:OFS_W];
  wire [BUCKET_W-1:0] high_bucket = bucket_high_reg[ROW_W-1:OFS_W];
  wire                has_low = bucket_has_low_reg;
  wire                has_high = bucket_has_high_reg;
  wire                two_buckets = has_low && (low_bucket != high_bucket);
  wire                low_primary = has_low && (low_bucket == primary_bucket);
  wire                high_primary = has_high && (high_bucket == primary_bucket);

  // The table is written as the step enters the issue queue, so it is in
  // place before any of its lookups can return.
  wire                table_write = bucket_valid_reg;
  wire [    ID_W-1:0] table_address = {bucket_lf_reg, bucket_id_reg[ID_W-1:1]};

  // Issue: one lookup per bank a cycle, two lookups of one bank in turn
  localparam ISSUE_W = 1 + ID_W + 1 + 2 * LINE_W;

  wire                             issue_valid;
  wire                             issue_lf;
  wire [                 ID_W-1:0] issue_id;
  wire                             issue_two;
  wire [               LINE_W-1:0] issue_low_line;
  wire [               LINE_W-1:0] issue_high_line;
  wire                             issue_queue_ready;
  wire [$clog2(ISSUE_DEPTH+1)-1:0] issue_queue_count;
  reg                              issue_low_done_reg;
  reg                              issue_high_done_reg;

  kn_fifo #(
      .WIDTH(ISSUE_W),
      .DEPTH(ISSUE_DEPTH)
  ) u_issue_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(bucket_valid_reg),
      .s_ready(issue_queue_ready),
      .s_data({
        bucket_lf_reg, bucket_id_reg, two_buckets, bucket_low_line_reg, bucket_high_line_reg
      }),
      .m_valid(issue_valid),
      .m_ready(issue_pop),
      .m_data({issue_lf, issue_id, issue_two, issue_low_line, issue_high_line}),
      .count(issue_queue_count)
  );

  // The accept credit keeps the queue from filling, so its ready and count are not needed
  wire       unused_issue_queue = &{1'b0, issue_queue_ready, issue_queue_count};

  wire       need_low = issue_two && !issue_low_done_reg;
  wire       need_high = !issue_high_done_reg;
  wire [1:0] offer_low;
  wire [1:0] offer_high;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      assign offer_low[bank] = need_low && (issue_low_line[0] == bank);
      assign offer_high[bank] = need_high && (issue_high_line[0] == bank) && !offer_low[bank];
      assign m_lk_valid[bank] = issue_valid && (offer_low[bank] || offer_high[bank]);
      assign m_lk_line[bank*LINE_W+:LINE_W] = offer_low[bank] ? issue_low_line : issue_high_line;
      assign m_lk_slot[bank*SLOT_W+:SLOT_W] = {issue_lf, issue_id, !offer_low[bank]};
    end
  endgenerate

  wire [1:0] lookup_taken = m_lk_valid & m_lk_ready;
  wire       low_sent = |(lookup_taken & offer_low);
  wire       high_sent = |(lookup_taken & offer_high);

  assign issue_pop = issue_valid && (!need_low || low_sent) && (!need_high || high_sent);

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_low_done_reg  <= 1'b0;
      issue_high_done_reg <= 1'b0;
    end else if (issue_pop) begin
      issue_low_done_reg  <= 1'b0;
      issue_high_done_reg <= 1'b0;
    end else begin
      issue_low_done_reg  <= issue_low_done_reg || low_sent;
      issue_high_done_reg <= issue_high_done_reg || high_sent;
    end
  end

  // Response lanes, one per context parity
  wire [1:0] lane_res_valid;
  wire [1:0] lane_lf_valid;

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      kn_occ_lane #(
          .CONTEXTS(CONTEXTS),
          .SLOT_W  (SLOT_W)
      ) u_lane (
          .clk               (clk),
          .rst_n             (rst_n),
          .cfg_primary_offset(primary_reg[OFS_W-1:0]),
          .cfg_c_count       (c_count_reg),
          .table_wen         (table_write && (bucket_id_reg[0] == lane)),
          .table_waddr       (table_address),
          .table_two         (two_buckets),
          .table_dir         (bucket_dir_reg),
          .table_sym         (bucket_sym_reg),
          .table_has0        (has_low),
          .table_primary0    (low_primary),
          .table_offset0     (bucket_low_reg[OFS_W-1:0]),
          .table_has1        (has_high),
          .table_primary1    (high_primary),
          .table_offset1     (bucket_high_reg[OFS_W-1:0]),
          .table_sent        (bucket_sent_reg),
          .table_other       (bucket_other_reg),
          .s_rsp_valid       (s_rsp_valid[lane]),
          .s_rsp_slot        (s_rsp_slot[lane*SLOT_W+:SLOT_W]),
          .s_rsp_data        (s_rsp_data[lane*`KN_MEM_DATA_W+:`KN_MEM_DATA_W]),
          .s_rsp_err         (s_rsp_err[lane*`KN_MERR_W+:`KN_MERR_W]),
          .m_res_valid       (lane_res_valid[lane]),
          .m_res_ctx         (m_res_ctx[lane*ID_W+:ID_W]),
          .m_res_ivl         (m_res_ivl[lane*`KN_IVL_W+:`KN_IVL_W]),
          .m_res_status      (m_res_status[lane*`KN_STATUS_W+:`KN_STATUS_W]),
          .m_lf_valid        (lane_lf_valid[lane]),
          .m_lf_walk         (m_lf_walk[lane*ID_W+:ID_W]),
          .m_lf_row          (m_lf_row[lane*ROW_W+:ROW_W]),
          .m_lf_status       (m_lf_status[lane*`KN_STATUS_W+:`KN_STATUS_W])
      );
    end
  endgenerate

  assign m_res_valid = lane_res_valid;
  assign m_lf_valid  = lane_lf_valid;

  // Busy: requests accepted and not yet answered. A request is counted one
  // cycle after it is taken, to keep the count off the ready path, and busy
  // covers that cycle on its own.
  reg take_reg;
  reg [INFLIGHT_W-1:0] inflight_reg;
  wire [INFLIGHT_W-1:0] finished = {{(INFLIGHT_W - 1) {1'b0}}, lane_res_valid[0]} +
      {{(INFLIGHT_W - 1) {1'b0}}, lane_res_valid[1]} + {{(INFLIGHT_W - 1) {1'b0}}, lane_lf_valid[0]} +
      {{(INFLIGHT_W - 1) {1'b0}}, lane_lf_valid[1]};

  always @(posedge clk) begin
    if (!rst_n) begin
      take_reg     <= 1'b0;
      inflight_reg <= {INFLIGHT_W{1'b0}};
    end else begin
      take_reg     <= take;
      inflight_reg <= inflight_reg + {{(INFLIGHT_W - 1) {1'b0}}, take_reg} - finished;
    end
  end

  assign busy = take_reg || (inflight_reg != {INFLIGHT_W{1'b0}});

endmodule

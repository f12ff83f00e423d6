// Occurrence counting: bucket requests, popcount, bidirectional update, LF step
`include "kn_defs.vh"

// A step and an LF request can each be accepted every cycle. A step goes
// through three stages that find the rows x-1 and x+s-1, their bucket lines
// and the sentinel term, and an LF request through three lighter stages that
// find its one line. Each then writes its lane's table and waits in an issue
// queue of its kind, and the two queue heads share the two cache banks, so up
// to two lookups leave a cycle. The stages never stall: a request is taken
// only while its queue has room for everything of its kind in flight. Each of
// the two response lanes (kn_occ_lane) counts one returned line a cycle and
// never stalls.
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

  // Accept: a step and an LF request can both be taken in one cycle
  //
  // The stages behind accept never stall, so each ready comes from a
  // register: a request is taken only while its issue queue can hold every
  // request of its kind in flight. That keeps the cache's ready and the stage
  // enables off s_*_ready.
  localparam ISSUE_DEPTH = 8;
  localparam ISSUE_COUNT_W = $clog2(ISSUE_DEPTH + 1);
  localparam [ISSUE_COUNT_W-1:0] ISSUE_LIMIT = ISSUE_DEPTH;

  reg step_enable_reg;
  reg lf_enable_reg;
  reg accept_valid_reg;
  reg [ID_W-1:0] accept_id_reg;
  reg accept_dir_reg;
  reg [1:0] accept_sym_reg;
  reg [ROW_W-1:0] accept_x_reg;
  reg [ROW_W-1:0] accept_other_reg;
  reg [ROW_W-1:0] accept_size_reg;
  reg accept_empty_reg;
  reg [ISSUE_COUNT_W-1:0] step_queued_reg;
  reg [ISSUE_COUNT_W-1:0] lf_queued_reg;

  wire step_pop;
  wire lf_pop;

  wire take_step = s_step_valid && s_step_ready;
  wire take_lf = s_lf_valid && s_lf_ready;
  wire [ISSUE_COUNT_W-1:0] step_queued_next = step_queued_reg +
      {{(ISSUE_COUNT_W - 1) {1'b0}}, take_step} - {{(ISSUE_COUNT_W - 1) {1'b0}}, step_pop};
  wire [ISSUE_COUNT_W-1:0] lf_queued_next = lf_queued_reg +
      {{(ISSUE_COUNT_W - 1) {1'b0}}, take_lf} - {{(ISSUE_COUNT_W - 1) {1'b0}}, lf_pop};

  assign s_step_ready = step_enable_reg;
  assign s_lf_ready   = lf_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_enable_reg  <= 1'b0;
      lf_enable_reg    <= 1'b0;
      accept_valid_reg <= 1'b0;
      step_queued_reg  <= {ISSUE_COUNT_W{1'b0}};
      lf_queued_reg    <= {ISSUE_COUNT_W{1'b0}};
    end else begin
      step_enable_reg  <= (step_queued_next != ISSUE_LIMIT);
      lf_enable_reg    <= (lf_queued_next != ISSUE_LIMIT);
      accept_valid_reg <= take_step;
      step_queued_reg  <= step_queued_next;
      lf_queued_reg    <= lf_queued_next;
    end
  end

  // A forward step is the backward step of (l, k, s) by the complement symbol
  always @(posedge clk) begin
    if (take_step) begin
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
      bucket_id_reg <= position_id_reg;
      bucket_dir_reg <= position_dir_reg;
      bucket_sym_reg <= position_sym_reg;
      bucket_other_reg <= position_other_reg;
      bucket_has_low_reg <= low_row_high[HI_W];
      bucket_has_high_reg <= !position_empty_reg;
      bucket_low_reg <= {low_row_high[HI_W-1:0], position_low_row_reg[LO_W-1:0]};
      bucket_high_reg <= {high_row_high[HI_W-1:0], position_high_row_reg[LO_W-1:0]};
      bucket_low_line_reg <= {low_line_high, position_low_line_reg[LO_W-1:OFS_W]};
      bucket_high_line_reg <= {
        high_line_high[BASE_HI_W-1] ^ high_wrap,
        high_line_high[BASE_HI_W-2:0],
        position_high_line_reg[LO_W-1:OFS_W]
      };
      bucket_sent_reg <= !order_high[HI_W] && distance_high[HI_W+1];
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

  // LF path: one row, one line, and whether the bucket holds PRIMARY
  //
  // The line is base + (r >> 7), split at the same bit as the step path's
  // line sums, so it takes the same three stages and the same credit rule.
  reg                 lf_accept_valid_reg;
  reg  [    ID_W-1:0] lf_accept_walk_reg;
  reg  [   ROW_W-1:0] lf_accept_row_reg;

  always @(posedge clk) begin
    if (!rst_n) lf_accept_valid_reg <= 1'b0;
    else lf_accept_valid_reg <= take_lf;
  end

  always @(posedge clk) begin
    if (take_lf) begin
      lf_accept_walk_reg <= s_lf_walk;
      lf_accept_row_reg  <= s_lf_row;
    end
  end

  wire [BASE_LO_W:0] lf_line_low = {1'b0, base_line_reg[BASE_LO_W-1:0]} +
      {1'b0, lf_accept_row_reg[LO_W-1:OFS_W]};
  wire [BASE_HI_W-1:0] lf_line_high = base_high + {{(BASE_HI_W - HI_W) {1'b0}}, lf_accept_row_reg[ROW_W-1:LO_W]};

  reg lf_position_valid_reg;
  reg [ID_W-1:0] lf_position_walk_reg;
  reg [OFS_W-1:0] lf_position_offset_reg;
  reg lf_position_primary_reg;
  reg [BASE_LO_W:0] lf_position_line_low_reg;
  reg [BASE_HI_W-1:0] lf_position_line_high_reg;

  always @(posedge clk) begin
    if (!rst_n) lf_position_valid_reg <= 1'b0;
    else lf_position_valid_reg <= lf_accept_valid_reg;
  end

  always @(posedge clk) begin
    if (lf_accept_valid_reg) begin
      lf_position_walk_reg      <= lf_accept_walk_reg;
      lf_position_offset_reg    <= lf_accept_row_reg[OFS_W-1:0];
      lf_position_primary_reg   <= lf_accept_row_reg[ROW_W-1:OFS_W] == primary_bucket;
      lf_position_line_low_reg  <= lf_line_low;
      lf_position_line_high_reg <= lf_line_high;
    end
  end

  reg              lf_bucket_valid_reg;
  reg [  ID_W-1:0] lf_bucket_walk_reg;
  reg [ OFS_W-1:0] lf_bucket_offset_reg;
  reg              lf_bucket_primary_reg;
  reg [LINE_W-1:0] lf_bucket_line_reg;

  always @(posedge clk) begin
    if (!rst_n) lf_bucket_valid_reg <= 1'b0;
    else lf_bucket_valid_reg <= lf_position_valid_reg;
  end

  always @(posedge clk) begin
    if (lf_position_valid_reg) begin
      lf_bucket_walk_reg <= lf_position_walk_reg;
      lf_bucket_offset_reg <= lf_position_offset_reg;
      lf_bucket_primary_reg <= lf_position_primary_reg;
      lf_bucket_line_reg <= {
        lf_position_line_high_reg + {{(BASE_HI_W - 1) {1'b0}}, lf_position_line_low_reg[BASE_LO_W]},
        lf_position_line_low_reg[BASE_LO_W-1:0]
      };
    end
  end

  // The tables are written as a request enters its issue queue, so the entry
  // is in place before any of its lookups can return.
  wire            table_write = bucket_valid_reg;
  wire [ID_W-2:0] table_address = bucket_id_reg[ID_W-1:1];
  wire            lf_table_write = lf_bucket_valid_reg;
  wire [ID_W-2:0] lf_table_address = lf_bucket_walk_reg[ID_W-1:1];

  // Issue queues, one per kind
  localparam STEP_ISSUE_W = ID_W + 1 + 2 * LINE_W;
  localparam LF_ISSUE_W = ID_W + LINE_W;

  wire                             step_queue_valid;
  wire                             step_queue_pop;
  wire [         STEP_ISSUE_W-1:0] step_queue_data;
  wire                             step_queue_ready;
  wire [$clog2(ISSUE_DEPTH+1)-1:0] step_queue_count;
  wire                             lf_queue_valid;
  wire                             lf_queue_pop;
  wire [           LF_ISSUE_W-1:0] lf_queue_data;
  wire                             lf_queue_ready;
  wire [$clog2(ISSUE_DEPTH+1)-1:0] lf_queue_count;

  kn_fifo #(
      .WIDTH(STEP_ISSUE_W),
      .DEPTH(ISSUE_DEPTH)
  ) u_issue_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(bucket_valid_reg),
      .s_ready(step_queue_ready),
      .s_data({bucket_id_reg, two_buckets, bucket_low_line_reg, bucket_high_line_reg}),
      .m_valid(step_queue_valid),
      .m_ready(step_queue_pop),
      .m_data(step_queue_data),
      .count(step_queue_count)
  );

  kn_fifo #(
      .WIDTH(LF_ISSUE_W),
      .DEPTH(ISSUE_DEPTH)
  ) u_lf_issue_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(lf_bucket_valid_reg),
      .s_ready(lf_queue_ready),
      .s_data({lf_bucket_walk_reg, lf_bucket_line_reg}),
      .m_valid(lf_queue_valid),
      .m_ready(lf_queue_pop),
      .m_data(lf_queue_data),
      .count(lf_queue_count)
  );

  // The accept credits keep the queues from filling, so their ready and count are not needed
  wire unused_issue_queue = &{1'b0, step_queue_ready, step_queue_count, lf_queue_ready, lf_queue_count};

  // Queue heads, in registers to keep the queue's read select off the lookup ports
  reg step_head_valid_reg;
  reg [ID_W-1:0] step_head_id_reg;
  reg step_head_two_reg;
  reg [LINE_W-1:0] step_head_low_line_reg;
  reg [LINE_W-1:0] step_head_high_line_reg;
  reg lf_head_valid_reg;
  reg [ID_W-1:0] lf_head_walk_reg;
  reg [LINE_W-1:0] lf_head_line_reg;

  assign step_queue_pop = step_queue_valid && (!step_head_valid_reg || step_pop);
  assign lf_queue_pop   = lf_queue_valid && (!lf_head_valid_reg || lf_pop);

  always @(posedge clk) begin
    if (!rst_n) begin
      step_head_valid_reg <= 1'b0;
      lf_head_valid_reg   <= 1'b0;
    end else begin
      step_head_valid_reg <= step_queue_pop || (step_head_valid_reg && !step_pop);
      lf_head_valid_reg   <= lf_queue_pop || (lf_head_valid_reg && !lf_pop);
    end
  end

  always @(posedge clk) begin
    if (step_queue_pop)
      {step_head_id_reg, step_head_two_reg, step_head_low_line_reg, step_head_high_line_reg} <= step_queue_data;
    if (lf_queue_pop) {lf_head_walk_reg, lf_head_line_reg} <= lf_queue_data;
  end

  // Issue: one lookup per bank a cycle
  //
  // The head step offers its one or two lookups, two of one bank in turn, and
  // the head LF request offers its one. When both want a bank, the turn bit of
  // that bank picks one and flips after the lookup is taken. A bank that was
  // offered and not taken keeps its choice, so the offer stays stable.
  reg step_low_done_reg;
  reg step_high_done_reg;
  reg [1:0] lf_turn_reg;
  reg [1:0] hold_reg;
  reg [1:0] hold_lf_reg;

  wire need_low = step_head_two_reg && !step_low_done_reg;
  wire need_high = !step_high_done_reg;
  wire [1:0] offer_low;
  wire [1:0] offer_high;
  wire [1:0] step_want;
  wire [1:0] lf_want;
  wire [1:0] lf_grant;
  wire [1:0] step_grant;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      assign offer_low[bank] = need_low && (step_head_low_line_reg[0] == bank);
      assign offer_high[bank] = need_high && (step_head_high_line_reg[0] == bank) && !offer_low[bank];
      assign step_want[bank] = step_head_valid_reg && (offer_low[bank] || offer_high[bank]);
      assign lf_want[bank] = lf_head_valid_reg && (lf_head_line_reg[0] == bank);
      assign lf_grant[bank] = lf_want[bank] &&
          (hold_reg[bank] ? hold_lf_reg[bank] : (!step_want[bank] || lf_turn_reg[bank]));
      assign step_grant[bank] = step_want[bank] && !lf_grant[bank];
      assign m_lk_valid[bank] = step_grant[bank] || lf_grant[bank];
      assign m_lk_line[bank*LINE_W+:LINE_W] = lf_grant[bank] ? lf_head_line_reg :
          (offer_low[bank] ? step_head_low_line_reg : step_head_high_line_reg);
      assign m_lk_slot[bank*SLOT_W+:SLOT_W] = lf_grant[bank] ? {1'b1, lf_head_walk_reg, 1'b1} :
          {1'b0, step_head_id_reg, !offer_low[bank]};
    end
  endgenerate

  wire [1:0] lookup_taken = m_lk_valid & m_lk_ready;
  wire       low_sent = |(lookup_taken & step_grant & offer_low);
  wire       high_sent = |(lookup_taken & step_grant & offer_high);
  wire [1:0] contended = step_want & lf_want;

  assign step_pop = step_head_valid_reg && (!need_low || low_sent) && (!need_high || high_sent);
  assign lf_pop   = |(lookup_taken & lf_grant);

  always @(posedge clk) begin
    if (!rst_n) begin
      step_low_done_reg  <= 1'b0;
      step_high_done_reg <= 1'b0;
      lf_turn_reg        <= 2'b00;
      hold_reg           <= 2'b00;
      hold_lf_reg        <= 2'b00;
    end else begin
      if (step_pop) begin
        step_low_done_reg  <= 1'b0;
        step_high_done_reg <= 1'b0;
      end else begin
        step_low_done_reg  <= step_low_done_reg || low_sent;
        step_high_done_reg <= step_high_done_reg || high_sent;
      end
      lf_turn_reg <= lf_turn_reg ^ (contended & lookup_taken);
      hold_reg    <= m_lk_valid & ~m_lk_ready;
      hold_lf_reg <= lf_grant;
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
          .lf_table_wen      (lf_table_write && (lf_bucket_walk_reg[0] == lane)),
          .lf_table_waddr    (lf_table_address),
          .lf_table_primary  (lf_bucket_primary_reg),
          .lf_table_offset   (lf_bucket_offset_reg),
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
  reg [1:0] take_reg;
  reg [INFLIGHT_W-1:0] inflight_reg;
  wire [INFLIGHT_W-1:0] started = {{(INFLIGHT_W - 1) {1'b0}}, take_reg[0]} +
      {{(INFLIGHT_W - 1) {1'b0}}, take_reg[1]};
  wire [INFLIGHT_W-1:0] finished = {{(INFLIGHT_W - 1) {1'b0}}, lane_res_valid[0]} +
      {{(INFLIGHT_W - 1) {1'b0}}, lane_res_valid[1]} + {{(INFLIGHT_W - 1) {1'b0}}, lane_lf_valid[0]} +
      {{(INFLIGHT_W - 1) {1'b0}}, lane_lf_valid[1]};

  always @(posedge clk) begin
    if (!rst_n) begin
      take_reg     <= 2'b00;
      inflight_reg <= {INFLIGHT_W{1'b0}};
    end else begin
      take_reg     <= {take_lf, take_step};
      inflight_reg <= inflight_reg + started - finished;
    end
  end

  assign busy = (|take_reg) || (inflight_reg != {INFLIGHT_W{1'b0}});

endmodule

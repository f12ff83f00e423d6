// Step request side of the occurrence unit: positions, bucket lines and the ready lists
`include "kn_defs.vh"

// A step goes through three stages that find the rows x-1 and x+s-1, their
// bucket lines and the sentinel term, then writes its lane's step table and
// waits in the ready list of one of its ports until the pick takes it. Every
// context has at most one step here and the lists hold one entry per
// context, so the step input never waits for a port and its ready is a
// register.
module kn_occ_step #(
    parameter CONTEXTS = 512,
    parameter AGE      = 32,
    parameter ID_W     = $clog2(CONTEXTS)
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [         `KN_ROW_W-1:0] primary,
    input  wire [        `KN_LINE_W-1:0] base_line,
    input  wire [         `KN_PORTS-1:0] port_open,
    // extension steps from the contexts
    input  wire                          s_step_valid,
    output wire                          s_step_ready,
    input  wire [              ID_W-1:0] s_step_ctx,
    input  wire                          s_step_dir,
    input  wire [         `KN_SYM_W-1:0] s_step_sym,
    input  wire [         `KN_IVL_W-1:0] s_step_ivl,
    // step table write, to the lane of the context
    output wire                          table_wen,
    output wire [              ID_W-1:0] table_id,
    output wire                          table_two,
    output wire                          table_dir,
    output wire [         `KN_SYM_W-1:0] table_sym,
    output wire                          table_has0,
    output wire                          table_primary0,
    output wire [  `KN_BUCKET_OFS_W-1:0] table_offset0,
    output wire                          table_has1,
    output wire                          table_primary1,
    output wire [  `KN_BUCKET_OFS_W-1:0] table_offset1,
    output wire                          table_sent,
    output wire [         `KN_ROW_W-1:0] table_other,
    // list heads, one list per port
    output wire [         `KN_PORTS-1:0] head_valid,
    output wire [    `KN_PORTS*ID_W-1:0] head_id,
    output wire [         `KN_PORTS-1:0] head_two,
    output wire [`KN_PORTS*`KN_LINE_W-1:0] head_low_line,
    output wire [`KN_PORTS*`KN_LINE_W-1:0] head_high_line,
    output wire [       2*`KN_PORTS-1:0] head_low_port,
    output wire [       2*`KN_PORTS-1:0] head_high_port,
    output wire [         `KN_PORTS-1:0] head_old,
    input  wire [         `KN_PORTS-1:0] head_take,
    input  wire [         `KN_PORTS-1:0] head_move,
    input  wire [       2*`KN_PORTS-1:0] head_move_to
);

  localparam ROW_W = `KN_ROW_W;
  localparam LINE_W = `KN_LINE_W;
  localparam OFS_W = `KN_BUCKET_OFS_W;
  localparam BUCKET_W = ROW_W - OFS_W;

  // Accept
  reg step_enable_reg;
  reg accept_valid_reg;
  reg [ID_W-1:0] accept_id_reg;
  reg accept_dir_reg;
  reg [1:0] accept_sym_reg;
  reg [ROW_W-1:0] accept_x_reg;
  reg [ROW_W-1:0] accept_other_reg;
  reg [ROW_W-1:0] accept_size_reg;
  reg accept_empty_reg;

  wire take_step = s_step_valid && s_step_ready;

  assign s_step_ready = step_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_enable_reg  <= 1'b0;
      accept_valid_reg <= 1'b0;
    end else begin
      step_enable_reg  <= 1'b1;
      accept_valid_reg <= take_step;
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
  wire [LO_W-1:0] primary_low = primary[LO_W-1:0];
  wire [LO_W-1:0] base_low = {base_line[BASE_LO_W-1:0], {OFS_W{1'b0}}};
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
  wire [HI_W-1:0] primary_high = primary[ROW_W-1:LO_W];
  wire [BASE_HI_W-1:0] base_high = base_line[LINE_W-1:BASE_LO_W];
  wire [HI_W-1:0] accept_x_high = accept_x_reg[ROW_W-1:LO_W];
  wire [HI_W-1:0] accept_size_high = accept_size_reg[ROW_W-1:LO_W];
  wire [HI_W:0] accept_x_size_high = {1'b0, accept_x_high} + {1'b0, accept_size_high};

  // base + x + s and PRIMARY - x - s take x and s through one carry-save
  // level into a single carry chain. Adding x + s first put two chains in a
  // row on the worst path of the design. The difference is formed as
  // ~(~PRIMARY + x + s), which equals PRIMARY - x - s.
  wire [BASE_HI_W-1:0] base_save_a = base_high;
  wire [BASE_HI_W-1:0] base_save_b = {{(BASE_HI_W - HI_W) {1'b0}}, accept_x_high};
  wire [BASE_HI_W-1:0] base_save_c = {{(BASE_HI_W - HI_W) {1'b0}}, accept_size_high};
  wire [BASE_HI_W-1:0] base_save_sum = base_save_a ^ base_save_b ^ base_save_c;
  wire [BASE_HI_W-1:0] base_save_carry = (base_save_a & base_save_b) |
      (base_save_a & base_save_c) | (base_save_b & base_save_c);
  wire [BASE_HI_W-1:0] base_x_size_high = base_save_sum +
      {base_save_carry[BASE_HI_W-2:0], 1'b0};

  wire [HI_W+1:0] primary_save_a = ~{2'b00, primary_high};
  wire [HI_W+1:0] primary_save_b = {2'b00, accept_x_high};
  wire [HI_W+1:0] primary_save_c = {2'b00, accept_size_high};
  wire [HI_W+1:0] primary_save_sum = primary_save_a ^ primary_save_b ^ primary_save_c;
  wire [HI_W+1:0] primary_save_carry = (primary_save_a & primary_save_b) |
      (primary_save_a & primary_save_c) | (primary_save_b & primary_save_c);
  wire [HI_W+1:0] primary_x_size_high = ~(primary_save_sum +
      {primary_save_carry[HI_W:0], 1'b0});
  wire unused_save_carry = &{1'b0, base_save_carry[BASE_HI_W-1], primary_save_carry[HI_W+1]};

  reg position_valid_reg;
  reg [ID_W-1:0] position_id_reg;
  reg position_dir_reg;
  reg [1:0] position_sym_reg;
  reg [ROW_W-1:0] position_other_reg;
  reg [HI_W-1:0] position_x_reg;
  reg [HI_W:0] position_x_size_reg;
  reg [BASE_HI_W-1:0] position_base_x_less_reg;
  reg [BASE_HI_W-1:0] position_base_x_reg;
  reg [BASE_HI_W-1:0] position_base_x_more_reg;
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
      position_base_x_less_reg    <= base_high + {1'b0, accept_x_high} + {BASE_HI_W{1'b1}};
      position_base_x_reg         <= base_high + {1'b0, accept_x_high};
      position_base_x_more_reg    <= base_high + {1'b0, accept_x_high} + {{(BASE_HI_W - 1) {1'b0}}, 1'b1};
      position_base_x_size_reg    <= base_x_size_high;
      position_primary_x_reg      <= {1'b0, primary_high} - {1'b0, accept_x_high};
      position_primary_x_size_reg <= primary_x_size_high;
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
  // The low line sum carries 0 to 2 into base + x - 1, so its high half is
  // picked from three sums made a stage early. A carry chain here missed the
  // clock in the layout estimate.
  wire [BASE_HI_W-1:0] low_line_high = position_low_line_reg[LO_W+1] ? position_base_x_more_reg :
      (position_low_line_reg[LO_W] ? position_base_x_reg : position_base_x_less_reg);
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
  wire [BUCKET_W-1:0] primary_bucket = primary[ROW_W-1:OFS_W];
  wire [BUCKET_W-1:0] low_bucket = bucket_low_reg[ROW_W-1:OFS_W];
  wire [BUCKET_W-1:0] high_bucket = bucket_high_reg[ROW_W-1:OFS_W];
  wire                has_low = bucket_has_low_reg;
  wire                has_high = bucket_has_high_reg;
  wire                two_buckets = has_low && (low_bucket != high_bucket);
  wire                low_primary = has_low && (low_bucket == primary_bucket);
  wire                high_primary = has_high && (high_bucket == primary_bucket);


  assign table_wen = bucket_valid_reg;
  assign table_id = bucket_id_reg;
  assign table_two = two_buckets;
  assign table_dir = bucket_dir_reg;
  assign table_sym = bucket_sym_reg;
  assign table_has0 = has_low;
  assign table_primary0 = low_primary;
  assign table_offset0 = bucket_low_reg[OFS_W-1:0];
  assign table_has1 = has_high;
  assign table_primary1 = high_primary;
  assign table_offset1 = bucket_high_reg[OFS_W-1:0];
  assign table_sent = bucket_sent_reg;
  assign table_other = bucket_other_reg;

  // Ready lists, one per port. The table is written as a step enters its
  // list, so the entry is in place before any of its lookups can return. The
  // port of each line is folded here and travels beside it, to keep the fold
  // off the pick. A two-bucket step joins the list of a port that is closed
  // while the other is open, else the list of its high line's port.
  localparam PORTS = `KN_PORTS;
  localparam LIST_W = 2;
  localparam STAMP_W = 7;
  localparam ENTRY_W = 1 + 2 * LINE_W + 4 + STAMP_W;
  localparam TICK_SHIFT = (AGE >= 32) ? 3 : 0;
  localparam [STAMP_W-1:0] AGE_LIMIT = (AGE >> TICK_SHIFT) + ((TICK_SHIFT != 0) ? 1 : 0);

  wire [1:0] low_port = `KN_PORT_FOLD(bucket_low_line_reg);
  wire [1:0] high_port = `KN_PORT_FOLD(bucket_high_line_reg);
  wire join_low = two_buckets && !port_open[low_port] && port_open[high_port];

  // Age ticks. A step's stamp is the tick it entered in, and a step counts
  // as old from AGE cycles on (up to one tick later). The difference wraps
  // after 2^STAMP_W ticks, so a step that waits that long looks young again
  // for a few ticks, which only delays its move to the aged slot.
  localparam [TICK_SHIFT:0] TICK_LAST = (1 << TICK_SHIFT) - 1;

  reg [TICK_SHIFT:0] tick_count_reg;
  reg [STAMP_W-1:0] tick_reg;
  wire tick_now = (tick_count_reg == TICK_LAST);

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_count_reg <= {(TICK_SHIFT + 1) {1'b0}};
      tick_reg <= {STAMP_W{1'b0}};
    end else begin
      tick_count_reg <= tick_now ? {(TICK_SHIFT + 1) {1'b0}} :
          tick_count_reg + {{TICK_SHIFT{1'b0}}, 1'b1};
      if (tick_now) tick_reg <= tick_reg + {{(STAMP_W - 1) {1'b0}}, 1'b1};
    end
  end

  wire [PORTS*ID_W-1:0] list_id;
  wire [PORTS*ENTRY_W-1:0] list_data;
  wire [ID_W:0] list_count;
  wire list_busy;
  wire unused_lists = &{1'b0, list_count, list_busy};

  kn_ready_lists #(
      .ENTRIES(CONTEXTS),
      .LISTS  (PORTS),
      .WIDTH  (ENTRY_W)
  ) u_lists (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (bucket_valid_reg),
      .push_id     (bucket_id_reg),
      .push_list   (join_low ? low_port : high_port),
      .push_data   ({
        two_buckets, bucket_low_line_reg, bucket_high_line_reg, low_port, high_port, tick_reg
      }),
      .head_valid  (head_valid),
      .head_id     (list_id),
      .head_data   (list_data),
      .head_take   (head_take),
      .head_move   (head_move),
      .head_move_to(head_move_to),
      .count       (list_count),
      .busy        (list_busy)
  );

  genvar list;
  generate
    for (list = 0; list < PORTS; list = list + 1) begin : g_head
      wire [ENTRY_W-1:0] entry = list_data[list*ENTRY_W+:ENTRY_W];
      wire [STAMP_W-1:0] stamp = entry[STAMP_W-1:0];
      wire [STAMP_W-1:0] waited = tick_reg - stamp;
      assign head_id[list*ID_W+:ID_W] = list_id[list*ID_W+:ID_W];
      assign head_two[list] = entry[ENTRY_W-1];
      assign head_low_line[list*LINE_W+:LINE_W] = entry[STAMP_W+4+LINE_W+:LINE_W];
      assign head_high_line[list*LINE_W+:LINE_W] = entry[STAMP_W+4+:LINE_W];
      assign head_low_port[list*LIST_W+:LIST_W] = entry[STAMP_W+2+:2];
      assign head_high_port[list*LIST_W+:LIST_W] = entry[STAMP_W+:2];
      assign head_old[list] = waited >= AGE_LIMIT;
    end
  endgenerate

endmodule

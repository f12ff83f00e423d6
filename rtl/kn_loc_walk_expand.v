// Locate work expansion: row spacing by shift-subtract division, then one row a cycle
`include "kn_defs.vh"

// A work item enters a divider of DIV_STAGES stages that never stalls and
// finds floor(s / count) two quotient bits a stage, then waits in a short item
// queue. Items are taken only while the queue has room for every item in the
// divider, so one item a cycle can pass. The expander turns the head item into
// count rows, k + j * step, and sends one a cycle with its occurrence number
// and record slot.
module kn_loc_walk_expand (
    input  wire                       clk,
    input  wire                       rst_n,
    // locate work
    input  wire                       s_loc_valid,
    output wire                       s_loc_ready,
    input  wire [    `KN_EPOCH_W-1:0] s_loc_epoch,
    input  wire [     `KN_RING_W-1:0] s_loc_ring,
    input  wire [ `KN_READ_IDX_W-1:0] s_loc_read,
    input  wire [      `KN_ROW_W-1:0] s_loc_k,
    input  wire [      `KN_ROW_W-1:0] s_loc_s,
    input  wire [`KN_LOC_COUNT_W-1:0] s_loc_count,
    input  wire                       s_loc_capped,
    input  wire [      `KN_LEN_W-1:0] s_loc_len,
    input  wire [  `KN_REC_IDX_W-1:0] s_loc_slot,
    // rows to start
    output wire                       m_row_valid,
    input  wire                       m_row_ready,
    output wire [      `KN_ROW_W-1:0] m_row_row,
    output wire [    `KN_EPOCH_W-1:0] m_row_epoch,
    output wire [     `KN_RING_W-1:0] m_row_ring,
    output wire [ `KN_READ_IDX_W-1:0] m_row_read,
    output wire [  `KN_REC_IDX_W-1:0] m_row_slot,
    output wire [`KN_LOC_COUNT_W-1:0] m_row_occ,
    output wire [      `KN_LEN_W-1:0] m_row_len,
    output wire                       busy
);

  localparam ROW_W = `KN_ROW_W;
  localparam COUNT_W = `KN_LOC_COUNT_W;
  localparam DIV_STAGES = ROW_W / 2;
  localparam ITEM_DEPTH = 32;
  localparam OCC_W = $clog2(ITEM_DEPTH + 1);
  localparam [OCC_W-1:0] ITEM_LIMIT = ITEM_DEPTH[OCC_W-1:0];

  // Item fields carried beside the divider: {epoch, ring, read, k, count, capped, len, slot}
  localparam INFO_W = `KN_EPOCH_W + `KN_RING_W + `KN_READ_IDX_W + ROW_W + COUNT_W + 1 +
      `KN_LEN_W + `KN_REC_IDX_W;
  localparam ITEM_W = INFO_W + ROW_W;

  // Credit: items in the divider or the queue
  reg [OCC_W-1:0] held_reg;
  reg ready_reg;
  wire take = s_loc_valid && ready_reg;
  wire item_pop;
  wire [OCC_W-1:0] held_next = held_reg + {{(OCC_W - 1) {1'b0}}, take} -
      {{(OCC_W - 1) {1'b0}}, item_pop};

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg  <= {OCC_W{1'b0}};
      ready_reg <= 1'b0;
    end else begin
      held_reg  <= held_next;
      ready_reg <= (held_next < ITEM_LIMIT);
    end
  end

  assign s_loc_ready = ready_reg;

  // Divider, two quotient bits a stage
  //
  // The remainder stays below count, so ten bits hold it, and the dividend
  // register fills with quotient bits from the bottom as it empties.
  reg  [DIV_STAGES:0] div_valid_reg;
  reg  [ COUNT_W-1:0] div_rem_reg   [  0:DIV_STAGES];
  reg  [   ROW_W-1:0] div_quot_reg  [  0:DIV_STAGES];
  reg  [  INFO_W-1:0] div_info_reg  [  0:DIV_STAGES];
  wire [ COUNT_W-1:0] rem_next      [0:DIV_STAGES-1];
  wire [         1:0] bits_next     [0:DIV_STAGES-1];

  genvar stage;
  generate
    for (stage = 0; stage < DIV_STAGES; stage = stage + 1) begin : g_div
      wire [COUNT_W-1:0] divisor = div_info_reg[stage][`KN_LEN_W+`KN_REC_IDX_W+1+:COUNT_W];

      wire [  COUNT_W:0] first = {div_rem_reg[stage], div_quot_reg[stage][ROW_W-1]};
      wire               first_bit = (first >= {1'b0, divisor});
      wire [  COUNT_W:0] first_left = first_bit ? (first - {1'b0, divisor}) : first;

      wire [  COUNT_W:0] second = {first_left[COUNT_W-1:0], div_quot_reg[stage][ROW_W-2]};
      wire               second_bit = (second >= {1'b0, divisor});
      wire [  COUNT_W:0] second_left = second_bit ? (second - {1'b0, divisor}) : second;

      // A remainder is below the divisor, so its top bit is always clear
      wire               unused_top = &{1'b0, first_left[COUNT_W], second_left[COUNT_W]};

      assign rem_next[stage]  = second_left[COUNT_W-1:0];
      assign bits_next[stage] = {first_bit, second_bit};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) div_valid_reg <= {(DIV_STAGES + 1) {1'b0}};
    else div_valid_reg <= {div_valid_reg[DIV_STAGES-1:0], take};
  end

  integer i;

  always @(posedge clk) begin
    div_rem_reg[0] <= {COUNT_W{1'b0}};
    div_quot_reg[0] <= s_loc_s;
    div_info_reg[0] <= {
      s_loc_epoch, s_loc_ring, s_loc_read, s_loc_k, s_loc_count, s_loc_capped, s_loc_len, s_loc_slot
    };
    for (i = 0; i < DIV_STAGES; i = i + 1) begin
      div_rem_reg[i+1]  <= rem_next[i];
      div_quot_reg[i+1] <= {div_quot_reg[i][ROW_W-3:0], bits_next[i]};
      div_info_reg[i+1] <= div_info_reg[i];
    end
  end

  // Item queue
  wire divided_capped = div_info_reg[DIV_STAGES][`KN_LEN_W+`KN_REC_IDX_W];
  wire [ROW_W-1:0]  divided_step = divided_capped ? div_quot_reg[DIV_STAGES] :
      {{(ROW_W - 1) {1'b0}}, 1'b1};
  wire item_valid;
  wire [ITEM_W-1:0] item;
  wire item_push_ready;
  wire [$clog2(ITEM_DEPTH+1)-1:0] item_count;

  kn_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(ITEM_DEPTH)
  ) u_items (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(div_valid_reg[DIV_STAGES]),
      .s_ready(item_push_ready),
      .s_data ({div_info_reg[DIV_STAGES], divided_step}),
      .m_valid(item_valid),
      .m_ready(item_pop),
      .m_data (item),
      .count  (item_count)
  );

  // The credit keeps the queue from filling, so its ready and count are not needed
  wire unused_item = &{1'b0, div_rem_reg[DIV_STAGES], item_push_ready, item_count};

  wire [ROW_W-1:0] item_step = item[0+:ROW_W];
  wire [`KN_REC_IDX_W-1:0] item_slot = item[ROW_W+:`KN_REC_IDX_W];
  wire [`KN_LEN_W-1:0] item_len = item[ROW_W+`KN_REC_IDX_W+:`KN_LEN_W];
  wire [COUNT_W-1:0] item_count_rows = item[ROW_W+`KN_REC_IDX_W+`KN_LEN_W+1+:COUNT_W];
  wire [ROW_W-1:0] item_k = item[ROW_W+`KN_REC_IDX_W+`KN_LEN_W+1+COUNT_W+:ROW_W];
  wire [`KN_READ_IDX_W-1:0] item_read = item[2*ROW_W+`KN_REC_IDX_W+`KN_LEN_W+1+COUNT_W+:`KN_READ_IDX_W];
  wire [      `KN_RING_W-1:0] item_ring =
      item[2*ROW_W+`KN_REC_IDX_W+`KN_LEN_W+1+COUNT_W+`KN_READ_IDX_W+:`KN_RING_W];
  wire [     `KN_EPOCH_W-1:0] item_epoch =
      item[2*ROW_W+`KN_REC_IDX_W+`KN_LEN_W+1+COUNT_W+`KN_READ_IDX_W+`KN_RING_W+:`KN_EPOCH_W];
  wire unused_capped = &{1'b0, item[ROW_W+`KN_REC_IDX_W+`KN_LEN_W]};

  // Expander
  reg active_reg;
  reg [ROW_W-1:0] row_reg;
  reg [ROW_W-1:0] step_reg;
  reg [COUNT_W-1:0] left_reg;
  reg [COUNT_W-1:0] occ_reg;
  reg [`KN_REC_IDX_W-1:0] slot_reg;
  reg [`KN_EPOCH_W-1:0] epoch_reg;
  reg [`KN_RING_W-1:0] ring_reg;
  reg [`KN_READ_IDX_W-1:0] read_reg;
  reg [`KN_LEN_W-1:0] len_reg;

  wire out_ready;
  wire emit = active_reg && out_ready;
  wire last = (left_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1});
  wire load = item_valid && (!active_reg || (emit && last));

  assign item_pop = load;

  // Next row by carry select over 8-bit blocks, since a 40-bit ripple
  // carry does not fit in one cycle
  localparam BLOCK_W = 8;
  localparam BLOCKS = ROW_W / BLOCK_W;

  wire [ROW_W-1:0] next_row;
  wire [ BLOCKS:0] carry;

  assign carry[0] = 1'b0;

  genvar block;
  generate
    for (block = 0; block < BLOCKS; block = block + 1) begin : g_add
      wire [BLOCK_W:0] plain = {1'b0, row_reg[block*BLOCK_W+:BLOCK_W]} +
          {1'b0, step_reg[block*BLOCK_W+:BLOCK_W]};
      wire [BLOCK_W:0] plus_one = {1'b0, row_reg[block*BLOCK_W+:BLOCK_W]} +
          {1'b0, step_reg[block*BLOCK_W+:BLOCK_W]} + {{BLOCK_W{1'b0}}, 1'b1};

      assign next_row[block*BLOCK_W+:BLOCK_W] = carry[block] ? plus_one[BLOCK_W-1:0] :
          plain[BLOCK_W-1:0];
      assign carry[block+1] = carry[block] ? plus_one[BLOCK_W] : plain[BLOCK_W];
    end
  endgenerate

  // The carry out of the top block is the wrap past 2^40, which never occurs
  wire unused_carry = &{1'b0, carry[BLOCKS]};

  always @(posedge clk) begin
    if (!rst_n) active_reg <= 1'b0;
    else if (load) active_reg <= 1'b1;
    else if (emit && last) active_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (load) begin
      row_reg   <= item_k;
      step_reg  <= item_step;
      left_reg  <= item_count_rows;
      occ_reg   <= {COUNT_W{1'b0}};
      slot_reg  <= item_slot;
      epoch_reg <= item_epoch;
      ring_reg  <= item_ring;
      read_reg  <= item_read;
      len_reg   <= item_len;
    end else if (emit) begin
      row_reg  <= next_row;
      left_reg <= left_reg - {{(COUNT_W - 1) {1'b0}}, 1'b1};
      occ_reg  <= occ_reg + {{(COUNT_W - 1) {1'b0}}, 1'b1};
      slot_reg <= slot_reg + {{(`KN_REC_IDX_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Output buffer
  localparam OUT_W = ROW_W + `KN_EPOCH_W + `KN_RING_W + `KN_READ_IDX_W + `KN_REC_IDX_W + COUNT_W +
      `KN_LEN_W;
  wire [OUT_W-1:0] out_data;

  kn_skid #(
      .WIDTH(OUT_W)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(active_reg),
      .s_ready(out_ready),
      .s_data({row_reg, epoch_reg, ring_reg, read_reg, slot_reg, occ_reg, len_reg}),
      .m_valid(m_row_valid),
      .m_ready(m_row_ready),
      .m_data(out_data)
  );

  assign {m_row_row, m_row_epoch, m_row_ring, m_row_read, m_row_slot, m_row_occ, m_row_len} = out_data;

  // Busy, one cycle late
  wire busy_next = (held_reg != {OCC_W{1'b0}}) || active_reg || m_row_valid;
  reg  busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else busy_reg <= busy_next;
  end

  assign busy = busy_reg;

endmodule

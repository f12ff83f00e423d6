// One response lane of the occurrence unit: popcount, half join and bidirectional update
`include "kn_defs.vh"

// The lane takes one bucket line a cycle and never stalls. It reads the
// requester's table entry, counts all four symbols at the one or two positions
// that fall in this bucket, and joins the two halves of a two-bucket step
// through its partial buffer before the update. An LF step leaves as soon as
// its count is known, and the partner of a paired LF lookup, a walk of the
// other lane, leaves beside it on the crossing output.
module kn_occ_lane #(
    parameter CONTEXTS = 512,
    parameter SLOT_W   = $clog2(CONTEXTS) + 2
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [`KN_BUCKET_OFS_W-1:0] cfg_primary_offset,
    input  wire [     4*`KN_ROW_W-1:0] cfg_c_count,
    // step table write from the request side
    input  wire                        table_wen,
    input  wire [$clog2(CONTEXTS)-2:0] table_waddr,
    input  wire                        table_two,
    input  wire                        table_dir,
    input  wire [       `KN_SYM_W-1:0] table_sym,
    input  wire                        table_has0,
    input  wire                        table_primary0,
    input  wire [`KN_BUCKET_OFS_W-1:0] table_offset0,
    input  wire                        table_has1,
    input  wire                        table_primary1,
    input  wire [`KN_BUCKET_OFS_W-1:0] table_offset1,
    input  wire                        table_sent,
    input  wire [       `KN_ROW_W-1:0] table_other,
    // LF table write from the request side
    input  wire                        lf_table_wen,
    input  wire [$clog2(CONTEXTS)-2:0] lf_table_waddr,
    input  wire                        lf_table_primary,
    input  wire [`KN_BUCKET_OFS_W-1:0] lf_table_offset,
    input  wire                        lf_table_pair,
    input  wire [$clog2(CONTEXTS)-2:0] lf_table_partner,
    input  wire [`KN_BUCKET_OFS_W-1:0] lf_table_partner_offset,
    // bucket line from the cache
    input  wire                        s_rsp_valid,
    input  wire [          SLOT_W-1:0] s_rsp_slot,
    input  wire [  `KN_MEM_DATA_W-1:0] s_rsp_data,
    input  wire [      `KN_MERR_W-1:0] s_rsp_err,
    // step result
    output wire                        m_res_valid,
    output wire [$clog2(CONTEXTS)-1:0] m_res_ctx,
    output wire [       `KN_IVL_W-1:0] m_res_ivl,
    output wire [    `KN_STATUS_W-1:0] m_res_status,
    // LF result
    output wire                        m_lf_valid,
    output wire [$clog2(CONTEXTS)-1:0] m_lf_walk,
    output wire [       `KN_ROW_W-1:0] m_lf_row,
    output wire [    `KN_STATUS_W-1:0] m_lf_status,
    // LF result of the partner walk, for the other lane
    output wire                        m_cross_valid,
    output wire [$clog2(CONTEXTS)-1:0] m_cross_walk,
    output wire [       `KN_ROW_W-1:0] m_cross_row,
    output wire [    `KN_STATUS_W-1:0] m_cross_status
);

  localparam ID_W = $clog2(CONTEXTS);
  localparam ROW_W = `KN_ROW_W;
  localparam OFS_W = `KN_BUCKET_OFS_W;
  localparam ROWS = `KN_BUCKET_ROWS;
  localparam COUNTS_W = 4 * ROW_W;
  localparam SYMS_W = 2 * ROWS;
  localparam BLOCK_ROWS = 16;
  localparam BLOCKS = ROWS / BLOCK_ROWS;
  localparam INNER_W = $clog2(BLOCK_ROWS);
  localparam INNER_COUNT_W = INNER_W + 1;
  localparam PREFIX_W = OFS_W;
  localparam PAIR_W = PREFIX_W + INNER_COUNT_W;
  localparam RESERVED_W = `KN_MEM_DATA_W - `KN_BKT_SYM_LO - SYMS_W;
  localparam PARTIAL_DEPTH = CONTEXTS / 2;
  localparam PARTIAL_ADDR_W = ID_W - 1;
  localparam LO_W = ROW_W / 2;
  localparam HI_W = ROW_W - LO_W;

  // Step table entry
  localparam E_OTHER = 0;
  localparam E_SENT = E_OTHER + ROW_W;
  localparam E_OFFSET1 = E_SENT + 1;
  localparam E_PRIMARY1 = E_OFFSET1 + OFS_W;
  localparam E_HAS1 = E_PRIMARY1 + 1;
  localparam E_OFFSET0 = E_HAS1 + 1;
  localparam E_PRIMARY0 = E_OFFSET0 + OFS_W;
  localparam E_HAS0 = E_PRIMARY0 + 1;
  localparam E_SYM = E_HAS0 + 1;
  localparam E_DIR = E_SYM + 2;
  localparam E_TWO = E_DIR + 1;
  localparam ENTRY_W = E_TWO + 1;

  // LF table entry: {pair, partner walk, partner offset, PRIMARY in bucket, offset}
  localparam LF_ENTRY_W = 2 * OFS_W + ID_W + 1;

  // Error flags: bit 0 SLVERR, bit 1 format
  localparam ERR_W = 2;
  localparam PARTIAL_W = COUNTS_W + ERR_W;

  // Balanced adder tree over one block
  function [INNER_COUNT_W-1:0] popcount;
    input [BLOCK_ROWS-1:0] bits;
    reg [15:0] level1;
    reg [11:0] level2;
    reg [7:0] level3;
    integer i;
    begin
      for (i = 0; i < 8; i = i + 1) begin
        level1[2*i+:2] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
      end
      for (i = 0; i < 4; i = i + 1) begin
        level2[3*i+:3] = {1'b0, level1[4*i+:2]} + {1'b0, level1[4*i+2+:2]};
      end
      for (i = 0; i < 2; i = i + 1) begin
        level3[4*i+:4] = {1'b0, level2[6*i+:3]} + {1'b0, level2[6*i+3+:3]};
      end
      popcount = {1'b0, level3[3:0]} + {1'b0, level3[7:4]};
    end
  endfunction

  // Matches in the blocks below each block, summed as a shallow tree
  function [BLOCKS*PREFIX_W-1:0] block_prefixes;
    input [ROWS-1:0] bits;
    reg [(BLOCKS-1)*PREFIX_W-1:0] block;
    reg [PREFIX_W-1:0] below4;
    integer j;
    begin
      for (j = 0; j < BLOCKS - 1; j = j + 1) begin
        block[j*PREFIX_W+:PREFIX_W] = {
          {(PREFIX_W - INNER_COUNT_W) {1'b0}}, popcount(bits[j*BLOCK_ROWS+:BLOCK_ROWS])
        };
      end
      below4 = block[0+:PREFIX_W] + block[PREFIX_W+:PREFIX_W] + block[2*PREFIX_W+:PREFIX_W] +
          block[3*PREFIX_W+:PREFIX_W];
      block_prefixes[0+:PREFIX_W] = {PREFIX_W{1'b0}};
      block_prefixes[1*PREFIX_W+:PREFIX_W] = block[0+:PREFIX_W];
      block_prefixes[2*PREFIX_W+:PREFIX_W] = block[0+:PREFIX_W] + block[PREFIX_W+:PREFIX_W];
      block_prefixes[3*PREFIX_W+:PREFIX_W] = block[0+:PREFIX_W] + block[PREFIX_W+:PREFIX_W] +
          block[2*PREFIX_W+:PREFIX_W];
      block_prefixes[4*PREFIX_W+:PREFIX_W] = below4;
      block_prefixes[5*PREFIX_W+:PREFIX_W] = below4 + block[4*PREFIX_W+:PREFIX_W];
      block_prefixes[6*PREFIX_W+:PREFIX_W] = below4 + block[4*PREFIX_W+:PREFIX_W] +
          block[5*PREFIX_W+:PREFIX_W];
      block_prefixes[7*PREFIX_W+:PREFIX_W] = below4 + block[4*PREFIX_W+:PREFIX_W] +
          block[5*PREFIX_W+:PREFIX_W] + block[6*PREFIX_W+:PREFIX_W];
    end
  endfunction

  // Matches at rows 0 .. offset, as the blocks below and the rows of its own
  // block, less the rows left out
  function [PAIR_W-1:0] position_count;
    input [ROWS-1:0] bits;
    input [BLOCKS*PREFIX_W-1:0] prefixes;
    input [OFS_W-1:0] offset;
    input [BLOCK_ROWS-1:0] skip_row;
    input skip_below;
    reg [BLOCK_ROWS-1:0] block;
    begin
      block = bits[offset[OFS_W-1:INNER_W]*BLOCK_ROWS+:BLOCK_ROWS] & ~skip_row;
      position_count = {
        prefixes[offset[OFS_W-1:INNER_W]*PREFIX_W+:PREFIX_W] - {{(PREFIX_W - 1) {1'b0}}, skip_below},
        popcount(block & ~({BLOCK_ROWS{1'b1}} << offset[INNER_W-1:0] << 1))
      };
    end
  endfunction

  function [ROW_W-1:0] count_field;
    input [COUNTS_W-1:0] counts;
    input [1:0] code;
    begin
      case (code)
        2'd0: count_field = counts[0*ROW_W+:ROW_W];
        2'd1: count_field = counts[1*ROW_W+:ROW_W];
        2'd2: count_field = counts[2*ROW_W+:ROW_W];
        default: count_field = counts[3*ROW_W+:ROW_W];
      endcase
    end
  endfunction

  function [PAIR_W-1:0] pop_field;
    input [4*PAIR_W-1:0] pops;
    input [1:0] code;
    begin
      case (code)
        2'd0: pop_field = pops[0*PAIR_W+:PAIR_W];
        2'd1: pop_field = pops[1*PAIR_W+:PAIR_W];
        2'd2: pop_field = pops[2*PAIR_W+:PAIR_W];
        default: pop_field = pops[3*PAIR_W+:PAIR_W];
      endcase
    end
  endfunction

  function [ROW_W-1:0] widen;
    input [PREFIX_W-1:0] count;
    begin
      widen = {{(ROW_W - PREFIX_W) {1'b0}}, count};
    end
  endfunction

  // Step table
  wire [ENTRY_W-1:0] table_wdata = {
    table_two,
    table_dir,
    table_sym,
    table_has0,
    table_primary0,
    table_offset0,
    table_has1,
    table_primary1,
    table_offset1,
    table_sent,
    table_other
  };

  wire [ENTRY_W-1:0] step_entry;
  wire [LF_ENTRY_W-1:0] lf_entry;
  wire rsp_walk = s_rsp_slot[SLOT_W-1];
  wire [ID_W-2:0] table_raddr = s_rsp_slot[SLOT_W-2:2];

  kn_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(CONTEXTS / 2)
  ) u_table (
      .clk  (clk),
      .wen  (table_wen),
      .waddr(table_waddr),
      .wdata(table_wdata),
      .ren  (s_rsp_valid && !rsp_walk),
      .raddr(table_raddr),
      .rdata(step_entry)
  );

  // LF table: an LF step reads one row of one bucket, so it keeps only the
  // offset, and for a pair the partner walk and its offset
  kn_ram_1r1w #(
      .WIDTH(LF_ENTRY_W),
      .DEPTH(CONTEXTS / 2)
  ) u_lf_table (
      .clk  (clk),
      .wen  (lf_table_wen),
      .waddr(lf_table_waddr),
      .wdata({
        lf_table_pair, lf_table_partner, lf_table_partner_offset, lf_table_primary, lf_table_offset
      }),
      .ren  (s_rsp_valid && rsp_walk),
      .raddr(table_raddr),
      .rdata(lf_entry)
  );

  // The LF entry in step table form: the walk's own row is position 1, and
  // the partner's row position 0 in the same bucket. The partner walk rides
  // in the field of the opposite start.
  wire               lf_pair = lf_entry[LF_ENTRY_W-1];
  wire [ID_W-2:0]    lf_partner = lf_entry[2*OFS_W+1+:ID_W-1];
  wire [OFS_W-1:0]   lf_partner_offset = lf_entry[OFS_W+1+:OFS_W];
  wire               lf_primary = lf_entry[OFS_W];
  wire [ENTRY_W-1:0] lf_entry_wide;

  assign lf_entry_wide = {
    1'b0,
    1'b0,
    2'd0,
    lf_pair,
    lf_primary,
    lf_partner_offset,
    1'b1,
    lf_primary,
    lf_entry[OFS_W-1:0],
    1'b0,
    {{(ROW_W - ID_W + 1) {1'b0}}, lf_partner}
  };

  // Take: register the line while the table is read
  reg take_valid_reg;
  reg [SLOT_W-1:0] take_slot_reg;
  reg [ERR_W-1:0] take_err_reg;
  reg [COUNTS_W-1:0] take_counts_reg;
  reg [SYMS_W-1:0] take_syms_reg;

  wire rsp_slverr = s_rsp_err == `KN_MERR_SLVERR;
  wire                rsp_format = ((s_rsp_err != `KN_MERR_OK) && !rsp_slverr) ||
      (s_rsp_data[`KN_BKT_RSVD] != {RESERVED_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) take_valid_reg <= 1'b0;
    else take_valid_reg <= s_rsp_valid;
  end

  always @(posedge clk) begin
    take_slot_reg   <= s_rsp_slot;
    take_err_reg    <= {rsp_format, rsp_slverr};
    take_counts_reg <= s_rsp_data[COUNTS_W-1:0];
    take_syms_reg   <= s_rsp_data[`KN_BKT_SYM];
  end

  // Look: the table entry is registered beside the line, so the table's
  // output drives only these flops and the count logic starts from registers.
  // The block sums depend on the line alone, so they are formed here.
  wire [4*ROWS-1:0] take_match;
  wire [4*BLOCKS*PREFIX_W-1:0] take_prefixes;

  genvar take_row;
  genvar take_symbol;
  generate
    for (take_row = 0; take_row < ROWS; take_row = take_row + 1) begin : g_take_match
      wire [1:0] code = take_syms_reg[2*take_row+:2];
      assign take_match[0*ROWS+take_row] = code == 2'd0;
      assign take_match[1*ROWS+take_row] = code == 2'd1;
      assign take_match[2*ROWS+take_row] = code == 2'd2;
      assign take_match[3*ROWS+take_row] = code == 2'd3;
    end
    for (take_symbol = 0; take_symbol < 4; take_symbol = take_symbol + 1) begin : g_take_prefix
      assign take_prefixes[take_symbol*BLOCKS*PREFIX_W+:BLOCKS*PREFIX_W] = block_prefixes(
          take_match[take_symbol*ROWS+:ROWS]
      );
    end
  endgenerate

  reg [4*BLOCKS*PREFIX_W-1:0] look_prefixes_reg;
  reg look_valid_reg;
  reg [SLOT_W-1:0] look_slot_reg;
  reg [ERR_W-1:0] look_err_reg;
  reg [COUNTS_W-1:0] look_counts_reg;
  reg [SYMS_W-1:0] look_syms_reg;
  reg [ENTRY_W-1:0] look_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) look_valid_reg <= 1'b0;
    else look_valid_reg <= take_valid_reg;
  end

  always @(posedge clk) begin
    look_slot_reg   <= take_slot_reg;
    look_err_reg    <= take_err_reg;
    look_counts_reg <= take_counts_reg;
    look_syms_reg   <= take_syms_reg;
    look_entry_reg  <= take_slot_reg[SLOT_W-1] ? lf_entry_wide : step_entry;
    look_prefixes_reg <= take_prefixes;
  end

  // Count: popcount of every symbol at both positions
  wire look_half = look_slot_reg[0];
  wire look_walk = look_slot_reg[SLOT_W-1];
  wire entry_two = look_entry_reg[E_TWO] && !look_walk;
  wire here0 = look_entry_reg[E_HAS0] && (!entry_two || !look_half);
  wire here1 = look_entry_reg[E_HAS1] && (!entry_two || look_half);
  wire here_primary = look_half ? look_entry_reg[E_PRIMARY1] : look_entry_reg[E_PRIMARY0];
  wire [OFS_W-1:0] offset0 = look_entry_reg[E_OFFSET0+:OFS_W];
  wire [OFS_W-1:0] offset1 = look_entry_reg[E_OFFSET1+:OFS_W];

  // A position's count is the matches in the 16-row blocks below it plus
  // those in its own block up to its offset.
  wire [4*ROWS-1:0] match;

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_match
      wire [1:0] code = look_syms_reg[2*row+:2];
      assign match[0*ROWS+row] = code == 2'd0;
      assign match[1*ROWS+row] = code == 2'd1;
      assign match[2*ROWS+row] = code == 2'd2;
      assign match[3*ROWS+row] = code == 2'd3;
    end
  endgenerate

  // The placeholder at PRIMARY is code 0, so leaving its row out of the A
  // count is the same as the sentinel correction. It is masked in its own
  // block, or taken off the block sum when it lies in a block below.
  wire [OFS_W-INNER_W-1:0] primary_block = cfg_primary_offset[OFS_W-1:INNER_W];
  wire [   BLOCK_ROWS-1:0] primary_row = {{(BLOCK_ROWS - 1) {1'b0}}, 1'b1} << cfg_primary_offset[INNER_W-1:0];
  wire primary_is_a = look_syms_reg[2*cfg_primary_offset+:2] == 2'd0;
  wire [OFS_W-INNER_W-1:0] block0 = offset0[OFS_W-1:INNER_W];
  wire [OFS_W-INNER_W-1:0] block1 = offset1[OFS_W-1:INNER_W];
  wire [   BLOCK_ROWS-1:0] skip_row0 = (here_primary && (primary_block == block0)) ? primary_row :
      {BLOCK_ROWS{1'b0}};
  wire [   BLOCK_ROWS-1:0] skip_row1 = (here_primary && (primary_block == block1)) ? primary_row :
      {BLOCK_ROWS{1'b0}};
  wire skip_below0 = here_primary && primary_is_a && (primary_block < block0);
  wire skip_below1 = here_primary && primary_is_a && (primary_block < block1);

  wire [4*PAIR_W-1:0] pop0;
  wire [4*PAIR_W-1:0] pop1;

  genvar symbol;
  generate
    for (symbol = 0; symbol < 4; symbol = symbol + 1) begin : g_pop
      wire [BLOCKS*PREFIX_W-1:0] prefixes = look_prefixes_reg[symbol*BLOCKS*PREFIX_W+:BLOCKS*PREFIX_W];
      if (symbol == 0) begin : g_placeholder
        assign pop0[0+:PAIR_W] = position_count(
            match[0+:ROWS], prefixes, offset0, skip_row0, skip_below0
        );
        assign pop1[0+:PAIR_W] = position_count(
            match[0+:ROWS], prefixes, offset1, skip_row1, skip_below1
        );
      end else begin : g_plain
        assign pop0[symbol*PAIR_W+:PAIR_W] = position_count(
            match[symbol*ROWS+:ROWS], prefixes, offset0, {BLOCK_ROWS{1'b0}}, 1'b0
        );
        assign pop1[symbol*PAIR_W+:PAIR_W] = position_count(
            match[symbol*ROWS+:ROWS], prefixes, offset1, {BLOCK_ROWS{1'b0}}, 1'b0
        );
      end
    end
  endgenerate

  wire [         1:0] row_symbol = look_syms_reg[2*offset1+:2];
  wire [         1:0] symbol_next = look_walk ? row_symbol : look_entry_reg[E_SYM+:2];
  wire [         1:0] partner_symbol = look_syms_reg[2*offset0+:2];
  wire                look_pair = here0 && look_walk;

  reg                 count_valid_reg;
  reg  [  SLOT_W-1:0] count_slot_reg;
  reg  [   ERR_W-1:0] count_err_reg;
  reg  [COUNTS_W-1:0] count_counts_reg;
  reg  [4*PAIR_W-1:0] count_pop0_reg;
  reg  [4*PAIR_W-1:0] count_pop1_reg;
  reg                 count_here0_reg;
  reg                 count_here1_reg;
  reg                 count_two_reg;
  reg                 count_dir_reg;
  reg  [         1:0] count_sym_reg;
  reg                 count_sent_reg;
  reg  [   ROW_W-1:0] count_other_reg;
  reg  [   ROW_W-1:0] count_base_reg;
  reg                 count_lf_here_reg;
  reg  [   ROW_W-1:0] count_lf_count_reg;
  reg                 count_pair_reg;
  reg  [         1:0] count_partner_sym_reg;
  reg  [   ROW_W-1:0] count_partner_base_reg;
  reg  [   ROW_W-1:0] count_partner_count_reg;

  always @(posedge clk) begin
    if (!rst_n) count_valid_reg <= 1'b0;
    else count_valid_reg <= look_valid_reg;
  end

  always @(posedge clk) begin
    count_slot_reg <= look_slot_reg;
    count_err_reg <= look_err_reg;
    count_counts_reg <= look_counts_reg;
    count_pop0_reg <= pop0;
    count_pop1_reg <= pop1;
    count_here0_reg <= here0;
    count_here1_reg <= here1;
    count_two_reg <= entry_two;
    count_dir_reg <= look_entry_reg[E_DIR];
    count_sym_reg <= symbol_next;
    count_base_reg <= count_field(cfg_c_count, symbol_next);
    count_lf_here_reg <= here1 && look_walk;
    count_lf_count_reg <= (here1 && look_walk) ? count_field(
        look_counts_reg, symbol_next
    ) : {ROW_W{1'b0}};
    count_sent_reg <= look_entry_reg[E_SENT];
    count_other_reg <= look_entry_reg[E_OTHER+:ROW_W];
    count_pair_reg <= look_pair;
    count_partner_sym_reg <= partner_symbol;
    count_partner_base_reg <= count_field(cfg_c_count, partner_symbol);
    count_partner_count_reg <= look_pair ? count_field(
        look_counts_reg, partner_symbol
    ) : {ROW_W{1'b0}};
  end

  // Occ: bucket count plus popcount, zero for a position not in this bucket
  reg [COUNTS_W-1:0] occ0;
  reg [COUNTS_W-1:0] occ1;
  integer a;

  always @* begin
    for (a = 0; a < 4; a = a + 1) begin
      occ0[a*ROW_W+:ROW_W] = count_here0_reg ? count_counts_reg[a*ROW_W+:ROW_W] +
          widen(count_pop0_reg[a*PAIR_W+INNER_COUNT_W+:PREFIX_W]) +
          widen({{(PREFIX_W - INNER_COUNT_W) {1'b0}}, count_pop0_reg[a*PAIR_W+:INNER_COUNT_W]}) :
          {ROW_W{1'b0}};
      occ1[a*ROW_W+:ROW_W] = count_here1_reg ? count_counts_reg[a*ROW_W+:ROW_W] +
          widen(count_pop1_reg[a*PAIR_W+INNER_COUNT_W+:PREFIX_W]) +
          widen({{(PREFIX_W - INNER_COUNT_W) {1'b0}}, count_pop1_reg[a*PAIR_W+:INNER_COUNT_W]}) :
          {ROW_W{1'b0}};
    end
  end

  // LF sum C(c) + occ(c, r), split at bit 20 like the update below. The
  // count and the flag that gates the popcount are picked a stage early
  // and kept apart from the step path, to keep a wide fan-out off this sum.
  wire [PAIR_W-1:0] lf_pop = count_lf_here_reg ? pop_field(
      count_pop1_reg, count_sym_reg
  ) : {PAIR_W{1'b0}};
  wire [ LO_W+1:0] lf_low = {2'b00, count_base_reg[LO_W-1:0]} + {2'b00, count_lf_count_reg[LO_W-1:0]} +
      {{(LO_W + 2 - PREFIX_W) {1'b0}}, lf_pop[PAIR_W-1:INNER_COUNT_W]} +
      {{(LO_W + 2 - INNER_COUNT_W) {1'b0}}, lf_pop[INNER_COUNT_W-1:0]};
  wire [HI_W-1:0] lf_high = count_base_reg[ROW_W-1:LO_W] + count_lf_count_reg[ROW_W-1:LO_W];

  // The same sum for the partner of a pair, from the position 0 popcount
  wire [PAIR_W-1:0] partner_pop = count_pair_reg ? pop_field(
      count_pop0_reg, count_partner_sym_reg
  ) : {PAIR_W{1'b0}};
  wire [LO_W+1:0] partner_low = {2'b00, count_partner_base_reg[LO_W-1:0]} +
      {2'b00, count_partner_count_reg[LO_W-1:0]} +
      {{(LO_W + 2 - PREFIX_W) {1'b0}}, partner_pop[PAIR_W-1:INNER_COUNT_W]} +
      {{(LO_W + 2 - INNER_COUNT_W) {1'b0}}, partner_pop[INNER_COUNT_W-1:0]};
  wire [HI_W-1:0] partner_high = count_partner_base_reg[ROW_W-1:LO_W] +
      count_partner_count_reg[ROW_W-1:LO_W];

  reg occ_valid_reg;
  reg [SLOT_W-1:0] occ_slot_reg;
  reg [ERR_W-1:0] occ_err_reg;
  reg [COUNTS_W-1:0] occ_low_reg;
  reg [COUNTS_W-1:0] occ_high_reg;
  reg occ_two_reg;
  reg occ_dir_reg;
  reg [1:0] occ_sym_reg;
  reg occ_sent_reg;
  reg [ROW_W-1:0] occ_other_reg;
  reg [ROW_W-1:0] occ_base_reg;
  reg [LO_W+1:0] occ_lf_low_reg;
  reg [HI_W-1:0] occ_lf_high_reg;
  reg occ_pair_reg;
  reg [LO_W+1:0] occ_partner_low_reg;
  reg [HI_W-1:0] occ_partner_high_reg;

  always @(posedge clk) begin
    if (!rst_n) occ_valid_reg <= 1'b0;
    else occ_valid_reg <= count_valid_reg;
  end

  always @(posedge clk) begin
    occ_slot_reg <= count_slot_reg;
    occ_err_reg <= count_err_reg;
    occ_low_reg <= occ0;
    occ_high_reg <= occ1;
    occ_two_reg <= count_two_reg;
    occ_dir_reg <= count_dir_reg;
    occ_sym_reg <= count_sym_reg;
    occ_sent_reg <= count_sent_reg;
    occ_other_reg <= count_other_reg;
    occ_base_reg <= count_base_reg;
    occ_lf_low_reg <= lf_low;
    occ_lf_high_reg <= lf_high;
    occ_pair_reg <= count_pair_reg;
    occ_partner_low_reg <= partner_low;
    occ_partner_high_reg <= partner_high;
  end

  // Partial buffer, read one stage ahead of the join
  wire [PARTIAL_ADDR_W-1:0] count_index = count_slot_reg[SLOT_W-2:2];
  wire [PARTIAL_ADDR_W-1:0] occ_index = occ_slot_reg[SLOT_W-2:2];
  wire                      occ_walk = occ_slot_reg[SLOT_W-1];
  wire                      occ_half = occ_slot_reg[0];
  wire [     PARTIAL_W-1:0] partial_rdata;

  reg  [ PARTIAL_DEPTH-1:0] pending_reg;
  reg                       occ_pending_reg;
  wire                      pending = occ_pending_reg;
  wire                      first_half = occ_valid_reg && occ_two_reg && !pending;
  wire                      second_half = occ_valid_reg && occ_two_reg && pending;
  wire [      COUNTS_W-1:0] own_counts = occ_half ? occ_high_reg : occ_low_reg;

  kn_ram_1r1w #(
      .WIDTH(PARTIAL_W),
      .DEPTH(PARTIAL_DEPTH)
  ) u_partial (
      .clk  (clk),
      .wen  (first_half),
      .waddr(occ_index),
      .wdata({occ_err_reg, own_counts}),
      .ren  (count_valid_reg && count_two_reg),
      .raddr(count_index),
      .rdata(partial_rdata)
  );

  // The pending bit and the bypass choice are looked up one stage early to keep
  // the wide pending read off the join path. Only the step one stage ahead can
  // change them in that cycle, so its update is folded in.
  wire                 same_entry = occ_valid_reg && occ_two_reg && (occ_index == count_index);
  reg                  occ_bypass_reg;
  reg  [PARTIAL_W-1:0] bypass_data_reg;

  always @(posedge clk) begin
    occ_pending_reg <= pending_reg[count_index] ^ same_entry;
    occ_bypass_reg  <= same_entry && !pending;
    bypass_data_reg <= {occ_err_reg, own_counts};
  end

  always @(posedge clk) begin
    if (!rst_n) pending_reg <= {PARTIAL_DEPTH{1'b0}};
    else if (occ_valid_reg && occ_two_reg) pending_reg[occ_index] <= !pending;
  end

  wire [PARTIAL_W-1:0] other_half = occ_bypass_reg ? bypass_data_reg : partial_rdata;

  // Join: a step is complete on a one-bucket line or on its second half
  wire step_done = occ_valid_reg && !occ_walk && (!occ_two_reg || pending);
  wire [COUNTS_W-1:0] join_low = second_half && occ_half ? other_half[COUNTS_W-1:0] : occ_low_reg;
  wire [COUNTS_W-1:0] join_high = second_half && !occ_half ? other_half[COUNTS_W-1:0] : occ_high_reg;
  wire [   ERR_W-1:0] join_err = occ_err_reg | (second_half ? other_half[COUNTS_W+:ERR_W] : {ERR_W{1'b0}});

  reg join_valid_reg;
  reg [ID_W-1:0] join_ctx_reg;
  reg [ERR_W-1:0] join_err_reg;
  reg [COUNTS_W-1:0] join_low_reg;
  reg [COUNTS_W-1:0] join_high_reg;
  reg join_dir_reg;
  reg [1:0] join_sym_reg;
  reg [ROW_W-1:0] join_base_reg;
  reg [ROW_W-1:0] join_below_reg;
  reg join_sent_reg;
  reg [ROW_W-1:0] join_other_reg;

  always @(posedge clk) begin
    if (!rst_n) join_valid_reg <= 1'b0;
    else join_valid_reg <= step_done;
  end

  always @(posedge clk) begin
    join_ctx_reg   <= occ_slot_reg[SLOT_W-2:1];
    join_err_reg   <= join_err;
    join_low_reg   <= join_low;
    join_high_reg  <= join_high;
    join_dir_reg   <= occ_dir_reg;
    join_sym_reg   <= occ_sym_reg;
    join_base_reg  <= occ_base_reg;
    join_below_reg <= count_field(join_low, occ_sym_reg);
    join_sent_reg  <= occ_sent_reg;
    join_other_reg <= occ_other_reg;
  end

  // LF result
  wire lf_done = occ_valid_reg && occ_walk;
  wire [ROW_W-1:0] lf_value = {
    occ_lf_high_reg + {{(HI_W - 2) {1'b0}}, occ_lf_low_reg[LO_W+1:LO_W]}, occ_lf_low_reg[LO_W-1:0]
  };

  reg lf_valid_reg;
  reg [ID_W-1:0] lf_walk_reg;
  reg [ROW_W-1:0] lf_row_reg;
  reg [ERR_W-1:0] lf_err_reg;

  always @(posedge clk) begin
    if (!rst_n) lf_valid_reg <= 1'b0;
    else lf_valid_reg <= lf_done;
  end

  always @(posedge clk) begin
    lf_walk_reg <= occ_slot_reg[SLOT_W-2:1];
    lf_row_reg  <= (occ_err_reg != {ERR_W{1'b0}}) ? {ROW_W{1'b0}} : lf_value;
    lf_err_reg  <= occ_err_reg;
  end

  // Partner result: same line, same error, and the other walk parity
  wire [ROW_W-1:0] partner_value = {
    occ_partner_high_reg + {{(HI_W - 2) {1'b0}}, occ_partner_low_reg[LO_W+1:LO_W]},
    occ_partner_low_reg[LO_W-1:0]
  };

  reg cross_valid_reg;
  reg [ID_W-1:0] cross_walk_reg;
  reg [ROW_W-1:0] cross_row_reg;

  always @(posedge clk) begin
    if (!rst_n) cross_valid_reg <= 1'b0;
    else cross_valid_reg <= lf_done && occ_pair_reg;
  end

  always @(posedge clk) begin
    cross_walk_reg <= {occ_other_reg[ID_W-2:0], !occ_slot_reg[1]};
    cross_row_reg  <= (occ_err_reg != {ERR_W{1'b0}}) ? {ROW_W{1'b0}} : partner_value;
  end

  // Update
  wire [ERR_W-1:0] res_err;

  kn_occ_update #(
      .CONTEXTS(CONTEXTS)
  ) u_update (
      .clk        (clk),
      .rst_n      (rst_n),
      .join_valid (join_valid_reg),
      .join_ctx   (join_ctx_reg),
      .join_err   (join_err_reg),
      .join_low   (join_low_reg),
      .join_high  (join_high_reg),
      .join_dir   (join_dir_reg),
      .join_sym   (join_sym_reg),
      .join_base  (join_base_reg),
      .join_below (join_below_reg),
      .join_sent  (join_sent_reg),
      .join_other (join_other_reg),
      .m_res_valid(m_res_valid),
      .m_res_ctx  (m_res_ctx),
      .m_res_ivl  (m_res_ivl),
      .m_res_err  (res_err)
  );

  // Status: SLVERR in either half wins over a format error
  function [`KN_STATUS_W-1:0] status_code;
    input [ERR_W-1:0] err;
    begin
      if (err[0]) status_code = `KN_ST_MEM_ERROR;
      else if (err[1]) status_code = `KN_ST_FORMAT_ERROR;
      else status_code = `KN_ST_OK;
    end
  endfunction

  assign m_res_status = status_code(res_err);

  assign m_lf_valid   = lf_valid_reg;
  assign m_lf_walk    = lf_walk_reg;
  assign m_lf_row     = lf_row_reg;
  assign m_lf_status  = status_code(lf_err_reg);

  assign m_cross_valid  = cross_valid_reg;
  assign m_cross_walk   = cross_walk_reg;
  assign m_cross_row    = cross_row_reg;
  assign m_cross_status = status_code(lf_err_reg);

endmodule

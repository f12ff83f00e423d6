// One response lane of the occurrence unit: popcount, half join and bidirectional update
`include "kn_defs.vh"

// The lane takes one bucket line a cycle and never stalls. It reads the
// requester's step table entry, counts all four symbols at the one or two
// positions that fall in this bucket, and joins the two halves of a two-bucket
// step through its partial buffer. The finished step then runs the update with
// one 40-bit add per stage, and an LF step leaves as soon as its count is known.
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
    input  wire [$clog2(CONTEXTS)-1:0] table_waddr,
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
    output wire [    `KN_STATUS_W-1:0] m_lf_status
);

  localparam ID_W = $clog2(CONTEXTS);
  localparam ROW_W = `KN_ROW_W;
  localparam OFS_W = `KN_BUCKET_OFS_W;
  localparam ROWS = `KN_BUCKET_ROWS;
  localparam COUNTS_W = 4 * ROW_W;
  localparam SYMS_W = 2 * ROWS;
  localparam POP_W = OFS_W + 1;
  localparam RESERVED_W = `KN_MEM_DATA_W - `KN_BKT_SYM_LO - SYMS_W;
  localparam PARTIAL_DEPTH = CONTEXTS / 2;
  localparam PARTIAL_ADDR_W = ID_W - 1;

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

  // Error flags: bit 0 SLVERR, bit 1 format
  localparam ERR_W = 2;
  localparam PARTIAL_W = COUNTS_W + ERR_W;

  // Bits 0 .. offset set
  function [ROWS-1:0] prefix_mask;
    input [OFS_W-1:0] offset;
    begin
      prefix_mask = ~({ROWS{1'b1}} << offset << 1);
    end
  endfunction

  // Balanced adder tree over 128 bits
  function [POP_W-1:0] popcount;
    input [ROWS-1:0] bits;
    reg [127:0] level1;
    reg [95:0] level2;
    reg [63:0] level3;
    reg [39:0] level4;
    reg [23:0] level5;
    reg [13:0] level6;
    integer i;
    begin
      for (i = 0; i < 64; i = i + 1) begin
        level1[2*i+:2] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
      end
      for (i = 0; i < 32; i = i + 1) begin
        level2[3*i+:3] = {1'b0, level1[4*i+:2]} + {1'b0, level1[4*i+2+:2]};
      end
      for (i = 0; i < 16; i = i + 1) begin
        level3[4*i+:4] = {1'b0, level2[6*i+:3]} + {1'b0, level2[6*i+3+:3]};
      end
      for (i = 0; i < 8; i = i + 1) begin
        level4[5*i+:5] = {1'b0, level3[8*i+:4]} + {1'b0, level3[8*i+4+:4]};
      end
      for (i = 0; i < 4; i = i + 1) begin
        level5[6*i+:6] = {1'b0, level4[10*i+:5]} + {1'b0, level4[10*i+5+:5]};
      end
      for (i = 0; i < 2; i = i + 1) begin
        level6[7*i+:7] = {1'b0, level5[12*i+:6]} + {1'b0, level5[12*i+6+:6]};
      end
      popcount = {1'b0, level6[6:0]} + {1'b0, level6[13:7]};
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
  wire [ENTRY_W-1:0] entry;

  kn_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(CONTEXTS)
  ) u_table (
      .clk  (clk),
      .wen  (table_wen),
      .waddr(table_waddr),
      .wdata(table_wdata),
      .ren  (s_rsp_valid),
      .raddr({s_rsp_slot[SLOT_W-1], s_rsp_slot[SLOT_W-2:2]}),
      .rdata(entry)
  );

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

  // Count: popcount of every symbol at both positions
  wire take_half = take_slot_reg[0];
  wire take_walk = take_slot_reg[SLOT_W-1];
  wire entry_two = entry[E_TWO] && !take_walk;
  wire here0 = entry[E_HAS0] && !take_walk && (!entry_two || !take_half);
  wire here1 = entry[E_HAS1] && (!entry_two || take_half);
  wire here_primary = take_half ? entry[E_PRIMARY1] : entry[E_PRIMARY0];
  wire [ROWS-1:0] mask0 = prefix_mask(entry[E_OFFSET0+:OFS_W]);
  wire [ROWS-1:0] mask1 = prefix_mask(entry[E_OFFSET1+:OFS_W]);

  // The placeholder at PRIMARY is code 0, so leaving its row out of the A
  // matches is the same as the sentinel correction.
  wire [    ROWS-1:0] primary_row = here_primary ? ({{(ROWS - 1) {1'b0}}, 1'b1} << cfg_primary_offset) :
      {ROWS{1'b0}};

  wire [4*ROWS-1:0] match;

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_match
      wire [1:0] code = take_syms_reg[2*row+:2];
      assign match[0*ROWS+row] = (code == 2'd0) && !primary_row[row];
      assign match[1*ROWS+row] = code == 2'd1;
      assign match[2*ROWS+row] = code == 2'd2;
      assign match[3*ROWS+row] = code == 2'd3;
    end
  endgenerate

  wire [4*POP_W-1:0] pop0;
  wire [4*POP_W-1:0] pop1;

  genvar symbol;
  generate
    for (symbol = 0; symbol < 4; symbol = symbol + 1) begin : g_pop
      assign pop0[symbol*POP_W+:POP_W] = popcount(match[symbol*ROWS+:ROWS] & mask0);
      assign pop1[symbol*POP_W+:POP_W] = popcount(match[symbol*ROWS+:ROWS] & mask1);
    end
  endgenerate

  wire [         1:0] row_symbol = take_syms_reg[2*entry[E_OFFSET1+:OFS_W]+:2];
  wire [         1:0] symbol_next = take_walk ? row_symbol : entry[E_SYM+:2];

  reg                 count_valid_reg;
  reg  [  SLOT_W-1:0] count_slot_reg;
  reg  [   ERR_W-1:0] count_err_reg;
  reg  [COUNTS_W-1:0] count_counts_reg;
  reg  [ 4*POP_W-1:0] count_pop0_reg;
  reg  [ 4*POP_W-1:0] count_pop1_reg;
  reg                 count_here0_reg;
  reg                 count_here1_reg;
  reg                 count_two_reg;
  reg                 count_dir_reg;
  reg  [         1:0] count_sym_reg;
  reg                 count_sent_reg;
  reg  [   ROW_W-1:0] count_other_reg;
  reg  [   ROW_W-1:0] count_base_reg;

  always @(posedge clk) begin
    if (!rst_n) count_valid_reg <= 1'b0;
    else count_valid_reg <= take_valid_reg;
  end

  always @(posedge clk) begin
    count_slot_reg   <= take_slot_reg;
    count_err_reg    <= take_err_reg;
    count_counts_reg <= take_counts_reg;
    count_pop0_reg   <= pop0;
    count_pop1_reg   <= pop1;
    count_here0_reg  <= here0;
    count_here1_reg  <= here1;
    count_two_reg    <= entry_two;
    count_dir_reg    <= entry[E_DIR];
    count_sym_reg    <= symbol_next;
    count_base_reg   <= count_field(cfg_c_count, symbol_next);
    count_sent_reg   <= entry[E_SENT];
    count_other_reg  <= entry[E_OTHER+:ROW_W];
  end

  // Occ: bucket count plus popcount, zero for a position not in this bucket
  reg [COUNTS_W-1:0] occ0;
  reg [COUNTS_W-1:0] occ1;
  integer a;

  always @* begin
    for (a = 0; a < 4; a = a + 1) begin
      occ0[a*ROW_W+:ROW_W] = count_here0_reg ?
          count_counts_reg[a*ROW_W+:ROW_W] + {{(ROW_W - POP_W) {1'b0}}, count_pop0_reg[a*POP_W+:POP_W]} :
          {ROW_W{1'b0}};
      occ1[a*ROW_W+:ROW_W] = count_here1_reg ?
          count_counts_reg[a*ROW_W+:ROW_W] + {{(ROW_W - POP_W) {1'b0}}, count_pop1_reg[a*POP_W+:POP_W]} :
          {ROW_W{1'b0}};
    end
  end

  reg                occ_valid_reg;
  reg [  SLOT_W-1:0] occ_slot_reg;
  reg [   ERR_W-1:0] occ_err_reg;
  reg [COUNTS_W-1:0] occ_low_reg;
  reg [COUNTS_W-1:0] occ_high_reg;
  reg                occ_two_reg;
  reg                occ_dir_reg;
  reg [         1:0] occ_sym_reg;
  reg                occ_sent_reg;
  reg [   ROW_W-1:0] occ_other_reg;
  reg [   ROW_W-1:0] occ_base_reg;

  always @(posedge clk) begin
    if (!rst_n) occ_valid_reg <= 1'b0;
    else occ_valid_reg <= count_valid_reg;
  end

  always @(posedge clk) begin
    occ_slot_reg  <= count_slot_reg;
    occ_err_reg   <= count_err_reg;
    occ_low_reg   <= occ0;
    occ_high_reg  <= occ1;
    occ_two_reg   <= count_two_reg;
    occ_dir_reg   <= count_dir_reg;
    occ_sym_reg   <= count_sym_reg;
    occ_sent_reg  <= count_sent_reg;
    occ_other_reg <= count_other_reg;
    occ_base_reg  <= count_base_reg;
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
  wire             lf_done = occ_valid_reg && occ_walk;
  wire [ROW_W-1:0] lf_value = occ_base_reg + count_field(occ_high_reg, occ_sym_reg);

  reg              lf_valid_reg;
  reg  [ ID_W-1:0] lf_walk_reg;
  reg  [ROW_W-1:0] lf_row_reg;
  reg  [ERR_W-1:0] lf_err_reg;

  always @(posedge clk) begin
    if (!rst_n) lf_valid_reg <= 1'b0;
    else lf_valid_reg <= lf_done;
  end

  always @(posedge clk) begin
    lf_walk_reg <= occ_slot_reg[SLOT_W-2:1];
    lf_row_reg  <= (occ_err_reg != {ERR_W{1'b0}}) ? {ROW_W{1'b0}} : lf_value;
    lf_err_reg  <= occ_err_reg;
  end

  // Size: count differences, new start and opposite start plus sentinel
  wire [ROW_W-1:0] size_a = count_field(join_high_reg, 2'd0) - count_field(join_low_reg, 2'd0);
  wire [ROW_W-1:0] size_c = count_field(join_high_reg, 2'd1) - count_field(join_low_reg, 2'd1);
  wire [ROW_W-1:0] size_g = count_field(join_high_reg, 2'd2) - count_field(join_low_reg, 2'd2);
  wire [ROW_W-1:0] size_t = count_field(join_high_reg, 2'd3) - count_field(join_low_reg, 2'd3);
  wire [ROW_W-1:0] new_start = join_base_reg + join_below_reg + {{(ROW_W - 1) {1'b0}}, 1'b1};
  wire [ROW_W-1:0] opposite_sent = join_other_reg + {{(ROW_W - 1) {1'b0}}, join_sent_reg};

  reg              size_valid_reg;
  reg  [ ID_W-1:0] size_ctx_reg;
  reg  [ERR_W-1:0] size_err_reg;
  reg  [ROW_W-1:0] size_a_reg;
  reg  [ROW_W-1:0] size_c_reg;
  reg  [ROW_W-1:0] size_g_reg;
  reg  [ROW_W-1:0] size_t_reg;
  reg  [ROW_W-1:0] size_start_reg;
  reg  [ROW_W-1:0] size_opposite_reg;
  reg              size_dir_reg;
  reg  [      1:0] size_sym_reg;

  always @(posedge clk) begin
    if (!rst_n) size_valid_reg <= 1'b0;
    else size_valid_reg <= join_valid_reg;
  end

  always @(posedge clk) begin
    size_ctx_reg      <= join_ctx_reg;
    size_err_reg      <= join_err_reg;
    size_a_reg        <= size_a;
    size_c_reg        <= size_c;
    size_g_reg        <= size_g;
    size_t_reg        <= size_t;
    size_start_reg    <= new_start;
    size_opposite_reg <= opposite_sent;
    size_dir_reg      <= join_dir_reg;
    size_sym_reg      <= join_sym_reg;
  end

  // Sum: sizes of the symbols above c in complement order, in two adds
  wire [ROW_W-1:0] above_t = (size_sym_reg < 2'd3) ? size_t_reg : {ROW_W{1'b0}};
  wire [ROW_W-1:0] above_g = (size_sym_reg < 2'd2) ? size_g_reg : {ROW_W{1'b0}};
  wire [ROW_W-1:0] above_c = (size_sym_reg < 2'd1) ? size_c_reg : {ROW_W{1'b0}};
  reg  [ROW_W-1:0] new_size;

  always @* begin
    case (size_sym_reg)
      2'd0: new_size = size_a_reg;
      2'd1: new_size = size_c_reg;
      2'd2: new_size = size_g_reg;
      default: new_size = size_t_reg;
    endcase
  end

  reg             sum_valid_reg;
  reg [ ID_W-1:0] sum_ctx_reg;
  reg [ERR_W-1:0] sum_err_reg;
  reg [ROW_W-1:0] sum_start_reg;
  reg [ROW_W-1:0] sum_size_reg;
  reg [ROW_W-1:0] sum_upper_reg;
  reg [ROW_W-1:0] sum_lower_reg;
  reg             sum_dir_reg;

  always @(posedge clk) begin
    if (!rst_n) sum_valid_reg <= 1'b0;
    else sum_valid_reg <= size_valid_reg;
  end

  always @(posedge clk) begin
    sum_ctx_reg   <= size_ctx_reg;
    sum_err_reg   <= size_err_reg;
    sum_start_reg <= size_start_reg;
    sum_size_reg  <= new_size;
    sum_upper_reg <= size_opposite_reg + above_t;
    sum_lower_reg <= above_g + above_c;
    sum_dir_reg   <= size_dir_reg;
  end

  // Result: a forward step swaps back, a failed step returns zero
  wire [ROW_W-1:0] new_opposite = sum_upper_reg + sum_lower_reg;
  wire             sum_failed = sum_err_reg != {ERR_W{1'b0}};

  reg              res_valid_reg;
  reg  [ ID_W-1:0] res_ctx_reg;
  reg  [ERR_W-1:0] res_err_reg;
  reg  [ROW_W-1:0] res_k_reg;
  reg  [ROW_W-1:0] res_l_reg;
  reg  [ROW_W-1:0] res_s_reg;

  always @(posedge clk) begin
    if (!rst_n) res_valid_reg <= 1'b0;
    else res_valid_reg <= sum_valid_reg;
  end

  always @(posedge clk) begin
    res_ctx_reg <= sum_ctx_reg;
    res_err_reg <= sum_err_reg;
    if (sum_failed) begin
      res_k_reg <= {ROW_W{1'b0}};
      res_l_reg <= {ROW_W{1'b0}};
      res_s_reg <= {ROW_W{1'b0}};
    end else begin
      res_k_reg <= sum_dir_reg ? new_opposite : sum_start_reg;
      res_l_reg <= sum_dir_reg ? sum_start_reg : new_opposite;
      res_s_reg <= sum_size_reg;
    end
  end

  // Status: SLVERR in either half wins over a format error
  function [`KN_STATUS_W-1:0] status_code;
    input [ERR_W-1:0] err;
    begin
      if (err[0]) status_code = `KN_ST_MEM_ERROR;
      else if (err[1]) status_code = `KN_ST_FORMAT_ERROR;
      else status_code = `KN_ST_OK;
    end
  endfunction

  assign m_res_valid  = res_valid_reg;
  assign m_res_ctx    = res_ctx_reg;
  assign m_res_ivl    = {res_s_reg, res_l_reg, res_k_reg};
  assign m_res_status = status_code(res_err_reg);

  assign m_lf_valid   = lf_valid_reg;
  assign m_lf_walk    = lf_walk_reg;
  assign m_lf_row     = lf_row_reg;
  assign m_lf_status  = status_code(lf_err_reg);

endmodule

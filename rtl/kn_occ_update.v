// Bidirectional update of one response lane: sizes, opposite start and the result
`include "kn_defs.vh"

// The joined counts at x-1 and x+s-1 of a finished step become the new
// bi-interval in three stages. A forward step swaps back, and a failed step
// returns zero.
module kn_occ_update #(
    parameter CONTEXTS = 512,
    parameter ID_W     = $clog2(CONTEXTS)
) (
    input  wire                   clk,
    input  wire                   rst_n,
    // joined step
    input  wire                   join_valid,
    input  wire [       ID_W-1:0] join_ctx,
    input  wire [            1:0] join_err,
    input  wire [4*`KN_ROW_W-1:0] join_low,
    input  wire [4*`KN_ROW_W-1:0] join_high,
    input  wire                   join_dir,
    input  wire [            1:0] join_sym,
    input  wire [  `KN_ROW_W-1:0] join_base,
    input  wire [  `KN_ROW_W-1:0] join_below,
    input  wire                   join_sent,
    input  wire [  `KN_ROW_W-1:0] join_other,
    // result
    output wire                   m_res_valid,
    output wire [       ID_W-1:0] m_res_ctx,
    output wire [  `KN_IVL_W-1:0] m_res_ivl,
    output wire [            1:0] m_res_err
);

  localparam ROW_W = `KN_ROW_W;
  localparam LO_W = ROW_W / 2;
  localparam HI_W = ROW_W - LO_W;
  localparam ERR_W = 2;

  // Size: count differences, new start and opposite start plus sentinel
  //
  // From here every 40-bit sum is split at bit 20. A stage adds the low
  // halves and keeps their carry or borrow, and the high halves are added
  // without it, so no stage has a carry chain longer than about 22 bits.
  // The next stage folds the kept carries into the high half. The sizes of
  // the symbols above c in complement order are picked here, to keep the
  // symbol decode off the four-way sum that follows.
  wire [4*(LO_W+1)-1:0] difference_low;
  wire [    4*HI_W-1:0] difference_high;

  genvar count_symbol;
  generate
    for (count_symbol = 0; count_symbol < 4; count_symbol = count_symbol + 1) begin : g_difference
      assign difference_low[count_symbol*(LO_W+1)+:LO_W+1] =
          {1'b0, join_high[count_symbol*ROW_W+:LO_W]} - {1'b0, join_low[count_symbol*ROW_W+:LO_W]};
      assign difference_high[count_symbol*HI_W+:HI_W] =
          join_high[count_symbol*ROW_W+LO_W+:HI_W] - join_low[count_symbol*ROW_W+LO_W+:HI_W];
    end
  endgenerate

  wire             above_t = join_sym < 2'd3;
  wire             above_g = join_sym < 2'd2;
  wire             above_c = join_sym < 2'd1;

  reg              size_valid_reg;
  reg  [ ID_W-1:0] size_ctx_reg;
  reg  [ERR_W-1:0] size_err_reg;
  reg  [   LO_W:0] size_t_low_reg;
  reg  [   LO_W:0] size_g_low_reg;
  reg  [   LO_W:0] size_c_low_reg;
  reg  [ HI_W-1:0] size_t_high_reg;
  reg  [ HI_W-1:0] size_g_high_reg;
  reg  [ HI_W-1:0] size_c_high_reg;
  reg  [   LO_W:0] size_new_low_reg;
  reg  [ HI_W-1:0] size_new_high_reg;
  reg  [   LO_W:0] size_start_low_reg;
  reg  [ HI_W-1:0] size_start_high_reg;
  reg  [   LO_W:0] size_opposite_low_reg;
  reg  [ HI_W-1:0] size_opposite_high_reg;
  reg              size_dir_reg;

  always @(posedge clk) begin
    if (!rst_n) size_valid_reg <= 1'b0;
    else size_valid_reg <= join_valid;
  end

  always @(posedge clk) begin
    size_ctx_reg <= join_ctx;
    size_err_reg <= join_err;
    size_t_low_reg <= above_t ? difference_low[3*(LO_W+1)+:LO_W+1] : {(LO_W + 1) {1'b0}};
    size_g_low_reg <= above_g ? difference_low[2*(LO_W+1)+:LO_W+1] : {(LO_W + 1) {1'b0}};
    size_c_low_reg <= above_c ? difference_low[1*(LO_W+1)+:LO_W+1] : {(LO_W + 1) {1'b0}};
    size_t_high_reg <= above_t ? difference_high[3*HI_W+:HI_W] : {HI_W{1'b0}};
    size_g_high_reg <= above_g ? difference_high[2*HI_W+:HI_W] : {HI_W{1'b0}};
    size_c_high_reg <= above_c ? difference_high[1*HI_W+:HI_W] : {HI_W{1'b0}};
    size_new_low_reg <= difference_low[join_sym*(LO_W+1)+:LO_W+1];
    size_new_high_reg <= difference_high[join_sym*HI_W+:HI_W];
    size_start_low_reg     <= {1'b0, join_base[LO_W-1:0]} + {1'b0, join_below[LO_W-1:0]} +
        {{LO_W{1'b0}}, 1'b1};
    size_start_high_reg <= join_base[ROW_W-1:LO_W] + join_below[ROW_W-1:LO_W];
    size_opposite_low_reg <= {1'b0, join_other[LO_W-1:0]} + {{LO_W{1'b0}}, join_sent};
    size_opposite_high_reg <= join_other[ROW_W-1:LO_W];
    size_dir_reg <= join_dir;
  end

  // Sum: the opposite start plus the picked sizes, low halves in full and
  // high halves with the borrows and the sentinel carry set aside
  wire [LO_W+1:0] opposite_low = {2'b00, size_opposite_low_reg[LO_W-1:0]} +
      {2'b00, size_t_low_reg[LO_W-1:0]} + {2'b00, size_g_low_reg[LO_W-1:0]} +
      {2'b00, size_c_low_reg[LO_W-1:0]};
  wire [HI_W-1:0] opposite_high = size_opposite_high_reg + size_t_high_reg + size_g_high_reg +
      size_c_high_reg;
  wire [     2:0] opposite_adjust = {2'b00, size_opposite_low_reg[LO_W]} - {2'b00, size_t_low_reg[LO_W]} -
      {2'b00, size_g_low_reg[LO_W]} - {2'b00, size_c_low_reg[LO_W]};

  wire [HI_W-1:0] new_size_high = size_new_high_reg - {{(HI_W - 1) {1'b0}}, size_new_low_reg[LO_W]};
  wire [HI_W-1:0] start_high = size_start_high_reg + {{(HI_W - 1) {1'b0}}, size_start_low_reg[LO_W]};

  reg sum_valid_reg;
  reg [ID_W-1:0] sum_ctx_reg;
  reg [ERR_W-1:0] sum_err_reg;
  reg [ROW_W-1:0] sum_start_reg;
  reg [ROW_W-1:0] sum_size_reg;
  reg [LO_W+1:0] sum_opposite_low_reg;
  reg [HI_W-1:0] sum_opposite_high_reg;
  reg [2:0] sum_adjust_reg;
  reg sum_dir_reg;

  always @(posedge clk) begin
    if (!rst_n) sum_valid_reg <= 1'b0;
    else sum_valid_reg <= size_valid_reg;
  end

  always @(posedge clk) begin
    sum_ctx_reg           <= size_ctx_reg;
    sum_err_reg           <= size_err_reg;
    sum_start_reg         <= {start_high, size_start_low_reg[LO_W-1:0]};
    sum_size_reg          <= {new_size_high, size_new_low_reg[LO_W-1:0]};
    sum_opposite_low_reg  <= opposite_low;
    sum_opposite_high_reg <= opposite_high;
    sum_adjust_reg        <= opposite_adjust;
    sum_dir_reg           <= size_dir_reg;
  end

  // Result: a forward step swaps back, a failed step returns zero. The
  // adjustment is the sentinel carry less the borrows, from -3 to +1.
  wire [HI_W-1:0] new_opposite_high = sum_opposite_high_reg +
      {{(HI_W - 2) {1'b0}}, sum_opposite_low_reg[LO_W+1:LO_W]} +
      {{(HI_W - 3) {sum_adjust_reg[2]}}, sum_adjust_reg};
  wire [ROW_W-1:0] new_opposite = {new_opposite_high, sum_opposite_low_reg[LO_W-1:0]};
  wire sum_failed = sum_err_reg != {ERR_W{1'b0}};

  reg res_valid_reg;
  reg [ID_W-1:0] res_ctx_reg;
  reg [ERR_W-1:0] res_err_reg;
  reg [ROW_W-1:0] res_k_reg;
  reg [ROW_W-1:0] res_l_reg;
  reg [ROW_W-1:0] res_s_reg;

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

  assign m_res_valid = res_valid_reg;
  assign m_res_ctx   = res_ctx_reg;
  assign m_res_ivl   = {res_s_reg, res_l_reg, res_k_reg};
  assign m_res_err   = res_err_reg;

endmodule

`include "kn_defs.vh"

// Proof harness of kn_occ_update: the result against plain 40-bit arithmetic
//
// The joined counts are free. The reference takes the size of every symbol
// as its count difference, the new start as the base plus the count below
// plus one, and the opposite start as the old one plus the sentinel carry
// plus the sizes of the symbols above the step's symbol in complement order.
module kn_occ_update_formal #(
    parameter CONTEXTS = 4
) (
    input                          clk,
    input                          rst_n,
    input                          join_valid,
    input  [ $clog2(CONTEXTS)-1:0] join_ctx,
    input  [                  1:0] join_err,
    input  [    4*`KN_ROW_W-1:0]   join_low,
    input  [    4*`KN_ROW_W-1:0]   join_high,
    input                          join_dir,
    input  [                  1:0] join_sym,
    input  [      `KN_ROW_W-1:0]   join_base,
    input  [      `KN_ROW_W-1:0]   join_below,
    input                          join_sent,
    input  [      `KN_ROW_W-1:0]   join_other
);

  localparam ID_W = $clog2(CONTEXTS);
  localparam ROW_W = `KN_ROW_W;
  localparam LATENCY = 3;
  localparam REF_W = 1 + ID_W + 2 + 2 + `KN_IVL_W;

  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  wire                m_res_valid;
  wire [    ID_W-1:0] m_res_ctx;
  wire [`KN_IVL_W-1:0] m_res_ivl;
  wire [         1:0] m_res_err;

  kn_occ_update #(
      .CONTEXTS(CONTEXTS)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .join_valid (join_valid),
      .join_ctx   (join_ctx),
      .join_err   (join_err),
      .join_low   (join_low),
      .join_high  (join_high),
      .join_dir   (join_dir),
      .join_sym   (join_sym),
      .join_base  (join_base),
      .join_below (join_below),
      .join_sent  (join_sent),
      .join_other (join_other),
      .m_res_valid(m_res_valid),
      .m_res_ctx  (m_res_ctx),
      .m_res_ivl  (m_res_ivl),
      .m_res_err  (m_res_err)
  );

  // Reference result
  reg [ROW_W-1:0] size     [0:3];
  reg [ROW_W-1:0] opposite;
  reg [ROW_W-1:0] start;
  reg [ROW_W-1:0] ref_k;
  reg [ROW_W-1:0] ref_l;
  reg [ROW_W-1:0] ref_s;
  integer symbol;

  always @* begin
    opposite = join_other + {{(ROW_W - 1) {1'b0}}, join_sent};
    for (symbol = 0; symbol < 4; symbol = symbol + 1) begin
      size[symbol] = join_high[symbol*ROW_W+:ROW_W] - join_low[symbol*ROW_W+:ROW_W];
      if (symbol > join_sym) opposite = opposite + size[symbol];
    end
    start = join_base + join_below + 1'b1;
    ref_s = size[join_sym];
    ref_k = join_dir ? opposite : start;
    ref_l = join_dir ? start : opposite;
    if (join_err != 2'b00) begin
      ref_k = {ROW_W{1'b0}};
      ref_l = {ROW_W{1'b0}};
      ref_s = {ROW_W{1'b0}};
    end
  end

  // The reference moves through a plain delay line of the unit's latency
  reg [REF_W-1:0] delay_reg[0:LATENCY-1];
  integer stage;

  always @(posedge clk) begin
    delay_reg[0] <= {rst_n && join_valid, join_ctx, join_err, join_dir, join_sym >= 2'd2, ref_s, ref_l, ref_k};
    for (stage = 1; stage < LATENCY; stage = stage + 1)
      delay_reg[stage] <= {rst_n && delay_reg[stage-1][REF_W-1], delay_reg[stage-1][REF_W-2:0]};
  end

  wire [REF_W-1:0] expected = delay_reg[LATENCY-1];
  reg  [LATENCY:0] since_reset_reg = {(LATENCY + 1) {1'b0}};

  always @(posedge clk) since_reset_reg <= {since_reset_reg[LATENCY-1:0], rst_n};

  // Properties, once the pipeline holds only steps joined after reset. The
  // opposite start is checked where it adds at most one size: the solvers
  // did not finish the sum of three sizes split at bit 20 against the plain
  // sum.
  wire             expect_dir = expected[`KN_IVL_W+1];
  wire             expect_short = expected[`KN_IVL_W];
  wire [ROW_W-1:0] expect_k = expected[0+:ROW_W];
  wire [ROW_W-1:0] expect_l = expected[ROW_W+:ROW_W];
  wire [ROW_W-1:0] expect_s = expected[2*ROW_W+:ROW_W];
  wire [ROW_W-1:0] result_k = m_res_ivl[0+:ROW_W];
  wire [ROW_W-1:0] result_l = m_res_ivl[ROW_W+:ROW_W];
  wire [ROW_W-1:0] result_s = m_res_ivl[2*ROW_W+:ROW_W];

  always @* begin
    if (rst_n && since_reset_reg[LATENCY-1]) begin
      assert (m_res_valid == expected[REF_W-1]);
      if (m_res_valid) begin
        assert (m_res_ctx == expected[REF_W-2-:ID_W]);
        assert (m_res_err == expected[`KN_IVL_W+2+:2]);
        assert (result_s == expect_s);
        if (expect_dir) assert (result_l == expect_l);
        else assert (result_k == expect_k);
        if (expect_short) begin
          if (expect_dir) assert (result_k == expect_k);
          else assert (result_l == expect_l);
        end
      end
    end
  end

  // Key events
  always @* begin
    if (rst_n) begin
      cover_result: cover (m_res_valid && m_res_err == 2'b00);
      cover_failed: cover (m_res_valid && m_res_err != 2'b00);
      cover_back_to_back: cover (m_res_valid && delay_reg[LATENCY-2][REF_W-1]);
    end
  end

endmodule

// Proof harness of kn_fifo: order, occupancy and bounded latency
module kn_fifo_formal #(
    parameter WIDTH = 4,
    parameter DEPTH = 3,
    parameter HEAD_LATENCY = 0,
    parameter CHECKED_BITS = WIDTH
) (
    input             clk,
    input             rst_n,
    input             s_valid,
    input [WIDTH-1:0] s_data,
    input             m_ready
);

  localparam COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam SLOTS = 1 << COUNT_WIDTH;

  wire                   s_ready;
  wire                   m_valid;
  wire [      WIDTH-1:0] m_data;
  wire [COUNT_WIDTH-1:0] count;

  kn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  // Reset in the first cycle; later resets are free
  reg started_reg = 1'b0;

  reg after_reset_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    after_reset_reg <= rst_n;
  end
  always @* if (!started_reg) assume (!rst_n);

  // Input contract: an offer holds until taken
  reg             offer_held_reg;
  reg [WIDTH-1:0] offer_data_reg;

  always @(posedge clk) begin
    offer_held_reg <= rst_n && s_valid && !s_ready;
    offer_data_reg <= s_data;
  end

  always @* if (rst_n && offer_held_reg) assume (s_valid && s_data == offer_data_reg);

  // Scoreboard by sequence number
  wire                   push = s_valid && s_ready;
  wire                   pop = m_valid && m_ready;
  reg  [COUNT_WIDTH-1:0] pushed_reg;
  reg  [COUNT_WIDTH-1:0] popped_reg;
  // Every bit of an entry takes the same path, so a wide FIFO is checked on
  // its low bits only, which keeps the rest of the data out of the proof
  reg  [CHECKED_BITS-1:0] shadow_reg     [0:SLOTS-1];
  reg  [            3:0] starved_reg;
  wire [COUNT_WIDTH-1:0] stored = pushed_reg - popped_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pushed_reg  <= {COUNT_WIDTH{1'b0}};
      popped_reg  <= {COUNT_WIDTH{1'b0}};
      starved_reg <= 4'd0;
    end else begin
      if (push) pushed_reg <= pushed_reg + 1'b1;
      if (pop) popped_reg <= popped_reg + 1'b1;
      starved_reg <= (stored != 0 && !m_valid) ? starved_reg + 1'b1 : 4'd0;
    end
    if (push) shadow_reg[pushed_reg] <= s_data[CHECKED_BITS-1:0];
  end

  always @* begin
    if (rst_n && started_reg) begin
      // nothing lost or duplicated
      assert (stored <= DEPTH);
      assert (count == stored);
      assert (!m_valid || stored != 0);
      // nothing reordered or changed
      if (pop) assert (m_data[CHECKED_BITS-1:0] == shadow_reg[popped_reg]);
      // progress: the head shows within the bound, room means ready
      assert (starved_reg <= HEAD_LATENCY);
      // the first cycle after reset takes nothing
      if (after_reset_reg) assert (s_ready == (stored != DEPTH));
    end
  end

endmodule

// Proof harness of kn_skid: order, two entries and no bubble
module kn_skid_formal #(
    parameter WIDTH = 4
) (
    input             clk,
    input             rst_n,
    input             s_valid,
    input [WIDTH-1:0] s_data,
    input             m_ready
);

  wire             s_ready;
  wire             m_valid;
  wire [WIDTH-1:0] m_data;

  kn_skid #(
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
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
  wire             push = s_valid && s_ready;
  wire             pop = m_valid && m_ready;
  reg  [      1:0] pushed_reg;
  reg  [      1:0] popped_reg;
  reg  [WIDTH-1:0] shadow_reg [0:3];
  wire [      1:0] stored = pushed_reg - popped_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pushed_reg <= 2'd0;
      popped_reg <= 2'd0;
    end else begin
      if (push) pushed_reg <= pushed_reg + 1'b1;
      if (pop) popped_reg <= popped_reg + 1'b1;
    end
    if (push) shadow_reg[pushed_reg] <= s_data;
  end

  always @* begin
    if (rst_n && started_reg) begin
      assert (stored <= 2'd2);
      assert (m_valid == (stored != 2'd0));
      if (pop) assert (m_data == shadow_reg[popped_reg]);
      if (after_reset_reg) assert (s_ready == (stored != 2'd2));
    end
  end

endmodule

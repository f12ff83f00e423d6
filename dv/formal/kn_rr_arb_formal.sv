// Proof harness of kn_rr_arb: one grant, no idle cycle and a wait of at most N-1 grants
module kn_rr_arb_formal #(
    parameter N = 3
) (
    input         clk,
    input         rst_n,
    input [N-1:0] req,
    input         advance,
    input [((N > 1) ? $clog2(N) : 1)-1:0] watched_choice
);

  localparam INDEX_WIDTH = (N > 1) ? $clog2(N) : 1;

  wire [          N-1:0] grant;
  wire [INDEX_WIDTH-1:0] grant_index;

  kn_rr_arb #(
      .N(N)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .grant      (grant),
      .grant_index(grant_index),
      .advance    (advance)
  );

  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;
  always @* if (!started_reg) assume (!rst_n);

  // One requester, chosen freely in the first cycle, counts the grants taken
  // by others while it waits
  reg [INDEX_WIDTH-1:0] watched;

  always @(posedge clk) if (!started_reg) watched <= watched_choice;
  always @* assume (watched < N);

  reg  [INDEX_WIDTH:0] passed_reg;
  wire                 waiting = req[watched];
  wire                 taken = advance && (grant != {N{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || !waiting || (taken && grant[watched])) passed_reg <= {(INDEX_WIDTH + 1) {1'b0}};
    else if (taken) passed_reg <= passed_reg + 1'b1;
  end

  always @* begin
    if (rst_n && started_reg) begin
      assert ((grant & (grant - 1'b1)) == {N{1'b0}});
      assert ((grant & ~req) == {N{1'b0}});
      assert ((req == {N{1'b0}}) || (grant != {N{1'b0}}));
      if (grant != {N{1'b0}}) assert (grant[grant_index]);
      assert (passed_reg < N);
    end
  end

endmodule

// Proof properties of the library modules, as concurrent assertions

// kn_fifo: nothing lost, duplicated or reordered, head shown within a bound
module kn_fifo_props #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input                       clk,
    input                       rst_n,
    input                       s_valid,
    input                       s_ready,
    input [          WIDTH-1:0] s_data,
    input                       m_valid,
    input                       m_ready,
    input [          WIDTH-1:0] m_data,
    input [$clog2(DEPTH+1)-1:0] count
);

  localparam COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam SLOTS = 1 << COUNT_WIDTH;
  localparam HEAD_LATENCY = 0;

  wire                   push = s_valid && s_ready;
  wire                   pop = m_valid && m_ready;
  logic [COUNT_WIDTH-1:0] pushed;
  logic [COUNT_WIDTH-1:0] popped;
  logic [      WIDTH-1:0] shadow      [SLOTS];
  logic [            3:0] starved;
  logic                   after_reset;
  wire  [COUNT_WIDTH-1:0] stored = pushed - popped;

  always @(posedge clk) begin
    after_reset <= rst_n;
    if (!rst_n) begin
      pushed  <= '0;
      popped  <= '0;
      starved <= '0;
    end else begin
      if (push) pushed <= pushed + 1'b1;
      if (pop) popped <= popped + 1'b1;
      starved <= (stored != 0 && !m_valid) ? starved + 1'b1 : '0;
    end
    if (push) shadow[pushed] <= s_data;
  end

  assert property (@(posedge clk) disable iff (!rst_n) stored <= DEPTH && count == stored)
  else $error("kn_fifo_props: count %0d, but %0d entries pushed and not popped", count, stored);

  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> stored != 0)
  else $error("kn_fifo_props: output valid with nothing stored");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> m_data == shadow[popped])
  else $error("kn_fifo_props: entry %0d popped out of order or changed", popped);

  assert property (@(posedge clk) disable iff (!rst_n) starved <= HEAD_LATENCY)
  else $error("kn_fifo_props: head not shown within %0d cycles", HEAD_LATENCY);

  assert property (@(posedge clk) disable iff (!rst_n) after_reset |-> s_ready == (stored != DEPTH))
  else $error("kn_fifo_props: ready does not follow the room left");

endmodule

// kn_skid: nothing lost, duplicated or reordered, no bubble
module kn_skid_props #(
    parameter WIDTH = 8
) (
    input             clk,
    input             rst_n,
    input             s_valid,
    input             s_ready,
    input [WIDTH-1:0] s_data,
    input             m_valid,
    input             m_ready,
    input [WIDTH-1:0] m_data
);

  wire              push = s_valid && s_ready;
  wire              pop = m_valid && m_ready;
  logic [      1:0] pushed;
  logic [      1:0] popped;
  logic [WIDTH-1:0] shadow     [4];
  logic             after_reset;
  wire  [      1:0] stored = pushed - popped;

  always @(posedge clk) begin
    after_reset <= rst_n;
    if (!rst_n) begin
      pushed <= '0;
      popped <= '0;
    end else begin
      if (push) pushed <= pushed + 1'b1;
      if (pop) popped <= popped + 1'b1;
    end
    if (push) shadow[pushed] <= s_data;
  end

  assert property (@(posedge clk) disable iff (!rst_n) stored <= 2'd2)
  else $error("kn_skid_props: more than two entries held");

  assert property (@(posedge clk) disable iff (!rst_n) m_valid == (stored != 2'd0))
  else $error("kn_skid_props: output valid does not follow the entries held");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> m_data == shadow[popped])
  else $error("kn_skid_props: entry popped out of order or changed");

  assert property (@(posedge clk) disable iff (!rst_n) after_reset |-> s_ready == (stored != 2'd2))
  else $error("kn_skid_props: ready does not follow the room left");

endmodule

// kn_rr_arb: one grant, never idle with a request, a wait of at most N-1 grants
module kn_rr_arb_props #(
    parameter N = 4
) (
    input                                 clk,
    input                                 rst_n,
    input [                        N-1:0] req,
    input [                        N-1:0] grant,
    input [((N > 1) ? $clog2(N) : 1)-1:0] grant_index,
    input                                 advance
);

  localparam INDEX_WIDTH = (N > 1) ? $clog2(N) : 1;

  wire taken = advance && (grant != '0);

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant) && (grant & ~req) == '0)
  else $error("kn_rr_arb_props: grant %b for requests %b", grant, req);

  assert property (@(posedge clk) disable iff (!rst_n) req != '0 |-> grant != '0)
  else $error("kn_rr_arb_props: requests %b left without a grant", req);

  assert property (@(posedge clk) disable iff (!rst_n) grant != '0 |-> grant[grant_index])
  else $error("kn_rr_arb_props: grant_index %0d does not name grant %b", grant_index, grant);

  // Grants taken by others while each requester waits
  for (genvar r = 0; r < N; r++) begin : g_wait
    logic [INDEX_WIDTH:0] passed;

    always @(posedge clk) begin
      if (!rst_n || !req[r] || (taken && grant[r])) passed <= '0;
      else if (taken) passed <= passed + 1'b1;
    end

    assert property (@(posedge clk) disable iff (!rst_n) passed < N)
    else $error("kn_rr_arb_props: requester %0d passed over %0d times", r, passed);
  end

endmodule

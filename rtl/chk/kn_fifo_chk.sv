// Checker bound to every kn_fifo
module kn_fifo_chk #(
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

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  localparam COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam logic [COUNT_WIDTH-1:0] FULL = COUNT_WIDTH'(DEPTH);

  // Occupancy
  logic [COUNT_WIDTH-1:0] expected_count;
  logic after_reset;

  always @(posedge clk) begin
    expected_count <= count + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);
    after_reset <= rst_n;
  end

  assert property (@(posedge clk) disable iff (!rst_n) count <= FULL)
  else $error("kn_fifo_chk: count %0d above depth %0d", count, DEPTH);

  assert property (@(posedge clk) disable iff (!rst_n) s_ready |-> count < FULL)
  else $error("kn_fifo_chk: ready while full");

  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> count != '0)
  else $error("kn_fifo_chk: valid while empty");

  assert property (@(posedge clk) disable iff (!rst_n) after_reset |-> count == expected_count)
  else $error("kn_fifo_chk: count does not follow pushes and pops");

  // The output side keeps its offer
  kn_hs_chk #(
      .WIDTH(WIDTH)
  ) output_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_valid),
      .ready(m_ready),
      .data (m_data)
  );

  // Order of entries
  logic [WIDTH-1:0] expected[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (pop) begin
        assert (expected.size() != 0 && m_data == expected[0])
        else $error("kn_fifo_chk: entry out of order or not pushed");
        if (expected.size() != 0) void'(expected.pop_front());
      end
      if (push) expected.push_back(s_data);
    end
  end

endmodule

`include "kn_defs.vh"

// Proof harness of kn_cluster_req: how many reads of its port the picks of a
// closed port wait, and a side read
//
// The inputs follow the contract of the place proof, with the picks, the
// picks waiting and the port's acceptance free. Waits are counted in reads
// that a port queue hands to its output, as the interface specification
// counts them, so no fairness of the DRAM port is assumed: a port that takes
// nothing adds nothing to a wait. Picks waiting are free because kn_occ may
// report them on any closed port. The side-read wait is asserted only with
// KN_PROOF_SIDE_WAIT, in a task that make formal does not run.
module kn_cluster_req_wait_formal #(
    parameter DEPTH = 20,
    parameter SIDE_READS = 4 * `KN_PICK_PLACES + 6,
    parameter PICK_READS = 4 * `KN_PICK_PLACES + 3
) (
    input                                   clk,
    input                                   rst_n,
    input [`KN_PICK_PLACES_W*`KN_PORTS-1:0] pick_count,
    input [                  `KN_PORTS-1:0] picks_waiting,
    input [                            1:0] rel_valid,
    input [                            3:0] rel_port,
    input [                            1:0] s_cache_valid,
    input [                            3:0] cache_port,
    input [                  `KN_PORTS-1:0] s_kmer_valid,
    input [                  `KN_PORTS-1:0] s_sample_valid,
    input [                  `KN_PORTS-1:0] m_port_ready
);

  localparam PORTS = `KN_PORTS;
  localparam PICK_W = `KN_PICK_PLACES_W;
  localparam PICK_PLACES = `KN_PICK_PLACES;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam HELD_W = COUNT_W + 1;
  localparam SIDES = 2 * PORTS;
  localparam READS_W = 6;

  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  wire [           PORTS-1:0] port_open;
  reg  [    PICK_W*PORTS-1:0] rsv_count_reg;
  wire [                 1:0] s_cache_ready;
  wire [           PORTS-1:0] s_kmer_ready;
  wire [           PORTS-1:0] s_sample_ready;
  wire [           PORTS-1:0] m_port_valid;
  wire [PORTS*`KN_LINE_W-1:0] m_port_line;
  wire [PORTS*`KN_MTAG_W-1:0] m_port_tag;
  wire                        busy;

  // Lines carry their port in the low two bits, and tags are not looked at
  wire [      `KN_LINE_W-1:0] cache_line0 = {{(`KN_LINE_W - 2) {1'b0}}, cache_port[1:0]};
  wire [      `KN_LINE_W-1:0] cache_line1 = {{(`KN_LINE_W - 2) {1'b0}}, cache_port[3:2]};
  wire [PORTS*`KN_LINE_W-1:0] side_line;

  genvar g;
  generate
    for (g = 0; g < PORTS; g = g + 1) begin : g_side_line
      assign side_line[g*`KN_LINE_W+:`KN_LINE_W] = g;
    end
  endgenerate

  kn_cluster_req #(
      .DEPTH(DEPTH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_open     (port_open),
      .rsv_count     (rsv_count_reg),
      .picks_waiting (picks_waiting),
      .rel_valid     (rel_valid),
      .rel_port      (rel_port),
      .s_cache_valid (s_cache_valid),
      .s_cache_ready (s_cache_ready),
      .s_cache_line  ({cache_line1, cache_line0}),
      .s_cache_tag   ({(2 * `KN_MTAG_W) {1'b0}}),
      .s_kmer_valid  (s_kmer_valid),
      .s_kmer_ready  (s_kmer_ready),
      .s_kmer_line   (side_line),
      .s_kmer_tag    ({(PORTS * `KN_MTAG_W) {1'b0}}),
      .s_sample_valid(s_sample_valid),
      .s_sample_ready(s_sample_ready),
      .s_sample_line (side_line),
      .s_sample_tag  ({(PORTS * `KN_MTAG_W) {1'b0}}),
      .m_port_valid  (m_port_valid),
      .m_port_ready  (m_port_ready),
      .m_port_line   (m_port_line),
      .m_port_tag    (m_port_tag),
      .busy          (busy)
  );

  wire [ PORTS-1:0] head_take = dut.head_take;
  wire [ SIDES-1:0] side_go = dut.side_go;
  wire [ SIDES-1:0] side_held = dut.hold_valid_reg;

  // Reservations held per port, as the place proof keeps them
  reg  [HELD_W-1:0] held_reg                                    [0:PORTS-1];
  reg  [       1:0] cache_held_reg;
  reg  [       3:0] cache_port_reg;
  reg  [ SIDES-1:0] side_offer_reg;

  wire [ SIDES-1:0] side_valid = {s_sample_valid, s_kmer_valid};

  function [1:0] count_on;
    input [1:0] valid;
    input [3:0] ports;
    input [1:0] port;
    begin
      count_on = {1'b0, valid[0] && ports[1:0] == port} + {1'b0, valid[1] && ports[3:2] == port};
    end
  endfunction

  // Input contract
  integer p;

  always @(posedge clk) begin
    cache_held_reg <= {2{rst_n}} & s_cache_valid & ~s_cache_ready;
    cache_port_reg <= cache_port;
    side_offer_reg <= {SIDES{rst_n}} & side_valid & ~{s_sample_ready, s_kmer_ready};
  end

  always @* begin
    if (rst_n) begin
      if (cache_held_reg[0]) assume (s_cache_valid[0] && cache_port[1:0] == cache_port_reg[1:0]);
      if (cache_held_reg[1]) assume (s_cache_valid[1] && cache_port[3:2] == cache_port_reg[3:2]);

      for (p = 0; p < SIDES; p = p + 1) if (side_offer_reg[p]) assume (side_valid[p]);

      for (p = 0; p < PORTS; p = p + 1) begin
        assume (pick_count[PICK_W*p+:PICK_W] <= PICK_PLACES);
        if (!port_open[p]) assume (pick_count[PICK_W*p+:PICK_W] == {PICK_W{1'b0}});
        assume ({1'b0, count_on(
            rel_valid, rel_port, p
        )} + {1'b0, count_on(
            s_cache_valid & ~cache_held_reg, cache_port, p
        )} <= held_reg[p]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) rsv_count_reg <= {PICK_W * PORTS{1'b0}};
    else rsv_count_reg <= pick_count;
  end

  always @(posedge clk) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      if (!rst_n) held_reg[p] <= {HELD_W{1'b0}};
      else
        held_reg[p] <= held_reg[p] + pick_count[PICK_W*p+:PICK_W] - count_on(
            rel_valid, rel_port, p
        ) - count_on(
            s_cache_valid & ~cache_held_reg, cache_port, p
        );
    end
  end

  // Wait counts. A side read counts the reads of its port from the cycle
  // its hold register fills until it takes a path. Picks count from the
  // cycle kn_occ reports them waiting on a closed port until it opens.
  reg [READS_W-1:0] side_reads_reg[0:SIDES-1];
  reg [READS_W-1:0] pick_reads_reg[0:PORTS-1];
  reg [PORTS-1:0] picks_held_reg;
  wire [PORTS-1:0] picks_wait = ~port_open & (picks_held_reg | picks_waiting);

  always @(posedge clk) begin
    for (p = 0; p < SIDES; p = p + 1) begin
      if (!rst_n || !side_held[p] || side_go[p]) side_reads_reg[p] <= {READS_W{1'b0}};
      else side_reads_reg[p] <= side_reads_reg[p] + head_take[p%PORTS];
    end
    for (p = 0; p < PORTS; p = p + 1) begin
      if (!rst_n || !picks_wait[p]) pick_reads_reg[p] <= {READS_W{1'b0}};
      else pick_reads_reg[p] <= pick_reads_reg[p] + head_take[p];
    end
    if (!rst_n) picks_held_reg <= {PORTS{1'b0}};
    else picks_held_reg <= picks_wait;
  end

  // The unit's own state
  wire [COUNT_W-1:0] used[0:PORTS-1];
  wire [COUNT_W-1:0] entries[0:PORTS-1];
  wire [3:0] credit[0:PORTS-1];
  wire [PORTS-1:0] wait_bit;
  wire [PORTS-1:0] gate = dut.gate_reg;
  wire [1:0] write_valid = dut.write_valid_reg;
  wire [1:0] write_port[0:1];

  assign used[0] = dut.g_port[0].used_reg;
  assign used[1] = dut.g_port[1].used_reg;
  assign used[2] = dut.g_port[2].used_reg;
  assign used[3] = dut.g_port[3].used_reg;
  assign entries[0] = dut.g_port[0].entries_reg;
  assign entries[1] = dut.g_port[1].entries_reg;
  assign entries[2] = dut.g_port[2].entries_reg;
  assign entries[3] = dut.g_port[3].entries_reg;
  assign credit[0] = dut.g_port[0].credit_reg;
  assign credit[1] = dut.g_port[1].credit_reg;
  assign credit[2] = dut.g_port[2].credit_reg;
  assign credit[3] = dut.g_port[3].credit_reg;
  assign wait_bit = {
    dut.g_port[3].wait_reg, dut.g_port[2].wait_reg, dut.g_port[1].wait_reg, dut.g_port[0].wait_reg
  };
  assign write_port[0] = dut.write_port_reg[0];
  assign write_port[1] = dut.write_port_reg[1];

  reg warm_reg;
  reg settled_reg;
  reg [PORTS-1:0] open_before_reg;

  always @(posedge clk) begin
    warm_reg <= rst_n;
    settled_reg <= warm_reg;
    open_before_reg <= port_open;
  end

  // Lemmas: the place count and the registers that follow it, as the place
  // proof states them, and the credit and gate. They make the wait bounds
  // inductive.
  integer level;
  integer count;
  integer reserved;

  always @* begin
    if (rst_n) begin
      if (warm_reg) assert (dut.side_ready_reg == ~side_held);
      for (p = 0; p < 2; p = p + 1) if (cache_held_reg[p]) assert (!dut.path_turn_reg[p]);

      for (p = 0; p < PORTS; p = p + 1) begin
        reserved = rsv_count_reg[PICK_W*p+:PICK_W];
        count = held_reg[p] + count_on(cache_held_reg, cache_port_reg, p) + entries[p] +
            (write_valid[0] && write_port[0] == p) + (write_valid[1] && write_port[1] == p);
        assert (used[p] + reserved == count);
        assert (held_reg[p] <= DEPTH);
        assert (entries[p] <= used[p]);
        assert (used[p] + reserved <= DEPTH);
        assert (reserved <= PICK_PLACES);
        if (warm_reg && !open_before_reg[p]) assert (reserved == 0);

        if (warm_reg) begin
          assert (port_open[p] == (used[p] + 2 * PICK_PLACES <= DEPTH - 1));
          for (level = 0; level < 8; level = level + 1) begin
            assert (dut.room_reg[8*p+level] == (used[p] + level + 1 <= DEPTH));
            assert (dut.keep_open_reg[8*p+level] ==
                    (used[p] + level + 2 * PICK_PLACES + 2 <= DEPTH));
          end
        end

        assert (credit[p] <= 2 * PICK_PLACES);
        assert (gate[p] == (wait_bit[p] && credit[p] == 0));
        assert (picks_held_reg[p] == wait_bit[p]);
        if (warm_reg && wait_bit[p]) assert (!open_before_reg[p]);

        // Picks waiting: every read lowers the count by one and a side read
        // raises it only by spending credit, and picks reported as the port
        // closes add to both, so the sum falls while the port stays closed
        if (!picks_held_reg[p])
          assert (pick_reads_reg[p] == 0);
          else begin
            if (settled_reg) assert (used[p] + 3 >= DEPTH - 2 * PICK_PLACES);
            assert (pick_reads_reg[p] + used[p] + 2 * reserved + credit[p] <=
                  DEPTH + 2 * PICK_PLACES);
          end
      end
    end
  end

  // Properties
  always @* begin
    if (rst_n) begin
      for (p = 0; p < PORTS; p = p + 1) assert (pick_reads_reg[p] <= PICK_READS);
`ifdef KN_PROOF_SIDE_WAIT
      for (p = 0; p < SIDES; p = p + 1) assert (side_reads_reg[p] <= SIDE_READS);
`endif
    end
  end

  // Key events
  always @* begin
    if (rst_n) begin
      cover_pick_wait : cover (pick_reads_reg[0] == 8);
      cover_open_after_wait : cover (picks_held_reg[0] && port_open[0] && pick_reads_reg[0] >= 8);
      cover_side_on_credit_in_wait :
      cover (picks_held_reg[0] && side_go[0] && pick_reads_reg[0] != 0);
      cover_side_wait : cover (side_reads_reg[0] == 8);
`ifdef KN_PROOF_SIDE_WAIT
      cover_side_wait_bound : cover (side_reads_reg[0] == SIDE_READS);
`endif
    end
  end

endmodule

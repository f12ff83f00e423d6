`include "kn_defs.vh"

// Proof harness of kn_cluster_req: port reservations, the open bit and side reads
//
// The harness is kn_occ, the two cache banks, the 12-mer unit and the walk
// engine. Each cycle it picks up to KN_PICK_PLACES places on every open port
// and reports them on rsv_count a cycle later, as kn_occ does. Every pick is
// later either given back by a bank or used by one cache read of that port,
// which holds until taken. The harness counts the picks held per port on its
// own, and the unit's count of entries plus reservations must match it
// exactly. Lines take their low two bits only, which choose the port, and a
// side stream carries lines of its own port; the unit carries the rest unseen.
// Picks waiting are free inputs, since kn_occ may report them on any closed
// port.
module kn_cluster_req_formal #(
    parameter DEPTH = 20
) (
    input                                   clk,
    input                                   rst_n,
    input [`KN_PICK_PLACES_W*`KN_PORTS-1:0] pick_count,
    input [                  `KN_PORTS-1:0] picks_waiting,
    input [                            1:0] rel_valid,
    input [                            3:0] rel_port,
    input [                            1:0] s_cache_valid,
    input [                            3:0] cache_port,
    input [               2*`KN_MTAG_W-1:0] s_cache_tag,
    input [                  `KN_PORTS-1:0] s_kmer_valid,
    input [       `KN_PORTS*`KN_MTAG_W-1:0] s_kmer_tag,
    input [                  `KN_PORTS-1:0] s_sample_valid,
    input [       `KN_PORTS*`KN_MTAG_W-1:0] s_sample_tag,
    input [                  `KN_PORTS-1:0] m_port_ready
);

  localparam PORTS = `KN_PORTS;
  localparam PICK_W = `KN_PICK_PLACES_W;
  localparam PICK_PLACES = `KN_PICK_PLACES;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam HELD_W = COUNT_W + 1;
  localparam SIDES = 2 * PORTS;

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
      .s_cache_tag   (s_cache_tag),
      .s_kmer_valid  (s_kmer_valid),
      .s_kmer_ready  (s_kmer_ready),
      .s_kmer_line   (side_line),
      .s_kmer_tag    (s_kmer_tag),
      .s_sample_valid(s_sample_valid),
      .s_sample_ready(s_sample_ready),
      .s_sample_line (side_line),
      .s_sample_tag  (s_sample_tag),
      .m_port_valid  (m_port_valid),
      .m_port_ready  (m_port_ready),
      .m_port_line   (m_port_line),
      .m_port_tag    (m_port_tag),
      .busy          (busy)
  );

  // The unit's own counts and side reads
  wire [COUNT_W-1:0] used[0:PORTS-1];
  wire [COUNT_W-1:0] entries[0:PORTS-1];
  wire [PORTS-1:0] head_take = dut.head_take;
  wire [SIDES-1:0] side_go = dut.side_go;
  wire [SIDES-1:0] side_held = dut.hold_valid_reg;
  wire [PORTS-1:0] side_room = dut.side_room;
  wire [PORTS-1:0] gate = dut.gate_reg;
  wire [PORTS-1:0] picks_held;
  wire [3:0] credit[0:PORTS-1];

  assign used[0] = dut.g_port[0].used_reg;
  assign used[1] = dut.g_port[1].used_reg;
  assign used[2] = dut.g_port[2].used_reg;
  assign used[3] = dut.g_port[3].used_reg;
  assign entries[0] = dut.g_port[0].entries_reg;
  assign entries[1] = dut.g_port[1].entries_reg;
  assign entries[2] = dut.g_port[2].entries_reg;
  assign entries[3] = dut.g_port[3].entries_reg;
  assign picks_held = {
    dut.g_port[3].wait_reg, dut.g_port[2].wait_reg, dut.g_port[1].wait_reg, dut.g_port[0].wait_reg
  };
  assign credit[0] = dut.g_port[0].credit_reg;
  assign credit[1] = dut.g_port[1].credit_reg;
  assign credit[2] = dut.g_port[2].credit_reg;
  assign credit[3] = dut.g_port[3].credit_reg;

  // Shadow counts: reservations held, and reads that took a path and have
  // not yet left their port queue. A 12-mer or sample read waits in its
  // hold register first and counts once it takes a path.
  reg  [          HELD_W-1:0] held_reg                                                [0:PORTS-1];
  reg  [          HELD_W-1:0] queued_reg                                              [0:PORTS-1];
  reg  [                 1:0] cache_held_reg;
  reg  [                 3:0] cache_port_reg;
  reg  [    2*`KN_MTAG_W-1:0] cache_tag_reg;
  reg  [           SIDES-1:0] side_offer_reg;
  reg  [PORTS*`KN_MTAG_W-1:0] kmer_tag_reg;
  reg  [PORTS*`KN_MTAG_W-1:0] sample_tag_reg;

  wire [                 1:0] cache_take = s_cache_valid & s_cache_ready;
  wire [           SIDES-1:0] side_valid = {s_sample_valid, s_kmer_valid};
  wire [           SIDES-1:0] side_take = side_valid & {s_sample_ready, s_kmer_ready};
  wire [           PORTS-1:0] port_take = m_port_valid & m_port_ready;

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
    cache_tag_reg  <= s_cache_tag;
    side_offer_reg <= {SIDES{rst_n}} & side_valid & ~{s_sample_ready, s_kmer_ready};
    kmer_tag_reg   <= s_kmer_tag;
    sample_tag_reg <= s_sample_tag;
  end

  always @* begin
    if (rst_n) begin
      // offers hold until taken
      if (cache_held_reg[0])
        assume (s_cache_valid[0] && cache_port[1:0] == cache_port_reg[1:0] &&
                                     s_cache_tag[0+:`KN_MTAG_W] == cache_tag_reg[0+:`KN_MTAG_W]);
      if (cache_held_reg[1])
        assume (s_cache_valid[1] && cache_port[3:2] == cache_port_reg[3:2] &&
                                     s_cache_tag[`KN_MTAG_W+:`KN_MTAG_W] ==
                                     cache_tag_reg[`KN_MTAG_W+:`KN_MTAG_W]);

      for (p = 0; p < PORTS; p = p + 1) begin
        if (side_offer_reg[p])
          assume (s_kmer_valid[p] && s_kmer_tag[p*`KN_MTAG_W+:`KN_MTAG_W] ==
                  kmer_tag_reg[p*`KN_MTAG_W+:`KN_MTAG_W]);
        if (side_offer_reg[PORTS+p])
          assume (s_sample_valid[p] && s_sample_tag[p*`KN_MTAG_W+:`KN_MTAG_W] ==
                  sample_tag_reg[p*`KN_MTAG_W+:`KN_MTAG_W]);

        // picks only on an open port, and at most the places of one
        // cycle's picks
        assume (pick_count[PICK_W*p+:PICK_W] <= PICK_PLACES);
        if (!port_open[p]) assume (pick_count[PICK_W*p+:PICK_W] == {PICK_W{1'b0}});

        // releases and new cache reads spend only reservations held; a read
        // that waits has spent its own already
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
    if (!rst_n) begin
      for (p = 0; p < PORTS; p = p + 1) begin
        held_reg[p]   <= {HELD_W{1'b0}};
        queued_reg[p] <= {HELD_W{1'b0}};
      end
    end else begin
      for (p = 0; p < PORTS; p = p + 1) begin
        held_reg[p] <= held_reg[p] + pick_count[PICK_W*p+:PICK_W] - count_on(
            rel_valid, rel_port, p
        ) - count_on(
            s_cache_valid & ~cache_held_reg, cache_port, p
        );
        queued_reg[p] <= queued_reg[p] + count_on(
            cache_take, cache_port, p
        ) + side_go[p] + side_go[PORTS+p] - head_take[p];
      end
    end
  end

  // Properties
  reg     [HELD_W+1:0] expected;
  reg                  warm_reg;
  integer              level;
  integer              source;
  integer              other;
  integer              reads_in;

  reg     [ PORTS-1:0] open_before_reg;
  reg     [ PORTS-1:0] gate_before_reg;

  always @(posedge clk) warm_reg <= rst_n;

  always @(posedge clk) begin
    open_before_reg <= port_open;
    gate_before_reg <= gate;
  end

  always @* begin
    reads_in = 0;
    for (p = 0; p < 2; p = p + 1) reads_in = reads_in + cache_take[p];
    for (p = 0; p < SIDES; p = p + 1) reads_in = reads_in + side_go[p];
  end

  always @* begin
    if (rst_n) begin
      // two reads a cycle at most, and a bank read never waits two cycles
      assert (reads_in <= 2);
      if (cache_held_reg[0]) assert (s_cache_ready[0]);
      if (cache_held_reg[1]) assert (s_cache_ready[1]);

      for (p = 0; p < PORTS; p = p + 1) begin
        // entries plus reservations, with the picks reported this cycle,
        // stay within 0 and the depth, so no queue overflows
        assert (used[p] <= DEPTH);
        assert ({1'b0, used[p]} + rsv_count_reg[PICK_W*p+:PICK_W] <= DEPTH);
        assert (entries[p] <= used[p]);

        // every pick is counted exactly once from the cycle after it until
        // it is given back or its read leaves the queue; a cache read that
        // waits keeps its place
        expected = held_reg[p] + count_on(s_cache_valid & cache_held_reg, cache_port, p) +
            queued_reg[p];
        assert ({{(HELD_W + 2 - COUNT_W) {1'b0}}, used[p]} + rsv_count_reg[PICK_W*p+:PICK_W] ==
                expected);

        // open: two cycles of picks fit below the last place
        if (port_open[p]) assert (used[p] + 2 * PICK_PLACES <= DEPTH - 1);
        if (warm_reg) assert (port_open[p] == (used[p] + 2 * PICK_PLACES <= DEPTH - 1));

        // side room bit m: the count plus m places stays within the depth
        // less one
        for (level = 0; level < 8; level = level + 1) begin
          if (dut.room_reg[8*p+level]) assert (used[p] + level + 1 <= DEPTH);
          if (warm_reg) assert (dut.room_reg[8*p+level] == (used[p] + level + 1 <= DEPTH));
        end

        // a side read goes alone into a port, and into a place that the
        // picks leave
        assert (!(side_go[p] && side_go[PORTS+p]));
        if (side_go[p] || side_go[PORTS+p])
          assert (used[p] + rsv_count_reg[PICK_W*p+:PICK_W] + 1 <= DEPTH);

        // picks waiting are held until the port opens, the credit stays
        // within two cycles of picks, and while the gate is set a side read
        // enters only where the port stays open after it
        if (warm_reg && !port_open[p]) assert (!gate[p] || picks_held[p]);
        if (warm_reg && open_before_reg[p]) assert (!picks_held[p]);
        assert (credit[p] <= 2 * PICK_PLACES);
        if (gate[p] && (side_go[p] || side_go[PORTS+p]))
          assert (used[p] + rsv_count_reg[PICK_W*p+:PICK_W] + 2 * PICK_PLACES + 2 <= DEPTH);
        if (gate[p]) assert (credit[p] == 0);

        // a side read with room waits while another port's read of its
        // source goes only when both paths carry a read or the other
        // source has its port's turn
        for (source = 0; source < 2; source = source + 1) begin
          other = 1 - source;
          if (side_held[source*PORTS+p] && side_room[p] && !side_go[source*PORTS+p] &&
              (side_go[source*PORTS+:PORTS] & ~(4'd1 << p)) != 4'd0)
            assert (reads_in == 2 || side_go[other*PORTS+p]);
        end
      end
    end
  end

  // Key events
  reg [PORTS-1:0] was_open_reg;
  reg [PORTS-1:0] closed_after_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      was_open_reg          <= {PORTS{1'b0}};
      closed_after_open_reg <= {PORTS{1'b0}};
    end else begin
      was_open_reg          <= was_open_reg | port_open;
      closed_after_open_reg <= closed_after_open_reg | (was_open_reg & ~port_open);
    end
  end

  always @* begin
    if (rst_n) begin
      cover_reservation : cover (pick_count != {PICK_W * PORTS{1'b0}});
      cover_most_places : cover (pick_count[PICK_W-1:0] == PICK_PLACES);
      cover_two_cycles_of_picks :
      cover (rsv_count_reg[PICK_W-1:0] == PICK_PLACES && pick_count[PICK_W-1:0] == PICK_PLACES);
      cover_release : cover (rel_valid != 2'b00);
      cover_consumed : cover (cache_take != 2'b00);
      cover_side_read : cover (side_take != {SIDES{1'b0}});
      cover_side_two_ports : cover (side_go[0] && side_go[1]);
      cover_side_wait_with_room : cover (side_held[0] && side_room[0] && !side_go[0] && side_go[1]);
      cover_port_full : cover (used[0] == DEPTH);
      cover_full_by_entries : cover (entries[0] == DEPTH);
      cover_last_place_side :
      cover (side_go[0] && used[0] + rsv_count_reg[PICK_W-1:0] == DEPTH - 1);
      cover_reopen : cover (closed_after_open_reg[0] && port_open[0]);
      cover_port_read : cover (port_take != {PORTS{1'b0}});
      cover_side_gated : cover (gate[0] && side_held[0] && !side_room[0] && used[0] < DEPTH - 1);
      cover_side_on_credit : cover (picks_held[0] && !port_open[0] && side_go[0] && credit[0] != 0);
      cover_gate_opens : cover (gate_before_reg[0] && port_open[0] && pick_count[PICK_W-1:0] != 0);
    end
  end

endmodule

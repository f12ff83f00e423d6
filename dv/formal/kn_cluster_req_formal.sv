`include "kn_defs.vh"

// Proof harness of kn_cluster_req: port reservations and queue places
//
// The harness is kn_occ, the two cache banks, the 12-mer unit and the walk
// engine. Each cycle it picks up to three places per port, as many as
// port_room allows with the picks of the cycle before still on their way,
// and reports them on rsv_count a cycle later, as kn_occ does. Every pick is
// later either given back by a bank or used by one cache read of that port,
// which holds until taken. The harness counts the picks held per port on its
// own, and the unit's count of entries plus reservations must match it
// exactly. Lines take their low two bits only, which choose the port; the
// unit carries the rest unseen.
module kn_cluster_req_formal #(
    parameter DEPTH = 4
) (
    input                          clk,
    input                          rst_n,
    input  [      2*`KN_PORTS-1:0] pick_count,
    input  [                  1:0] rel_valid,
    input  [                  3:0] rel_port,
    input  [                  1:0] s_cache_valid,
    input  [                  3:0] cache_port,
    input  [     2*`KN_MTAG_W-1:0] s_cache_tag,
    input                          s_kmer_valid,
    input  [                  1:0] kmer_port,
    input  [       `KN_MTAG_W-1:0] s_kmer_tag,
    input                          s_sample_valid,
    input  [                  1:0] sample_port,
    input  [       `KN_MTAG_W-1:0] s_sample_tag,
    input  [            `KN_PORTS-1:0] m_port_ready
);

  localparam PORTS = `KN_PORTS;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam HELD_W = COUNT_W + 1;

  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  wire [   8*`KN_PORTS-1:0] port_room;
  reg  [   2*`KN_PORTS-1:0] rsv_count_reg;
  wire [               1:0] s_cache_ready;
  wire                      s_kmer_ready;
  wire                      s_sample_ready;
  wire [     `KN_PORTS-1:0] m_port_valid;
  wire [PORTS*`KN_LINE_W-1:0] m_port_line;
  wire [PORTS*`KN_MTAG_W-1:0] m_port_tag;
  wire                      busy;

  wire [`KN_LINE_W-1:0] cache_line0 = {{(`KN_LINE_W - 2) {1'b0}}, cache_port[1:0]};
  wire [`KN_LINE_W-1:0] cache_line1 = {{(`KN_LINE_W - 2) {1'b0}}, cache_port[3:2]};
  wire [`KN_LINE_W-1:0] kmer_line = {{(`KN_LINE_W - 2) {1'b0}}, kmer_port};
  wire [`KN_LINE_W-1:0] sample_line = {{(`KN_LINE_W - 2) {1'b0}}, sample_port};

  kn_cluster_req #(
      .DEPTH(DEPTH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_room     (port_room),
      .rsv_count     (rsv_count_reg),
      .rel_valid     (rel_valid),
      .rel_port      (rel_port),
      .s_cache_valid (s_cache_valid),
      .s_cache_ready (s_cache_ready),
      .s_cache_line  ({cache_line1, cache_line0}),
      .s_cache_tag   (s_cache_tag),
      .s_kmer_valid  (s_kmer_valid),
      .s_kmer_ready  (s_kmer_ready),
      .s_kmer_line   (kmer_line),
      .s_kmer_tag    (s_kmer_tag),
      .s_sample_valid(s_sample_valid),
      .s_sample_ready(s_sample_ready),
      .s_sample_line (sample_line),
      .s_sample_tag  (s_sample_tag),
      .m_port_valid  (m_port_valid),
      .m_port_ready  (m_port_ready),
      .m_port_line   (m_port_line),
      .m_port_tag    (m_port_tag),
      .busy          (busy)
  );

  // The unit's own counts, per port
  wire [COUNT_W-1:0] used[0:PORTS-1];
  wire [COUNT_W-1:0] entries[0:PORTS-1];

  assign used[0] = dut.g_port[0].used_reg;
  assign used[1] = dut.g_port[1].used_reg;
  assign used[2] = dut.g_port[2].used_reg;
  assign used[3] = dut.g_port[3].used_reg;
  assign entries[0] = dut.g_port[0].entries_reg;
  assign entries[1] = dut.g_port[1].entries_reg;
  assign entries[2] = dut.g_port[2].entries_reg;
  assign entries[3] = dut.g_port[3].entries_reg;

  // Shadow counts: reservations held, and reads that took a path and have
  // not yet left their port queue. A 12-mer or sample read waits in its
  // register slice first and counts once it takes a path.
  reg  [HELD_W-1:0] held_reg   [0:PORTS-1];
  reg  [HELD_W-1:0] queued_reg [0:PORTS-1];
  wire [ PORTS-1:0] head_take = dut.head_take;
  wire              kmer_go = dut.kmer_go;
  wire              sample_go = dut.sample_go;
  wire [       1:0] kmer_go_port = dut.kmer_port;
  wire [       1:0] sample_go_port = dut.sample_port;
  reg  [       1:0] cache_held_reg;
  reg  [       3:0] cache_port_reg;
  reg  [2*`KN_MTAG_W-1:0] cache_tag_reg;
  reg               kmer_held_reg;
  reg               sample_held_reg;
  reg  [       1:0] kmer_port_reg;
  reg  [       1:0] sample_port_reg;
  reg  [`KN_MTAG_W-1:0] kmer_tag_reg;
  reg  [`KN_MTAG_W-1:0] sample_tag_reg;

  wire [       1:0] cache_take = s_cache_valid & s_cache_ready;
  wire              kmer_take = s_kmer_valid && s_kmer_ready;
  wire              sample_take = s_sample_valid && s_sample_ready;
  wire [ PORTS-1:0] port_take = m_port_valid & m_port_ready;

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
    cache_held_reg  <= {2{rst_n}} & s_cache_valid & ~s_cache_ready;
    cache_port_reg  <= cache_port;
    cache_tag_reg   <= s_cache_tag;
    kmer_held_reg   <= rst_n && s_kmer_valid && !s_kmer_ready;
    sample_held_reg <= rst_n && s_sample_valid && !s_sample_ready;
    kmer_port_reg   <= kmer_port;
    sample_port_reg <= sample_port;
    kmer_tag_reg    <= s_kmer_tag;
    sample_tag_reg  <= s_sample_tag;
  end

  always @* begin
    if (rst_n) begin
      // offers hold until taken
      if (cache_held_reg[0]) assume (s_cache_valid[0] && cache_port[1:0] == cache_port_reg[1:0] &&
                                     s_cache_tag[0+:`KN_MTAG_W] == cache_tag_reg[0+:`KN_MTAG_W]);
      if (cache_held_reg[1]) assume (s_cache_valid[1] && cache_port[3:2] == cache_port_reg[3:2] &&
                                     s_cache_tag[`KN_MTAG_W+:`KN_MTAG_W] ==
                                     cache_tag_reg[`KN_MTAG_W+:`KN_MTAG_W]);
      if (kmer_held_reg) assume (s_kmer_valid && kmer_port == kmer_port_reg && s_kmer_tag == kmer_tag_reg);
      if (sample_held_reg)
        assume (s_sample_valid && sample_port == sample_port_reg && s_sample_tag == sample_tag_reg);

      for (p = 0; p < PORTS; p = p + 1) begin
        // picks only while the count, with last cycle's picks, stays one
        // place short of the depth
        if (pick_count[2*p+:2] != 2'd0)
          assume (port_room[8*p+{1'b0, rsv_count_reg[2*p+:2]}+{1'b0, pick_count[2*p+:2]}]);
        // releases and new cache reads spend only reservations held; a read
        // that waits has spent its own already
        assume ({1'b0, count_on(rel_valid, rel_port, p)} +
                {1'b0, count_on(s_cache_valid & ~cache_held_reg, cache_port, p)} <= held_reg[p]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) rsv_count_reg <= {2 * PORTS{1'b0}};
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
        held_reg[p] <= held_reg[p] + pick_count[2*p+:2] -
            count_on(rel_valid, rel_port, p) - count_on(s_cache_valid & ~cache_held_reg, cache_port, p);
        queued_reg[p] <= queued_reg[p] + count_on(cache_take, cache_port, p) +
            (kmer_go && kmer_go_port == p) + (sample_go && sample_go_port == p) - head_take[p];
      end
    end
  end

  // Properties
  reg [HELD_W+1:0] expected;
  reg              warm_reg;
  integer          level;

  always @(posedge clk) warm_reg <= rst_n;

  always @* begin
    if (rst_n) begin
      for (p = 0; p < PORTS; p = p + 1) begin
        // entries plus reservations stay within 0 and the depth, so no
        // queue overflows
        assert (used[p] <= DEPTH);
        assert (entries[p] <= used[p]);

        // every pick is counted exactly once from the cycle after it until
        // it is given back or its read leaves the queue; a cache read that
        // waits keeps its place
        expected = held_reg[p] + count_on(s_cache_valid & cache_held_reg, cache_port, p) +
            queued_reg[p];
        assert ({{(HELD_W + 2 - COUNT_W) {1'b0}}, used[p]} + rsv_count_reg[2*p+:2] == expected);

        // room bit m: the count plus m places stays within the depth less one
        for (level = 0; level < 8; level = level + 1) begin
          if (port_room[8*p+level]) assert (used[p] + level + 1 <= DEPTH);
          if (warm_reg) assert (port_room[8*p+level] == (used[p] + level + 1 <= DEPTH));
        end
      end
    end
  end

  // Key events
  always @* begin
    if (rst_n) begin
      cover_reservation: cover (pick_count != {2 * PORTS{1'b0}});
      cover_three_picks: cover (pick_count[1:0] == 2'd3);
      cover_release: cover (rel_valid != 2'b00);
      cover_consumed: cover (cache_take != 2'b00);
      cover_side_read: cover (kmer_take || sample_take);
      cover_port_full: cover (used[0] == DEPTH);
      cover_full_by_entries: cover (entries[0] == DEPTH);
      cover_last_place_side: cover ((kmer_go && kmer_go_port == 2'd0 || sample_go && sample_go_port == 2'd0) &&
                                    used[0] + rsv_count_reg[1:0] == DEPTH - 1);
      cover_port_read: cover (port_take != {PORTS{1'b0}});
    end
  end

endmodule

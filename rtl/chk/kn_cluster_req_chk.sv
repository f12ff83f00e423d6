// Checker bound to every kn_cluster_req
`include "kn_defs.vh"

module kn_cluster_req_chk #(
    parameter DEPTH = 20,
    // Cycles a side read may wait with room for its port
    parameter SIDE_WAIT_BOUND = 16,
    // Reads its port takes while a side read waits, and while picks wait
    // for a closed port
    parameter SIDE_WAIT_READS = 4 * `KN_PICK_PLACES + 6,
    parameter PICK_WAIT_READS = 4 * `KN_PICK_PLACES + 3
) (
    input                                   clk,
    input                                   rst_n,
    input [                  `KN_PORTS-1:0] port_open,
    input [`KN_PICK_PLACES_W*`KN_PORTS-1:0] rsv_count,
    input [                  `KN_PORTS-1:0] picks_waiting,
    input [                            1:0] rel_valid,
    input [                            3:0] rel_port,
    input [                            1:0] s_cache_valid,
    input [                            1:0] s_cache_ready,
    input [               2*`KN_LINE_W-1:0] s_cache_line,
    input [                  `KN_PORTS-1:0] s_kmer_valid,
    input [                  `KN_PORTS-1:0] s_kmer_ready,
    input [       `KN_PORTS*`KN_LINE_W-1:0] s_kmer_line,
    input [       `KN_PORTS*`KN_MTAG_W-1:0] s_kmer_tag,
    input [                  `KN_PORTS-1:0] s_sample_valid,
    input [                  `KN_PORTS-1:0] s_sample_ready,
    input [       `KN_PORTS*`KN_LINE_W-1:0] s_sample_line,
    input [       `KN_PORTS*`KN_MTAG_W-1:0] s_sample_tag,
    input [                  `KN_PORTS-1:0] m_port_valid,
    input [                  `KN_PORTS-1:0] m_port_ready,
    input [       `KN_PORTS*`KN_LINE_W-1:0] m_port_line,
    input [       `KN_PORTS*`KN_MTAG_W-1:0] m_port_tag,
    // side reads held (12-mer in 0 to 3, sample in 4 to 7), their ports'
    // room for a side read, and those that take a path
    input [                2*`KN_PORTS-1:0] side_held,
    input [                  `KN_PORTS-1:0] side_room,
    input [                2*`KN_PORTS-1:0] side_go,
    input [                  `KN_PORTS-1:0] head_take,
    input [  `KN_PORTS*$clog2(DEPTH+1)-1:0] used,
    input [  `KN_PORTS*$clog2(DEPTH+1)-1:0] entries
);

  localparam PORTS = `KN_PORTS;
  localparam PICK_W = `KN_PICK_PLACES_W;
  localparam COUNT_W = $clog2(DEPTH + 1);

  // Longest waits seen per port, in reads of the port, and for the side
  // reads of either source
  wire signed [31:0] pick_wait_most[PORTS];
  wire signed [31:0] side_wait_most[PORTS];

  // Waits are counted in reads that the DRAM port takes, not in pops of the
  // queue, because the output's skid buffer can hold two popped reads when a
  // wait starts
  wire [PORTS-1:0] port_take = m_port_valid & m_port_ready;

  wire [`KN_LINE_W-1:0] cache_line0 = s_cache_line[0+:`KN_LINE_W];
  wire [`KN_LINE_W-1:0] cache_line1 = s_cache_line[`KN_LINE_W+:`KN_LINE_W];
  wire [1:0] cache_port0 = `KN_PORT_FOLD(cache_line0);
  wire [1:0] cache_port1 = `KN_PORT_FOLD(cache_line1);
  wire [1:0] cache_take = s_cache_valid & s_cache_ready;

  // A cache read waits for a side read at most one cycle in two
  assert property (@(posedge clk) disable iff (!rst_n) s_cache_valid[0] && !s_cache_ready[0] |=>
                   !(s_cache_valid[0] && !s_cache_ready[0]))
  else $error("kn_cluster_req_chk: bank 0 read held back two cycles running");

  assert property (@(posedge clk) disable iff (!rst_n) s_cache_valid[1] && !s_cache_ready[1] |=>
                   !(s_cache_valid[1] && !s_cache_ready[1]))
  else $error("kn_cluster_req_chk: bank 1 read held back two cycles running");

  // Turn of each path. A bank read that goes while a side read with room
  // waits hands the turn to the side reads, and the turn comes back once a
  // side read takes the path. It changes only in cycles with a bank read.
  wire [PORTS-1:0] port_ready = side_held[0+:PORTS] | side_held[PORTS+:PORTS];
  wire [PORTS-1:0] port_served = side_go[0+:PORTS] | side_go[PORTS+:PORTS];
  wire side_passed_over = (side_held & {side_room, side_room} & ~side_go) != '0;
  wire port_passed_over = (port_ready & side_room & ~port_served) != '0;
  reg [1:0] side_turn_reg;

  always @(posedge clk) begin
    if (!rst_n) side_turn_reg <= 2'b00;
    else
      for (int path = 0; path < 2; path++)
      if (s_cache_valid[path]) side_turn_reg[path] <= s_cache_ready[path] && side_passed_over;
  end

  // A bank read goes on a path that owes its turn only when no port with a
  // side read that has room is passed over in that cycle, so the side reads
  // share both paths
  for (genvar path = 0; path < 2; path++) begin : g_path
    creq_turn_passes :
    assert property (@(posedge clk) disable iff (!rst_n)
                     cache_take[path] && side_turn_reg[path] |-> !port_passed_over)
    else
      $error(
          "kn_cluster_req_chk: bank %0d read took path %0d while a side read held the turn",
          path,
          path
      );
  end

  // At most two reads enter the queues a cycle
  assert property (@(posedge clk) disable iff (!rst_n) $countones({cache_take, side_go}) <= 2)
  else $error("kn_cluster_req_chk: more than two reads in one cycle");

  // A side read goes only from a hold register and only with room
  assert property (@(posedge clk) disable iff (!rst_n)
                   (side_go & ~(side_held & {side_room, side_room})) == '0)
  else $error("kn_cluster_req_chk: a side read went without room");

  // Places of every port, counted here from the handshakes alone. A side
  // read counts as it leaves its hold register.
  reg [COUNT_W+1:0] reserved_reg[0:PORTS-1];
  reg [COUNT_W+1:0] entries_reg [0:PORTS-1];

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      wire [PICK_W-1:0] reserve = rsv_count[PICK_W*p+:PICK_W];
      wire [1:0] release_count = {1'b0, rel_valid[0] && rel_port[1:0] == p} +
          {1'b0, rel_valid[1] && rel_port[3:2] == p};
      wire [1:0] cache_in = {1'b0, cache_take[0] && cache_port0 == p} +
          {1'b0, cache_take[1] && cache_port1 == p};
      wire [1:0] side_in = {1'b0, side_go[p]} + {1'b0, side_go[PORTS+p]};
      wire [COUNT_W-1:0] used_port = used[p*COUNT_W+:COUNT_W];
      wire [COUNT_W-1:0] entries_port = entries[p*COUNT_W+:COUNT_W];
      wire [`KN_LINE_W-1:0] kmer_line = s_kmer_line[p*`KN_LINE_W+:`KN_LINE_W];
      wire [`KN_LINE_W-1:0] sample_line = s_sample_line[p*`KN_LINE_W+:`KN_LINE_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          reserved_reg[p] <= '0;
          entries_reg[p]  <= '0;
        end else begin
          reserved_reg[p] <= reserved_reg[p] + reserve - cache_in - release_count;
          entries_reg[p]  <= entries_reg[p] + cache_in + side_in - head_take[p];
        end
      end

      // Side streams hold their offers, and stream p carries lines of port p
      kn_hs_chk #(
          .WIDTH(`KN_LINE_W + `KN_MTAG_W)
      ) kmer_handshake (
          .clk  (clk),
          .rst_n(rst_n),
          .valid(s_kmer_valid[p]),
          .ready(s_kmer_ready[p]),
          .data ({kmer_line, s_kmer_tag[p*`KN_MTAG_W+:`KN_MTAG_W]})
      );

      kn_hs_chk #(
          .WIDTH(`KN_LINE_W + `KN_MTAG_W)
      ) sample_handshake (
          .clk  (clk),
          .rst_n(rst_n),
          .valid(s_sample_valid[p]),
          .ready(s_sample_ready[p]),
          .data ({sample_line, s_sample_tag[p*`KN_MTAG_W+:`KN_MTAG_W]})
      );

      assert property (@(posedge clk) disable iff (!rst_n) s_kmer_valid[p] |->
      `KN_PORT_FOLD(kmer_line)
      == p)
      else $error("kn_cluster_req_chk: 12-mer stream %0d offers a line of another port", p);

      assert property (@(posedge clk) disable iff (!rst_n) s_sample_valid[p] |->
      `KN_PORT_FOLD(sample_line)
      == p)
      else $error("kn_cluster_req_chk: sample stream %0d offers a line of another port", p);

      // No place lost or counted twice
      creq_places_match :
      assert property (@(posedge clk) disable iff (!rst_n)
                       used_port == reserved_reg[p] + entries_reg[p])
      else
        $error(
            "kn_cluster_req_chk: port %0d counts %0d places, %0d reserved and %0d queued",
            p,
            used_port,
            reserved_reg[p],
            entries_reg[p]
        );

      // Entries plus reservations, with those kn_occ reports this cycle, stay
      // within the depth
      creq_places_bound :
      assert property (@(posedge clk) disable iff (!rst_n) used_port + reserve <= DEPTH)
      else
        $error(
            "kn_cluster_req_chk: port %0d holds %0d places and %0d more reserved",
            p,
            used_port,
            reserve
        );

      // Every reservation is used by its read or given back, once
      creq_release_once :
      assert property (@(posedge clk) disable iff (!rst_n)
                       cache_in + release_count <= reserved_reg[p])
      else $error("kn_cluster_req_chk: port %0d read or release without a reservation", p);

      // A side read enters alone, and only into the place that picks leave
      creq_side_last_place :
      assert property (@(posedge clk) disable iff (!rst_n)
                       side_in == 0 || (side_in == 1 && used_port + reserve + 1 <= DEPTH))
      else $error("kn_cluster_req_chk: port %0d took a side read into a reserved place", p);

      // The queue itself never overflows
      creq_queue_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n) entries_port <= DEPTH)
      else $error("kn_cluster_req_chk: port %0d queue holds %0d entries", p, entries_port);

      // Open only while two cycles of picks fit below the last place
      creq_open_headroom :
      assert property (@(posedge clk) disable iff (!rst_n)
                       port_open[p] |-> used_port + 2 * `KN_PICK_PLACES <= DEPTH - 1)
      else $error("kn_cluster_req_chk: port %0d open at %0d places", p, used_port);

      // A side read with room waits while another port's read of its source
      // goes only when both paths carry a read or the other source has its
      // port's turn, and never longer than the bound
      for (genvar source = 0; source < 2; source++) begin : g_source
        localparam int INDEX = source * PORTS + p;
        localparam int OTHER = (1 - source) * PORTS + p;
        wire waiting = side_held[INDEX] && side_room[p] && !side_go[INDEX];
        wire [PORTS-1:0] others_go = side_go[source*PORTS+:PORTS] &
            ~({{(PORTS - 1) {1'b0}}, 1'b1} << p);
        int waited;

        creq_side_no_block :
        assert property (@(posedge clk) disable iff (!rst_n)
                         waiting && others_go != '0 |->
                         $countones(
            {cache_take, side_go}
        ) == 2 || side_go[OTHER])
        else
          $error(
              "kn_cluster_req_chk: %s read for port %0d waited behind another port",
              source ? "sample" : "12-mer",
              p
          );

        always @(posedge clk) begin
          if (!rst_n || !waiting) waited <= 0;
          else waited <= waited + 1;
        end

        creq_side_wait :
        assert property (@(posedge clk) disable iff (!rst_n) waited <= SIDE_WAIT_BOUND)
        else
          $error(
              "kn_cluster_req_chk: %s read for port %0d waited %0d cycles with room",
              source ? "sample" : "12-mer",
              p,
              waited
          );
      end

      // A side read waits at most SIDE_WAIT_READS reads of its port
      for (genvar source = 0; source < 2; source++) begin : g_side_reads
        localparam int INDEX = source * PORTS + p;
        int reads;
        int reads_most = 0;

        always @(posedge clk) begin
          if (!rst_n || !side_held[INDEX] || side_go[INDEX]) reads <= 0;
          else reads <= reads + int'(port_take[p]);
          if (reads > reads_most) reads_most <= reads;
        end

        creq_side_wait_reads :
        assert property (@(posedge clk) disable iff (!rst_n) reads <= SIDE_WAIT_READS)
        else
          $error(
              "kn_cluster_req_chk: %s read for port %0d waited %0d reads of its port",
              source ? "sample" : "12-mer",
              p,
              $sampled(
                  reads
              )
          );
      end

      // Picks waiting are held until the port opens, and the port opens
      // within PICK_WAIT_READS of its reads
      reg  picks_held;
      int  pick_reads;
      int  pick_reads_most = 0;
      wire picks_wait = !port_open[p] && (picks_held || picks_waiting[p]);

      always @(posedge clk) begin
        if (!rst_n) begin
          picks_held <= 1'b0;
          pick_reads <= 0;
        end else begin
          picks_held <= picks_wait;
          pick_reads <= picks_wait ? pick_reads + int'(port_take[p]) : 0;
        end
        if (pick_reads > pick_reads_most) pick_reads_most <= pick_reads;
      end

      assign pick_wait_most[p] = pick_reads_most;
      assign side_wait_most[p] = g_side_reads[0].reads_most > g_side_reads[1].reads_most ?
          g_side_reads[0].reads_most : g_side_reads[1].reads_most;

      creq_pick_wait_reads :
      assert property (@(posedge clk) disable iff (!rst_n) pick_reads <= PICK_WAIT_READS)
      else
        $error(
            "kn_cluster_req_chk: picks waited %0d reads of port %0d for it to open",
            $sampled(
                pick_reads
            ),
            p
        );

      // Every read leaves on the port its line folds to
      wire [`KN_LINE_W-1:0] out_line = m_port_line[p*`KN_LINE_W+:`KN_LINE_W];

      assert property (@(posedge clk) disable iff (!rst_n) m_port_valid[p] |->
      `KN_PORT_FOLD(out_line)
      == p)
      else $error("kn_cluster_req_chk: port %0d offers a line of another port", p);

      kn_hs_chk #(
          .WIDTH(`KN_LINE_W + `KN_MTAG_W)
      ) port_handshake (
          .clk  (clk),
          .rst_n(rst_n),
          .valid(m_port_valid[p]),
          .ready(m_port_ready[p]),
          .data ({out_line, m_port_tag[p*`KN_MTAG_W+:`KN_MTAG_W]})
      );
    end
  endgenerate

  // The longest waits seen, against the bounds
  final begin
    automatic string picks = "";
    automatic string sides = "";
    for (int port = 0; port < PORTS; port++) begin
      picks = {picks, $sformatf(" %0d", pick_wait_most[port])};
      sides = {sides, $sformatf(" %0d", side_wait_most[port])};
    end
    $display(
        "kn_cluster_req_chk %m: longest waits in reads of each port: picks%s (bound %0d), side reads%s (bound %0d)",
        picks, PICK_WAIT_READS, sides, SIDE_WAIT_READS);
  end

endmodule

bind kn_cluster_req kn_cluster_req_chk #(
    .DEPTH(DEPTH)
) chk (
    .clk(clk),
    .rst_n(rst_n),
    .port_open(port_open),
    .rsv_count(rsv_count),
    .picks_waiting(picks_waiting),
    .rel_valid(rel_valid),
    .rel_port(rel_port),
    .s_cache_valid(s_cache_valid),
    .s_cache_ready(s_cache_ready),
    .s_cache_line(s_cache_line),
    .s_kmer_valid(s_kmer_valid),
    .s_kmer_ready(s_kmer_ready),
    .s_kmer_line(s_kmer_line),
    .s_kmer_tag(s_kmer_tag),
    .s_sample_valid(s_sample_valid),
    .s_sample_ready(s_sample_ready),
    .s_sample_line(s_sample_line),
    .s_sample_tag(s_sample_tag),
    .m_port_valid(m_port_valid),
    .m_port_ready(m_port_ready),
    .m_port_line(m_port_line),
    .m_port_tag(m_port_tag),
    .side_held(hold_valid_reg),
    .side_room(side_room),
    .side_go(side_go),
    .head_take(head_take),
    .used(used_flat),
    .entries({
      g_port[3].entries_reg, g_port[2].entries_reg, g_port[1].entries_reg, g_port[0].entries_reg
    })
);

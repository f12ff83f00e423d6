// Checker bound to every kn_cluster_req
`include "kn_defs.vh"

module kn_cluster_req_chk #(
    parameter DEPTH = 8
) (
    input                                    clk,
    input                                    rst_n,
    input [                 2*`KN_PORTS-1:0] rsv_count,
    input [                             1:0] rel_valid,
    input [                             3:0] rel_port,
    input [                             1:0] s_cache_valid,
    input [                             1:0] s_cache_ready,
    input [                2*`KN_LINE_W-1:0] s_cache_line,
    input                                    s_kmer_valid,
    input                                    s_kmer_ready,
    input [                  `KN_LINE_W-1:0] s_kmer_line,
    input [                  `KN_MTAG_W-1:0] s_kmer_tag,
    input                                    s_sample_valid,
    input                                    s_sample_ready,
    input [                  `KN_LINE_W-1:0] s_sample_line,
    input [                  `KN_MTAG_W-1:0] s_sample_tag,
    input [                   `KN_PORTS-1:0] m_port_valid,
    input [                   `KN_PORTS-1:0] m_port_ready,
    input [       `KN_PORTS*`KN_LINE_W-1:0] m_port_line,
    input [       `KN_PORTS*`KN_MTAG_W-1:0] m_port_tag,
    input [                             1:0] side_take,
    input [                             3:0] side_port,
    input [                   `KN_PORTS-1:0] head_take,
    input [`KN_PORTS*$clog2(DEPTH+1)-1:0] used,
    input [`KN_PORTS*$clog2(DEPTH+1)-1:0] entries
);

  localparam PORTS = `KN_PORTS;
  localparam COUNT_W = $clog2(DEPTH + 1);

  wire [`KN_LINE_W-1:0] cache_line0 = s_cache_line[0+:`KN_LINE_W];
  wire [`KN_LINE_W-1:0] cache_line1 = s_cache_line[`KN_LINE_W+:`KN_LINE_W];
  wire [1:0] cache_port0 = `KN_PORT_FOLD(cache_line0);
  wire [1:0] cache_port1 = `KN_PORT_FOLD(cache_line1);
  wire [1:0] cache_take = s_cache_valid & s_cache_ready;

  // Input handshakes hold their offers
  kn_hs_chk #(
      .WIDTH(`KN_LINE_W + `KN_MTAG_W)
  ) kmer_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_kmer_valid),
      .ready(s_kmer_ready),
      .data ({s_kmer_line, s_kmer_tag})
  );

  kn_hs_chk #(
      .WIDTH(`KN_LINE_W + `KN_MTAG_W)
  ) sample_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_sample_valid),
      .ready(s_sample_ready),
      .data ({s_sample_line, s_sample_tag})
  );

  // A cache read waits for a side read at most one cycle in two
  assert property (@(posedge clk) disable iff (!rst_n) s_cache_valid[0] && !s_cache_ready[0] |=>
                   !(s_cache_valid[0] && !s_cache_ready[0]))
  else $error("kn_cluster_req_chk: bank 0 read held back two cycles running");

  assert property (@(posedge clk) disable iff (!rst_n) s_cache_valid[1] && !s_cache_ready[1] |=>
                   !(s_cache_valid[1] && !s_cache_ready[1]))
  else $error("kn_cluster_req_chk: bank 1 read held back two cycles running");

  // At most two reads enter the queues a cycle
  assert property (@(posedge clk) disable iff (!rst_n) $countones({cache_take, side_take}) <= 2)
  else $error("kn_cluster_req_chk: more than two reads in one cycle");

  // Places of every port, counted here from the handshakes alone. A side
  // read counts as it leaves its input slice.
  reg [COUNT_W+1:0] reserved_reg[0:PORTS-1];
  reg [COUNT_W+1:0] entries_reg[0:PORTS-1];

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      wire [1:0] reserve = rsv_count[2*p+:2];
      wire [1:0] release_count = {1'b0, rel_valid[0] && rel_port[1:0] == p} +
          {1'b0, rel_valid[1] && rel_port[3:2] == p};
      wire [1:0] cache_in = {1'b0, cache_take[0] && cache_port0 == p} +
          {1'b0, cache_take[1] && cache_port1 == p};
      wire [1:0] side_in = {1'b0, side_take[0] && side_port[1:0] == p} +
          {1'b0, side_take[1] && side_port[3:2] == p};
      wire [COUNT_W-1:0] used_port = used[p*COUNT_W+:COUNT_W];
      wire [COUNT_W-1:0] entries_port = entries[p*COUNT_W+:COUNT_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          reserved_reg[p] <= '0;
          entries_reg[p]  <= '0;
        end else begin
          reserved_reg[p] <= reserved_reg[p] + reserve - cache_in - release_count;
          entries_reg[p]  <= entries_reg[p] + cache_in + side_in - head_take[p];
        end
      end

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
      else $error("kn_cluster_req_chk: port %0d holds %0d places and %0d more reserved", p,
                  used_port, reserve);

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

      // Every read leaves on the port its line folds to
      wire [`KN_LINE_W-1:0] out_line = m_port_line[p*`KN_LINE_W+:`KN_LINE_W];

      assert property (@(posedge clk) disable iff (!rst_n)
                       m_port_valid[p] |-> `KN_PORT_FOLD(out_line) == p)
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

endmodule

bind kn_cluster_req kn_cluster_req_chk #(
    .DEPTH(DEPTH)
) chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .rsv_count     (rsv_count),
    .rel_valid     (rel_valid),
    .rel_port      (rel_port),
    .s_cache_valid (s_cache_valid),
    .s_cache_ready (s_cache_ready),
    .s_cache_line  (s_cache_line),
    .s_kmer_valid  (s_kmer_valid),
    .s_kmer_ready  (s_kmer_ready),
    .s_kmer_line   (s_kmer_line),
    .s_kmer_tag    (s_kmer_tag),
    .s_sample_valid(s_sample_valid),
    .s_sample_ready(s_sample_ready),
    .s_sample_line (s_sample_line),
    .s_sample_tag  (s_sample_tag),
    .m_port_valid  (m_port_valid),
    .m_port_ready  (m_port_ready),
    .m_port_line   (m_port_line),
    .m_port_tag    (m_port_tag),
    .side_take     ({sample_valid && sample_go, kmer_valid && kmer_go}),
    .side_port     ({sample_port, kmer_port}),
    .head_take     (head_take),
    .used          (used_flat),
    .entries       ({g_port[3].entries_reg, g_port[2].entries_reg, g_port[1].entries_reg,
                     g_port[0].entries_reg})
);

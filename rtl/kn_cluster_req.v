// Line-read request path of a cluster: one queue per DRAM port, two reads a cycle
`include "kn_defs.vh"

// Path 0 and path 1 each put one read a cycle into the queue of its port: the
// read of cache bank 0 or 1, or a 12-mer or sample read. A cache read always
// lands in a place that kn_occ reserved when it picked the lookup, so it never
// waits for a queue. Each port counts its entries plus its reservations, and
// kn_occ's picks stop one place short of the depth. A 12-mer or sample read
// takes a path only while the count, with the picks that kn_occ reports a
// cycle late, leaves that last place free, and a cache bank gives its path to
// it at most one cycle in two. port_room tells from a register, for m = 0 to
// 7, whether the count plus m places stays within the depth less one. The 12-mer and sample reads enter through
// register slices, and every port leaves through one.
module kn_cluster_req #(
    parameter DEPTH = 8
) (
    input  wire                               clk,
    input  wire                               rst_n,
    // room per port, places kn_occ reserved, and places the banks give back
    output wire [              8*`KN_PORTS-1:0] port_room,
    input  wire [              2*`KN_PORTS-1:0] rsv_count,
    input  wire [                        1:0] rel_valid,
    input  wire [                      2*2-1:0] rel_port,
    // cache bank reads, path b for bank b
    input  wire [                        1:0] s_cache_valid,
    output wire [                        1:0] s_cache_ready,
    input  wire [           2*`KN_LINE_W-1:0] s_cache_line,
    input  wire [           2*`KN_MTAG_W-1:0] s_cache_tag,
    // 12-mer reads
    input  wire                               s_kmer_valid,
    output wire                               s_kmer_ready,
    input  wire [             `KN_LINE_W-1:0] s_kmer_line,
    input  wire [             `KN_MTAG_W-1:0] s_kmer_tag,
    // sample reads
    input  wire                               s_sample_valid,
    output wire                               s_sample_ready,
    input  wire [             `KN_LINE_W-1:0] s_sample_line,
    input  wire [             `KN_MTAG_W-1:0] s_sample_tag,
    // one stream per port
    output wire [              `KN_PORTS-1:0] m_port_valid,
    input  wire [              `KN_PORTS-1:0] m_port_ready,
    output wire [  `KN_PORTS*`KN_LINE_W-1:0] m_port_line,
    output wire [  `KN_PORTS*`KN_MTAG_W-1:0] m_port_tag,
    output wire                               busy
);

  localparam PORTS = `KN_PORTS;
  localparam REQ_W = `KN_LINE_W + `KN_MTAG_W;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam POINTER_W = $clog2(DEPTH);
  localparam SUM_W = COUNT_W + 2;
  localparam integer LAST_ENTRY = DEPTH - 1;
  localparam [POINTER_W-1:0] LAST = LAST_ENTRY[POINTER_W-1:0];

  function [POINTER_W-1:0] step_pointer;
    input [POINTER_W-1:0] pointer;
    begin
      step_pointer = (pointer == LAST) ? {POINTER_W{1'b0}} : pointer + 1'b1;
    end
  endfunction

  // Ports of the four sources
  wire [`KN_LINE_W-1:0] cache_line0 = s_cache_line[0+:`KN_LINE_W];
  wire [`KN_LINE_W-1:0] cache_line1 = s_cache_line[`KN_LINE_W+:`KN_LINE_W];
  wire [1:0] cache_port0 = `KN_PORT_FOLD(cache_line0);
  wire [1:0] cache_port1 = `KN_PORT_FOLD(cache_line1);

  // 12-mer and sample reads wait in register slices with their ports worked out
  wire kmer_valid;
  wire kmer_go;
  wire [1:0] kmer_port;
  wire [`KN_LINE_W-1:0] kmer_line;
  wire [`KN_MTAG_W-1:0] kmer_tag;
  wire sample_valid;
  wire sample_go;
  wire [1:0] sample_port;
  wire [`KN_LINE_W-1:0] sample_line;
  wire [`KN_MTAG_W-1:0] sample_tag;

  kn_skid #(
      .WIDTH(2 + REQ_W)
  ) u_kmer_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_kmer_valid),
      .s_ready(s_kmer_ready),
      .s_data ({`KN_PORT_FOLD(s_kmer_line), s_kmer_line, s_kmer_tag}),
      .m_valid(kmer_valid),
      .m_ready(kmer_go),
      .m_data ({kmer_port, kmer_line, kmer_tag})
  );

  kn_skid #(
      .WIDTH(2 + REQ_W)
  ) u_sample_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_sample_valid),
      .s_ready(s_sample_ready),
      .s_data ({`KN_PORT_FOLD(s_sample_line), s_sample_line, s_sample_tag}),
      .m_valid(sample_valid),
      .m_ready(sample_go),
      .m_data ({sample_port, sample_line, sample_tag})
  );

  // Room: bit m of a port says the count plus m places stays within the
  // depth less one. A side read may enter while the places reserved last
  // cycle, still on their way into the count, leave that last place free.
  localparam LEVELS = 8;
  reg [LEVELS*PORTS-1:0] room_reg;
  wire [PORTS-1:0] room_one;

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_room
      wire [LEVELS-1:0] room = room_reg[p*LEVELS+:LEVELS];
      assign room_one[p] = room[{1'b0, rsv_count[2*p+:2]}];
    end
  endgenerate

  // Side reads: 12-mer and sample, in turn when both wait. Whether a side
  // read takes a path does not depend on the turn, which only says which of
  // the two goes, so the banks' readies stay short.
  reg side_turn_reg;
  reg [1:0] path_turn_reg;

  // Two side reads never share a port in one cycle, because kn_occ may have
  // picked up to the last place but one in that cycle.
  wire kmer_ok = kmer_valid && room_one[kmer_port];
  wire sample_ok = sample_valid && room_one[sample_port];
  wire pair_ok = kmer_ok && sample_ok && (kmer_port != sample_port);
  wire any_ok = kmer_ok || sample_ok;

  // A path is open to a side read while its bank has no read or it is the side's turn
  wire [1:0] open = ~s_cache_valid | path_turn_reg;
  wire [1:0] side_path;
  assign side_path[0] = open[0] && any_ok;
  assign side_path[1] = open[1] && (open[0] ? pair_ok : any_ok);

  wire two_go = side_path[0] && side_path[1];
  wire one_go = side_path[0] ^ side_path[1];
  wire kmer_first = !side_turn_reg;
  wire one_is_kmer = kmer_ok && (!sample_ok || kmer_first);

  assign kmer_go = two_go || (one_go && one_is_kmer);
  assign sample_go = two_go || (one_go && !one_is_kmer);
  assign s_cache_ready = ~side_path;

  wire side_waiting = (kmer_ok && !kmer_go) || (sample_ok && !sample_go);

  always @(posedge clk) begin
    if (!rst_n) begin
      side_turn_reg <= 1'b0;
      path_turn_reg <= 2'b00;
    end else begin
      if (kmer_first ? (kmer_go && sample_valid) : (sample_go && kmer_valid))
        side_turn_reg <= !side_turn_reg;
      if (s_cache_valid[0]) path_turn_reg[0] <= side_path[0] ? 1'b0 : side_waiting;
      if (s_cache_valid[1]) path_turn_reg[1] <= side_path[1] ? 1'b0 : side_waiting;
    end
  end

  // The read on each path and its port: with two side reads the one whose
  // turn it is takes path 0
  wire path0_kmer = two_go ? kmer_first : one_is_kmer;
  wire path1_kmer = two_go ? !kmer_first : one_is_kmer;

  wire [1:0] path_push;
  wire [REQ_W-1:0] path_data[0:1];
  wire [1:0] path_port[0:1];

  assign path_push[0] = s_cache_valid[0] || side_path[0];
  assign path_push[1] = s_cache_valid[1] || side_path[1];
  assign path_data[0] = !side_path[0] ? {cache_line0, s_cache_tag[0+:`KN_MTAG_W]} :
      path0_kmer ? {kmer_line, kmer_tag} : {sample_line, sample_tag};
  assign path_data[1] = !side_path[1] ? {cache_line1, s_cache_tag[`KN_MTAG_W+:`KN_MTAG_W]} :
      path1_kmer ? {kmer_line, kmer_tag} : {sample_line, sample_tag};
  assign path_port[0] = !side_path[0] ? cache_port0 : path0_kmer ? kmer_port : sample_port;
  assign path_port[1] = !side_path[1] ? cache_port1 : path1_kmer ? kmer_port : sample_port;

  // Each path's read is written into its queue a cycle later, from a
  // register, so the port compare never reaches the entry enables in the
  // cycle of the handshake. Its place is counted from the handshake on.
  reg [1:0] write_valid_reg;
  reg [1:0] write_port_reg[0:1];
  reg [REQ_W-1:0] write_data_reg[0:1];

  always @(posedge clk) begin
    if (!rst_n) write_valid_reg <= 2'b00;
    else write_valid_reg <= path_push;
  end

  always @(posedge clk) begin
    if (path_push[0]) begin
      write_port_reg[0] <= path_port[0];
      write_data_reg[0] <= path_data[0];
    end
    if (path_push[1]) begin
      write_port_reg[1] <= path_port[1];
      write_data_reg[1] <= path_data[1];
    end
  end

  // Port queues
  wire [PORTS-1:0] head_valid;
  wire [PORTS-1:0] head_take;
  wire [PORTS*REQ_W-1:0] head_data;
  wire [PORTS-1:0] out_valid;
  wire [PORTS*COUNT_W-1:0] used_flat;

  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      reg [REQ_W-1:0] entry_reg[0:DEPTH-1];
      reg [POINTER_W-1:0] write_reg;
      reg [POINTER_W-1:0] read_reg;
      reg [COUNT_W-1:0] entries_reg;
      reg [COUNT_W-1:0] used_reg;

      wire push0 = write_valid_reg[0] && (write_port_reg[0] == p);
      wire push1 = write_valid_reg[1] && (write_port_reg[1] == p);
      wire release0 = rel_valid[0] && (rel_port[1:0] == p);
      wire release1 = rel_valid[1] && (rel_port[3:2] == p);
      wire pop = head_take[p];
      wire [POINTER_W-1:0] second_write = push0 ? step_pointer(write_reg) : write_reg;

      // Places: entries plus reservations. At most one side read a cycle
      // enters a port, and it decides late, so the count and the room are
      // worked out without it and with it, and it picks one.
      wire side_here = (kmer_go && (kmer_port == p)) || (sample_go && (sample_port == p));
      wire [SUM_W-1:0] base_next = {2'b00, used_reg} + {{(SUM_W - 2) {1'b0}}, rsv_count[2*p+:2]} -
          {{(SUM_W - 1) {1'b0}}, release0} - {{(SUM_W - 1) {1'b0}}, release1} -
          {{(SUM_W - 1) {1'b0}}, pop};
      wire [COUNT_W-1:0] used_next = base_next[COUNT_W-1:0] + {{(COUNT_W - 1) {1'b0}}, side_here};
      wire [LEVELS-1:0] room_next;
      genvar level;
      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        wire room_alone = {{(32 - SUM_W) {1'b0}}, base_next} + level + 1 <= DEPTH;
        wire room_side = {{(32 - SUM_W) {1'b0}}, base_next} + level + 2 <= DEPTH;
        assign room_next[level] = side_here ? room_side : room_alone;
      end

      wire [COUNT_W-1:0] entries_next = entries_reg + {{(COUNT_W - 1) {1'b0}}, push0} +
          {{(COUNT_W - 1) {1'b0}}, push1} - {{(COUNT_W - 1) {1'b0}}, pop};


      always @(posedge clk) begin
        if (!rst_n) begin
          write_reg    <= {POINTER_W{1'b0}};
          read_reg     <= {POINTER_W{1'b0}};
          entries_reg  <= {COUNT_W{1'b0}};
          used_reg     <= {COUNT_W{1'b0}};
          room_reg[p*LEVELS+:LEVELS] <= {LEVELS{1'b0}};
        end else begin
          if (push0 || push1) write_reg <= (push0 && push1) ? step_pointer(second_write) :
              step_pointer(write_reg);
          if (pop) read_reg <= step_pointer(read_reg);
          entries_reg <= entries_next;
          used_reg <= used_next;
          room_reg[p*LEVELS+:LEVELS] <= room_next;
        end
      end

      always @(posedge clk) begin
        if (push0) entry_reg[write_reg] <= write_data_reg[0];
        if (push1) entry_reg[second_write] <= write_data_reg[1];
      end

      assign head_valid[p] = entries_reg != {COUNT_W{1'b0}};
      assign head_data[p*REQ_W+:REQ_W] = entry_reg[read_reg];
      assign used_flat[p*COUNT_W+:COUNT_W] = used_reg;

      wire out_ready;

      kn_skid #(
          .WIDTH(REQ_W)
      ) u_out (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(head_valid[p]),
          .s_ready(out_ready),
          .s_data (head_data[p*REQ_W+:REQ_W]),
          .m_valid(out_valid[p]),
          .m_ready(m_port_ready[p]),
          .m_data ({m_port_line[p*`KN_LINE_W+:`KN_LINE_W], m_port_tag[p*`KN_MTAG_W+:`KN_MTAG_W]})
      );

      assign head_take[p] = head_valid[p] && out_ready;
    end
  endgenerate

  assign port_room = room_reg;
  assign m_port_valid = out_valid;

  // Registered busy
  reg busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else
      busy_reg <= (|head_valid) || (|out_valid) || (|used_flat) || (|write_valid_reg) ||
          kmer_valid || sample_valid;
  end

  assign busy = busy_reg;

endmodule

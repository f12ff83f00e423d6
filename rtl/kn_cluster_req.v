// Line-read request path of a cluster: one queue per DRAM port, two reads a cycle
`include "kn_defs.vh"

// Path 0 and path 1 each put one read a cycle into the queue of its port: the
// read of cache bank 0 or 1, or a 12-mer or sample read. A cache read always
// lands in a place that kn_occ reserved when it picked the lookup. Each port
// counts its entries plus its reservations and opens to picks, from a
// register, only while the count leaves room for two cycles of picks below
// the last place. The 12-mer and sample reads arrive on one stream per port
// and source, each into a hold register of its own, so a read for a port that
// takes nothing waits alone while the others go on. While picks wait for a
// port, side reads enter it only as far as the port stays open, except for as
// many places as picks took there while side reads waited, so the two share it.
module kn_cluster_req #(
    parameter DEPTH = 20
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // picks allowed per port, places kn_occ picked, places the banks give back
    output wire [                  `KN_PORTS-1:0] port_open,
    input  wire [`KN_PICK_PLACES_W*`KN_PORTS-1:0] rsv_count,
    input  wire [                  `KN_PORTS-1:0] picks_waiting,
    input  wire [                            1:0] rel_valid,
    input  wire [                        2*2-1:0] rel_port,
    // cache bank reads, path b for bank b
    input  wire [                            1:0] s_cache_valid,
    output wire [                            1:0] s_cache_ready,
    input  wire [               2*`KN_LINE_W-1:0] s_cache_line,
    input  wire [               2*`KN_MTAG_W-1:0] s_cache_tag,
    // 12-mer reads, stream p for port p
    input  wire [                  `KN_PORTS-1:0] s_kmer_valid,
    output wire [                  `KN_PORTS-1:0] s_kmer_ready,
    input  wire [       `KN_PORTS*`KN_LINE_W-1:0] s_kmer_line,
    input  wire [       `KN_PORTS*`KN_MTAG_W-1:0] s_kmer_tag,
    // sample reads, stream p for port p
    input  wire [                  `KN_PORTS-1:0] s_sample_valid,
    output wire [                  `KN_PORTS-1:0] s_sample_ready,
    input  wire [       `KN_PORTS*`KN_LINE_W-1:0] s_sample_line,
    input  wire [       `KN_PORTS*`KN_MTAG_W-1:0] s_sample_tag,
    // one stream per port
    output wire [                  `KN_PORTS-1:0] m_port_valid,
    input  wire [                  `KN_PORTS-1:0] m_port_ready,
    output wire [       `KN_PORTS*`KN_LINE_W-1:0] m_port_line,
    output wire [       `KN_PORTS*`KN_MTAG_W-1:0] m_port_tag,
    output wire                                   busy
);

  localparam PORTS = `KN_PORTS;
  localparam PICK_W = `KN_PICK_PLACES_W;
  localparam PICK_PLACES = `KN_PICK_PLACES;
  localparam REQ_W = `KN_LINE_W + `KN_MTAG_W;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam POINTER_W = $clog2(DEPTH);
  localparam SUM_W = COUNT_W + 2;
  localparam LEVELS = 1 << PICK_W;
  localparam SIDES = 2 * PORTS;
  localparam CREDIT_MAX = 2 * PICK_PLACES;
  localparam CREDIT_W = $clog2(CREDIT_MAX + 1);
  localparam integer LAST_ENTRY = DEPTH - 1;
  localparam [POINTER_W-1:0] LAST = LAST_ENTRY[POINTER_W-1:0];

  function [POINTER_W-1:0] step_pointer;
    input [POINTER_W-1:0] pointer;
    begin
      step_pointer = (pointer == LAST) ? {POINTER_W{1'b0}} : pointer + 1'b1;
    end
  endfunction

  // Lowest request at or above the pointer mask, else the lowest of all
  function [PORTS-1:0] round_robin;
    input [PORTS-1:0] request;
    input [PORTS-1:0] mask;
    reg [PORTS-1:0] upper;
    begin
      upper = request & mask;
      if (upper != {PORTS{1'b0}}) round_robin = upper & (~upper + 1'b1);
      else round_robin = request & (~request + 1'b1);
    end
  endfunction

  function [1:0] port_index;
    input [PORTS-1:0] one_hot;
    integer bit_index;
    begin
      port_index = 2'd0;
      for (bit_index = 0; bit_index < PORTS; bit_index = bit_index + 1)
      if (one_hot[bit_index]) port_index = port_index | bit_index[1:0];
    end
  endfunction

  // Ports of the bank reads
  wire [`KN_LINE_W-1:0] cache_line0 = s_cache_line[0+:`KN_LINE_W];
  wire [`KN_LINE_W-1:0] cache_line1 = s_cache_line[`KN_LINE_W+:`KN_LINE_W];
  wire [1:0] cache_port0 = `KN_PORT_FOLD(cache_line0);
  wire [1:0] cache_port1 = `KN_PORT_FOLD(cache_line1);

  // Side hold registers, 12-mer reads in 0 to 3 and sample reads in 4 to 7.
  // Ready is a register that says the hold register is empty, so a stream
  // takes a read every other cycle at most.
  wire [SIDES-1:0] side_in_valid = {s_sample_valid, s_kmer_valid};
  wire [SIDES-1:0] side_go;
  reg [SIDES-1:0] hold_valid_reg;
  reg [SIDES-1:0] side_ready_reg;
  reg [REQ_W-1:0] hold_data_reg[0:SIDES-1];
  wire [SIDES-1:0] side_take = side_in_valid & side_ready_reg;
  wire [SIDES-1:0] hold_valid_next = (hold_valid_reg & ~side_go) | side_take;

  assign s_kmer_ready   = side_ready_reg[0+:PORTS];
  assign s_sample_ready = side_ready_reg[PORTS+:PORTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= {SIDES{1'b0}};
      side_ready_reg <= {SIDES{1'b0}};
    end else begin
      hold_valid_reg <= hold_valid_next;
      side_ready_reg <= ~hold_valid_next;
    end
  end

  wire [REQ_W-1:0] side_in_data[0:SIDES-1];
  integer side;

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_side_in
      assign side_in_data[p] = {
        s_kmer_line[p*`KN_LINE_W+:`KN_LINE_W], s_kmer_tag[p*`KN_MTAG_W+:`KN_MTAG_W]
      };
      assign side_in_data[PORTS+p] = {
        s_sample_line[p*`KN_LINE_W+:`KN_LINE_W], s_sample_tag[p*`KN_MTAG_W+:`KN_MTAG_W]
      };
    end
  endgenerate

  always @(posedge clk) begin
    for (side = 0; side < SIDES; side = side + 1)
    if (side_take[side]) hold_data_reg[side] <= side_in_data[side];
  end

  // Side room: bit r of a port says the count plus r places stays within
  // the depth less one. With r the places kn_occ picked last cycle, still on
  // their way into the count, a side read fits whatever this cycle's picks
  // take, because picks stop below the last place. Bit r of keep_open says
  // the port is still open after a side read. While the gate of a port is
  // set, picks wait for it and the side reads have no credit left, so a side
  // read goes only where it keeps the port open.
  reg [LEVELS*PORTS-1:0] room_reg;
  reg [LEVELS*PORTS-1:0] keep_open_reg;
  reg [PORTS-1:0] gate_reg;
  reg [PORTS-1:0] open_reg;
  wire [PORTS-1:0] side_room;
  wire [SIDES-1:0] side_ok;
  wire [PORTS-1:0] port_any;
  wire [PORTS-1:0] port_sample;

  // Per-port choice between the two sources, in turn when both wait
  reg [PORTS-1:0] source_turn_reg;

  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_room
      wire [LEVELS-1:0] room = room_reg[p*LEVELS+:LEVELS];
      wire [LEVELS-1:0] keep_open = keep_open_reg[p*LEVELS+:LEVELS];
      wire [PICK_W-1:0] level = rsv_count[PICK_W*p+:PICK_W];
      assign side_room[p] = room[level] && (!gate_reg[p] || keep_open[level]);
      assign side_ok[p] = hold_valid_reg[p] && side_room[p];
      assign side_ok[PORTS+p] = hold_valid_reg[PORTS+p] && side_room[p];
      assign port_any[p] = side_ok[p] || side_ok[PORTS+p];
      assign port_sample[p] = side_ok[PORTS+p] && (!side_ok[p] || source_turn_reg[p]);
    end
  endgenerate

  // How many side reads go depends only on how many ports have one, never
  // on the turns, so the banks' readies stay short
  wire any_ok = port_any != {PORTS{1'b0}};
  wire pair_ok = (port_any & (port_any - 1'b1)) != {PORTS{1'b0}};

  reg [1:0] path_turn_reg;
  wire [1:0] open = ~s_cache_valid | path_turn_reg;
  wire [1:0] side_path;
  assign side_path[0] = open[0] && any_ok;
  assign side_path[1] = open[1] && (open[0] ? pair_ok : any_ok);

  wire two_go = side_path[0] && side_path[1];
  wire one_go = side_path[0] ^ side_path[1];
  assign s_cache_ready = ~side_path;

  // Ports of the side reads that go, round-robin from the pointer mask
  reg [PORTS-1:0] port_mask_reg;
  wire [PORTS-1:0] first_port = round_robin(port_any, port_mask_reg);
  wire [PORTS-1:0] second_port = round_robin(port_any & ~first_port, port_mask_reg);
  wire [PORTS-1:0] grant = two_go ? (first_port | second_port) :
      one_go ? first_port : {PORTS{1'b0}};
  wire [PORTS-1:0] last_grant = two_go ? second_port : first_port;
  wire [PORTS-1:0] mask_next = ~(last_grant | (last_grant - 1'b1));

  assign side_go = {grant & port_sample, grant & ~port_sample};

  wire side_waiting = (side_ok & ~side_go) != {SIDES{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      path_turn_reg   <= 2'b00;
      port_mask_reg   <= {PORTS{1'b1}};
      source_turn_reg <= {PORTS{1'b0}};
    end else begin
      if (s_cache_valid[0]) path_turn_reg[0] <= side_path[0] ? 1'b0 : side_waiting;
      if (s_cache_valid[1]) path_turn_reg[1] <= side_path[1] ? 1'b0 : side_waiting;
      if (one_go || two_go) port_mask_reg <= mask_next;
      source_turn_reg <= source_turn_reg ^ (grant & side_ok[0+:PORTS] & side_ok[PORTS+:PORTS]);
    end
  end

  // Side read of each port after the source choice, and the one on each
  // path: the first port in turn takes path 0 when both paths carry one
  wire [REQ_W-1:0] port_side_data[0:PORTS-1];
  reg [REQ_W-1:0] first_data;
  reg [REQ_W-1:0] second_data;
  integer q;

  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_side_data
      assign port_side_data[p] = port_sample[p] ? hold_data_reg[PORTS+p] : hold_data_reg[p];
    end
  endgenerate

  always @* begin
    first_data  = {REQ_W{1'b0}};
    second_data = {REQ_W{1'b0}};
    for (q = 0; q < PORTS; q = q + 1) begin
      first_data  = first_data | ({REQ_W{first_port[q]}} & port_side_data[q]);
      second_data = second_data | ({REQ_W{second_port[q]}} & port_side_data[q]);
    end
  end

  wire [1:0] first_index = port_index(first_port);
  wire [1:0] second_index = port_index(second_port);

  wire [1:0] path_push;
  wire [REQ_W-1:0] path_data[0:1];
  wire [1:0] path_port[0:1];

  assign path_push[0] = s_cache_valid[0] || side_path[0];
  assign path_push[1] = s_cache_valid[1] || side_path[1];
  assign path_data[0] = side_path[0] ? first_data : {cache_line0, s_cache_tag[0+:`KN_MTAG_W]};
  assign path_data[1] = !side_path[1] ? {cache_line1, s_cache_tag[`KN_MTAG_W+:`KN_MTAG_W]} :
      two_go ? second_data : first_data;
  assign path_port[0] = side_path[0] ? first_index : cache_port0;
  assign path_port[1] = !side_path[1] ? cache_port1 : two_go ? second_index : first_index;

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
      // enters a port, and it is decided late, so the count, the room and
      // the open bit are worked out without it and with it.
      wire side_here = grant[p];
      wire [SUM_W-1:0] base_next = {2'b00, used_reg} +
          {{(SUM_W - PICK_W) {1'b0}}, rsv_count[PICK_W*p+:PICK_W]} -
          {{(SUM_W - 1) {1'b0}}, release0} - {{(SUM_W - 1) {1'b0}}, release1} -
          {{(SUM_W - 1) {1'b0}}, pop};
      wire [COUNT_W-1:0] used_next = base_next[COUNT_W-1:0] + {{(COUNT_W - 1) {1'b0}}, side_here};
      wire [31:0] base_wide = {{(32 - SUM_W) {1'b0}}, base_next};
      wire [LEVELS-1:0] room_next;
      wire [LEVELS-1:0] keep_open_next;
      genvar level;
      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        wire room_alone = base_wide + level + 1 <= DEPTH;
        wire room_side = base_wide + level + 2 <= DEPTH;
        wire keep_alone = base_wide + level + 2 * PICK_PLACES + 2 <= DEPTH;
        wire keep_side = base_wide + level + 2 * PICK_PLACES + 3 <= DEPTH;
        assign room_next[level] = side_here ? room_side : room_alone;
        assign keep_open_next[level] = side_here ? keep_side : keep_alone;
      end

      // Credit: the places picks took while a side read waited or was
      // offered, which side reads may then take while picks wait again.
      // Picks taken with no side read about earn nothing, or a burst of side
      // reads could later pass picks that wait. Picks waiting are held until
      // the port opens.
      reg [CREDIT_W-1:0] credit_reg;
      reg wait_reg;
      wire side_about = hold_valid_reg[p] || hold_valid_reg[PORTS+p] || s_kmer_valid[p] ||
          s_sample_valid[p];
      wire [CREDIT_W:0] credit_sum = {1'b0, credit_reg} +
          {{(CREDIT_W + 1 - PICK_W) {1'b0}}, rsv_count[PICK_W*p+:PICK_W] & {PICK_W{side_about}}};
      wire [CREDIT_W-1:0] credit_full = (credit_sum > CREDIT_MAX) ? CREDIT_MAX[CREDIT_W-1:0] :
          credit_sum[CREDIT_W-1:0];
      wire credit_zero = credit_full == {CREDIT_W{1'b0}};
      wire [CREDIT_W-1:0] credit_next = (side_here && !credit_zero) ?
          credit_full - 1'b1 : credit_full;
      wire wait_next = !open_reg[p] && (wait_reg || picks_waiting[p]);
      wire gate_next = wait_next && (credit_zero || (side_here && credit_full == 1));

      // Open for the next cycle: two cycles of picks, this one's still to
      // be reported, fit below the last place
      wire open_alone = base_wide + 2 * PICK_PLACES + 1 <= DEPTH;
      wire open_side = base_wide + 2 * PICK_PLACES + 2 <= DEPTH;
      wire open_next = side_here ? open_side : open_alone;

      wire [COUNT_W-1:0] entries_next = entries_reg + {{(COUNT_W - 1) {1'b0}}, push0} +
          {{(COUNT_W - 1) {1'b0}}, push1} - {{(COUNT_W - 1) {1'b0}}, pop};

      always @(posedge clk) begin
        if (!rst_n) begin
          write_reg                       <= {POINTER_W{1'b0}};
          read_reg                        <= {POINTER_W{1'b0}};
          entries_reg                     <= {COUNT_W{1'b0}};
          used_reg                        <= {COUNT_W{1'b0}};
          room_reg[p*LEVELS+:LEVELS]      <= {LEVELS{1'b0}};
          keep_open_reg[p*LEVELS+:LEVELS] <= {LEVELS{1'b0}};
          open_reg[p]                     <= 1'b0;
          credit_reg                      <= {CREDIT_W{1'b0}};
          wait_reg                        <= 1'b0;
          gate_reg[p]                     <= 1'b0;
        end else begin
          if (push0 || push1)
            write_reg <= (push0 && push1) ? step_pointer(second_write) : step_pointer(write_reg);
          if (pop) read_reg <= step_pointer(read_reg);
          entries_reg                     <= entries_next;
          used_reg                        <= used_next;
          room_reg[p*LEVELS+:LEVELS]      <= room_next;
          keep_open_reg[p*LEVELS+:LEVELS] <= keep_open_next;
          open_reg[p]                     <= open_next;
          credit_reg                      <= credit_next;
          wait_reg                        <= wait_next;
          gate_reg[p]                     <= gate_next;
        end
      end

      always @(posedge clk) begin
        if (push0) entry_reg[write_reg] <= write_data_reg[0];
        if (push1) entry_reg[second_write] <= write_data_reg[1];
      end

      assign head_valid[p] = entries_reg != {COUNT_W{1'b0}};
      // Head read as an AND-OR select over the entries, so that a depth
      // that is not a power of two leaves no index past the last entry and
      // the read is defined in every state
      reg [REQ_W-1:0] head_select;
      integer entry;

      always @* begin
        head_select = {REQ_W{1'b0}};
        for (entry = 0; entry < DEPTH; entry = entry + 1) begin
          head_select = head_select |
              ({REQ_W{read_reg == entry[POINTER_W-1:0]}} & entry_reg[entry]);
        end
      end

      assign head_data[p*REQ_W+:REQ_W] = head_select;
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

  assign port_open = open_reg;
  assign m_port_valid = out_valid;

  // Registered busy
  reg busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else
      busy_reg <= (|head_valid) || (|out_valid) || (|used_flat) || (|write_valid_reg) ||
          (|hold_valid_reg);
  end

  assign busy = busy_reg;

endmodule

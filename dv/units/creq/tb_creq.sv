// kn_cluster_req testbench: pick-time reservations, two cache banks, 12-mer and sample sources, port sinks
`include "kn_defs.vh"

module tb_creq;

  localparam PORTS = 4;
  localparam DEPTH = 20;
  localparam PICK_W = `KN_PICK_PLACES_W;
  localparam LINE_W = `KN_LINE_W;
  localparam TAG_W = `KN_MTAG_W;
  localparam SOURCES = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT
  wire [PORTS-1:0] port_open;
  logic [PICK_W*PORTS-1:0] rsv_count;
  logic [PORTS-1:0] picks_waiting;
  logic [1:0] rel_valid;
  logic [3:0] rel_port;
  logic [1:0] s_cache_valid;
  logic [1:0] s_cache_ready;
  logic [2*LINE_W-1:0] s_cache_line;
  logic [2*TAG_W-1:0] s_cache_tag;
  logic [PORTS-1:0] s_kmer_valid;
  logic [PORTS-1:0] s_kmer_ready;
  logic [PORTS*LINE_W-1:0] s_kmer_line;
  logic [PORTS*TAG_W-1:0] s_kmer_tag;
  logic [PORTS-1:0] s_sample_valid;
  logic [PORTS-1:0] s_sample_ready;
  logic [PORTS*LINE_W-1:0] s_sample_line;
  logic [PORTS*TAG_W-1:0] s_sample_tag;
  logic [PORTS-1:0] m_port_valid;
  logic [PORTS-1:0] m_port_ready;
  logic [PORTS*LINE_W-1:0] m_port_line;
  logic [PORTS*TAG_W-1:0] m_port_tag;
  logic busy;

  kn_cluster_req #(
      .DEPTH(DEPTH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_open     (port_open),
      .rsv_count     (rsv_count),
      .picks_waiting (picks_waiting),
      .rel_valid     (rel_valid),
      .rel_port      (rel_port),
      .s_cache_valid (s_cache_valid),
      .s_cache_ready (s_cache_ready),
      .s_cache_line  (s_cache_line),
      .s_cache_tag   (s_cache_tag),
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
      .busy          (busy)
  );

  // Knobs, set per test
  int lookup_percent = 60;
  int two_place_percent = 30;
  int aged_percent = 10;
  int hit_percent = 30;
  int side_percent = 20;
  int ready_percent[PORTS] = '{80, 80, 80, 80};
  int delay_max = 6;
  bit offering = 1'b0;
  bit side_when_open = 1'b0;

  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    if (errors < 20) $display("tb_creq: cycle %0d: %s", cycle, message);
  endtask

  function automatic logic [1:0] fold(input logic [LINE_W-1:0] line);
    logic [1:0] value = 2'd0;
    for (int i = 0; i < LINE_W / 2; i++) value ^= line[2*i+:2];
    return value;
  endfunction

  // A random line of a chosen port: flip the low pair until the fold matches
  function automatic logic [LINE_W-1:0] line_of(input logic [1:0] port);
    logic [LINE_W-1:0] line = {$urandom(), $urandom()};
    line[1:0] = line[1:0] ^ fold(line) ^ port;
    return line;
  endfunction

  // Every bank lookup aims at target_port while it is set, and side reads
  // are offered on that port's streams only
  int target_port = -1;

  // Otherwise bank lookups aim at the ports of bank_ports and side reads are
  // offered on the streams of side_ports
  logic [PORTS-1:0] bank_ports = '1;
  logic [PORTS-1:0] side_ports = '1;

  function automatic logic [1:0] pick_port();
    logic [1:0] port;
    if (target_port >= 0) return 2'(target_port);
    do port = 2'($urandom_range(PORTS - 1)); while (!bank_ports[port]);
    return port;
  endfunction

  // Cycles a 12-mer or sample read waits from its offer to its take, per
  // source and stream
  longint side_since[2][PORTS];
  longint side_wait_max = 0;
  longint side_waits = 0;
  longint side_taken_on[PORTS];

  function automatic void side_taken(input int side, input int port);
    longint waited = cycle - side_since[side][port];
    side_waits++;
    side_taken_on[port]++;
    if (waited > side_wait_max) side_wait_max = waited;
  endfunction

  // Expected reads, per source and port in order; the tag names the source
  typedef struct packed {
    logic [LINE_W-1:0] line;
    logic [TAG_W-1:0]  tag;
  } read_t;

  read_t expected[SOURCES][PORTS][$];
  logic [TAG_W-3:0] sequence_number[SOURCES];
  longint reads_in[SOURCES];
  longint reads_out[PORTS];

  function automatic read_t new_read(input int source, input logic [1:0] port);
    read_t read;
    read.line = line_of(port);
    read.tag  = {source[1:0], sequence_number[source]};
    sequence_number[source]++;
    return read;
  endfunction

  // Requesters modelled as kn_occ picks them: each cache bank and the aged
  // step slot pick one or two places on a port while it is open, so one
  // cycle's picks take up to KN_PICK_PLACES places of a port. Each place
  // then ends after a few cycles in its bank, either given back (a hit or a
  // merge) or as a read. The aged slot's places end in either bank.
  typedef struct {
    longint     due;
    bit         read;
    read_t      data;
    logic [1:0] port;
  } lookup_t;

  lookup_t in_flight[2][$];
  read_t   offered  [2][$];

  // A waiting requester gives up after a few cycles so that a held port
  // cannot stop the model
  localparam REQUESTERS = 3;
  logic [REQUESTERS-1:0] waiting;
  logic [1:0] waiting_port[REQUESTERS];
  int waiting_places[REQUESTERS];
  int waited[REQUESTERS];
  logic [REQUESTERS-1:0] picked;
  longint picks_total = 0;
  int pick_places_max = 0;

  always_comb begin
    for (int requester = 0; requester < REQUESTERS; requester++)
    picked[requester] = waiting[requester] && port_open[waiting_port[requester]];
  end

  function automatic int requester_percent(input int requester);
    return requester == 2 ? aged_percent : lookup_percent;
  endfunction

  // Picks waiting, registered as kn_occ reports them: a requester waited for
  // a closed port
  always @(posedge clk) begin : waits
    if (!rst_n) picks_waiting <= '0;
    else begin
      automatic logic [PORTS-1:0] closed_wait = '0;
      for (int requester = 0; requester < REQUESTERS; requester++)
      if (waiting[requester] && !port_open[waiting_port[requester]])
        closed_wait[waiting_port[requester]] = 1'b1;
      picks_waiting <= closed_wait;
    end
  end

  always @(posedge clk) begin : banks
    if (!rst_n) begin
      waiting <= '0;
      rel_valid <= '0;
      s_cache_valid <= '0;
      rsv_count <= '0;
    end else begin
      automatic int count[PORTS] = '{0, 0, 0, 0};
      for (int requester = 0; requester < REQUESTERS; requester++) begin
        if (picked[requester]) begin
          count[waiting_port[requester]] += waiting_places[requester];
          picks_total++;
          for (int place = 0; place < waiting_places[requester]; place++) begin
            automatic lookup_t lookup;
            automatic int bank = requester < 2 ? requester : $urandom_range(1);
            lookup.due  = cycle + 1 + $urandom_range(delay_max);
            lookup.read = $urandom_range(99) >= hit_percent;
            lookup.port = waiting_port[requester];
            lookup.data = new_read(bank, waiting_port[requester]);
            in_flight[bank].push_back(lookup);
          end
        end

        // Next request
        if (!waiting[requester] || picked[requester] || waited[requester] >= 4) begin
          waiting[requester] <= offering && $urandom_range(99) < requester_percent(requester);
          waiting_port[requester] <= pick_port();
          waiting_places[requester] = $urandom_range(99) < two_place_percent ? 2 : 1;
          waited[requester] = 0;
        end else waited[requester]++;
      end
      for (int port = 0; port < PORTS; port++) begin
        rsv_count[PICK_W*port+:PICK_W] <= PICK_W'(count[port]);
        if (count[port] > pick_places_max) pick_places_max = count[port];
      end

      for (int bank = 0; bank < 2; bank++) begin
        lookup_t lookup;

        // Read taken
        if (s_cache_valid[bank] && s_cache_ready[bank]) begin
          automatic read_t read = offered[bank].pop_front();
          expected[bank][fold(read.line)].push_back(read);
          reads_in[bank]++;
        end

        // Oldest place ends: a release, or its read joins the bank's read queue
        rel_valid[bank] <= 1'b0;
        if (in_flight[bank].size() > 0 && in_flight[bank][0].due <= cycle) begin
          lookup = in_flight[bank].pop_front();
          if (lookup.read) offered[bank].push_back(lookup.data);
          else begin
            rel_valid[bank] <= 1'b1;
            rel_port[bank*2+:2] <= lookup.port;
          end
        end

        s_cache_valid[bank] <= offered[bank].size() > 0;
        if (offered[bank].size() > 0) begin
          s_cache_line[bank*LINE_W+:LINE_W] <= offered[bank][0].line;
          s_cache_tag[bank*TAG_W+:TAG_W] <= offered[bank][0].tag;
        end
      end
    end
  end

  // 12-mer and sample sources, one stream per port each, every stream
  // holding its offer until taken
  function automatic bit side_offer(input int port);
    if (!offering) return 1'b0;
    if (target_port >= 0 && port != target_port) return 1'b0;
    if (!side_ports[port]) return 1'b0;
    if (side_when_open && !port_open[port]) return 1'b0;
    return $urandom_range(99) < side_percent;
  endfunction

  always @(posedge clk) begin : sides
    read_t read;
    if (!rst_n) begin
      s_kmer_valid   <= '0;
      s_sample_valid <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (s_kmer_valid[port] && s_kmer_ready[port]) begin
          expected[2][port].push_back(
              {s_kmer_line[port*LINE_W+:LINE_W], s_kmer_tag[port*TAG_W+:TAG_W]});
          reads_in[2]++;
          side_taken(0, port);
        end
        if (s_sample_valid[port] && s_sample_ready[port]) begin
          expected[3][port].push_back(
              {s_sample_line[port*LINE_W+:LINE_W], s_sample_tag[port*TAG_W+:TAG_W]});
          reads_in[3]++;
          side_taken(1, port);
        end
        if (!s_kmer_valid[port] || s_kmer_ready[port]) begin
          s_kmer_valid[port] <= 1'b0;
          if (side_offer(port)) begin
            read = new_read(2, 2'(port));
            s_kmer_valid[port] <= 1'b1;
            s_kmer_line[port*LINE_W+:LINE_W] <= read.line;
            s_kmer_tag[port*TAG_W+:TAG_W] <= read.tag;
            side_since[0][port] = cycle + 1;
          end
        end
        if (!s_sample_valid[port] || s_sample_ready[port]) begin
          s_sample_valid[port] <= 1'b0;
          if (side_offer(port)) begin
            read = new_read(3, 2'(port));
            s_sample_valid[port] <= 1'b1;
            s_sample_line[port*LINE_W+:LINE_W] <= read.line;
            s_sample_tag[port*TAG_W+:TAG_W] <= read.tag;
            side_since[1][port] = cycle + 1;
          end
        end
      end
    end
  end

  // Places and entries of each port as the request path counts them
  int used_max[PORTS];
  longint full_cycles[PORTS];
  longint open_cycles[PORTS];

  always @(posedge clk) begin : counts
    if (rst_n) begin
      automatic
      int
      used[PORTS] = '{
          dut.g_port[0].used_reg,
          dut.g_port[1].used_reg,
          dut.g_port[2].used_reg,
          dut.g_port[3].used_reg
      };
      automatic
      int
      entries[PORTS] = '{
          dut.g_port[0].entries_reg,
          dut.g_port[1].entries_reg,
          dut.g_port[2].entries_reg,
          dut.g_port[3].entries_reg
      };
      for (int port = 0; port < PORTS; port++) begin
        if (used[port] > used_max[port]) used_max[port] = used[port];
        if (used[port] == DEPTH) full_cycles[port]++;
        if (port_open[port]) open_cycles[port]++;
        if (used[port] > DEPTH || entries[port] > DEPTH)
          fail($sformatf(
               "port %0d counts %0d places and %0d entries", port, used[port], entries[port]));
      end
    end
  end

  // Each path's bank reads: cycles offered and taken, and the longest run of
  // cycles a bank read was held back. Side reads per path are read from the
  // request path's own choice.
  longint bank_offered[2];
  longint bank_taken[2];
  longint side_on_path[2];
  int bank_held[2];
  int bank_wait_max[2];

  always @(posedge clk) begin : paths
    if (rst_n) begin
      for (int path = 0; path < 2; path++) begin
        if (s_cache_valid[path]) bank_offered[path]++;
        if (s_cache_valid[path] && s_cache_ready[path]) bank_taken[path]++;
        if (dut.side_path[path]) side_on_path[path]++;
        if (s_cache_valid[path] && !s_cache_ready[path]) begin
          bank_held[path]++;
          if (bank_held[path] > bank_wait_max[path]) bank_wait_max[path] = bank_held[path];
        end else bank_held[path] = 0;
      end
    end
  end

  // Longest waits in reads of the port, as the checker counts them
  int pick_wait_reads_max = 0;
  int side_wait_reads_max = 0;

  always @(posedge clk) begin : read_waits
    if (rst_n) begin
      automatic
      int
      pick_reads[PORTS] = '{
          dut.chk.g_port[0].pick_reads,
          dut.chk.g_port[1].pick_reads,
          dut.chk.g_port[2].pick_reads,
          dut.chk.g_port[3].pick_reads
      };
      automatic
      int
      side_reads[2*PORTS] = '{
          dut.chk.g_port[0].g_side_reads[0].reads,
          dut.chk.g_port[1].g_side_reads[0].reads,
          dut.chk.g_port[2].g_side_reads[0].reads,
          dut.chk.g_port[3].g_side_reads[0].reads,
          dut.chk.g_port[0].g_side_reads[1].reads,
          dut.chk.g_port[1].g_side_reads[1].reads,
          dut.chk.g_port[2].g_side_reads[1].reads,
          dut.chk.g_port[3].g_side_reads[1].reads
      };
      foreach (pick_reads[port])
      if (pick_reads[port] > pick_wait_reads_max) pick_wait_reads_max = pick_reads[port];
      foreach (side_reads[index])
      if (side_reads[index] > side_wait_reads_max) side_wait_reads_max = side_reads[index];
    end
  end

  // Port sinks and the scoreboard
  always @(posedge clk) begin : sinks
    if (!rst_n) m_port_ready <= '0;
    else begin
      for (int port = 0; port < PORTS; port++) begin
        if (m_port_valid[port] && m_port_ready[port]) begin
          automatic read_t read = {m_port_line[port*LINE_W+:LINE_W], m_port_tag[port*TAG_W+:TAG_W]};
          automatic int source = read.tag[TAG_W-1-:2];
          reads_out[port]++;
          if (fold(read.line) != port) fail($sformatf("line %h left on port %0d", read.line, port));
          if (expected[source][port].size() == 0)
            fail($sformatf("port %0d: read %h of source %0d not expected", port, read.tag, source));
          else if (expected[source][port][0] != read)
            fail($sformatf(
                 "port %0d: source %0d read %h, expected %h",
                 port,
                 source,
                 read.tag,
                 expected[source][port][0].tag
                 ));
          else void'(expected[source][port].pop_front());
        end
        m_port_ready[port] <= $urandom_range(99) < ready_percent[port];
      end
    end
  end

  function automatic longint total_in();
    longint total = 0;
    foreach (reads_in[source]) total += reads_in[source];
    return total;
  endfunction

  function automatic longint total_out();
    longint total = 0;
    foreach (reads_out[port]) total += reads_out[port];
    return total;
  endfunction

  // Stop offering, let every read leave, and check that every place came back
  task automatic drain();
    int waited = 0;
    offering = 1'b0;
    foreach (ready_percent[port]) ready_percent[port] = 100;
    while ((busy || waiting != '0 || in_flight[0].size() > 0 || in_flight[1].size() > 0 ||
            offered[0].size() > 0 || offered[1].size() > 0 || s_kmer_valid != '0 ||
            s_sample_valid != '0) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    if (busy) fail("still busy after the drain");
    foreach (expected[source, port])
      if (expected[source][port].size() != 0)
        fail($sformatf(
             "%0d reads of source %0d never left port %0d",
             expected[source][port].size(),
             source,
             port
             ));
    if (total_in() != total_out())
      fail($sformatf("%0d reads in, %0d out", total_in(), total_out()));
    if (port_open != '1) fail("a port is not open after the drain");
  endtask

  task automatic test_random();
    offering = 1'b1;
    repeat (20000) @(posedge clk);
    $display(
        "tb_creq: random: most places of one cycle's picks on a port %0d, most places counted %0d %0d %0d %0d",
        pick_places_max, used_max[0], used_max[1], used_max[2], used_max[3]);
    drain();
  endtask

  // Two reads a cycle with every port ready
  task automatic test_rate();
    longint start_count;
    lookup_percent = 100;
    two_place_percent = 0;
    aged_percent = 0;
    hit_percent = 0;
    side_percent = 0;
    delay_max = 2;
    foreach (ready_percent[port]) ready_percent[port] = 100;
    offering = 1'b1;
    repeat (500) @(posedge clk);
    start_count = total_in();
    repeat (5000) @(posedge clk);
    $display("tb_creq: rate: %0.3f reads per cycle into the port queues",
             real'(total_in() - start_count) / 5000.0);
    if (total_in() - start_count < 7000) fail("below 1.4 reads per cycle");
    side_percent = 50;
    start_count  = total_in();
    repeat (5000) @(posedge clk);
    $display("tb_creq: rate: %0.3f reads per cycle with 12-mer and sample reads",
             real'(total_in() - start_count) / 5000.0);
    if (total_in() - start_count < 7000) fail("below 1.4 reads per cycle with side reads");
    drain();
  endtask

  // Places taken per port while both kinds wait for it: the places of the
  // picks while a side read is held for the port, and the side reads that
  // enter while a lookup waits for it
  longint shared_picks[PORTS];
  longint shared_sides[PORTS];

  always @(posedge clk) begin : shares
    if (rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        automatic bit side_held = dut.hold_valid_reg[port] || dut.hold_valid_reg[PORTS+port];
        automatic bit lookup_waiting = 1'b0;
        for (int requester = 0; requester < REQUESTERS; requester++)
        if (waiting[requester] && waiting_port[requester] == port) lookup_waiting = 1'b1;
        if (side_held) begin
          for (int requester = 0; requester < REQUESTERS; requester++)
          if (picked[requester] && waiting_port[requester] == port)
            shared_picks[port] += waiting_places[requester];
        end
        if (lookup_waiting && (dut.side_go[port] || dut.side_go[PORTS+port])) shared_sides[port]++;
      end
    end
  end

  // Credit of each port, worked out from the rule alone and compared with
  // the request path every cycle. Picks earn their places as credit only
  // while a side read for the port is held or offered, up to CREDIT_MAX.
  // Every side read that enters spends one while any is left. Picks waiting
  // are held until the port opens, and the gate closes in the cycle the
  // credit reaches zero while they wait. A side read that enters a gated
  // port must leave it open.
  localparam int CREDIT_MAX = 2 * `KN_PICK_PLACES;
  localparam int OPEN_LIMIT = DEPTH - 1 - 2 * `KN_PICK_PLACES;

  int credit_model[PORTS];
  bit wait_model[PORTS];
  bit gate_model[PORTS];
  bit held_model[2][PORTS];
  longint credit_unearned = 0;
  longint credit_capped = 0;
  longint credit_last_spent = 0;
  longint credit_entries = 0;
  longint gated_cycles = 0;
  longint gated_entries = 0;

  always @(posedge clk) begin : credit_reference
    if (!rst_n) begin
      foreach (credit_model[port]) begin
        credit_model[port] = 0;
        wait_model[port] = 1'b0;
        gate_model[port] = 1'b0;
        held_model[0][port] = 1'b0;
        held_model[1][port] = 1'b0;
      end
    end else begin
      automatic
      int
      credit[PORTS] = '{
          dut.g_port[0].credit_reg,
          dut.g_port[1].credit_reg,
          dut.g_port[2].credit_reg,
          dut.g_port[3].credit_reg
      };
      automatic
      int
      used[PORTS] = '{
          dut.g_port[0].used_reg,
          dut.g_port[1].used_reg,
          dut.g_port[2].used_reg,
          dut.g_port[3].used_reg
      };
      for (int port = 0; port < PORTS; port++) begin
        automatic int picked = rsv_count[PICK_W*port+:PICK_W];
        automatic bit side_about = held_model[0][port] || held_model[1][port] ||
            s_kmer_valid[port] || s_sample_valid[port];
        automatic bit enter = dut.side_go[port] || dut.side_go[PORTS+port];
        automatic int full = credit_model[port] + (side_about ? picked : 0);
        automatic bit wait_next = !port_open[port] && (wait_model[port] || picks_waiting[port]);
        automatic int credit_next;

        if ({held_model[1][port], held_model[0][port]} !=
            {dut.hold_valid_reg[PORTS+port], dut.hold_valid_reg[port]})
          fail($sformatf("port %0d: hold registers %b, the handshakes give %b", port,
                         {dut.hold_valid_reg[PORTS+port], dut.hold_valid_reg[port]},
                         {held_model[1][port], held_model[0][port]}));
        if (credit[port] != credit_model[port])
          fail($sformatf("port %0d: credit %0d, the rule gives %0d", port, credit[port],
                         credit_model[port]));
        if (dut.gate_reg[port] != gate_model[port])
          fail($sformatf("port %0d: gate %0d with credit %0d and picks %0s, the rule gives %0d",
                         port, dut.gate_reg[port], credit_model[port],
                         wait_model[port] ? "waiting" : "not waiting", gate_model[port]));
        if (enter && gate_model[port] && used[port] + picked + 1 > OPEN_LIMIT)
          fail($sformatf("port %0d: side read entered past waiting picks with no credit, %0d places",
                         port, used[port] + picked + 1));

        if (picked != 0 && !side_about) credit_unearned++;
        if (full > CREDIT_MAX) begin
          credit_capped++;
          full = CREDIT_MAX;
        end
        credit_next = (enter && full != 0) ? full - 1 : full;
        if (enter && full == 1 && wait_next) credit_last_spent++;
        if (enter && full != 0 && wait_next && used[port] + picked + 1 > OPEN_LIMIT)
          credit_entries++;
        if (gate_model[port]) gated_cycles++;
        if (gate_model[port] && enter) gated_entries++;

        credit_model[port] = credit_next;
        wait_model[port] = wait_next;
        gate_model[port] = wait_next && credit_next == 0;
        held_model[0][port] = (held_model[0][port] && !dut.side_go[port]) ||
            (s_kmer_valid[port] && s_kmer_ready[port]);
        held_model[1][port] = (held_model[1][port] && !dut.side_go[PORTS+port]) ||
            (s_sample_valid[port] && s_sample_ready[port]);
      end
    end
  end

  // Slow ports: queues fill and every source is held back. Where both kinds
  // wait for a port, each must take at least a third of its places.
  localparam int SHARED_MIN = 500;

  task automatic test_full();
    lookup_percent = 90;
    two_place_percent = 50;
    aged_percent = 50;
    hit_percent = 10;
    side_percent = 60;
    foreach (ready_percent[port]) ready_percent[port] = 15;
    offering = 1'b1;
    repeat (20000) @(posedge clk);
    $display("tb_creq: full: cycles at the depth per port %0d %0d %0d %0d", full_cycles[0],
             full_cycles[1], full_cycles[2], full_cycles[3]);
    if (full_cycles[0] + full_cycles[1] + full_cycles[2] + full_cycles[3] == 0)
      fail("no port queue reached its depth");
    $display("tb_creq: full: cache reads %0d, 12-mer and sample reads %0d",
             reads_in[0] + reads_in[1], reads_in[2] + reads_in[3]);
    for (int port = 0; port < PORTS; port++) begin
      longint shared = shared_picks[port] + shared_sides[port];
      $display("tb_creq: full: port %0d with both waiting: %0d places picked, %0d side reads",
               port, shared_picks[port], shared_sides[port]);
      if (shared < SHARED_MIN)
        fail($sformatf("port %0d: only %0d places taken while both kinds waited", port, shared));
      else if (3 * shared_picks[port] < shared || 3 * shared_sides[port] < shared)
        fail($sformatf(
             "port %0d: picks took %0d and side reads %0d of %0d places, one below a third",
             port,
             shared_picks[port],
             shared_sides[port],
             shared
             ));
    end
    drain();
  endtask

  // Port 0 refuses everything for a long stretch; the other ports go on,
  // the side streams of ports 1 to 3 among them. A bank lookup for port 0
  // gives up after five cycles, so each bank puts about 0.375 reads a cycle
  // into ports 1 to 3.
  task automatic test_hold();
    longint start_count[PORTS];
    longint start_side [PORTS];
    ready_percent = '{0, 100, 100, 100};
    lookup_percent = 100;
    hit_percent = 0;
    side_percent = 40;
    offering = 1'b1;
    repeat (500) @(posedge clk);
    foreach (start_count[port]) start_count[port] = reads_out[port];
    foreach (start_side[port]) start_side[port] = side_taken_on[port];
    repeat (10000) @(posedge clk);
    $display("tb_creq: hold: port reads per cycle %0.3f %0.3f %0.3f %0.3f",
             real'(reads_out[0] - start_count[0]) / 10000.0,
             real'(reads_out[1] - start_count[1]) / 10000.0,
             real'(reads_out[2] - start_count[2]) / 10000.0,
             real'(reads_out[3] - start_count[3]) / 10000.0);
    $display("tb_creq: hold: side reads taken per port %0d %0d %0d %0d",
             side_taken_on[0] - start_side[0], side_taken_on[1] - start_side[1],
             side_taken_on[2] - start_side[2], side_taken_on[3] - start_side[3]);
    if (reads_out[0] != start_count[0]) fail("port 0 sent reads while it was held");
    for (int port = 1; port < PORTS; port++) begin
      if (reads_out[port] - start_count[port] < 2000)
        fail($sformatf("port %0d sent below 0.2 reads per cycle while port 0 was held", port));
      if (side_taken_on[port] - start_side[port] < 1000)
        fail($sformatf("port %0d took below 0.1 side reads per cycle while port 0 was held", port));
    end
    drain();
  endtask

  // Both banks, the aged slot and both side sources aim at one port, which
  // takes a read every other cycle or so: picks keep its count near the
  // limit of the open bit, and a 12-mer or sample read still goes within
  // SIDE_WAIT_LIMIT cycles
  localparam int SIDE_WAIT_LIMIT = 64;
  localparam int SIDE_WAIT_READS = 4 * `KN_PICK_PLACES + 6;

  task automatic test_last_place();
    target_port = $urandom_range(PORTS - 1);
    ready_percent = '{100, 100, 100, 100};
    ready_percent[target_port] = 50;
    lookup_percent = 100;
    aged_percent = 50;
    hit_percent = 20;
    side_percent = 10;
    offering = 1'b1;
    repeat (20000) @(posedge clk);
    $display("tb_creq: last place on port %0d: %0d side reads, longest wait %0d cycles",
             target_port, side_waits, side_wait_max);
    if (side_waits < 1000) fail($sformatf("only %0d side reads", side_waits));
    if (reads_in[0] + reads_in[1] < 1000)
      fail($sformatf("only %0d bank reads", reads_in[0] + reads_in[1]));
    if (side_wait_max > SIDE_WAIT_LIMIT)
      fail($sformatf("a side read waited %0d cycles, over %0d", side_wait_max, SIDE_WAIT_LIMIT));
    drain();
    target_port = -1;
  endtask

  // Registered headroom: every requester aims at one slow port with two
  // places a pick, so one cycle's picks take up to KN_PICK_PLACES places,
  // and both side sources offer on its streams. In the first half the side
  // reads are light and the picks drive the count up to the open limit and
  // beyond with two cycles of picks; in the second they are heavy and fill
  // the queue to its depth. The queue must never overflow, and a side read
  // must still go within SIDE_WAIT_READS reads of the port. Picks wait for
  // the port all the time here, so a side read waits for the queue to drain
  // to the open limit, over 40 cycles at this rate, and the bound is counted
  // in the port's reads rather than in cycles.
  task automatic test_headroom();
    longint picks_first;
    target_port = $urandom_range(PORTS - 1);
    ready_percent = '{100, 100, 100, 100};
    ready_percent[target_port] = 30;
    lookup_percent = 100;
    aged_percent = 100;
    two_place_percent = 100;
    hit_percent = 10;
    side_percent = 5;
    offering = 1'b1;
    repeat (10000) @(posedge clk);
    picks_first = picks_total;
    $display(
        "tb_creq: headroom on port %0d, light side reads: %0d picks, most places of one cycle's picks %0d, most places counted %0d",
        target_port, picks_first, pick_places_max, used_max[target_port]);
    if (pick_places_max != `KN_PICK_PLACES)
      fail($sformatf("one cycle's picks took at most %0d places", pick_places_max));
    side_percent = 60;
    repeat (10000) @(posedge clk);
    $display(
        "tb_creq: headroom, heavy side reads: %0d picks, %0d side reads, %0d cycles at the depth, longest side wait %0d cycles, %0d reads of the port",
        picks_total - picks_first, side_waits, full_cycles[target_port], side_wait_max,
        side_wait_reads_max);
    if (used_max[target_port] != DEPTH)
      fail($sformatf(
           "port %0d reached %0d places, never the depth", target_port, used_max[target_port]));
    if (side_wait_reads_max > SIDE_WAIT_READS)
      fail(
          $sformatf(
          "a side read waited %0d reads of its port, over %0d", side_wait_reads_max, SIDE_WAIT_READS
          ));
    drain();
    target_port = -1;
  endtask

  // Steady bank reads on both paths against 12-mer and sample reads. A bank
  // read is held back at most one cycle in two, so it takes at least half of
  // the cycles it is offered in. With side reads on one port only one side
  // read goes a cycle, and it must still reach both paths. With side reads
  // on every port a side read waits for each path in every cycle, so each
  // path passes its turn at every bank read and the bank takes half of its
  // cycles. TURN_MARGIN allows for cycles in which no side read has room.
  localparam int TURN_CYCLES = 5000;
  localparam real TURN_MARGIN = 0.01;
  localparam real STEADY_SHARE = 0.9;

  task automatic turn_phase(input string name, input logic [PORTS-1:0] sides,
                            input logic [PORTS-1:0] banks, input bit every_port);
    longint offered_start[2];
    longint taken_start[2];
    longint side_start[2];
    longint offered;
    longint taken;
    longint side;
    real share;
    side_ports = sides;
    bank_ports = banks;
    offering   = 1'b1;
    repeat (500) @(posedge clk);
    for (int path = 0; path < 2; path++) begin
      offered_start[path] = bank_offered[path];
      taken_start[path] = bank_taken[path];
      side_start[path] = side_on_path[path];
      bank_wait_max[path] = 0;
    end
    repeat (TURN_CYCLES) @(posedge clk);

    for (int path = 0; path < 2; path++) begin
      offered = bank_offered[path] - offered_start[path];
      taken = bank_taken[path] - taken_start[path];
      side = side_on_path[path] - side_start[path];
      share = offered > 0 ? real'(taken) / real'(offered) : 0.0;
      $display(
          "tb_creq: turn, %s: path %0d bank reads offered %0d, taken %0d (%0.3f), side reads %0d, longest bank wait %0d",
          name, path, offered, taken, share, side, bank_wait_max[path]);
      if (real'(offered) < STEADY_SHARE * TURN_CYCLES)
        fail($sformatf(
             "bank %0d offered reads in only %0d of %0d cycles", path, offered, TURN_CYCLES));
      if (bank_wait_max[path] > 1)
        fail($sformatf("bank %0d read held back %0d cycles running", path, bank_wait_max[path]));
      if (2 * taken + 1 < offered)
        fail($sformatf("bank %0d took %0d of %0d cycles, below half", path, taken, offered));
      if (side == 0) fail($sformatf("no side read took path %0d", path));
      if (every_port && share > 0.5 + TURN_MARGIN)
        fail($sformatf(
             "bank %0d took %0.3f of its cycles, so path %0d kept its turn from waiting side reads",
             path,
             share,
             path
             ));
    end
  endtask

  task automatic test_turn();
    lookup_percent = 100;
    two_place_percent = 100;
    aged_percent = 0;
    hit_percent = 0;
    side_percent = 100;
    delay_max = 2;
    foreach (ready_percent[port]) ready_percent[port] = 100;

    // Bank reads kept off port 0 so that its queue drains at the side rate
    turn_phase("side reads on port 0", 4'b0001, 4'b1110, 1'b0);
    turn_phase("side reads on every port", 4'b1111, 4'b1111, 1'b1);
    drain();
    side_ports = '1;
    bank_ports = '1;
  endtask

  // One slow port, where picks alone, both kinds and side reads alone take
  // turns, so that credit is earned, held back, spent and capped while the
  // reference follows it. Credit passes its cap only when some is left from
  // the last wait, so in one stretch side reads are offered only while the
  // port is open and spend little of what the picks earn. A side read that
  // enters a gated port is rare, because the count must fall by two in a
  // cycle, so it is counted but not required.
  task automatic test_credit();
    target_port = $urandom_range(PORTS - 1);
    ready_percent = '{100, 100, 100, 100};
    ready_percent[target_port] = 25;
    two_place_percent = 50;
    aged_percent = 50;
    hit_percent = 10;
    offering = 1'b1;
    for (int round = 0; round < 6; round++) begin
      lookup_percent = 100;
      side_percent   = 0;
      repeat (1000) @(posedge clk);
      side_percent = round % 2 == 0 ? 60 : 15;
      repeat (2000) @(posedge clk);
      lookup_percent = 0;
      side_percent   = 100;
      repeat (300) @(posedge clk);
      lookup_percent = 100;
      side_when_open = 1'b1;
      repeat (500) @(posedge clk);
      side_when_open = 1'b0;
    end
    $display(
        "tb_creq: credit on port %0d: picks with no side read about %0d, credit capped %0d, last credit spent while picks waited %0d, side reads on credit past waiting picks %0d, gated cycles %0d with %0d side reads",
        target_port, credit_unearned, credit_capped, credit_last_spent, credit_entries,
        gated_cycles, gated_entries);
    if (credit_unearned == 0 || credit_capped == 0 || credit_last_spent == 0 ||
        credit_entries == 0 || gated_cycles == 0)
      fail("a case of the credit rule was never reached");
    drain();
    target_port = -1;
  endtask

  initial begin
    foreach (sequence_number[source]) sequence_number[source] = $urandom();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
`ifdef TEST_RATE
    test_rate();
`elsif TEST_FULL
    test_full();
`elsif TEST_HOLD
    test_hold();
`elsif TEST_LAST_PLACE
    test_last_place();
`elsif TEST_HEADROOM
    test_headroom();
`elsif TEST_TURN
    test_turn();
`elsif TEST_CREDIT
    test_credit();
`else
    test_random();
`endif
    if (total_in() == 0) fail("no read taken");
    $display("tb_creq: longest waits in reads of the port: picks %0d, a side read %0d",
             pick_wait_reads_max, side_wait_reads_max);
    if (errors == 0)
      $display(
          "TEST PASSED: %0d reads, %0d %0d %0d %0d from banks, 12-mer and sample",
          total_in(),
          reads_in[0],
          reads_in[1],
          reads_in[2],
          reads_in[3]
      );
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("tb_creq failed");
    end
    $finish;
  end

  // Watchdog on simulated cycles
  initial begin
    #400000;
    $display("TEST FAILED: watchdog");
    $error("watchdog");
    $finish;
  end

endmodule

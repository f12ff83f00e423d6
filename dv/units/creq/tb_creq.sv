// kn_cluster_req testbench: pick-time reservations, two cache banks, 12-mer and sample sources, port sinks
`include "kn_defs.vh"

module tb_creq;

  localparam PORTS = 4;
  localparam DEPTH = 8;
  localparam LINE_W = `KN_LINE_W;
  localparam TAG_W = `KN_MTAG_W;
  localparam SOURCES = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT
  wire [8*PORTS-1:0] port_room;
  logic [2*PORTS-1:0] rsv_count;
  logic [1:0] rel_valid;
  logic [3:0] rel_port;
  logic [1:0] s_cache_valid;
  logic [1:0] s_cache_ready;
  logic [2*LINE_W-1:0] s_cache_line;
  logic [2*TAG_W-1:0] s_cache_tag;
  logic s_kmer_valid;
  logic s_kmer_ready;
  logic [LINE_W-1:0] s_kmer_line;
  logic [TAG_W-1:0] s_kmer_tag;
  logic s_sample_valid;
  logic s_sample_ready;
  logic [LINE_W-1:0] s_sample_line;
  logic [TAG_W-1:0] s_sample_tag;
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
      .port_room     (port_room),
      .rsv_count     (rsv_count),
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
  int hit_percent = 30;
  int side_percent = 20;
  int ready_percent[PORTS] = '{80, 80, 80, 80};
  int delay_max = 6;
  bit offering = 1'b0;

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

  // Every source aims at target_port while it is set
  int target_port = -1;

  function automatic logic [1:0] pick_port();
    if (target_port >= 0) return 2'(target_port);
    return 2'($urandom_range(PORTS - 1));
  endfunction

  // Cycles a 12-mer or sample read waits from its offer to its take
  longint side_since[2];
  longint side_wait_max = 0;
  longint side_waits = 0;

  function automatic void side_taken(input int side);
    longint waited = cycle - side_since[side];
    side_waits++;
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
    read.tag = {source[1:0], sequence_number[source]};
    sequence_number[source]++;
    return read;
  endfunction

  // Cache bank models. A lookup is picked as kn_occ picks it, reserving its
  // place, then after a few cycles either gives it back (a hit or a merge)
  // or offers its read.
  typedef struct {
    longint due;
    bit     read;
    read_t  data;
    logic [1:0] port;
  } lookup_t;

  lookup_t in_flight[2][$];
  read_t offered[2][$];

  // A waiting lookup is picked while the count, the places reported last
  // cycle and this cycle's earlier picks leave it a place short of the depth.
  // It gives up after a few cycles so that a held port cannot stop the bank
  // model. Bank 0 decides first in even cycles, bank 1 in odd ones.
  logic [1:0] waiting;
  logic [1:0] waiting_port[2];
  int waited[2];
  logic [1:0] picked;

  always_comb begin
    int places[PORTS];
    for (int port = 0; port < PORTS; port++) places[port] = int'(rsv_count[2*port+:2]);
    picked = '0;
    for (int turn = 0; turn < 2; turn++) begin
      automatic int bank = turn ^ int'(cycle[0]);
      automatic int port = waiting_port[bank];
      if (waiting[bank] && port_room[8*port+places[port]+1]) begin
        picked[bank] = 1'b1;
        places[port]++;
      end
    end
  end

  always @(posedge clk) begin : banks
    if (!rst_n) begin
      waiting <= '0;
      rel_valid <= '0;
      s_cache_valid <= '0;
      rsv_count <= '0;
    end else begin
      automatic logic [2*PORTS-1:0] count = '0;
      for (int bank = 0; bank < 2; bank++)
        if (picked[bank]) count[2*waiting_port[bank]+:2] += 2'd1;
      rsv_count <= count;
      for (int bank = 0; bank < 2; bank++) begin
        lookup_t lookup;

        // Read taken
        if (s_cache_valid[bank] && s_cache_ready[bank]) begin
          automatic read_t read = offered[bank].pop_front();
          expected[bank][fold(read.line)].push_back(read);
          reads_in[bank]++;
        end

        // Lookup picked, with its reservation
        if (picked[bank]) begin
          lookup.due = cycle + 1 + $urandom_range(delay_max);
          lookup.read = $urandom_range(99) >= hit_percent;
          lookup.port = waiting_port[bank];
          lookup.data = new_read(bank, waiting_port[bank]);
          in_flight[bank].push_back(lookup);
        end

        // Next lookup
        if (!waiting[bank] || picked[bank] || waited[bank] >= 4) begin
          waiting[bank] <= offering && $urandom_range(99) < lookup_percent;
          waiting_port[bank] <= pick_port();
          waited[bank] = 0;
        end else waited[bank]++;

        // Oldest lookup ends: a release, or its read joins the bank's read queue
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

  // 12-mer and sample sources, each holding its offer until taken
  always @(posedge clk) begin : sides
    read_t read;
    if (!rst_n) begin
      s_kmer_valid   <= 1'b0;
      s_sample_valid <= 1'b0;
    end else begin
      if (s_kmer_valid && s_kmer_ready) begin
        expected[2][fold(s_kmer_line)].push_back({s_kmer_line, s_kmer_tag});
        reads_in[2]++;
        side_taken(0);
      end
      if (s_sample_valid && s_sample_ready) begin
        expected[3][fold(s_sample_line)].push_back({s_sample_line, s_sample_tag});
        reads_in[3]++;
        side_taken(1);
      end
      if (!s_kmer_valid || s_kmer_ready) begin
        s_kmer_valid <= 1'b0;
        if (offering && $urandom_range(99) < side_percent) begin
          read = new_read(2, pick_port());
          s_kmer_valid <= 1'b1;
          s_kmer_line  <= read.line;
          s_kmer_tag   <= read.tag;
          side_since[0] = cycle + 1;
        end
      end
      if (!s_sample_valid || s_sample_ready) begin
        s_sample_valid <= 1'b0;
        if (offering && $urandom_range(99) < side_percent) begin
          read = new_read(3, pick_port());
          s_sample_valid <= 1'b1;
          s_sample_line  <= read.line;
          s_sample_tag   <= read.tag;
          side_since[1] = cycle + 1;
        end
      end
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
            fail($sformatf("port %0d: source %0d read %h, expected %h", port, source, read.tag,
                           expected[source][port][0].tag));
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
            offered[0].size() > 0 || offered[1].size() > 0 || s_kmer_valid || s_sample_valid) &&
           waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    if (busy) fail("still busy after the drain");
    foreach (expected[source, port])
      if (expected[source][port].size() != 0)
        fail($sformatf("%0d reads of source %0d never left port %0d",
                       expected[source][port].size(), source, port));
    if (total_in() != total_out()) fail($sformatf("%0d reads in, %0d out", total_in(), total_out()));
    if (port_room != '1) fail("a port holds places after the drain");
  endtask

  task automatic test_random();
    offering = 1'b1;
    repeat (20000) @(posedge clk);
    drain();
  endtask

  // Two reads a cycle with every port ready
  task automatic test_rate();
    longint start_count;
    lookup_percent = 100;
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
    start_count = total_in();
    repeat (5000) @(posedge clk);
    $display("tb_creq: rate: %0.3f reads per cycle with 12-mer and sample reads",
             real'(total_in() - start_count) / 5000.0);
    if (total_in() - start_count < 7000) fail("below 1.4 reads per cycle with side reads");
    drain();
  endtask

  // Slow ports: queues fill and every source is held back
  task automatic test_full();
    lookup_percent = 90;
    hit_percent = 10;
    side_percent = 60;
    foreach (ready_percent[port]) ready_percent[port] = 15;
    offering = 1'b1;
    repeat (20000) @(posedge clk);
    drain();
  endtask

  // Port 0 refuses everything for a long stretch; the other ports go on. A
  // bank lookup for port 0 gives up after five cycles, so each bank puts
  // about 0.375 reads a cycle into ports 1 to 3. A 12-mer or sample source
  // whose read is for port 0 waits, because its own stream is in order.
  task automatic test_hold();
    longint start_count[PORTS];
    ready_percent = '{0, 100, 100, 100};
    lookup_percent = 100;
    hit_percent = 0;
    side_percent = 40;
    offering = 1'b1;
    repeat (500) @(posedge clk);
    foreach (start_count[port]) start_count[port] = reads_out[port];
    repeat (10000) @(posedge clk);
    $display("tb_creq: hold: port reads per cycle %0.3f %0.3f %0.3f %0.3f",
             real'(reads_out[0] - start_count[0]) / 10000.0, real'(reads_out[1] - start_count[1]) / 10000.0,
             real'(reads_out[2] - start_count[2]) / 10000.0, real'(reads_out[3] - start_count[3]) / 10000.0);
    if (reads_out[0] != start_count[0]) fail("port 0 sent reads while it was held");
    for (int port = 1; port < PORTS; port++)
      if (reads_out[port] - start_count[port] < 2000)
        fail($sformatf("port %0d sent below 0.2 reads per cycle while port 0 was held", port));
    drain();
  endtask

  // Both banks and both side sources aim at one port, which takes a read
  // every other cycle or so: picks keep its count at the last place, and a
  // 12-mer or sample read still goes within SIDE_WAIT_LIMIT cycles
  task automatic test_last_place();
    localparam int SIDE_WAIT_LIMIT = 64;
    target_port = $urandom_range(PORTS - 1);
    ready_percent = '{100, 100, 100, 100};
    ready_percent[target_port] = 50;
    lookup_percent = 100;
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
`else
    test_random();
`endif
    if (total_in() == 0) fail("no read taken");
    if (errors == 0)
      $display("TEST PASSED: %0d reads, %0d %0d %0d %0d from banks, 12-mer and sample",
               total_in(), reads_in[0], reads_in[1], reads_in[2], reads_in[3]);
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

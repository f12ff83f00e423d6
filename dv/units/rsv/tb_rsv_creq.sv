// Places of the request path: a held port, same-cycle picks and releases, reset
`timescale 1ns / 1ps
`include "kn_defs.vh"

`ifndef RSV_CREQ_MODE
`define RSV_CREQ_MODE 0
`endif

module tb_rsv_creq;

  localparam int PORTS = 4;
  localparam int DEPTH = 20;
  localparam int PICK_W = `KN_PICK_PLACES_W;
  localparam int LEVELS = 1 << PICK_W;
  localparam int OPEN_LIMIT = DEPTH - 1 - 2 * `KN_PICK_PLACES;
  localparam int LINE_W = `KN_LINE_W;
  localparam int TAG_W = `KN_MTAG_W;
  localparam int HOLD_CYCLES = 5000;

  // A read for a free port leaves this soon at most, also while another port
  // is held
  localparam int WAIT_LIMIT = 50;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  wire  [       PORTS-1:0] port_open;
  logic [PICK_W*PORTS-1:0] rsv_count = '0;
  logic [             1:0] rel_valid = '0;
  logic [             3:0] rel_port = '0;
  logic [             1:0] s_cache_valid = '0;
  wire  [             1:0] s_cache_ready;
  logic [    2*LINE_W-1:0] s_cache_line = '0;
  logic [     2*TAG_W-1:0] s_cache_tag = '0;
  logic [       PORTS-1:0] s_kmer_valid = '0;
  wire  [       PORTS-1:0] s_kmer_ready;
  logic [PORTS*LINE_W-1:0] s_kmer_line = '0;
  logic [ PORTS*TAG_W-1:0] s_kmer_tag = '0;
  logic [       PORTS-1:0] s_sample_valid = '0;
  wire  [       PORTS-1:0] s_sample_ready;
  logic [PORTS*LINE_W-1:0] s_sample_line = '0;
  logic [ PORTS*TAG_W-1:0] s_sample_tag = '0;
  wire  [       PORTS-1:0] m_port_valid;
  logic [       PORTS-1:0] m_port_ready = '1;
  wire  [PORTS*LINE_W-1:0] m_port_line;
  wire  [ PORTS*TAG_W-1:0] m_port_tag;
  wire                     busy;

  kn_cluster_req #(
      .DEPTH(DEPTH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_open     (port_open),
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

  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  function automatic int port_of(input longint line);
    int port = 0;
    for (int i = 0; i < LINE_W; i += 2) port ^= int'((line >> i) & 3);
    return port;
  endfunction

  function automatic longint line_for(input int port, input int n);
    longint line = 64;
    int found = 0;
    forever begin
      if (port_of(line) == port) begin
        if (found == n) return line;
        found++;
      end
      line++;
    end
  endfunction

  // Scoreboard: every read leaves once, on the port of its line
  longint sent_at[longint];
  longint left_at[longint];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        if (m_port_valid[port] && m_port_ready[port]) begin
          automatic longint line = m_port_line[port*LINE_W+:LINE_W];
          if (!sent_at.exists(line)) fail($sformatf("line %0d left port %0d unasked", line, port));
          else if (left_at.exists(line)) fail($sformatf("line %0d left twice", line));
          else if (port_of(line) != port) fail($sformatf("line %0d left on port %0d", line, port));
          left_at[line] = cycle;
        end
      end
    end
  end

  // One read on the 12-mer or sample stream of the line's port
  task automatic send_side(input bit sample, input longint line);
    int port = port_of(line);
    @(negedge clk);
    if (sample) begin
      s_sample_valid[port] <= 1'b1;
      s_sample_line[port*LINE_W+:LINE_W] <= LINE_W'(line);
      s_sample_tag[port*TAG_W+:TAG_W] <= {`KN_MTAG_SAMPLE, 11'(line)};
    end else begin
      s_kmer_valid[port] <= 1'b1;
      s_kmer_line[port*LINE_W+:LINE_W] <= LINE_W'(line);
      s_kmer_tag[port*TAG_W+:TAG_W] <= {`KN_MTAG_KMER, 11'(line)};
    end
    do @(posedge clk); while (sample ? !s_sample_ready[port] : !s_kmer_ready[port]);
    sent_at[line] = cycle;
    @(negedge clk);
    if (sample) s_sample_valid[port] <= 1'b0;
    else s_kmer_valid[port] <= 1'b0;
  endtask

  // Each source first sends more reads for the held port than its queue,
  // output slice and hold registers take, so that both of the port's
  // streams stop with a read offered. Then each sends one for a free port,
  // which must still leave.
  longint free_kmer_line;
  longint free_sample_line;
  longint hold_start;
  longint free_sent;

  task automatic side_reads_behind_held_port();
    @(negedge clk);
    m_port_ready[2] = 1'b0;
    hold_start = cycle;
    free_kmer_line = line_for(0, 0);
    free_sample_line = line_for(1, 0);
    fork
      for (int n = 0; n < 2 * DEPTH; n += 2) send_side(1'b0, line_for(2, n));
      for (int n = 1; n < 2 * DEPTH; n += 2) send_side(1'b1, line_for(2, n));
      begin
        // both streams of port 2 stopped with the port's queue full
        do
        @(posedge clk);
        while (!(s_kmer_valid[2] && !s_kmer_ready[2] && s_sample_valid[2] && !s_sample_ready[2] &&
                 dut.g_port[2].used_reg == DEPTH));
        free_sent = cycle;
        fork
          send_side(1'b0, free_kmer_line);
          send_side(1'b1, free_sample_line);
        join
      end
      begin
        while (cycle - hold_start < HOLD_CYCLES) @(posedge clk);
        @(negedge clk);
        m_port_ready[2] = 1'b1;
      end
    join

    repeat (200) @(posedge clk);
    foreach (sent_at[line]) if (!left_at.exists(line)) fail($sformatf("line %0d never left", line));
    if (busy) fail("request path still busy after the hold");

    $display("port 2 full with both its streams stopped %0d cycles into its hold",
             free_sent - hold_start);
    if (left_at.exists(free_kmer_line)) begin
      $display("12-mer read for port 0 left %0d cycles into the hold of port 2",
               left_at[free_kmer_line] - hold_start);
      if (left_at[free_kmer_line] - hold_start > WAIT_LIMIT)
        fail("12-mer read for a free port waited behind the held port");
    end
    if (left_at.exists(free_sample_line)) begin
      $display("sample read for port 1 left %0d cycles into the hold of port 2",
               left_at[free_sample_line] - hold_start);
      if (left_at[free_sample_line] - hold_start > WAIT_LIMIT)
        fail("sample read for a free port waited behind the held port");
    end
  endtask

  // Bit m: the count plus m places stays within the depth less one
  function automatic logic [LEVELS-1:0] room_bits(input int places);
    logic [LEVELS-1:0] room;
    for (int m = 0; m < LEVELS; m++) room[m] = places + m <= DEPTH - 1;
    return room;
  endfunction

  // Open bit and side room of a port against the places the model counts
  task automatic check_port(input int port, input int places, input string when);
    if (port_open[port] !== (places <= OPEN_LIMIT) ||
        dut.room_reg[LEVELS*port+:LEVELS] !== room_bits(
            places
        ))
      fail($sformatf(
           "port %0d open %b room %b %s, expected %b and %b for %0d places",
           port,
           port_open[port],
           dut.room_reg[LEVELS*port+:LEVELS],
           when,
           places <= OPEN_LIMIT,
           room_bits(
               places
           ),
           places
           ));
  endtask

  // One cycle of picks and releases on port 1, then the state the next
  // cycle shows. Picks are made only while the port is open.
  int count_model = 0;

  task automatic picks_and_releases(input int picks, input int releases);
    @(negedge clk);
    if (picks != 0 && !port_open[1]) fail($sformatf("port 1 closed at %0d places", count_model));
    rsv_count <= (PICK_W * PORTS)'(picks) << PICK_W;
    rel_valid <= (releases == 2) ? 2'b11 : (releases == 1) ? 2'b01 : 2'b00;
    rel_port  <= 4'b0101;
    @(negedge clk);
    rsv_count <= '0;
    rel_valid <= '0;
    count_model += picks;
    @(negedge clk);
    count_model -= releases;
    check_port(1, count_model, $sformatf("after %0d picks and %0d releases", picks, releases));
  endtask

  // Reported picks and releases of one cycle are counted at the same edge
  task automatic same_cycle_release();
    longint line = line_for(1, 40);
    picks_and_releases(6, 0);
    // Two releases in the cycle that reports three picks
    picks_and_releases(3, 2);
    picks_and_releases(0, 1);
    picks_and_releases(1, 0);
    if (count_model != OPEN_LIMIT || !port_open[1])
      fail($sformatf("port 1 not open at %0d places", count_model));

    // The port is open at its limit. kn_occ picks the most places in two
    // cycles running, and a 12-mer read takes the last place in the second,
    // when the first cycle's picks are reported but not yet counted.
    @(negedge clk);
    s_kmer_valid[1] <= 1'b1;
    s_kmer_line[LINE_W+:LINE_W] <= LINE_W'(line);
    s_kmer_tag[TAG_W+:TAG_W] <= {`KN_MTAG_KMER, 11'd40};
    @(posedge clk);
    if (!s_kmer_ready[1]) fail("12-mer read not taken into its hold register");
    sent_at[line] = cycle;
    @(negedge clk);
    s_kmer_valid[1] <= 1'b0;
    rsv_count <= (PICK_W * PORTS)'(`KN_PICK_PLACES) << PICK_W;
    if (!port_open[1]) fail("port 1 closed in the first cycle of picks");
    @(posedge clk);
    if (dut.side_go[1] !== 1'b1) fail("12-mer read did not take the last place with the picks");
    @(negedge clk);
    rsv_count <= (PICK_W * PORTS)'(`KN_PICK_PLACES) << PICK_W;
    @(negedge clk);
    rsv_count <= '0;
    count_model += 2 * `KN_PICK_PLACES + 1;
    if (dut.g_port[1].used_reg != DEPTH)
      fail($sformatf("port 1 counts %0d places, expected the depth", dut.g_port[1].used_reg));
    check_port(1, count_model, "with every place taken");
    repeat (20) @(negedge clk);
    if (!left_at.exists(line)) fail("12-mer read for the last place did not leave");
    // It has left the queue, so the count is the reservations again
    count_model--;
    check_port(1, count_model, "once the 12-mer read left");

    // Give every place back
    while (count_model > 0) picks_and_releases(0, 1);
  endtask

  // Reset with places reserved, a cache read on its way and a 12-mer read
  // held through the reset: nothing is taken in reset, every port is open
  // with full room after it, and the 12-mer read leaves once
  task automatic reset_in_traffic();
    longint line = line_for(0, 50);
    picks_and_releases(6, 0);
    picks_and_releases(1, 0);
    @(negedge clk);
    s_cache_valid <= 2'b01;
    s_cache_line <= {LINE_W'(0), LINE_W'(line_for(1, 51))};
    s_sample_valid[3] <= 1'b1;
    s_sample_line[3*LINE_W+:LINE_W] <= LINE_W'(line_for(3, 52));
    @(negedge clk);
    s_cache_valid <= 2'b00;
    s_sample_valid <= '0;
    rst_n <= 1'b0;
    s_kmer_valid[0] <= 1'b1;
    s_kmer_line[0+:LINE_W] <= LINE_W'(line);
    s_kmer_tag[0+:TAG_W] <= {`KN_MTAG_KMER, 11'd50};
    sent_at.delete();
    left_at.delete();
    @(negedge clk);
    for (int n = 0; n < 3; n++) begin
      @(negedge clk);
      if (s_kmer_ready != '0 || s_sample_ready != '0 || m_port_valid != '0)
        fail("a handshake is offered in reset");
      if (port_open != '0) fail("a port is open in reset");
    end
    rst_n <= 1'b1;
    fork
      begin
        do @(posedge clk); while (!s_kmer_ready[0]);
        sent_at[line] = cycle;
        @(negedge clk);
        s_kmer_valid[0] <= 1'b0;
      end
      begin
        @(negedge clk);
        @(negedge clk);
        for (int port = 0; port < PORTS; port++) check_port(port, 0, "after reset");
      end
    join
    repeat (20) @(negedge clk);
    if (!left_at.exists(line)) fail("12-mer read held through the reset did not leave");
    if (busy) fail("request path busy after the reset and one read");
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    if (`RSV_CREQ_MODE == 0) side_reads_behind_held_port();
    else begin
      same_cycle_release();
      reset_in_traffic();
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * 100000);
    $display("TEST FAILED: time limit");
    $finish;
  end

endmodule

// kn_mport testbench: cluster drivers, an AXI read slave and a scoreboard
module tb_mport;

`ifdef FULL_SIZE
  localparam PORT_IDS = 256;
`else
  localparam PORT_IDS = 8;
`endif
  localparam CLUSTERS = 4;
  localparam TAG_W = 13;
  localparam LINE_W = 34;
  localparam DATA_W = 512;
  localparam TOKENS = 2 * PORT_IDS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT
  logic [CLUSTERS-1:0] s_req_valid;
  logic [CLUSTERS-1:0] s_req_ready;
  logic [CLUSTERS*LINE_W-1:0] s_req_line;
  logic [CLUSTERS*TAG_W-1:0] s_req_tag;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arid;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [DATA_W-1:0] m_axi_rdata;
  logic [7:0] m_axi_rid;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic [CLUSTERS-1:0] m_rsp_valid;
  logic [CLUSTERS-1:0] m_rsp_ready;
  logic [CLUSTERS*TAG_W-1:0] m_rsp_tag;
  logic [DATA_W-1:0] m_rsp_data;
  logic [1:0] m_rsp_err;
  logic busy;

  kn_mport #(
      .CLUSTERS(CLUSTERS),
      .PORT_IDS(PORT_IDS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_req_valid  (s_req_valid),
      .s_req_ready  (s_req_ready),
      .s_req_line   (s_req_line),
      .s_req_tag    (s_req_tag),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arid   (m_axi_arid),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_rsp_valid  (m_rsp_valid),
      .m_rsp_ready  (m_rsp_ready),
      .m_rsp_tag    (m_rsp_tag),
      .m_rsp_data   (m_rsp_data),
      .m_rsp_err    (m_rsp_err),
      .busy         (busy)
  );

  // Knobs, set per test
  int offer_percent = 60;
  int accept_percent = 90;
  int arready_percent = 80;
  int latency_min = 5;
  int latency_max = 60;
  int error_percent = 0;
  bit hold_returns = 1'b0;
  bit highest_id_first = 1'b0;
  bit offering = 1'b0;

  int errors = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $display("tb_mport: cycle %0d: %s", cycle, message);
  endtask

  // Line contents and the error a line returns with, both fixed by address
  function automatic logic [DATA_W-1:0] line_data(input logic [LINE_W-1:0] line);
    logic [DATA_W-1:0] data;
    for (int word = 0; word < DATA_W / 32; word++) begin
      data[word*32+:32] = line[31:0] * 32'h9E37_79B1 ^ {line[33:32], 26'd0, word[3:0]};
    end
    return data;
  endfunction

  function automatic logic [1:0] line_resp(input logic [LINE_W-1:0] line);
    int bucket = int'(line[15:0] * 16'd40503) % 100;
    if (bucket >= error_percent) return 2'b00;
    return line[20] ? 2'b11 : 2'b10;
  endfunction

  // Cluster drivers and the scoreboard of requests in flight
  logic [LINE_W-1:0] pending[CLUSTERS][int];
  logic [TAG_W-1:0] next_tag[CLUSTERS];
  int requests_taken = 0;
  int responses_taken = 0;
  int error_responses = 0;
  int request_budget = 0;

  always @(posedge clk) begin : drivers
    logic [ TAG_W-1:0] tag;
    logic [LINE_W-1:0] line;
    if (!rst_n) begin
      s_req_valid <= '0;
      m_rsp_ready <= '0;
    end else begin
      for (int cluster = 0; cluster < CLUSTERS; cluster++) begin
        tag  = s_req_tag[cluster*TAG_W+:TAG_W];
        line = s_req_line[cluster*LINE_W+:LINE_W];

        // Request taken
        if (s_req_valid[cluster] && s_req_ready[cluster]) begin
          if (pending[cluster].exists(int'(tag))) fail($sformatf("tag %0d reused", tag));
          pending[cluster][int'(tag)] = line;
          requests_taken++;
        end

        // Next offer
        if (!s_req_valid[cluster] || s_req_ready[cluster]) begin
          if (offering && request_budget > 0 && $urandom_range(99) < offer_percent) begin
            request_budget--;
            s_req_valid[cluster] <= 1'b1;
            s_req_tag[cluster*TAG_W+:TAG_W] <= next_tag[cluster];
            s_req_line[cluster*LINE_W+:LINE_W] <= {$urandom(), $urandom()};
            next_tag[cluster] <= next_tag[cluster] + 1'b1;
          end else begin
            s_req_valid[cluster] <= 1'b0;
          end
        end

        // Response taken
        if (m_rsp_valid[cluster] && m_rsp_ready[cluster]) begin
          tag = m_rsp_tag[cluster*TAG_W+:TAG_W];
          if (!pending[cluster].exists(int'(tag))) begin
            fail($sformatf("cluster %0d: response with tag %0d not in flight", cluster, tag));
          end else begin
            line = pending[cluster][int'(tag)];
            if (m_rsp_data !== line_data(line)) begin
              fail($sformatf("cluster %0d tag %0d: wrong data for line %h", cluster, tag, line));
            end
            if (m_rsp_err !== (line_resp(line) == 2'b00 ? 2'd0 : 2'd1)) begin
              fail($sformatf(
                   "cluster %0d tag %0d: error %0d for line %h", cluster, tag, m_rsp_err, line));
            end
            if (m_rsp_err != 2'd0) error_responses++;
            pending[cluster].delete(int'(tag));
          end
          responses_taken++;
        end

        m_rsp_ready[cluster] <= ($urandom_range(99) < accept_percent);
      end
    end
  end

  // AXI read slave: a queue per ID, returns of one ID in order
  typedef struct {
    logic [LINE_W-1:0] line;
    longint due;
  } read_t;

  read_t reads[PORT_IDS][$];
  int ar_count = 0;
  int ar_per_id[PORT_IDS];
  int overtakes = 0;
  longint issue_order[PORT_IDS][$];
  longint issue_number = 0;
  longint oldest_done = -1;
  int rready_low_cycles = 0;

  always @(posedge clk) begin : slave
    read_t read;
    read_t head;
    int id;
    int chosen;
    int ready_count;
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      oldest_done = -1;
      foreach (reads[id]) reads[id].delete();
      foreach (issue_order[id]) issue_order[id].delete();
    end else begin
      // Address
      if (m_axi_arvalid && m_axi_arready) begin
        if (m_axi_arid >= PORT_IDS) fail($sformatf("ARID %0d out of range", m_axi_arid));
        else if (reads[m_axi_arid].size() >= 2)
          fail($sformatf("third read outstanding on ID %0d", m_axi_arid));
        if (m_axi_araddr[5:0] != 0 || m_axi_arlen != 0 || m_axi_arsize != 6 ||
            m_axi_arburst != 2'b01)
          fail("AR is not one aligned 64-byte beat");
        read.line = m_axi_araddr[39:6];
        read.due  = cycle + $urandom_range(latency_max, latency_min);
        if (m_axi_arid < PORT_IDS) begin
          reads[m_axi_arid].push_back(read);
          issue_order[m_axi_arid].push_back(issue_number);
          ar_per_id[m_axi_arid]++;
        end
        issue_number++;
        ar_count++;
      end
      m_axi_arready <= ($urandom_range(99) < arready_percent);

      // Data
      if (!m_axi_rready) rready_low_cycles++;
      if (m_axi_rvalid && m_axi_rready) begin
        id = m_axi_rid;
        void'(reads[id].pop_front());
        if (issue_order[id][0] < oldest_done) overtakes++;
        if (issue_order[id][0] > oldest_done) oldest_done = issue_order[id][0];
        void'(issue_order[id].pop_front());
        m_axi_rvalid <= 1'b0;
      end
      // The beat just taken has left its queue already
      if (!m_axi_rvalid || m_axi_rready) begin
        chosen = -1;
        ready_count = 0;
        if (!hold_returns) begin
          for (int candidate = 0; candidate < PORT_IDS; candidate++) begin
            if (reads[candidate].size() > 0 && reads[candidate][0].due <= cycle) begin
              ready_count++;
              if (highest_id_first) chosen = candidate;
              else if ($urandom_range(ready_count - 1) == 0) chosen = candidate;
            end
          end
        end
        if (chosen >= 0) begin
          head = reads[chosen][0];
          m_axi_rvalid <= 1'b1;
          m_axi_rid    <= chosen[7:0];
          m_axi_rdata  <= line_data(head.line);
          m_axi_rresp  <= line_resp(head.line);
          m_axi_rlast  <= 1'b1;
        end else begin
          m_axi_rvalid <= 1'b0;
        end
      end
    end
  end

  // Helpers
  function automatic int in_flight();
    int total = 0;
    for (int cluster = 0; cluster < CLUSTERS; cluster++) total += pending[cluster].size();
    return total;
  endfunction

  task automatic drain(input int limit);
    int waited = 0;
    offering = 1'b0;
    request_budget = 0;
    while ((in_flight() != 0 || s_req_valid != '0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    if (in_flight() != 0) fail($sformatf("%0d requests never answered", in_flight()));
    if (busy) fail("busy with nothing in flight");
  endtask

  task automatic run_traffic(input int count, input int limit);
    request_budget = count;
    offering = 1'b1;
    while (request_budget > 0) @(posedge clk);
    drain(limit);
  endtask

  task automatic reset_all(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    foreach (pending[cluster]) pending[cluster].delete();
    rst_n <= 1'b1;
  endtask

  // Tests
  task automatic test_exhaust();
    int taken_before;
    accept_percent = 100;
    arready_percent = 100;
    hold_returns = 1'b1;
    foreach (ar_per_id[id]) ar_per_id[id] = 0;
    request_budget = 1000;
    offering = 1'b1;
    repeat (200) @(posedge clk);
    if (ar_count != TOKENS) fail($sformatf("%0d reads issued with %0d tokens", ar_count, TOKENS));
    foreach (ar_per_id[id]) begin
      if (ar_per_id[id] != 2) fail($sformatf("ID %0d issued %0d times", id, ar_per_id[id]));
    end
    if (!busy) fail("not busy with every ID out");
    taken_before = ar_count;
    hold_returns = 1'b0;
    latency_min  = 1;
    latency_max  = 40;
    repeat (300) @(posedge clk);
    if (ar_count <= taken_before) fail("no read issued after IDs came back");
    request_budget = 0;
    drain(20000);
    $display("tb_mport: exhaust: %0d reads, %0d per ID at the limit", ar_count, 2);
  endtask

  task automatic test_reorder();
    accept_percent = 100;
    arready_percent = 100;
    latency_min = 1;
    latency_max = 200;
    highest_id_first = 1'b1;
    run_traffic(400, 40000);
    if (overtakes == 0) fail("no return overtook an older read");
    $display("tb_mport: reorder: %0d of %0d returns overtook an older read", overtakes, ar_count);
  endtask

  task automatic test_backpressure();
    int delivered;
    accept_percent = 8;
    arready_percent = 100;
    latency_min = 1;
    latency_max = 10;
    run_traffic(600, 100000);
    if (rready_low_cycles == 0) fail("RREADY never fell");

    // Responses keep flowing while no request can be issued
    accept_percent = 100;
    latency_min = 100;
    latency_max = 150;
    request_budget = 64;
    offering = 1'b1;
    repeat (60) @(posedge clk);
    arready_percent = 0;
    delivered = responses_taken;
    repeat (400) @(posedge clk);
    if (responses_taken == delivered) fail("no response while AR was blocked");
    arready_percent = 100;
    drain(20000);
    $display("tb_mport: backpressure: RREADY low %0d cycles", rready_low_cycles);
  endtask

  task automatic test_slverr();
    error_percent = 30;
    run_traffic(800, 100000);
    if (error_responses == 0) fail("no error response");
    $display("tb_mport: slverr: %0d of %0d responses with an error", error_responses,
             responses_taken);
  endtask

  task automatic test_random();
    for (int phase = 0; phase < 6; phase++) begin
      offer_percent = $urandom_range(100, 20);
      accept_percent = $urandom_range(100, 10);
      arready_percent = $urandom_range(100, 20);
      latency_min = $urandom_range(50, 1);
      latency_max = latency_min + $urandom_range(300);
      error_percent = $urandom_range(20);
      highest_id_first = $urandom_range(1);
      run_traffic(500, 200000);
    end
    $display("tb_mport: random: %0d requests, %0d overtakes, %0d errors", requests_taken,
             overtakes, error_responses);
  endtask

  task automatic test_reset();
    int taken_earlier;
    latency_min = 20;
    latency_max = 200;
    request_budget = 300;
    offering = 1'b1;
    repeat (150) @(posedge clk);
    offering = 1'b0;
    reset_all(3);
    // A request in the first cycle after reset
    offer_percent = 100;
    request_budget = 1;
    offering = 1'b1;
    taken_earlier = requests_taken;
    while (request_budget > 0) @(posedge clk);
    drain(20000);
    offer_percent = 60;
    if (requests_taken != taken_earlier + 1) fail("request after reset not taken");
    run_traffic(300, 100000);
  endtask

  task automatic test_rate();
    int issued_before;
    offer_percent = 100;
    accept_percent = 100;
    arready_percent = 100;
    latency_min = 300;
    latency_max = 300;
    request_budget = 100000;
    offering = 1'b1;
    repeat (1000) @(posedge clk);
    issued_before = ar_count;
    repeat (2000) @(posedge clk);
    $display("tb_mport: rate: %0.3f reads per cycle at 300 cycles latency",
             (ar_count - issued_before) / 2000.0);
    if (ar_count - issued_before < 1900) fail("port issues below 0.95 reads per cycle");
    drain(20000);
  endtask

  initial begin
    foreach (next_tag[cluster]) next_tag[cluster] = $urandom();
    s_req_valid   = '0;
    m_rsp_ready   = '0;
    m_axi_rvalid  = 1'b0;
    m_axi_arready = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
`ifdef TEST_EXHAUST
    test_exhaust();
`elsif TEST_REORDER
    test_reorder();
`elsif TEST_BACKPRESSURE
    test_backpressure();
`elsif TEST_SLVERR
    test_slverr();
`elsif TEST_RESET
    test_reset();
`elsif TEST_RATE
    test_rate();
`else
    test_random();
`endif
    if (requests_taken == 0) fail("no request taken");
    if (errors == 0)
      $display("TEST PASSED: %0d requests, %0d responses", requests_taken, responses_taken);
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("tb_mport failed");
    end
    $finish;
  end

  // Watchdog on simulated cycles
  initial begin
    #4000000;
    $display("TEST FAILED: watchdog");
    $error("watchdog");
    $finish;
  end

endmodule

// Port reservations of kn_occ under steady lookup traffic to saturated ports
`timescale 1ns / 1ps
`include "kn_defs.vh"

`ifndef RSV_MODE
`define RSV_MODE 0
`endif

module tb_rsv_occ;

  // Modes
  localparam int MODE_TWO_PLACES = 0;
  localparam int MODE_TWO_PORTS = 1;
  localparam int MODE_HELD_PORT = 2;
  localparam int MODE_ONE_PLACE = 3;
  localparam int MODE_LF_SHARE = 4;
  localparam int MODE = `RSV_MODE;

  localparam int CONTEXTS = 512;
  localparam int ID_W = $clog2(CONTEXTS);
  localparam int SLOT_W = ID_W + 2;
  localparam int LINE_W = `KN_LINE_W;
  localparam int QUEUE_DEPTH = 8;
  localparam int PICK_LIMIT = QUEUE_DEPTH - 1;
  localparam int LATENCY = 20;

  // A step waits this long at most once its ports free places at a steady
  // rate. It is far above the few dozen cycles that fair turns would give.
  localparam int STEP_WAIT_LIMIT = 1000;
  localparam int TRAFFIC_CYCLES = 20000;
  localparam int HOLD_CYCLES = 5000;
  localparam int SHARE_CYCLES = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic [  `KN_MEM_ADDR_W-1:0] cfg_bucket_base = '0;
  logic [       `KN_ROW_W-1:0] cfg_primary = 40'h80_0000_0005;
  logic [     4*`KN_ROW_W-1:0] cfg_c_count = '0;
  logic [       `KN_ROW_W-1:0] cfg_text_len = 40'hFF_FFFF_FFFF;
  logic                        s_step_valid = 1'b0;
  wire                         s_step_ready;
  logic [            ID_W-1:0] s_step_ctx = '0;
  logic                        s_step_dir = 1'b0;
  logic [       `KN_SYM_W-1:0] s_step_sym = '0;
  logic [       `KN_IVL_W-1:0] s_step_ivl = '0;
  logic [                 1:0] s_lf_valid = 2'b00;
  wire  [                 1:0] s_lf_ready;
  logic [          2*ID_W-1:0] s_lf_walk = '0;
  logic [     2*`KN_ROW_W-1:0] s_lf_row = '0;
  logic [                31:0] port_room = '0;
  wire  [                 7:0] rsv_count;
  wire  [                 1:0] m_lk_valid;
  wire  [        2*LINE_W-1:0] m_lk_line;
  wire  [        2*SLOT_W-1:0] m_lk_slot;
  logic [                 1:0] s_rsp_valid = 2'b00;
  logic [        2*SLOT_W-1:0] s_rsp_slot = '0;
  logic [2*`KN_MEM_DATA_W-1:0] s_rsp_data = '0;
  logic [    2*`KN_MERR_W-1:0] s_rsp_err = '0;
  wire  [                 1:0] m_res_valid;
  wire  [          2*ID_W-1:0] m_res_ctx;
  wire  [     2*`KN_IVL_W-1:0] m_res_ivl;
  wire  [  2*`KN_STATUS_W-1:0] m_res_status;
  wire  [                 1:0] m_lf_valid;
  wire  [          2*ID_W-1:0] m_lf_walk;
  wire  [     2*`KN_ROW_W-1:0] m_lf_row;
  wire  [  2*`KN_STATUS_W-1:0] m_lf_status;
  wire                         busy;

  kn_occ #(
      .CONTEXTS(CONTEXTS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_bucket_base(cfg_bucket_base),
      .cfg_primary    (cfg_primary),
      .cfg_c_count    (cfg_c_count),
      .cfg_text_len   (cfg_text_len),
      .s_step_valid   (s_step_valid),
      .s_step_ready   (s_step_ready),
      .s_step_ctx     (s_step_ctx),
      .s_step_dir     (s_step_dir),
      .s_step_sym     (s_step_sym),
      .s_step_ivl     (s_step_ivl),
      .s_lf_valid     (s_lf_valid),
      .s_lf_ready     (s_lf_ready),
      .s_lf_walk      (s_lf_walk),
      .s_lf_row       (s_lf_row),
      .port_room      (port_room),
      .rsv_count      (rsv_count),
      .m_lk_valid     (m_lk_valid),
      .m_lk_ready     (2'b11),
      .m_lk_line      (m_lk_line),
      .m_lk_slot      (m_lk_slot),
      .s_rsp_valid    (s_rsp_valid),
      .s_rsp_slot     (s_rsp_slot),
      .s_rsp_data     (s_rsp_data),
      .s_rsp_err      (s_rsp_err),
      .m_res_valid    (m_res_valid),
      .m_res_ctx      (m_res_ctx),
      .m_res_ivl      (m_res_ivl),
      .m_res_status   (m_res_status),
      .m_lf_valid     (m_lf_valid),
      .m_lf_walk      (m_lf_walk),
      .m_lf_row       (m_lf_row),
      .m_lf_status    (m_lf_status),
      .busy           (busy)
  );

  int errors = 0;
  longint cycle = 0;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // Port of a line, folded here from the address bits
  function automatic int port_of(input longint line);
    int port = 0;
    for (int i = 0; i < LINE_W; i += 2) port ^= int'((line >> i) & 3);
    return port;
  endfunction

  // The n-th bucket at or above start whose line has the given port and bank
  function automatic longint bucket_for(input int port, input int bank, input longint start,
                                        input int n);
    longint bucket = start;
    int found = 0;
    forever begin
      if (port_of(bucket) == port && (bucket & 1) == bank) begin
        if (found == n) return bucket;
        found++;
      end
      bucket++;
    end
  endfunction

  // Port queues, as the request path counts them. Every lookup misses and
  // keeps its place until its port takes the read, one a cycle at most, at
  // the rate the mode gives. Picks reach the count one cycle late.
  int used[4] = '{0, 0, 0, 0};
  bit held[4] = '{0, 0, 0, 0};
  int drain_period[4] = '{1, 1, 1, 1};
  int drain_phase[4] = '{0, 0, 0, 0};
  longint picks_of_port[4] = '{0, 0, 0, 0};

  function automatic logic [7:0] room_bits(input int places);
    logic [7:0] room;
    for (int m = 0; m < 8; m++) room[m] = places + m <= PICK_LIMIT;
    return room;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      used = '{0, 0, 0, 0};
      port_room <= '0;
    end else begin
      for (int port = 0; port < 4; port++) begin
        automatic int picked = rsv_count[2*port+:2];
        automatic bit drain = !held[port] && used[port] > 0 &&
            (cycle % drain_period[port]) == drain_phase[port];
        used[port] = used[port] + picked - int'(drain);
        picks_of_port[port] += picked;
        if (used[port] > PICK_LIMIT)
          fail($sformatf("port %0d holds %0d places, picks may take %0d", port, used[port],
                         PICK_LIMIT));
        port_room[8*port+:8] <= room_bits(used[port]);
      end
    end
  end

  // Cache: every lookup is taken and answered after a fixed delay on the lane of its slot
  typedef struct {
    bit [SLOT_W-1:0] slot;
    longint due;
  } answer_t;

  answer_t answers[2][$];
  longint step_lookups = 0;
  longint lf_lookups_of_bank[2] = '{0, 0};
  longint first_step_lookup = -1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int bank = 0; bank < 2; bank++) begin
        if (m_lk_valid[bank]) begin
          automatic bit [SLOT_W-1:0] slot = m_lk_slot[bank*SLOT_W+:SLOT_W];
          answers[slot[1]].push_back('{slot, cycle + LATENCY});
          if (slot[SLOT_W-1]) lf_lookups_of_bank[bank]++;
          else begin
            step_lookups++;
            if (first_step_lookup < 0) first_step_lookup = cycle;
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      s_rsp_valid[lane] <= 1'b0;
      if (rst_n && answers[lane].size() != 0 && answers[lane][0].due <= cycle) begin
        automatic answer_t answer = answers[lane].pop_front();
        s_rsp_valid[lane] <= 1'b1;
        s_rsp_slot[lane*SLOT_W+:SLOT_W] <= answer.slot;
      end
    end
  end

  // LF traffic: each lane cycles through its own buckets, so no two lanes
  // ever pair, and a walk is offered again only after its answer
  longint lf_buckets[2][$];
  int lf_next[2] = '{0, 0};
  bit lf_on = 1'b0;
  bit walk_open[CONTEXTS];
  longint lf_answers = 0;
  longint lf_offered = 0;

  function automatic int free_walk(input int lane);
    for (int walk = lane; walk < CONTEXTS; walk += 2) if (!walk_open[walk]) return walk;
    return -1;
  endfunction

  bit lf_took[2] = '{0, 0};

  always @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) lf_took[lane] = s_lf_valid[lane] && s_lf_ready[lane];
  end

  always @(negedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      automatic bit offered = s_lf_valid[lane] && !lf_took[lane];
      if (lf_took[lane]) begin
        lf_took[lane] = 1'b0;
        lf_next[lane] = (lf_next[lane] + 1) % lf_buckets[lane].size();
        lf_offered++;
      end
      s_lf_valid[lane] <= offered;
      if (lf_on && !offered && lf_buckets[lane].size() != 0) begin
        automatic int walk = free_walk(lane);
        if (walk >= 0) begin
          walk_open[walk] = 1'b1;
          s_lf_valid[lane] <= 1'b1;
          s_lf_walk[lane*ID_W+:ID_W] <= ID_W'(walk);
          s_lf_row[lane*`KN_ROW_W+:`KN_ROW_W] <= 40'(lf_buckets[lane][lf_next[lane]] * 128 + 3 +
                                                      lane);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (m_lf_valid[lane]) begin
          automatic int walk = m_lf_walk[lane*ID_W+:ID_W];
          if (!walk_open[walk]) fail($sformatf("LF answer for walk %0d, which has none open", walk));
          walk_open[walk] = 1'b0;
          lf_answers++;
        end
      end
    end
  end

  // One search step of context 0 (lane 0)
  longint step_results = 0;
  longint step_offered_at = -1;

  always @(posedge clk) begin
    if (rst_n && m_res_valid[0]) step_results++;
    if (rst_n && m_res_valid[1]) fail("step result on lane 1 with no step of an odd context");
  end

  task automatic offer_step(input longint low_bucket, input longint high_bucket);
    longint k = low_bucket * 128 + 10;
    longint size = high_bucket * 128 + 20 - k + 1;
    @(negedge clk);
    s_step_valid <= 1'b1;
    s_step_ctx <= '0;
    s_step_dir <= 1'b0;
    s_step_sym <= 2'd1;
    s_step_ivl <= {40'(size), 40'd0, 40'(k)};
    do @(posedge clk); while (!s_step_ready);
    step_offered_at = cycle;
    @(negedge clk);
    s_step_valid <= 1'b0;
  endtask

  // Wait for the step's lookups, up to a limit, and give the wait
  task automatic wait_step(input longint lookups, input int limit, output longint waited);
    longint start = cycle;
    while (step_lookups < lookups && cycle - start < limit) @(posedge clk);
    waited = cycle - start;
  endtask

  task automatic settle(input int limit);
    longint start = cycle;
    while ((busy || answers[0].size() != 0 || answers[1].size() != 0) && cycle - start < limit)
      @(posedge clk);
    repeat (4) @(posedge clk);
    if (busy) fail("unit still busy after the traffic stopped");
    for (int port = 0; port < 4; port++) begin
      if (used[port] != 0 && !held[port]) fail($sformatf("port %0d holds %0d places at rest", port,
                                                         used[port]));
    end
  endtask

  // Phase one: the step alone shows the bench gives it its places at once.
  // Phase two: the same step behind steady LF traffic to its ports.
  task automatic step_behind_lf(input longint low_bucket, input longint high_bucket);
    longint waited;
    longint sent_before = step_lookups;
    longint results_before = step_results;
    longint lookups = (low_bucket == high_bucket) ? 1 : 2;

    offer_step(low_bucket, high_bucket);
    wait_step(sent_before + lookups, 50, waited);
    if (step_lookups < sent_before + lookups) fail($sformatf("step alone not picked in %0d cycles", waited));
    else $display("step alone: both lookups sent %0d cycles after it was taken", waited);
    settle(500);

    lf_on = 1'b1;
    repeat (200) @(posedge clk);
    sent_before = step_lookups;
    offer_step(low_bucket, high_bucket);
    wait_step(sent_before + 1, TRAFFIC_CYCLES, waited);
    if (step_lookups < sent_before + 1) begin
      fail($sformatf("step behind LF traffic not picked in %0d cycles (limit %0d)", waited,
                     STEP_WAIT_LIMIT));
    end else begin
      $display("step behind LF traffic: first lookup sent after %0d cycles", waited);
      if (waited > STEP_WAIT_LIMIT)
        fail($sformatf("step waited %0d cycles, limit %0d", waited, STEP_WAIT_LIMIT));
    end
    $display("LF lookups sent during the wait: %0d, port picks %0d %0d %0d %0d", lf_offered,
             picks_of_port[0], picks_of_port[1], picks_of_port[2], picks_of_port[3]);

    // Once the LF traffic stops, the step must go
    lf_on = 1'b0;
    wait_step(sent_before + lookups, 2000, waited);
    if (step_lookups < sent_before + lookups) fail("step not sent even after the LF traffic stopped");
    settle(2000);
    if (step_results != results_before + 2)
      fail($sformatf("%0d step results, expected 2", step_results - results_before));
    if (lf_answers != lf_offered)
      fail($sformatf("%0d LF answers for %0d LF steps", lf_answers, lf_offered));
  endtask

  // A held port: lane 0 offers lookups of bank 0 for the held port and of
  // bank 1 for another port in turn. The bank 1 lookups must keep going.
  task automatic held_port(input int port, input int other_port);
    longint bank1_before;
    longint bank1_during;
    longint start;

    lf_buckets[0].delete();
    for (int n = 0; n < 8; n++) begin
      lf_buckets[0].push_back(bucket_for(port, 0, 1000, n));
      lf_buckets[0].push_back(bucket_for(other_port, 1, 1000, n));
    end
    lf_buckets[1].delete();

    held[port] = 1'b1;
    lf_on = 1'b1;
    repeat (100) @(posedge clk);
    bank1_before = lf_lookups_of_bank[1];
    start = cycle;
    repeat (HOLD_CYCLES - 100) @(posedge clk);
    bank1_during = lf_lookups_of_bank[1] - bank1_before;
    $display("port %0d held for %0d cycles: bank 1 lookups for port %0d in the last %0d: %0d",
             port, HOLD_CYCLES, other_port, cycle - start, bank1_during);
    // Lane 0 offers one a cycle at most and half of them go to bank 1
    if (bank1_during < (cycle - start) / 4)
      fail($sformatf("bank 1 took %0d lookups in %0d cycles while only port %0d was held",
                     bank1_during, cycle - start, port));

    lf_on = 1'b0;
    held[port] = 1'b0;
    settle(5000);
    if (lf_answers != lf_offered)
      fail($sformatf("%0d LF answers for %0d LF steps after the hold", lf_answers, lf_offered));
  endtask

  // Both banks' LF lookups on one port that takes a read every fourth cycle,
  // in each phase against the banks' turns. Each bank must get at least half
  // of its fair share of the reads.
  task automatic lf_share(input int port);
    longint counted[2];
    longint took[2];
    longint start;

    lf_buckets[0].delete();
    lf_buckets[1].delete();
    for (int n = 0; n < 4; n++) begin
      lf_buckets[0].push_back(bucket_for(port, 0, 20000, n));
      lf_buckets[1].push_back(bucket_for(port, 1, 30000, n));
    end
    drain_period[port] = 4;

    for (int phase = 0; phase < 2; phase++) begin
      drain_phase[port] = phase;
      lf_on = 1'b1;
      repeat (200) @(posedge clk);
      counted = lf_lookups_of_bank;
      start = cycle;
      repeat (SHARE_CYCLES) @(posedge clk);
      for (int bank = 0; bank < 2; bank++) took[bank] = lf_lookups_of_bank[bank] - counted[bank];
      $display("phase %0d: port %0d took reads for %0d cycles, bank 0 lookups %0d, bank 1 %0d",
               phase, port, cycle - start, took[0], took[1]);
      for (int bank = 0; bank < 2; bank++) begin
        if (took[bank] < (cycle - start) / 16)
          fail($sformatf("bank %0d took %0d lookups in %0d cycles, below half its share", bank,
                         took[bank], cycle - start));
      end
      lf_on = 1'b0;
      settle(5000);
      if (lf_answers != lf_offered)
        fail($sformatf("%0d LF answers for %0d LF steps", lf_answers, lf_offered));
    end
  endtask

  initial begin
    longint low_bucket;
    longint high_bucket;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    case (MODE)
      MODE_TWO_PLACES: begin
        // Both halves on port 2, which takes a read every second cycle, and
        // both LF lanes on port 2 in both banks
        drain_period[2] = 2;
        low_bucket = bucket_for(2, 0, 5000, 0);
        high_bucket = bucket_for(2, 1, low_bucket + 1, 0);
        for (int n = 0; n < 4; n++) begin
          lf_buckets[0].push_back(bucket_for(2, n % 2, 20000, n));
          lf_buckets[1].push_back(bucket_for(2, n % 2, 30000, n));
        end
        $display("step buckets %0d and %0d, ports %0d and %0d", low_bucket, high_bucket,
                 port_of(low_bucket), port_of(high_bucket));
        step_behind_lf(low_bucket, high_bucket);
      end
      MODE_TWO_PORTS: begin
        // One half on port 1 and one on port 3. Each port takes a read every
        // second cycle, in opposite cycles, and each LF lane feeds one of them.
        drain_period[1] = 2;
        drain_period[3] = 2;
        drain_phase[3] = 1;
        low_bucket = bucket_for(1, 0, 5000, 0);
        high_bucket = bucket_for(3, 1, low_bucket + 1, 0);
        for (int n = 0; n < 4; n++) begin
          lf_buckets[0].push_back(bucket_for(1, n % 2, 20000, n));
          lf_buckets[1].push_back(bucket_for(3, n % 2, 30000, n));
        end
        $display("step buckets %0d and %0d, ports %0d and %0d", low_bucket, high_bucket,
                 port_of(low_bucket), port_of(high_bucket));
        step_behind_lf(low_bucket, high_bucket);
      end
      MODE_ONE_PLACE: begin
        // A one-bucket step in bank 0 on port 2, and both LF lanes on port 2
        // in bank 1 only. Port 2 takes a read every fourth cycle, as when
        // four clusters share it, once in each phase against the banks'
        // alternating order.
        drain_period[2] = 4;
        low_bucket = bucket_for(2, 0, 5000, 0);
        for (int n = 0; n < 4; n++) begin
          lf_buckets[0].push_back(bucket_for(2, 1, 20000, n));
          lf_buckets[1].push_back(bucket_for(2, 1, 30000, n));
        end
        for (int phase = 0; phase < 2; phase++) begin
          drain_phase[2] = phase;
          $display("phase %0d: step bucket %0d, port %0d, bank 0", phase, low_bucket,
                   port_of(low_bucket));
          step_behind_lf(low_bucket, low_bucket);
        end
      end
      MODE_LF_SHARE: lf_share(2);
      default: held_port(2, 0);
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * 200000);
    $display("TEST FAILED: time limit");
    $finish;
  end

endmodule

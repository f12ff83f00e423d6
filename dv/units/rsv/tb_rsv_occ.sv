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
  localparam int MODE_PORT_LIMIT = 5;
  localparam int MODE_LF_PAIRS = 6;
  localparam int MODE_SPLIT_AGING = 7;
  localparam int MODE_HELD_SPLIT = 8;
  localparam int MODE = `RSV_MODE;

  localparam int CONTEXTS = 512;
  localparam int ID_W = $clog2(CONTEXTS);
  localparam int SLOT_W = ID_W + 2;
  localparam int LINE_W = `KN_LINE_W;
  // The request path's port queue, and the count up to which it keeps a
  // port open: picks of two cycles, KN_PICK_PLACES each, still fit below
  // the last place
  localparam int QUEUE_DEPTH = 20;
  localparam int PICK_LIMIT = QUEUE_DEPTH - 1;
  localparam int OPEN_LIMIT = PICK_LIMIT - 2 * `KN_PICK_PLACES;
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
  logic [                 3:0] port_open = '0;
  wire  [`KN_PICK_PLACES_W*4-1:0] rsv_count;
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
      .port_open      (port_open),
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
  // the rate the mode gives. Picks reach the count one cycle late, and a
  // port is open for the next cycle while the count it will hold then stays
  // within OPEN_LIMIT.
  int used[4] = '{0, 0, 0, 0};
  int used_most[4] = '{0, 0, 0, 0};
  int picked_most[4] = '{0, 0, 0, 0};
  bit held[4] = '{0, 0, 0, 0};
  int drain_period[4] = '{1, 1, 1, 1};
  int drain_phase[4] = '{0, 0, 0, 0};
  longint picks_of_port[4] = '{0, 0, 0, 0};

  always @(posedge clk) begin
    if (!rst_n) begin
      used = '{0, 0, 0, 0};
      port_open <= '0;
    end else begin
      for (int port = 0; port < 4; port++) begin
        automatic int picked = rsv_count[`KN_PICK_PLACES_W*port+:`KN_PICK_PLACES_W];
        automatic bit drain = !held[port] && used[port] > 0 &&
            (cycle % drain_period[port]) == drain_phase[port];
        used[port] = used[port] + picked - int'(drain);
        picks_of_port[port] += picked;
        if (picked > picked_most[port]) picked_most[port] = picked;
        if (used[port] > used_most[port]) used_most[port] = used[port];
        if (used[port] > PICK_LIMIT)
          fail($sformatf("port %0d holds %0d places, picks may take %0d", port, used[port],
                         PICK_LIMIT));
        port_open[port] <= used[port] <= OPEN_LIMIT;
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
  longint lookups_of_port[4] = '{0, 0, 0, 0};

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int bank = 0; bank < 2; bank++) begin
        if (m_lk_valid[bank]) begin
          automatic bit [SLOT_W-1:0] slot = m_lk_slot[bank*SLOT_W+:SLOT_W];
          lookups_of_port[port_of(m_lk_line[bank*LINE_W+:LINE_W])]++;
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
  // ever pair, and a walk is offered again only after its answer. A lane
  // skips buckets of a held port while held_cap of its walks already wait
  // there, as the walks of a walk engine that has other work do. In pair
  // mode both lanes offer rows of one bucket in the same cycle.
  longint lf_buckets[2][$];
  int lf_next[2] = '{0, 0};
  bit lf_on = 1'b0;
  bit pairs_on = 1'b0;
  int held_cap = 0;
  bit walk_open[CONTEXTS];
  int walk_port[CONTEXTS];
  int walks_of_port[4] = '{0, 0, 0, 0};
  longint lf_answers = 0;
  longint lf_offered = 0;
  longint pairs = 0;
  longint same_bucket = 0;
  longint both_accepted = 0;

  function automatic int free_walk(input int lane);
    for (int walk = lane; walk < CONTEXTS; walk += 2) if (!walk_open[walk]) return walk;
    return -1;
  endfunction

  function automatic void skip_held(input int lane);
    if (held_cap == 0) return;
    for (int n = 0; n < lf_buckets[lane].size(); n++) begin
      automatic int port = port_of(lf_buckets[lane][lf_next[lane]]);
      if (!held[port] || walks_of_port[port] < held_cap) return;
      lf_next[lane] = (lf_next[lane] + 1) % lf_buckets[lane].size();
    end
  endfunction

  function automatic void open_walk(input int lane, input int walk, input longint bucket);
    walk_open[walk] = 1'b1;
    walk_port[walk] = port_of(bucket);
    walks_of_port[port_of(bucket)]++;
    s_lf_valid[lane] <= 1'b1;
    s_lf_walk[lane*ID_W+:ID_W] <= ID_W'(walk);
    s_lf_row[lane*`KN_ROW_W+:`KN_ROW_W] <= 40'(bucket * 128 + 3 + lane);
  endfunction

  bit lf_took[2] = '{0, 0};

  always @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) lf_took[lane] = s_lf_valid[lane] && s_lf_ready[lane];
    if (rst_n && dut.u_lf.pair) pairs++;
    if (rst_n && dut.u_lf.same_bucket) same_bucket++;
    if (rst_n && dut.u_lf.accept_valid_reg == 2'b11) both_accepted++;
  end

  always @(negedge clk) begin
    automatic bit offered[2];
    for (int lane = 0; lane < 2; lane++) begin
      offered[lane] = s_lf_valid[lane] && !lf_took[lane];
      if (lf_took[lane]) begin
        lf_took[lane] = 1'b0;
        if (!pairs_on || lane == 1)
          lf_next[lane] = (lf_next[lane] + 1) % lf_buckets[lane].size();
        lf_offered++;
      end
      s_lf_valid[lane] <= offered[lane];
    end
    if (pairs_on) begin
      if (lf_on && !offered[0] && !offered[1] && free_walk(0) >= 0 && free_walk(1) >= 0) begin
        open_walk(0, free_walk(0), lf_buckets[1][lf_next[1]]);
        open_walk(1, free_walk(1), lf_buckets[1][lf_next[1]]);
      end
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (lf_on && !offered[lane] && lf_buckets[lane].size() != 0) begin
          automatic int walk = free_walk(lane);
          skip_held(lane);
          if (walk >= 0) open_walk(lane, walk, lf_buckets[lane][lf_next[lane]]);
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
          else walks_of_port[walk_port[walk]]--;
          walk_open[walk] = 1'b0;
          lf_answers++;
        end
      end
    end
  end

  // One search step of context 0 (lane 0)
  longint step_results = 0;
  longint step_offered_at = -1;

  bit ctx_open[CONTEXTS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (m_res_valid[lane]) begin
          automatic int ctx = m_res_ctx[lane*ID_W+:ID_W];
          if (!ctx_open[ctx]) fail($sformatf("step result for context %0d, which has none open", ctx));
          ctx_open[ctx] = 1'b0;
          step_results++;
        end
      end
    end
  end

  function automatic logic [`KN_IVL_W-1:0] step_interval(input longint low_bucket,
                                                          input longint high_bucket);
    longint k = low_bucket * 128 + 10;
    longint size = high_bucket * 128 + 20 - k + 1;
    return {40'(size), 40'd0, 40'(k)};
  endfunction

  task automatic offer_step(input longint low_bucket, input longint high_bucket);
    @(negedge clk);
    ctx_open[0] = 1'b1;
    s_step_valid <= 1'b1;
    s_step_ctx <= '0;
    s_step_dir <= 1'b0;
    s_step_sym <= 2'd1;
    s_step_ivl <= step_interval(low_bucket, high_bucket);
    do @(posedge clk); while (!s_step_ready);
    step_offered_at = cycle;
    @(negedge clk);
    s_step_valid <= 1'b0;
  endtask

  // A stream of steps from up to stream_contexts contexts at once
  typedef struct {
    longint low;
    longint high;
  } split_t;

  split_t step_queue[$];
  int stream_contexts = 0;
  longint steps_offered = 0;
  bit step_took = 1'b0;

  always @(posedge clk) step_took = s_step_valid && s_step_ready;

  always @(negedge clk) begin
    if (stream_contexts > 0) begin
      automatic bit offered = s_step_valid && !step_took;
      if (step_took) begin
        step_took = 1'b0;
        steps_offered++;
      end
      s_step_valid <= offered;
      if (!offered && step_queue.size() != 0) begin
        automatic int ctx = -1;
        for (int n = 0; n < stream_contexts && ctx < 0; n++) if (!ctx_open[n]) ctx = n;
        if (ctx >= 0) begin
          automatic split_t job = step_queue.pop_front();
          ctx_open[ctx] = 1'b1;
          s_step_valid <= 1'b1;
          s_step_ctx <= ID_W'(ctx);
          s_step_dir <= 1'b0;
          s_step_sym <= 2'(ctx % 4);
          s_step_ivl <= step_interval(job.low, job.high);
        end
      end
    end
  end

  // Aged slot use, and cycles in which the slot and both banks take places
  // on one port
  longint slot_loads = 0;
  longint slot_with_banks[4] = '{0, 0, 0, 0};

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_pick.slot_load != '0) slot_loads++;
      for (int port = 0; port < 4; port++) begin
        automatic bit slot_here = (dut.u_pick.slot_take_high && dut.u_pick.slot_high_port_reg == port) ||
            (dut.u_pick.slot_take_low && dut.u_pick.slot_low_port_reg == port);
        automatic bit bank0_here = dut.u_pick.g_bank[0].choice != '0 &&
            port_of(dut.u_pick.g_bank[0].line) == port;
        automatic bit bank1_here = dut.u_pick.g_bank[1].choice != '0 &&
            port_of(dut.u_pick.g_bank[1].line) == port;
        if (slot_here && bank0_here && bank1_here) slot_with_banks[port]++;
      end
    end
  end

  task automatic wait_steps(input int limit);
    longint start = cycle;
    while ((step_queue.size() != 0 || s_step_valid || step_results < steps_offered) &&
           cycle - start < limit)
      @(posedge clk);
    if (step_queue.size() != 0 || step_results < steps_offered)
      fail($sformatf("%0d steps waiting and %0d of %0d answered after %0d cycles",
                     step_queue.size(), step_results, steps_offered, cycle - start));
  endtask

  // Wait for the step's lookups, up to a limit, and give the wait
  task automatic wait_step(input longint lookups, input int limit, output longint waited);
    longint start = cycle;
    while (step_lookups < lookups && cycle - start < limit) @(posedge clk);
    waited = cycle - start;
  endtask

  // A port that is not held gives back its last places at its own rate
  function automatic bit ports_draining();
    for (int port = 0; port < 4; port++) if (!held[port] && used[port] != 0) return 1'b1;
    return 1'b0;
  endfunction

  task automatic settle(input int limit);
    longint start = cycle;
    while ((busy || answers[0].size() != 0 || answers[1].size() != 0 || ports_draining()) &&
           cycle - start < limit)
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
    held_cap = 32;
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

  // Both banks and the aged slot aimed at one port at its limit. Port 2
  // takes a read every third cycle, both LF lanes offer lookups for it in
  // both banks, and steps split between ports 2 and 3 age while port 3 is
  // held in bursts, so the slot takes its port 2 places beside the banks'
  // picks. The modelled queue must never pass the last place.
  task automatic port_limit();
    localparam int RUN_CYCLES = 20000;
    longint start;
    drain_period[2] = 3;
    for (int n = 0; n < 4; n++) begin
      lf_buckets[0].push_back(bucket_for(2, n % 2, 20000, n));
      lf_buckets[1].push_back(bucket_for(2, (n + 1) % 2, 30000, n));
    end
    for (int n = 0; n < 600; n++) begin
      automatic longint low = bucket_for(2, n % 2, 5000, n);
      automatic longint high = (n % 3 == 2) ? bucket_for(2, (n + 1) % 2, low + 1, 0) :
          bucket_for(3, (n / 2) % 2, low + 1, 0);
      step_queue.push_back('{low, high});
    end
    stream_contexts = 24;
    lf_on = 1'b1;
    start = cycle;
    while (cycle - start < RUN_CYCLES) begin
      held[3] = ((cycle - start) % 600) < 300;
      @(posedge clk);
    end
    held[3] = 1'b0;
    lf_on = 1'b0;
    wait_steps(20000);
    settle(5000);
    $display("port 2 at its limit for %0d cycles: most places a cycle %0d, most held %0d (open up to %0d, last place %0d)",
             RUN_CYCLES, picked_most[2], used_most[2], OPEN_LIMIT, PICK_LIMIT);
    $display("steps %0d, aged slot loads %0d, cycles with the slot and both banks on port 2: %0d",
             step_results, slot_loads, slot_with_banks[2]);
    if (slot_loads == 0) fail("no step went through the aged slot");
    if (slot_with_banks[2] == 0) fail("the slot and both banks never took places on port 2 together");
    if (lf_answers != lf_offered)
      fail($sformatf("%0d LF answers for %0d LF steps", lf_answers, lf_offered));
  endtask

  // LF pairs of repeat seeds: both lanes offer rows r and r + 1 of one bucket
  // of port 3 in the same cycle for thousands of cycles, first with port 3
  // taking a read every cycle, then every second cycle, at its limit. Each
  // pair is one place and one lookup, so the port's count comes back to
  // zero. A pair is formed only while the crossing queue has a place for
  // the partner's answer, and that place is held from the pairing to the
  // answer, so at the limit most offers go as two lookups.
  task automatic lf_pairs();
    localparam int RUN_CYCLES = 3000;
    longint pairs_fast;
    for (int n = 0; n < 4; n++) begin
      lf_buckets[0].push_back(bucket_for(3, n % 2, 40000, n));
      lf_buckets[1].push_back(bucket_for(3, n % 2, 40000, n));
    end
    pairs_on = 1'b1;
    lf_on = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk);
    pairs_fast = pairs;
    drain_period[3] = 2;
    repeat (RUN_CYCLES) @(posedge clk);
    lf_on = 1'b0;
    settle(5000);
    $display("LF pairs on port 3: %0d pairs at a read a cycle and %0d at its limit, of %0d offers in one bucket",
             pairs_fast, pairs - pairs_fast, same_bucket);
    $display("%0d LF steps, %0d places and %0d lookups on port 3, %0d held at rest", lf_offered,
             picks_of_port[3], lookups_of_port[3], used[3]);
    if (pairs < RUN_CYCLES / 2) fail($sformatf("only %0d pairs in %0d cycles", pairs, 2 * RUN_CYCLES));
    if (picks_of_port[3] != lookups_of_port[3])
      fail($sformatf("%0d places taken on port 3 for %0d lookups", picks_of_port[3],
                     lookups_of_port[3]));
    if (lf_answers != lf_offered)
      fail($sformatf("%0d LF answers for %0d LF steps", lf_answers, lf_offered));
  endtask

  // Two full ports with split steps aging, then a held port released while
  // a split step sits in the aged slot. Every step must finish.
  task automatic split_aging();
    longint start;
    drain_period[1] = 2;
    drain_period[3] = 2;
    drain_phase[3] = 1;
    for (int n = 0; n < 4; n++) begin
      lf_buckets[0].push_back(bucket_for(1, n % 2, 20000, n));
      lf_buckets[1].push_back(bucket_for(3, n % 2, 30000, n));
    end
    for (int n = 0; n < 400; n++) begin
      automatic longint low = bucket_for(1, n % 2, 5000, n);
      step_queue.push_back('{low, bucket_for(3, (n / 2) % 2, low + 1, 0)});
    end
    stream_contexts = 32;
    lf_on = 1'b1;
    wait_steps(40000);
    lf_on = 1'b0;
    $display("two full ports: %0d steps answered, %0d through the aged slot, cycle %0d",
             step_results, slot_loads, cycle);
    if (slot_loads == 0) fail("no split step aged into the slot");
    settle(5000);

    // Port 3 full of reads that it does not take
    held[3] = 1'b1;
    used[3] = PICK_LIMIT;
    for (int n = 0; n < 8; n++) begin
      automatic longint low = bucket_for(1, n % 2, 7000, n);
      step_queue.push_back('{low, bucket_for(3, n % 2, low + 1, 0)});
    end
    start = cycle;
    while (!(dut.u_pick.slot_valid_reg && (dut.u_pick.slot_low_held_reg ||
                                          dut.u_pick.slot_high_held_reg)) &&
           cycle - start < 2000)
      @(posedge clk);
    if (!dut.u_pick.slot_valid_reg) fail("no split step reached the aged slot while port 3 was held");
    else $display("split step in the aged slot %0d cycles after port 3 was held", cycle - start);
    repeat (2000) @(posedge clk);
    if (step_results >= steps_offered && step_queue.size() == 0)
      fail("the steps finished while port 3 was held");
    held[3] = 1'b0;
    start = cycle;
    wait_steps(4000);
    $display("port 3 released: every step answered %0d cycles later", cycle - start);
    settle(5000);
  endtask

  // Port 0 held for 5,000 cycles while 20 contexts wait with steps split
  // between port 0 and the others. LF lookups for ports 1 to 3 must keep the
  // rate they had before the hold.
  task automatic held_split();
    longint counted;
    longint start;
    real rate_before;
    real rate_held;
    for (int n = 0; n < 6; n++) begin
      lf_buckets[0].push_back(bucket_for(1 + n % 3, n % 2, 20000, n));
      lf_buckets[1].push_back(bucket_for(1 + (n + 1) % 3, (n + 1) % 2, 30000, n));
    end
    lf_on = 1'b1;
    repeat (200) @(posedge clk);
    counted = lf_lookups_of_bank[0] + lf_lookups_of_bank[1];
    start = cycle;
    repeat (2000) @(posedge clk);
    rate_before = real'(lf_lookups_of_bank[0] + lf_lookups_of_bank[1] - counted) /
        real'(cycle - start);

    held[0] = 1'b1;
    used[0] = PICK_LIMIT;
    for (int n = 0; n < 20; n++) begin
      automatic longint low = bucket_for(0, n % 2, 5000, n);
      step_queue.push_back('{low, bucket_for(1 + n % 3, (n / 2) % 2, low + 1, 0)});
    end
    stream_contexts = 20;
    repeat (1000) @(posedge clk);
    counted = lf_lookups_of_bank[0] + lf_lookups_of_bank[1];
    start = cycle;
    repeat (HOLD_CYCLES - 1000) @(posedge clk);
    rate_held = real'(lf_lookups_of_bank[0] + lf_lookups_of_bank[1] - counted) /
        real'(cycle - start);
    $display("LF lookups for ports 1 to 3: %0.3f a cycle before, %0.3f with port 0 held and %0d split steps waiting",
             rate_before, rate_held, steps_offered - step_results);
    if (rate_held < 0.9 * rate_before)
      fail($sformatf("LF rate fell from %0.3f to %0.3f while port 0 was held", rate_before,
                     rate_held));
    held[0] = 1'b0;
    lf_on = 1'b0;
    wait_steps(5000);
    settle(5000);
    if (lf_answers != lf_offered)
      fail($sformatf("%0d LF answers for %0d LF steps", lf_answers, lf_offered));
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
      MODE_PORT_LIMIT: port_limit();
      MODE_LF_PAIRS: lf_pairs();
      MODE_SPLIT_AGING: split_aging();
      MODE_HELD_SPLIT: held_split();
      default: held_port(2, 0);
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * ((MODE >= MODE_PORT_LIMIT) ? 400000 : 200000));
    $display("TEST FAILED: time limit");
    $finish;
  end

endmodule

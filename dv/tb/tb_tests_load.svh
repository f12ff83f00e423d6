// Top-level tests under load and against fast host responses (included in tb)

  // Port activity

  // Windows start within a cycle or two of the hold's edges, which the phase test allows
  localparam int PORT_WINDOW = 500;

  // While one port is held, another port must take a read in a window whose start finds
  // this many reads in flight on the ports not held (or in which its ARVALID rose). Each
  // return frees a context or walk whose next miss goes to a given port with a chance of
  // about one in four, so with 24 of them a silent port means a held-up lookup and not
  // chance (the odds are below one in a thousand). The ports taken together are checked
  // from 8 reads in flight.
  localparam int PENDING_PORT = 24;
  localparam int PENDING_ANY = 8;

  // The release tests also ask, from PENDING_PORT reads in flight on the ports not held,
  // for half as many reads on those ports in the window. Each of those reads returns inside
  // the window, and three in four of the next misses go to a free port, so a cluster that
  // goes on with its other work takes about three quarters. The rules above pass a cluster
  // whose reads on the free ports stop within one window, because the window after it
  // starts with none in flight.
  localparam int FOLLOW_PERCENT = 50;

  typedef struct {
    longint start;
    int handshakes[4];
    int arvalid[4];
    int inflight[4];
  } port_window_t;

  int port_inflight[4];
  longint port_slverr[4];
  longint slverr_multi_cycles;
  int slverr_most_ports;
  bit window_watch;
  bit window_restart;
  port_window_t window_now;
  port_window_t port_windows[$];

  // Reads taken by a held port once its ARREADY is low (the model drops it a cycle after
  // the hold is set)
  longint hold_set_cycle;
  longint held_port_reads;

  // A released port's first read, and its reads in the RELEASE_BOUND cycles after the
  // release. Marked by hold_port_low, -1 where no port was released.
  localparam longint RELEASE_BOUND = 1000;
  longint release_mark[4] = '{-1, -1, -1, -1};
  longint release_first[4];
  int release_reads[4];

  // Host write addresses with the cycle of their AW handshake
  bit aw_log_on;
  longint aw_log_cycle[$];
  longint aw_log_addr[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (port_inflight[p]) port_inflight[p] = 0;
    end else begin
      automatic int slverr_ports = 0;
      if (window_restart || (window_watch && cycle - window_now.start >= PORT_WINDOW)) begin
        if (!window_restart) port_windows.push_back(window_now);
        window_restart = 0;
        window_now.start = cycle;
        foreach (window_now.handshakes[p]) begin
          window_now.handshakes[p] = 0;
          window_now.arvalid[p] = 0;
          window_now.inflight[p] = port_inflight[p];
        end
      end
      for (int p = 0; p < 4; p++) begin
        if (mem_arvalid[p]) window_now.arvalid[p]++;
        if (mem_arvalid[p] && mem_arready[p]) begin
          port_inflight[p]++;
          window_now.handshakes[p]++;
          if (p == dram_ar_hold_port && dram_ar_hold_pct == 100 && cycle > hold_set_cycle + 1)
            held_port_reads++;
          if (release_mark[p] >= 0 && cycle > release_mark[p]) begin
            if (release_first[p] < 0) release_first[p] = cycle;
            if (cycle <= release_mark[p] + RELEASE_BOUND) release_reads[p]++;
          end
        end
        if (mem_rvalid[p] && mem_rready[p]) begin
          port_inflight[p]--;
          if (mem_rresp[p] == 2'b10) begin
            port_slverr[p]++;
            slverr_ports++;
          end
        end
      end
      if (slverr_ports >= 2) slverr_multi_cycles++;
      if (slverr_ports > slverr_most_ports) slverr_most_ports = slverr_ports;
      if (aw_log_on && host_awvalid && host_awready) begin
        aw_log_cycle.push_back(cycle);
        aw_log_addr.push_back(longint'(host_awaddr));
      end
    end
  end

  task automatic windows_begin();
    port_windows.delete();
    window_restart = 1;
    window_watch = 1;
    @(posedge clk);
  endtask

  function automatic longint dram_reads_total();
    return dram_reads[0] + dram_reads[1] + dram_reads[2] + dram_reads[3];
  endfunction

  function automatic int line_port(longint address);
    longint line = address >> 6;
    int port = 0;
    for (int g = 0; g < 17; g++) port ^= int'((line >> (2 * g)) & 3);
    return port;
  endfunction

  // Host modes from plusargs, set before a test starts
  function automatic void host_modes();
    if ($test$plusargs("fast_b")) host.b_next_cycle = 1;
  endfunction

  function automatic void host_always_ready();
    host.awready_pct = 100;
    host.wready_pct = 100;
    host.arready_pct = 100;
    host.rvalid_pct = 100;
    host.response_delay_max = 0;
  endfunction

  // Wait for a number of DRAM reads after a mark, or fail once the deadline passes
  task automatic wait_dram_reads(longint count, longint limit, string what);
    longint target = dram_reads_total() + count;
    longint deadline = cycle + limit;
    waiting = 1;
    progress_cycle = cycle;
    while (dram_reads_total() < target) begin
      if (cycle > deadline) begin
        fail($sformatf("%0d DRAM reads not reached before %s", count, what));
        finish_test();
      end
      @(posedge clk);
    end
    waiting = 0;
  endtask

  // Engine counters against the testbench's own counts: DRAM reads, summaries, descriptors
  // and OK positions, from reset. The batches of a reset before are not in these sums.
  task automatic check_load_counters(int first_batch, bit check_positions = 1);
    longint values[8];
    longint summaries_total = 0;
    longint positions_total = 0;
    int descriptors = 0;
    wait_idle();
    repeat (COUNTER_LAG) @(posedge clk);
    read_counters(values);
    for (int b = first_batch; b < batch_total; b++) begin
      int summaries;
      int positions;
      if (!b_done[b]) continue;
      count_written(b, summaries, positions);
      summaries_total += b_count[b];
      positions_total += positions;
      descriptors++;
    end
    $display("cover: counters: %0d descriptors, %0d reads finished, %0d DRAM reads, %0d positions",
             values[0], values[1], values[5], values[7]);
    if (values[5] != seen_ar_total)
      fail($sformatf("counter 5 reads %0d, the ports took %0d AR handshakes", values[5],
                     seen_ar_total));
    if (values[0] != descriptors)
      fail($sformatf("counter 0 reads %0d, %0d descriptors completed", values[0], descriptors));
    if (values[1] != summaries_total)
      fail($sformatf("counter 1 reads %0d, the completed batches hold %0d reads", values[1],
                     summaries_total));
    if (check_positions && values[7] != positions_total)
      fail($sformatf("counter 7 reads %0d, %0d OK position records written", values[7],
                     positions_total));
  endtask

  // Held ports

  // Each hold of a test, in order: its port, first and last cycle, the reads the port took
  // with ARREADY low, and whether a read waited on it at the release
  int hold_ports[$];
  longint hold_begins[$];
  longint hold_ends[$];
  longint hold_held_reads[$];
  bit hold_release_waiting[$];

  task automatic holds_clear();
    hold_ports.delete();
    hold_begins.delete();
    hold_ends.delete();
    hold_held_reads.delete();
    hold_release_waiting.delete();
  endtask

  // Hold a port's ARREADY low for a number of cycles, then release it and mark the release
  // for the monitor
  task automatic hold_port_low(int port, longint cycles);
    hold_begins.push_back(cycle);
    hold_set_cycle = cycle;
    held_port_reads = 0;
    dram_ar_hold_port = port;
    dram_ar_hold_pct = 100;
    repeat (cycles) @(posedge clk);
    hold_ends.push_back(cycle);
    hold_ports.push_back(port);
    hold_held_reads.push_back(held_port_reads);
    hold_release_waiting.push_back(mem_arvalid[port]);
    dram_ar_hold_pct = 0;
    dram_ar_hold_port = -1;
    release_mark[port] = cycle;
    release_first[port] = -1;
    release_reads[port] = 0;
  endtask

  function automatic bit window_in_hold(port_window_t window, int k);
    return window.start + 2 >= hold_begins[k] && window.start + PORT_WINDOW <= hold_ends[k] + 2;
  endfunction

  function automatic string window_phase(port_window_t window);
    if (window.start + PORT_WINDOW <= hold_begins[0] + 2) return "before";
    foreach (hold_ports[k])
      if (window_in_hold(window, k))
        return (hold_ports.size() > 1) ? $sformatf("hold %0d", k + 1) : "hold";
    if (window.start + 2 >= hold_ends[$]) return "after";
    for (int k = 0; k + 1 < hold_ports.size(); k++)
      if (window.start + 2 >= hold_ends[k] && window.start + PORT_WINDOW <= hold_begins[k+1] + 2)
        return "between";
    return "edge";
  endfunction

  function automatic void print_port_windows();
    foreach (port_windows[w]) begin
      port_window_t window = port_windows[w];
      $display("cover: port window at %0d (%s): AR handshakes %0d %0d %0d %0d, ARVALID cycles %0d %0d %0d %0d, in flight at start %0d %0d %0d %0d",
               window.start, window_phase(window), window.handshakes[0], window.handshakes[1],
               window.handshakes[2], window.handshakes[3], window.arvalid[0], window.arvalid[1],
               window.arvalid[2], window.arvalid[3], window.inflight[0], window.inflight[1],
               window.inflight[2], window.inflight[3]);
    end
  endfunction

  // The windows inside hold k against the rules of the test plan, with the reads each other
  // port took in them beside its mean a window before the first hold
  function automatic void judge_hold(int k, bit follow = 0);
    int hold_port = hold_ports[k];
    longint hold_cycles = hold_ends[k] - hold_begins[k];
    longint hold_total[4];
    int hold_min[4];
    longint before_total[4];
    int before_windows = 0;
    int hold_windows = 0;
    int held_waiting = 0;
    foreach (hold_total[p]) begin
      hold_total[p] = 0;
      before_total[p] = 0;
      hold_min[p] = 1 << 30;
    end
    foreach (port_windows[w]) begin
      port_window_t window = port_windows[w];
      int inflight_others = 0;
      int handshakes_others = 0;
      for (int p = 0; p < 4; p++)
        if (p != hold_port) begin
          inflight_others += window.inflight[p];
          handshakes_others += window.handshakes[p];
        end
      if (window_phase(window) == "before") begin
        before_windows++;
        foreach (before_total[p]) before_total[p] += window.handshakes[p];
      end
      if (!window_in_hold(window, k)) continue;
      hold_windows++;
      held_waiting += (window.arvalid[hold_port] > 0);
      for (int p = 0; p < 4; p++) begin
        if (p == hold_port) continue;
        hold_total[p] += window.handshakes[p];
        if (window.handshakes[p] < hold_min[p]) hold_min[p] = window.handshakes[p];
        if (window.handshakes[p] == 0 &&
            (window.arvalid[p] > 0 || inflight_others >= PENDING_PORT))
          fail($sformatf("port %0d took no read in the window at %0d while port %0d was held, %s %0d",
                         p, window.start, hold_port, "other ports' reads in flight at its start",
                         inflight_others));
      end
      if (handshakes_others == 0 && inflight_others >= PENDING_ANY)
        fail($sformatf("no port took a read in the window at %0d while port %0d was held (%0d %s)",
                       window.start, hold_port, inflight_others,
                       "reads in flight on the others at its start"));
      if (follow && inflight_others >= PENDING_PORT &&
          100 * handshakes_others < FOLLOW_PERCENT * inflight_others)
        fail($sformatf("the ports not held took %0d reads in the window at %0d while port %0d was held, %s %0d",
                       handshakes_others, window.start, hold_port,
                       "fewer than half the reads in flight on them at its start,", inflight_others));
    end
    $display("cover: port %0d ARREADY held low from cycle %0d for %0d cycles, %0d full windows",
             hold_port, hold_begins[k], hold_cycles, hold_windows);
    for (int p = 0; p < 4; p++)
      if (p != hold_port)
        $display("cover: port %0d took %0d reads during the hold (fewest in a window %0d), %0d a window before it",
                 p, hold_total[p], hold_min[p],
                 (before_windows > 0) ? before_total[p] / before_windows : 0);
    if (hold_windows < hold_cycles / PORT_WINDOW - 1)
      fail($sformatf("only %0d windows inside the hold", hold_windows));
    if (held_waiting == 0) fail($sformatf("no read waited on port %0d during its hold", hold_port));
    if (hold_held_reads[k] != 0)
      fail($sformatf("port %0d took %0d reads while its ARREADY was held low", hold_port,
                     hold_held_reads[k]));
  endfunction

  // A released port must take a read within RELEASE_BOUND cycles. A read must wait on it at
  // the release, or the release tests nothing.
  function automatic void judge_release(int k);
    int port = hold_ports[k];
    longint first = release_first[port];
    $display("cover: port %0d released at cycle %0d with a read waiting %0d, first read %0d cycles later, %0d reads in the %0d cycles after the release",
             port, hold_ends[k], hold_release_waiting[k], (first < 0) ? -1 : first - hold_ends[k],
             release_reads[port], RELEASE_BOUND);
    if (!hold_release_waiting[k])
      fail($sformatf("no read waited on port %0d at its release at cycle %0d", port, hold_ends[k]));
    else if (first < 0 || first - hold_ends[k] > RELEASE_BOUND)
      fail($sformatf("port %0d took no read within %0d cycles of its release at cycle %0d with a read waiting",
                     port, RELEASE_BOUND, hold_ends[k]));
  endfunction

  // Batches of the hold tests. The locate-heavy mix gives one SMEM batch in four, and the
  // mixed one alternates SMEM and locate batches over the rings.
  task automatic post_hold_batches(string mix, int rings, int batches_per_ring,
                                   int reads_per_batch, int locate_reads, int cap);
    int id;
    for (int b = 0; b < batches_per_ring; b++)
      for (int q = 0; q < rings; q++) begin
        bit smem = (mix == "smem") || (mix == "mixed" ? (b + q) % 2 == 0 : b % 4 == 3);
        if (smem)
          post(id, q, kn_model_batch_make(index, JOB_SMEM, reads_per_batch, $urandom,
                                          READS_NO_N), 19);
        else
          post(id, q, kn_model_batch_make(index, JOB_LOCATE, locate_reads, $urandom,
                                          READS_REPEATS), 19, cap);
      end
  endtask

  // One port's ARREADY held low for a stretch in the middle of a locate-heavy or an SMEM
  // mix. AR handshakes are counted per port in windows of 500 cycles before, during and
  // after the hold.
  task automatic test_port_hold();
    string mix = "locate";
    int hold_port = 0;
    longint hold_cycles = 5000;
    longint warm_reads = 1500;
    int batches_per_ring = 1;
    int reads_per_batch = 8;
    int rings = 4;
    int cap = 16;
    void'($value$plusargs("hold_mix=%s", mix));
    void'($value$plusargs("hold_port=%d", hold_port));
    void'($value$plusargs("hold_cycles=%d", hold_cycles));
    void'($value$plusargs("warm_reads=%d", warm_reads));
    void'($value$plusargs("hold_batches=%d", batches_per_ring));
    void'($value$plusargs("hold_reads=%d", reads_per_batch));
    void'($value$plusargs("hold_rings=%d", rings));
    void'($value$plusargs("hold_cap=%d", cap));
    start_engine(rings);
    post_hold_batches(mix, rings, batches_per_ring, reads_per_batch, reads_per_batch, cap);

    // Reference windows, then the hold
    wait_dram_reads(warm_reads, 400000, "the hold");
    holds_clear();
    windows_begin();
    repeat (4 * PORT_WINDOW) @(posedge clk);
    hold_port_low(hold_port, hold_cycles);
    if (pending_total() == 0) fail("the work ran out before the hold ended");
    repeat (4 * PORT_WINDOW) @(posedge clk);
    window_watch = 0;

    print_port_windows();
    judge_hold(0);
    wait_batches();
    check_load_counters(0);
  endtask

  // Two holds on an SMEM and locate mix: a second port is held while the first one's
  // backlog still drains. Each hold is judged as in test_port_hold and by FOLLOW_PERCENT, and
  // each released port must take reads again.
  task automatic test_port_hold_release();
    string mix = "mixed";
    int first_port = 2;
    int second_port = 0;
    longint first_cycles = 5000;
    longint second_cycles = 3000;
    longint gap = 1000;
    longint warm_reads = 1500;
    int batches_per_ring = 1;
    int reads_per_batch = 8;
    int locate_reads;
    int rings = 4;
    int cap = 16;
    bit drain_waiting;
    int drain_inflight;
    void'($value$plusargs("hold_mix=%s", mix));
    void'($value$plusargs("hold_port=%d", first_port));
    void'($value$plusargs("hold_port2=%d", second_port));
    void'($value$plusargs("hold_cycles=%d", first_cycles));
    void'($value$plusargs("hold2_cycles=%d", second_cycles));
    void'($value$plusargs("hold_gap=%d", gap));
    void'($value$plusargs("warm_reads=%d", warm_reads));
    void'($value$plusargs("hold_batches=%d", batches_per_ring));
    void'($value$plusargs("hold_reads=%d", reads_per_batch));
    locate_reads = reads_per_batch;
    void'($value$plusargs("hold_locate_reads=%d", locate_reads));
    void'($value$plusargs("hold_rings=%d", rings));
    void'($value$plusargs("hold_cap=%d", cap));
    if (first_port == second_port) begin
      fail("the two holds must be on different ports");
      return;
    end
    start_engine(rings);
    post_hold_batches(mix, rings, batches_per_ring, reads_per_batch, locate_reads, cap);

    // Reference windows, the first hold, a gap while its backlog drains, the second hold
    wait_dram_reads(warm_reads, 400000, "the first hold");
    holds_clear();
    windows_begin();
    repeat (4 * PORT_WINDOW) @(posedge clk);
    hold_port_low(first_port, first_cycles);
    if (pending_total() == 0) fail("the work ran out before the first hold ended");
    repeat (gap) @(posedge clk);
    drain_waiting = mem_arvalid[first_port];
    drain_inflight = port_inflight[first_port];
    $display("cover: second hold starts %0d cycles after the first release, port %0d has %0d reads in flight, a read waiting %0d and took %0d reads since its release",
             gap, first_port, drain_inflight, drain_waiting, release_reads[first_port]);
    if (!drain_waiting && drain_inflight == 0)
      fail($sformatf("port %0d had no read waiting or in flight when the second hold began",
                     first_port));
    hold_port_low(second_port, second_cycles);
    if (pending_total() == 0) fail("the work ran out before the second hold ended");
    repeat (4 * PORT_WINDOW) @(posedge clk);
    window_watch = 0;

    print_port_windows();
    judge_hold(0, 1);
    judge_hold(1, 1);
    judge_release(0);
    judge_release(1);
    wait_batches();
    check_load_counters(0);
  endtask

  // Abort of two rings while every port has most of its reads in flight
  task automatic test_locate_abort_inflight();
    int id;
    int ring_ids[4][$];
    int aborted[2] = '{1, 2};
    int inflight_min = (2 * PORT_IDS * 3) / 4;
    longint deadline;
    bit reached;
    start_engine(4, 6, 6);
    for (int b = 0; b < 8; b++)
      for (int q = 0; q < 4; q++) begin
        if (q == 3 && b % 3 == 0)
          post(id, q, kn_model_batch_make(index, JOB_COUNT, $urandom_range(32, 8), $urandom, 0));
        else
          post(id, q, kn_model_batch_make(index, JOB_LOCATE, $urandom_range(16, 4), $urandom,
                                          (b % 2) ? READS_REPEATS : 0), 19, (q == 1) ? 60 : 30);
        ring_ids[q].push_back(id);
      end

    // Abort once every port has its reads in flight, both rings in consecutive writes
    service_completions();
    deadline = cycle + 400000;
    reached = 0;
    waiting = 1;
    progress_cycle = cycle;
    while (!reached && cycle < deadline) begin
      @(posedge clk);
      reached = 1;
      foreach (port_inflight[p]) if (port_inflight[p] < inflight_min) reached = 0;
    end
    waiting = 0;
    if (!reached) begin
      fail($sformatf("the ports never had %0d reads in flight each", inflight_min));
      return;
    end
    foreach (aborted[i])
      for (int j = 0; j < ring_pending[aborted[i]].size(); j++) begin
        int pending_id = ring_pending[aborted[i]][j];
        b_status[pending_id] = ST_ABORTED;
        b_abort_ok[pending_id] = 1;
        b_either_ok[pending_id] = 1;
      end
    $display("cover: rings 1 and 2 aborted at cycle %0d with reads in flight per port %0d %0d %0d %0d of %0d",
             cycle, port_inflight[0], port_inflight[1], port_inflight[2], port_inflight[3],
             2 * PORT_IDS);
    axil.write(ring_reg(1, `KN_RREG_CONTROL), 3);
    axil.write(ring_reg(2, `KN_RREG_CONTROL), 3);
    $display("cover: reads in flight per port after both abort writes %0d %0d %0d %0d",
             port_inflight[0], port_inflight[1], port_inflight[2], port_inflight[3]);

    foreach (aborted[i]) begin
      int aborted_batches;
      int mixed_batches;
      int aborted_reads;
      int q = aborted[i];
      wait_abort_done(q);
      check_aborted_ring(q);
      check_abort_order(ring_ids[q], aborted_batches, mixed_batches, aborted_reads);
      $display("cover: ring %0d completed %0d batches ABORTED, %0d of them mixed, %0d reads ABORTED",
               q, aborted_batches, mixed_batches, aborted_reads);
      if (aborted_batches == 0) fail($sformatf("the abort of ring %0d reached no open batch", q));
    end
    check_ring_stopped(1);
    wait_batches();
    check_ring_clean(0);
    check_ring_clean(3);

    // Both rings locate again after CLEAR, beside a busy ring 0
    ring_recover(1);
    ring_recover(2);
    post(id, 0, kn_model_batch_make(index, JOB_LOCATE, 16, $urandom, READS_REPEATS), 19, 60);
    post(id, 1, kn_model_batch_make(index, JOB_LOCATE, 16, $urandom, READS_REPEATS), 19, 60);
    post(id, 2, kn_model_batch_make(index, JOB_SMEM, 16, $urandom, 0), 19);
    wait_batches();
    for (int q = 0; q < 3; q++) check_ring_clean(q);
    wait_idle();
  endtask

  // A bucket line on a given port that the search of some but not all reads reads
  function automatic longint search_line_on_port(chandle batch, int min_len, int port);
    longint lines = (idx_c[4] >> 7) + 1;
    for (int attempt = 0; attempt < 400; attempt++) begin
      longint line = idx_bucket_base + 64 * longint'($urandom_range(32'(lines - 1)));
      int hits = 0;
      if (line_port(line) != port || dram_error_line.exists(line)) continue;
      dram_error_line[line] = 1;
      for (int read = 0; read < kn_model_batch_read_count(batch); read++) begin
        int smems;
        int steps;
        if (smem_path_fails(batch, read, min_len, smems, steps) == 1) hits++;
      end
      dram_error_line.delete(line);
      if (hits >= 1 && hits < kn_model_batch_read_count(batch)) return line;
    end
    return -1;
  endfunction

  // The bucket line of an LF step on a given port, in the walk of some position past the first
  function automatic longint walk_line_on_port(chandle batch, int cap, int port);
    longint rows[$];
    longint mask = (longint'(1) << sample_shift) - 1;
    model_rows(batch, cap, rows);
    for (int i = 1; i < rows.size(); i++) begin
      longint row = rows[i];
      for (int t = 0; t < 1000; t++) begin
        longint line;
        if ((row & mask) == 0 || row == idx_primary) break;
        line = idx_bucket_base + 64 * (row >> 7);
        if (t > 0 && line_port(line) == port && !dram_error_line.exists(line)) return line;
        row = kn_model_lf(index, row);
      end
    end
    return -1;
  endfunction

  // SLVERR on search and walk lines of every port, with returns gated into bursts so that
  // error responses meet on several ports in one cycle
  task automatic test_locate_slverr_ports();
    int id;
    int ring_ids[4][$];
    chandle large_batches[4];
    longint lines[$];
    int read_hits;
    int position_hits;
    start_engine(4);
    for (int q = 0; q < 4; q++) begin
      large_batches[q] = kn_model_batch_make(index, JOB_LOCATE, 24, $urandom,
                                             (q % 2) ? (READS_NO_N | READS_REPEATS) : READS_NO_N);
      kn_model_batch_params(large_batches[q], 19, 30);
    end
    for (int p = 0; p < 4; p++) begin
      longint search = -1;
      longint walk = -1;
      for (int i = 0; i < 4 && search < 0; i++)
        search = search_line_on_port(large_batches[(p+i)%4], 19, p);
      for (int i = 1; i < 5 && walk < 0; i++)
        walk = walk_line_on_port(large_batches[(p+i)%4], 30, p);
      if (search < 0 || walk < 0) begin
        fail($sformatf("no search or walk line found on port %0d", p));
        return;
      end
      dram_error_line[search] = 1;
      dram_error_line[walk] = 1;
      lines.push_back(search);
      lines.push_back(walk);
    end
    dram_r_gate_period = 600;
    dram_r_gate_open = 60;

    for (int b = 0; b < 6; b++)
      for (int q = 0; q < 4; q++) begin
        if (b == 2) post(id, q, large_batches[q], 19, 30);
        else post(id, q, kn_model_batch_make(index, JOB_LOCATE, $urandom_range(8, 1), $urandom,
                                             0), 19, 30);
        b_partial_ok[id] = 1;
        ring_ids[q].push_back(id);
      end
    wait_batches();
    dram_r_gate_period = 0;

    read_hits = 0;
    position_hits = 0;
    for (int q = 0; q < 4; q++) begin
      int ring_hits = 0;
      for (int i = 0; i < ring_ids[q].size(); i++) begin
        int count;
        count_statuses(ring_ids[q][i], ST_MEM_ERROR, count);
        read_hits += count;
        ring_hits += count + b_pos_errors[ring_ids[q][i]];
        position_hits += b_pos_errors[ring_ids[q][i]];
      end
      if (ring_hits > 0) check_ring_error(q, ST_MEM_ERROR);
      else check_ring_clean(q);
    end
    $display("cover: MEM_ERROR reads %0d, MEM_ERROR positions %0d, SLVERR per port %0d %0d %0d %0d",
             read_hits, position_hits, port_slverr[0], port_slverr[1], port_slverr[2],
             port_slverr[3]);
    $display("cover: %0d cycles with SLVERR on two or more ports, at most %0d ports in one cycle",
             slverr_multi_cycles, slverr_most_ports);
    if (read_hits == 0 || position_hits == 0)
      fail("no locate read or no walk reached a failing line");
    foreach (port_slverr[p])
      if (port_slverr[p] == 0) fail($sformatf("port %0d gave no SLVERR", p));
    if (slverr_multi_cycles == 0) fail("SLVERR never came on two ports in one cycle");
    wait_idle();

    // The large batches again without errors
    dram_error_line.delete();
    for (int q = 0; q < 4; q++) post(id, q, large_batches[q], 19, 30);
    wait_batches();
    wait_idle();
  endtask

  // Reset in mid-traffic: with +hold_port=N while that port's ARREADY is held low, with
  // +reset_on_write in the cycle after a result write's W handshake, when its response
  // is due. A register access is made in the first cycle after reset, then a clean run.
  task automatic test_reset_load();
    int id;
    int first_clean;
    int hold_port = -1;
    bit on_write;
    bit waiting_read;
    longint writes_before;
    void'($value$plusargs("hold_port=%d", hold_port));
    on_write = $test$plusargs("reset_on_write");
    start_engine(4);
    for (int q = 0; q < 4; q++)
      for (int b = 0; b < 2; b++)
        if (q == 3) post(id, q, kn_model_batch_make(index, JOB_COUNT, 64, $urandom, 0));
        else post(id, q, kn_model_batch_make(index, JOB_LOCATE, 24, $urandom, READS_REPEATS), 19,
                  60);
    wait_dram_reads(300, 400000, "the reset");
    if (hold_port >= 0) begin
      dram_ar_hold_port = hold_port;
      dram_ar_hold_pct = 100;
      repeat ($urandom_range(3000, 1000)) @(posedge clk);
    end
    if (on_write) begin
      longint deadline = cycle + 400000;
      writes_before = host.write_beats;
      while (host.write_beats < writes_before + 20 && cycle < deadline) @(posedge clk);
      while (!(host_wvalid && host_wready) && cycle < deadline) @(posedge clk);
      if (cycle >= deadline) fail("no result write before the reset");
    end
    waiting_read = (hold_port >= 0) && mem_arvalid[hold_port];
    $display("cover: reset at cycle %0d, reads in flight per port %0d %0d %0d %0d, %0d host write beats, read waiting on held port %0d",
             cycle, port_inflight[0], port_inflight[1], port_inflight[2], port_inflight[3],
             host.write_beats, waiting_read);
    if (hold_port >= 0 && !waiting_read)
      fail($sformatf("no read waited on port %0d when the reset came", hold_port));
    reset_engine(8, 1);
    dram_ar_hold_pct = 0;
    dram_ar_hold_port = -1;

    if (irq !== 1'b0) fail("irq high after reset");
    axil.read_check(`KN_REG_IRQ_STATUS, 0);
    for (int q = 0; q < 4; q++) begin
      axil.read_check(ring_reg(q, `KN_RREG_PROD), 0, 32'hffff);
      axil.read_check(ring_reg(q, `KN_RREG_CONS), 0, 32'hffff);
      axil.read_check(ring_reg(q, `KN_RREG_CPL_PROD), 0, 32'hffff);
      axil.read_check(ring_reg(q, `KN_RREG_CONTROL), 0, 3);
      axil.read_check(ring_reg(q, `KN_RREG_STATUS), 0, 32'h0000_ff07);
    end
    wait_idle();

    // Clean run on the same index
    first_clean = batch_total;
    axil.write(`KN_REG_IRQ_ENABLE, 32'hffff_ffff);
    program_index(index);
    for (int q = 0; q < 3; q++) ring_setup(q);
    post(id, 0, genome_batch(JOB_LOCATE, 16, 24, 80), 19, 20);
    post(id, 1, kn_model_batch_make(index, JOB_COUNT, 64, $urandom, 0));
    post(id, 2, genome_batch(JOB_SMEM, 16, 24, 80), 19);
    wait_batches();
    check_load_counters(first_clean);
  endtask

  // A mix of one- to three-read batches of short genome reads on every ring, so that epochs
  // finish and are taken again back to back. The host is always ready and answers every write in the next cycle.
  task automatic test_ret_fast_b();
    int id;
    int per_ring = 4;
    void'($value$plusargs("per_ring=%d", per_ring));
    start_engine(16, 6, 6);
    host_always_ready();
    host.b_next_cycle = 1;
    for (int b = 0; b < per_ring; b++)
      for (int q = 0; q < 16; q++)
        case ((b + q) % 3)
          0: post(id, q, genome_batch(JOB_COUNT, $urandom_range(3, 1), 20, 60));
          1: post(id, q, genome_batch(JOB_SMEM, $urandom_range(3, 1), 24, 60), 19);
          default: post(id, q, genome_batch(JOB_LOCATE, $urandom_range(3, 1), 24, 60), 19, 8);
        endcase
    wait_batches();
    $display("cover: %0d batches over %0d epochs, %0d write responses in the cycle after their write of %0d write beats",
             batch_total, EPOCHS, host.b_next_cycle_responses, host.write_beats);
    if (host.b_next_cycle_responses == 0) fail("no write response came in the cycle after its write");
    check_load_counters(0);
  endtask

  // One-read batches of short genome reads posted with one doorbell a ring, so that a
  // batch's completion record and the next batch's first records are written in the same
  // stretch of cycles
  task automatic test_ret_race();
    int id;
    int per_ring = 24;
    int ring_ids[4][$];
    int overlaps;
    int close_pairs;
    longint closest;
    start_engine(4, 6, 6);
    host_always_ready();
    host.b_next_cycle = 1;
    aw_log_on = 1;
    for (int q = 0; q < 4; q++) begin
      for (int b = 0; b < per_ring; b++) begin
        int job = (b + q) % 3;
        prepare(id, q, genome_batch(job, 1, 24, 48), (job == JOB_COUNT) ? 0 : 19,
                (job == JOB_LOCATE) ? 4 : 0);
        ring_post(id, 0);
        ring_ids[q].push_back(id);
      end
      ring_doorbell(q);
    end
    wait_batches();
    aw_log_on = 0;

    // Gap from each completion record's write to the next batch's first result write
    overlaps = 0;
    close_pairs = 0;
    closest = 1 << 30;
    for (int q = 0; q < 4; q++)
      for (int i = 0; i + 1 < ring_ids[q].size(); i++) begin
        int earlier = ring_ids[q][i];
        int later = ring_ids[q][i+1];
        longint completion_address = cpl_base(q) + 32 * (b_seq[earlier] % (1 << cpl_size_log2[q]));
        longint completion_cycle = -1;
        longint first_cycle = -1;
        longint gap;
        foreach (aw_log_addr[j]) begin
          if (aw_log_addr[j] == completion_address && completion_cycle < 0)
            completion_cycle = aw_log_cycle[j];
          if (aw_log_addr[j] >= b_res_addr[later] &&
              aw_log_addr[j] < b_res_addr[later] + b_res_size[later] && first_cycle < 0)
            first_cycle = aw_log_cycle[j];
        end
        if (completion_cycle < 0 || first_cycle < 0) begin
          fail($sformatf("ring %0d: no write seen for the completion of batch %0d or the results of batch %0d",
                         q, earlier, later));
          continue;
        end
        gap = first_cycle - completion_cycle;
        if (gap < 0) overlaps++;
        if (gap > -16 && gap < 16) close_pairs++;
        if ((gap < 0 ? -gap : gap) < closest) closest = gap < 0 ? -gap : gap;
      end
    $display("cover: %0d batch pairs whose next first result write came before the completion write, %0d within 16 cycles of it, closest %0d cycles",
             overlaps, close_pairs, closest);
    if (overlaps == 0 && close_pairs == 0)
      fail("no completion write met the next batch's first result write");
    check_load_counters(0);
  endtask

  // A write error in the positions of a locate batch with a large cap: the batch completes
  // WRITE_ERROR, the positions after it are dropped, and batches beside and behind it are exact
  task automatic test_ret_drop();
    string seeds[$];
    longint sizes[$];
    int id;
    int failing;
    int behind;
    int beside;
    longint stream;
    longint error_base;
    longint error_limit;
    longint dropped_before;
    longint model_positions;
    longint written_positions;
    longint first_failed_cycle;
    int late_writes;
    int ok_count;
    int other_count;
    start_engine(2);
    host.b_next_cycle = 1;
    repeat_seeds(20, 128, 8, seeds, sizes);
    if (seeds.size() < 4) begin
      fail("fewer than four 20-base seeds occur 128 times or more");
      return;
    end

    // Every write into the first SMEM's positions fails, whichever read it belongs to
    prepare(failing, 0, directed_batch(JOB_LOCATE, seeds), 19, 1023);
    stream = b_res_addr[failing] + align32(16 * b_count[failing]);
    error_base = stream + 32;
    error_limit = stream + 32 * 129;
    host.write_error_base.push_back(error_base);
    host.write_error_limit.push_back(error_limit);
    b_status[failing] = ST_WRITE_ERROR;
    aw_log_on = 1;
    dropped_before = cover_pos_dropped;
    ring_post(failing);
    post(behind, 0, directed_batch(JOB_LOCATE, seeds), 19, 64);
    post(beside, 1, kn_model_batch_make(index, JOB_LOCATE, 12, $urandom, READS_REPEATS), 19, 60);
    wait_batches();
    aw_log_on = 0;

    // Records of the failing batch written long after its first failed write
    first_failed_cycle = -1;
    late_writes = 0;
    foreach (aw_log_addr[j])
      if (aw_log_addr[j] >= error_base && aw_log_addr[j] < error_limit) begin
        first_failed_cycle = aw_log_cycle[j];
        break;
      end
    foreach (aw_log_addr[j])
      if (first_failed_cycle >= 0 && aw_log_cycle[j] > first_failed_cycle + 1000 &&
          aw_log_addr[j] >= stream && aw_log_addr[j] < b_res_addr[failing] + b_res_size[failing] &&
          !(aw_log_addr[j] >= error_base && aw_log_addr[j] < error_limit))
        late_writes++;
    model_positions = kn_model_expect_total_records(b_handle[failing]);
    for (int read = 0; read < b_count[failing]; read++)
      model_positions -= kn_model_expect_smem_count(b_handle[failing], read);
    written_positions = 0;
    for (longint a = stream; a < b_res_addr[failing] + b_res_size[failing]; a += 32)
      if (host.peek_written(a) == 32'hffff_ffff && host.peek_byte(a + 'h0F) == 2)
        written_positions++;
    ok_count = int'(field(b_completion[failing], 'h10, 2));
    other_count = int'(field(b_completion[failing], 'h12, 2));
    $display("cover: %0d SMEMs of s %0d to %0d at cap 1023, %0d record slots placed, %0d failed writes",
             seeds.size(), sizes.min()[0], sizes.max()[0], b_records[failing],
             host.failed_write_addr.size());
    $display("cover: %0d of %0d positions written, %0d placed slots left empty, %0d records written more than 1000 cycles after the first failed write",
             written_positions, model_positions, cover_pos_dropped - dropped_before, late_writes);
    if (first_failed_cycle < 0) fail("no write reached the failing slots");
    if (model_positions - written_positions < 256)
      fail("no positions were dropped beyond the failing slots");
    if (late_writes > 0)
      fail($sformatf("%0d records written more than 1000 cycles after the batch's write error",
                     late_writes));
    if (ok_count + other_count != b_count[failing])
      fail($sformatf("WRITE_ERROR completion counts %0d OK and %0d other reads of %0d", ok_count,
                     other_count, b_count[failing]));
    check_ring_error(0, ST_WRITE_ERROR);
    check_ring_clean(1);

    // The ring goes on
    host.clear_errors();
    post(id, 0, directed_batch(JOB_LOCATE, seeds), 19, 200);
    wait_batches();

    // Dropped positions are not written, and whether they count as taken for writing is
    // not fixed, so counter 7 is not compared here
    check_load_counters(0, 0);
  endtask

  // Test names of this file; handled is 0 for any other name
  task automatic run_load_test(string name, output bit handled);
    handled = 1;
    case (name)
      "port_hold": test_port_hold();
      "port_hold_release": test_port_hold_release();
      "locate_abort_inflight": test_locate_abort_inflight();
      "locate_slverr_ports": test_locate_slverr_ports();
      "reset_load": test_reset_load();
      "ret_fast_b": test_ret_fast_b();
      "ret_race": test_ret_race();
      "ret_drop": test_ret_drop();
      default: handled = 0;
    endcase
  endtask

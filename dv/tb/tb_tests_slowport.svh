// Top-level tests with one slow DRAM port (included in tb)

  // Slow port

  // The slow port's AR handshakes in the window, bucket reads apart from 12-mer and sample
  // reads, and in each cluster's request path the places taken for that port while both
  // kinds waited for it: picks while a side read was held, side reads while picks waited
  int slow_port = -1;
  bit slow_watch;
  longint slow_cycles;
  longint slow_ready_cycles;
  longint slow_idle_cycles;
  longint slow_bucket_reads;
  longint slow_side_reads;
  longint slow_kmer_reads;
  longint slow_bucket_low;
  longint slow_bucket_high;
  longint slow_both_cycles[CLUSTERS];
  longint slow_pick_places[CLUSTERS];
  longint slow_side_places[CLUSTERS];
  longint slow_used_sum[CLUSTERS];
  longint slow_entries_sum[CLUSTERS];

  always @(posedge clk) begin
    if (rst_n && slow_watch) begin
      slow_cycles++;
      if (mem_arready[slow_port]) slow_ready_cycles++;
      if (mem_arready[slow_port] && !mem_arvalid[slow_port]) slow_idle_cycles++;
      if (mem_arvalid[slow_port] && mem_arready[slow_port]) begin
        if (longint'(mem_araddr[slow_port]) >= slow_bucket_low &&
            longint'(mem_araddr[slow_port]) < slow_bucket_high)
          slow_bucket_reads++;
        else begin
          slow_side_reads++;
          // 12-mer table: 4^12 entries of 16 bytes
          if (longint'(mem_araddr[slow_port]) >= idx_kmer_base &&
              longint'(mem_araddr[slow_port]) < idx_kmer_base + (longint'(16) << 24))
            slow_kmer_reads++;
        end
      end
    end
  end

  // Reads of the slow port in flight at the DRAM, and the cycles in which a read waits at
  // the port with ARREADY low, with a token of the port free or with none. The tokens are
  // read inside the DRAM port.
  longint slow_in_flight;
  longint slow_in_flight_sum;
  longint slow_wait_free_cycles;
  longint slow_wait_full_cycles;
  wire [3:0] slow_token_free = {
    dut.g_port[3].u_mport.token_valid,
    dut.g_port[2].u_mport.token_valid,
    dut.g_port[1].u_mport.token_valid,
    dut.g_port[0].u_mport.token_valid
  };

  // The same from the window's start to the end of the last batch
  bit slow_run;
  longint slow_run_cycles;
  longint slow_run_ready_cycles;
  longint slow_run_idle_cycles;
  longint slow_run_wait_free_cycles;
  longint slow_run_wait_full_cycles;

  always @(posedge clk) begin
    if (!rst_n) slow_in_flight = 0;
    else if (slow_port >= 0) begin
      if (mem_arvalid[slow_port] && mem_arready[slow_port]) slow_in_flight++;
      if (mem_rvalid[slow_port] && mem_rready[slow_port] && mem_rlast[slow_port])
        slow_in_flight--;
      if (slow_watch) begin
        slow_in_flight_sum += slow_in_flight;
        if (mem_arvalid[slow_port] && !mem_arready[slow_port]) begin
          if (slow_token_free[slow_port]) slow_wait_free_cycles++;
          else slow_wait_full_cycles++;
        end
      end
      if (slow_run) begin
        slow_run_cycles++;
        if (mem_arready[slow_port]) slow_run_ready_cycles++;
        if (mem_arready[slow_port] && !mem_arvalid[slow_port]) slow_run_idle_cycles++;
        if (mem_arvalid[slow_port] && !mem_arready[slow_port]) begin
          if (slow_token_free[slow_port]) slow_run_wait_free_cycles++;
          else slow_run_wait_full_cycles++;
        end
      end
    end
  end

  // Longest waits in reads of each cluster's queue for the slow port, from the request
  // path's checker
  int slow_pick_wait_most[CLUSTERS];
  int slow_side_wait_most[CLUSTERS];

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_slow
    wire [7:0] held = dut.g_cluster[c].u_cluster.u_req.hold_valid_reg;
    wire [7:0] side_go = dut.g_cluster[c].u_cluster.u_req.side_go;
    // Held picks are read from the checker rather than the request path, so that the test
    // also runs on a request path that holds none
    wire [3:0] picks_waiting = dut.g_cluster[c].u_cluster.u_req.picks_waiting | {
      dut.g_cluster[c].u_cluster.u_req.chk.g_port[3].picks_held,
      dut.g_cluster[c].u_cluster.u_req.chk.g_port[2].picks_held,
      dut.g_cluster[c].u_cluster.u_req.chk.g_port[1].picks_held,
      dut.g_cluster[c].u_cluster.u_req.chk.g_port[0].picks_held
    };
    wire [`KN_PICK_PLACES_W*4-1:0] rsv_count = dut.g_cluster[c].u_cluster.u_req.rsv_count;
    // Places counted and entries queued per port, as the checker sees them
    wire [31:0] used[4];
    wire [31:0] entries[4];

    for (genvar p = 0; p < 4; p++) begin : g_port
      assign used[p] = dut.g_cluster[c].u_cluster.u_req.chk.g_port[p].used_port;
      assign entries[p] = dut.g_cluster[c].u_cluster.u_req.chk.g_port[p].entries_port;
    end

    always @(posedge clk) begin
      if (rst_n && slow_watch) begin
        automatic bit side_held = held[slow_port] || held[4+slow_port];
        if (side_held && picks_waiting[slow_port]) slow_both_cycles[c]++;
        if (side_held)
          slow_pick_places[c] += rsv_count[`KN_PICK_PLACES_W*slow_port+:`KN_PICK_PLACES_W];
        if (picks_waiting[slow_port] && (side_go[slow_port] || side_go[4+slow_port]))
          slow_side_places[c]++;
        slow_used_sum[c] += used[slow_port];
        slow_entries_sum[c] += entries[slow_port];
      end
      if (slow_port >= 0) begin
        slow_pick_wait_most[c] = dut.g_cluster[c].u_cluster.u_req.chk.pick_wait_most[slow_port];
        slow_side_wait_most[c] = dut.g_cluster[c].u_cluster.u_req.chk.side_wait_most[slow_port];
      end
    end
  end

  // Bucket lines lie from the bucket base up to the next area of the index above it
  function automatic void slow_bucket_area();
    slow_bucket_low = idx_bucket_base;
    slow_bucket_high = 64'h7fff_ffff_ffff_ffff;
    if (idx_sample_base > idx_bucket_base && (idx_sample_base & ~longint'(63)) < slow_bucket_high)
      slow_bucket_high = idx_sample_base & ~longint'(63);
    if (idx_kmer_base > idx_bucket_base && idx_kmer_base < slow_bucket_high)
      slow_bucket_high = idx_kmer_base;
  endfunction

  // Count reads of exactly twelve bases whose 12-mer line lies on a given port: each one is
  // a 12-mer read of that port and no step
  function automatic chandle slow_kmer_batch(int port, int reads);
    string bases[$];
    string letters = "ACGT";
    while (bases.size() < reads) begin
      longint value = 0;
      string read = "";
      for (int i = 0; i < 12; i++) begin
        int code = $urandom_range(3);
        value = (value << 2) | code;
        read = {read, letters.substr(code, code)};
      end
      if (line_port(idx_kmer_base + 16 * value) == port) bases.push_back(read);
    end
    return directed_batch(JOB_COUNT, bases);
  endfunction

  // Share of the slow port that search and LF steps must keep, and the fewest cycles with
  // both kinds waiting for the test to count
  localparam int SLOW_BUCKET_PERCENT = 25;
  localparam int SLOW_BOTH_MIN = 200;

  // Most ready cycles with no read offered, in percent, for a port that ARREADY limits
  localparam int SLOW_IDLE_PERCENT = 5;

  // The interface specification's wait bounds while both kinds wait, in reads of a
  // cluster's queue, which the request path's checker asserts
  localparam int SLOW_PICK_WAIT_READS = 4 * `KN_PICK_PLACES + 3;
  localparam int SLOW_SIDE_WAIT_READS = 4 * `KN_PICK_PLACES + 6;

  // One port's ARREADY low on +slow_pct percent of cycles through a locate-heavy mix on
  // three rings, beside count batches of twelve-base reads on a fourth ring whose 12-mer
  // reads all go to that port: the bucket reads of search and LF steps keep a share of the
  // port while 12-mer and sample reads wait for it too, and every result is checked. With
  // +slow_ready_limited the window must also show a port that ARREADY limits rather than its
  // tokens: a read offered on nearly every ready cycle, and a token free on most cycles in
  // which a read waits for ARREADY.
  task automatic test_slow_port();
    int id;
    int rings = 3;
    int kmer_batches = 4;
    int kmer_reads = 256;
    int batches_per_ring = 1;
    int reads_per_batch = 16;
    int cap = 16;
    int slow_pct = 83;
    longint warm_reads = 1000;
    longint window = 20000;
    longint pick_places = 0;
    longint side_places = 0;
    longint both_cycles = 0;
    longint port_reads;
    bit ready_limited = $test$plusargs("slow_ready_limited");
    void'($value$plusargs("slow_port=%d", slow_port));
    void'($value$plusargs("slow_pct=%d", slow_pct));
    void'($value$plusargs("slow_window=%d", window));
    void'($value$plusargs("warm_reads=%d", warm_reads));
    void'($value$plusargs("hold_batches=%d", batches_per_ring));
    void'($value$plusargs("hold_reads=%d", reads_per_batch));
    void'($value$plusargs("hold_cap=%d", cap));
    void'($value$plusargs("kmer_batches=%d", kmer_batches));
    void'($value$plusargs("kmer_reads=%d", kmer_reads));
    if (slow_port < 0 || slow_port > 3) begin
      fail($sformatf("no slow port given (+slow_port=%0d)", slow_port));
      return;
    end
    start_engine(rings + 1);
    slow_bucket_area();
    dram_ar_hold_port = slow_port;
    dram_ar_hold_pct = slow_pct;
    post_hold_batches("locate", rings, batches_per_ring, reads_per_batch, reads_per_batch, cap);
    for (int b = 0; b < kmer_batches; b++) post(id, rings, slow_kmer_batch(slow_port, kmer_reads));

    wait_dram_reads(warm_reads, 400000, "the window");
    slow_watch = 1;
    slow_run = 1;
    repeat (window) @(posedge clk);
    slow_watch = 0;
    if (pending_total() == 0) fail("the work ran out before the window ended");

    foreach (slow_both_cycles[c]) begin
      both_cycles += slow_both_cycles[c];
      pick_places += slow_pick_places[c];
      side_places += slow_side_places[c];
    end
    port_reads = slow_bucket_reads + slow_side_reads;
    foreach (slow_used_sum[c])
      $display("cover: slow port %0d, cluster %0d mean places counted %0.1f, of them queued %0.1f",
               slow_port, c, real'(slow_used_sum[c]) / window,
               real'(slow_entries_sum[c]) / window);
    $display("cover: slow port %0d ready on %0d of %0d cycles (%0d with no read offered), took %0d bucket reads and %0d 12-mer and sample reads (%0d 12-mer)",
             slow_port, slow_ready_cycles, slow_cycles, slow_idle_cycles, slow_bucket_reads,
             slow_side_reads, slow_kmer_reads);
    $display("cover: slow port %0d, cluster cycles with both kinds waiting %0d, places picked then %0d, side reads then %0d",
             slow_port, both_cycles, pick_places, side_places);
    $display("cover: slow port %0d, a read waited with ARREADY low on %0d cycles, %0d of them with a token free, and %0.1f reads were in flight on average",
             slow_port, slow_wait_free_cycles + slow_wait_full_cycles, slow_wait_free_cycles,
             real'(slow_in_flight_sum) / window);
    if (both_cycles < SLOW_BOTH_MIN)
      fail($sformatf("only %0d cluster cycles with picks and side reads both waiting for port %0d",
                     both_cycles, slow_port));
    if (port_reads == 0) fail($sformatf("port %0d took no read in the window", slow_port));
    else if (100 * slow_bucket_reads < SLOW_BUCKET_PERCENT * port_reads)
      fail($sformatf("bucket reads were %0d of port %0d's %0d reads, below %0d%%",
                     slow_bucket_reads, slow_port, port_reads, SLOW_BUCKET_PERCENT));
    if (ready_limited && SLOW_IDLE_PERCENT * slow_ready_cycles < 100 * slow_idle_cycles)
      fail($sformatf("port %0d offered no read on %0d of its %0d ready cycles, so ARREADY did not limit it",
                     slow_port, slow_idle_cycles, slow_ready_cycles));
    if (ready_limited && 2 * slow_wait_free_cycles < slow_wait_free_cycles + slow_wait_full_cycles)
      fail($sformatf("a token of port %0d was free on only %0d of the %0d cycles with a read held by ARREADY",
                     slow_port, slow_wait_free_cycles,
                     slow_wait_free_cycles + slow_wait_full_cycles));
    if (100 * pick_places < SLOW_BUCKET_PERCENT * (pick_places + side_places))
      fail($sformatf("picks took %0d of %0d places of port %0d while both kinds waited",
                     pick_places, pick_places + side_places, slow_port));

    wait_batches();
    slow_run = 0;
    $display("cover: slow port %0d from the window to the last batch: %0d cycles, ready on %0d (%0d with no read offered), a read waited with ARREADY low on %0d, %0d of them with a token free",
             slow_port, slow_run_cycles, slow_run_ready_cycles, slow_run_idle_cycles,
             slow_run_wait_free_cycles + slow_run_wait_full_cycles, slow_run_wait_free_cycles);
    check_load_counters(0);
    foreach (slow_pick_wait_most[c])
      $display("cover: slow port %0d, cluster %0d longest waits in reads of its queue: picks %0d (bound %0d), side reads %0d (bound %0d)",
               slow_port, c, slow_pick_wait_most[c], SLOW_PICK_WAIT_READS,
               slow_side_wait_most[c], SLOW_SIDE_WAIT_READS);
  endtask

  // Slow-port test names; handled is 0 for any other name
  task automatic run_slowport_test(string name, output bit handled);
    handled = 1;
    case (name)
      "slow_port": test_slow_port();
      default: handled = 0;
    endcase
  endtask

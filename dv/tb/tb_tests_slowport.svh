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
        else slow_side_reads++;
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

  // The interface specification's wait bounds while both kinds wait, in reads of a
  // cluster's queue, which the request path's checker asserts
  localparam int SLOW_PICK_WAIT_READS = 4 * `KN_PICK_PLACES + 3;
  localparam int SLOW_SIDE_WAIT_READS = 4 * `KN_PICK_PLACES + 6;

  // One port's ARREADY low on +slow_pct percent of cycles through a locate-heavy mix on
  // three rings, beside count batches of twelve-base reads on a fourth ring whose 12-mer
  // reads all go to that port: the bucket reads of search and LF steps keep a share of the
  // port while 12-mer and sample reads wait for it too, and every result is checked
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
    $display("cover: slow port %0d ready on %0d of %0d cycles (%0d with no read offered), took %0d bucket reads and %0d 12-mer and sample reads",
             slow_port, slow_ready_cycles, slow_cycles, slow_idle_cycles, slow_bucket_reads,
             slow_side_reads);
    $display("cover: slow port %0d, cluster cycles with both kinds waiting %0d, places picked then %0d, side reads then %0d",
             slow_port, both_cycles, pick_places, side_places);
    if (both_cycles < SLOW_BOTH_MIN)
      fail($sformatf("only %0d cluster cycles with picks and side reads both waiting for port %0d",
                     both_cycles, slow_port));
    if (port_reads == 0) fail($sformatf("port %0d took no read in the window", slow_port));
    else if (100 * slow_bucket_reads < SLOW_BUCKET_PERCENT * port_reads)
      fail($sformatf("bucket reads were %0d of port %0d's %0d reads, below %0d%%",
                     slow_bucket_reads, slow_port, port_reads, SLOW_BUCKET_PERCENT));
    if (100 * pick_places < SLOW_BUCKET_PERCENT * (pick_places + side_places))
      fail($sformatf("picks took %0d of %0d places of port %0d while both kinds waited",
                     pick_places, pick_places + side_places, slow_port));

    wait_batches();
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

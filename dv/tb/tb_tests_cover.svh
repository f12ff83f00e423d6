// Top-level tests for the cover points of the test plan (included in tb)

  import "DPI-C" function int kn_model_bucket_poke(chandle index, longint address, int value);

  // Helpers

  function automatic chandle genome_batch(int job, int count, int length_min, int length_max);
    string reads[$];
    for (int i = 0; i < count; i++)
      reads.push_back(random_genome_read($urandom_range(length_max, length_min)));
    return directed_batch(job, reads);
  endfunction

  // With the gate open for no cycle of its period, no DRAM read returns
  function automatic void dram_hold(bit hold);
    dram_r_gate_period = hold ? 1000 : 0;
    dram_r_gate_open = 0;
  endfunction

  // Epochs open over all rings. A ring takes an epoch for every descriptor it fetches, so
  // this is CONS - CPL_PROD summed over the rings that are set up.
  task automatic epochs_open(output int open);
    logic [31:0] consumer;
    logic [31:0] producer;
    open = 0;
    for (int q = 0; q < 16; q++) begin
      if (ring_size_log2[q] == 0) continue;
      axil.read(ring_reg(q, `KN_RREG_CONS), consumer);
      axil.read(ring_reg(q, `KN_RREG_CPL_PROD), producer);
      open += (consumer[15:0] - producer[15:0]) & 'hffff;
    end
  endtask

  task automatic wait_epochs(int target, longint limit, output int open);
    longint deadline = cycle + limit;
    forever begin
      epochs_open(open);
      if (open >= target || cycle > deadline) break;
      repeat (256) @(posedge clk);
    end
  endtask

  // 12-mer table line of a count read's first lookup
  function automatic longint count_kmer_line(chandle batch, int read);
    int length = kn_model_batch_length(batch, read);
    longint value = 0;
    if (length < 12 || length > 320) return -1;
    for (int i = length - 12; i < length; i++) begin
      int code = base_code(kn_model_batch_byte(batch, read, i));
      if (code < 0) return -1;
      value = (value << 2) | code;
    end
    return (idx_kmer_base + 16 * value) & ~longint'(63);
  endfunction

  function automatic bit summary_has_status(int id, int status);
    for (int read = 0; read < b_count[id]; read++) begin
      bit [255:0] beat = host.peek(b_res_addr[id] + 16 * read);
      bit [31:0] mask = host.peek_written(b_res_addr[id] + 16 * read);
      if (read % 2 == 0 && mask[15:0] == 16'hffff && beat[127:120] == 8'(status)) return 1;
      if (read % 2 == 1 && mask[31:16] == 16'hffff && beat[255:248] == 8'(status)) return 1;
    end
    return 0;
  endfunction

  // Take the next completion of ring q for a batch that the test checks itself
  task automatic take_completion(int q, int id, output bit [255:0] record);
    logic [31:0] producer;
    longint deadline = cycle + 2000000;
    longint address;
    waiting = 1;
    progress_cycle = cycle;
    forever begin
      axil.read(ring_reg(q, `KN_RREG_CPL_PROD), producer);
      if (producer[15:0] != (cpl_seen[q] & 'hffff)) break;
      if (cycle > deadline) begin
        fail($sformatf("batch %0d has no completion after 2000000 cycles", id));
        finish_test();
      end
      repeat (poll_gap) @(posedge clk);
    end
    waiting = 0;
    address = cpl_base(q) + 32 * (cpl_seen[q] % (1 << cpl_size_log2[q]));
    if (host.peek_written(address) != 32'hffff_ffff)
      fail($sformatf("ring %0d: CPL_PROD passed slot %0d before its record was written", q,
                     cpl_seen[q]));
    record = host.peek(address);
    host.forget_written(address);
    if (ring_pending[q].size() == 0 || ring_pending[q][0] != id)
      fail($sformatf("ring %0d: completion taken for batch %0d out of order", q, id));
    void'(ring_pending[q].pop_front());
    b_done[id] = 1;
    completions_seen++;
    cpl_seen[q] = (cpl_seen[q] + 1) & 'hffff;
    axil.write(ring_reg(q, `KN_RREG_CPL_CONS), cpl_seen[q]);
    check_completion_irq(q);
  endtask

  // Tests

  // An abort, then a DRAM error, each while more than half of the epochs are open. DRAM
  // returns are held while the batches are posted, so every ring fetches until the epochs
  // run out, and let go once the abort is written or the error lines are set.
  task automatic test_cover_epochs();
    int per_ring = (EPOCHS + 31) / 16 + 1;
    int id;
    int open;
    int open_at_abort;
    int ring_ids[$];
    int error_ids[$];
    int aborted_batches;
    int mixed_batches;
    int aborted_reads;
    int hits[16];
    int total_hits;
    bit seen;
    longint deadline;
    start_engine(16, 6, 6);

    // Abort of ring 5 with the epochs taken
    dram_hold(1);
    for (int b = 0; b < per_ring; b++)
      for (int q = 0; q < 16; q++) begin
        if (b % 3 == 2) post(id, q, genome_batch(JOB_SMEM, 2, 30, 50), 19);
        else post(id, q, genome_batch(JOB_COUNT, 2, 20, 40));
        if (q == 5) ring_ids.push_back(id);
      end
    wait_epochs(EPOCHS, 200000, open);
    $display("cover: %0d of %0d epochs open when ring 5 is aborted", open, EPOCHS);
    if (open <= EPOCHS / 2) fail($sformatf("only %0d of %0d epochs open for the abort", open, EPOCHS));
    ring_abort(5, open_at_abort);
    dram_hold(0);
    wait_abort_done(5);
    check_aborted_ring(5);
    check_abort_order(ring_ids, aborted_batches, mixed_batches, aborted_reads);
    $display("cover: ring 5 completed %0d batches ABORTED, %0d reads ABORTED", aborted_batches,
             aborted_reads);
    if (aborted_batches == 0) fail("the abort reached no open batch");
    wait_batches();
    for (int q = 0; q < 16; q++) if (q != 5) check_ring_clean(q);
    ring_recover(5);

    // MEM_ERROR on the 12-mer line of the first read of every count batch
    dram_hold(1);
    for (int b = 0; b < per_ring; b++)
      for (int q = 0; q < 16; q++) begin
        chandle batch;
        if (b % 3 == 2) begin
          post(id, q, genome_batch(JOB_SMEM, 2, 30, 50), 19);
        end else begin
          longint line;
          batch = genome_batch(JOB_COUNT, 2, 20, 40);
          line = count_kmer_line(batch, 0);
          if (line >= 0) dram_error_line[line] = 1;
          post(id, q, batch);
          error_ids.push_back(id);
        end
        b_partial_ok[id] = 1;
      end
    wait_epochs(EPOCHS, 200000, open);
    if (open <= EPOCHS / 2) fail($sformatf("only %0d of %0d epochs open for the error", open, EPOCHS));
    dram_hold(0);

    // The epochs still open when the first MEM_ERROR summary is seen
    seen = 0;
    deadline = cycle + 400000;
    while (!seen && cycle < deadline) begin
      foreach (error_ids[i]) if (summary_has_status(error_ids[i], ST_MEM_ERROR)) seen = 1;
      if (!seen) repeat (32) @(posedge clk);
    end
    epochs_open(open);
    $display("cover: %0d of %0d epochs open when the first MEM_ERROR summary is seen", open,
             EPOCHS);
    if (!seen) fail("no MEM_ERROR summary was written");
    else if (open <= EPOCHS / 2)
      fail($sformatf("only %0d of %0d epochs open at the first MEM_ERROR summary", open, EPOCHS));
    wait_batches();
    total_hits = 0;
    for (int q = 0; q < 16; q++) hits[q] = 0;
    foreach (error_ids[i]) begin
      int count;
      count_statuses(error_ids[i], ST_MEM_ERROR, count);
      hits[b_ring[error_ids[i]]] += count;
      total_hits += count;
    end
    $display("cover: %0d reads ended with MEM_ERROR, %0d DRAM error responses", total_hits,
             dram_error_reads);
    for (int q = 0; q < 16; q++)
      if (hits[q] > 0) check_ring_error(q, ST_MEM_ERROR);
    dram_error_line.delete();
    wait_idle();
  endtask

  // FORMAT_ERROR from a bucket line whose reserved bits are not zero. The model keeps
  // the clean counts, so this batch is judged here: a read whose count path reads the
  // line ends with FORMAT_ERROR and an empty interval, and every other read has the
  // model's summary.
  task automatic test_cover_format();
    string reads[$];
    chandle batch;
    longint rows[$];
    int steps;
    longint line = -1;
    int old;
    int id;
    int hits = 0;
    int ok_count = 0;
    int other_count = 0;
    bit touches[int];
    bit [255:0] record;
    bit [255:0] expect_record;
    start_engine(1);
    for (int i = 0; i < 48; i++) reads.push_back(random_genome_read($urandom_range(40, 14)));
    foreach (reads[i]) begin
      pattern_rows(reads[i], rows, steps);
      if (line < 0 && rows.size() >= 6) line = idx_bucket_base + 64 * (rows[5] >> 7);
    end
    if (line < 0) begin
      fail("no read long enough to pick a bucket line");
      return;
    end
    foreach (reads[i]) begin
      pattern_rows(reads[i], rows, steps);
      touches[i] = 0;
      foreach (rows[j]) if (idx_bucket_base + 64 * (rows[j] >> 7) == line) touches[i] = 1;
    end

    // Top bit of the last reserved byte
    old = kn_model_bucket_poke(index, line + 63, 'h80);
    if (old != 0) fail($sformatf("reserved byte of line 0x%0h reads 0x%0h", line, old));
    batch = directed_batch(JOB_COUNT, reads);
    prepare(id, 0, batch);
    ring_post(id);
    take_completion(0, id, record);

    for (int read = 0; read < reads.size(); read++) begin
      bit [255:0] beat = host.peek(b_res_addr[id] + 16 * read);
      bit [127:0] summary = (read % 2 == 0) ? beat[127:0] : beat[255:128];
      bit [127:0] expect_summary;
      if (touches[read]) begin
        expect_summary = '0;
        expect_summary[127:120] = ST_FORMAT_ERROR;
        hits++;
      end else begin
        kn_model_expect_summary(batch, read, expect_summary);
      end
      if (summary != expect_summary)
        fail($sformatf("read %0d summary %s, expected %s", read, hex_bytes(256'(summary), 16),
                       hex_bytes(256'(expect_summary), 16)));
      if (summary[127:120] == ST_OK) ok_count++;
      else other_count++;
    end
    kn_model_expect_completion(batch, b_tag[id], b_seq[id], ST_OK,
                               kn_model_expect_total_records(batch), expect_record);
    expect_record[8*'h10+:16] = 16'(ok_count);
    expect_record[8*'h12+:16] = 16'(other_count);
    if (record != expect_record)
      fail($sformatf("completion %s, expected %s", hex_bytes(record, 32),
                     hex_bytes(expect_record, 32)));
    $display("cover: %0d of %0d reads read bucket line 0x%0h with a reserved bit set", hits,
             reads.size(), line);
    if (hits == 0) fail("no read reached the line");
    check_ring_error(0, ST_FORMAT_ERROR);

    // Clean line again; the index write clears the cache, which may hold the bad line
    void'(kn_model_bucket_poke(index, line + 63, old));
    wait_idle();
    program_index(index);
    post(id, 0, directed_batch(JOB_COUNT, reads));
    wait_batches();
    wait_idle();
  endtask

  // Every ring busy with count, SMEM and locate work under heavy backpressure: host
  // channels mostly not ready and slow to answer, result writes held at first, DRAM
  // ARREADY low on most cycles and returns gated into bursts. Locate batches use repeat
  // seeds, so walks meet on lines and both walk lanes carry steps.
  task automatic test_cover_stall();
    string seeds[$];
    longint sizes[$];
    int id;
    longint held_until;
    longint gated_until;
    start_engine(16, 6, 6);
    repeat_seeds(20, 64, 4, seeds, sizes);
    if (seeds.size() == 0) begin
      fail("no 20-base seed occurs 64 times or more");
      return;
    end

    host.awready_pct = 0;
    host.wready_pct = 0;
    host.arready_pct = 15;
    host.rvalid_pct = 0;
    host.bvalid_pct = 10;
    host.response_delay_max = 200;
    dram_arready_pct = 20;
    dram_rvalid_pct = 25;
    dram_r_gate_period = 2000;
    dram_r_gate_open = 300;
    axil.delay_max = 8;

    for (int q = 0; q < 16; q++)
      case (q % 4)
        0: post(id, q, kn_model_batch_make(index, JOB_COUNT, 48, $urandom, READS_LENGTH_ERRORS));
        1: post(id, q, kn_model_batch_make(index, JOB_SMEM, 12, $urandom, 0), 19);
        2: post(id, q, directed_batch(JOB_LOCATE, seeds), 19, 32);
        default: post(id, q, kn_model_batch_make(index, JOB_LOCATE, 8, $urandom, READS_REPEATS),
                      19, 24);
      endcase

    // Host reads answered after 10,000 cycles, writes let go after 20,000 and their
    // responses held for the next 20,000, the DRAM gate opened after 50,000, and then
    // DRAM ARREADY held low for 10,000
    held_until = cycle + 20000;
    gated_until = cycle + 50000;
    fork
      begin
        while (cycle < held_until - 10000) @(posedge clk);
        host.rvalid_pct = 20;
        while (cycle < held_until) @(posedge clk);
        host.awready_pct = 15;
        host.wready_pct = 20;
        host.bvalid_pct = 0;
        while (cycle < held_until + 20000) @(posedge clk);
        host.bvalid_pct = 10;
        while (cycle < gated_until) @(posedge clk);
        dram_r_gate_period = 0;
        dram_arready_pct = 0;
        while (cycle < gated_until + 10000) @(posedge clk);
        dram_arready_pct = 20;
      end
    join_none
    wait_batches(4000000);
    $display("cover: %0d repeat seeds of s %0d to %0d; DRAM RREADY held low on %0d cycles",
             seeds.size(), sizes.min()[0], sizes.max()[0], cover_dram_rready_low);
    wait_idle();
  endtask

  // Cover test names; handled is 0 for a name that is not one of them
  task automatic run_cover_test(string name, output bit handled);
    handled = 1;
    case (name)
      "cover_epochs": test_cover_epochs();
      "cover_format": test_cover_format();
      "cover_stall": test_cover_stall();
      default: handled = 0;
    endcase
  endtask

// Top-level tests (included in tb), selected by +test=NAME

  // Helpers for directed reads

  function automatic string complement_string(string bases);
    string result = bases;
    for (int i = 0; i < bases.len(); i++) begin
      byte b = bases[bases.len()-1-i];
      case (b)
        "A": result[i] = "T";
        "C": result[i] = "G";
        "G": result[i] = "C";
        "T": result[i] = "A";
        default: result[i] = "N";
      endcase
    end
    return result;
  endfunction

  // Bases of the reference at [position, position + length), or "" when an N is there
  function automatic string genome_read(longint position, int length, bit reverse = 0);
    string bases = "";
    longint total = kn_model_genome_length(index);
    if (position < 0 || position + length > total) return "";
    for (int i = 0; i < length; i++) begin
      int base = kn_model_genome_base(index, position + i);
      if (base == "N") return "";
      bases = {bases, string'(byte'(base))};
    end
    return reverse ? complement_string(bases) : bases;
  endfunction

  function automatic string random_genome_read(int length);
    string bases;
    longint total = kn_model_genome_length(index);
    for (int attempt = 0; attempt < 200; attempt++) begin
      longint position = longint'($urandom_range(32'(total - length)));
      bases = genome_read(position, length, $urandom_range(1));
      if (bases.len() == length) return bases;
    end
    return "";
  endfunction

  // The first bases of the indexed text, as the index holds them (Ns replaced). Row 0 is
  // the sentinel suffix, so walking LF from it reads the reverse complement strand backward,
  // which is the forward strand's start complemented.
  function automatic string index_prefix(int length);
    string bases = "";
    string complement = "TGCA";
    longint row = 0;
    for (int i = 0; i < length; i++) begin
      bit [511:0] line;
      int symbol;
      kn_model_dram_line(index, idx_bucket_base + 64 * (row >> 7), line);
      symbol = line[160+2*(row&127)+:2];
      bases = {bases, string'(complement[symbol])};
      row = kn_model_lf(index, row);
    end
    return bases;
  endfunction

  function automatic string random_bases(int length);
    string bases = "";
    string symbols = "ACGT";
    for (int i = 0; i < length; i++) bases = {bases, string'(symbols[$urandom_range(3)])};
    return bases;
  endfunction

  // Count path of a pattern: the rows x-1 and x+s-1 of every backward step
  function automatic void pattern_rows(string bases, ref longint rows[$], output int steps);
    int length = bases.len();
    int codes[320];
    longint k;
    longint l;
    longint s;
    int start;
    bit [119:0] interval;
    rows.delete();
    steps = 0;
    if (length < 1 || length > 320) return;
    for (int i = 0; i < length; i++) begin
      codes[i] = base_code(bases[i]);
      if (codes[i] < 0) return;
    end
    if (length >= 12) begin
      longint value = 0;
      longint address;
      bit [511:0] line;
      for (int i = length - 12; i < length; i++) value = (value << 2) | codes[i];
      address = idx_kmer_base + 16 * value;
      kn_model_dram_line(index, address & ~longint'(63), line);
      k = line[128*(value%4)+:40];
      l = line[128*(value%4)+40+:40];
      s = line[128*(value%4)+80+:40];
      start = length - 13;
    end else begin
      int c = codes[length-1];
      k = idx_c[c] + 1;
      l = idx_c[3-c] + 1;
      s = idx_c[c+1] - idx_c[c];
      start = length - 2;
    end
    for (int i = start; i >= 0 && s != 0; i--) begin
      if (k >= 1) rows.push_back(k - 1);
      rows.push_back(k + s - 1);
      steps++;
      kn_model_extend(index, k, l, s, codes[i], 1, interval);
      k = interval[39:0];
      l = interval[79:40];
      s = interval[119:80];
    end
  endfunction

  function automatic chandle directed_batch(int job, ref string reads[$]);
    chandle batch;
    batch = kn_model_batch_new(index, job, reads.size());
    foreach (reads[i]) kn_model_batch_set_read(batch, i, reads[i]);
    return batch;
  endfunction

  task automatic check_ring_error(int q, int code);
    logic [31:0] status;
    axil.read(ring_reg(q, `KN_RREG_STATUS), status);
    if (status[15:8] != code)
      fail($sformatf("ring %0d first error code 0x%02h, expected 0x%02h", q, status[15:8], code));
    axil.read(`KN_REG_IRQ_STATUS, status);
    if (!status[16+q]) fail($sformatf("ring %0d error interrupt not raised (0x%08h)", q, status));
    if (irq !== 1'b1) fail("irq low with an error interrupt pending and enabled");
    axil.write(`KN_REG_IRQ_STATUS, 32'(1) << (16 + q));
  endtask

  // Disable, clear and reprogram a ring after a fault
  task automatic ring_recover(int q);
    axil.write(ring_reg(q, `KN_RREG_CONTROL), 0);
    wait_ring_quiet(q);
    axil.write(ring_reg(q, `KN_RREG_STATUS), 32'h8000_0000);
    axil.read_check(ring_reg(q, `KN_RREG_STATUS), 0, 32'h0000_ff03);
    axil.read_check(ring_reg(q, `KN_RREG_PROD), 0, 32'hffff);
    axil.read_check(ring_reg(q, `KN_RREG_CONS), 0, 32'hffff);
    axil.read_check(ring_reg(q, `KN_RREG_CPL_PROD), 0, 32'hffff);
    axil.read_check(ring_reg(q, `KN_RREG_CPL_CONS), 0, 32'hffff);
    ring_pending[q].delete();
    ring_prod[q] = 0;
    cpl_seen[q] = 0;
    for (int slot = 0; slot < (1 << cpl_size_log2[q]); slot++)
      host.forget_written(cpl_base(q) + 32 * slot);
    ring_setup(q, ring_size_log2[q], cpl_size_log2[q]);
  endtask

  // Tests

  task automatic test_single();
    string reads[$];
    chandle batch;
    int id;
    start_engine(1);
    axil.read_check(`KN_REG_PARAM0,
                    {4'd0, 4'(CLUSTERS), 4'($clog2(EPOCHS)), 4'($clog2(WALKS)),
                     4'($clog2(PORT_IDS)), 4'($clog2(MSHRS)), 4'($clog2(LIST_DEPTH)),
                     4'($clog2(CONTEXTS))});
    axil.read_check(`KN_REG_PARAM1, {24'd0, 4'($clog2(CONTIGS)), 4'($clog2(LINES))});
    axil.read_check(`KN_REG_STATUS, 1, 1);
    axil.read_check(16'h0ffc, 0);
    reads.push_back(random_genome_read(40));
    batch = directed_batch(JOB_COUNT, reads);
    post(id, 0, batch);
    wait_batches();

    // Completion with the interrupt masked, then unmasked
    irq_check = 0;
    axil.write(`KN_REG_IRQ_ENABLE, 0);
    batch = directed_batch(JOB_COUNT, reads);
    post(id, 0, batch);
    fork
      wait_batches();
      begin
        while (ring_pending[0].size() > 0) begin
          @(posedge clk);
          if (irq !== 1'b0) begin
            fail("irq high with IRQ_ENABLE zero");
            break;
          end
        end
      end
    join
    axil.read_check(`KN_REG_IRQ_STATUS, 1, 1);
    if (irq !== 1'b0) fail("irq high with IRQ_ENABLE zero");
    axil.write(`KN_REG_IRQ_ENABLE, 1);
    repeat (4) @(posedge clk);
    if (irq !== 1'b1) fail("irq low with a completion pending and enabled");
    axil.write(`KN_REG_IRQ_STATUS, 1);
    repeat (4) @(posedge clk);
    if (irq !== 1'b0) fail("irq high after IRQ_STATUS was cleared");
    axil.read_check(`KN_REG_IRQ_STATUS, 0, 1);
    axil.read_check(ring_reg(0, `KN_RREG_CONS), 2, 32'hffff);
    axil.read_check(ring_reg(0, `KN_RREG_CPL_PROD), 2, 32'hffff);
    wait_idle();
  endtask

  task automatic test_batch_sizes();
    int sizes[3] = '{1, 16, 256};
    int id;
    start_engine(1);
    foreach (sizes[i]) post(id, 0, kn_model_batch_make(index, JOB_COUNT, sizes[i], $urandom, 0));
    wait_batches();
    foreach (sizes[i]) begin
      int size = sizes[2-i];
      post(id, 0, kn_model_batch_make(index, JOB_COUNT, size, $urandom, 0));
    end
    wait_batches();
  endtask

  // Batch of 4,096 reads; the CI form uses a small index and small sizes
  task automatic test_full_batch();
    int id;
    int reads = 4096;
    void'($value$plusargs("reads=%d", reads));
    start_engine(1);
    post(id, 0, kn_model_batch_make(index, JOB_COUNT, reads, $urandom, 0));
    wait_batches(max_cycles);
  endtask

  task automatic test_rings();
    int order[$];
    int id;
    start_engine(16, 4, 3);
    for (int q = 0; q < 16; q++) order.push_back(q);
    order.shuffle();
    foreach (order[i]) begin
      int q = order[i];
      for (int b = 0; b < 2; b++) begin
        prepare(id, q, kn_model_batch_make(index, JOB_COUNT, $urandom_range(8, 1), $urandom, 0));
        ring_post(id, b == 1);
      end
    end
    wait_batches();
    foreach (order[i]) post(id, order[i], kn_model_batch_make(index, JOB_COUNT, 3, $urandom, 0));
    wait_batches();
  endtask

  task automatic test_lengths();
    int lengths[5] = '{1, 11, 12, 13, 320};
    string reads[$];
    int id;
    start_engine(1);
    foreach (lengths[i]) begin
      for (int j = 0; j < 6; j++) reads.push_back(random_genome_read(lengths[i]));
      reads.push_back(random_bases(lengths[i]));
    end
    reads.push_back("A");
    reads.push_back("C");
    reads.push_back("G");
    reads.push_back("T");
    reads.push_back("ACGTACGTACG");
    reads.push_back("ACGTACGTACGT");
    reads.push_back("ACGTACGTACGTA");
    post(id, 0, directed_batch(JOB_COUNT, reads));
    wait_batches();
  endtask

  task automatic test_length_error();
    int id;
    start_engine(1);
    post(id, 0, kn_model_batch_make(index, JOB_COUNT, 40, $urandom, READS_LENGTH_ERRORS |
                                    READS_NO_N));
    wait_batches();
    check_ring_error(0, ST_LENGTH_ERROR);
    post(id, 0, kn_model_batch_make(index, JOB_COUNT, 100, $urandom, READS_LENGTH_ERRORS));
    wait_batches();
  endtask

  task automatic test_n_lower();
    string reads[$];
    chandle batch;
    int id;
    int others[4] = '{"N", "R", ".", 0};
    start_engine(1);
    for (int i = 0; i < 24; i++) begin
      string bases = random_genome_read($urandom_range(40, 12));
      if (i % 2 == 0) bases = bases.tolower();
      else for (int j = 0; j < bases.len(); j += 3) bases[j] = bases.substr(j, j).tolower()[0];
      reads.push_back(bases);
    end
    batch = directed_batch(JOB_COUNT, reads);
    for (int i = 0; i < 12; i++) begin
      int length = kn_model_batch_length(batch, i);
      kn_model_batch_set_byte(batch, i, (i < 4) ? 0 : (i < 8) ? length - 1 : length / 2,
                              others[i%4]);
    end
    post(id, 0, batch);
    post(id, 0, kn_model_batch_make(index, JOB_COUNT, 64, $urandom, 0));
    wait_batches();
  endtask

  // Prefixes of the forward reference have intervals that hold PRIMARY
  task automatic test_sentinel();
    string reads[$];
    int lengths[10] = '{1, 2, 5, 11, 12, 13, 20, 40, 100, 320};
    chandle batch;
    int id;
    int holding;
    start_engine(1);
    foreach (lengths[i]) begin
      string bases = index_prefix(lengths[i]);
      if (bases.len() > 0) begin
        reads.push_back(bases);
        reads.push_back(bases.tolower());
        reads.push_back(complement_string(bases));
      end
    end
    for (int i = 1; i < 8; i++) reads.push_back(index_prefix(30 + i).substr(i, 29 + i));
    if (reads.size() == 0) begin
      fail("the reference starts with N, no sentinel reads");
      return;
    end
    batch = directed_batch(JOB_COUNT, reads);
    kn_model_batch_params(batch, 0, 0);
    holding = 0;
    for (int i = 0; i < reads.size(); i++) begin
      bit [127:0] entry;
      kn_model_expect_summary(batch, i, entry);
      if (entry[39:0] <= idx_primary && idx_primary < entry[39:0] + entry[119:80]) holding++;
      if (verbose)
        $display("sentinel read %0d (%0d bases): k %0d s %0d, PRIMARY %0d", i, reads[i].len(),
                 entry[39:0], entry[119:80], idx_primary);
    end
    $display("cover: %0d of %0d reads have an interval holding PRIMARY", holding, reads.size());
    if (holding == 0) fail("no read reached the sentinel row");
    post(id, 0, batch);
    wait_batches();
  endtask

  // Steps whose rows fall at bucket offsets 0 and 127
  task automatic test_bucket_edge();
    string reads[$];
    int hits_first;
    int hits_last;
    int id;
    start_engine(1);
    hits_first = 0;
    hits_last = 0;
    for (int attempt = 0; attempt < 4000 && reads.size() < 64; attempt++) begin
      string bases = random_genome_read($urandom_range(60, 13));
      longint rows[$];
      int steps;
      bit first = 0;
      bit last = 0;
      if (bases.len() == 0) continue;
      pattern_rows(bases, rows, steps);
      foreach (rows[i]) begin
        if ((rows[i] & 127) == 0) first = 1;
        if ((rows[i] & 127) == 127) last = 1;
      end
      if (first || last) reads.push_back(bases);
      hits_first += first;
      hits_last += last;
    end
    $display("cover: %0d reads step at bucket offset 0, %0d at offset 127", hits_first,
             hits_last);
    if (hits_first == 0 || hits_last == 0) fail("no read found for a bucket offset corner");
    post(id, 0, directed_batch(JOB_COUNT, reads));
    wait_batches();
  endtask

  task automatic test_backpressure();
    int id;
    start_engine(2);
    host.awready_pct = 20;
    host.wready_pct = 25;
    host.arready_pct = 20;
    host.rvalid_pct = 30;
    host.bvalid_pct = 30;
    host.response_delay_max = 200;
    dram_arready_pct = 25;
    dram_rvalid_pct = 30;
    axil.delay_max = 8;
    post(id, 0, kn_model_batch_make(index, JOB_COUNT, 48, $urandom, 0));
    post(id, 1, kn_model_batch_make(index, JOB_COUNT, 24, $urandom, 0));
    post(id, 0, kn_model_batch_make(index, JOB_COUNT, 16, $urandom, 0));
    wait_batches();
  endtask

  function automatic string batch_read_string(chandle batch, int read);
    string bases = "";
    int length = kn_model_batch_length(batch, read);
    if (length > 320) length = 320;
    for (int i = 0; i < length; i++)
      bases = {bases, string'(byte'(kn_model_batch_byte(batch, read, i)))};
    return bases;
  endfunction

  // Extension steps of a count batch, from the model's arithmetic
  function automatic longint batch_steps(chandle batch);
    longint total = 0;
    for (int read = 0; read < kn_model_batch_read_count(batch); read++)
      total += kn_model_expect_steps(batch, read);
    return total;
  endfunction

  // A line on the path of a read with at least three steps
  function automatic longint pick_bucket_line(chandle batch);
    for (int read = 0; read < kn_model_batch_read_count(batch); read++) begin
      string bases;
      longint rows[$];
      int steps;
      int length = kn_model_batch_length(batch, read);
      if (length < 16 || length > 320) continue;
      bases = batch_read_string(batch, read);
      pattern_rows(bases, rows, steps);
      if (rows.size() >= 6) return idx_bucket_base + 64 * (rows[5] >> 7);
    end
    return -1;
  endfunction

  task automatic count_statuses(int id, int status, output int hits);
    hits = 0;
    for (int i = 0; i < b_read_status[id].size(); i++) if (b_read_status[id][i] == status) hits++;
  endtask

  task automatic test_err_bucket();
    chandle batch;
    longint line;
    int id;
    int hits;
    start_engine(1);
    batch = kn_model_batch_make(index, JOB_COUNT, 64, $urandom, READS_NO_N | READS_EXACT);
    line = pick_bucket_line(batch);
    if (line < 0) begin
      fail("no read long enough to pick a bucket line");
      return;
    end
    dram_error_line[line] = 1;
    post(id, 0, batch);
    wait_batches();
    count_statuses(id, ST_MEM_ERROR, hits);
    $display("cover: %0d reads ended with MEM_ERROR, %0d DRAM error responses", hits,
             dram_error_reads);
    if (hits == 0) fail("no read reached the failing bucket line");
    check_ring_error(0, ST_MEM_ERROR);

    // The same reads again: the line was never cached
    post(id, 0, kn_model_batch_make(index, JOB_COUNT, 64, $urandom, READS_NO_N));
    wait_batches();
  endtask

  task automatic test_err_kmer();
    chandle batch;
    int id;
    int hits;
    start_engine(1);
    batch = kn_model_batch_make(index, JOB_COUNT, 64, $urandom, READS_NO_N | READS_EXACT);
    for (int read = 0; read < 64; read++) begin
      int length = kn_model_batch_length(batch, read);
      longint value = 0;
      if (length < 12 || length > 320) continue;
      for (int i = length - 12; i < length; i++)
        value = (value << 2) | base_code(kn_model_batch_byte(batch, read, i));
      dram_error_line[(idx_kmer_base + 16 * value) & ~longint'(63)] = 1;
      break;
    end
    post(id, 0, batch);
    wait_batches();
    count_statuses(id, ST_MEM_ERROR, hits);
    $display("cover: %0d reads ended with MEM_ERROR on a 12-mer line", hits);
    if (hits == 0) fail("no read reached the failing 12-mer line");
    check_ring_error(0, ST_MEM_ERROR);
  endtask

  task automatic test_err_length();
    int id;
    int hits;
    start_engine(1);
    prepare(id, 0, kn_model_batch_make(index, JOB_COUNT, 64, $urandom, READS_NO_N));
    host.read_error_base.push_back(b_len_addr[id] + 40);
    host.read_error_limit.push_back(b_len_addr[id] + 42);
    ring_post(id);
    wait_batches();
    count_statuses(id, ST_HOST_ERROR, hits);
    $display("cover: %0d reads ended with HOST_ERROR on the length table", hits);
    if (hits == 0) fail("no read ended with HOST_ERROR");
    check_ring_error(0, ST_HOST_ERROR);
    host.clear_errors();
    post(id, 0, kn_model_batch_make(index, JOB_COUNT, 16, $urandom, 0));
    wait_batches();
  endtask

  task automatic test_err_read_data();
    int id;
    int hits;
    start_engine(1);
    prepare(id, 0, kn_model_batch_make(index, JOB_COUNT, 32, $urandom, READS_NO_N));
    for (int read = 3; read < 32; read += 11) begin
      int length = kn_model_batch_length(b_handle[id], read);
      if (length < 1 || length > 320) continue;
      host.read_error_base.push_back(b_read_addr[id] + 320 * read + length / 2);
      host.read_error_limit.push_back(b_read_addr[id] + 320 * read + length / 2 + 1);
    end
    ring_post(id);
    wait_batches();
    count_statuses(id, ST_HOST_ERROR, hits);
    $display("cover: %0d reads ended with HOST_ERROR on read data", hits);
    if (hits == 0) fail("no read ended with HOST_ERROR");
    check_ring_error(0, ST_HOST_ERROR);
  endtask

  // A failed result write: WRITE_ERROR for the batch, the ring goes on
  task automatic test_err_result_write();
    int id;
    start_engine(1);
    prepare(id, 0, kn_model_batch_make(index, JOB_COUNT, 32, $urandom, READS_NO_N));
    host.write_error_base.push_back(b_res_addr[id] + 64);
    host.write_error_limit.push_back(b_res_addr[id] + 96);
    b_status[id] = ST_WRITE_ERROR;
    ring_post(id);
    wait_batches();
    if (host.failed_write_addr.size() == 0) fail("the failing summary write never happened");
    check_ring_error(0, ST_WRITE_ERROR);
    host.clear_errors();
    post(id, 0, kn_model_batch_make(index, JOB_COUNT, 16, $urandom, 0));
    wait_batches();
  endtask

  // Descriptor fetch error: RING_FAULT, the ring stops, then recovers after CLEAR
  task automatic test_err_desc();
    int first;
    int running;
    int faulty;
    int later;
    int aborted_reads;
    longint writes_before;
    logic [31:0] status;
    logic [31:0] prod;
    start_engine(1);
    post(first, 0, kn_model_batch_make(index, JOB_COUNT, 8, $urandom, 0));
    wait_batches();

    // A long batch has written a few summaries when the next descriptor fails
    prepare(running, 0, kn_model_batch_make(index, JOB_COUNT, 256, $urandom, 0));
    b_status[running] = ST_ABORTED;
    b_abort_ok[running] = 1;
    writes_before = host.write_beats;
    ring_post(running);
    waiting = 1;
    progress_cycle = cycle;
    while (host.write_beats < writes_before + 4) @(posedge clk);
    waiting = 0;

    // The failing slot and the one after it, with one doorbell. Neither may be decoded.
    prepare(faulty, 0, kn_model_batch_make(index, JOB_COUNT, 8, $urandom, 0));
    prepare(later, 0, kn_model_batch_make(index, JOB_COUNT, 8, $urandom, 0));
    b_status[faulty] = ST_RING_FAULT;
    b_status[later] = ST_RING_FAULT;
    host.read_error_base.push_back(ring_base(0) + 64 * 2);
    host.read_error_limit.push_back(ring_base(0) + 64 * 3);
    ring_post(faulty, 0);
    ring_post(later, 1);
    wait_ring_quiet(0);
    repeat (200) @(posedge clk);
    service_completions();

    axil.read(ring_reg(0, `KN_RREG_STATUS), status);
    $display("ring 0 STATUS 0x%08h after the fault", status);
    if (!status[1]) fail($sformatf("ring STATUS 0x%08h without FAULT after a fetch error", status));
    if (!b_done[running]) fail("no completion record for the batch that was running");
    if (!b_done[faulty]) fail("no completion record with RING_FAULT");
    count_statuses(running, ST_ABORTED, aborted_reads);
    $display("cover: %0d of %0d reads of the running batch ended ABORTED", aborted_reads,
             b_count[running]);
    if (b_done[running] && (aborted_reads == 0 || aborted_reads == b_count[running]))
      fail("the running batch does not mix finished and aborted reads");

    // The later descriptor completes with RING_FAULT when its fetch was issued, else never
    if (host_read_seen(b_desc_addr[later], 64)) begin
      $display("cover: the descriptor after the failed one was fetched");
      if (!b_done[later]) fail("fetched descriptor after the fault has no completion record");
    end else begin
      $display("cover: the descriptor after the failed one was not fetched");
      axil.read(ring_reg(0, `KN_RREG_CPL_PROD), prod);
      if (prod[15:0] != 3) fail($sformatf("CPL_PROD %0d, expected 3", prod[15:0]));
      if (host.peek_written(cpl_base(0) + 32 * 3) != 0)
        fail("completion record for a descriptor that was never fetched");
      check_not_dispatched(later, "descriptor never fetched");
    end
    check_ring_error(0, ST_RING_FAULT);

    host.clear_errors();
    ring_recover(0);
    post(first, 0, kn_model_batch_make(index, JOB_COUNT, 8, $urandom, 0));
    wait_batches();
  endtask

  // Each descriptor check on its own, then a good batch
  task automatic test_desc_fault();
    int id;
    int kinds = 20;
    start_engine(1, 6, 6);
    for (int kind = 0; kind < kinds; kind++) begin
      chandle batch;
      int job;
      int min_len;
      int cap;
      job = (kind >= 8 && kind <= 10) ? JOB_SMEM : (kind >= 11 && kind <= 12) ? JOB_LOCATE :
          JOB_COUNT;
      min_len = (job == JOB_COUNT) ? 0 : 20;
      cap = (job == JOB_LOCATE) ? 10 : 0;
      batch = kn_model_batch_make(index, job, 8, $urandom, 0);
      prepare(id, 0, batch, min_len, cap);
      b_status[id] = ST_DESC_FAULT;
      case (kind)
        0: b_desc[id][15:8] = 8'h5a;
        1: b_desc[id][295] = 1'b1;
        2: b_desc[id][500] = 1'b1;
        3: b_desc[id][7:0] = 8'd3;
        4: b_desc[id][47:32] = 16'd0;
        5: b_desc[id][47:32] = 16'd4097;
        6: b_desc[id][31:16] = 16'd5;
        7: b_desc[id][63:48] = 16'd5;
        8: b_desc[id][31:16] = 16'd0;
        9: b_desc[id][31:16] = 16'd321;
        10: b_desc[id][63:48] = 16'd3;
        11: b_desc[id][63:48] = 16'd0;
        12: b_desc[id][63:48] = 16'd1024;
        13: b_desc[id][127:64] = b_read_addr[id] + 8;
        14: b_desc[id][191:128] = b_len_addr[id] + 16;
        15: b_desc[id][255:192] = b_res_addr[id] + 4;
        16: b_desc[id][287:256] = b_res_size[id] + 16;
        17: b_desc[id][287:256] = 32'd96;
        18: b_desc[id][255:192] = WINDOW_AREA - 4096;
        19: b_desc[id][255:192] = WINDOW_AREA + WINDOW_SIZE - 32;
        default: ;
      endcase
      ring_post(id);
      if (kind % 5 == 4) wait_batches();
    end
    wait_batches();
    post(id, 0, kn_model_batch_make(index, JOB_COUNT, 16, $urandom, 0));
    wait_batches();
  endtask

  // Job bytes above 2 on SMEM descriptors that are valid otherwise, each posted alone on a
  // ring of four slots, then a good batch
  task automatic test_desc_fault_job();
    int id;
    bit [7:0] jobs[5] = '{8'h8c, 8'hff, 8'h9f, 8'hb9, 8'h8e};
    logic [31:0] status;
    start_engine(1, 2, 2);
    foreach (jobs[i]) begin
      chandle batch;
      bit [255:0] record;
      int length = $urandom_range(40, 20);
      batch = kn_model_batch_make(index, JOB_SMEM, 1, $urandom, READS_NO_N);
      kn_model_batch_set_length(batch, 0, length);
      prepare(id, 0, batch, 19);
      b_status[id] = ST_DESC_FAULT;
      b_tag[id] = {8'(i + 1), b_tag[id][55:0]};
      b_desc[id][`KN_DESC_TAG] = b_tag[id];
      b_desc[id][`KN_DESC_TYPE] = jobs[i];
      ring_post(id);
      wait_batches();

      // Completion record, field by field
      if (!b_done[id]) begin
        fail($sformatf("job byte 0x%02h: no completion record", jobs[i]));
        continue;
      end
      record = b_completion[id];
      $display("job byte 0x%02h, read of %0d bases: completion %s", jobs[i], length,
               hex_bytes(record, 32));
      if (record[8*'h0A+:8] != ST_DESC_FAULT)
        fail($sformatf("job byte 0x%02h: batch status 0x%02h, expected DESC_FAULT", jobs[i],
                       record[8*'h0A+:8]));
      if (field(record, 0, 8) != b_tag[id])
        fail($sformatf("job byte 0x%02h: tag 0x%016h, expected 0x%016h", jobs[i],
                       field(record, 0, 8), b_tag[id]));
      if (field(record, 8, 2) != b_seq[id])
        fail($sformatf("job byte 0x%02h: sequence number %0d, expected %0d", jobs[i],
                       field(record, 8, 2), b_seq[id]));
      if (record[8*'h0B+:8] != jobs[i])
        fail($sformatf("job byte 0x%02h: completion job type 0x%02h", jobs[i],
                       record[8*'h0B+:8]));
      if (record[255:8*'h0C] != 0)
        fail($sformatf("job byte 0x%02h: counts or reserved bytes not zero in %s", jobs[i],
                       hex_bytes(record, 32)));

      // A faulty descriptor stops only its own batch, and each raises the error interrupt
      axil.read(ring_reg(0, `KN_RREG_STATUS), status);
      if (status[1]) fail($sformatf("ring STATUS 0x%08h shows FAULT after DESC_FAULT", status));
      check_ring_error(0, ST_DESC_FAULT);
    end
    $display("cover: %0d job bytes above 2 completed DESC_FAULT, sequence numbers 0 to %0d",
             $size(jobs), $size(jobs) - 1);

    // The ring goes on
    post(id, 0, kn_model_batch_make(index, JOB_SMEM, 4, $urandom, READS_NO_N), 19);
    wait_batches();
    if (!b_done[id]) fail("no completion record for the good batch");
    else if (b_completion[id][8*'h0A+:16] != {8'(JOB_SMEM), 8'(ST_OK)})
      fail($sformatf("good batch completion %s", hex_bytes(b_completion[id], 32)));
  endtask

  // Error interrupt helpers

  // After a completion on ring q: the ring keeps its first error code and shows FAULT only
  // when told, and bit 16 + q is the only error bit set, with irq high, or no error bit is
  // set and irq stays low. A raised bit is then cleared and read back.
  task automatic check_error_irq(int q, string step, int first_code, bit raised,
                                 bit fault = 0);
    logic [31:0] status;
    bit [15:0] expected = raised ? 16'(1) << q : 16'h0;
    int wait_cycles = 0;
    axil.read(ring_reg(q, `KN_RREG_STATUS), status);
    if (status[1] != fault)
      fail($sformatf("%s: ring %0d STATUS 0x%08h, FAULT expected %0d", step, q, status, fault));
    if (status[15:8] != first_code)
      fail($sformatf("%s: ring %0d first error code 0x%02h, expected 0x%02h", step, q,
                     status[15:8], first_code));

    // A bit that must stay clear gets the same cycles to rise as one that must be set
    while (irq !== raised && wait_cycles < 16) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (!raised) repeat (16) @(posedge clk);
    axil.read(`KN_REG_IRQ_STATUS, status);
    $display("%s: ring %0d IRQ_STATUS 0x%08h, irq %b (cycle %0d)", step, q, status, irq, cycle);
    if (status[31:16] != expected)
      fail($sformatf("%s: IRQ_STATUS 0x%08h, expected error bits 0x%04h (ring %0d)", step,
                     status, expected, q));
    if (irq !== raised)
      fail($sformatf("%s: irq %b with IRQ_STATUS 0x%08h and every interrupt enabled", step, irq,
                     status));
    if (!raised) return;

    // Host clear
    axil.write(`KN_REG_IRQ_STATUS, 32'(1) << (16 + q));
    axil.read(`KN_REG_IRQ_STATUS, status);
    if (status[31:16] != 0)
      fail($sformatf("%s: IRQ_STATUS 0x%08h after writing 1 to bit %0d", step, status, 16 + q));
    if (irq !== 1'b0) fail($sformatf("%s: irq high after the clear", step));
  endtask

  task automatic expect_read_status(int id, int status, string step);
    int hits;
    count_statuses(id, status, hits);
    $display("%s: %0d of %0d reads ended with status 0x%02h", step, hits, b_count[id], status);
    if (!b_done[id]) fail($sformatf("%s: no completion record", step));
    else if (hits == 0) fail($sformatf("%s: no read ended with status 0x%02h", step, status));
  endtask

  // The same response and line bits on all four DRAM ports
  function automatic void dram_error_response(logic [1:0] response);
    g_port[0].dram.error_resp = response;
    g_port[1].dram.error_resp = response;
    g_port[2].dram.error_resp = response;
    g_port[3].dram.error_resp = response;
  endfunction

  function automatic void dram_line_bits(longint line, bit [511:0] bits);
    g_port[0].dram.line_set_bits[line] = bits;
    g_port[1].dram.line_set_bits[line] = bits;
    g_port[2].dram.line_set_bits[line] = bits;
    g_port[3].dram.line_set_bits[line] = bits;
  endfunction

  function automatic void dram_line_bits_clear();
    g_port[0].dram.line_set_bits.delete();
    g_port[1].dram.line_set_bits.delete();
    g_port[2].dram.line_set_bits.delete();
    g_port[3].dram.line_set_bits.delete();
  endfunction

  // A model batch with its reads cut to at most 60 bases, which keeps a count batch with a
  // cold cache under 20,000 cycles
  function automatic chandle short_batch(int job, int count, int options);
    chandle batch = kn_model_batch_make(index, job, count, $urandom, options);
    for (int read = 0; read < count; read++)
      if (kn_model_batch_length(batch, read) > 60) kn_model_batch_set_length(batch, read, 60);
    return batch;
  endfunction

  // Rewrite the index registers while idle, which empties the bucket cache, so that the
  // next batch reads its lines from DRAM
  task automatic flush_bucket_cache();
    wait_idle();
    program_index(index);
  endtask

  // 12-mer value of a count read's lookup, or -1 when it makes none
  function automatic longint count_kmer_value(chandle batch, int read);
    int length = kn_model_batch_length(batch, read);
    longint value = 0;
    if (length < 12 || length > 320) return -1;
    for (int i = length - 12; i < length; i++) begin
      int code = base_code(kn_model_batch_byte(batch, read, i));
      if (code < 0) return -1;
      value = (value << 2) | code;
    end
    return value;
  endfunction

  // Take the completion of a count batch whose reads marked in touches read an entry or
  // line with a reserved bit set. The model's results are those of the clean index, so we
  // judge the batch here: those reads end FORMAT_ERROR with an empty interval, and the
  // others have the model's summary.
  task automatic take_format_batch(int id, ref bit touches[$], input string step);
    bit [255:0] record;
    bit [255:0] expect_record;
    int hits = 0;
    int ok_count = 0;
    int other_count = 0;
    take_completion(b_ring[id], id, record);
    for (int read = 0; read < b_count[id]; read++) begin
      bit [255:0] beat = host.peek(b_res_addr[id] + 16 * read);
      bit [31:0] mask = host.peek_written(b_res_addr[id] + 16 * read);
      bit [127:0] summary = (read % 2 == 0) ? beat[127:0] : beat[255:128];
      bit [127:0] expect_summary = '0;
      if (((read % 2 == 0) ? mask[15:0] : mask[31:16]) != 16'hffff)
        fail($sformatf("%s: summary of read %0d not written", step, read));
      if (touches[read]) begin
        expect_summary[127:120] = ST_FORMAT_ERROR;
        hits++;
      end else begin
        kn_model_expect_summary(b_handle[id], read, expect_summary);
      end
      if (summary != expect_summary)
        fail($sformatf("%s: read %0d summary %s, expected %s", step, read,
                       hex_bytes(256'(summary), 16), hex_bytes(256'(expect_summary), 16)));
      if (summary[127:120] == ST_OK) ok_count++;
      else other_count++;
    end
    kn_model_expect_completion(b_handle[id], b_tag[id], b_seq[id], ST_OK,
                               kn_model_expect_total_records(b_handle[id]), expect_record);
    expect_record[8*'h10+:16] = 16'(ok_count);
    expect_record[8*'h12+:16] = 16'(other_count);
    if (record != expect_record)
      fail($sformatf("%s: completion %s, expected %s", step, hex_bytes(record, 32),
                     hex_bytes(expect_record, 32)));
    $display("%s: %0d of %0d reads read the bad bits", step, hits, b_count[id]);
    if (hits == 0) fail($sformatf("%s: no read reached the bad bits", step));
  endtask

  // Error interrupt at every error status. Ring 0 takes two faulty descriptors and a
  // LENGTH_ERROR read, then a ring picked from the seed takes a first error and each later
  // error status in turn, ending with a RING_FAULT. ABORTED is not tried, because an abort
  // sets the same bit when it is done.
  task automatic test_desc_fault_irq();
    string ring0_steps[3] = '{"first DESC_FAULT (reserved byte)",
                              "second DESC_FAULT (read count 0)",
                              "LENGTH_ERROR read after two DESC_FAULT batches"};
    string steps[17] = '{"first error, a read of 65535 bases (LENGTH_ERROR)",
                         "an N in a count pattern (N_IN_PATTERN)",
                         "a read of 0 bases (LENGTH_ERROR)",
                         "a read of 400 bases (LENGTH_ERROR)",
                         "SLVERR on a bucket line (MEM_ERROR)",
                         "DECERR on a bucket line (MEM_ERROR)",
                         "SLVERR on a 12-mer line (MEM_ERROR)",
                         "DECERR on a 12-mer line (MEM_ERROR)",
                         "SLVERR on a sample line of a locate walk (MEM_ERROR)",
                         "reserved bit in a bucket line (FORMAT_ERROR)",
                         "reserved bit in a 12-mer entry (FORMAT_ERROR)",
                         "SLVERR on the length table (HOST_ERROR)",
                         "SLVERR on read data (HOST_ERROR)",
                         "job byte above 2 (DESC_FAULT)",
                         "reserved bit in bytes 0x30 to 0x3F (DESC_FAULT)",
                         "SLVERR on a summary write (WRITE_ERROR)",
                         "SLVERR on a descriptor fetch (RING_FAULT)"};
    logic [31:0] status;
    int q = $urandom_range(15, 1);
    int id;
    void'($value$plusargs("error_ring=%d", q));
    start_engine(1);
    ring_setup(q);
    axil.read(`KN_REG_IRQ_STATUS, status);
    if (status[31:16] != 0) fail($sformatf("IRQ_STATUS 0x%08h before any error", status));

    // Ring 0: reserved byte, read count 0, then one read of 321 bases in a good batch
    foreach (ring0_steps[step]) begin
      chandle batch;
      int hits;
      batch = short_batch(JOB_COUNT, 8, READS_NO_N);
      if (step == 2) kn_model_batch_set_length(batch, 3, 321);
      prepare(id, 0, batch);
      if (step < 2) b_status[id] = ST_DESC_FAULT;
      if (step == 0) b_desc[id][`KN_DESC_RSVD0] = 8'h5a;
      if (step == 1) b_desc[id][`KN_DESC_COUNT] = 16'd0;
      ring_post(id);
      wait_batches();
      if (!b_done[id]) fail($sformatf("%s: no completion record", ring0_steps[step]));
      if (step == 2) begin
        count_statuses(id, ST_LENGTH_ERROR, hits);
        if (hits != 1) fail($sformatf("%0d reads ended with LENGTH_ERROR, expected 1", hits));
      end
      check_error_irq(0, ring0_steps[step], ST_DESC_FAULT, 1);
    end

    // Ring q: a first error, then each later error
    $display("error ring %0d", q);
    foreach (steps[step]) begin
      chandle batch;
      longint line;
      longint value;
      bit touches[$];
      int old;
      case (step)
        // Lengths and an N
        0, 2, 3: begin
          batch = short_batch(JOB_COUNT, 8, READS_NO_N);
          kn_model_batch_set_length(batch, 5, (step == 0) ? 65535 : (step == 2) ? 0 : 400);
          post(id, q, batch);
          wait_batches();
          expect_read_status(id, ST_LENGTH_ERROR, steps[step]);
        end
        1: begin
          batch = short_batch(JOB_COUNT, 8, READS_NO_N);
          kn_model_batch_set_byte(batch, 2, kn_model_batch_length(batch, 2) / 2, "N");
          post(id, q, batch);
          wait_batches();
          expect_read_status(id, ST_N_IN_PATTERN, steps[step]);
        end

        // DRAM errors
        4, 5, 6, 7: begin
          flush_bucket_cache();
          batch = short_batch(JOB_COUNT, 16, READS_NO_N | READS_EXACT);
          line = -1;
          if (step < 6) begin
            line = pick_bucket_line(batch);
          end else begin
            for (int read = 0; read < 16 && line < 0; read++) begin
              value = count_kmer_value(batch, read);
              if (value >= 0) line = (idx_kmer_base + 16 * value) & ~longint'(63);
            end
          end
          if (line < 0) begin
            fail($sformatf("%s: no read to pick a line from", steps[step]));
            continue;
          end
          dram_error_response((step % 2 == 0) ? 2'b10 : 2'b11);
          dram_error_line[line] = 1;
          post(id, q, batch);
          wait_batches();
          dram_error_line.delete(line);
          dram_error_response(2'b10);
          expect_read_status(id, ST_MEM_ERROR, steps[step]);
        end
        8: begin
          flush_bucket_cache();
          batch = short_batch(JOB_LOCATE, 16, READS_REPEATS);
          kn_model_batch_params(batch, 20, 30);
          line = -1;
          for (int read = 0; read < 16 && line < 0; read++)
            if (kn_model_expect_record_count(batch, read) > 1) begin
              bit [255:0] record;
              kn_model_expect_record(batch, read, 0, record);
              line = walk_sample_line(field(record, 0, 5));
            end
          if (line < 0) begin
            fail($sformatf("%s: no walk ends on a sample line", steps[step]));
            continue;
          end
          dram_error_line[line] = 1;
          post(id, q, batch, 20, 30);
          wait_batches();
          dram_error_line.delete(line);
          $display("%s: %0d positions with MEM_ERROR", steps[step], b_pos_errors[id]);
          if (b_pos_errors[id] == 0) fail($sformatf("%s: no walk read the line", steps[step]));
        end

        // Reserved bits, with the model's index kept clean
        9: begin
          flush_bucket_cache();
          batch = short_batch(JOB_COUNT, 16, READS_NO_N | READS_EXACT);
          line = pick_bucket_line(batch);
          if (line < 0) begin
            fail($sformatf("%s: no read to pick a line from", steps[step]));
            continue;
          end
          for (int read = 0; read < 16; read++) begin
            longint rows[$];
            int path_steps;
            bit touched = 0;
            pattern_rows(batch_read_string(batch, read), rows, path_steps);
            foreach (rows[j]) if (idx_bucket_base + 64 * (rows[j] >> 7) == line) touched = 1;
            touches.push_back(touched);
          end
          old = kn_model_bucket_poke(index, line + 63, 'h80);
          prepare(id, q, batch);
          ring_post(id);
          take_format_batch(id, touches, steps[step]);
          void'(kn_model_bucket_poke(index, line + 63, old));
          flush_bucket_cache();
        end
        10: begin
          bit [511:0] bits = '0;
          batch = short_batch(JOB_COUNT, 16, READS_NO_N | READS_EXACT);
          value = -1;
          line = -1;

          // An entry whose line no other read of the batch looks up
          for (int read = 0; read < 16 && value < 0; read++) begin
            longint candidate = count_kmer_value(batch, read);
            bit shared = 0;
            if (candidate < 0) continue;
            for (int other = 0; other < 16; other++) begin
              longint seen = count_kmer_value(batch, other);
              if (seen >= 0 && seen != candidate && (seen >> 2) == (candidate >> 2)) shared = 1;
            end
            if (!shared) value = candidate;
          end
          if (value < 0) begin
            fail($sformatf("%s: no read to pick an entry from", steps[step]));
            continue;
          end
          line = (idx_kmer_base + 16 * value) & ~longint'(63);
          for (int read = 0; read < 16; read++)
            touches.push_back(count_kmer_value(batch, read) == value);
          bits[128*(value%4)+127] = 1'b1;
          dram_line_bits(line, bits);
          prepare(id, q, batch);
          ring_post(id);
          take_format_batch(id, touches, steps[step]);
          dram_line_bits_clear();
          flush_bucket_cache();
        end

        // Host read errors
        11, 12: begin
          prepare(id, q, short_batch(JOB_COUNT, 8, READS_NO_N));
          if (step == 11) begin
            host.read_error_base.push_back(b_len_addr[id] + 4);
            host.read_error_limit.push_back(b_len_addr[id] + 6);
          end else begin
            int length = kn_model_batch_length(b_handle[id], 3);
            host.read_error_base.push_back(b_read_addr[id] + 320 * 3 + length / 2);
            host.read_error_limit.push_back(b_read_addr[id] + 320 * 3 + length / 2 + 1);
          end
          ring_post(id);
          wait_batches();
          host.clear_errors();
          expect_read_status(id, ST_HOST_ERROR, steps[step]);
        end

        // Faulty descriptors
        13, 14: begin
          prepare(id, q, short_batch(JOB_COUNT, 4, READS_NO_N));
          b_status[id] = ST_DESC_FAULT;
          if (step == 13) b_desc[id][`KN_DESC_TYPE] = 8'($urandom_range(255, 3));
          else b_desc[id][384+$urandom_range(127)] = 1'b1;
          ring_post(id);
          wait_batches();
          if (!b_done[id]) fail($sformatf("%s: no completion record", steps[step]));
        end

        // Result write error
        15: begin
          int failed_before = host.failed_write_addr.size();
          prepare(id, q, short_batch(JOB_COUNT, 8, READS_NO_N));
          host.write_error_base.push_back(b_res_addr[id] + 32);
          host.write_error_limit.push_back(b_res_addr[id] + 64);
          b_status[id] = ST_WRITE_ERROR;
          ring_post(id);
          wait_batches();
          host.clear_errors();
          if (!b_done[id]) fail($sformatf("%s: no completion record", steps[step]));
          if (host.failed_write_addr.size() == failed_before)
            fail($sformatf("%s: the failing summary write never happened", steps[step]));
        end

        // Descriptor fetch error, which stops the ring
        default: begin
          longint slot = ring_base(q) + 64 * (ring_prod[q] % (1 << ring_size_log2[q]));
          prepare(id, q, short_batch(JOB_COUNT, 8, READS_NO_N));
          b_status[id] = ST_RING_FAULT;
          host.read_error_base.push_back(slot);
          host.read_error_limit.push_back(slot + 64);
          ring_post(id);
          wait_batches();
          if (!b_done[id]) fail($sformatf("%s: no completion record", steps[step]));
        end
      endcase
      check_error_irq(q, steps[step], ST_LENGTH_ERROR, step != 1, step == 16);
    end

    // Ring q back in service
    host.clear_errors();
    ring_recover(q);
    post(id, q, short_batch(JOB_COUNT, 8, READS_NO_N));
    wait_batches();
    check_error_irq(q, "good batch after CLEAR", ST_OK, 0);
  endtask

  // Reset in mid-traffic with the bus models reset too, then a full batch
  task automatic test_reset();
    int id;
    longint reads_before;
    start_engine(4);
    for (int q = 0; q < 4; q++) post(id, q, kn_model_batch_make(index, JOB_COUNT, 64, $urandom,
                                                                  0));
    reads_before = dram_reads[0] + dram_reads[1] + dram_reads[2] + dram_reads[3];
    waiting = 1;
    progress_cycle = cycle;
    while (dram_reads[0] + dram_reads[1] + dram_reads[2] + dram_reads[3] < reads_before + 300)
      @(posedge clk);
    waiting = 0;
    repeat ($urandom_range(50)) @(posedge clk);
    $display("cover: reset at cycle %0d with DRAM and host traffic in flight", cycle);
    strict_reset = $test$plusargs("strict_reset");
    reset_engine(8, 1);
    strict_reset = 0;

    // Everything is back to its reset value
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

    // Run again on the same index
    axil.write(`KN_REG_IRQ_ENABLE, 32'hffff_ffff);
    program_index(index);
    for (int q = 0; q < 2; q++) ring_setup(q);
    post(id, 0, kn_model_batch_make(index, JOB_COUNT, 256, $urandom, 0));
    post(id, 1, kn_model_batch_make(index, JOB_COUNT, 32, $urandom, 0));
    wait_batches();

    // A reset while idle, and again an access in the first cycle
    reset_engine(3, 1);
    program_index(index);
    ring_setup(0);
    axil.write(`KN_REG_IRQ_ENABLE, 32'hffff_ffff);
    post(id, 0, kn_model_batch_make(index, JOB_COUNT, 16, $urandom, 0));
    wait_batches();
  endtask

  // Index registers refused while busy, accepted while idle, and a second index
  task automatic test_index_regs();
    int id;
    logic [31:0] status;
    chandle first_index;
    int reads = 128;
    void'($value$plusargs("index_reads=%d", reads));
    start_engine(1);
    first_index = index;
    post(id, 0, kn_model_batch_make(index, JOB_COUNT, reads, $urandom, 0));
    repeat (200) @(posedge clk);
    axil.read(`KN_REG_STATUS, status);
    if (status[0]) fail("ENGINE_IDLE set with a batch running");
    axil.write(`KN_REG_BUCKET_BASE_LO, 32'h0001_0000, `KN_RESP_SLVERR);
    axil.write(`KN_REG_COUNT_G_LO, 32'h1234, `KN_RESP_SLVERR);
    axil.write(`KN_REG_SAMPLE_SHIFT, 2, `KN_RESP_SLVERR);
    axil.write(`KN_REG_CONTIG_INDEX, 5, `KN_RESP_SLVERR);
    axil.write(`KN_REG_CONTIG_START_HI, 1, `KN_RESP_SLVERR);
    axil.write(ring_reg(0, `KN_RREG_BASE_LO), 32'h4000, `KN_RESP_SLVERR);
    axil.write(ring_reg(0, `KN_RREG_CPL_SIZE), 2, `KN_RESP_SLVERR);
    wait_batches();
    wait_idle();

    // Same index rewritten while idle, then run again
    program_index(index);
    post(id, 0, kn_model_batch_make(index, JOB_COUNT, reads / 2, $urandom, 0));
    wait_batches();
    wait_idle();

    // A second index, then back to the first; every cached line must go
    build_index(model_seed + 7919, genome_length * 3 / 4, sample_shift);
    post(id, 0, kn_model_batch_make(index, JOB_COUNT, reads, $urandom, 0));
    wait_batches();
    wait_idle();
    program_index(first_index);
    post(id, 0, kn_model_batch_make(index, JOB_COUNT, reads, $urandom, 0));
    wait_batches();
  endtask

  // Ring 0's host reads no completions while ring 1 keeps completing
  task automatic test_cpl_credit();
    int id;
    start_engine(2, 6, 1);
    cpl_hold[0] = 1;
    for (int i = 0; i < 5; i++) post(id, 0, kn_model_batch_make(index, JOB_COUNT, 4, $urandom,
                                                                  0));
    for (int i = 0; i < 10; i++) post(id, 1, kn_model_batch_make(index, JOB_COUNT, 6, $urandom,
                                                                   0));
    wait_batches(2000000, 'h2);
    repeat (3000) @(posedge clk);
    service_completions();
    axil.read_check(ring_reg(0, `KN_RREG_CPL_PROD), 2, 32'hffff);
    axil.read_check(ring_reg(0, `KN_RREG_CONS), 2, 32'hffff);
    if (ring_pending[0].size() != 3)
      fail($sformatf("ring 0 completed %0d batches with two completion slots",
                     5 - ring_pending[0].size()));
    cpl_hold[0] = 0;
    axil.write(ring_reg(0, `KN_RREG_CPL_CONS), cpl_seen[0]);
    wait_batches();
  endtask

  // A failed completion write: no CPL_PROD update, FAULT, error interrupt
  task automatic test_cpl_write_error();
    int first;
    int failing;
    int later;
    logic [31:0] status;
    start_engine(1);
    post(first, 0, kn_model_batch_make(index, JOB_COUNT, 8, $urandom, 0));
    wait_batches();
    // The failing response is held back so that the next batch finishes meanwhile
    host.write_error_base.push_back(cpl_base(0) + 32);
    host.write_error_limit.push_back(cpl_base(0) + 64);
    host.error_response_delay = 3000;
    post(failing, 0, kn_model_batch_make(index, JOB_COUNT, 8, $urandom, 0));
    post(later, 0, kn_model_batch_make(index, JOB_COUNT, 2, $urandom, 0));
    waiting = 1;
    progress_cycle = cycle;
    do begin
      repeat (poll_gap) @(posedge clk);
      axil.read(ring_reg(0, `KN_RREG_STATUS), status);
    end while (!status[1] || status[2]);
    waiting = 0;
    if (host.failed_write_addr.size() == 0) fail("the completion write never happened");
    axil.read_check(ring_reg(0, `KN_RREG_CPL_PROD), 1, 32'hffff);
    if (host.peek_written(cpl_base(0) + 64) != 0) fail("completion record after the fault");
    check_ring_error(0, ST_RING_FAULT);
    host.clear_errors();
    host.error_response_delay = 0;
    ring_recover(0);
    post(first, 0, kn_model_batch_make(index, JOB_COUNT, 8, $urandom, 0));
    wait_batches();
  endtask

  // Error interrupt of ring q after an error: bit 16 + q set with irq high, then the host's
  // clear. Only the error interrupts are enabled, so irq follows them alone. Where another
  // raise may follow at once, the value after the clear is only shown.
  task automatic later_error_irq(int q, string step, bit clear_settles = 1,
                                 int wait_limit = 16);
    logic [31:0] status;
    int wait_cycles = 0;
    while (irq !== 1'b1 && wait_cycles < wait_limit) begin
      @(posedge clk);
      wait_cycles++;
    end
    axil.read(`KN_REG_IRQ_STATUS, status);
    $display("%s: IRQ_STATUS 0x%08h, irq %b", step, status, irq);
    if (!status[16+q])
      fail($sformatf("%s: ring %0d error interrupt not raised, IRQ_STATUS 0x%08h, irq %b", step,
                     q, status, irq));
    else if (irq !== 1'b1)
      fail($sformatf("%s: irq %b with IRQ_STATUS 0x%08h", step, irq, status));
    axil.write(`KN_REG_IRQ_STATUS, 32'(1) << (16 + q));
    axil.read(`KN_REG_IRQ_STATUS, status);
    if (!clear_settles)
      $display("%s: IRQ_STATUS 0x%08h, irq %b after the clear", step, status, irq);
    else if (status[31:16] != 0 || irq !== 1'b0)
      fail($sformatf("%s: IRQ_STATUS 0x%08h, irq %b after writing 1 to bit %0d", step, status,
                     irq, 16 + q));
  endtask

  task automatic later_error_status(int q, bit fault, int code, string step);
    logic [31:0] status;
    axil.read(ring_reg(q, `KN_RREG_STATUS), status);
    if (status[1] !== fault || status[15:8] !== 8'(code))
      fail($sformatf("%s: ring %0d STATUS 0x%08h, expected FAULT %0d and first error code 0x%02h",
                     step, q, status, fault, code));
  endtask

  function automatic int fetches_seen(int ids[3]);
    int seen = 0;
    foreach (ids[i]) if (host_read_seen(b_desc_addr[ids[i]], 64)) seen++;
    return seen;
  endfunction

  // The error interrupt of ring q, then batch id's RING_FAULT completion, each within 20000
  // cycles; then the interrupt checked and cleared
  task automatic ring_fault_completion(int q, int id, string step);
    longint deadline;
    deadline = cycle + 20000;
    while (irq !== 1'b1 && cycle < deadline) @(posedge clk);
    if (irq !== 1'b1) fail($sformatf("%s: irq still low after 20000 cycles", step));
    deadline = cycle + 20000;
    while (!b_done[id] && cycle < deadline) begin
      service_completions();
      if (!b_done[id]) repeat (poll_gap) @(posedge clk);
    end
    if (!b_done[id]) fail($sformatf("%s: no completion record after 20000 cycles", step));
    later_error_status(q, 1, ST_RING_FAULT, step);
    later_error_irq(q, step);
  endtask

  // No error bit rises and irq stays low for the given cycles
  task automatic quiet_error_irq(string step, int cycles);
    logic [31:0] status;
    int rise_cycle = -1;
    for (int i = 0; i < cycles && rise_cycle < 0; i++) begin
      @(posedge clk);
      if (irq !== 1'b0) rise_cycle = i + 1;
    end
    axil.read(`KN_REG_IRQ_STATUS, status);
    $display("%s: IRQ_STATUS 0x%08h, irq %b", step, status, irq);
    if (rise_cycle >= 0)
      fail($sformatf("%s: irq %b %0d cycles after the write, IRQ_STATUS 0x%08h", step, irq,
                     rise_cycle, status));
    else if (status[31:16] != 0 || irq !== 1'b0)
      fail($sformatf("%s: IRQ_STATUS 0x%08h, irq %b, expected no error bit", step, status,
                     irq));
  endtask

  // Ring q after a doorbell on the faulted ring: still faulted with its first code, PROD as
  // written, and no descriptor fetched or completion written
  task automatic later_doorbell_checks(int q, int code, string step, logic [31:0] producer,
                                       logic [31:0] consumer, logic [31:0] completions);
    later_error_status(q, 1, code, step);
    repeat (2000) @(posedge clk);
    axil.read_check(ring_reg(q, `KN_RREG_PROD), producer, 32'hffff);
    axil.read_check(ring_reg(q, `KN_RREG_CONS), consumer, 32'hffff);
    axil.read_check(ring_reg(q, `KN_RREG_CPL_PROD), completions, 32'hffff);
  endtask

  // RING_FAULT as a later error of rings 9, 3 and 12, each error raising the error interrupt
  // again after the host has cleared it. Ring 5 faults once at ENABLE from doorbells written
  // while it was disabled.
  task automatic test_ring_fault_irq();
    int id;
    int ids[3];
    int hits;
    longint deadline;
    string step;
    chandle batch;
    logic [31:0] status;
    logic [31:0] consumer;
    logic [31:0] completions;
    logic [31:0] producer;
    logic [1:0] response;
    start_engine(0);
    axil.write(`KN_REG_IRQ_ENABLE, 32'hffff_0000);
    irq_check = 0;
    ring_setup(3, 3, 3);
    ring_setup(9, 2, 2);
    ring_setup(12);
    axil.read(`KN_REG_IRQ_STATUS, status);
    if (status != 0 || irq !== 1'b0)
      fail($sformatf("IRQ_STATUS 0x%08h, irq %b before any error", status, irq));

    // Ring 9: DESC_FAULT first
    step = "ring 9, DESC_FAULT";
    prepare(id, 9, kn_model_batch_make(index, JOB_COUNT, 4, $urandom, READS_NO_N));
    b_status[id] = ST_DESC_FAULT;
    b_desc[id][`KN_DESC_RSVD0] = 8'h5a;
    ring_post(id);
    wait_batches(400000, 1 << 9);
    later_error_status(9, 0, ST_DESC_FAULT, step);
    later_error_irq(9, step);

    // Ring 9: SLVERR on the next descriptor
    step = "ring 9, descriptor fetch error after DESC_FAULT";
    prepare(id, 9, kn_model_batch_make(index, JOB_COUNT, 4, $urandom, READS_NO_N));
    b_status[id] = ST_RING_FAULT;
    host.read_error_base.push_back(ring_base(9) + 64 * (ring_prod[9] % (1 << ring_size_log2[9])));
    host.read_error_limit.push_back(host.read_error_base[0] + 64);
    ring_post(id);
    wait_batches(400000, 1 << 9);
    if (!host_read_failed(b_desc_addr[id], 64))
      fail($sformatf("%s: the fetch never failed", step));
    later_error_status(9, 1, ST_DESC_FAULT, step);
    later_error_irq(9, step);
    wait_ring_quiet(9);
    host.clear_errors();

    // Ring 3: three descriptors behind one doorbell, the first one's fetch failing. A later
    // batch raises the error interrupt as its descriptor reaches decoding, which can be long
    // before its completion record. So the host memory holds the fetch data of descriptors
    // 2 and 3 until the host has cleared the bit, and lets them go one at a time. It also
    // holds the first one's SLVERR until all three fetches are issued.
    //
    // The engine issues all three fetches before the first one's response, so this step
    // checks batches whose fetch is in flight at the fault. A descriptor that is never
    // fetched takes no epoch and gets no record. Should that happen, the step checks only
    // that, and fails because the later errors went unchecked.
    for (int i = 0; i < 3; i++) begin
      prepare(ids[i], 3, kn_model_batch_make(index, JOB_COUNT, 4, $urandom, READS_NO_N));
      b_status[ids[i]] = ST_RING_FAULT;
      b_desc_addr[ids[i]] = ring_base(3) + 64 * ((ring_prod[3] + i) % (1 << ring_size_log2[3]));
      host.read_hold_base.push_back(b_desc_addr[ids[i]]);
      host.read_hold_limit.push_back(b_desc_addr[ids[i]] + 64);
    end
    host.read_error_base.push_back(b_desc_addr[ids[0]]);
    host.read_error_limit.push_back(b_desc_addr[ids[0]] + 64);
    for (int i = 0; i < 3; i++) ring_post(ids[i], i == 2);

    // All three fetches issued
    deadline = cycle + 20000;
    while (fetches_seen(ids) < 3 && cycle < deadline) @(posedge clk);
    $display("cover: ring 3 descriptor fetches in flight at the fault %0d of 3",
             fetches_seen(ids));
    foreach (host.read_log_addr[i])
      if (host.read_log_addr[i] >= ring_base(3) && host.read_log_addr[i] < ring_base(4) &&
          (host.read_log_addr[i] >> 6) != ((host.read_log_addr[i] +
                                            32 * host.read_log_beats[i] - 1) >> 6))
        fail($sformatf("ring 3: fetch burst at 0x%016h of %0d beats spans several descriptors",
                       host.read_log_addr[i], host.read_log_beats[i]));

    if (fetches_seen(ids) < 3) begin
      fail({"ring 3: a later descriptor was not fetched within 20000 cycles, so no later ",
            "error was checked"});
      for (int i = 0; i < 3; i++) host.release_reads(b_desc_addr[ids[i]]);
      wait_ring_quiet(3);
      service_completions();
      later_error_irq(3, "ring 3, RING_FAULT", 0);
      for (int i = 0; i < 3; i++)
        if (!b_done[ids[i]]) begin
          if (host_read_seen(b_desc_addr[ids[i]], 64))
            fail($sformatf("ring 3: descriptor %0d was fetched but has no completion record",
                           i + 1));
          else check_not_dispatched(ids[i], "never fetched");
        end
    end else begin
      // Descriptor 1: SLVERR
      step = "ring 3, RING_FAULT completion 1";
      host.release_reads(b_desc_addr[ids[0]]);
      ring_fault_completion(3, ids[0], step);

      // Descriptor 2: SLVERR on the faulted ring
      step = "ring 3, RING_FAULT completion 2 after a second failed fetch";
      host.read_error_base.push_back(b_desc_addr[ids[1]]);
      host.read_error_limit.push_back(b_desc_addr[ids[1]] + 64);
      host.release_reads(b_desc_addr[ids[1]]);
      ring_fault_completion(3, ids[1], step);

      // Descriptor 3: a good fetch on the faulted ring
      step = "ring 3, RING_FAULT completion 3 after a good fetch";
      host.release_reads(b_desc_addr[ids[2]]);
      ring_fault_completion(3, ids[2], step);
      if (host_read_failed(b_desc_addr[ids[2]], 64))
        fail($sformatf("%s: the fetch failed", step));
    end

    wait_ring_quiet(3);
    host.clear_errors();
    host.read_hold_base.delete();
    host.read_hold_limit.delete();
    ring_pending[3].delete();
    axil.read(`KN_REG_IRQ_STATUS, status);
    if (status[31:16] != 0 || irq !== 1'b0)
      fail($sformatf("IRQ_STATUS 0x%08h, irq %b after ring 3's last clear", status, irq));

    // Ring 9, faulted: a doorbell past the ring size. No completion marks this fault, so we
    // give the interrupt 256 cycles after the write.
    step = "ring 9, doorbell overflow after the fault";
    axil.read(ring_reg(9, `KN_RREG_CONS), consumer);
    axil.read(ring_reg(9, `KN_RREG_CPL_PROD), completions);
    axil.write(ring_reg(9, `KN_RREG_PROD), (consumer + (1 << ring_size_log2[9]) + 1) & 'hffff);
    later_error_irq(9, step, 1, 256);
    later_error_status(9, 1, ST_DESC_FAULT, step);
    repeat (2000) @(posedge clk);
    axil.read_check(ring_reg(9, `KN_RREG_CONS), consumer, 32'hffff);
    axil.read_check(ring_reg(9, `KN_RREG_CPL_PROD), completions, 32'hffff);

    // Ring 9: PROD already past the size before each of these doorbells
    step = "ring 9, second doorbell overflow";
    producer = (consumer + 3 * (1 << ring_size_log2[9]) + 5) & 'hffff;
    axil.write(ring_reg(9, `KN_RREG_PROD), producer);
    later_error_irq(9, step, 1, 256);
    later_doorbell_checks(9, ST_DESC_FAULT, step, producer, consumer, completions);

    step = "ring 9, doorbell overflow with the same PROD";
    axil.write(ring_reg(9, `KN_RREG_PROD), producer);
    later_error_irq(9, step, 1, 256);
    later_doorbell_checks(9, ST_DESC_FAULT, step, producer, consumer, completions);

    // Bytes 2 and 3 only, so no doorbell. The data would overflow the ring if its low
    // half were taken, to catch a write that ignores the strobe too.
    step = "ring 9, PROD write without a PROD byte";
    axil.write_strb(ring_reg(9, `KN_RREG_PROD),
                    32'hffff_0000 | ((producer + (1 << ring_size_log2[9]) + 3) & 'hffff),
                    4'b1100, response);
    if (response !== 2'b00)
      fail($sformatf("%s: write answered %0d, expected OKAY", step, response));
    quiet_error_irq(step, 256);
    later_doorbell_checks(9, ST_DESC_FAULT, step, producer, consumer, completions);

    // Ring 12: a LENGTH_ERROR read first
    step = "ring 12, LENGTH_ERROR";
    batch = kn_model_batch_make(index, JOB_COUNT, 8, $urandom, READS_NO_N);
    kn_model_batch_set_length(batch, 3, 321);
    post(id, 12, batch);
    wait_batches(400000, 1 << 12);
    count_statuses(id, ST_LENGTH_ERROR, hits);
    if (hits != 1)
      fail($sformatf("%s: %0d reads ended with LENGTH_ERROR, expected 1", step, hits));
    later_error_status(12, 0, ST_LENGTH_ERROR, step);
    later_error_irq(12, step);

    // Ring 12: SLVERR on the next completion record
    step = "ring 12, completion write error after LENGTH_ERROR";
    prepare(id, 12, kn_model_batch_make(index, JOB_COUNT, 8, $urandom, READS_NO_N));
    host.write_error_base.push_back(cpl_base(12) +
                                    32 * (cpl_seen[12] % (1 << cpl_size_log2[12])));
    host.write_error_limit.push_back(host.write_error_base[0] + 32);
    ring_post(id);
    deadline = cycle + 400000;
    waiting = 1;
    progress_cycle = cycle;
    do begin
      repeat (poll_gap) @(posedge clk);
      axil.read(ring_reg(12, `KN_RREG_STATUS), status);
    end while ((!status[1] || status[2]) && cycle < deadline);
    waiting = 0;
    if (host.failed_write_addr.size() == 0) fail($sformatf("%s: the write never failed", step));
    axil.read_check(ring_reg(12, `KN_RREG_CPL_PROD), 1, 32'hffff);
    later_error_irq(12, step);
    later_error_status(12, 1, ST_LENGTH_ERROR, step);
    ring_pending[12].delete();
    host.clear_errors();

    // Ring 5: doorbells past the size while disabled
    step = "ring 5, doorbells while disabled";
    ring_setup(5, 2, 2);
    axil.write(ring_reg(5, `KN_RREG_CONTROL), 0);
    later_error_status(5, 0, 0, step);
    axil.read_check(ring_reg(5, `KN_RREG_CONS), 0, 32'hffff);
    axil.write(ring_reg(5, `KN_RREG_PROD), 5);
    axil.write(ring_reg(5, `KN_RREG_PROD), 9);
    quiet_error_irq(step, 256);
    later_error_status(5, 0, 0, step);
    axil.read_check(ring_reg(5, `KN_RREG_PROD), 9, 32'hffff);

    // Ring 5: one fault at ENABLE
    step = "ring 5, ENABLE with PROD - CONS past the size";
    axil.write(ring_reg(5, `KN_RREG_CONTROL), 1);
    later_error_irq(5, step, 1, 256);
    quiet_error_irq({step, ", after the clear"}, 256);
    later_doorbell_checks(5, ST_RING_FAULT, step, 9, 0, 0);
    if (host_read_seen(ring_base(5), 64 << ring_size_log2[5]))
      fail($sformatf("%s: a descriptor was fetched", step));
    for (int slot = 0; slot < (1 << cpl_size_log2[5]); slot++)
      if (host.peek_written(cpl_base(5) + 32 * slot) != 0)
        fail($sformatf("%s: completion slot %0d written", step, slot));

    // Ring 5: disable and CLEAR
    step = "ring 5, CLEAR after the fault";
    axil.write(ring_reg(5, `KN_RREG_CONTROL), 0);
    wait_ring_quiet(5);
    axil.write(ring_reg(5, `KN_RREG_STATUS), 32'h8000_0000);
    later_error_status(5, 0, 0, step);
    axil.read_check(ring_reg(5, `KN_RREG_PROD), 0, 32'hffff);
    axil.read_check(ring_reg(5, `KN_RREG_CONS), 0, 32'hffff);

    // Ring 5: a doorbell between two CLEARs. CLEAR must zero PROD again, or the ENABLE
    // below faults.
    step = "ring 5, doorbell on the cleared ring";
    axil.write(ring_reg(5, `KN_RREG_PROD), 9);
    quiet_error_irq(step, 256);
    axil.write(ring_reg(5, `KN_RREG_STATUS), 32'h8000_0000);
    later_error_status(5, 0, 0, step);
    axil.read_check(ring_reg(5, `KN_RREG_PROD), 0, 32'hffff);

    step = "ring 5, ENABLE after the second CLEAR";
    axil.write(ring_reg(5, `KN_RREG_CONTROL), 1);
    quiet_error_irq(step, 256);
    later_error_status(5, 0, 0, step);
    axil.read_check(ring_reg(5, `KN_RREG_CONS), 0, 32'hffff);
    axil.read_check(ring_reg(5, `KN_RREG_CPL_PROD), 0, 32'hffff);
    if (host_read_seen(ring_base(5), 64 << ring_size_log2[5]))
      fail($sformatf("%s: a descriptor was fetched", step));
    axil.write(ring_reg(5, `KN_RREG_CONTROL), 0);
    wait_ring_quiet(5);

    // Ring 9 disabled, cleared and enabled again, then a good batch
    axil.write(`KN_REG_IRQ_STATUS, 32'h0000_ffff);
    axil.write(`KN_REG_IRQ_ENABLE, 32'hffff_ffff);
    irq_check = 1;
    ring_recover(9);
    post(id, 9, kn_model_batch_make(index, JOB_COUNT, 16, $urandom, 0));
    wait_batches(400000, 1 << 9);
    if (!b_done[id] || b_completion[id][8*'h0A+:8] != ST_OK)
      fail("ring 9: the good batch after CLEAR did not complete OK");
    axil.read_check(ring_reg(9, `KN_RREG_STATUS), 0, 32'h0000_ff07);
    axil.read(`KN_REG_IRQ_STATUS, status);
    if (status[31:16] != 0) fail($sformatf("IRQ_STATUS 0x%08h after the good batch", status));
  endtask

  // Random count batches on a few rings
  task automatic test_random();
    int id;
    int rounds;
    rounds = 3;
    void'($value$plusargs("rounds=%d", rounds));
    start_engine(4);
    for (int round = 0; round < rounds; round++) begin
      for (int b = 0; b < 6; b++)
        post(id, $urandom_range(3), kn_model_batch_make(index, JOB_COUNT, $urandom_range(40, 1),
                                                        $urandom, 0));
      wait_batches();
    end
  endtask

  // SMEM jobs

  // With +reseed_len and +reseed_width every batch runs with re-seeding on
  task automatic test_smem();
    int id;
    int reseed_len = 0;
    int reseed_width = 0;
    void'($value$plusargs("reseed_len=%d", reseed_len));
    void'($value$plusargs("reseed_width=%d", reseed_width));
    start_engine(2);
    post(id, 0, kn_model_batch_make(index, JOB_SMEM, 48, $urandom, 0), 19, 0, -1, reseed_len,
         reseed_width);
    post(id, 1, kn_model_batch_make(index, JOB_SMEM, 32, $urandom, READS_REPEATS), 25, 0, -1,
         reseed_len, reseed_width);
    post(id, 0, kn_model_batch_make(index, JOB_SMEM, 16, $urandom, 0), 1, 0, -1, reseed_len,
         reseed_width);
    if (reseed_len != 0)
      post(id, 1, kn_model_batch_make(index, JOB_SMEM, 48, $urandom, READS_EXACT), 19, 0, -1,
           reseed_len, reseed_width);
    wait_batches();
    if (reseed_len != 0) check_reseed_seen();
  endtask

  task automatic test_smem_r4();
    int id;
    start_engine(1);
    post(id, 0, kn_model_batch_make(index, JOB_SMEM, 32, $urandom, READS_R4), 20);
    post(id, 0, kn_model_batch_make(index, JOB_SMEM, 32, $urandom, READS_R4), 12);
    wait_batches();
  endtask

  task automatic test_smem_list();
    string reads[$];
    string run_a = "";
    int id;
    chandle batch;
    int run_length = 200;
    void'($value$plusargs("a_run=%d", run_length));
    start_engine(1);
    for (int i = 0; i < run_length; i++) run_a = {run_a, "A"};
    reads.push_back(run_a);
    reads.push_back({random_genome_read(60), run_a.substr(0, run_length / 2 - 1)});
    reads.push_back(random_genome_read(100));
    batch = directed_batch(JOB_SMEM, reads);
    kn_model_batch_params(batch, 10, 0);
    if (!kn_model_expect_flags(batch, 0)[0] && run_length >= 200)
      fail("the read of A does not overflow the list");
    post(id, 0, batch, 10);
    $display("cover: the read of %0d A takes %0d steps, stall limit %0d cycles", run_length,
             kn_model_expect_steps(batch, 0), stall_limit + STEP_CYCLES * open_steps_max());
    wait_batches();

    // The longest search there is: 320 A against the 300-base run
    if (run_length < 320) begin
      string long_run = "";
      for (int i = 0; i < 320; i++) long_run = {long_run, "A"};
      reads.delete();
      reads.push_back(long_run);
      batch = directed_batch(JOB_SMEM, reads);
      post(id, 0, batch, 10);
      $display("cover: the read of 320 A takes %0d steps, stall limit %0d cycles",
               kn_model_expect_steps(batch, 0), stall_limit + STEP_CYCLES * open_steps_max());
      wait_batches();
    end
  endtask

  // Abort and errors under load

  // Summaries of a batch written so far
  function automatic int summaries_written(int id);
    int total = 0;
    for (int read = 0; read < b_count[id]; read++)
      if (host.peek_written(b_res_addr[id] + 16 * read) &
          ((read % 2 == 0) ? 32'h0000_ffff : 32'hffff_0000))
        total++;
    return total;
  endfunction

  // Service completions until a batch has written some summaries
  task automatic wait_summaries(int id, int target, longint limit = 2000000);
    longint deadline = cycle + limit;
    waiting = 1;
    progress_cycle = cycle;
    while (!b_done[id] && summaries_written(id) < target) begin
      service_completions();
      if (cycle > deadline) begin
        fail($sformatf("batch %0d wrote no %0d summaries in %0d cycles", id, target, limit));
        finish_test();
      end
      repeat (poll_gap) @(posedge clk);
    end
    waiting = 0;
  endtask

  task automatic wait_completed(int q, int completions, longint limit = 2000000);
    longint deadline = cycle + limit;
    waiting = 1;
    progress_cycle = cycle;
    while (cpl_seen[q] < completions) begin
      service_completions();
      if (cycle > deadline) begin
        fail($sformatf("ring %0d has not completed %0d batches", q, completions));
        finish_test();
      end
      repeat (poll_gap) @(posedge clk);
    end
    waiting = 0;
  endtask

  // Write ABORT with ENABLE kept set, so that only the abort can stop the fetch. A batch
  // still open may complete OK when its completion was already on its way.
  task automatic ring_abort(int q, output int open_at_abort);
    logic [31:0] consumer;
    service_completions();
    axil.read(ring_reg(q, `KN_RREG_CONS), consumer);
    open_at_abort = (consumer[15:0] - cpl_seen[q]) & 'hffff;
    for (int i = 0; i < ring_pending[q].size(); i++) begin
      int id = ring_pending[q][i];
      b_status[id] = ST_ABORTED;
      b_abort_ok[id] = 1;
      b_either_ok[id] = 1;
    end
    $display("cover: ring %0d aborted at cycle %0d with %0d batches fetched and not completed",
             q, cycle, open_at_abort);
    axil.write(ring_reg(q, `KN_RREG_CONTROL), 3);
  endtask

  // ABORT_DONE with BUSY, FAULT and the error code clear, ABORT reading 0, error interrupt
  task automatic wait_abort_done(int q, longint limit = 2000000);
    logic [31:0] status;
    longint deadline = cycle + limit;
    waiting = 1;
    progress_cycle = cycle;
    forever begin
      service_completions();
      axil.read(ring_reg(q, `KN_RREG_STATUS), status);
      if (status[0]) break;
      if (cycle > deadline) begin
        fail($sformatf("ring %0d: no ABORT_DONE after %0d cycles", q, limit));
        finish_test();
      end
      repeat (poll_gap) @(posedge clk);
    end
    waiting = 0;
    if (status[2] || status[1] || status[15:8] != 0)
      fail($sformatf("ring %0d STATUS 0x%08h at ABORT_DONE, expected BUSY, FAULT and code clear",
                     q, status));
    axil.read_check(ring_reg(q, `KN_RREG_CONTROL), 1, 3);
    axil.read(`KN_REG_IRQ_STATUS, status);
    if (!status[16+q]) fail($sformatf("ring %0d: ABORT_DONE without its error interrupt", q));
    if (irq !== 1'b1) fail("irq low with ABORT_DONE pending and enabled");
    axil.write(`KN_REG_IRQ_STATUS, 32'(1) << (16 + q));
    axil.read(`KN_REG_IRQ_STATUS, status);
    if (status[16+q]) fail($sformatf("ring %0d error interrupt survived its clear", q));
  endtask

  // Every fetched descriptor has its completion; the rest were never decoded
  task automatic check_aborted_ring(int q);
    logic [31:0] consumer;
    logic [31:0] producer;
    int unfetched;
    service_completions();
    axil.read(ring_reg(q, `KN_RREG_CONS), consumer);
    axil.read(ring_reg(q, `KN_RREG_CPL_PROD), producer);
    if (consumer[15:0] != producer[15:0])
      fail($sformatf("ring %0d: CONS %0d but CPL_PROD %0d after ABORT_DONE", q, consumer[15:0],
                     producer[15:0]));
    unfetched = (ring_prod[q] - consumer[15:0]) & 'hffff;
    if (ring_pending[q].size() != unfetched)
      fail($sformatf("ring %0d: %0d batches without completion, %0d descriptors unfetched", q,
                     ring_pending[q].size(), unfetched));
    for (int i = 0; i < ring_pending[q].size(); i++) check_not_dispatched(ring_pending[q][i], "aborted unfetched");
    for (int slot = 0; slot < (1 << cpl_size_log2[q]); slot++)
      if (host.peek_written(cpl_base(q) + 32 * slot) != 0)
        fail($sformatf("ring %0d: completion slot %0d written after the last CPL_PROD", q, slot));
    $display("cover: ring %0d left %0d descriptors unfetched at ABORT_DONE", q, unfetched);
    ring_pending[q].delete();
  endtask

  // Once one batch of the ring completes ABORTED, every later one does too
  function automatic void check_abort_order(ref int ids[$], output int aborted_batches,
                                            output int mixed_batches, output int aborted_reads);
    bit seen_aborted = 0;
    aborted_batches = 0;
    mixed_batches = 0;
    aborted_reads = 0;
    foreach (ids[i]) begin
      int id = ids[i];
      int aborted = 0;
      if (!b_done[id]) continue;
      if (b_status[id] == ST_OK && seen_aborted)
        fail($sformatf("batch %0d completed OK after an earlier batch of its ring was aborted",
                       id));
      if (b_status[id] != ST_ABORTED) continue;
      seen_aborted = 1;
      aborted_batches++;
      for (int r = 0; r < b_read_status[id].size(); r++) aborted += (b_read_status[id][r] == ST_ABORTED);
      aborted_reads += aborted;
      if (aborted > 0 && aborted < b_count[id]) mixed_batches++;
    end
  endfunction

  // A doorbell after the abort fetches nothing
  task automatic check_ring_stopped(int q);
    logic [31:0] consumer;
    int id;
    axil.read(ring_reg(q, `KN_RREG_CONS), consumer);
    post(id, q, kn_model_batch_make(index, JOB_COUNT, 4, $urandom, 0));
    repeat (3000) @(posedge clk);
    axil.read_check(ring_reg(q, `KN_RREG_CONS), consumer, 32'hffff);
    check_not_dispatched(id, "posted after the abort");
    ring_pending[q].delete();
  endtask

  task automatic check_ring_clean(int q);
    logic [31:0] status;
    axil.read_check(ring_reg(q, `KN_RREG_STATUS), 0, 32'h0000_ff07);
    axil.read(`KN_REG_IRQ_STATUS, status);
    if (status[16+q]) fail($sformatf("ring %0d error interrupt without an error", q));
  endtask

  // One batch of the mix: mostly small count and SMEM batches, with two large ones
  task automatic post_mix(output int id, input int q, input int b);
    if (b == 5) post(id, q, kn_model_batch_make(index, JOB_COUNT, 256, $urandom, 0));
    else if (b == 9) post(id, q, kn_model_batch_make(index, JOB_SMEM, 48, $urandom, 0), 19);
    else if (b % 2 == 0)
      post(id, q, kn_model_batch_make(index, JOB_COUNT, $urandom_range(8, 1), $urandom, 0));
    else post(id, q, kn_model_batch_make(index, JOB_SMEM, $urandom_range(6, 1), $urandom, 0), 19);
  endtask

  task automatic test_abort();
    int id;
    int ring_ids[$];
    int large_batch;
    int open_at_abort;
    int aborted_batches;
    int mixed_batches;
    int aborted_reads;
    int held[$];
    logic [31:0] consumer;
    start_engine(3, 6, 6);

    // Three rings busy, ring 1 aborted inside its large count batch
    for (int b = 0; b < 14; b++)
      for (int q = 0; q < 3; q++) begin
        post_mix(id, q, b);
        if (q == 1) ring_ids.push_back(id);
        if (q == 1 && b == 5) large_batch = id;
      end
    wait_summaries(large_batch, 24);
    ring_abort(1, open_at_abort);
    wait_abort_done(1);
    check_aborted_ring(1);
    check_abort_order(ring_ids, aborted_batches, mixed_batches, aborted_reads);
    $display("cover: ring 1 completed %0d batches ABORTED, %0d of them mixed, %0d reads ABORTED",
             aborted_batches, mixed_batches, aborted_reads);
    if (aborted_batches == 0 || aborted_reads == 0) fail("the abort reached no open batch");
    if (!b_done[large_batch] || b_status[large_batch] != ST_ABORTED || mixed_batches == 0)
      fail("the large batch did not complete ABORTED with finished and aborted reads");
    check_ring_stopped(1);
    wait_batches();
    check_ring_clean(0);
    check_ring_clean(2);

    // Ring 1 runs again after CLEAR
    ring_recover(1);
    post(id, 1, kn_model_batch_make(index, JOB_COUNT, 32, $urandom, 0));
    post(id, 1, kn_model_batch_make(index, JOB_SMEM, 12, $urandom, 0), 19);
    wait_batches();
    check_ring_clean(1);

    // Ring 3 with two completion slots and a host that reads none: one unread completion
    // and one open batch use up the credit when the abort comes
    ring_setup(3, 6, 1);
    cpl_hold[3] = 1;
    held.delete();
    post(id, 3, kn_model_batch_make(index, JOB_COUNT, 4, $urandom, 0));
    held.push_back(id);
    post(large_batch, 3, kn_model_batch_make(index, JOB_COUNT, 256, $urandom, 0));
    held.push_back(large_batch);
    for (int i = 0; i < 2; i++) begin
      post(id, 3, kn_model_batch_make(index, JOB_COUNT, 4, $urandom, 0));
      held.push_back(id);
    end
    wait_completed(3, 1);
    wait_summaries(large_batch, 16);
    axil.read_check(ring_reg(3, `KN_RREG_CONS), 2, 32'hffff);
    ring_abort(3, open_at_abort);
    wait_abort_done(3);
    check_aborted_ring(3);
    check_abort_order(held, aborted_batches, mixed_batches, aborted_reads);
    if (!b_done[large_batch]) fail("the open batch of the credit-bound ring has no completion");
    axil.read_check(ring_reg(3, `KN_RREG_CPL_PROD), 2, 32'hffff);

    // Credit returned after the abort fetches nothing
    axil.write(ring_reg(3, `KN_RREG_CPL_CONS), 2);
    repeat (3000) @(posedge clk);
    axil.read_check(ring_reg(3, `KN_RREG_CONS), 2, 32'hffff);
    cpl_hold[3] = 0;
    ring_recover(3);

    // Abort with the completion ring full and no batch open
    cpl_hold[3] = 1;
    for (int i = 0; i < 4; i++) post(id, 3, kn_model_batch_make(index, JOB_COUNT, 3, $urandom, 0));
    wait_completed(3, 2);
    repeat (2000) @(posedge clk);
    axil.read_check(ring_reg(3, `KN_RREG_CONS), 2, 32'hffff);
    ring_abort(3, open_at_abort);
    wait_abort_done(3);
    check_aborted_ring(3);
    axil.read_check(ring_reg(3, `KN_RREG_CPL_PROD), 2, 32'hffff);
    cpl_hold[3] = 0;
    ring_recover(3);
    post(id, 3, kn_model_batch_make(index, JOB_COUNT, 16, $urandom, 0));
    wait_batches();
    check_ring_clean(3);
    wait_idle();
  endtask

  // A line on the count path of a read, the given number of rows in
  function automatic longint path_bucket_line(chandle batch, int skip, int row_index);
    for (int read = 0; read < kn_model_batch_read_count(batch); read++) begin
      longint rows[$];
      int steps;
      int length = kn_model_batch_length(batch, read);
      if (length < 16 || length > 320) continue;
      pattern_rows(batch_read_string(batch, read), rows, steps);
      if (rows.size() <= row_index) continue;
      if (skip-- > 0) continue;
      return idx_bucket_base + 64 * (rows[row_index] >> 7);
    end
    return -1;
  endfunction

  // SLVERR on three bucket lines and a 12-mer line while four rings have batches open
  task automatic test_dram_error_load();
    int id;
    int ring_ids[4][$];
    chandle large_batches[4];
    longint lines[3];
    int kmer_done;
    int hits[4];
    int smem_hits;
    int batches_per_ring = 8;
    void'($value$plusargs("load_batches=%d", batches_per_ring));
    start_engine(4);
    large_batches[0] = kn_model_batch_make(index, JOB_COUNT, 96, $urandom, READS_NO_N | READS_EXACT);
    large_batches[1] = kn_model_batch_make(index, JOB_COUNT, 64, $urandom, 0);
    large_batches[2] = kn_model_batch_make(index, JOB_SMEM, 24, $urandom, READS_NO_N);
    large_batches[3] = kn_model_batch_make(index, JOB_SMEM, 16, $urandom, READS_NO_N | READS_REPEATS);
    lines[0] = path_bucket_line(large_batches[0], 0, 5);
    lines[1] = path_bucket_line(large_batches[0], 3, 9);
    lines[2] = path_bucket_line(large_batches[1], 1, 3);
    foreach (lines[i]) begin
      if (lines[i] < 0) begin
        fail("no read long enough to pick a bucket line");
        return;
      end
      dram_error_line[lines[i]] = 1;
    end
    kmer_done = 0;
    for (int read = 1; read < 64 && !kmer_done; read++) begin
      int length = kn_model_batch_length(large_batches[1], read);
      longint value = 0;
      bit clean = 1;
      if (length < 12 || length > 320) continue;
      for (int i = length - 12; i < length; i++) begin
        int code = base_code(kn_model_batch_byte(large_batches[1], read, i));
        if (code < 0) clean = 0;
        value = (value << 2) | (code & 3);
      end
      if (!clean) continue;
      dram_error_line[(idx_kmer_base + 16 * value) & ~longint'(63)] = 1;
      kmer_done = 1;
    end
    if (!kmer_done) fail("no read to pick a 12-mer line");

    // Small batches around the large ones, so that many epochs are open on every ring
    for (int b = 0; b < batches_per_ring; b++)
      for (int q = 0; q < 4; q++) begin
        int job = (q < 2) ? JOB_COUNT : JOB_SMEM;
        if (b == 2) post(id, q, large_batches[q], (q < 2) ? 0 : (q == 2) ? 19 : 25);
        else post(id, q, kn_model_batch_make(index, job, $urandom_range(8, 1), $urandom, 0),
                  (q < 2) ? 0 : 19);
        b_partial_ok[id] = 1;
        ring_ids[q].push_back(id);
      end
    wait_batches();

    smem_hits = 0;
    for (int q = 0; q < 4; q++) begin
      hits[q] = 0;
      for (int i = 0; i < ring_ids[q].size(); i++) begin
        int count;
        count_statuses(ring_ids[q][i], ST_MEM_ERROR, count);
        hits[q] += count;
        if (q >= 2) smem_hits += count;
      end
      if (hits[q] > 0) check_ring_error(q, ST_MEM_ERROR);
      else check_ring_clean(q);
    end
    $display("cover: MEM_ERROR reads per ring %0d %0d %0d %0d, %0d DRAM error responses", hits[0],
             hits[1], hits[2], hits[3], dram_error_reads);
    if (hits[0] == 0 || hits[1] == 0) fail("no count read reached a failing line");
    if (smem_hits == 0) fail("no SMEM read reached a failing line");
    wait_idle();

    // The same large batches again without errors
    dram_error_line.delete();
    for (int q = 0; q < 4; q++) post(id, q, large_batches[q], (q < 2) ? 0 : (q == 2) ? 19 : 25);
    wait_batches();
    wait_idle();
  endtask

  initial begin
    int two_state_seed;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("genome=%d", genome_length));
    void'($value$plusargs("sample_shift=%d", sample_shift));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("stall=%d", stall_limit));
    if (!$value$plusargs("model_seed=%d", model_seed)) model_seed = 1 + $urandom_range(1000);
    verbose = $test$plusargs("verbose");
    host_modes();
    $display("test %s: contexts %0d, IDs %0d, MSHRs %0d, epochs %0d, genome %0d, model seed %0d",
             test_name, CONTEXTS, PORT_IDS, MSHRS, EPOCHS, genome_length, model_seed);
    case (test_name)
      "single": test_single();
      "batch_sizes": test_batch_sizes();
      "full_batch": test_full_batch();
      "rings": test_rings();
      "lengths": test_lengths();
      "length_error": test_length_error();
      "n_lower": test_n_lower();
      "sentinel": test_sentinel();
      "bucket_edge": test_bucket_edge();
      "backpressure": test_backpressure();
      "err_bucket": test_err_bucket();
      "err_kmer": test_err_kmer();
      "err_length": test_err_length();
      "err_read_data": test_err_read_data();
      "err_desc": test_err_desc();
      "err_result_write": test_err_result_write();
      "desc_fault": test_desc_fault();
      "desc_fault_job": test_desc_fault_job();
      "desc_fault_irq": test_desc_fault_irq();
      "reset": test_reset();
      "index_regs": test_index_regs();
      "cpl_credit": test_cpl_credit();
      "cpl_write_error": test_cpl_write_error();
      "ring_fault_irq": test_ring_fault_irq();
      "random": test_random();
      "smem": test_smem();
      "smem_r4": test_smem_r4();
      "smem_list": test_smem_list();
      "abort": test_abort();
      "dram_error_load": test_dram_error_load();
      default: begin
        bit handled;
        run_locate_test(test_name, handled);
        if (!handled) run_perf_test(test_name, handled);
        if (!handled) run_cover_test(test_name, handled);
        if (!handled) run_load_test(test_name, handled);
        if (!handled) run_slowport_test(test_name, handled);
        if (!handled) run_reseed_test(test_name, handled);
        if (!handled) run_reseed_err_test(test_name, handled);
        if (!handled) run_reseed_sweep_test(test_name, handled);
        if (!handled) fail($sformatf("unknown test %s", test_name));
      end
    endcase
    repeat (10) @(posedge clk);
    finish_test();
  end

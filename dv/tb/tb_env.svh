// Test environment: setup, batch posting and the scoreboard (included in tb)

  // Knobs from plusargs
  string test_name = "single";
  longint genome_length = 40000;
  int sample_shift = 5;
  int model_seed = 1;
  longint max_cycles = 4000000;
  longint stall_limit = 40000;
  int poll_gap = 64;
  bit verbose;

  // Index build options of the model, such as the high area bases (2)
  int index_options;

  // Watchdog armed while the testbench waits on the engine
  bit waiting;

  // A read whose buckets stay in the cache makes no transfer while it searches.
  // The specification allows about a million cycles for about 41,000 steps, so
  // the stall limit grows by 25 cycles for every step of the longest open read.
  localparam longint STEP_CYCLES = 25;

  // Host address map; ring q's result window starts at WINDOW_AREA + q * 2^40
  localparam longint RING_AREA = 64'h0000_7000_0000_0000;
  localparam longint CPL_AREA = 64'h0000_7100_0000_0000;
  localparam longint DATA_AREA = 64'h0000_7200_0000_0000;
  localparam longint WINDOW_AREA = 64'h0001_0000_0000_0000;
  localparam longint WINDOW_SIZE = 64'h0000_0100_0000_0000;
  longint data_next = DATA_AREA;
  longint window_next[16];

  // Ring state as the host sees it
  int ring_size_log2[16];
  int cpl_size_log2[16];
  int ring_prod[16];
  int cpl_seen[16];
  bit cpl_hold[16];
  bit irq_check = 1;
  int ring_pending[16][$];
  int completions_seen;

  // Batches
  int batch_total;
  chandle b_handle[int];
  int b_ring[int];
  int b_seq[int];
  longint b_tag[int];
  int b_job[int];
  int b_count[int];
  int b_cap[int];
  longint b_read_addr[int];
  longint b_len_addr[int];
  longint b_res_addr[int];
  int b_res_size[int];
  int b_status[int];
  bit b_overflow_ok[int];
  bit b_abort_ok[int];
  bit b_either_ok[int];
  bit b_partial_ok[int];
  int b_min_len[int];
  int b_reseed_len[int];
  int b_reseed_width[int];
  chandle b_index[int];
  int b_reseed_records[int];
  int b_steps_max[int];
  bit b_done[int];
  bit [511:0] b_desc[int];
  longint b_desc_addr[int];
  longint b_records[int];
  bit [255:0] b_completion[int];
  int b_read_status[int][$];

  chandle index_list[$];

  // Index constants for the testbench's own path computations
  longint idx_c[5];
  longint idx_primary;
  longint idx_bucket_base;
  longint idx_sample_base;
  longint idx_kmer_base;

  // Contig table as the engine holds it: every entry written, and the count
  longint contig_table[int];
  int contig_count_reg;

  // Re-seed checks over every batch with re-seeding on. Directed tests read these to see
  // that their case was compared.
  longint reseed_batches;
  longint reseed_reads;
  longint reseed_reads_compared;
  longint reseed_reads_skipped;
  longint reseed_records_compared;
  longint reseed_flagged_compared;
  longint reseed_flagged_sourced;
  longint reseed_overflow_reads;

  import "DPI-C" function void kn_model_batch_reseed(chandle batch, int reseed_len,
                                                     int reseed_width);
  import "DPI-C" function int kn_bwa_two_rounds(chandle index, chandle batch, int read,
                                                int min_len, int reseed_len, int reseed_width);
  import "DPI-C" function void kn_bwa_match_fields(int number, output longint k, output longint l,
                                                   output longint s, output int start,
                                                   output int finish, output int reseed);
  import "DPI-C" function longint kn_bwa_count(chandle index, chandle batch, int read, int start,
                                               int finish);

  // Located positions checked against the text
  longint cover_pos_text;
  longint cover_pos_reverse;
  longint cover_pos_boundary_contig;
  longint cover_pos_boundary_strand;
  longint cover_pos_failed;
  longint cover_pos_dropped;
  int b_pos_errors[int];

  function automatic longint align32(longint value);
    return (value + 31) & ~longint'(31);
  endfunction

  function automatic int base_code(int ascii);
    case (ascii)
      "A", "a": return 0;
      "C", "c": return 1;
      "G", "g": return 2;
      "T", "t": return 3;
      default: return -1;
    endcase
  endfunction

  function automatic longint field(bit [255:0] data, int offset, int bytes);
    longint value = 0;
    for (int b = bytes - 1; b >= 0; b--) value = (value << 8) | data[8*(offset+b)+:8];
    return value;
  endfunction

  // Most steps of one read among the open batches
  function automatic longint open_steps_max();
    longint steps = 0;
    for (int q = 0; q < 16; q++)
      for (int i = 0; i < ring_pending[q].size(); i++)
        if (b_steps_max[ring_pending[q][i]] > steps) steps = b_steps_max[ring_pending[q][i]];
    return steps;
  endfunction

  // Watchdog and cycle limit, both in cycles
  always @(posedge clk) begin
    if (waiting && cycle - progress_cycle > stall_limit) begin
      automatic longint limit = stall_limit + STEP_CYCLES * open_steps_max();
      if (cycle - progress_cycle > limit) begin
        fail($sformatf("watchdog: no host or DRAM transfer for %0d cycles", limit));
        finish_test();
      end
    end
    if (cycle > max_cycles) begin
      fail($sformatf("watchdog: cycle limit %0d reached", max_cycles));
      finish_test();
    end
    if (errors > 40) begin
      $display("too many mismatches, stopping");
      finish_test();
    end
  end

  function automatic void finish_test();
    $display("host: %0d read bursts, %0d failed; %0d write beats, %0d failed",
             host.read_log_addr.size(), host.failed_read_addr.size(), host.write_beats,
             host.failed_write_addr.size());
    if (verbose)
      foreach (host.read_log_addr[i])
        if (i < 40) $display("host: read burst at 0x%016h, %0d beats", host.read_log_addr[i],
                             host.read_log_beats[i]);
    foreach (host.failed_read_addr[i])
      $display("host: failed read burst at 0x%016h, %0d beats", host.failed_read_addr[i],
               host.failed_read_beats[i]);
    $display("cycles %0d, completions %0d, DRAM reads %0d %0d %0d %0d", cycle, completions_seen,
             dram_reads[0], dram_reads[1], dram_reads[2], dram_reads[3]);
    $display("cover: DRAM IDs with two reads open %0d, most reads open on a port %0d",
             cover_dram_two_open, cover_dram_max_open);
    $display("cover: cycles of DRAM RREADY low %0d, host RREADY low %0d, host BREADY low %0d",
             cover_dram_rready_low, cover_host_rready_low, cover_host_bready_low);
    $display("cover: host read bursts ending on a 4 KB boundary %0d", cover_host_burst_to_4k);
    if (host.b_next_cycle)
      $display("cover: host write responses in the cycle after their write %0d of %0d write beats",
               host.b_next_cycle_responses, host.write_beats);
    if (cover_pos_text + cover_pos_failed + cover_pos_dropped > 0)
      $display("cover: positions held in the text %0d (reverse strand %0d), BOUNDARY at a %s",
               cover_pos_text, cover_pos_reverse, $sformatf(
               "contig start %0d and the strand end %0d, failed walks %0d, dropped %0d",
               cover_pos_boundary_contig, cover_pos_boundary_strand, cover_pos_failed,
               cover_pos_dropped));
    if (reseed_batches > 0)
      $display("reseed: %0d batches, %0d reads compared with the plain BWA-MEM rounds (%0d %s",
               reseed_batches, reseed_reads_compared, reseed_reads_skipped, $sformatf(
               "skipped for a status or an overflow flag), %0d records, %0d RESEED records %s",
               reseed_records_compared, reseed_flagged_compared, $sformatf(
               "checked against their source (%0d found); RESEED_OVERFLOW on %0d of %0d reads",
               reseed_flagged_sourced, reseed_overflow_reads, reseed_reads)));
    if (path_reads > 0)
      $display("dram: %0d SMEM and locate reads traced, %0d %s %0d, %0d %s", path_reads,
               path_clean, "reading no failing line, failing only in a short fragment",
               path_short, path_counted, "MEM_ERROR reads with their SMEM records counted");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  endfunction

  // Reset with the bus models; optionally a register read and write in the first cycle after
  task automatic reset_engine(int cycles, bit first_access = 0);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    host.reset_state();
    host.region_base.delete();
    host.region_limit.delete();
    host.written.delete();
    for (int q = 0; q < 16; q++) begin
      ring_pending[q].delete();
      ring_prod[q] = 0;
      cpl_seen[q] = 0;
      cpl_hold[q] = 0;
    end
    rst_n <= 1'b1;
    if (first_access) begin
      logic [31:0] data;
      logic [1:0] read_response;
      logic [1:0] write_response;
      @(negedge clk);
      fork
        axil.read_resp(`KN_REG_ID, data, read_response, 1);
        axil.write_strb(`KN_REG_IRQ_ENABLE, 32'h0001_0001, 4'hf, write_response, 1);
      join
      if (read_response !== 2'b00 || data !== `KN_ID_VALUE)
        fail($sformatf("first-cycle read of ID gave 0x%08h response %0d", data, read_response));
      if (write_response !== 2'b00)
        fail($sformatf("first-cycle write answered %0d", write_response));
      axil.read_check(`KN_REG_IRQ_ENABLE, 32'h0001_0001);
    end
  endtask

  // Index registers and contig table from a model image
  task automatic program_index(chandle handle, logic [1:0] expect_resp = 2'b00);
    int contigs;
    for (int address = 'h100; address <= 'h154; address += 4)
      axil.write(16'(address), 32'(kn_model_index_reg(handle, address)), expect_resp);
    contigs = kn_model_contig_count(handle);
    axil.write(`KN_REG_CONTIG_INDEX, 0, expect_resp);
    for (int i = 0; i < contigs; i++) begin
      longint start;
      start = kn_model_contig_start(handle, i);
      axil.write(`KN_REG_CONTIG_START_LO, 32'(start), expect_resp);
      axil.write(`KN_REG_CONTIG_START_HI, 32'(start >> 32), expect_resp);
      if (expect_resp == 2'b00) contig_table[i] = start;
    end
    if (expect_resp != 2'b00) return;
    contig_count_reg = contigs;
    index = handle;
    for (int c = 0; c < 4; c++) idx_c[c] = kn_model_index_value(handle, 'h120 + 8 * c);
    idx_c[4] = kn_model_index_value(handle, 'h140);
    idx_primary = kn_model_index_value(handle, 'h118);
    idx_bucket_base = kn_model_index_value(handle, 'h100);
    idx_sample_base = kn_model_index_value(handle, 'h108);
    idx_kmer_base = kn_model_index_value(handle, 'h110);
  endtask

  // Load a contig table of any count over the one the engine holds, in the engine and in
  // the model. Entries past the given starts keep their old values.
  task automatic load_contigs(ref longint starts[$], input int count);
    int delay;
    delay = axil.delay_max;
    axil.delay_max = 0;
    axil.write(`KN_REG_CONTIG_INDEX, 0);
    foreach (starts[i]) begin
      axil.write(`KN_REG_CONTIG_START_LO, 32'(starts[i]));
      axil.write(`KN_REG_CONTIG_START_HI, 32'(starts[i] >> 32));
      contig_table[i] = starts[i];
      if (kn_model_contig_set(index, i, starts[i]) != 0)
        fail($sformatf("model refused contig %0d at %0d", i, starts[i]));
    end
    axil.write(`KN_REG_CONTIG_COUNT, count);
    contig_count_reg = count;
    if (kn_model_contig_set_count(index, count) != 0)
      fail($sformatf("model refused a contig count of %0d", count));
    axil.delay_max = delay;
  endtask

  task automatic build_index(int seed, longint length, int shift, int options = 0);
    chandle handle;
    handle = kn_model_index_build(seed, length, shift, options);
    if (handle == null) begin
      fail($sformatf("model could not build an index of %0d bases", length));
      finish_test();
    end
    index_list.push_back(handle);
    program_index(handle);
  endtask

  task automatic write64(logic [15:0] address, longint value, logic [1:0] expect_resp = 2'b00);
    axil.write(address, 32'(value), expect_resp);
    axil.write(address + 4, 32'(value >> 32), expect_resp);
  endtask

  function automatic logic [15:0] ring_reg(int q, int offset);
    return 16'(`KN_REG_RING_BASE + `KN_REG_RING_STRIDE * q + offset);
  endfunction

  function automatic longint ring_base(int q);
    return RING_AREA + (longint'(q) << 24);
  endfunction

  function automatic longint cpl_base(int q);
    return CPL_AREA + (longint'(q) << 24);
  endfunction

  // Program and enable ring q
  task automatic ring_setup(int q, int size_log2 = 6, int cpl_log2 = 6);
    ring_size_log2[q] = size_log2;
    cpl_size_log2[q] = cpl_log2;
    if (window_next[q] == 0) window_next[q] = WINDOW_AREA + (longint'(q) << 40);
    write64(ring_reg(q, `KN_RREG_BASE_LO), ring_base(q));
    axil.write(ring_reg(q, `KN_RREG_SIZE), size_log2);
    write64(ring_reg(q, `KN_RREG_CPL_BASE_LO), cpl_base(q));
    axil.write(ring_reg(q, `KN_RREG_CPL_SIZE), cpl_log2);
    write64(ring_reg(q, `KN_RREG_WIN_BASE_LO), WINDOW_AREA + (longint'(q) << 40));
    write64(ring_reg(q, `KN_RREG_WIN_LIMIT_LO), WINDOW_AREA + (longint'(q) << 40) + WINDOW_SIZE);
    host.region_base.push_back(cpl_base(q));
    host.region_limit.push_back(cpl_base(q) + (32 << cpl_log2));
    axil.write(ring_reg(q, `KN_RREG_CONTROL), 1);
  endtask

  // Host buffers start at a random 32-byte offset so bursts meet 4 KB boundaries
  function automatic longint alloc_data(longint bytes);
    longint address;
    address = data_next + 32 * $urandom_range(127);
    data_next = (address + bytes + 8191) & ~longint'(4095);
    return address;
  endfunction

  function automatic longint alloc_result(int q, longint bytes);
    longint address;
    address = window_next[q] + 32 * $urandom_range(127);
    window_next[q] = (address + bytes + 8191) & ~longint'(4095);
    host.region_base.push_back(address);
    host.region_limit.push_back(address + bytes);
    return address;
  endfunction

  // Lay out a batch in host memory and build its descriptor. A result size of
  // -1 fits every record the model expects.
  task automatic prepare(output int id, input int q, input chandle batch, input int min_len = 0,
                         input int cap = 0, input longint result_size = -1,
                         input int reseed_len = 0, input int reseed_width = 0);
    int count;
    longint read_bytes;
    longint summary_bytes;
    bit [255:0] beat;
    bit [511:0] descriptor;
    id = batch_total++;
    kn_model_batch_reseed(batch, reseed_len, reseed_width);
    kn_model_batch_params(batch, min_len, cap);
    count = kn_model_batch_read_count(batch);
    b_handle[id] = batch;
    b_ring[id] = q;
    b_job[id] = 0;
    b_count[id] = count;
    b_cap[id] = cap;
    b_tag[id] = {$urandom(), $urandom()};
    b_status[id] = ST_OK;
    b_overflow_ok[id] = 0;
    b_abort_ok[id] = 0;
    b_either_ok[id] = 0;
    b_partial_ok[id] = 0;
    b_min_len[id] = min_len;
    b_reseed_len[id] = reseed_len;
    b_reseed_width[id] = reseed_width;
    b_index[id] = index;
    b_reseed_records[id] = 0;
    if (reseed_len != 0) reseed_batches++;
    b_done[id] = 0;
    b_steps_max[id] = 0;
    for (int read = 0; read < count; read++)
      if (kn_model_expect_steps(batch, read) > b_steps_max[id])
        b_steps_max[id] = kn_model_expect_steps(batch, read);
    summary_bytes = align32(16 * count);
    if (result_size < 0) result_size = summary_bytes + 32 * kn_model_expect_total_records(batch);
    b_res_size[id] = int'(result_size);
    b_len_addr[id] = alloc_data(2 * count);
    b_read_addr[id] = alloc_data(320 * count);
    b_res_addr[id] = alloc_result(q, result_size);
    for (longint offset = 0; offset < 2 * count; offset += 32) begin
      kn_model_batch_length_beat(batch, offset, beat);
      host.poke(b_len_addr[id] + offset, beat);
    end
    read_bytes = 320 * longint'(count);
    for (longint offset = 0; offset < read_bytes; offset += 32) begin
      kn_model_batch_read_beat(batch, offset, beat);
      host.poke(b_read_addr[id] + offset, beat);
    end
    kn_model_batch_descriptor(batch, b_read_addr[id], b_len_addr[id], b_res_addr[id],
                              int'(result_size), b_tag[id], descriptor);
    b_desc[id] = descriptor;
    b_job[id] = int'(descriptor[7:0]);
    if (b_job[id] == JOB_LOCATE) check_model_positions(batch);
  endtask

  // Write the descriptor into its ring slot; ring the doorbell unless told not to
  task automatic ring_post(int id, bit doorbell = 1);
    int q;
    longint address;
    q = b_ring[id];
    address = ring_base(q) + 64 * (ring_prod[q] % (1 << ring_size_log2[q]));
    b_desc_addr[id] = address;
    host.poke(address, b_desc[id][255:0]);
    host.poke(address + 32, b_desc[id][511:256]);
    b_seq[id] = ring_prod[q] & 'hffff;
    ring_prod[q] = (ring_prod[q] + 1) & 'hffff;
    ring_pending[q].push_back(id);
    if (doorbell) axil.write(ring_reg(q, `KN_RREG_PROD), ring_prod[q]);
  endtask

  task automatic ring_doorbell(int q);
    axil.write(ring_reg(q, `KN_RREG_PROD), ring_prod[q]);
  endtask

  task automatic post(output int id, input int q, input chandle batch, input int min_len = 0,
                      input int cap = 0, input longint result_size = -1,
                      input int reseed_len = 0, input int reseed_width = 0);
    prepare(id, q, batch, min_len, cap, result_size, reseed_len, reseed_width);
    ring_post(id);
  endtask

  // Whether a failed host read burst overlaps [address, address + bytes)
  function automatic bit host_read_failed(longint address, longint bytes);
    foreach (host.failed_read_addr[i])
      if (address < host.failed_read_addr[i] + 32 * host.failed_read_beats[i] &&
          address + bytes > host.failed_read_addr[i])
        return 1;
    return 0;
  endfunction

  function automatic bit host_read_seen(longint address, longint bytes);
    foreach (host.read_log_addr[i])
      if (address < host.read_log_addr[i] + 32 * host.read_log_beats[i] &&
          address + bytes > host.read_log_addr[i])
        return 1;
    return 0;
  endfunction

  function automatic bit dram_line_failed(longint byte_address);
    return dram_error_line.exists(byte_address & ~longint'(63));
  endfunction

  // Whether a count search of the read touches a failing DRAM line
  function automatic bit count_path_fails(chandle batch, int read);
    int length;
    int codes[320];
    longint k;
    longint l;
    longint s;
    int start;
    bit [119:0] interval;
    length = kn_model_batch_length(batch, read);
    if (length < 1 || length > 320) return 0;
    for (int i = 0; i < length; i++) begin
      codes[i] = base_code(kn_model_batch_byte(batch, read, i));
      if (codes[i] < 0) return 0;
    end
    if (length >= 12) begin
      longint value = 0;
      longint address;
      bit [511:0] line;
      for (int i = length - 12; i < length; i++) value = (value << 2) | codes[i];
      address = idx_kmer_base + 16 * value;
      if (dram_line_failed(address)) return 1;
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
      if (k >= 1 && dram_line_failed(idx_bucket_base + 64 * ((k - 1) >> 7))) return 1;
      if (dram_line_failed(idx_bucket_base + 64 * ((k + s - 1) >> 7))) return 1;
      kn_model_extend(index, k, l, s, codes[i], 1, interval);
      k = interval[39:0];
      l = interval[79:40];
      s = interval[119:80];
    end
    return 0;
  endfunction

  // Size of the pending re-seed store of a context
  localparam int PENDING_DEPTH = 4;

  // Reads judged by the trace under DRAM errors: all, with no failing line, failing only in
  // a short fragment, and MEM_ERROR reads whose SMEM record count was compared
  longint path_reads;
  longint path_clean;
  longint path_short;
  longint path_counted;

  // Lines that traced searches read, kept while path_logging is set
  bit path_logging;
  bit path_first_lines[longint];
  bit path_reseed_lines[longint];

  // Every line read in order, and whether a RESEED output was found before it
  longint path_line_order[$];
  bit path_line_after[$];
  bit path_reseed_found;

  function automatic bit path_read_fails(longint address, bit reseed);
    longint line = address & ~longint'(63);
    if (path_logging) begin
      if (reseed) path_reseed_lines[line] = 1;
      else path_first_lines[line] = 1;
      path_line_order.push_back(line);
      path_line_after.push_back(path_reseed_found);
    end
    return dram_line_failed(line);
  endfunction

  function automatic bit path_step_fails(longint k, longint s, bit reseed);
    bit failed = 0;
    if (k >= 1) failed = path_read_fails(idx_bucket_base + 64 * ((k - 1) >> 7), reseed);
    if (path_read_fails(idx_bucket_base + 64 * ((k + s - 1) >> 7), reseed)) failed = 1;
    return failed;
  endfunction

  // Outputs of a traced search in the order the engine writes them, those shorter than the
  // minimum length left out
  int path_start[$];
  int path_end[$];
  longint path_size[$];
  bit path_reseed[$];

  // One anchor's forward and backward pass with minimum interval size m, as the
  // specification runs it. Gives 1 at the first 12-mer or bucket read on a failing line and
  // stops there, with the outputs found before it already in the trace.
  function automatic bit anchor_trace(ref int codes[320], input int fragment_start,
                                      input int fragment_end, input int x, input longint m,
                                      input int min_len, input bit reseed, input bit counted,
                                      inout int steps, output int next_anchor);
    longint list_k[$];
    longint list_l[$];
    longint list_s[$];
    int list_end[$];
    longint prev_k[$];
    longint prev_l[$];
    longint prev_s[$];
    int prev_end[$];
    longint k;
    longint l;
    longint s;
    int finish;
    int i;
    int last_start;
    int found;
    bit overflow;
    bit [119:0] interval;
    next_anchor = x + 1;

    // Start from the 12-mer table or from one base
    k = idx_c[codes[x]] + 1;
    l = idx_c[3-codes[x]] + 1;
    s = idx_c[codes[x]+1] - idx_c[codes[x]];
    finish = x + 1;
    if (x + 11 < fragment_end && x + 11 - fragment_start < min_len) begin
      longint value = 0;
      longint address;
      bit [511:0] line;
      for (int j = x; j < x + 12; j++) value = (value << 2) | codes[j];
      address = idx_kmer_base + 16 * value;
      if (path_read_fails(address, reseed)) return 1;
      kn_model_dram_line(index, address & ~longint'(63), line);
      if (line[128*(value%4)+80+:40] >= m) begin
        k = line[128*(value%4)+:40];
        l = line[128*(value%4)+40+:40];
        s = line[128*(value%4)+80+:40];
        finish = x + 12;
      end
    end

    // Forward pass, ending after the push of the first size below m
    overflow = 0;
    for (i = finish; i < fragment_end; i++) begin
      longint next_k;
      longint next_l;
      longint next_s;
      steps += counted;
      if (path_step_fails(l, s, reseed)) return 1;
      kn_model_extend(index, k, l, s, codes[i], 0, interval);
      next_k = interval[39:0];
      next_l = interval[79:40];
      next_s = interval[119:80];
      if (next_s != s) begin
        if (list_s.size() == LIST_DEPTH) begin
          overflow = 1;
          break;
        end
        list_k.push_back(k);
        list_l.push_back(l);
        list_s.push_back(s);
        list_end.push_back(finish);
        if (next_s < m) break;
      end
      k = next_k;
      l = next_l;
      s = next_s;
      finish = i + 1;
    end
    if (i == fragment_end && !overflow && list_s.size() < LIST_DEPTH) begin
      list_k.push_back(k);
      list_l.push_back(l);
      list_s.push_back(s);
      list_end.push_back(finish);
    end

    // Backward pass over the list, longest first
    for (int j = list_s.size() - 1; j >= 0; j--) begin
      prev_k.push_back(list_k[j]);
      prev_l.push_back(list_l[j]);
      prev_s.push_back(list_s[j]);
      prev_end.push_back(list_end[j]);
    end
    last_start = -1;
    found = 0;
    for (int position = x - 1; position >= fragment_start - 1; position--) begin
      int c = (position < fragment_start) ? -1 : codes[position];
      longint curr_k[$];
      longint curr_l[$];
      longint curr_s[$];
      int curr_end[$];
      for (int j = 0; j < prev_s.size(); j++) begin
        longint next_k = 0;
        longint next_l = 0;
        longint next_s = 0;
        if (c >= 0) begin
          steps += counted;
          if (path_step_fails(prev_k[j], prev_s[j], reseed)) return 1;
          kn_model_extend(index, prev_k[j], prev_l[j], prev_s[j], c, 1, interval);
          next_k = interval[39:0];
          next_l = interval[79:40];
          next_s = interval[119:80];
        end
        if (c < 0 || next_s < m) begin
          if (curr_s.size() == 0 && (found == 0 || position + 1 < last_start)) begin
            found++;
            last_start = position + 1;
            if (prev_end[j] - last_start >= min_len) begin
              path_start.push_back(last_start);
              path_end.push_back(prev_end[j]);
              path_size.push_back(prev_s[j]);
              path_reseed.push_back(reseed);
              path_reseed_found |= reseed;
            end
          end
        end else if (curr_s.size() == 0 || next_s != curr_s[curr_s.size()-1]) begin
          curr_k.push_back(next_k);
          curr_l.push_back(next_l);
          curr_s.push_back(next_s);
          curr_end.push_back(prev_end[j]);
        end
      end
      if (curr_s.size() == 0) break;
      prev_k = curr_k;
      prev_l = curr_l;
      prev_s = curr_s;
      prev_end = curr_end;
    end

    // Next anchor: the end of the longest listed match
    if (list_end.size() > 0) next_anchor = list_end[list_end.size()-1];
    return 0;
  endfunction

  // The SMEM search of one read as the specification runs it, both rounds when the re-seed
  // length is not zero, with the lines that each step and 12-mer lookup reads. After each
  // first-round anchor come the re-seed searches of its qualifying outputs, at most
  // PENDING_DEPTH of them, in the order they were found. The result is 0 when no failing line
  // is read, 1 when a searched fragment reads one, and 2 when only a fragment shorter than the
  // minimum length does. The model skips those fragments and the specification leaves open
  // whether the engine searches them, so such a read may end either way.
  //
  // The trace holds the outputs written before the first failing read of a searched fragment
  // (all of them when there is none), and smems counts them. A read that fails in a short
  // fragment first may also stop there, with the early_smems outputs found before it (-1
  // when no short fragment fails first). Steps of short fragments are not counted, as in the
  // model.
  function automatic int search_trace(chandle batch, int read, int min_len, int reseed_len,
                                      int reseed_width, output int smems, output int steps,
                                      output int early_smems);
    int length;
    int codes[320];
    int fragment_start;
    int result;
    path_start.delete();
    path_end.delete();
    path_size.delete();
    path_reseed.delete();
    path_reseed_found = 0;
    smems = 0;
    steps = 0;
    early_smems = -1;
    result = 0;
    length = kn_model_batch_length(batch, read);
    if (length < 1 || length > 320) return 0;
    for (int i = 0; i < length; i++) codes[i] = base_code(kn_model_batch_byte(batch, read, i));
    fragment_start = 0;
    while (fragment_start < length) begin
      int fragment_end;
      int x;
      bit short_fragment;
      bit hit;
      if (codes[fragment_start] < 0) begin
        fragment_start++;
        continue;
      end
      fragment_end = fragment_start;
      while (fragment_end < length && codes[fragment_end] >= 0) fragment_end++;
      short_fragment = (fragment_end - fragment_start) < min_len;
      hit = 0;
      x = fragment_start;
      while (x < fragment_end && !hit) begin
        int first = path_start.size();
        int middle[$];
        longint size[$];
        int next_anchor;
        hit = anchor_trace(codes, fragment_start, fragment_end, x, 1, min_len, 0, !short_fragment,
                           steps, next_anchor);
        if (hit || reseed_len == 0) begin
          x = next_anchor;
          continue;
        end

        // Pending store, filled in the order the backward pass found its outputs
        for (int j = first; j < path_start.size(); j++)
          if (path_end[j] - path_start[j] >= reseed_len && path_size[j] <= reseed_width &&
              middle.size() < PENDING_DEPTH) begin
            middle.push_back((path_start[j] + path_end[j]) / 2);
            size.push_back(path_size[j]);
          end
        for (int j = 0; j < middle.size() && !hit; j++) begin
          int unused;
          hit = anchor_trace(codes, fragment_start, fragment_end, middle[j], size[j] + 1, min_len,
                             1, !short_fragment, steps, unused);
        end
        x = next_anchor;
      end
      if (hit) begin
        if (!short_fragment) begin
          smems = path_start.size();
          return 1;
        end
        if (result == 0) early_smems = path_start.size();
        result = 2;
      end
      fragment_start = fragment_end;
    end
    smems = path_start.size();
    return result;
  endfunction

  // The first round alone unless a re-seed length is given
  function automatic int smem_path_fails(chandle batch, int read, int min_len, output int smems,
                                         output int steps, input int reseed_len = 0,
                                         input int reseed_width = 0);
    int early_smems;
    return search_trace(batch, read, min_len, reseed_len, reseed_width, smems, steps,
                        early_smems);
  endfunction

  // Whether the walk of a row reads a failing line: the bucket of an LF step or its sample
  function automatic bit walk_fails(longint row);
    longint mask;
    longint address;
    mask = (longint'(1) << sample_shift) - 1;
    for (int step = 0; step < 100000; step++) begin
      if ((row & mask) == 0) begin
        address = idx_sample_base + 5 * (row >> sample_shift);
        return dram_line_failed(address) || dram_line_failed(address + 4);
      end
      if (row == idx_primary) return 0;
      if (dram_line_failed(idx_bucket_base + 64 * (row >> 7))) return 1;
      row = kn_model_lf(index, row);
    end
    return 0;
  endfunction

  // Expected outcome of a read: 0 the model's, 1 must end with the status, 2 either. For an
  // SMEM or locate read that a DRAM error may end, smem_low and smem_high bound the SMEM
  // records it writes before it stops (-1 when they are not known).
  function automatic int read_outcome(int id, int read, output int status, output int smem_low,
                                      output int smem_high);
    chandle batch = b_handle[id];
    int length;
    longint data;
    status = ST_OK;
    smem_low = -1;
    smem_high = -1;
    if (host_read_failed(b_len_addr[id] + 2 * read, 2)) begin
      status = ST_HOST_ERROR;
      return 1;
    end
    length = kn_model_batch_length(batch, read);
    if (length >= 1 && length <= 320) begin
      data = b_read_addr[id] + 320 * read;
      if (host_read_failed(data, length)) begin
        status = ST_HOST_ERROR;
        return 1;
      end
      if (host_read_failed(data + length, 320 - length)) begin
        status = ST_HOST_ERROR;
        return 2;
      end
    end
    if (dram_error_line.size() > 0 && b_job[id] == JOB_COUNT &&
        kn_model_expect_status(batch, read) == ST_OK && count_path_fails(batch, read)) begin
      status = ST_MEM_ERROR;
      return 1;
    end
    if (dram_error_line.size() > 0 && (b_job[id] == JOB_SMEM || b_job[id] == JOB_LOCATE)) begin
      int smems;
      int steps;
      int early_smems;
      int path = search_trace(batch, read, b_min_len[id], b_reseed_len[id], b_reseed_width[id],
                              smems, steps, early_smems);
      path_reads++;
      path_clean += (path == 0);
      path_short += (path == 2);
      if (path == 0) begin
        int j = 0;
        if (smems != kn_model_expect_smem_count(batch, read) ||
            steps != kn_model_expect_steps(batch, read))
          fail($sformatf("batch %0d read %0d: testbench search gives %0d SMEMs in %0d steps, %s",
                         id, read, smems, steps,
                         $sformatf("the model %0d in %0d", kn_model_expect_smem_count(batch, read),
                                   kn_model_expect_steps(batch, read))));
        for (int r = 0; r < kn_model_expect_record_count(batch, read) && j < smems; r++) begin
          bit [255:0] record;
          kn_model_expect_record(batch, read, r, record);
          if (record[8*'h0F+:8] != 1) continue;
          if (field(record, 'h12, 2) != path_start[j] || field(record, 'h14, 2) != path_end[j] ||
              field(record, 10, 5) != path_size[j] ||
              record[8*'h18+`KN_SREC_FLAG_RESEED] != path_reseed[j])
            fail($sformatf("batch %0d read %0d: testbench search output %0d is %s, the model %s",
                           id, read, j, match_text(path_start[j], path_end[j], 0, 0,
                                                   path_size[j], path_reseed[j]),
                           match_text(int'(field(record, 'h12, 2)), int'(field(record, 'h14, 2)),
                                      0, 0, field(record, 10, 5),
                                      record[8*'h18+`KN_SREC_FLAG_RESEED])));
          j++;
        end
      end
      status = ST_MEM_ERROR;
      smem_high = smems;
      smem_low = (early_smems >= 0) ? early_smems : smems;
      return path;
    end
    return 0;
  endfunction

  function automatic string hex_bytes(bit [255:0] data, int bytes);
    string text = "";
    for (int b = bytes - 1; b >= 0; b--) text = {text, $sformatf("%02h", data[8*b+:8])};
    return text;
  endfunction

  // Contig of a forward position: the last entry below the count at or below it
  function automatic int contig_at(longint coordinate);
    int low = 0;
    int high = contig_count_reg - 1;
    while (low < high) begin
      int middle = (low + high + 1) / 2;
      if (contig_table[middle] <= coordinate) low = middle;
      else high = middle - 1;
    end
    return low;
  endfunction

  function automatic longint contig_end(int contig);
    if (contig + 1 < contig_count_reg) return contig_table[contig+1];
    return kn_model_genome_length(index);
  endfunction

  // Text of either strand at [position, position + length), Ns replaced as the index has them
  function automatic string text_read(longint position, int length);
    string bases = "";
    if (position < 0 || position + length > 2 * kn_model_genome_length(index)) return "";
    for (int i = 0; i < length; i++)
      bases = {bases, string'(byte'(kn_model_text_base(index, position + i)))};
    return bases;
  endfunction

  // A located position against the text itself, not the model's answer. The seed is the
  // read from match start to match end of its SMEM record. It must stand in the text at the
  // suffix-array value, and a position without BOUNDARY must hold it at its contig, offset
  // and strand (reverse strand: reverse complement). A BOUNDARY seed must really cross a
  // contig start or the end of the forward strand. Gives 1 when the position passes.
  function automatic bit check_position_text(chandle batch, int read, bit [255:0] smem,
                                             bit [255:0] position, string where);
    longint forward_length = kn_model_genome_length(index);
    int start = int'(field(smem, 'h12, 2));
    int length = int'(field(smem, 'h14, 2)) - start;
    longint text_position = field(position, 'h12, 5);
    int strand = int'(position[8*'h0A+:8]);
    bit boundary = position[8*'h0B];
    longint coordinate;
    int contig;
    bit crosses_strand;
    bit crosses_contig;
    if (length < 1 || length > 320 || text_position + length > 2 * forward_length) begin
      fail($sformatf("%s: seed of %0d bases at text position %0d is outside the text", where,
                     length, text_position));
      return 0;
    end
    for (int i = 0; i < length; i++) begin
      int code = base_code(kn_model_batch_byte(batch, read, start + i));
      if (code < 0 || code != base_code(kn_model_text_base(index, text_position + i))) begin
        fail($sformatf("%s: text at %0d does not hold the seed [%0d, %0d) (base %0d)", where,
                       text_position, start, start + length, i));
        return 0;
      end
    end
    if (strand != (text_position >= forward_length)) begin
      fail($sformatf("%s: strand %0d for text position %0d of %0d", where, strand,
                     text_position, 2 * forward_length));
      return 0;
    end

    // Forward coordinate and the crossings, from our own search of the table
    coordinate = strand ? 2 * forward_length - text_position - length : text_position;
    crosses_strand = !strand && text_position + length > forward_length;
    contig = contig_at(coordinate);
    crosses_contig = !crosses_strand && coordinate + length > contig_end(contig);
    if (boundary) begin
      if (!crosses_strand && !crosses_contig) begin
        fail($sformatf("%s: BOUNDARY on a seed of %0d bases at %0d inside contig %0d", where,
                       length, coordinate, contig));
        return 0;
      end
      if (field(position, 0, 5) != 0 || field(position, 8, 2) != 0) begin
        fail($sformatf("%s: BOUNDARY position with offset %0d and contig %0d", where,
                       field(position, 0, 5), field(position, 8, 2)));
        return 0;
      end
      if (crosses_strand) cover_pos_boundary_strand++;
      else cover_pos_boundary_contig++;
      cover_pos_text++;
      return 1;
    end
    if (crosses_strand || crosses_contig) begin
      fail($sformatf("%s: seed of %0d bases at %0d crosses %s, without BOUNDARY", where, length,
                     coordinate, crosses_strand ? "the end of the forward strand" :
                     $sformatf("the start of contig %0d", contig + 1)));
      return 0;
    end

    // The seed at the reported contig and offset
    begin
      longint reported_contig = field(position, 8, 2);
      longint at;
      if (reported_contig >= contig_count_reg) begin
        fail($sformatf("%s: contig %0d of %0d", where, reported_contig, contig_count_reg));
        return 0;
      end
      at = contig_table[int'(reported_contig)] + field(position, 0, 5);
      if (reported_contig != contig || at != coordinate) begin
        fail($sformatf("%s: contig %0d offset %0d, the text position gives contig %0d offset %0d",
                       where, reported_contig, field(position, 0, 5), contig,
                       coordinate - contig_table[contig]));
        return 0;
      end
      for (int i = 0; i < length; i++) begin
        int code = base_code(kn_model_batch_byte(batch, read, strand ? start + length - 1 - i :
                                                                    start + i));
        int held = base_code(kn_model_text_base(index, at + i));
        if (strand) code = 3 - code;
        if (code != held) begin
          fail($sformatf("%s: contig %0d offset %0d strand %0d does not hold the seed", where,
                         reported_contig, field(position, 0, 5), strand));
          return 0;
        end
      end
    end
    cover_pos_text++;
    cover_pos_reverse += strand;
    return 1;
  endfunction

  // Every position the model expects for a locate batch, through the same text check
  function automatic void check_model_positions(chandle batch);
    longint counts[4] = '{cover_pos_text, cover_pos_reverse, cover_pos_boundary_contig,
                          cover_pos_boundary_strand};
    for (int read = 0; read < kn_model_batch_read_count(batch); read++) begin
      bit [255:0] smem;
      for (int j = 0; j < kn_model_expect_record_count(batch, read); j++) begin
        bit [255:0] record;
        kn_model_expect_record(batch, read, j, record);
        if (record[8*'h0F+:8] == 1) smem = record;
        else if (!check_position_text(batch, read, smem, record,
                                      $sformatf("model read %0d record %0d", read, j)))
          break;
      end
    end
    cover_pos_text = counts[0];
    cover_pos_reverse = counts[1];
    cover_pos_boundary_contig = counts[2];
    cover_pos_boundary_strand = counts[3];
  endfunction

  // A walk that read a failing line gives a record with its status, read, occurrence
  // number and record type, and zero elsewhere
  function automatic bit [255:0] failed_position(int read, int occurrence, int status);
    bit [255:0] record = '0;
    record[8*'h0C+:8] = 8'(status);
    record[8*'h0D+:16] = 16'(occurrence);
    record[8*'h0F+:8] = 8'h02;
    record[8*'h10+:16] = 16'(read);
    return record;
  endfunction

  function automatic string match_text(int start, int finish, longint k, longint l, longint s,
                                       bit flagged);
    return $sformatf("[%0d,%0d) k %0d l %0d s %0d%s", start, finish, k, l, s,
                     flagged ? " RESEED" : "");
  endfunction

  // The SMEM records of one read of a batch with re-seeding on. Every RESEED record must have
  // a qualifying first-round record of the read as its source: the source's middle lies in
  // it, its size is above the source's (or it starts at that middle) and equals the text's
  // count, and one more base on the left drops the count below the source's size plus one. On a read that finished OK without
  // an overflow flag the records must equal the plain BWA-MEM rounds as a multiset.
  function automatic void check_reseed_read(int id, int read, int slots[$], bit [127:0] summary,
                                            bit write_failed);
    chandle batch = b_handle[id];
    chandle handle = b_index[id];
    longint stream = b_res_addr[id] + align32(16 * b_count[id]);
    bit [7:0] flags = summary[8*'h0E+:8];
    int reseed_len = b_reseed_len[id];
    int reseed_width = b_reseed_width[id];
    int start[$];
    int finish[$];
    longint k[$];
    longint l[$];
    longint s[$];
    bit flagged[$];
    int balance[string];
    string missing;
    string extra;
    int expected;

    reseed_reads++;
    if (flags[`KN_FLAG_RESEED_OVERFLOW]) reseed_overflow_reads++;
    foreach (slots[i]) begin
      bit [255:0] record = host.peek(stream + 32 * slots[i]);
      if (record[8*'h0F+:8] != 1) continue;
      start.push_back(int'(field(record, 'h12, 2)));
      finish.push_back(int'(field(record, 'h14, 2)));
      k.push_back(field(record, 0, 5));
      l.push_back(field(record, 5, 5));
      s.push_back(field(record, 10, 5));
      flagged.push_back(record[8*'h18+`KN_SREC_FLAG_RESEED]);
    end

    // Each RESEED record against its source
    foreach (flagged[i]) begin
      longint count;
      longint left;
      bit sourced = 0;
      if (!flagged[i]) continue;
      b_reseed_records[id]++;
      reseed_flagged_compared++;
      count = kn_bwa_count(handle, batch, read, start[i], finish[i]);
      if (count != s[i])
        fail($sformatf("batch %0d read %0d: RESEED record %s, the text holds it %0d times", id,
                       read, match_text(start[i], finish[i], k[i], l[i], s[i], 1), count));
      left = 0;
      if (start[i] > 0 && base_code(kn_model_batch_byte(batch, read, start[i] - 1)) >= 0)
        left = kn_bwa_count(handle, batch, read, start[i] - 1, finish[i]);
      foreach (flagged[j]) begin
        int middle = (start[j] + finish[j]) / 2;
        if (flagged[j] || finish[j] - start[j] < b_min_len[id] ||
            finish[j] - start[j] < reseed_len || s[j] > reseed_width)
          continue;
        // A search whose one-base start already holds fewer rows than its minimum size
        // emits that start itself, at the middle and no larger than the source
        if (middle >= start[i] && middle < finish[i] && (s[i] > s[j] || start[i] == middle) &&
            left < s[j] + 1) begin
          sourced = 1;
          break;
        end
      end
      if (sourced) reseed_flagged_sourced++;
      else
        fail($sformatf("batch %0d read %0d: RESEED record %s has no source %s %0d", id, read,
                       match_text(start[i], finish[i], k[i], l[i], s[i], 1),
                       "among the read's first-round records; left extension count", left));
    end

    // The plain rounds, as a multiset
    if (summary[127:120] != ST_OK || write_failed || flags[`KN_FLAG_LIST_OVERFLOW] ||
        flags[`KN_FLAG_RESULT_OVERFLOW] || flags[`KN_FLAG_RESEED_OVERFLOW]) begin
      reseed_reads_skipped++;
      return;
    end
    expected = kn_bwa_two_rounds(handle, batch, read, b_min_len[id], reseed_len, reseed_width);
    for (int i = 0; i < expected; i++) begin
      longint plain_k;
      longint plain_l;
      longint plain_s;
      int plain_start;
      int plain_finish;
      int plain_flagged;
      kn_bwa_match_fields(i, plain_k, plain_l, plain_s, plain_start, plain_finish, plain_flagged);
      balance[match_text(plain_start, plain_finish, plain_k, plain_l, plain_s,
                         plain_flagged != 0)]++;
    end
    foreach (flagged[i]) balance[match_text(start[i], finish[i], k[i], l[i], s[i], flagged[i])]--;
    missing = "";
    extra = "";
    foreach (balance[text])
      for (int n = 0; n < ((balance[text] > 0) ? balance[text] : -balance[text]); n++)
        if (balance[text] > 0) missing = {missing, " ", text};
        else extra = {extra, " ", text};
    if (missing != "" || extra != "") begin
      string written = "";
      string bases = "";
      foreach (flagged[i])
        written = {written, " ", match_text(start[i], finish[i], k[i], l[i], s[i], flagged[i])};
      for (int i = 0; i < kn_model_batch_length(batch, read); i++)
        bases = {bases, string'(byte'(kn_model_batch_byte(batch, read, i)))};
      $display("batch %0d read %0d: %s", id, read, bases);
      fail($sformatf("batch %0d read %0d: records differ from the plain BWA-MEM rounds %s",
                     id, read, $sformatf("(minimum %0d, re-seed %0d, width %0d); missing:%s; %s",
                                         b_min_len[id], reseed_len, reseed_width, missing,
                                         $sformatf("extra:%s; written in order:%s", extra,
                                                   written))));
    end
    reseed_reads_compared++;
    reseed_records_compared += expected;
  endfunction

  // A random run with re-seeding on must have compared reads and RESEED records
  function automatic void check_reseed_seen();
    if (reseed_reads_compared == 0 || reseed_flagged_sourced == 0)
      fail($sformatf("re-seeding on, but %0d reads compared and %0d RESEED records checked",
                     reseed_reads_compared, reseed_flagged_sourced));
  endfunction

  // Records and summaries of one batch, the records grouped per read. A slot inside the
  // completion's count may stay empty only in a batch that completed WRITE_ERROR, or
  // ABORTED where a reserved position of the aborted ring was dropped.
  function automatic void check_records(int id, longint records_written, bit write_failed,
                                        bit aborted = 0);
    chandle batch = b_handle[id];
    longint stream;
    longint slots;
    int per_read[int][$];
    int empty_slots[$];
    bit hole[longint];
    bit holes_ok;
    stream = b_res_addr[id] + align32(16 * b_count[id]);
    slots = (b_res_addr[id] + b_res_size[id] - stream) / 32;
    holes_ok = write_failed || aborted;
    b_pos_errors[id] = 0;
    if (records_written > slots)
      fail($sformatf("batch %0d: %0d records written into %0d slots", id, records_written, slots));
    for (longint i = 0; i < slots; i++) begin
      longint address = stream + 32 * i;
      bit [31:0] mask = host.peek_written(address);
      bit [255:0] record;
      int read;
      if (i < records_written) begin
        if (mask != 32'hffff_ffff) begin
          if (!holes_ok) fail($sformatf("batch %0d: record slot %0d not written", id, i));
          hole[i] = 1;
          continue;
        end
        record = host.peek(address);
        read = int'(field(record, 'h10, 2));
        if (read >= b_count[id]) begin
          fail($sformatf("batch %0d: record slot %0d names read %0d", id, i, read));
          continue;
        end
        per_read[read].push_back(int'(i));
      end else if (mask != 0) begin
        fail($sformatf("batch %0d: record slot %0d written past the %0d in the completion", id,
                       i, records_written));
      end
    end

    for (int read = 0; read < b_count[id]; read++) begin
      int model_count;
      int smems_written;
      int positions_reserved;
      int seen_index;
      int seen_count;
      int dropped;
      int j;
      bit [127:0] expect_summary;
      bit [255:0] summary_beat;
      bit [127:0] summary;
      int outcome;
      int forced;
      int smem_low;
      int smem_high;
      model_count = kn_model_expect_record_count(batch, read);
      seen_count = per_read.exists(read) ? per_read[read].size() : 0;
      smems_written = 0;
      positions_reserved = 0;
      seen_index = 0;
      dropped = 0;
      j = 0;
      while (j < model_count) begin
        bit [255:0] expect_record;
        bit [255:0] record;
        int positions;
        longint step;
        kn_model_expect_record(batch, read, j, expect_record);
        positions = (b_job[id] == JOB_LOCATE) ? int'(field(expect_record, 'h16, 2)) : 0;
        record = (seen_index < seen_count) ? host.peek(stream + 32 * per_read[read][seen_index]) : '0;
        if (seen_index < seen_count && (record == expect_record || !b_overflow_ok[id])) begin
          int smem_slot = per_read[read][seen_index];
          bit [255:0] smem_seen = record;
          longint k = field(expect_record, 0, 5);
          longint s = field(expect_record, 10, 5);
          if (record != expect_record)
            fail($sformatf("batch %0d read %0d record %0d: %s, expected %s", id, read, j,
                           hex_bytes(record, 32), hex_bytes(expect_record, 32)));
          seen_index++;
          smems_written++;
          cover_smem(id, read, smem_seen);
          positions_reserved += positions;
          step = (positions > 0 && s > b_cap[id]) ? s / b_cap[id] : 1;
          for (int p = 1; p <= positions; p++) begin
            bit [255:0] expect_position;
            string where;
            where = $sformatf("batch %0d read %0d position %0d of SMEM record %0d", id, read,
                              p - 1, j);
            kn_model_expect_record(batch, read, j + p, expect_position);
            if (seen_index >= seen_count || per_read[read][seen_index] != smem_slot + p) begin
              if (holes_ok && hole.exists(smem_slot + p)) begin
                hole.delete(smem_slot + p);
                cover_pos_dropped++;
                dropped++;
                continue;
              end
              fail($sformatf("%s: not in slot %0d", where, smem_slot + p));
              break;
            end
            record = host.peek(stream + 32 * per_read[read][seen_index]);
            if (dram_error_line.size() > 0 && walk_fails(k + (p - 1) * step)) begin
              if (record != failed_position(read, p - 1, ST_MEM_ERROR))
                fail($sformatf("%s: %s, expected MEM_ERROR and zero elsewhere", where,
                               hex_bytes(record, 32)));
              b_pos_errors[id]++;
              cover_pos_failed++;
            end else begin
              if (record != expect_position)
                fail($sformatf("%s: %s, expected %s", where, hex_bytes(record, 32),
                               hex_bytes(expect_position, 32)));
              if (record[8*'h0C+:8] == ST_OK && record[8*'h0F+:8] == 2)
                void'(check_position_text(batch, read, smem_seen, record, where));
            end
            seen_index++;
          end
        end
        j += 1 + positions;
      end
      if (seen_index < seen_count)
        fail($sformatf("batch %0d read %0d: %0d records where the model has %0d", id, read,
                       seen_count, model_count));

      // Summary entry
      summary_beat = host.peek(b_res_addr[id] + 16 * read);
      summary = (read % 2 == 0) ? summary_beat[127:0] : summary_beat[255:128];
      outcome = read_outcome(id, read, forced, smem_low, smem_high);
      if (b_job[id] == JOB_COUNT) kn_model_expect_summary(batch, read, expect_summary);
      else kn_model_expect_summary_written(batch, read, smems_written, positions_reserved,
                                           expect_summary);
      if ((host.peek_written(b_res_addr[id] + 16 * read) &
           ((read % 2 == 0) ? 32'h0000_ffff : 32'hffff_0000)) !==
          ((read % 2 == 0) ? 32'h0000_ffff : 32'hffff_0000)) begin
        if (!write_failed) fail($sformatf("batch %0d: summary of read %0d not written", id, read));
        b_read_status[id].push_back(-1);
        continue;
      end
      // An aborted read's summary defines only its status byte
      if (b_abort_ok[id] && summary[127:120] == ST_ABORTED && outcome != 1) begin
      end else if (outcome == 0 || (outcome == 2 && summary == expect_summary)) begin
        // Records after a failed result write are dropped, and the summary then counts only
        // the SMEM records written and their positions, with the model's flags
        if (write_failed && b_job[id] != JOB_COUNT && summary != expect_summary) begin
          kn_model_expect_summary(batch, read, expect_summary);
          expect_summary[15:0] = 16'(smems_written);
          expect_summary[47:16] = 32'(positions_reserved);
        end
        if (summary != expect_summary)
          fail($sformatf("batch %0d read %0d summary %s, expected %s (length %0d)", id, read,
                         hex_bytes(256'(summary), 16), hex_bytes(256'(expect_summary), 16),
                         kn_model_batch_length(batch, read)));
      end else begin
        bit [127:0] forced_summary = '0;
        forced_summary[127:120] = 8'(forced);
        if (b_job[id] != JOB_COUNT) forced_summary[119:0] = summary[119:0];
        if (summary != forced_summary)
          fail($sformatf("batch %0d read %0d summary %s, expected status %0d and no interval",
                         id, read, hex_bytes(256'(summary), 16), forced));
        if (b_job[id] == JOB_SMEM && forced == ST_MEM_ERROR &&
            (field(256'(summary), 0, 2) != smems_written || field(256'(summary), 2, 12) != 0))
          fail($sformatf("batch %0d read %0d: MEM_ERROR summary %s with %0d SMEM records written",
                         id, read, hex_bytes(256'(summary), 16), smems_written));
        if (b_job[id] == JOB_LOCATE && forced == ST_MEM_ERROR &&
            (field(256'(summary), 0, 2) != smems_written ||
             field(256'(summary), 2, 4) != positions_reserved || field(256'(summary), 6, 8) != 0))
          fail($sformatf("batch %0d read %0d: MEM_ERROR summary %s, %0d SMEM records and %0d %s",
                         id, read, hex_bytes(256'(summary), 16), smems_written,
                         positions_reserved, "positions written"));
        // A read ends at its first failing read, and the records found before it stand.
        // Records that did not fit the result area, or came after a failed write, are not
        // written, so then only the upper bound holds.
        if (forced == ST_MEM_ERROR && smem_high >= 0 && !b_overflow_ok[id]) path_counted++;
        if (forced == ST_MEM_ERROR && smem_high >= 0 && !b_overflow_ok[id] &&
            (smems_written > smem_high ||
             (smems_written < smem_low && !write_failed &&
              !summary[8*'h0E+`KN_FLAG_RESULT_OVERFLOW])))
          fail($sformatf("batch %0d read %0d: MEM_ERROR after %0d SMEM records, %s", id, read,
                         smems_written, (smem_low == smem_high) ?
                         $sformatf("the search finds %0d before its first failing read",
                                   smem_high) :
                         $sformatf("the search finds %0d to %0d before a failing read", smem_low,
                                   smem_high)));
      end
      if (summary[127:120] == ST_OK && !b_overflow_ok[id] && !write_failed &&
          seen_count + dropped != model_count)
        fail($sformatf("batch %0d read %0d: status OK with %0d records and %0d dropped, %s %0d",
                       id, read, seen_count, dropped, "the model has", model_count));
      // Two calls rather than a conditional queue argument, which Verilator refuses
      if (b_job[id] != JOB_COUNT && b_reseed_len[id] != 0) begin
        if (per_read.exists(read)) check_reseed_read(id, read, per_read[read], summary, write_failed);
        else check_reseed_read(id, read, empty_slots, summary, write_failed);
      end
      b_read_status[id].push_back(int'(summary[127:120]));
    end
    if (!write_failed)
      foreach (hole[i])
        fail($sformatf("batch %0d: record slot %0d not written, and no dropped position", id, i));
  endfunction

  // A batch that completes without dispatching: no read fetched, no result written
  function automatic void check_not_dispatched(int id, string why);
    if (host_read_seen(b_len_addr[id], 2 * b_count[id]) ||
        host_read_seen(b_read_addr[id], 320 * b_count[id]))
      fail($sformatf("batch %0d: %s but its reads were fetched", id, why));
    for (longint a = b_res_addr[id]; a < b_res_addr[id] + b_res_size[id]; a += 32)
      if (host.peek_written(a) != 0) begin
        fail($sformatf("batch %0d: %s but its result area was written", id, why));
        break;
      end
  endfunction

  // Check one completion record against its batch
  function automatic void check_completion(int id, bit [255:0] record);
    bit [255:0] expect_record;
    int status;
    longint records_written;
    int ok_count;
    int other_count;
    status = int'(record[8*'h0A+:8]);
    records_written = field(record, 'h0C, 4);
    b_done[id] = 1;
    b_records[id] = records_written;
    b_completion[id] = record;
    completions_seen++;
    if (verbose)
      $display("cycle %0d: ring %0d batch %0d seq %0d complete, status %0d, %0d records",
               cycle, b_ring[id], id, b_seq[id], status, records_written);
    if (field(record, 8, 2) != b_seq[id])
      fail($sformatf("ring %0d: completion for sequence %0d, expected %0d (batch %0d)",
                     b_ring[id], field(record, 8, 2), b_seq[id], id));
    // A descriptor whose fetch burst failed faults, whatever the test expected
    if (host_read_failed(b_desc_addr[id], 64)) b_status[id] = ST_RING_FAULT;
    if (b_either_ok[id] && status == ST_OK) b_status[id] = ST_OK;
    if (status != b_status[id]) begin
      fail($sformatf("batch %0d: batch status %0d, expected %0d", id, status, b_status[id]));
      return;
    end

    // Tag and job type are not checked, because the descriptor may never have been read
    if (status == ST_RING_FAULT) begin
      if (record[8*'h0C+:8*8] != 0 || record[255:8*'h14] != 0)
        fail($sformatf("batch %0d: RING_FAULT completion %s with nonzero counts", id,
                       hex_bytes(record, 32)));
      check_not_dispatched(id, "RING_FAULT");
      return;
    end

    if (status == ST_DESC_FAULT) begin
      // The descriptor was read, so its job byte comes back whole, even one above 2
      kn_model_expect_completion(b_handle[id], b_tag[id], b_seq[id], status, 0, expect_record);
      expect_record[8*'h0B+:8] = b_desc[id][`KN_DESC_TYPE];
      if (record != expect_record)
        fail($sformatf("batch %0d: completion %s, expected %s", id, hex_bytes(record, 32),
                       hex_bytes(expect_record, 32)));
      check_not_dispatched(id, "faulty descriptor");
      return;
    end

    check_records(id, records_written, status == ST_WRITE_ERROR, status == ST_ABORTED);
    if (status == ST_WRITE_ERROR) return;
    if (!b_overflow_ok[id] && !b_partial_ok[id] && !(b_abort_ok[id] && status == ST_ABORTED) &&
        records_written != kn_model_expect_total_records(b_handle[id]))
      fail($sformatf("batch %0d: %0d records written, the model has %0d", id, records_written,
                     kn_model_expect_total_records(b_handle[id])));
    kn_model_expect_completion(b_handle[id], b_tag[id], b_seq[id], status, records_written,
                               expect_record);
    ok_count = 0;
    other_count = 0;
    for (int i = 0; i < b_read_status[id].size(); i++)
      if (b_read_status[id][i] == ST_OK) ok_count++;
      else other_count++;
    expect_record[8*'h10+:16] = 16'(ok_count);
    expect_record[8*'h12+:16] = 16'(other_count);
    if (record != expect_record)
      fail($sformatf("batch %0d: completion %s, expected %s", id, hex_bytes(record, 32),
                     hex_bytes(expect_record, 32)));
  endfunction

  // Read CPL_PROD of every ring with work outstanding and check what completed
  task automatic service_completions();
    for (int q = 0; q < 16; q++) begin
      logic [31:0] prod;
      int advanced;
      if (ring_pending[q].size() == 0) continue;
      axil.read(ring_reg(q, `KN_RREG_CPL_PROD), prod);
      advanced = 0;
      while ((cpl_seen[q] & 'hffff) != prod[15:0] && ring_pending[q].size() > 0) begin
        longint address;
        bit [255:0] record;
        int id;
        address = cpl_base(q) + 32 * (cpl_seen[q] % (1 << cpl_size_log2[q]));
        if (host.peek_written(address) != 32'hffff_ffff)
          fail($sformatf("ring %0d: CPL_PROD passed slot %0d before its record was written", q,
                         cpl_seen[q]));
        record = host.peek(address);
        host.forget_written(address);
        id = ring_pending[q].pop_front();
        check_completion(id, record);
        cpl_seen[q] = (cpl_seen[q] + 1) & 'hffff;
        advanced++;
      end
      if (advanced > 0) begin
        if (!cpl_hold[q]) axil.write(ring_reg(q, `KN_RREG_CPL_CONS), cpl_seen[q]);
        if (irq_check) check_completion_irq(q);
      end
    end
  endtask

  // A completion raises irq and sets the ring's IRQ_STATUS bit. We clear the bit only
  // once the ring has nothing open, because a clear that races a later completion would
  // take that completion's bit with it.
  task automatic check_completion_irq(int q);
    logic [31:0] status;
    int wait_cycles = 0;
    while (irq !== 1'b1 && wait_cycles < 16) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (irq !== 1'b1) fail($sformatf("ring %0d completed but irq is low", q));
    axil.read(`KN_REG_IRQ_STATUS, status);
    if (!status[q]) fail($sformatf("ring %0d completed but IRQ_STATUS is 0x%08h", q, status));
    if (ring_pending[q].size() == 0) begin
      axil.write(`KN_REG_IRQ_STATUS, 32'(1) << q);
      axil.read(`KN_REG_IRQ_STATUS, status);
      if (status[q]) fail($sformatf("ring %0d IRQ_STATUS bit survived its clear", q));
    end
  endtask

  function automatic int pending_total();
    int total = 0;
    for (int q = 0; q < 16; q++) total += ring_pending[q].size();
    return total;
  endfunction

  // Wait until every posted batch has completed, or only those of the given rings
  task automatic wait_batches(longint limit = 2000000, int ring_mask = 'hffff);
    longint deadline;
    deadline = cycle + limit;
    waiting = 1;
    progress_cycle = cycle;
    forever begin
      int open_batches = 0;
      service_completions();
      for (int q = 0; q < 16; q++) if (ring_mask[q]) open_batches += ring_pending[q].size();
      if (open_batches == 0) break;
      if (cycle > deadline) begin
        fail($sformatf("batches still open after %0d cycles", limit));
        finish_test();
      end
      repeat (poll_gap) @(posedge clk);
    end
    waiting = 0;
  endtask

  // Wait for ENGINE_IDLE
  task automatic wait_idle(longint limit = 200000);
    logic [31:0] status;
    longint deadline;
    deadline = cycle + limit;
    waiting = 1;
    progress_cycle = cycle;
    forever begin
      axil.read(`KN_REG_STATUS, status);
      if (status[0]) break;
      if (cycle > deadline) begin
        fail("ENGINE_IDLE did not return");
        finish_test();
      end
      repeat (poll_gap) @(posedge clk);
    end
    waiting = 0;
  endtask

  // Wait until ring q is no longer BUSY
  task automatic wait_ring_quiet(int q, longint limit = 400000);
    logic [31:0] status;
    longint deadline;
    deadline = cycle + limit;
    waiting = 1;
    progress_cycle = cycle;
    forever begin
      axil.read(ring_reg(q, `KN_RREG_STATUS), status);
      if (!status[2]) break;
      if (cycle > deadline) begin
        fail($sformatf("ring %0d stayed BUSY", q));
        finish_test();
      end
      repeat (poll_gap) @(posedge clk);
    end
    waiting = 0;
  endtask

  task automatic read64(logic [15:0] address, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    axil.read(address, low);
    axil.read(address + 4, high);
    value = {high, low};
  endtask

  // Common start: reset, identity registers, one index and the rings
  task automatic start_engine(int rings = 1, int size_log2 = 6, int cpl_log2 = 6);
    reset_engine(20);
    repeat (5) @(posedge clk);
    axil.read_check(`KN_REG_ID, `KN_ID_VALUE);
    axil.read_check(`KN_REG_VERSION, `KN_VERSION_VALUE);
    axil.write(`KN_REG_IRQ_ENABLE, 32'hffff_ffff);
    void'($value$plusargs("index_options=%d", index_options));
    build_index(model_seed, genome_length, sample_shift, index_options);
    for (int q = 0; q < rings; q++) ring_setup(q, size_log2, cpl_log2);
  endtask

// Counter tests and performance runs

  // Cycles a counter may trail the port event it counts (registered adder tree)
  localparam longint COUNTER_LAG = 16;

  // DRAM reads seen at the ports, by index region
  longint seen_ar_total;
  longint seen_ar_port[4];
  longint seen_ar_bucket;
  longint seen_ar_bucket_port[4];
  longint seen_ar_kmer;
  longint seen_ar_sample;
  longint seen_ar_other;
  longint seen_ar_multi_cycles;
  bit seen_bucket_line[longint];

  // Reads whose first bases the engine has fetched from host memory
  longint seen_reads_fetched;

  // Port counts when the counters were last cleared
  longint base_ar_total;
  longint base_ar_bucket;
  longint base_ar_kmer;
  longint base_ar_sample;
  longint base_ar_other;

  // Running AR count at the end of each cycle, kept only while ar_trace is set
  bit ar_trace;
  longint ar_history[longint];

  // Register accesses seen on the AXI-Lite port
  longint lite_ar_cycle;
  longint lite_r_cycle;
  bit clear_watch;
  longint clear_aw_cycle;
  longint clear_w_cycle;
  longint clear_b_cycle;

  // Work the specification's search rules give for the posted batches
  longint exp_descriptors;
  longint exp_summaries;
  longint exp_steps;
  longint exp_lookups;
  longint exp_walk_lookups;
  longint exp_kmer_reads;
  longint exp_sample_reads;
  longint exp_positions;
  bit exp_bucket_line[longint];
  bit exp_inexact;

  function automatic int index_region(longint address);
    longint rows = idx_c[4] + 1;
    longint bucket_end = idx_bucket_base + 64 * ((rows + 127) >> 7);
    longint kmer_end = idx_kmer_base + (longint'(16) << 24);
    longint sample_end = idx_sample_base + 5 * ((idx_c[4] >> sample_shift) + 1) + 64;
    if (address >= idx_bucket_base && address < bucket_end) return 0;
    if (address >= idx_kmer_base && address < kmer_end) return 1;
    if (address >= idx_sample_base && address < sample_end) return 2;
    return 3;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_ar_total = 0;
      seen_ar_bucket = 0;
      seen_ar_kmer = 0;
      seen_ar_sample = 0;
      seen_ar_other = 0;
      seen_ar_multi_cycles = 0;
      foreach (seen_ar_port[p]) begin
        seen_ar_port[p] = 0;
        seen_ar_bucket_port[p] = 0;
      end
    end else begin
      automatic int handshakes = 0;
      for (int p = 0; p < 4; p++) begin
        if (mem_arvalid[p] && mem_arready[p]) begin
          automatic longint address = longint'(mem_araddr[p]);
          handshakes++;
          seen_ar_port[p]++;
          case (index_region(address))
            0: begin
              seen_ar_bucket++;
              seen_ar_bucket_port[p]++;
              seen_bucket_line[(address - idx_bucket_base) >> 6] = 1;
            end
            1: seen_ar_kmer++;
            2: seen_ar_sample++;
            default: seen_ar_other++;
          endcase
        end
      end
      seen_ar_total += handshakes;
      if (handshakes > 1) seen_ar_multi_cycles++;
      if (ar_trace) ar_history[cycle] = seen_ar_total;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reads_fetched = 0;
    end else if (host_arvalid && host_arready) begin
      automatic longint first = longint'(host_araddr);
      automatic longint last = first + 32 * (longint'(host_arlen) + 1);
      foreach (b_read_addr[id]) begin
        longint base = b_read_addr[id];
        if (first < base + 320 * b_count[id] && last > base) begin
          longint low = (first <= base) ? 0 : (first - base + 319) / 320;
          longint high = (last - 1 - base) / 320;
          if (high > b_count[id] - 1) high = b_count[id] - 1;
          if (high >= low) seen_reads_fetched += high - low + 1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_axil_arvalid && s_axil_arready) lite_ar_cycle = cycle;
      if (s_axil_rvalid && s_axil_rready) lite_r_cycle = cycle;
      if (clear_watch && s_axil_awvalid && s_axil_awready) clear_aw_cycle = cycle;
      if (clear_watch && s_axil_wvalid && s_axil_wready) clear_w_cycle = cycle;
      if (clear_watch && s_axil_bvalid && s_axil_bready) clear_b_cycle = cycle;
    end
  end

  // Counter access

  task automatic read_counter(int number, output longint value);
    read64(16'(`KN_REG_COUNTER_BASE + 8 * number), value);
  endtask

  // LO then HI, with the cycles of the LO read's address and data handshakes
  task automatic read_counter_timed(int number, output longint value, output longint first,
                                    output longint last);
    logic [31:0] low;
    logic [31:0] high;
    axil.read(16'(`KN_REG_COUNTER_BASE + 8 * number), low);
    @(negedge clk);
    first = lite_ar_cycle;
    last = lite_r_cycle;
    axil.read(16'(`KN_REG_COUNTER_BASE + 8 * number + 4), high);
    value = {high, low};
  endtask

  task automatic read_counters(output longint values[8]);
    for (int i = 0; i < 8; i++) read_counter(i, values[i]);
  endtask

  // A cycle in [first, last] after which the ports had made exactly count AR handshakes
  function automatic bit ar_cut(longint count, longint first, longint last, output longint cut);
    for (longint u = first; u <= last; u++) begin
      if (ar_history.exists(u) && ar_history[u] == count) begin
        cut = u;
        return 1;
      end
    end
    return 0;
  endfunction

  task automatic trace_start();
    ar_history.delete();
    ar_trace = 1;
    repeat (COUNTER_LAG + 4) @(posedge clk);
  endtask

  // Counter 5 read LO then HI while the ports run: one value, matching the ports at one
  // cycle. The counter was cleared after the handshakes of a cycle in [clear_low, clear_high].
  task automatic check_counter5_live(ref longint previous, input longint clear_low,
                                     input longint clear_high);
    longint value;
    longint first;
    longint last;
    longint low;
    longint high;
    trace_start();
    read_counter_timed(5, value, first, last);
    ar_trace = 0;
    if (value[63:32] != 0) fail($sformatf("counter 5 HI is %0d below 2^32 events", value[63:32]));
    if (value < previous)
      fail($sformatf("counter 5 went back from %0d to %0d", previous, value));
    low = ar_history[first-COUNTER_LAG] - clear_high;
    high = ar_history[last] - clear_low;
    if (value < low || value > high)
      fail($sformatf("counter 5 read %0d while running, the ports' count since the clear lies in %0d to %0d",
                     value, low, high));
    else
      $display("counters: counter 5 read %0d while running, the ports' count since the clear lies in %0d to %0d",
               value, low, high);
    previous = value;
  endtask

  // Expected work of a batch

  // Bucket lookups of one extension step from rows x-1 and x+s-1, and the lines it needs
  function automatic int step_lookups(longint x, longint s);
    longint high = (x + s - 1) >> 7;
    exp_bucket_line[high] = 1;
    if (x == 0 || ((x - 1) >> 7) == high) return 1;
    exp_bucket_line[(x-1)>>7] = 1;
    return 2;
  endfunction

  function automatic bit kmer_entry(longint value, output longint k, output longint l,
                                    output longint s);
    bit [511:0] line;
    longint address = idx_kmer_base + 16 * value;
    kn_model_dram_line(index, address & ~longint'(63), line);
    k = line[128*(value%4)+:40];
    l = line[128*(value%4)+40+:40];
    s = line[128*(value%4)+80+:40];
    return s != 0;
  endfunction

  // Count search of one read
  function automatic void count_trace(chandle batch, int read, output int steps,
                                      output int lookups, output int kmer_reads);
    int length;
    int codes[320];
    longint k;
    longint l;
    longint s;
    int start;
    bit [119:0] interval;
    steps = 0;
    lookups = 0;
    kmer_reads = 0;
    length = kn_model_batch_length(batch, read);
    if (length < 1 || length > 320) return;
    for (int i = 0; i < length; i++) begin
      codes[i] = base_code(kn_model_batch_byte(batch, read, i));
      if (codes[i] < 0) return;
    end
    if (length >= 12) begin
      longint value = 0;
      for (int i = length - 12; i < length; i++) value = (value << 2) | codes[i];
      kmer_reads = 1;
      void'(kmer_entry(value, k, l, s));
      start = length - 13;
    end else begin
      int c = codes[length-1];
      k = idx_c[c] + 1;
      l = idx_c[3-c] + 1;
      s = idx_c[c+1] - idx_c[c];
      start = length - 2;
    end
    for (int i = start; i >= 0 && s != 0; i--) begin
      steps++;
      lookups += step_lookups(k, s);
      kn_model_extend(index, k, l, s, codes[i], 1, interval);
      k = interval[39:0];
      l = interval[79:40];
      s = interval[119:80];
    end
  endfunction

  // SMEM search of one read as the specification runs it. A fragment shorter than the
  // minimum length sets short_fragment, because whether the engine searches it is free.
  function automatic void smem_trace(chandle batch, int read, int min_len, output int smems,
                                     output int steps, output int lookups,
                                     output int kmer_reads, output bit short_fragment);
    int length;
    int codes[320];
    int fragment_start;
    bit [119:0] interval;
    smems = 0;
    steps = 0;
    lookups = 0;
    kmer_reads = 0;
    short_fragment = 0;
    length = kn_model_batch_length(batch, read);
    if (length < 1 || length > 320) return;
    for (int i = 0; i < length; i++) codes[i] = base_code(kn_model_batch_byte(batch, read, i));
    fragment_start = 0;
    while (fragment_start < length) begin
      int fragment_end;
      int x;
      if (codes[fragment_start] < 0) begin
        fragment_start++;
        continue;
      end
      fragment_end = fragment_start;
      while (fragment_end < length && codes[fragment_end] >= 0) fragment_end++;
      if (fragment_end - fragment_start < min_len) begin
        short_fragment = 1;
        fragment_start = fragment_end;
        continue;
      end
      x = fragment_start;
      while (x < fragment_end) begin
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

        // Start from the 12-mer table or from one base
        k = idx_c[codes[x]] + 1;
        l = idx_c[3-codes[x]] + 1;
        s = idx_c[codes[x]+1] - idx_c[codes[x]];
        finish = x + 1;
        if (x + 11 < fragment_end && x + 11 - fragment_start < min_len) begin
          longint value = 0;
          longint entry_k;
          longint entry_l;
          longint entry_s;
          for (int j = x; j < x + 12; j++) value = (value << 2) | codes[j];
          kmer_reads++;
          if (kmer_entry(value, entry_k, entry_l, entry_s)) begin
            k = entry_k;
            l = entry_l;
            s = entry_s;
            finish = x + 12;
          end
        end

        // Forward pass
        overflow = 0;
        for (i = finish; i < fragment_end; i++) begin
          longint next_k;
          longint next_l;
          longint next_s;
          steps++;
          lookups += step_lookups(l, s);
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
            if (next_s == 0) break;
          end
          k = next_k;
          l = next_l;
          s = next_s;
          finish = i + 1;
        end
        if (i == fragment_end && !overflow) begin
          if (list_s.size() < LIST_DEPTH) begin
            list_k.push_back(k);
            list_l.push_back(l);
            list_s.push_back(s);
            list_end.push_back(finish);
          end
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
              steps++;
              lookups += step_lookups(prev_k[j], prev_s[j]);
              kn_model_extend(index, prev_k[j], prev_l[j], prev_s[j], c, 1, interval);
              next_k = interval[39:0];
              next_l = interval[79:40];
              next_s = interval[119:80];
            end
            if (c < 0 || next_s == 0) begin
              if (curr_s.size() == 0 && (found == 0 || position + 1 < last_start)) begin
                found++;
                last_start = position + 1;
                if (prev_end[j] - last_start >= min_len) smems++;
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
        x = (list_end.size() > 0) ? list_end[list_end.size()-1] : x + 1;
      end
      fragment_start = fragment_end;
    end
  endfunction

  // LF walk of one row: its bucket lookups and sample line reads
  function automatic void walk_trace(longint row, output int lookups, output int sample_reads);
    longint mask = (longint'(1) << sample_shift) - 1;
    lookups = 0;
    sample_reads = 0;
    for (int step = 0; step < 100000; step++) begin
      if ((row & mask) == 0) begin
        longint address = idx_sample_base + 5 * (row >> sample_shift);
        sample_reads = ((address >> 6) != ((address + 4) >> 6)) ? 2 : 1;
        return;
      end
      if (row == idx_primary) return;
      lookups++;
      exp_bucket_line[row>>7] = 1;
      row = kn_model_lf(index, row);
    end
  endfunction

  // Add the work of a completed batch to the expected counts
  function automatic void expect_batch(int id);
    chandle batch = b_handle[id];
    exp_descriptors++;
    if (b_status[id] == ST_DESC_FAULT) return;
    for (int read = 0; read < b_count[id]; read++) begin
      int steps;
      int lookups;
      int kmer_reads;
      int smems;
      bit short_fragment;
      if (b_job[id] == JOB_COUNT) begin
        count_trace(batch, read, steps, lookups, kmer_reads);
      end else begin
        smem_trace(batch, read, b_min_len[id], smems, steps, lookups, kmer_reads,
                   short_fragment);
        if (short_fragment) exp_inexact = 1;
        if (kn_model_expect_status(batch, read) == ST_OK &&
            (smems != kn_model_expect_smem_count(batch, read) ||
             steps != kn_model_expect_steps(batch, read)))
          fail($sformatf("batch %0d read %0d: testbench search gives %0d SMEMs in %0d steps, the model %0d in %0d",
                         id, read, smems, steps, kn_model_expect_smem_count(batch, read),
                         kn_model_expect_steps(batch, read)));
      end
      if (b_job[id] == JOB_COUNT && kn_model_expect_status(batch, read) == ST_OK &&
          steps != kn_model_expect_steps(batch, read))
        fail($sformatf("batch %0d read %0d: testbench count search takes %0d steps, the model %0d",
                       id, read, steps, kn_model_expect_steps(batch, read)));
      exp_steps += steps;
      exp_lookups += lookups;
      exp_kmer_reads += kmer_reads;

      // Walks of the located rows
      if (b_job[id] == JOB_LOCATE) begin
        int j = 0;
        while (j < kn_model_expect_record_count(batch, read)) begin
          bit [255:0] record;
          longint k;
          longint s;
          longint stride;
          int positions;
          kn_model_expect_record(batch, read, j, record);
          k = field(record, 0, 5);
          s = field(record, 10, 5);
          positions = int'(field(record, 'h16, 2));
          stride = (s > b_cap[id]) ? s / b_cap[id] : 1;
          for (int p = 0; p < positions; p++) begin
            int walk_lookups;
            int sample_reads;
            walk_trace(k + p * stride, walk_lookups, sample_reads);
            exp_lookups += walk_lookups;
            exp_walk_lookups += walk_lookups;
            exp_sample_reads += sample_reads;
          end
          j += 1 + positions;
        end
      end
    end
  endfunction

  // Summaries and OK position records of a completed batch, as host memory holds them
  function automatic void count_written(int id, output int summaries, output int positions);
    longint stream = b_res_addr[id] + align32(16 * b_count[id]);
    summaries = 0;
    positions = 0;
    for (int read = 0; read < b_count[id]; read++) begin
      bit [31:0] half = (read % 2 == 0) ? 32'h0000_ffff : 32'hffff_0000;
      if ((host.peek_written(b_res_addr[id] + 16 * read) & half) == half) summaries++;
    end
    for (longint i = 0; i < b_records[id]; i++) begin
      bit [255:0] record = host.peek(stream + 32 * i);
      if (host.peek_written(stream + 32 * i) == 32'hffff_ffff && record[8*'h0F+:8] == 2 &&
          record[8*'h0C+:8] == ST_OK)
        positions++;
    end
  endfunction

  // Reads of a batch that are shorter than the minimum length get genome bases instead, so
  // the SMEM search of every read is fixed by the specification
  function automatic void lengthen_short_reads(chandle batch, int min_len);
    for (int read = 0; read < kn_model_batch_read_count(batch); read++) begin
      int length = kn_model_batch_length(batch, read);
      if (length >= 1 && length < min_len) begin
        string bases = random_genome_read(min_len + $urandom_range(60));
        if (bases.len() == 0) fail("no genome read for a short read");
        else kn_model_batch_set_read(batch, read, bases);
      end
    end
  endfunction

  task automatic post_counted(int q, chandle batch, int min_len = 0, int cap = 0,
                              bit desc_fault = 0);
    int id;
    prepare(id, q, batch, min_len, cap);
    if (desc_fault) begin
      b_status[id] = ST_DESC_FAULT;
      b_desc[id][15:8] = 8'h5a;
    end
    ring_post(id);
  endtask

  // Compare every counter with what the testbench saw since the last clear
  task automatic check_counters(string phase, int first_batch, bit expect_no_direct);
    longint values[8];
    int summaries;
    int positions;
    int lines_missing;
    int lines_extra;
    longint bucket_reads;
    longint kmer_reads;
    longint sample_reads;
    longint dram_reads;
    wait_idle();
    repeat (COUNTER_LAG) @(posedge clk);
    for (int id = first_batch; id < batch_total; id++) begin
      int batch_summaries;
      int batch_positions;
      if (!host_read_seen(b_desc_addr[id], 64))
        fail($sformatf("batch %0d: descriptor never read", id));
      expect_batch(id);
      count_written(id, batch_summaries, batch_positions);
      exp_summaries += batch_summaries;
      exp_positions += batch_positions;
    end
    read_counters(values);
    dram_reads = seen_ar_total - base_ar_total;
    bucket_reads = seen_ar_bucket - base_ar_bucket;
    kmer_reads = seen_ar_kmer - base_ar_kmer;
    sample_reads = seen_ar_sample - base_ar_sample;
    $display("counters after %s: %0d %0d %0d %0d %0d %0d %0d %0d", phase, values[0], values[1],
             values[2], values[3], values[4], values[5], values[6], values[7]);
    $display("counters: expected descriptors %0d, summaries %0d, steps %0d, lookups %0d, DRAM reads %0d (bucket %0d, 12-mer %0d, sample %0d), positions %0d",
             exp_descriptors, exp_summaries, exp_steps, exp_lookups, dram_reads, bucket_reads,
             kmer_reads, sample_reads, exp_positions);
    if (exp_inexact) fail("a searched read holds a fragment shorter than its minimum length");

    if (values[0] != exp_descriptors)
      fail($sformatf("%s: counter 0 (descriptors) %0d, %0d fetched", phase, values[0],
                     exp_descriptors));
    if (values[1] != exp_summaries)
      fail($sformatf("%s: counter 1 (reads finished) %0d, %0d summaries written", phase,
                     values[1], exp_summaries));
    if (values[2] != exp_steps)
      fail($sformatf("%s: counter 2 (extension steps) %0d, the searches take %0d", phase,
                     values[2], exp_steps));
    // Two LF steps of one bucket taken in one cycle make one lookup
    if (values[3] > exp_lookups || values[3] < exp_lookups - exp_walk_lookups / 2)
      fail($sformatf("%s: counter 3 (bucket lookups) %0d, the steps and walks make %0d (%0d of them LF steps)",
                     phase, values[3], exp_lookups, exp_walk_lookups));
    if (values[4] > values[3])
      fail($sformatf("%s: counter 4 (hits) %0d above counter 3 (lookups) %0d", phase, values[4],
                     values[3]));
    if (values[3] - values[4] < bucket_reads)
      fail($sformatf("%s: %0d lookups and %0d hits leave fewer misses than the %0d bucket reads",
                     phase, values[3], values[4], bucket_reads));
    if (values[3] - values[4] < exp_bucket_line.size())
      fail($sformatf("%s: %0d misses on a cold cache, but %0d bucket lines were needed", phase,
                     values[3] - values[4], exp_bucket_line.size()));
    if (values[5] != dram_reads)
      fail($sformatf("%s: counter 5 (DRAM reads) %0d, the ports took %0d AR handshakes", phase,
                     values[5], dram_reads));
    if (values[6] > bucket_reads)
      fail($sformatf("%s: counter 6 (direct reads) %0d above the %0d bucket reads", phase,
                     values[6], bucket_reads));
    if (expect_no_direct && values[6] != 0)
      fail($sformatf("%s: counter 6 (direct reads) %0d on a load that never fills the MSHRs",
                     phase, values[6]));
    if (values[7] != exp_positions)
      fail($sformatf("%s: counter 7 (positions) %0d, %0d OK position records written", phase,
                     values[7], exp_positions));

    // DRAM traffic against the searches
    if (kmer_reads != exp_kmer_reads)
      fail($sformatf("%s: %0d 12-mer line reads, the searches make %0d lookups", phase,
                     kmer_reads, exp_kmer_reads));
    if (sample_reads != exp_sample_reads)
      fail($sformatf("%s: %0d sample line reads, the walks need %0d", phase, sample_reads,
                     exp_sample_reads));
    if (seen_ar_other != base_ar_other)
      fail($sformatf("%s: %0d DRAM reads outside the index", phase,
                     seen_ar_other - base_ar_other));
    lines_missing = 0;
    lines_extra = 0;
    foreach (exp_bucket_line[line]) if (!seen_bucket_line.exists(line)) lines_missing++;
    foreach (seen_bucket_line[line]) if (!exp_bucket_line.exists(line)) lines_extra++;
    if (lines_missing != 0 || lines_extra != 0)
      fail($sformatf("%s: bucket lines read %0d, needed %0d, %0d needed never read, %0d read unneeded",
                     phase, seen_bucket_line.size(), exp_bucket_line.size(), lines_missing,
                     lines_extra));
  endtask

  function automatic void clear_expected();
    exp_descriptors = 0;
    exp_summaries = 0;
    exp_steps = 0;
    exp_lookups = 0;
    exp_walk_lookups = 0;
    exp_kmer_reads = 0;
    exp_sample_reads = 0;
    exp_positions = 0;
    exp_inexact = 0;
    exp_bucket_line.delete();
  endfunction

  // Start counting again from a cold cache: rewrite the index, which invalidates the
  // cache, then clear the counters while idle

  task automatic restart_counting();
    wait_idle();
    program_index(index);
    axil.write(`KN_REG_CONTROL, 1);
    clear_expected();
    base_ar_total = seen_ar_total;
    base_ar_bucket = seen_ar_bucket;
    base_ar_kmer = seen_ar_kmer;
    base_ar_sample = seen_ar_sample;
    base_ar_other = seen_ar_other;
    seen_bucket_line.delete();
    check_all_zero("after the index rewrite and COUNTER_CLEAR");
  endtask

  task automatic check_all_zero(string when);
    longint values[8];
    read_counters(values);
    foreach (values[i])
      if (values[i] != 0) fail($sformatf("%s: counter %0d reads %0d", when, i, values[i]));
  endtask

  task automatic test_counters();
    chandle batch;
    longint values[8];
    longint ar_at_clear;
    longint previous;
    longint cut;
    longint clear_first;
    longint clear_history[longint];
    longint direct_reads;
    int first_batch;
    int phase_reads;
    bit small_size = (MSHRS < 8);

    start_engine(4);
    clear_expected();
    base_ar_total = 0;
    base_ar_bucket = 0;
    base_ar_kmer = 0;
    base_ar_sample = 0;
    base_ar_other = 0;
    check_all_zero("after reset");

    // Count jobs, with length errors, Ns and a faulty descriptor
    first_batch = batch_total;
    post_counted(0, kn_model_batch_make(index, JOB_COUNT, 32, $urandom, READS_LENGTH_ERRORS));
    post_counted(1, kn_model_batch_make(index, JOB_COUNT, 8, $urandom, 0), 0, 0, 1);
    post_counted(2, kn_model_batch_make(index, JOB_COUNT, 16, $urandom, 0));
    wait_batches();
    check_counters("count", first_batch, MSHRS >= 64);

    // SMEM jobs, every read as long as its minimum length
    first_batch = batch_total;
    batch = kn_model_batch_make(index, JOB_SMEM, 32, $urandom, READS_NO_N | READS_LENGTH_ERRORS);
    lengthen_short_reads(batch, 19);
    post_counted(0, batch, 19);
    batch = kn_model_batch_make(index, JOB_SMEM, 16, $urandom, READS_NO_N | READS_REPEATS);
    lengthen_short_reads(batch, 25);
    post_counted(3, batch, 25);
    wait_batches();
    check_counters("SMEM", first_batch, MSHRS >= 64);
    read_counters(values);
    direct_reads = values[6];
    $display("cover: %0d cache hits, %0d cycles with AR handshakes on two or more ports",
             values[4], seen_ar_multi_cycles);
    if (values[4] == 0) fail("no cache hit in the count and SMEM jobs");
    if (seen_ar_multi_cycles == 0) fail("no cycle with AR handshakes on two ports at once");

    // COUNTER_CLEAR while idle
    axil.write(`KN_REG_CONTROL, 1);
    check_all_zero("after COUNTER_CLEAR");
    repeat (200) @(posedge clk);
    check_all_zero("200 cycles after COUNTER_CLEAR");

    // LO then HI while running, and COUNTER_CLEAR under traffic. The index rewrite empties
    // the cache, because at full size the whole test genome fits in it.
    program_index(index);
    first_batch = batch_total;
    batch = kn_model_batch_make(index, JOB_SMEM, 64, $urandom, READS_NO_N);
    lengthen_short_reads(batch, 19);
    post_counted(0, batch, 19);
    post_counted(1, kn_model_batch_make(index, JOB_COUNT, 128, $urandom, 0));
    phase_reads = 64 + 128;
    previous = 0;
    ar_at_clear = seen_ar_total;
    waiting = 1;
    progress_cycle = cycle;
    while (seen_ar_total < ar_at_clear + 100) @(posedge clk);
    waiting = 0;
    check_counter5_live(previous, ar_at_clear, ar_at_clear);
    check_counter5_live(previous, ar_at_clear, ar_at_clear);

    trace_start();
    clear_watch = 1;
    clear_aw_cycle = -1;
    clear_w_cycle = -1;
    clear_b_cycle = -1;
    axil.write(`KN_REG_CONTROL, 1);
    @(negedge clk);
    clear_watch = 0;
    clear_first = (clear_aw_cycle > clear_w_cycle) ? clear_aw_cycle : clear_w_cycle;
    clear_history = ar_history;
    ar_trace = 0;
    previous = 0;
    for (int i = 0; i < 3; i++) begin
      repeat (500) @(posedge clk);
      check_counter5_live(previous, clear_history[clear_first-COUNTER_LAG],
                          clear_history[clear_b_cycle]);
    end
    wait_batches();
    wait_idle();
    repeat (COUNTER_LAG) @(posedge clk);
    read_counters(values);

    // Counter 5 holds exactly the handshakes after one cycle of the clear's write
    ar_history = clear_history;
    if (!ar_cut(seen_ar_total - values[5], clear_first - COUNTER_LAG, clear_b_cycle, cut))
      fail($sformatf("counter 5 reads %0d after a COUNTER_CLEAR in cycles %0d to %0d, the ports made %0d handshakes since reset, so no cycle of the clear matches",
                     values[5], clear_first, clear_b_cycle, seen_ar_total));
    else
      $display("counters: COUNTER_CLEAR in cycles %0d to %0d took effect after %0d handshakes, first seen at cycle %0d",
               clear_first, clear_b_cycle, seen_ar_total - values[5], cut);
    ar_history.delete();
    if (values[0] > 2) fail($sformatf("counter 0 counts %0d of 2 descriptors", values[0]));
    if (values[1] > phase_reads)
      fail($sformatf("counter 1 counts %0d of %0d reads", values[1], phase_reads));
    if (values[4] > values[3])
      fail($sformatf("counter 4 (hits) %0d above counter 3 (lookups) %0d", values[4], values[3]));
    if (values[3] < values[2])
      fail($sformatf("counter 3 (lookups) %0d below counter 2 (steps) %0d", values[3], values[2]));
    if (values[7] != 0) fail($sformatf("counter 7 counts %0d positions without locate", values[7]));
    if (values[5] == 0) fail("no DRAM read after the COUNTER_CLEAR under traffic");
    if (values[2] == 0) fail("counter 2 counts nothing after the COUNTER_CLEAR under traffic");
    direct_reads += values[6];

    // Locate jobs from a cold cache
    restart_counting();
    first_batch = batch_total;
    batch = kn_model_batch_make(index, JOB_LOCATE, 16, $urandom, READS_NO_N | READS_REPEATS);
    lengthen_short_reads(batch, 19);
    post_counted(2, batch, 19, 20);
    batch = kn_model_batch_make(index, JOB_LOCATE, 8, $urandom, READS_NO_N);
    lengthen_short_reads(batch, 25);
    post_counted(3, batch, 25, 200);
    wait_batches();
    check_counters("locate", first_batch, 0);
    read_counters(values);
    direct_reads += values[6];
    $display("cover: %0d direct reads in the whole test", direct_reads);
    if (small_size && direct_reads == 0) fail("no direct read with two MSHRs a cluster");

    // Every counter again from zero
    axil.write(`KN_REG_CONTROL, 1);
    check_all_zero("after the last COUNTER_CLEAR");
  endtask

  // Performance on a fixed 300-cycle DRAM

  task automatic perf_setup();
    dram_fixed_latency = 1;
    host.awready_pct = 100;
    host.wready_pct = 100;
    host.arready_pct = 100;
    host.rvalid_pct = 100;
    host.bvalid_pct = 100;
    host.response_delay_max = 4;
    void'($value$plusargs("ar_hold_port=%d", dram_ar_hold_port));
    void'($value$plusargs("ar_hold_pct=%d", dram_ar_hold_pct));
    reset_engine(20);
    repeat (5) @(posedge clk);
    axil.read_check(`KN_REG_ID, `KN_ID_VALUE);
    axil.write(`KN_REG_IRQ_ENABLE, 32'hffff_ffff);
    void'($system("date +'perf: index build of the model starts at %s.%N s'"));
    build_index(model_seed, genome_length, sample_shift);
    void'($system("date +'perf: index build of the model ends at %s.%N s'"));
    for (int q = 0; q < 16; q++) ring_setup(q, 6, 6);
  endtask

  // Reads drawn from planted repeats: reads of the model's repeat mix whose first 12-mer
  // occurs 16 or more times
  function automatic chandle repeat_batch(int job, int reads);
    chandle batch = kn_model_batch_new(index, job, reads);
    int filled = 0;
    for (int attempt = 0; attempt < 200 && filled < reads; attempt++) begin
      chandle source = kn_model_batch_make(index, job, 64, $urandom, READS_REPEATS | READS_NO_N);
      for (int read = 0; read < 64 && filled < reads; read++) begin
        int length = kn_model_batch_length(source, read);
        longint value = 0;
        longint k;
        longint l;
        longint s;
        string bases = "";
        bit valid = (length >= 12 && length <= 320);
        for (int i = 0; i < length && valid; i++) begin
          int code = base_code(kn_model_batch_byte(source, read, i));
          if (code < 0) valid = 0;
          if (i < 12) value = (value << 2) | code;
          bases = {bases, string'(byte'(kn_model_batch_byte(source, read, i)))};
        end
        if (!valid) continue;
        void'(kmer_entry(value, k, l, s));
        if (s < 16) continue;
        kn_model_batch_set_read(batch, filled, bases);
        filled++;
      end
      kn_model_batch_free(source);
    end
    if (filled < reads) fail($sformatf("only %0d repeat reads of %0d", filled, reads));
    return batch;
  endfunction

  // Post the batches on all 16 rings and measure over a window of the engine's own counters
  task automatic perf_measure(string title, int job, chandle batches[$], int min_len, int cap,
                             int reseed_len = 0, int reseed_width = 0);
    longint warmup = 20000;
    longint window = 30000;
    longint start[8];
    longint finish[8];
    longint start_first;
    longint start_last;
    longint finish_first;
    longint finish_last;
    longint start_cut;
    longint finish_cut;
    longint start_port[4];
    longint start_bucket_port[4];
    longint ar_base;
    longint start_fetched;
    longint finish_fetched;
    longint start_seen_bucket;
    longint start_seen_sample;
    longint start_held;
    longint post_cycle;
    longint window_cycles;
    longint delta[8];
    longint seen_delta;
    longint seen_bucket_delta;
    longint model_steps;
    longint model_positions;
    longint model_smems;
    longint written_positions;
    longint reads_total;
    longint length_total;
    longint model_reseed_overflow;
    real bucket_rate[4];
    real dram_rate[4];
    real worst_bucket;
    real steps_rate;
    real positions_rate;
    int first_batch;
    int id;

    void'($value$plusargs("warmup=%d", warmup));
    void'($value$plusargs("window=%d", window));

    // Mix as the model sees it
    model_steps = 0;
    model_positions = 0;
    model_smems = 0;
    reads_total = 0;
    length_total = 0;
    model_reseed_overflow = 0;
    foreach (batches[b]) begin
      kn_model_batch_reseed(batches[b], reseed_len, reseed_width);
      kn_model_batch_params(batches[b], min_len, cap);
      for (int read = 0; read < kn_model_batch_read_count(batches[b]); read++) begin
        int length = kn_model_batch_length(batches[b], read);
        reads_total++;
        if (length >= 1 && length <= 320) length_total += length;
        model_steps += kn_model_expect_steps(batches[b], read);
        if (kn_model_expect_flags(batches[b], read) & (1 << `KN_FLAG_RESEED_OVERFLOW))
          model_reseed_overflow++;
        if (job != JOB_COUNT) begin
          model_smems += kn_model_expect_smem_count(batches[b], read);
          if (job == JOB_LOCATE)
            model_positions += kn_model_expect_record_count(batches[b], read) -
                kn_model_expect_smem_count(batches[b], read);
        end
      end
    end

    axil.write(`KN_REG_CONTROL, 1);
    check_all_zero("before the run");
    ar_base = seen_ar_total;
    first_batch = batch_total;
    post_cycle = cycle;
    foreach (batches[b]) post(id, b % 16, batches[b], min_len, cap, -1, reseed_len, reseed_width);
    $display("perf: longest read %0d steps, stall limit %0d cycles", open_steps_max(),
             stall_limit + STEP_CYCLES * open_steps_max());
    while (cycle < post_cycle + warmup) @(posedge clk);

    // Window, from counter 5's LO reads
    trace_start();
    for (int i = 0; i < 8; i++)
      if (i != 5) read_counter(i, start[i]);
    read_counter_timed(5, start[5], start_first, start_last);
    ar_trace = 0;
    if (!ar_cut(ar_base + start[5], start_first - COUNTER_LAG, start_last, start_cut)) begin
      fail($sformatf("counter 5 read %0d at the window start, no port count matches", start[5]));
      start_cut = start_last;
    end
    start_seen_bucket = seen_ar_bucket;
    start_seen_sample = seen_ar_sample;
    start_held = (dram_ar_hold_port >= 0) ? dram_ar_held[dram_ar_hold_port] : 0;
    start_fetched = seen_reads_fetched;
    foreach (start_port[p]) begin
      start_port[p] = seen_ar_port[p];
      start_bucket_port[p] = seen_ar_bucket_port[p];
    end
    ar_history.delete();
    repeat (window) @(posedge clk);
    trace_start();
    for (int i = 0; i < 8; i++)
      if (i != 5) read_counter(i, finish[i]);
    read_counter_timed(5, finish[5], finish_first, finish_last);
    ar_trace = 0;
    if (!ar_cut(ar_base + finish[5], finish_first - COUNTER_LAG, finish_last, finish_cut)) begin
      fail($sformatf("counter 5 read %0d at the window end, no port count matches", finish[5]));
      finish_cut = finish_last;
    end
    finish_fetched = seen_reads_fetched;
    window_cycles = finish_last - start_last;
    seen_delta = 0;
    foreach (seen_ar_port[p]) seen_delta += seen_ar_port[p] - start_port[p];
    seen_bucket_delta = seen_ar_bucket - start_seen_bucket;
    foreach (delta[i]) delta[i] = finish[i] - start[i];
    if (pending_total() == 0) fail("the work ran out before the window ended");

    // Per-port split of counter 5 from the ports' own AR counts
    worst_bucket = 1.0e9;
    foreach (bucket_rate[p]) begin
      real share = (seen_delta > 0) ?
          real'(seen_ar_port[p] - start_port[p]) / real'(seen_delta) : 0.0;
      real bucket_share = (seen_delta > 0) ?
          real'(seen_ar_bucket_port[p] - start_bucket_port[p]) / real'(seen_delta) : 0.0;
      dram_rate[p] = real'(delta[5]) * share / real'(window_cycles);
      bucket_rate[p] = real'(delta[5]) * bucket_share / real'(window_cycles);
      if (bucket_rate[p] < worst_bucket) worst_bucket = bucket_rate[p];
    end
    steps_rate = real'(delta[2]) / real'(window_cycles);
    positions_rate = real'(delta[7]) / real'(window_cycles);

    $display("perf: ==== %s on a %0d-base genome", title, genome_length);
    $display("perf: mix          %0d reads in %0d batches on 16 rings, mean length %.1f, minimum length %0d, cap %0d, s = %0d",
             reads_total, batches.size(), real'(length_total) / real'(reads_total), min_len, cap,
             sample_shift);
    $display("perf: mix          model: %.1f steps, %.2f SMEMs and %.2f positions a read, %.1f positions an SMEM",
             real'(model_steps) / real'(reads_total), real'(model_smems) / real'(reads_total),
             real'(model_positions) / real'(reads_total),
             (model_smems > 0) ? real'(model_positions) / real'(model_smems) : 0.0);
    $display("perf: window       %0d cycles from cycle %0d (%0d after the first doorbell), DRAM latency 300 cycles, host always ready",
             window_cycles, start_last, start_last - post_cycle);
    $display("perf: DRAM reads   counter 5: %0d, %.3f a cycle; per port %.3f %.3f %.3f %.3f",
             delta[5], real'(delta[5]) / real'(window_cycles), dram_rate[0], dram_rate[1],
             dram_rate[2], dram_rate[3]);
    $display("perf: bucket reads per port %.3f %.3f %.3f %.3f (target >= 0.75 on SMEM jobs)",
             bucket_rate[0], bucket_rate[1], bucket_rate[2], bucket_rate[3]);
    $display("perf: steps        counter 2: %0d, %.3f a cycle (target >= 1.5)", delta[2],
             steps_rate);
    if (reseed_len != 0) begin
      $display("perf: re-seeding   length %0d, width %0d; %.3f DRAM reads and %.3f bucket reads a step in the window",
               reseed_len, reseed_width, (delta[2] > 0) ? real'(delta[5]) / real'(delta[2]) : 0.0,
               (delta[2] > 0 && seen_delta > 0) ? real'(delta[5]) * real'(seen_bucket_delta) /
                   real'(seen_delta) / real'(delta[2]) : 0.0);
      $display("perf: re-seeding   RESEED_OVERFLOW on %0d of %0d reads of the run (%.4f), as the model has it",
               model_reseed_overflow, reads_total,
               real'(model_reseed_overflow) / real'(reads_total));
      if (delta[2] == 0) fail("counter 2 reads zero over the window, reads a step not measured");
    end
    $display("perf: cache        counter 3: %0d lookups, counter 4: %0d hits, hit rate %.3f, counter 6: %0d direct reads",
             delta[3], delta[4], (delta[3] > 0) ? real'(delta[4]) / real'(delta[3]) : 0.0,
             delta[6]);
    $display("perf: positions    counter 7: %0d, %.4f a cycle (target >= 0.12 at s = 5), %.1f DRAM reads a position",
             delta[7], positions_rate, (delta[7] > 0) ? real'(delta[5]) / real'(delta[7]) : 0.0);
    if (job == JOB_LOCATE)
      $display("perf: locate       per position: %.1f lookups (counter 3), %.1f DRAM reads (counter 5), %.1f direct reads (counter 6), %.2f sample reads (ports); %.3f of DRAM reads direct",
               (delta[7] > 0) ? real'(delta[3]) / real'(delta[7]) : 0.0,
               (delta[7] > 0) ? real'(delta[5]) / real'(delta[7]) : 0.0,
               (delta[7] > 0) ? real'(delta[6]) / real'(delta[7]) : 0.0,
               (delta[7] > 0) ? real'(seen_ar_sample - start_seen_sample) / real'(delta[7]) : 0.0,
               (delta[5] > 0) ? real'(delta[6]) / real'(delta[5]) : 0.0);
    if (dram_ar_hold_pct > 0)
      $display("perf: AR held      port %0d ARREADY low on %0d of %0d window cycles (%.3f)",
               dram_ar_hold_port, dram_ar_held[dram_ar_hold_port] - start_held, window_cycles,
               real'(dram_ar_held[dram_ar_hold_port] - start_held) / real'(window_cycles));
    $display("perf: ports        %0d AR handshakes in the window, %0d of them bucket reads; counter 5 matched the ports %0d and %0d cycles before its reads",
             seen_delta, seen_bucket_delta, start_last - start_cut, finish_last - finish_cut);
    $display("perf: contexts     reads fetched less counter 1: %0d at the window start, %0d at its end, of %0d contexts",
             start_fetched - start[1], finish_fetched - finish[1], CLUSTERS * CONTEXTS);
    $display("perf: ports        bucket reads a cycle at each port's own AR count %.3f %.3f %.3f %.3f (cross-check only)",
             real'(seen_ar_bucket_port[0] - start_bucket_port[0]) / real'(window_cycles),
             real'(seen_ar_bucket_port[1] - start_bucket_port[1]) / real'(window_cycles),
             real'(seen_ar_bucket_port[2] - start_bucket_port[2]) / real'(window_cycles),
             real'(seen_ar_bucket_port[3] - start_bucket_port[3]) / real'(window_cycles));

    // Figures that cannot be measured fail
    if (seen_delta > 0 && delta[5] == 0) fail("counter 5 reads zero over the window");
    if (seen_delta > 0 && delta[2] == 0 && job != JOB_LOCATE)
      fail("counter 2 reads zero over the window, steps not measured");
    if (job == JOB_LOCATE && delta[7] == 0)
      fail("counter 7 reads zero over the window, positions not measured");
    if (job == JOB_LOCATE && delta[3] == 0)
      fail("counter 3 reads zero over the window, hit rate not measured");
    if (dram_ar_hold_pct > 0 && (dram_ar_hold_port < 0 || dram_ar_hold_port > 3 ||
                                 dram_ar_held[dram_ar_hold_port] == start_held))
      fail($sformatf("ARREADY of port %0d was never held low in the window", dram_ar_hold_port));

    // Targets hold for the requirement's DRAM model only, which never holds ARREADY low
    if (dram_ar_hold_pct > 0)
      $display("perf: targets      not checked, because port %0d holds ARREADY low", dram_ar_hold_port);
    else if (job == JOB_SMEM && worst_bucket < 0.75)
      fail($sformatf("bucket reads per cycle per port %.3f, below 0.75", worst_bucket));
    if (dram_ar_hold_pct == 0 && job == JOB_SMEM && steps_rate < 1.5)
      fail($sformatf("extension steps per cycle %.3f, below 1.5", steps_rate));
    if (dram_ar_hold_pct == 0 && job == JOB_LOCATE && positions_rate < 0.12)
      fail($sformatf("positions per cycle %.4f, below 0.12", positions_rate));

    // The target runs stop here. Up to the window's end they are the same
    // simulation as the whole run, so their figures are the whole run's.
    if ($test$plusargs("window_only")) begin
      $display("perf: whole run    not run (+window_only)");
      return;
    end

    // Whole run: every batch checked, then the totals
    wait_batches(max_cycles);
    wait_idle();
    repeat (COUNTER_LAG) @(posedge clk);
    read_counters(finish);
    written_positions = 0;
    for (int b = first_batch; b < batch_total; b++) begin
      int summaries;
      int positions;
      count_written(b, summaries, positions);
      written_positions += positions;
    end
    $display("perf: whole run    %0d cycles from the first doorbell; counter 2: %0d steps, the model %0d; %.3f model steps a cycle",
             cycle - post_cycle, finish[2], model_steps,
             real'(model_steps) / real'(cycle - post_cycle));
    if (reseed_len != 0)
      $display("perf: whole run    RESEED_OVERFLOW on %0d of %0d reads in the written summaries",
               reseed_overflow_reads, reseed_reads);
    if (job == JOB_LOCATE)
      $display("perf: whole run    counter 7: %0d positions, %.4f a cycle from the first doorbell to the last completion",
               finish[7], real'(finish[7]) / real'(cycle - post_cycle));
    if (finish[5] != seen_ar_total - ar_base)
      fail($sformatf("counter 5 ends at %0d, the ports took %0d AR handshakes", finish[5],
                     seen_ar_total - ar_base));
    if (job == JOB_COUNT && finish[2] != model_steps)
      fail($sformatf("counter 2 ends at %0d, the count searches take %0d steps", finish[2],
                     model_steps));
    if (job != JOB_COUNT && finish[2] < model_steps)
      fail($sformatf("counter 2 ends at %0d, below the model's %0d steps", finish[2],
                     model_steps));
    if (finish[7] != written_positions)
      fail($sformatf("counter 7 ends at %0d, %0d OK position records written", finish[7],
                     written_positions));
  endtask

  task automatic test_perf_count();
    chandle batches[$];
    perf_setup();
    for (int b = 0; b < 48; b++)
      batches.push_back(kn_model_batch_make(index, JOB_COUNT, 128, $urandom,
                                            READS_NO_N | READS_EXACT));
    perf_measure("count jobs", JOB_COUNT, batches, 0, 0);
  endtask

  // +reseed_len and +reseed_width turn re-seeding on for every batch of the same mix
  task automatic test_perf_smem();
    chandle batches[$];
    int reseed_len = 0;
    int reseed_width = 0;
    void'($value$plusargs("reseed_len=%d", reseed_len));
    void'($value$plusargs("reseed_width=%d", reseed_width));
    perf_setup();
    for (int b = 0; b < 64; b++)
      batches.push_back(kn_model_batch_make(index, JOB_SMEM, 64, $urandom, READS_NO_N));
    perf_measure((reseed_len != 0) ? "SMEM jobs with re-seeding" : "SMEM jobs", JOB_SMEM, batches,
                 19, 0, reseed_len, reseed_width);
  endtask

  task automatic test_perf_locate();
    chandle batches[$];
    int batch_count = 64;
    void'($value$plusargs("batches=%d", batch_count));
    perf_setup();
    for (int b = 0; b < batch_count; b++) batches.push_back(repeat_batch(JOB_LOCATE, 32));
    perf_measure("locate jobs on reads drawn from planted repeats",
                 JOB_LOCATE, batches, 19, 100);
  endtask

  // Performance and counter test names; handled is 0 for any other name
  task automatic run_perf_test(string name, output bit handled);
    handled = 1;
    case (name)
      "counters": test_counters();
      "perf_count": test_perf_count();
      "perf_smem": test_perf_smem();
      "perf_locate": test_perf_locate();
      default: handled = 0;
    endcase
  endtask

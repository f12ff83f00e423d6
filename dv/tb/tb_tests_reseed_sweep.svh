// Random re-seed sweep over settings and genomes (included in tb)

  import "DPI-C" kn_model_genome_write =
      function int sweep_genome_write(chandle index, longint position, string bases);
  import "DPI-C" kn_model_index_rebuild = function int sweep_index_rebuild(chandle index);

  localparam int SWEEP_RESEED_LENS[6] = '{1, 19, 28, 50, 150, 320};
  localparam int SWEEP_WIDTHS[5] = '{1, 2, 10, 100, 65535};
  localparam int SWEEP_MIN_LENS[4] = '{1, 12, 19, 40};
  localparam int SWEEP_CAPS[4] = '{1, 3, 16, 60};
  localparam int SWEEP_OPTIONS[5] = '{0, READS_REPEATS, READS_EXACT, READS_NO_N,
                                      READS_REPEATS | READS_EXACT};

  // Planted repeat copies, for reads drawn from them
  longint sweep_copy_at[$];
  int sweep_copy_length[$];

  // Figures of the whole run
  int sweep_reseeds_max;
  int sweep_overflow_reads;
  longint sweep_reseeds_total;
  int sweep_settings_seen[string];

  // Genome and reads

  // Copies of genome pieces over a share of the genome, some reversed and some with
  // substitutions, so that long SMEMs of small size are common
  task automatic sweep_plant_repeats(int share_percent);
    longint total = kn_model_genome_length(index);
    longint budget = total * share_percent / 100;
    longint planted = 0;
    int families = 0;
    int rates[4] = '{0, 2, 10, 30};
    for (int attempt = 0; attempt < 10000 && planted < budget; attempt++) begin
      int unit = $urandom_range(1500, 60);
      int copies = $urandom_range(12, 2);
      int rate = rates[$urandom_range(3)];
      string bases;
      if (unit > total / 8) unit = int'(total / 8);
      bases = random_genome_read(unit);
      if (bases.len() != unit) continue;
      for (int c = 0; c < copies; c++) begin
        longint at = longint'($urandom_range(32'(total - unit)));
        string copy = bases;
        for (int i = 0; i < unit; i++)
          if ($urandom_range(999) < rate) copy[i] = random_base();
        if ($urandom_range(3) == 0) copy = complement_string(copy);
        if (sweep_genome_write(index, at, copy) != 0)
          fail($sformatf("model refused a repeat copy of %0d bases at %0d", unit, at));
        sweep_copy_at.push_back(at);
        sweep_copy_length.push_back(unit);
      end
      planted += longint'(unit) * copies;
      families++;
    end
    if (sweep_index_rebuild(index) != 0) begin
      fail("model could not rebuild the index after planting repeats");
      finish_test();
    end
    program_index(index);
    $display("sweep: planted %0d repeat families, %0d copies, %0d bases over %0d", families,
             sweep_copy_at.size(), planted, total);
  endtask

  function automatic byte random_base();
    case ($urandom_range(3))
      0: return "A";
      1: return "C";
      2: return "G";
      default: return "T";
    endcase
  endfunction

  // A read of the given length from the genome or from a planted copy, with substitutions and
  // sometimes Ns: single Ns, a run, or bases standing alone between Ns
  function automatic string sweep_read(int length, bit from_copy);
    string bases = "";
    int kind = $urandom_range(99);
    int rates[4] = '{0, 0, 10, 30};
    int rate = rates[$urandom_range(3)];
    if (from_copy && sweep_copy_at.size() > 0) begin
      int c = $urandom_range(sweep_copy_at.size() - 1);
      longint at = sweep_copy_at[c] + $urandom_range(sweep_copy_length[c] - 1) -
                   $urandom_range(length / 2);
      bases = genome_read(at, length, $urandom_range(1));
    end
    if (bases.len() != length && $urandom_range(9) != 0) bases = random_genome_read(length);
    if (bases.len() != length) bases = random_bases(length);
    for (int i = 0; i < length; i++)
      if ($urandom_range(999) < rate) bases[i] = random_base();
    if (kind < 15) begin
      int count = $urandom_range(3, 1);
      for (int i = 0; i < count; i++) bases[$urandom_range(length - 1)] = "N";
    end else if (kind < 20) begin
      int at = $urandom_range(length - 1);
      int run = $urandom_range(30, 2);
      for (int i = at; i < at + run && i < length; i++) bases[i] = "N";
    end else if (kind < 25) begin
      for (int i = 0; i < length; i++) if ($urandom_range(2) == 0) bases[i] = "N";
    end
    return bases;
  endfunction

  // Fragments of a read shorter than the minimum length, which the engine may search or not
  function automatic bit has_short_fragment(chandle batch, int read, int min_len);
    int length = kn_model_batch_length(batch, read);
    int run = 0;
    if (length < 1 || length > 320) return 0;
    for (int i = 0; i <= length; i++) begin
      if (i < length && base_code(kn_model_batch_byte(batch, read, i)) >= 0) run++;
      else begin
        if (run > 0 && run < min_len) return 1;
        run = 0;
      end
    end
    return 0;
  endfunction

  // For the counter checks every fragment must reach the minimum length, so that the search
  // of every read is fixed. A read that fails keeps its length where it can, with one N
  // where the two sides still reach the minimum.
  function automatic void sweep_fix_fragments(chandle batch, int min_len);
    for (int read = 0; read < kn_model_batch_read_count(batch); read++) begin
      int length = kn_model_batch_length(batch, read);
      string bases;
      if (!has_short_fragment(batch, read, min_len)) continue;
      if (length < min_len) length = min_len + $urandom_range(40);
      if (length > 320) length = 320;
      bases = random_genome_read(length);
      if (bases.len() != length) bases = random_bases(length);
      if (length >= 2 * min_len + 1 && $urandom_range(1) == 0)
        bases[$urandom_range(length - 1 - min_len, min_len)] = "N";
      kn_model_batch_set_read(batch, read, bases);
    end
  endfunction

  // The search as the specification runs it, with its bucket lookups

  // One anchor's forward and backward pass with minimum interval size m. Reported matches are
  // appended to the lists, and the end of the longest forward match is returned.
  function automatic int sweep_anchor(ref int codes[$], input int x, input int fragment_start,
                                      input int fragment_end, input longint m,
                                      input int min_len, ref int steps, ref int lookups,
                                      ref int kmer_reads, ref int starts[$], ref int ends[$],
                                      ref longint sizes[$]);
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
    int longest_end;
    int last_start;
    bit emitted;
    bit [119:0] interval;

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
      if (kmer_entry(value, entry_k, entry_l, entry_s) && entry_s >= m) begin
        k = entry_k;
        l = entry_l;
        s = entry_s;
        finish = x + 12;
      end
    end

    // Forward pass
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
        if (list_s.size() == LIST_DEPTH) break;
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
    if (i == fragment_end && list_s.size() < LIST_DEPTH) begin
      list_k.push_back(k);
      list_l.push_back(l);
      list_s.push_back(s);
      list_end.push_back(finish);
    end
    longest_end = list_end[list_end.size()-1];

    // Backward pass, longest first
    for (int j = list_s.size() - 1; j >= 0; j--) begin
      prev_k.push_back(list_k[j]);
      prev_l.push_back(list_l[j]);
      prev_s.push_back(list_s[j]);
      prev_end.push_back(list_end[j]);
    end
    emitted = 0;
    last_start = 0;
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
        bit dies = c < 0;
        if (!dies) begin
          steps++;
          lookups += step_lookups(prev_k[j], prev_s[j]);
          kn_model_extend(index, prev_k[j], prev_l[j], prev_s[j], c, 1, interval);
          next_k = interval[39:0];
          next_l = interval[79:40];
          next_s = interval[119:80];
          dies = next_s < m;
        end
        if (dies) begin
          if (curr_s.size() == 0 && (!emitted || position + 1 < last_start)) begin
            if (prev_end[j] - (position + 1) >= min_len) begin
              starts.push_back(position + 1);
              ends.push_back(prev_end[j]);
              sizes.push_back(prev_s[j]);
            end
            emitted = 1;
            last_start = position + 1;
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
    return longest_end;
  endfunction

  // Both rounds of one read: every first-round anchor, then the re-seeds of its qualifying
  // matches from a pending store of four
  function automatic void sweep_trace(chandle batch, int read, int min_len, int reseed_len,
                                      int reseed_width, output int smems, output int steps,
                                      output int lookups, output int kmer_reads,
                                      output int reseeds, output bit short_fragment);
    int codes[$];
    int starts[$];
    int ends[$];
    longint sizes[$];
    int length = kn_model_batch_length(batch, read);
    int fragment_start;
    smems = 0;
    steps = 0;
    lookups = 0;
    kmer_reads = 0;
    reseeds = 0;
    short_fragment = 0;
    if (length < 1 || length > 320) return;
    for (int i = 0; i < length; i++) codes.push_back(base_code(kn_model_batch_byte(batch, read, i)));
    fragment_start = 0;
    while (fragment_start < length) begin
      int fragment_end;
      int anchor;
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
      anchor = fragment_start;
      while (anchor < fragment_end) begin
        int first = starts.size();
        int next_anchor;
        int middle[$];
        longint size[$];
        next_anchor = sweep_anchor(codes, anchor, fragment_start, fragment_end, 1, min_len,
                                   steps, lookups, kmer_reads, starts, ends, sizes);
        if (reseed_len != 0) begin
          for (int i = first; i < starts.size(); i++)
            if (ends[i] - starts[i] >= reseed_len && sizes[i] <= reseed_width &&
                middle.size() < 4) begin
              middle.push_back((starts[i] + ends[i]) / 2);
              size.push_back(sizes[i]);
            end
          foreach (middle[i]) begin
            void'(sweep_anchor(codes, middle[i], fragment_start, fragment_end, size[i] + 1,
                               min_len, steps, lookups, kmer_reads, starts, ends, sizes));
            reseeds++;
          end
        end
        anchor = next_anchor;
      end
      fragment_start = fragment_end;
    end
    smems = starts.size();
  endfunction

  // Counters against the traced searches of every batch since first_batch, as the counter
  // test compares them without re-seeding
  task automatic sweep_check_counters(int first_batch);
    longint values[8];
    longint bucket_reads;
    longint kmer_reads;
    longint sample_reads;
    longint dram_reads;
    int lines_missing;
    int lines_extra;
    wait_idle();
    repeat (COUNTER_LAG) @(posedge clk);
    for (int id = first_batch; id < batch_total; id++) begin
      chandle batch = b_handle[id];
      int summaries;
      int positions;
      exp_descriptors++;
      for (int read = 0; read < b_count[id]; read++) begin
        int smems;
        int steps;
        int lookups;
        int kmer;
        int reseeds;
        bit short_fragment;
        sweep_trace(batch, read, b_min_len[id], b_reseed_len[id], b_reseed_width[id], smems,
                    steps, lookups, kmer, reseeds, short_fragment);
        if (short_fragment) exp_inexact = 1;
        if (kn_model_expect_status(batch, read) == ST_OK &&
            (smems != kn_model_expect_smem_count(batch, read) ||
             steps != kn_model_expect_steps(batch, read) ||
             (!kn_model_expect_flags(batch, read)[`KN_FLAG_RESEED_OVERFLOW] &&
              reseeds != reseed_model_count(batch, read))))
          fail($sformatf("batch %0d read %0d: testbench search gives %0d SMEMs, %0d steps %s",
                         id, read, smems, steps, $sformatf(
                         "and %0d re-seeds, the model %0d, %0d and %0d", reseeds,
                         kn_model_expect_smem_count(batch, read),
                         kn_model_expect_steps(batch, read), reseed_model_count(batch, read))));
        exp_steps += steps;
        exp_lookups += lookups;
        exp_kmer_reads += kmer;

        // Walks of the located rows, RESEED records among them
        if (b_job[id] == JOB_LOCATE) begin
          int j = 0;
          while (j < kn_model_expect_record_count(batch, read)) begin
            bit [255:0] record;
            longint k;
            longint s;
            longint stride;
            int count;
            kn_model_expect_record(batch, read, j, record);
            k = field(record, 0, 5);
            s = field(record, 10, 5);
            count = int'(field(record, 'h16, 2));
            stride = (s > b_cap[id]) ? s / b_cap[id] : 1;
            for (int p = 0; p < count; p++) begin
              int walk_lookups;
              int walk_samples;
              walk_trace(k + p * stride, walk_lookups, walk_samples);
              exp_lookups += walk_lookups;
              exp_walk_lookups += walk_lookups;
              exp_sample_reads += walk_samples;
            end
            j += 1 + count;
          end
        end
      end
      count_written(id, summaries, positions);
      exp_summaries += summaries;
      exp_positions += positions;
    end

    read_counters(values);
    dram_reads = seen_ar_total - base_ar_total;
    bucket_reads = seen_ar_bucket - base_ar_bucket;
    kmer_reads = seen_ar_kmer - base_ar_kmer;
    sample_reads = seen_ar_sample - base_ar_sample;
    $display("counters: %0d %0d %0d %0d %0d %0d %0d %0d", values[0], values[1], values[2],
             values[3], values[4], values[5], values[6], values[7]);
    $display("counters: expected descriptors %0d, summaries %0d, steps %0d, lookups %0d %s",
             exp_descriptors, exp_summaries, exp_steps, exp_lookups, $sformatf(
             "(%0d of them LF steps), DRAM reads %0d (bucket %0d, 12-mer %0d of %0d, %s",
             exp_walk_lookups, dram_reads, bucket_reads, kmer_reads, exp_kmer_reads,
             $sformatf("sample %0d of %0d), positions %0d", sample_reads, exp_sample_reads,
                       exp_positions)));
    if (exp_inexact) fail("a counted read holds a fragment shorter than its minimum length");
    if (values[0] != exp_descriptors)
      fail($sformatf("counter 0 (descriptors) %0d, %0d fetched", values[0], exp_descriptors));
    if (values[1] != exp_summaries)
      fail($sformatf("counter 1 (reads finished) %0d, %0d summaries written", values[1],
                     exp_summaries));
    if (values[2] != exp_steps)
      fail($sformatf("counter 2 (extension steps) %0d, both rounds take %0d", values[2],
                     exp_steps));
    // Two LF steps of one bucket taken in one cycle make one lookup
    if (values[3] > exp_lookups || values[3] < exp_lookups - exp_walk_lookups / 2)
      fail($sformatf("counter 3 (bucket lookups) %0d, the steps and walks make %0d (%0d LF)",
                     values[3], exp_lookups, exp_walk_lookups));
    if (values[4] > values[3])
      fail($sformatf("counter 4 (hits) %0d above counter 3 (lookups) %0d", values[4], values[3]));
    if (values[3] - values[4] < bucket_reads)
      fail($sformatf("%0d lookups and %0d hits leave fewer misses than the %0d bucket reads",
                     values[3], values[4], bucket_reads));
    if (values[5] != dram_reads)
      fail($sformatf("counter 5 (DRAM reads) %0d, the ports took %0d", values[5], dram_reads));
    if (values[6] > bucket_reads)
      fail($sformatf("counter 6 (direct reads) %0d above the %0d bucket reads", values[6],
                     bucket_reads));
    if (values[7] != exp_positions)
      fail($sformatf("counter 7 (positions) %0d, %0d OK position records written", values[7],
                     exp_positions));
    if (kmer_reads != exp_kmer_reads)
      fail($sformatf("%0d 12-mer line reads, both rounds make %0d lookups", kmer_reads,
                     exp_kmer_reads));
    if (sample_reads != exp_sample_reads)
      fail($sformatf("%0d sample line reads, the walks need %0d", sample_reads,
                     exp_sample_reads));
    if (seen_ar_other != base_ar_other)
      fail($sformatf("%0d DRAM reads outside the index", seen_ar_other - base_ar_other));
    lines_missing = 0;
    lines_extra = 0;
    foreach (exp_bucket_line[line]) if (!seen_bucket_line.exists(line)) lines_missing++;
    foreach (seen_bucket_line[line]) if (!exp_bucket_line.exists(line)) lines_extra++;
    if (lines_missing != 0 || lines_extra != 0)
      fail($sformatf("bucket lines read %0d, needed %0d, %0d needed never read, %0d unneeded",
                     seen_bucket_line.size(), exp_bucket_line.size(), lines_missing,
                     lines_extra));
  endtask

  // The sweep

  // Settings of one batch, drawn from the lists unless a plusarg fixes them. A batch that must
  // re-seed often takes a short re-seed length and a wide width.
  function automatic void sweep_settings(bit often, output int min_len, output int reseed_len,
                                         output int reseed_width);
    min_len = SWEEP_MIN_LENS[$urandom_range(3)];
    reseed_len = often ? SWEEP_RESEED_LENS[$urandom_range(2)] : SWEEP_RESEED_LENS[$urandom_range(5)];
    reseed_width = often ? SWEEP_WIDTHS[$urandom_range(4, 2)] : SWEEP_WIDTHS[$urandom_range(4)];
    void'($value$plusargs("min_len=%d", min_len));
    void'($value$plusargs("reseed_len=%d", reseed_len));
    void'($value$plusargs("reseed_width=%d", reseed_width));
  endfunction

  task automatic sweep_post(int q, chandle batch, int job, int min_len, int reseed_len,
                            int reseed_width, string kind, bit counters);
    int id;
    int cap = 0;
    int reseeds_max = 0;
    int overflow = 0;
    int records = 0;
    string setting;
    if (job == JOB_LOCATE) cap = (min_len == 1) ? SWEEP_CAPS[$urandom_range(1)] : SWEEP_CAPS[$urandom_range(3)];
    if (counters) sweep_fix_fragments(batch, min_len);
    kn_model_batch_params(batch, min_len, cap);
    kn_model_batch_reseed(batch, reseed_len, reseed_width);
    for (int read = 0; read < kn_model_batch_read_count(batch); read++) begin
      int reseeds = reseed_model_count(batch, read);
      sweep_reseeds_total += reseeds;
      if (reseeds > reseeds_max) reseeds_max = reseeds;
      overflow += kn_model_expect_flags(batch, read)[`KN_FLAG_RESEED_OVERFLOW];
      records += kn_model_expect_smem_count(batch, read);
    end
    if (reseeds_max > sweep_reseeds_max) sweep_reseeds_max = reseeds_max;
    sweep_overflow_reads += overflow;
    post(id, q, batch, min_len, cap, -1, reseed_len, reseed_width);
    setting = $sformatf("%0d/%0d/%0d", min_len, reseed_len, reseed_width);
    if (sweep_settings_seen.exists(setting)) sweep_settings_seen[setting]++;
    else sweep_settings_seen[setting] = 1;
    $display("sweep: batch %0d ring %0d %s reads %0d (%s), minimum %0d, re-seed %0d, width %0d%s",
             id, q, (job == JOB_LOCATE) ? "locate" : "SMEM", kn_model_batch_read_count(batch),
             kind, min_len, reseed_len, reseed_width, $sformatf(
             "%s; model %0d SMEMs, at most %0d re-seeds a read, RESEED_OVERFLOW on %0d",
             (job == JOB_LOCATE) ? $sformatf(", cap %0d", cap) : "", records, reseeds_max,
             overflow));
  endtask

  // One run: a genome, then batches of every read length 1 to 320, of the model's random
  // reads and of reads from planted copies, each batch with settings of its own
  task automatic test_reseed_sweep();
    string job_name = "smem";
    int job;
    int repeat_share = 0;
    int length_batches = 5;
    int random_batches = 3;
    bit counters;
    int lengths[$];
    int first_batch;
    int batch_number;
    int min_len;
    int reseed_len;
    int reseed_width;
    void'($value$plusargs("sweep_job=%s", job_name));
    void'($value$plusargs("repeats=%d", repeat_share));
    void'($value$plusargs("length_batches=%d", length_batches));
    void'($value$plusargs("random_batches=%d", random_batches));
    counters = $test$plusargs("counters");
    job = (job_name == "locate") ? JOB_LOCATE : JOB_SMEM;
    start_engine(4);
    host.awready_pct = $urandom_range(100, 40);
    host.wready_pct = $urandom_range(100, 40);
    host.bvalid_pct = $urandom_range(100, 40);
    host.response_delay_max = $urandom_range(60);
    dram_arready_pct = $urandom_range(100, 50);
    dram_rvalid_pct = $urandom_range(100, 50);
    $display("sweep: %s jobs, genome %0d, repeats %0d%%, counters %0d, DRAM ready %0d%% %0d%%",
             job_name, genome_length, repeat_share, counters, dram_arready_pct, dram_rvalid_pct);
    if (repeat_share > 0) sweep_plant_repeats(repeat_share);
    if (counters) restart_counting();
    first_batch = batch_total;

    // Every length once, shuffled, in batches of 64
    for (int length = 1; length <= 320; length++) lengths.push_back(length);
    lengths.shuffle();
    batch_number = 0;
    for (int b = 0; b < length_batches; b++) begin
      string reads[$];
      for (int i = 0; i < 64 && lengths.size() > 0; i++)
        reads.push_back(sweep_read(lengths.pop_front(), $urandom_range(1)));
      if (reads.size() == 0) break;
      sweep_settings(batch_number == 0, min_len, reseed_len, reseed_width);
      sweep_post(batch_number % 4, directed_batch(job, reads), job, min_len, reseed_len,
                 reseed_width, "every length", counters);
      batch_number++;
    end

    // The model's random reads, and reads from the planted copies
    for (int b = 0; b < random_batches; b++) begin
      int options = SWEEP_OPTIONS[$urandom_range(4)];
      sweep_settings(0, min_len, reseed_len, reseed_width);
      sweep_post(batch_number % 4, kn_model_batch_make(index, job, 32, $urandom, options), job,
                 min_len, reseed_len, reseed_width, $sformatf("model reads 0x%0h", options),
                 counters);
      batch_number++;
    end
    if (sweep_copy_at.size() > 0) begin
      string reads[$];
      for (int i = 0; i < 32; i++) reads.push_back(sweep_read($urandom_range(320, 60), 1));
      sweep_settings(1, min_len, reseed_len, reseed_width);
      sweep_post(batch_number % 4, directed_batch(job, reads), job, min_len, reseed_len,
                 reseed_width, "planted copies", counters);
      batch_number++;
    end
    wait_batches(20000000);
    if (counters) sweep_check_counters(first_batch);
    if (reseed_batches > 0) check_reseed_seen();
    $display("sweep: %0d settings, %0d re-seeds in the model, at most %0d on one read, %s",
             sweep_settings_seen.size(), sweep_reseeds_total, sweep_reseeds_max, $sformatf(
             "RESEED_OVERFLOW on %0d reads", sweep_overflow_reads));
  endtask

  task automatic run_reseed_sweep_test(string name, output bit handled);
    handled = 1;
    case (name)
      "reseed_sweep": test_reseed_sweep();
      default: handled = 0;
    endcase
  endtask

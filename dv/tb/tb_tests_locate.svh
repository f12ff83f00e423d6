// Locate tests

  // The largest SMEM interval of the batch, the largest odd one when asked, or 0
  function automatic longint largest_smem(chandle batch, bit odd);
    longint best = 0;
    for (int read = 0; read < kn_model_batch_read_count(batch); read++) begin
      for (int j = 0; j < kn_model_expect_record_count(batch, read); j++) begin
        bit [255:0] record;
        longint size;
        kn_model_expect_record(batch, read, j, record);
        size = field(record, 10, 5);
        if (record[8*'h0F+:8] == 1 && (!odd || size % 2 == 1) && size > best) best = size;
      end
    end
    return best;
  endfunction

  task automatic test_locate();
    int id;
    start_engine(2);
    post(id, 0, kn_model_batch_make(index, JOB_LOCATE, 32, $urandom, 0), 19, 20);
    post(id, 1, kn_model_batch_make(index, JOB_LOCATE, 16, $urandom, READS_REPEATS), 25, 200);
    wait_batches();
  endtask

  // Locate with s at cap - 1, cap, cap + 1 and 2 cap + 1, all on one SMEM of odd s
  task automatic test_locate_cap();
    chandle batch;
    longint s;
    int caps[4];
    int id;
    start_engine(1);
    s = 0;
    for (int attempt = 0; attempt < 8 && s < 5; attempt++) begin
      batch = kn_model_batch_make(index, JOB_LOCATE, 24, $urandom, READS_REPEATS);
      kn_model_batch_params(batch, 20, 1023);
      s = largest_smem(batch, 1);
    end
    $display("cover: SMEM interval of odd size %0d for the cap corners", s);
    if (s < 5) begin
      fail("no SMEM with odd s of 5 or more for the cap corners");
      return;
    end
    caps = '{int'(s + 1), int'(s), int'(s - 1), int'((s - 1) / 2)};
    foreach (caps[i]) begin
      post(id, 0, batch, 20, caps[i]);
      wait_batches();
    end
  endtask

  // A result area that runs out in the middle of a read's SMEMs
  task automatic test_locate_overflow();
    chandle batch;
    int id;
    longint total;
    start_engine(1);
    batch = kn_model_batch_make(index, JOB_LOCATE, 24, $urandom, READS_REPEATS);
    kn_model_batch_params(batch, 20, 40);
    total = kn_model_expect_total_records(batch);
    prepare(id, 0, batch, 20, 40, align32(16 * 24) + 32 * (total / 2));
    b_overflow_ok[id] = 1;
    ring_post(id);
    wait_batches();
  endtask

  // The sample line that ends the walk of a row, or -1 when the walk ends at PRIMARY
  function automatic longint walk_sample_line(longint row);
    longint mask = (longint'(1) << sample_shift) - 1;
    for (int step = 0; step < 100000; step++) begin
      if ((row & mask) == 0) return (idx_sample_base + 5 * (row >> sample_shift)) & ~longint'(63);
      if (row == idx_primary) return -1;
      row = kn_model_lf(index, row);
    end
    return -1;
  endfunction

  task automatic test_locate_err_sample();
    chandle batch;
    int id;
    int lines = 0;
    start_engine(1);
    batch = kn_model_batch_make(index, JOB_LOCATE, 24, $urandom, READS_REPEATS);
    kn_model_batch_params(batch, 20, 30);

    // Fail the sample lines of the first position of a few SMEMs
    for (int read = 0; read < 24 && lines < 3; read++) begin
      if (kn_model_expect_record_count(batch, read) > 1) begin
        bit [255:0] record;
        longint line;
        kn_model_expect_record(batch, read, 0, record);
        line = walk_sample_line(field(record, 0, 5));
        if (line >= 0 && !dram_error_line.exists(line)) begin
          dram_error_line[line] = 1;
          lines++;
        end
      end
    end
    if (lines == 0) fail("no walk ends on a sample line");
    post(id, 0, batch, 20, 30);
    wait_batches();
    $display("cover: %0d DRAM error responses on sample lines", dram_error_reads);
  endtask

  // Helpers for the directed locate tests

  // Rows of every position the model expects for a batch, in record order
  function automatic void model_rows(chandle batch, int cap, ref longint rows[$]);
    rows.delete();
    for (int read = 0; read < kn_model_batch_read_count(batch); read++) begin
      int j = 0;
      while (j < kn_model_expect_record_count(batch, read)) begin
        bit [255:0] record;
        longint k;
        longint s;
        longint step;
        int positions;
        kn_model_expect_record(batch, read, j, record);
        k = field(record, 0, 5);
        s = field(record, 10, 5);
        positions = int'(field(record, 'h16, 2));
        step = (s > cap) ? s / cap : 1;
        for (int p = 0; p < positions; p++) rows.push_back(k + p * step);
        j += 1 + positions;
      end
    end
  endfunction

  // The walk of a row as the specification runs it
  function automatic void walk_of(longint row, output int steps, output bit at_primary,
                                  output longint sample_address);
    longint mask = (longint'(1) << sample_shift) - 1;
    steps = 0;
    at_primary = 0;
    sample_address = -1;
    for (int step = 0; step < 100000; step++) begin
      if ((row & mask) == 0) begin
        sample_address = idx_sample_base + 5 * (row >> sample_shift);
        return;
      end
      if (row == idx_primary) begin
        at_primary = 1;
        return;
      end
      row = kn_model_lf(index, row);
      steps++;
    end
  endfunction

  // Model position records of a batch that satisfy a check, by kind
  function automatic void count_positions(chandle batch, output int boundary_contig,
                                          output int boundary_strand, output int at_edge,
                                          output int filling);
    longint forward_length = kn_model_genome_length(index);
    boundary_contig = 0;
    boundary_strand = 0;
    at_edge = 0;
    filling = 0;
    for (int read = 0; read < kn_model_batch_read_count(batch); read++) begin
      bit [255:0] smem;
      for (int j = 0; j < kn_model_expect_record_count(batch, read); j++) begin
        bit [255:0] record;
        int length;
        longint p;
        kn_model_expect_record(batch, read, j, record);
        if (record[8*'h0F+:8] == 1) begin
          smem = record;
          continue;
        end
        length = int'(field(smem, 'h14, 2) - field(smem, 'h12, 2));
        p = field(record, 'h12, 5);
        if (record[8*'h0B]) begin
          if (p < forward_length && p + length > forward_length) boundary_strand++;
          else boundary_contig++;
        end else begin
          int contig = int'(field(record, 8, 2));
          longint offset = field(record, 0, 5);
          longint room = contig_end(contig) - contig_table[contig];
          if (offset == 0 || offset + length == room) at_edge++;
          if (offset == 0 && length == room) filling++;
        end
      end
    end
  endfunction

  // SMEM sizes of a batch from the model, one per SMEM record
  function automatic void model_sizes(chandle batch, ref longint sizes[$]);
    sizes.delete();
    for (int read = 0; read < kn_model_batch_read_count(batch); read++)
      for (int j = 0; j < kn_model_expect_record_count(batch, read); j++) begin
        bit [255:0] record;
        kn_model_expect_record(batch, read, j, record);
        if (record[8*'h0F+:8] == 1) sizes.push_back(field(record, 10, 5));
      end
  endfunction

  // Seeds at the text start: intervals holding PRIMARY, and walks that end there
  task automatic test_locate_sentinel();
    string reads[$];
    int lengths[5] = '{20, 33, 64, 150, 320};
    chandle batch;
    longint rows[$];
    longint sizes[$];
    int holding;
    int from_primary;
    int through_primary;
    int id;
    start_engine(1);
    foreach (lengths[i]) begin
      reads.push_back(text_read(0, lengths[i]));
      reads.push_back(complement_string(text_read(0, lengths[i])));
    end
    for (int offset = 1; offset <= 48; offset++)
      reads.push_back(text_read(offset, 24 + offset % 16));
    batch = directed_batch(JOB_LOCATE, reads);
    kn_model_batch_params(batch, 20, 64);

    holding = 0;
    for (int read = 0; read < reads.size(); read++)
      for (int j = 0; j < kn_model_expect_record_count(batch, read); j++) begin
        bit [255:0] record;
        kn_model_expect_record(batch, read, j, record);
        if (record[8*'h0F+:8] == 1 && field(record, 0, 5) <= idx_primary &&
            idx_primary < field(record, 0, 5) + field(record, 10, 5))
          holding++;
      end
    model_rows(batch, 64, rows);
    from_primary = 0;
    through_primary = 0;
    foreach (rows[i]) begin
      int steps;
      bit at_primary;
      longint sample_address;
      walk_of(rows[i], steps, at_primary, sample_address);
      if (at_primary && steps == 0) from_primary++;
      if (at_primary && steps > 0) through_primary++;
    end
    $display("cover: %0d SMEMs hold PRIMARY, %0d walks start at it, %0d reach it after steps",
             holding, from_primary, through_primary);
    if (holding == 0 || through_primary == 0)
      fail("no seed holds the sentinel row, or no walk passes through it");
    post(id, 0, batch, 20, 64);
    wait_batches();
  endtask

  // Locate at the sample shift given by +sample_shift (0 and 7 in the tests)
  task automatic test_locate_shift();
    int id;
    bit wide = sample_shift >= 6;
    longint rows[$];
    chandle batch;
    longint total_steps = 0;
    int longest = 0;
    int at_primary_count = 0;
    start_engine(2);
    batch = kn_model_batch_make(index, JOB_LOCATE, wide ? 12 : 32, $urandom, 0);
    post(id, 0, batch, 19, wide ? 8 : 30);
    model_rows(batch, wide ? 8 : 30, rows);
    foreach (rows[i]) begin
      int steps;
      bit at_primary;
      longint sample_address;
      walk_of(rows[i], steps, at_primary, sample_address);
      total_steps += steps;
      if (steps > longest) longest = steps;
      at_primary_count += at_primary;
    end
    post(id, 1, kn_model_batch_make(index, JOB_LOCATE, wide ? 4 : 16, $urandom, READS_REPEATS), 25,
         wide ? 24 : 100);
    $display("cover: sample shift %0d, %0d positions in the first batch, %0d LF steps, %s %0d",
             sample_shift, rows.size(), total_steps, "longest walk", longest);
    if (rows.size() == 0) fail("the first batch has no position");
    wait_batches();
  endtask

  // Reverse-complement palindromes, located on both strands at one coordinate
  task automatic test_locate_palindrome();
    string reads[$];
    longint forward_length;
    chandle batch;
    int both = 0;
    int centers = 0;
    int id;
    start_engine(1);
    forward_length = kn_model_genome_length(index);
    for (longint i = 1; i < forward_length && centers < 20; i++) begin
      int arm = 0;
      while (arm < 120 && i - 1 - arm >= 0 && i + arm < forward_length &&
             base_code(kn_model_text_base(index, i - 1 - arm)) ==
             3 - base_code(kn_model_text_base(index, i + arm)))
        arm++;
      if (arm < 12) continue;
      reads.push_back(text_read(i - arm, 2 * arm));
      if (i - arm - 7 >= 0 && i + arm + 13 <= forward_length) begin
        string flanked = text_read(i - arm - 7, 2 * arm + 20);
        reads.push_back(flanked);
        reads.push_back(complement_string(flanked));
      end
      centers++;
      i += arm;
    end
    if (centers == 0) begin
      fail("no reverse-complement palindrome of 24 bases or more in the genome");
      return;
    end
    batch = directed_batch(JOB_LOCATE, reads);
    kn_model_batch_params(batch, 16, 40);

    // An SMEM located on both strands at one forward coordinate
    for (int read = 0; read < reads.size(); read++) begin
      int j = 0;
      while (j < kn_model_expect_record_count(batch, read)) begin
        bit [255:0] smem;
        longint forward[longint];
        longint length;
        int positions;
        kn_model_expect_record(batch, read, j, smem);
        positions = int'(field(smem, 'h16, 2));
        length = field(smem, 'h14, 2) - field(smem, 'h12, 2);
        for (int p = 1; p <= positions; p++) begin
          bit [255:0] record;
          longint x;
          kn_model_expect_record(batch, read, j + p, record);
          x = field(record, 'h12, 5);
          if (x >= forward_length) x = 2 * forward_length - x - length;
          if (forward.exists(x) && forward[x] != record[8*'h0A]) both++;
          forward[x] = record[8*'h0A];
        end
        j += 1 + positions;
      end
    end
    $display("cover: %0d palindromes, %0d reads, %0d seeds located on both strands at one place",
             centers, reads.size(), both);
    if (both == 0) fail("no palindromic seed located on both strands");
    post(id, 0, batch, 16, 40);
    wait_batches();
  endtask

  // Seeds across contig starts and across the end of the forward strand
  task automatic test_locate_boundary();
    string reads[$];
    longint forward_length;
    chandle batch;
    int picked = 0;
    int boundary_contig;
    int boundary_strand;
    int at_edge;
    int filling;
    int id;
    int across[5][2] = '{'{1, 29}, '{10, 20}, '{15, 15}, '{20, 10}, '{29, 1}};
    start_engine(1);
    forward_length = kn_model_genome_length(index);
    for (int c = 1; c < contig_count_reg && picked < 8; c++) begin
      longint start = contig_table[c];
      if (start - contig_table[c-1] < 40 || contig_end(c) - start < 40) continue;
      foreach (across[i]) begin
        string bases = text_read(start - across[i][0], across[i][0] + across[i][1]);
        reads.push_back(bases);
        reads.push_back(complement_string(bases));
      end
      reads.push_back(text_read(start, 30));
      reads.push_back(text_read(start - 30, 30));
      picked++;
    end
    foreach (across[i]) reads.push_back(text_read(forward_length - across[i][0], 30));
    reads.push_back(text_read(forward_length - 30, 30));
    reads.push_back(text_read(forward_length, 30));
    batch = directed_batch(JOB_LOCATE, reads);
    kn_model_batch_params(batch, 20, 16);
    count_positions(batch, boundary_contig, boundary_strand, at_edge, filling);
    $display("cover: %0d contig starts, BOUNDARY %0d at a contig start and %0d at the %s %0d",
             picked, boundary_contig, boundary_strand, "strand end, seeds at a contig edge",
             at_edge);
    if (boundary_contig == 0 || boundary_strand == 0 || at_edge == 0)
      fail("no BOUNDARY seed at a contig start or at the strand end, or none at a contig edge");
    post(id, 0, batch, 20, 16);
    wait_batches();
  endtask

  // Contigs of every length, one-base ones included, and the first and last contig
  task automatic test_locate_contigs();
    string reads[$];
    longint forward_length;
    chandle batch;
    bit lengths_seen[longint];
    int boundary_contig;
    int boundary_strand;
    int at_edge;
    int filling;
    int shortest;
    int id;
    start_engine(1);
    forward_length = kn_model_genome_length(index);
    for (int c = 0; c < contig_count_reg; c++) begin
      longint start = contig_table[c];
      longint length = contig_end(c) - start;
      if (length > 160 && c != 0 && c != contig_count_reg - 1) continue;
      lengths_seen[length] = 1;
      if (start >= 10 && start + length + 10 <= forward_length && length <= 300)
        reads.push_back(text_read(start - 10, int'(length) + 20));
      if (length >= 12) begin
        string bases = text_read(start, length > 320 ? 320 : int'(length));
        reads.push_back(bases);
        if (c % 3 == 0) reads.push_back(complement_string(bases));
      end
      if (length >= 40 && c == contig_count_reg - 1)
        reads.push_back(text_read(forward_length - 40, 40));
    end
    shortest = 0;
    while (lengths_seen.exists(shortest + 1)) shortest++;
    batch = directed_batch(JOB_LOCATE, reads);
    kn_model_batch_params(batch, 12, 4);
    count_positions(batch, boundary_contig, boundary_strand, at_edge, filling);
    $display("cover: %0d contigs, every length from 1 to %0d, %0d reads, %0d seeds filling %s",
             contig_count_reg, shortest, reads.size(), filling,
             $sformatf("a contig, %0d BOUNDARY", boundary_contig));
    if (shortest < 12 || filling == 0 || boundary_contig == 0)
      fail("contig lengths from 1 up, a seed filling a contig or a BOUNDARY seed missing");
    post(id, 0, batch, 12, 4);
    wait_batches();
  endtask

  // Walks that end on a sample straddling two lines, one ending a 4 KB page and one across it
  task automatic test_locate_sample_edge();
    string reads[$];
    longint wanted[longint];
    longint rows[$];
    longint last_row;
    longint forward_length;
    chandle batch;
    int kinds[3] = '{0, 0, 0};
    int found[3] = '{0, 0, 0};
    int id;
    start_engine(1);
    forward_length = kn_model_genome_length(index);
    last_row = idx_c[4];
    for (longint j = 1; (j << sample_shift) <= last_row; j++) begin
      longint address = idx_sample_base + 5 * j;
      int kind = -1;
      if (address % 4096 == 4091) kind = 1;
      else if (address % 4096 > 4091) kind = 2;
      else if (address % 64 > 59 && kinds[0] < 6 && $urandom_range(40) == 0) kind = 0;
      if (kind < 0) continue;
      begin
        longint row = j << sample_shift;
        longint p = kn_model_sa(index, row);
        int length = 32;
        if (p + length > 2 * forward_length) length = int'(2 * forward_length - p);
        if (length < 20) continue;
        reads.push_back(text_read(p, length));
        wanted[row] = kind;
        kinds[kind]++;
      end
    end
    batch = directed_batch(JOB_LOCATE, reads);
    kn_model_batch_params(batch, 20, 200);
    model_rows(batch, 200, rows);
    foreach (rows[i]) if (wanted.exists(rows[i])) found[wanted[rows[i]]]++;
    $display("cover: walks ending on a sample across a line %0d, ending a 4 KB page %0d, %s %0d",
             found[0], found[1], "across a 4 KB page", found[2]);
    $display("cover: samples at 0x%010h, buckets at 0x%010h", idx_sample_base, idx_bucket_base);
    if (found[0] == 0 || found[1] == 0 || found[2] == 0) begin
      fail("no walk ends on a sample across a line, at the end of a page or across a page");
      if (reads.size() == 0) return;
    end
    post(id, 0, batch, 20, 200);
    wait_batches();
  endtask

  // A full contig table, then fewer contigs over its stale entries, then one contig
  task automatic test_locate_contig_reload();
    longint saved[$];
    longint starts[$];
    longint forward_length;
    longint spacing;
    int id;
    int limit;
    start_engine(1);
    forward_length = kn_model_genome_length(index);
    limit = CONTIGS;
    for (int c = 0; c < contig_count_reg; c++) saved.push_back(contig_table[c]);

    // One-base contigs over the first 16,000 positions, then wider ones to the end
    spacing = (forward_length - 16000) / (limit - 16000);
    if (spacing < 1) begin
      fail($sformatf("a genome of %0d bases is too short for the full table", forward_length));
      return;
    end
    for (int c = 0; c < limit; c++) starts.push_back(c < 16000 ? c : 16000 + (c - 16000) * spacing);
    load_contigs(starts, limit);
    post(id, 0, kn_model_batch_make(index, JOB_LOCATE, 10, $urandom, 0), 19, 16);
    wait_batches();
    $display("cover: full table of %0d contigs, last start %0d", limit, starts[limit-1]);
    wait_idle();

    // The genome's own contigs; the entries above them still hold the full table
    load_contigs(saved, saved.size());
    post(id, 0, kn_model_batch_make(index, JOB_LOCATE, 10, $urandom, 0), 19, 16);
    wait_batches();
    wait_idle();

    // One contig
    starts.delete();
    starts.push_back(0);
    load_contigs(starts, 1);
    post(id, 0, kn_model_batch_make(index, JOB_LOCATE, 10, $urandom, 0), 19, 16);
    wait_batches();
  endtask

  // Caps 1 and 1,023, and a cap equal to the size of one SMEM
  task automatic test_locate_caps();
    string reads[$];
    longint sizes[$];
    chandle batch;
    int capped = 0;
    int spread = 0;
    longint exact;
    int short_lengths[3] = '{1, 3, 4};
    chandle single;
    string four[$];
    int id;
    start_engine(2);
    post(id, 0, kn_model_batch_make(index, JOB_LOCATE, 16, $urandom, READS_REPEATS), 19, 1);

    // Very short reads: one SMEM each, occurring hundreds to thousands of times
    foreach (short_lengths[i]) reads.push_back(text_read($urandom_range(30000), short_lengths[i]));
    reads.push_back(random_genome_read(60));
    batch = directed_batch(JOB_LOCATE, reads);
    kn_model_batch_params(batch, 1, 1023);
    model_sizes(batch, sizes);
    foreach (sizes[i]) begin
      if (sizes[i] > 1023) capped++;
      if (sizes[i] >= 2046) spread++;
    end
    $display("cover: cap 1023 with %0d SMEMs capped, %0d of them at a row step above 1", capped,
             spread);
    if (capped == 0 || spread == 0) fail("no SMEM above the cap of 1023");
    post(id, 1, batch, 1, 1023);
    wait_batches();

    // The 4-base read again with the cap equal to the size of its SMEM
    exact = 0;
    for (int j = 0; j < kn_model_expect_record_count(batch, 2); j++) begin
      bit [255:0] record;
      kn_model_expect_record(batch, 2, j, record);
      if (record[8*'h0F+:8] == 1) begin
        exact = field(record, 10, 5);
        break;
      end
    end
    $display("cover: cap equal to an SMEM size of %0d", exact);
    if (exact < 2 || exact > 1023) begin
      fail("the 4-base read has no SMEM size usable as a cap");
      return;
    end
    four.push_back(reads[2]);
    single = directed_batch(JOB_LOCATE, four);
    post(id, 0, single, 1, int'(exact));
    wait_batches();
  endtask

  // Ring 1 aborted while many locate epochs are open on three rings
  task automatic test_locate_abort();
    int id;
    int ring_ids[$];
    int large_batch;
    int open_at_abort;
    int aborted_batches;
    int mixed_batches;
    int aborted_reads;
    longint dropped_before;
    start_engine(3, 6, 6);
    for (int b = 0; b < 10; b++)
      for (int q = 0; q < 3; q++) begin
        if (q == 1 && b == 3) begin
          post(id, q, kn_model_batch_make(index, JOB_LOCATE, 48, $urandom, READS_REPEATS), 19,
               100);
          large_batch = id;
        end else if (q == 2 && b % 3 == 0) begin
          post(id, q, kn_model_batch_make(index, JOB_COUNT, $urandom_range(8, 1), $urandom, 0));
        end else begin
          post(id, q, kn_model_batch_make(index, JOB_LOCATE, $urandom_range(8, 1), $urandom, 0),
               19, 30);
        end
        if (q == 1) ring_ids.push_back(id);
      end
    wait_summaries(large_batch, 12);
    dropped_before = cover_pos_dropped;
    ring_abort(1, open_at_abort);
    wait_abort_done(1);
    check_aborted_ring(1);
    check_abort_order(ring_ids, aborted_batches, mixed_batches, aborted_reads);
    $display("cover: ring 1 completed %0d batches ABORTED, %0d of them mixed, %0d reads %s %0d",
             aborted_batches, mixed_batches, aborted_reads, "ABORTED, positions dropped",
             cover_pos_dropped - dropped_before);
    if (aborted_batches == 0 || !b_done[large_batch] || b_status[large_batch] != ST_ABORTED)
      fail("the abort did not reach the large locate batch");
    check_ring_stopped(1);
    wait_batches();
    check_ring_clean(0);
    check_ring_clean(2);

    // Ring 1 locates again after CLEAR
    ring_recover(1);
    post(id, 1, kn_model_batch_make(index, JOB_LOCATE, 16, $urandom, READS_REPEATS), 19, 50);
    wait_batches();
    check_ring_clean(1);
    wait_idle();
  endtask

  // A bucket line that the search of some but not all reads of a batch reads
  function automatic longint search_line(chandle batch, int min_len);
    longint lines = (idx_c[4] >> 7) + 1;
    for (int attempt = 0; attempt < 60; attempt++) begin
      longint line = idx_bucket_base + 64 * longint'($urandom_range(32'(lines - 1)));
      int hits = 0;
      if (dram_error_line.exists(line)) continue;
      dram_error_line[line] = 1;
      for (int read = 0; read < kn_model_batch_read_count(batch); read++) begin
        int smems;
        int steps;
        if (smem_path_fails(batch, read, min_len, smems, steps) == 1) hits++;
      end
      dram_error_line.delete(line);
      if (hits >= 1 && hits <= kn_model_batch_read_count(batch) / 2) return line;
    end
    return -1;
  endfunction

  // The bucket line of an LF step in the walk of a position of the batch
  function automatic longint walk_line(chandle batch, int cap, int position, int step);
    longint rows[$];
    model_rows(batch, cap, rows);
    for (int i = position; i < rows.size(); i++) begin
      longint row = rows[i];
      longint mask = (longint'(1) << sample_shift) - 1;
      for (int t = 0; t < 1000; t++) begin
        if ((row & mask) == 0 || row == idx_primary) break;
        if (t == step) return idx_bucket_base + 64 * (row >> 7);
        row = kn_model_lf(index, row);
      end
    end
    return -1;
  endfunction

  // SLVERR on bucket lines of searches and walks, a sample line and a 12-mer line while four
  // rings run locate batches
  task automatic test_locate_dram_error();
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
    lines.push_back(walk_line(large_batches[0], 30, 5, 2));
    lines.push_back(walk_line(large_batches[2], 30, 11, 4));
    lines.push_back(search_line(large_batches[3], 19));
    lines.push_back(search_line(large_batches[1], 19));
    begin
      longint rows[$];
      model_rows(large_batches[1], 30, rows);
      foreach (rows[i]) begin
        int steps;
        bit at_primary;
        longint sample_address;
        walk_of(rows[i], steps, at_primary, sample_address);
        if (sample_address >= 0 && i >= 3) begin
          lines.push_back(sample_address & ~longint'(63));
          break;
        end
      end
    end
    for (int read = 0; read < 24; read++) begin
      longint value = 0;
      if (kn_model_batch_length(large_batches[0], read) < 12) continue;
      for (int i = 0; i < 12; i++)
        value = (value << 2) | base_code(kn_model_batch_byte(large_batches[0], read, i));
      lines.push_back((idx_kmer_base + 16 * value) & ~longint'(63));
      break;
    end
    foreach (lines[i]) begin
      if (lines[i] < 0) begin
        fail($sformatf("no line found for failing line %0d", i));
        return;
      end
      dram_error_line[lines[i]] = 1;
    end

    // Small batches around the large ones, so that many epochs are open on every ring
    for (int b = 0; b < 6; b++)
      for (int q = 0; q < 4; q++) begin
        if (b == 2) post(id, q, large_batches[q], 19, 30);
        else post(id, q, kn_model_batch_make(index, JOB_LOCATE, $urandom_range(8, 1), $urandom, 0),
                  19, 30);
        b_partial_ok[id] = 1;
        ring_ids[q].push_back(id);
      end
    wait_batches();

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
    $display("cover: MEM_ERROR reads %0d, MEM_ERROR positions %0d, %0d DRAM error responses",
             read_hits, position_hits, dram_error_reads);
    if (read_hits == 0 || position_hits == 0)
      fail("no locate read or no walk reached a failing line");
    wait_idle();

    // The large batches again without errors
    dram_error_line.delete();
    for (int q = 0; q < 4; q++) post(id, q, large_batches[q], 19, 30);
    wait_batches();
    wait_idle();
  endtask

  // Reset while walks read samples, with a register access in the first cycle after it
  task automatic test_locate_reset();
    int id;
    longint reads_before;
    start_engine(2);
    dram_watch_low = idx_sample_base;
    dram_watch_high = idx_sample_base + 5 * ((idx_c[4] >> sample_shift) + 1) + 64;
    for (int q = 0; q < 2; q++)
      for (int b = 0; b < 2; b++)
        post(id, q, kn_model_batch_make(index, JOB_LOCATE, 24, $urandom, READS_REPEATS), 19, 60);
    reads_before = dram_watch_reads;
    waiting = 1;
    progress_cycle = cycle;
    while (dram_watch_reads < reads_before + 40) @(posedge clk);
    waiting = 0;
    repeat ($urandom_range(50)) @(posedge clk);
    $display("cover: reset at cycle %0d after %0d sample reads", cycle,
             dram_watch_reads - reads_before);
    reset_engine(8, 1);

    if (irq !== 1'b0) fail("irq high after reset");
    axil.read_check(`KN_REG_IRQ_STATUS, 0);
    for (int q = 0; q < 2; q++) begin
      axil.read_check(ring_reg(q, `KN_RREG_PROD), 0, 32'hffff);
      axil.read_check(ring_reg(q, `KN_RREG_CONS), 0, 32'hffff);
      axil.read_check(ring_reg(q, `KN_RREG_CPL_PROD), 0, 32'hffff);
      axil.read_check(ring_reg(q, `KN_RREG_CONTROL), 0, 3);
      axil.read_check(ring_reg(q, `KN_RREG_STATUS), 0, 32'h0000_ff07);
    end
    wait_idle();

    // Locate again on the same index
    axil.write(`KN_REG_IRQ_ENABLE, 32'hffff_ffff);
    program_index(index);
    for (int q = 0; q < 2; q++) ring_setup(q);
    post(id, 0, kn_model_batch_make(index, JOB_LOCATE, 24, $urandom, READS_REPEATS), 19, 60);
    post(id, 1, kn_model_batch_make(index, JOB_LOCATE, 16, $urandom, 0), 19, 20);
    wait_batches();
  endtask

  // Random locate batches on four rings with host backpressure, DRAM reordering and, with
  // +errors, SLVERR on a few bucket lines, a sample line and a 12-mer line. Caps above
  // +cap_max are not drawn, because at small sizes four walk slots per cluster make a
  // large cap slow.
  task automatic test_locate_random();
    int id;
    int rounds;
    int caps[6] = '{1, 3, 16, 60, 250, 1023};
    int options[4] = '{0, READS_REPEATS, READS_EXACT, READS_NO_N};
    int ring_errors[4] = '{0, 0, 0, 0};
    int ring_used[4] = '{0, 0, 0, 0};
    bit errors;
    int cap_max;
    int cap_choices;
    rounds = 3;
    cap_max = 1023;
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("cap_max=%d", cap_max));
    cap_choices = 0;
    foreach (caps[i]) if (caps[i] <= cap_max) cap_choices = i + 1;
    errors = $test$plusargs("errors");
    start_engine(4);
    host.awready_pct = 50;
    host.wready_pct = 40;
    host.bvalid_pct = 60;
    host.response_delay_max = 60;
    dram_arready_pct = 60;
    dram_rvalid_pct = 60;
    if (errors) begin
      longint lines = (idx_c[4] >> 7) + 1;
      longint samples = (idx_c[4] >> sample_shift) + 1;
      for (int i = 0; i < 2; i++)
        dram_error_line[idx_bucket_base + 64 * longint'($urandom_range(32'(lines - 1)))] = 1;
      dram_error_line[(idx_sample_base + 5 * longint'($urandom_range(32'(samples - 1)))) &
                      ~longint'(63)] = 1;
      dram_error_line[(idx_kmer_base + 16 * longint'($urandom_range(32'hff_ffff))) &
                      ~longint'(63)] = 1;
    end
    for (int round = 0; round < rounds; round++) begin
      int ids[$];
      for (int b = 0; b < 6; b++) begin
        int q = $urandom_range(3);
        int min_len = $urandom_range(30, 12);
        int cap = caps[$urandom_range(cap_choices - 1)];
        int count = (cap >= 250) ? $urandom_range(4, 1) : $urandom_range(16, 1);
        post(id, q, kn_model_batch_make(index, JOB_LOCATE, count, $urandom,
                                        options[$urandom_range(3)]), min_len, cap);
        b_partial_ok[id] = errors;
        ring_used[q] = 1;
        ids.push_back(id);
      end
      wait_batches();
      foreach (ids[i]) begin
        int count;
        count_statuses(ids[i], ST_MEM_ERROR, count);
        ring_errors[b_ring[ids[i]]] += count + b_pos_errors[ids[i]];
      end
    end
    for (int q = 0; q < 4; q++) begin
      if (ring_errors[q] > 0) check_ring_error(q, ST_MEM_ERROR);
      else check_ring_clean(q);
    end
    $display("cover: MEM_ERROR reads and positions per ring %0d %0d %0d %0d, %0d DRAM errors",
             ring_errors[0], ring_errors[1], ring_errors[2], ring_errors[3], dram_error_reads);
    if (errors && dram_error_reads == 0) fail("no DRAM error response was given");
    wait_idle();
  endtask

  // Locate test names; handled is 0 for a name that is not one of them
  task automatic run_locate_test(string name, output bit handled);
    handled = 1;
    case (name)
      "locate": test_locate();
      "locate_cap": test_locate_cap();
      "locate_overflow": test_locate_overflow();
      "locate_err_sample": test_locate_err_sample();
      "locate_sentinel": test_locate_sentinel();
      "locate_shift": test_locate_shift();
      "locate_palindrome": test_locate_palindrome();
      "locate_boundary": test_locate_boundary();
      "locate_contigs": test_locate_contigs();
      "locate_sample_edge": test_locate_sample_edge();
      "locate_contig_reload": test_locate_contig_reload();
      "locate_caps": test_locate_caps();
      "locate_abort": test_locate_abort();
      "locate_dram_error": test_locate_dram_error();
      "locate_reset": test_locate_reset();
      "locate_random": test_locate_random();
      default: handled = 0;
    endcase
  endtask

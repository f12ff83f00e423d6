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
    int batches_per_ring = 6;
    void'($value$plusargs("load_batches=%d", batches_per_ring));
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
    for (int b = 0; b < batches_per_ring; b++)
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
    int reseed_len = 0;
    int reseed_width = 0;
    rounds = 3;
    cap_max = 1023;
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("cap_max=%d", cap_max));
    void'($value$plusargs("reseed_len=%d", reseed_len));
    void'($value$plusargs("reseed_width=%d", reseed_width));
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
                                        options[$urandom_range(3)]), min_len, cap, -1,
             reseed_len, reseed_width);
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
    if (reseed_len != 0) check_reseed_seen();
    wait_idle();
  endtask

  // Locate-path stress: walks that share lines and ports, full walk engines, bursty returns

  // Port of the bucket line of a row: the XOR fold of the line address in 2-bit groups
  function automatic int row_port(longint row);
    longint line = (idx_bucket_base >> 6) + (row >> 7);
    int port = 0;
    for (int g = 0; g < 17; g++) port ^= int'((line >> (2 * g)) & 3);
    return port;
  endfunction

  // Interval of a whole pattern, found as a count job finds it
  function automatic void pattern_interval(string bases, output longint k, output longint l,
                                           output longint s);
    int length = bases.len();
    int codes[320];
    int start;
    bit [119:0] interval;
    k = 0;
    l = 0;
    s = 0;
    if (length < 1 || length > 320) return;
    for (int i = 0; i < length; i++) begin
      codes[i] = base_code(bases[i]);
      if (codes[i] < 0) return;
    end
    if (length >= 12) begin
      longint value = 0;
      bit [511:0] line;
      for (int i = length - 12; i < length; i++) value = (value << 2) | codes[i];
      kn_model_dram_line(index, (idx_kmer_base + 16 * value) & ~longint'(63), line);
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
      kn_model_extend(index, k, l, s, codes[i], 1, interval);
      k = interval[39:0];
      l = interval[79:40];
      s = interval[119:80];
    end
  endfunction

  // Distinct forward-strand seeds of a given length that occur at least min_size times. The
  // 12-mer at the seed's start is a cheap first filter, since it occurs at least as often.
  function automatic void repeat_seeds(int length, longint min_size, int limit,
                                       ref string seeds[$], ref longint sizes[$]);
    bit seen[longint];
    longint total = kn_model_genome_length(index);
    seeds.delete();
    sizes.delete();
    for (longint p = 0; p + length <= total && seeds.size() < limit; p++) begin
      string bases = genome_read(p, length);
      longint value = 0;
      longint k;
      longint l;
      longint s;
      bit [511:0] line;
      if (bases.len() != length) continue;
      for (int i = 0; i < 12; i++) value = (value << 2) | base_code(bases[i]);
      kn_model_dram_line(index, (idx_kmer_base + 16 * value) & ~longint'(63), line);
      if (line[128*(value%4)+80+:40] < min_size) continue;
      pattern_interval(bases, k, l, s);
      if (s < min_size || seen.exists(k)) continue;
      seen[k] = 1;
      seeds.push_back(bases);
      sizes.push_back(s);
    end
  endfunction

  // Rows an SMEM of interval (k, s) is located at under a cap
  function automatic void capped_rows(longint k, longint s, int cap, ref longint rows[$]);
    longint stride = (s > cap) ? s / cap : 1;
    rows.delete();
    for (longint j = 0; j < ((s < cap) ? s : cap); j++) rows.push_back(k + j * stride);
  endfunction

  // The walks of a set of rows taken in step, one LF lookup each a step: lookups per port,
  // steps at which every live walk reads a line of one port (and their lookups by that port),
  // and steps at which two or more walks read one line (the most on one line is kept)
  typedef struct {
    longint lookups;
    longint port_lookups[4];
    longint one_port_lookups[4];
    int one_port_steps;
    int shared_steps;
    int most_on_line;
    int steps;
  } walk_spread_t;

  function automatic walk_spread_t walk_spread(ref longint rows[$]);
    walk_spread_t spread;
    longint mask = (longint'(1) << sample_shift) - 1;
    longint live[$];
    spread = '{default: 0};
    live = rows;
    while (live.size() > 0 && spread.steps < 100000) begin
      longint next[$];
      int on_line[longint];
      bit ports[int];
      int lookups = 0;
      foreach (live[i]) begin
        longint row = live[i];
        if ((row & mask) == 0 || row == idx_primary) continue;
        lookups++;
        spread.port_lookups[row_port(row)]++;
        ports[row_port(row)] = 1;
        on_line[row>>7] = on_line.exists(row >> 7) ? on_line[row>>7] + 1 : 1;
        next.push_back(kn_model_lf(index, row));
      end
      spread.lookups += lookups;
      if (lookups >= 2 && ports.num() == 1) begin
        int only;
        void'(ports.first(only));
        spread.one_port_steps++;
        spread.one_port_lookups[only] += lookups;
      end
      foreach (on_line[line]) begin
        if (on_line[line] > spread.most_on_line) spread.most_on_line = on_line[line];
        if (on_line[line] >= 2) begin
          spread.shared_steps++;
          break;
        end
      end
      if (lookups > 0) spread.steps++;
      live = next;
    end
    return spread;
  endfunction

  function automatic real lean(walk_spread_t spread, int port);
    return (spread.lookups > 0) ? real'(spread.port_lookups[port]) / real'(spread.lookups) : 0.0;
  endfunction

  function automatic int busiest_port(walk_spread_t spread);
    int best = 0;
    for (int p = 1; p < 4; p++) if (spread.port_lookups[p] > spread.port_lookups[best]) best = p;
    return best;
  endfunction

  // Record slots of a batch written so far
  function automatic longint records_written_now(int id);
    longint stream = b_res_addr[id] + align32(16 * b_count[id]);
    longint total = kn_model_expect_total_records(b_handle[id]);
    longint written = 0;
    for (longint i = 0; i < total; i++)
      if (host.peek_written(stream + 32 * i) == 32'hffff_ffff) written++;
    return written;
  endfunction

  // Service completions until the given batches are done, noting the cycle each completed
  task automatic wait_timed(ref int ids[$], ref longint done_cycle[int], input longint limit);
    longint deadline = cycle + limit;
    waiting = 1;
    progress_cycle = cycle;
    forever begin
      bit open_left = 0;
      service_completions();
      foreach (ids[i]) begin
        if (b_done[ids[i]] && !done_cycle.exists(ids[i])) done_cycle[ids[i]] = cycle;
        if (!b_done[ids[i]]) open_left = 1;
      end
      if (!open_left) break;
      if (cycle > deadline) begin
        fail($sformatf("batches still open after %0d cycles", limit));
        finish_test();
      end
      repeat (poll_gap) @(posedge clk);
    end
    waiting = 0;
  endtask

  // L1 case of the design review: many walks of repeat seeds whose lines fold to one port,
  // with 8 IDs a port and two MSHRs a cluster, so that direct walk reads fill that port's
  // queues while fills for other lookups come back on the same port. A cap of 32 lets four
  // SMEMs walk at once in a cluster of 128 walk slots, which gave the most direct reads.
  task automatic test_locate_one_port();
    string seeds[$];
    longint sizes[$];
    int cap = 32;
    walk_spread_t spreads[$];
    int picked[$];
    int port;
    int id;
    longint reads_before[4];
    longint counters[8];
    start_engine(4);
    repeat_seeds(20, 16, 400, seeds, sizes);
    if (seeds.size() == 0) begin
      fail("no 20-base seed occurs 16 times or more");
      return;
    end
    foreach (seeds[i]) begin
      longint k;
      longint l;
      longint s;
      longint rows[$];
      walk_spread_t spread;
      pattern_interval(seeds[i], k, l, s);
      capped_rows(k, s, cap, rows);
      spread = walk_spread(rows);
      spreads.push_back(spread);
      if (verbose)
        $display("seed %0d s %0d: lookups %0d %0d %0d %0d, at one-port steps %0d %0d %0d %0d",
                 i, s, spread.port_lookups[0], spread.port_lookups[1], spread.port_lookups[2],
                 spread.port_lookups[3], spread.one_port_lookups[0], spread.one_port_lookups[1],
                 spread.one_port_lookups[2], spread.one_port_lookups[3]);
    end

    // The port that one seed leans on most, then the eight seeds that lean most on that port.
    // Seeds of different families walk different lines, so that a bank's MSHRs run out and
    // walks go direct.
    begin
      int best = 0;
      foreach (spreads[i])
        if (lean(spreads[i], busiest_port(spreads[i])) > lean(spreads[best], busiest_port(spreads[best])))
          best = i;
      port = busiest_port(spreads[best]);
    end
    while (picked.size() < 8) begin
      int next = -1;
      foreach (seeds[i])
        if (!(i inside {picked}) && (next < 0 || lean(spreads[i], port) > lean(spreads[next], port)))
          next = i;
      if (next < 0) break;
      picked.push_back(next);
    end
    foreach (picked[i]) begin
      walk_spread_t spread = spreads[picked[i]];
      $display("cover: seed %0d s = %0d, %0d of %0d LF lookups on port %0d, %0d of them at %0d steps where every live walk is on it, at most %0d walks on one line",
               i, sizes[picked[i]], spread.port_lookups[port], spread.lookups, port,
               spread.one_port_lookups[port], spread.one_port_steps, spread.most_on_line);
    end
    $display("cover: %0d seeds of 16 or more occurrences, the picked ones lean on port %0d",
             seeds.size(), port);
    if (lean(spreads[picked[0]], port) < 0.75 || spreads[picked[0]].one_port_lookups[port] == 0)
      fail("no repeat seed has three quarters of its walks' lookups on one port");

    // Every picked seed once in each batch, a batch a ring. The second round gates the DRAM
    // returns into bursts, so that RREADY can fall while the port queues hold direct reads.
    for (int round = 0; round < 2; round++) begin
      if (round == 1) begin
        dram_r_gate_period = 1000;
        dram_r_gate_open = 200;
      end
      axil.write(`KN_REG_CONTROL, 1);
      foreach (reads_before[p]) reads_before[p] = dram_reads[p];
      foreach (dram_rready_low[p]) dram_rready_low[p] = 0;
      for (int q = 0; q < 4; q++) begin
        string reads[$];
        foreach (picked[i]) reads.push_back(seeds[picked[i]]);
        post(id, q, directed_batch(JOB_LOCATE, reads), 19, cap);
      end
      wait_batches();
      wait_idle();
      read_counters(counters);
      $display("cover: round %0d, DRAM reads per port %0d %0d %0d %0d, %0d direct reads, %0d lookups, %0d hits",
               round, dram_reads[0] - reads_before[0], dram_reads[1] - reads_before[1],
               dram_reads[2] - reads_before[2], dram_reads[3] - reads_before[3], counters[6],
               counters[3], counters[4]);
      $display("cover: round %0d, RREADY low per port %0d %0d %0d %0d", round,
               dram_rready_low[0], dram_rready_low[1], dram_rready_low[2], dram_rready_low[3]);
      if (counters[6] == 0) fail("no direct read: the MSHRs never ran out");
    end
    dram_r_gate_period = 0;
  endtask

  // L3 case: seeds of s >= 128 located at every row, so walks of adjacent rows read one
  // bucket line in the same step on both walk lanes
  task automatic test_locate_meet();
    string seeds[$];
    longint sizes[$];
    string reads[$];
    int shared = 0;
    int most = 0;
    int id;
    start_engine(2);
    repeat_seeds(20, 128, 4, seeds, sizes);
    if (seeds.size() == 0) begin
      fail("no 20-base seed occurs 128 times or more");
      return;
    end
    foreach (seeds[i]) begin
      longint k;
      longint l;
      longint s;
      longint rows[$];
      walk_spread_t spread;
      pattern_interval(seeds[i], k, l, s);
      capped_rows(k, s, 1023, rows);
      spread = walk_spread(rows);
      shared += spread.shared_steps;
      if (spread.most_on_line > most) most = spread.most_on_line;
      reads.push_back(seeds[i]);
    end
    $display("cover: %0d seeds of s %0d to %0d, %0d walk steps with two or more walks on one line, at most %0d on one line",
             seeds.size(), sizes.min()[0], sizes.max()[0], shared, most);
    if (shared == 0 || most < 2) fail("no step with two walks on one bucket line");

    // The seeds once on each ring, so that two SMEMs also walk the same rows
    post(id, 0, directed_batch(JOB_LOCATE, reads), 19, 1023);
    post(id, 1, directed_batch(JOB_LOCATE, reads), 19, 1023);
    wait_batches();
    wait_idle();
  endtask

  // L4 case: a burst of large SMEMs fills the walk slots of the clusters that take it, then
  // more locate work is handed out while those walks run
  task automatic test_locate_walks_full();
    string seeds[$];
    longint sizes[$];
    string burst[$];
    int ids[$];
    longint done_cycle[int];
    longint post_cycle[int];
    int burst_id;
    longint burst_total;
    longint burst_open;
    int id;
    start_engine(3);
    repeat_seeds(20, 128, 2, seeds, sizes);
    if (seeds.size() == 0) begin
      fail("no 20-base seed occurs 128 times or more");
      return;
    end
    foreach (seeds[i]) burst.push_back(seeds[i]);
    post(burst_id, 0, directed_batch(JOB_LOCATE, burst), 19, 64);
    post_cycle[burst_id] = cycle;
    ids.push_back(burst_id);
    wait_summaries(burst_id, burst.size());
    burst_total = kn_model_expect_total_records(b_handle[burst_id]);
    burst_open = burst_total - records_written_now(burst_id);

    // More work on two rings while the burst's walks hold their slots
    for (int q = 1; q < 3; q++) begin
      chandle batch = kn_model_batch_make(index, JOB_LOCATE, 12, $urandom, READS_NO_N);
      lengthen_short_reads(batch, 19);
      post(id, q, batch, 19, 6);
      post_cycle[id] = cycle;
      ids.push_back(id);
    end
    $display("cover: burst of %0d SMEMs (s %0d to %0d, cap 64), %0d of its %0d record slots unwritten when the later work was posted",
             burst.size(), sizes.min()[0], sizes.max()[0], burst_open, burst_total);
    if (burst_open < 32) fail("the burst's walks ended before the later work was handed out");
    wait_timed(ids, done_cycle, max_cycles);
    foreach (ids[i])
      $display("cover: batch %0d on ring %0d completed %0d cycles after its doorbell%s", ids[i],
               b_ring[ids[i]], done_cycle[ids[i]] - post_cycle[ids[i]],
               (i > 0 && done_cycle[ids[i]] < done_cycle[burst_id]) ? ", before the burst" : "");
    wait_idle();
  endtask

  // Returns converging on one cluster: the DRAM models hold R and then release every port at
  // once, while one read's walks spread over many lines. The engine must drop RREADY at
  // some point (its fill queues full), and every position must still be right.
  task automatic test_locate_rready();
    string reads[$];
    longint low_total;
    longint k;
    longint l;
    longint s;
    int id;
    start_engine(1);
    dram_r_gate_period = 1000;
    dram_r_gate_open = 200;
    dram_rvalid_pct = 100;
    dram_arready_pct = 100;
    foreach (dram_rready_low[p]) dram_rready_low[p] = 0;

    // One short read, so one context finds the SMEM and one cluster walks all its rows
    for (int attempt = 0; attempt < 50 && s < 2 * WALKS; attempt++) begin
      reads.delete();
      reads.push_back(random_genome_read(4));
      pattern_interval(reads[0], k, l, s);
    end
    $display("cover: single read %s, s = %0d, cap %0d", reads[0], s, WALKS);
    if (s < WALKS) fail("no 4-base read occurs often enough to fill the walk slots");
    post(id, 0, directed_batch(JOB_LOCATE, reads), 4, WALKS);
    wait_batches();

    // Four of them, one cluster each at most
    for (int i = 0; i < 3; i++) reads.push_back(random_genome_read(4));
    post(id, 0, directed_batch(JOB_LOCATE, reads), 4, WALKS);
    wait_batches();

    low_total = 0;
    foreach (dram_rready_low[p]) low_total += dram_rready_low[p];
    $display("cover: DRAM RREADY low with RVALID per port %0d %0d %0d %0d, %0d cycles in all",
             dram_rready_low[0], dram_rready_low[1], dram_rready_low[2], dram_rready_low[3],
             low_total);
    if (low_total == 0) fail("the engine never held DRAM RREADY low");
    dram_r_gate_period = 0;
    wait_idle();
  endtask

  // The first half of locate_rready alone: one read's walks in one cluster, with the DRAM
  // returns gated into bursts. It is the coverage run's test of dram_rready_low.
  task automatic test_locate_rready_one();
    string reads[$];
    longint low_total;
    longint k;
    longint l;
    longint s;
    int id;
    start_engine(1);
    dram_r_gate_period = 1000;
    dram_r_gate_open = 200;
    dram_rvalid_pct = 100;
    dram_arready_pct = 100;
    foreach (dram_rready_low[p]) dram_rready_low[p] = 0;

    for (int attempt = 0; attempt < 50 && s < 2 * WALKS; attempt++) begin
      reads.delete();
      reads.push_back(random_genome_read(4));
      pattern_interval(reads[0], k, l, s);
    end
    $display("cover: single read %s, s = %0d, cap %0d", reads[0], s, WALKS);
    if (s < WALKS) fail("no 4-base read occurs often enough to fill the walk slots");
    post(id, 0, directed_batch(JOB_LOCATE, reads), 4, WALKS);
    wait_batches();

    low_total = 0;
    foreach (dram_rready_low[p]) low_total += dram_rready_low[p];
    $display("cover: DRAM RREADY low with RVALID per port %0d %0d %0d %0d, %0d cycles in all",
             dram_rready_low[0], dram_rready_low[1], dram_rready_low[2], dram_rready_low[3],
             low_total);
    if (low_total == 0) fail("the engine never held DRAM RREADY low");
    dram_r_gate_period = 0;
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
      "locate_one_port": test_locate_one_port();
      "locate_meet": test_locate_meet();
      "locate_walks_full": test_locate_walks_full();
      "locate_rready": test_locate_rready();
      "locate_rready_one": test_locate_rready_one();
      default: handled = 0;
    endcase
  endtask

// Directed top-level tests of re-seeding (included in tb)

  // Model calls under names of our own, so that the same imports elsewhere cannot clash
  import "DPI-C" kn_model_batch_reseed =
      function void reseed_model_set(chandle batch, int reseed_len, int reseed_width);
  import "DPI-C" kn_model_expect_reseeds =
      function int reseed_model_count(chandle batch, int read);
  import "DPI-C" kn_model_expect_reseed_overflow =
      function int reseed_model_overflow(chandle batch, int read);
  import "DPI-C" kn_model_genome_write =
      function int reseed_genome_write(chandle index, longint position, string bases);
  import "DPI-C" kn_model_index_rebuild = function int reseed_index_rebuild(chandle index);

  localparam int RESEED_MIN_LEN = 19;
  localparam int RESEED_LEN = 28;
  localparam int RESEED_WIDTH = 10;

  // Text of the index, both strands, as base codes
  byte reseed_text[];

  // Bases planted in the genome: forward position, bases as the text reads them, and
  // their text position
  longint plant_from[$];
  string plant_bases[$];
  longint plant_text[$];
  bit plant_failed;

  // Record fields

  function automatic int record_start(bit [255:0] record);
    return int'(field(record, 'h12, 2));
  endfunction

  function automatic int record_end(bit [255:0] record);
    return int'(field(record, 'h14, 2));
  endfunction

  function automatic longint record_size(bit [255:0] record);
    return field(record, 10, 5);
  endfunction

  function automatic bit record_reseed(bit [255:0] record);
    return record[8*'h18+`KN_SREC_FLAG_RESEED];
  endfunction

  function automatic string record_text(bit [255:0] record);
    string text = $sformatf("[%0d,%0d) size %0d", record_start(record), record_end(record),
                            record_size(record));
    if (record_reseed(record)) text = {text, " RESEED"};
    return text;
  endfunction

  // The model's SMEM records of one read, in order
  function automatic void model_smems(chandle batch, int read, ref bit [255:0] list[$]);
    list.delete();
    for (int j = 0; j < kn_model_expect_record_count(batch, read); j++) begin
      bit [255:0] record;
      kn_model_expect_record(batch, read, j, record);
      if (record[8*'h0F+:8] == 1) list.push_back(record);
    end
  endfunction

  // The engine's SMEM records of one read, in slot order
  function automatic void engine_smems(int id, int read, ref bit [255:0] list[$]);
    longint stream = b_res_addr[id] + align32(16 * b_count[id]);
    list.delete();
    for (longint i = 0; i < b_records[id]; i++) begin
      bit [255:0] record;
      if (host.peek_written(stream + 32 * i) != 32'hffff_ffff) continue;
      record = host.peek(stream + 32 * i);
      if (record[8*'h0F+:8] == 1 && field(record, 'h10, 2) == read) list.push_back(record);
    end
  endfunction

  function automatic int find_smem(ref bit [255:0] list[$], input int start, input int match_end,
                                   input bit reseed);
    foreach (list[i])
      if (record_start(list[i]) == start && record_end(list[i]) == match_end &&
          record_reseed(list[i]) == reseed)
        return i;
    return -1;
  endfunction

  function automatic bit [127:0] engine_summary(int id, int read);
    bit [255:0] beat = host.peek(b_res_addr[id] + 16 * read);
    return (read % 2 == 0) ? beat[127:0] : beat[255:128];
  endfunction

  // A first-round record that starts a re-seed search under the batch's parameters
  function automatic bit qualifies(bit [255:0] record, int min_len, int reseed_len,
                                   int reseed_width);
    int length = record_end(record) - record_start(record);
    return !record_reseed(record) && reseed_len > 0 && length >= min_len && length >= reseed_len &&
        record_size(record) <= reseed_width;
  endfunction

  function automatic int qualifying_count(chandle batch, int read, int min_len, int reseed_len,
                                          int reseed_width);
    bit [255:0] list[$];
    int total = 0;
    model_smems(batch, read, list);
    foreach (list[i]) total += qualifies(list[i], min_len, reseed_len, reseed_width);
    return total;
  endfunction

  // Without RESEED_OVERFLOW, every qualifying first-round record of the model gets one search
  function automatic void check_reseed_count(chandle batch, int read, int min_len, int reseed_len,
                                             int reseed_width);
    int expected = qualifying_count(batch, read, min_len, reseed_len, reseed_width);
    if (kn_model_expect_flags(batch, read)[`KN_FLAG_RESEED_OVERFLOW]) return;
    if (reseed_model_count(batch, read) != expected)
      fail($sformatf("read %0d: the model runs %0d re-seeds for %0d qualifying SMEMs", read,
                     reseed_model_count(batch, read), expected));
  endfunction

  function automatic void show_model(string label, chandle batch, int read);
    bit [255:0] list[$];
    string text = "";
    model_smems(batch, read, list);
    foreach (list[i]) text = {text, " ", record_text(list[i])};
    $display("%s: model read %0d, %0d re-seeds, flags 0x%0h:%s", label, read,
             reseed_model_count(batch, read), kn_model_expect_flags(batch, read), text);
  endfunction

  // Text and planting

  function automatic void text_load();
    longint total = 2 * kn_model_genome_length(index);
    reseed_text = new[total];
    for (longint i = 0; i < total; i++)
      reseed_text[i] = byte'(base_code(kn_model_text_base(index, i)));
  endfunction

  function automatic string text_bases(longint position, int length);
    string symbols = "ACGT";
    string bases = "";
    for (int i = 0; i < length; i++)
      bases = {bases, string'(symbols[reseed_text[position+i]])};
    return bases;
  endfunction

  // Both ends on the same strand of the text
  function automatic bit text_span_ok(longint position, int length);
    longint forward_length = kn_model_genome_length(index);
    if (position < 0 || position + length > 2 * forward_length) return 0;
    return position + length <= forward_length || position >= forward_length;
  endfunction

  // Bi-interval of text bases, by backward extension from the last one
  function automatic void text_interval(longint position, int length, output longint k,
                                        output longint l, output longint s);
    bit [119:0] interval;
    int c = reseed_text[position+length-1];
    k = idx_c[c] + 1;
    l = idx_c[3-c] + 1;
    s = idx_c[c+1] - idx_c[c];
    for (int i = length - 2; i >= 0 && s != 0; i--) begin
      kn_model_extend(index, k, l, s, reseed_text[position+i], 1, interval);
      k = interval[39:0];
      l = interval[79:40];
      s = interval[119:80];
    end
  endfunction

  function automatic longint text_count(longint position, int length);
    longint k;
    longint l;
    longint s;
    text_interval(position, length, k, l, s);
    return s;
  endfunction

  // Up to count distinct bases that are none of used, in random order
  function automatic string bases_except(string used, int count = 1);
    string symbols = "ACGT";
    string pool = "";
    for (int c = 0; c < 4; c++) begin
      bit taken = 0;
      for (int i = 0; i < used.len(); i++) if (used[i] == symbols[c]) taken = 1;
      if (!taken) pool = {pool, string'(symbols[c])};
    end
    for (int i = pool.len() - 1; i > 0; i--) begin
      int j = $urandom_range(i);
      byte swap = pool[i];
      pool[i] = pool[j];
      pool[j] = swap;
    end
    return (count < pool.len()) ? pool.substr(0, count - 1) : pool;
  endfunction

  // A base of the string, as a string, for bases_except
  function automatic string base_at(string bases, int position);
    return bases.substr(position, position);
  endfunction

  // A free forward span for planted bases, away from the other plants and from every
  // contig start, so that a planted copy is never a BOUNDARY position
  function automatic longint plant_place(int length);
    longint forward_length = kn_model_genome_length(index);
    for (int attempt = 0; attempt < 10000; attempt++) begin
      longint at = 64 + longint'($urandom_range(32'(forward_length - length - 128)));
      bit clear = 1;
      foreach (plant_from[i])
        if (at < plant_from[i] + plant_bases[i].len() + 16 && at + length + 16 > plant_from[i])
          clear = 0;
      for (int c = 0; c < kn_model_contig_count(index) && clear; c++) begin
        longint start = kn_model_contig_start(index, c);
        if (start > at - 8 && start < at + length + 8) clear = 0;
      end
      if (clear) return at;
    end
    return -1;
  endfunction

  // Writes bases into the genome, read on the reverse strand when asked, and gives the text
  // position of their first base. The index stays stale until plant_rebuild.
  function automatic longint plant(string bases, bit reverse = 0);
    longint forward_length = kn_model_genome_length(index);
    longint at = plant_place(bases.len());
    if (at < 0 || reseed_genome_write(index, at, reverse ? complement_string(bases) : bases) != 0)
    begin
      plant_failed = 1;
      return -1;
    end
    plant_from.push_back(at);
    plant_bases.push_back(bases);
    plant_text.push_back(reverse ? 2 * forward_length - at - bases.len() : at);
    return plant_text[$];
  endfunction

  // New index image with the planted bases, in the model and in the engine
  task automatic plant_rebuild();
    if (plant_failed) fail("no room in the genome for the planted bases");
    if (reseed_index_rebuild(index) != 0) begin
      fail("the model could not rebuild the index with the planted bases");
      finish_test();
    end
    wait_idle();
    program_index(index);
    text_load();
    foreach (plant_text[i])
      if (text_bases(plant_text[i], plant_bases[i].len()) != plant_bases[i])
        fail($sformatf("planted bases %0d are not at text position %0d", i, plant_text[i]));
    $display("cover: %0d planted stretches, %0d bases, in the genome of model seed %0d",
             plant_text.size(), plant_total(), model_seed);
  endtask

  function automatic int plant_total();
    int total = 0;
    foreach (plant_bases[i]) total += plant_bases[i].len();
    return total;
  endfunction

  // The S1 read of the specification is a 150-base window that occurs once and whose bases
  // 60 to 89 occur three times. The two other copies differ from the window, and from each
  // other, in the base before and the base after those 30 bases, and each carries the 40
  // bases that a reverse-case read takes after it. Gives the text position of the window's
  // base 60.
  function automatic longint plant_s1();
    string window = random_bases(150);
    string left_bases = bases_except(base_at(window, 59), 2);
    string right_bases = bases_except(base_at(window, 90), 2);
    longint core = plant(window, $urandom_range(1)) + 60;
    for (int i = 0; i < 2; i++)
      void'(plant({base_at(left_bases, i), window.substr(60, 89), base_at(right_bases, i),
                   random_bases(39)}, i));
    return core;
  endfunction

  // The index's view of the S1 window: the 30 bases occur three times and neither 31-base
  // extension of the window's copy occurs elsewhere. Gives the text positions of the other
  // two copies.
  function automatic bit check_s1(longint core, ref longint others[$]);
    longint k;
    longint l;
    longint s;
    others.delete();
    if (!text_span_ok(core - 60, 150)) return 0;
    if (text_count(core, 30) != 3 || text_count(core - 1, 31) != 1 || text_count(core, 31) != 1)
      return 0;
    text_interval(core, 30, k, l, s);
    for (longint row = k; row < k + s; row++) begin
      longint position = kn_model_sa(index, row);
      if (position != core) others.push_back(position);
    end
    return others.size() == 2;
  endfunction

  // Plants the S1 window alone and checks it in the new index
  task automatic s1_setup(output bit found, output longint core, ref longint others[$]);
    core = plant_s1();
    plant_rebuild();
    found = s1_found(core, others);
  endtask

  function automatic bit s1_found(longint core, ref longint others[$]);
    if (!check_s1(core, others)) begin
      fail($sformatf("the planted S1 window at text position %0d lacks its structure", core - 60));
      return 0;
    end
    $display("cover: S1 window at text position %0d, other copies of [60,90) at %0d and %0d",
             core - 60, others[0], others[1]);
    return 1;
  endfunction

  // Bases of a read from the text
  function automatic string s1_read(longint core);
    return text_bases(core - 60, 150);
  endfunction

  // The reverse case. The read is 20 bases before copy A of the 30 bases, the 30 bases, and 40
  // bases after another copy B. The first round reports [0,50) from anchor 0 (copy A alone),
  // which qualifies, and its re-seed from 25 with m = 2 finds the 30 bases at [20,50). The
  // next anchor is 50, where copy A stops, and its backward pass finds copy B's match back
  // to 20, where B's base differs from A's. So that first-round SMEM starts at the re-seed
  // output and is written after it. A containment test that kept the read's last output
  // (start 20) would drop it.
  function automatic string reverse_read(longint core, longint other);
    if (!text_span_ok(core - 20, 50) || !text_span_ok(other + 30, 40)) return "";
    return {text_bases(core - 20, 50), text_bases(other + 30, 40)};
  endfunction

  // A RESEED record followed, in the same read, by a first-round record that starts at or
  // right of it
  function automatic bit has_reverse_case(ref bit [255:0] list[$]);
    for (int i = 0; i < list.size(); i++)
      for (int j = i + 1; j < list.size(); j++)
        if (record_reseed(list[i]) && !record_reseed(list[j]) &&
            record_start(list[j]) >= record_start(list[i]))
          return 1;
    return 0;
  endfunction

  // A RESEED record followed, in the same read, by a first-round record that starts left of it
  function automatic bit has_left_case(ref bit [255:0] list[$]);
    for (int i = 0; i < list.size(); i++)
      for (int j = i + 1; j < list.size(); j++)
        if (record_reseed(list[i]) && !record_reseed(list[j]) &&
            record_start(list[j]) < record_start(list[i]))
          return 1;
    return 0;
  endfunction

  // The other order needs four copies of 30 new bases F. The read is X (20 to 26 bases), F
  // and Y (40 bases), and the copies are
  //   A: X and F, then a base other than Y's first
  //   B: the last u bases of X, F and the first v bases of Y, with other bases on both sides
  //   C: F and Y, after a base other than X's last
  //   D: F and the first t bases of Y (t > v), after a base other than X's last
  // Anchor 0 follows A to the end of F, and the re-seed of that SMEM from inside F with
  // m = 2 reports F and t bases of Y (C and D) from the start of F. The next anchor is the
  // end of F. Its backward pass reports C's match from the start of F and then follows B
  // u bases further left, so that first-round SMEM starts left of the re-seed output
  // written before it.
  function automatic string plant_left_read();
    int lead = $urandom_range(26, 20);
    int b_left = $urandom_range(lead - 2, 2);
    int d_right = $urandom_range(8, 3);
    int b_right = $urandom_range(d_right - 1, 1);
    string x = random_bases(lead);
    string f = random_bases(30);
    string y = random_bases(40);
    string left_bases = bases_except(base_at(x, lead - 1), 2);
    void'(plant({x, f, bases_except(base_at(y, 0)), random_bases(8)}, $urandom_range(1)));
    void'(plant({bases_except(base_at(x, lead - b_left - 1)), x.substr(lead - b_left, lead - 1), f,
                 y.substr(0, b_right - 1), bases_except(base_at(y, b_right)), random_bases(8)},
                $urandom_range(1)));
    void'(plant({base_at(left_bases, 0), f, y, random_bases(4)}, $urandom_range(1)));
    void'(plant({base_at(left_bases, 1), f, y.substr(0, d_right - 1),
                 bases_except(base_at(y, d_right)), random_bases(8)}, $urandom_range(1)));
    return {x, f, y};
  endfunction

  // Batch helpers

  function automatic chandle reseed_batch(int job, ref string reads[$], input int min_len,
                                          input int cap, input int reseed_len,
                                          input int reseed_width);
    chandle batch = directed_batch(job, reads);
    kn_model_batch_params(batch, min_len, cap);
    reseed_model_set(batch, reseed_len, reseed_width);
    return batch;
  endfunction

  function automatic longint model_steps(chandle batch);
    longint total = 0;
    for (int read = 0; read < kn_model_batch_read_count(batch); read++)
      total += kn_model_expect_steps(batch, read);
    return total;
  endfunction

  // Extension steps counted by the engine since the last clear, against the model's. Every
  // fragment of these reads reaches the minimum length, so every search must run.
  task automatic check_steps(string what, longint expected);
    longint value;
    read_counter(2, value);
    $display("%s: %0d extension steps, the model takes %0d", what, value, expected);
    if (value != expected)
      fail($sformatf("%s: counter 2 (extension steps) %0d, the model takes %0d", what, value,
                     expected));
  endtask

  task automatic run_counted(output int id, input int q, input chandle batch, input int min_len,
                             input int cap, input int reseed_len, input int reseed_width,
                             input string what);
    wait_idle();
    axil.write(`KN_REG_CONTROL, 1);
    post(id, q, batch, min_len, cap, -1, reseed_len, reseed_width);
    wait_batches();
    wait_idle();
    check_steps(what, model_steps(batch));
  endtask

  task automatic reseed_start();
    start_engine(2);
    plant_from.delete();
    plant_bases.delete();
    plant_text.delete();
    plant_failed = 0;
  endtask

  // Tests

  task automatic test_reseed_s1();
    longint core;
    longint others[$];
    string reads[$];
    chandle batch;
    bit [255:0] list[$];
    string left_reads[$];
    int id;
    int reverse_reads;
    int reverse_count;
    int left_count;
    reseed_start();
    core = plant_s1();
    for (int i = 0; i < 2; i++) left_reads.push_back(plant_left_read());
    plant_rebuild();
    if (!s1_found(core, others)) return;
    reads.push_back(s1_read(core));
    foreach (others[i]) begin
      string bases = reverse_read(core, others[i]);
      if (bases.len() > 0) reads.push_back(bases);
    end
    reverse_count = reads.size();
    foreach (left_reads[i]) reads.push_back(left_reads[i]);
    batch = reseed_batch(JOB_SMEM, reads, RESEED_MIN_LEN, 0, RESEED_LEN, RESEED_WIDTH);
    for (int read = 0; read < reads.size(); read++) begin
      show_model("s1", batch, read);
      check_reseed_count(batch, read, RESEED_MIN_LEN, RESEED_LEN, RESEED_WIDTH);
    end

    // The model's view of both cases
    model_smems(batch, 0, list);
    if (find_smem(list, 0, 150, 0) != 0 || find_smem(list, 60, 90, 1) != 1 ||
        record_size(list[1]) != 3 || reseed_model_count(batch, 0) != 1)
      fail("the model does not give [0,150) then [60,90) with size 3 and RESEED for the S1 read");
    reverse_reads = 0;
    for (int read = 1; read < reverse_count; read++) begin
      model_smems(batch, read, list);
      reverse_reads += has_reverse_case(list);
    end
    $display("cover: %0d of %0d reads write a first-round SMEM after a re-seed output left of it",
             reverse_reads, reverse_count - 1);
    if (reverse_reads == 0)
      fail("no read has a first-round SMEM after a re-seed output left of it");
    left_count = 0;
    for (int read = reverse_count; read < reads.size(); read++) begin
      model_smems(batch, read, list);
      if (has_left_case(list) && !kn_model_expect_flags(batch, read)[`KN_FLAG_RESEED_OVERFLOW])
        left_count++;
    end
    $display("cover: %0d of %0d reads write a first-round SMEM after a re-seed output right of %s",
             left_count, reads.size() - reverse_count, "its start");
    if (left_count != reads.size() - reverse_count)
      fail("a planted read writes no first-round SMEM after a re-seed output right of its start");

    run_counted(id, 0, batch, RESEED_MIN_LEN, 0, RESEED_LEN, RESEED_WIDTH, "s1");

    // The engine's records, beyond the scoreboard's comparison
    engine_smems(id, 0, list);
    if (find_smem(list, 60, 90, 1) < 0)
      fail("the engine wrote no RESEED record [60,90) for the S1 read");
    else if (record_size(list[find_smem(list, 60, 90, 1)]) != 3)
      fail("the engine's RESEED record [60,90) does not have size 3");
    reverse_reads = 0;
    for (int read = 1; read < reverse_count; read++) begin
      engine_smems(id, read, list);
      reverse_reads += has_reverse_case(list);
    end
    if (reverse_reads == 0)
      fail("the engine wrote no first-round SMEM after a re-seed output left of it");
    for (int read = reverse_count; read < reads.size(); read++) begin
      engine_smems(id, read, list);
      if (!has_left_case(list))
        fail($sformatf("read %0d: the engine wrote no first-round SMEM after a re-seed %s", read,
                       "output right of its start"));
    end

    // Re-seeding off: the same reads give only the first round, in its steps
    batch = reseed_batch(JOB_SMEM, reads, RESEED_MIN_LEN, 0, 0, 0);
    run_counted(id, 1, batch, RESEED_MIN_LEN, 0, 0, 0, "s1 with re-seeding off");
    engine_smems(id, 0, list);
    if (list.size() != 1 || record_reseed(list[0]))
      fail("with re-seeding off the S1 read does not give its one first-round record");
  endtask

  // A read of junk, 15 bases that occur once, junk, and 60 bases that occur once. The 15 bases
  // are an SMEM of size 1 below the minimum length, so they are not reported and, with a
  // re-seed length of 10, must not be re-seeded either. An extra search would show in the
  // extension steps, which the test compares with the model's.
  function automatic string s2_read(longint piece, longint tail);
    string symbols = "ACGT";
    string left = random_bases(25);
    string right = random_bases(25);
    if (!text_span_ok(piece - 1, 17) || !text_span_ok(tail, 60)) return "";
    left[24] = symbols[(reseed_text[piece-1] + 1 + $urandom_range(2)) % 4];
    right[0] = symbols[(reseed_text[piece+15] + 1 + $urandom_range(2)) % 4];
    return {left, text_bases(piece, 15), right, text_bases(tail, 60)};
  endfunction

  task automatic test_reseed_s2();
    string candidates[$];
    string reads[$];
    chandle probe;
    chandle batch;
    int id;
    longint total;
    reseed_start();
    text_load();
    total = 2 * kn_model_genome_length(index);

    // Keep the reads where the plain search at minimum length 15 reports the 15 bases alone
    for (int i = 0; i < 48; i++) begin
      string bases = s2_read($urandom_range(32'(total - 100), 1), $urandom_range(32'(total - 100)));
      if (bases.len() > 0) candidates.push_back(bases);
    end
    probe = reseed_batch(JOB_SMEM, candidates, 15, 0, 0, 0);
    foreach (candidates[i]) begin
      bit [255:0] list[$];
      int found;
      model_smems(probe, i, list);
      found = find_smem(list, 25, 40, 0);
      if (found >= 0 && record_size(list[found]) == 1 && reads.size() < 16)
        reads.push_back(candidates[i]);
    end
    $display("cover: %0d of %0d reads hold a 15-base SMEM of size 1 at [25,40)", reads.size(),
             candidates.size());
    if (reads.size() == 0) begin
      fail("no read with a 15-base SMEM of size 1");
      return;
    end

    batch = reseed_batch(JOB_SMEM, reads, RESEED_MIN_LEN, 0, 10, 10);
    foreach (reads[i]) begin
      bit [255:0] list[$];
      model_smems(batch, i, list);
      if (find_smem(list, 25, 40, 0) >= 0)
        fail($sformatf("read %0d: the model reports [25,40)", i));
      check_reseed_count(batch, i, RESEED_MIN_LEN, 10, 10);
    end
    show_model("s2", batch, 0);
    run_counted(id, 0, batch, RESEED_MIN_LEN, 0, 10, 10, "s2");
  endtask

  // A read with five qualifying SMEMs on one anchor. The read is X, 30 new bases F and Y.
  // A decoy copy holds X and the first h bases of F (2 to 5), and five copies Ci hold the
  // last ui bases of X, F and the first vi bases of Y, with u rising and v falling from 1 to
  // 9 and other bases on both sides. Anchor 0 follows the decoy, too short to report, so
  // the next anchor lies h bases into F, and its backward pass reports one SMEM of size 1
  // for each copy, each of 36 bases or more, which is a staircase of five qualifying SMEMs.
  function automatic void staircase_steps(ref int steps[5]);
    int count = 0;
    for (int value = 1; value <= 9; value++)
      if ($urandom_range(9 - value) < 5 - count) begin
        steps[count] = value;
        count++;
      end
  endfunction

  function automatic string plant_staircase();
    int left[5];
    int right[5];
    int rising[5];
    int stem = $urandom_range(5, 2);
    int lead;
    string x;
    string f;
    string y;
    staircase_steps(left);
    staircase_steps(rising);
    foreach (right[i]) right[i] = rising[4-i];
    lead = left[4] + $urandom_range(3, 1);
    x = random_bases(lead);
    f = random_bases(30);
    y = random_bases(right[0] + 13);
    void'(plant({x, f.substr(0, stem - 1), bases_except(base_at(f, stem)), random_bases(8)},
                $urandom_range(1)));
    foreach (left[i])
      void'(plant({bases_except(base_at(x, lead - left[i] - 1)), x.substr(lead - left[i], lead - 1),
                   f, y.substr(0, right[i] - 1), bases_except(base_at(y, right[i])),
                   random_bases(4)}, $urandom_range(1)));
    return {x, f, y};
  endfunction

  task automatic test_reseed_overflow();
    string reads[$];
    chandle batch;
    bit [255:0] list[$];
    int id;
    reseed_start();
    for (int i = 0; i < 3; i++) reads.push_back(plant_staircase());
    plant_rebuild();
    batch = reseed_batch(JOB_SMEM, reads, RESEED_MIN_LEN, 0, RESEED_LEN, RESEED_WIDTH);
    foreach (reads[i]) begin
      show_model("overflow", batch, i);
      if (qualifying_count(batch, i, RESEED_MIN_LEN, RESEED_LEN, RESEED_WIDTH) < 5)
        fail($sformatf("read %0d: fewer than five qualifying SMEMs in the model", i));
      if (!kn_model_expect_flags(batch, i)[`KN_FLAG_RESEED_OVERFLOW])
        fail($sformatf("read %0d: the model's summary lacks RESEED_OVERFLOW", i));
      if (reseed_model_count(batch, i) != 4)
        fail($sformatf("read %0d: the model runs %0d re-seeds, not four", i,
                       reseed_model_count(batch, i)));
    end
    run_counted(id, 0, batch, RESEED_MIN_LEN, 0, RESEED_LEN, RESEED_WIDTH, "overflow");

    foreach (reads[i]) begin
      bit [127:0] summary = engine_summary(id, i);
      int written = 0;
      engine_smems(id, i, list);
      foreach (list[j]) written += qualifies(list[j], RESEED_MIN_LEN, RESEED_LEN, RESEED_WIDTH);
      if (!summary[8*'h0E+`KN_FLAG_RESEED_OVERFLOW])
        fail($sformatf("read %0d: summary without RESEED_OVERFLOW", i));
      if (written < 5)
        fail($sformatf("read %0d: %0d qualifying SMEMs written, not five", i, written));
    end
    $display("cover: %0d reads with RESEED_OVERFLOW, four re-seeds each", reads.size());
  endtask

  // 40 new bases, then 300 A. The read is the 40 bases and 200 A. The first round finds the
  // whole read once and qualifies, and its re-seed from the middle with m = 2 extends through
  // A, whose size changes at every base, so its list overflows. The first round's list does
  // not.
  task automatic test_reseed_list();
    string flank;
    string run = "";
    string reads[$];
    longint start;
    chandle batch;
    chandle plain;
    int id;
    reseed_start();
    flank = {random_bases(39), bases_except("A")};
    for (int i = 0; i < 300; i++) run = {run, "A"};
    start = plant({flank, run, bases_except("A")}, $urandom_range(1)) + 40;
    plant_rebuild();
    $display("cover: planted run of 300 A at text position %0d", start);
    reads.push_back({flank, run.substr(0, 199)});
    reads.push_back(random_genome_read(120));
    batch = reseed_batch(JOB_SMEM, reads, RESEED_MIN_LEN, 0, RESEED_LEN, RESEED_WIDTH);
    plain = reseed_batch(JOB_SMEM, reads, RESEED_MIN_LEN, 0, 0, 0);
    show_model("list", batch, 0);
    if (kn_model_expect_flags(plain, 0)[`KN_FLAG_LIST_OVERFLOW])
      fail("the first round of the read already overflows its list");
    if (!kn_model_expect_flags(batch, 0)[`KN_FLAG_LIST_OVERFLOW] ||
        reseed_model_count(batch, 0) != 1)
      fail("the model's re-seed search of the read does not overflow its list");
    $display("cover: the read takes %0d steps with re-seeding, %0d without",
             kn_model_expect_steps(batch, 0), kn_model_expect_steps(plain, 0));
    run_counted(id, 0, batch, RESEED_MIN_LEN, 0, RESEED_LEN, RESEED_WIDTH, "list");
    if (!engine_summary(id, 0)[8*'h0E+`KN_FLAG_LIST_OVERFLOW])
      fail("the engine's summary lacks LIST_OVERFLOW");
  endtask

  // A locate job whose result area ends at the S1 read's RESEED record: [0,150) and its one
  // position fit, [60,90) and its three positions do not
  task automatic test_reseed_result_overflow();
    longint core;
    longint others[$];
    string reads[$];
    chandle batch;
    bit [255:0] list[$];
    bit [255:0] record;
    bit [127:0] summary;
    int id;
    bit found;
    reseed_start();
    s1_setup(found, core, others);
    if (!found) return;
    reads.push_back(s1_read(core));
    batch = reseed_batch(JOB_LOCATE, reads, RESEED_MIN_LEN, 10, RESEED_LEN, RESEED_WIDTH);
    show_model("result overflow", batch, 0);
    kn_model_expect_record(batch, 0, 2, record);
    if (record[8*'h0F+:8] != 1 || !record_reseed(record) || field(record, 'h16, 2) != 3)
      fail($sformatf("model record 2 of the S1 read is %s, not the RESEED SMEM with 3 positions",
                     record_text(record)));
    prepare(id, 0, batch, RESEED_MIN_LEN, 10, 32 + 32 * 5, RESEED_LEN, RESEED_WIDTH);
    b_overflow_ok[id] = 1;
    ring_post(id);
    wait_batches();
    summary = engine_summary(id, 0);
    engine_smems(id, 0, list);
    $display("cover: result area cut at the RESEED record, %0d slots used, summary %s",
             b_records[id], hex_bytes(256'(summary), 16));
    if (!summary[8*'h0E+`KN_FLAG_RESULT_OVERFLOW]) fail("the summary lacks RESULT_OVERFLOW");
    if (b_records[id] != 2 || list.size() != 1 || record_reseed(list[0]))
      fail($sformatf("%0d slots and %0d SMEM records written, expected [0,150) and its position",
                     b_records[id], list.size()));

    // With room, the RESEED record and its positions
    post(id, 1, batch, RESEED_MIN_LEN, 10, -1, RESEED_LEN, RESEED_WIDTH);
    wait_batches();
    engine_smems(id, 0, list);
    if (find_smem(list, 60, 90, 1) < 0) fail("no RESEED record [60,90) on the locate job");
  endtask

  // Path of a forward pass from anchor x with minimum size m, from the one-base interval:
  // the bucket lines of each step, in order
  function automatic void forward_lines(string bases, int x, longint m, ref longint lines[$]);
    int c = base_code(bases[x]);
    longint k = idx_c[c] + 1;
    longint l = idx_c[3-c] + 1;
    longint s = idx_c[c+1] - idx_c[c];
    bit [119:0] interval;
    lines.delete();
    for (int i = x + 1; i < bases.len() && s >= m; i++) begin
      if (l >= 1) lines.push_back(idx_bucket_base + 64 * ((l - 1) >> 7));
      lines.push_back(idx_bucket_base + 64 * ((l + s - 1) >> 7));
      kn_model_extend(index, k, l, s, base_code(bases[i]), 0, interval);
      k = interval[39:0];
      l = interval[79:40];
      s = interval[119:80];
    end
  endfunction

  // SLVERR on a bucket line that only the S1 read's re-seed search reads. The first round
  // wrote [0,150), so the read ends MEM_ERROR with that one record.
  task automatic test_reseed_slverr();
    longint core;
    longint others[$];
    string reads[$];
    longint lines[$];
    chandle batch;
    chandle plain;
    bit [255:0] list[$];
    longint line = -1;
    int id;
    bit found;
    reseed_start();
    s1_setup(found, core, others);
    if (!found) return;
    reads.push_back(s1_read(core));
    batch = reseed_batch(JOB_SMEM, reads, RESEED_MIN_LEN, 0, RESEED_LEN, RESEED_WIDTH);
    plain = reseed_batch(JOB_SMEM, reads, RESEED_MIN_LEN, 0, 0, 0);
    forward_lines(reads[0], 75, 2, lines);
    for (int i = 2; i < lines.size() && line < 0; i++) begin
      int smems;
      int steps;
      dram_error_line[lines[i]] = 1;
      if (smem_path_fails(plain, 0, RESEED_MIN_LEN, smems, steps) == 0) line = lines[i];
      dram_error_line.delete();
    end
    if (line < 0) begin
      fail("every line of the re-seed's forward pass is read by the first round too");
      return;
    end
    $display("cover: SLVERR on bucket line 0x%0h, read by the re-seed search alone", line);
    dram_error_line[line] = 1;
    prepare(id, 0, batch, RESEED_MIN_LEN, 0, -1, RESEED_LEN, RESEED_WIDTH);
    b_partial_ok[id] = 1;
    ring_post(id);
    wait_batches();
    engine_smems(id, 0, list);
    $display("cover: read status %0d with %0d SMEM records, %0d DRAM error responses",
             b_read_status[id][0], list.size(), dram_error_reads);
    if (b_read_status[id][0] != ST_MEM_ERROR) fail("the read did not end with MEM_ERROR");
    if (list.size() != 1 || find_smem(list, 0, 150, 0) != 0)
      fail("the read did not keep its first-round record [0,150) alone");
    if (dram_error_reads == 0) fail("the failing line was never read");
    check_ring_error(0, ST_MEM_ERROR);

    // The same read without the error
    dram_error_line.delete();
    post(id, 1, batch, RESEED_MIN_LEN, 0, -1, RESEED_LEN, RESEED_WIDTH);
    wait_batches();
  endtask

  // Reads of the genome with re-seeding at the defaults, and the re-seeds the model runs
  function automatic chandle reseed_load_batch(int count, ref longint reseeds);
    chandle batch = kn_model_batch_make(index, JOB_SMEM, count, $urandom, READS_NO_N);
    kn_model_batch_params(batch, RESEED_MIN_LEN, 0);
    reseed_model_set(batch, RESEED_LEN, RESEED_WIDTH);
    for (int read = 0; read < count; read++) reseeds += reseed_model_count(batch, read);
    return batch;
  endfunction

  // Reads that ended ABORTED after writing a qualifying first-round record as their last one
  function automatic int aborted_in_reseed(int id);
    int total = 0;
    for (int read = 0; read < b_count[id]; read++) begin
      bit [255:0] list[$];
      if (engine_summary(id, read)[127:120] != ST_ABORTED) continue;
      engine_smems(id, read, list);
      if (list.size() > 0 && qualifies(list[list.size()-1], RESEED_MIN_LEN, RESEED_LEN,
                                       RESEED_WIDTH))
        total++;
    end
    return total;
  endfunction

  task automatic test_reseed_abort();
    int id;
    int ring_ids[$];
    int large_batch;
    int open_at_abort;
    int aborted_batches;
    int mixed_batches;
    int aborted_reads;
    int in_reseed;
    longint reseeds = 0;
    start_engine(3, 6, 6);
    for (int b = 0; b < 4; b++)
      for (int q = 0; q < 3; q++) begin
        int count = (q == 1 && b == 2) ? 64 : $urandom_range(12, 2);
        post(id, q, reseed_load_batch(count, reseeds), RESEED_MIN_LEN, 0, -1, RESEED_LEN,
             RESEED_WIDTH);
        if (q == 1) ring_ids.push_back(id);
        if (q == 1 && b == 2) large_batch = id;
      end
    $display("cover: the model runs %0d re-seed searches in the posted batches", reseeds);
    if (reseeds == 0) fail("no re-seed search in the posted batches");
    wait_summaries(large_batch, 16);
    ring_abort(1, open_at_abort);
    wait_abort_done(1);
    check_aborted_ring(1);
    check_abort_order(ring_ids, aborted_batches, mixed_batches, aborted_reads);
    in_reseed = 0;
    foreach (ring_ids[i]) if (b_done[ring_ids[i]]) in_reseed += aborted_in_reseed(ring_ids[i]);
    $display("cover: ring 1 completed %0d batches ABORTED, %0d reads ABORTED, %0d of them %s",
             aborted_batches, aborted_reads, in_reseed, "after a qualifying record");
    if (aborted_reads == 0) fail("the abort reached no read");
    if (in_reseed == 0) fail("no read was aborted after writing a qualifying record");
    check_ring_stopped(1);
    wait_batches();
    check_ring_clean(0);
    check_ring_clean(2);

    // Ring 1 re-seeds again after CLEAR
    ring_recover(1);
    post(id, 1, reseed_load_batch(24, reseeds), RESEED_MIN_LEN, 0, -1, RESEED_LEN, RESEED_WIDTH);
    wait_batches();
    check_ring_clean(1);
    wait_idle();
  endtask

  task automatic test_reseed_reset();
    int id;
    int first;
    longint reseeds = 0;
    start_engine(4);
    for (int q = 0; q < 4; q++) begin
      post(id, q, reseed_load_batch(32, reseeds), RESEED_MIN_LEN, 0, -1, RESEED_LEN, RESEED_WIDTH);
      if (q == 0) first = id;
    end
    $display("cover: the model runs %0d re-seed searches in the posted batches", reseeds);
    if (reseeds == 0) fail("no re-seed search in the posted batches");
    wait_summaries(first, 8);
    repeat ($urandom_range(200)) @(posedge clk);
    $display("cover: reset at cycle %0d with re-seeding batches in flight", cycle);
    reset_engine(8, 1);

    if (irq !== 1'b0) fail("irq high after reset");
    axil.read_check(`KN_REG_IRQ_STATUS, 0);
    for (int q = 0; q < 4; q++) begin
      axil.read_check(ring_reg(q, `KN_RREG_PROD), 0, 32'hffff);
      axil.read_check(ring_reg(q, `KN_RREG_CPL_PROD), 0, 32'hffff);
      axil.read_check(ring_reg(q, `KN_RREG_STATUS), 0, 32'h0000_ff07);
    end
    wait_idle();

    axil.write(`KN_REG_IRQ_ENABLE, 32'hffff_ffff);
    program_index(index);
    for (int q = 0; q < 2; q++) ring_setup(q);
    post(id, 0, reseed_load_batch(48, reseeds), RESEED_MIN_LEN, 0, -1, RESEED_LEN, RESEED_WIDTH);
    post(id, 1, reseed_load_batch(16, reseeds), RESEED_MIN_LEN, 0, -1, RESEED_LEN, RESEED_WIDTH);
    wait_batches();
  endtask

  // Every bad pair of re-seed fields completes DESC_FAULT; the edge values run
  task automatic test_reseed_desc();
    int id;
    int bad_job[8] = '{JOB_SMEM, JOB_SMEM, JOB_SMEM, JOB_SMEM, JOB_LOCATE, JOB_COUNT, JOB_COUNT,
                       JOB_COUNT};
    int bad_len[8] = '{321, 'hffff, 28, 0, 'hffff, 28, 28, 0};
    int bad_width[8] = '{10, 10, 0, 10, 0, 10, 0, 10};
    int good_job[4] = '{JOB_SMEM, JOB_SMEM, JOB_LOCATE, JOB_LOCATE};
    int good_len[4] = '{1, 320, 1, 320};
    int good_width[4] = '{'hffff, 1, 'hffff, 1};
    start_engine(1, 6, 6);
    foreach (bad_job[i]) begin
      chandle batch = kn_model_batch_make(index, bad_job[i], 8, $urandom, 0);
      int min_len = (bad_job[i] == JOB_COUNT) ? 0 : RESEED_MIN_LEN;
      int cap = (bad_job[i] == JOB_LOCATE) ? 20 : 0;
      prepare(id, 0, batch, min_len, cap, 32 * 40, bad_len[i], bad_width[i]);
      if (b_desc[id][`KN_DESC_RESEED_LEN] != 16'(bad_len[i]) ||
          b_desc[id][`KN_DESC_RESEED_WIDTH] != 16'(bad_width[i]))
        fail($sformatf("descriptor holds re-seed fields %0d and %0d, not %0d and %0d",
                       b_desc[id][`KN_DESC_RESEED_LEN], b_desc[id][`KN_DESC_RESEED_WIDTH],
                       bad_len[i], bad_width[i]));
      b_status[id] = ST_DESC_FAULT;
      ring_post(id);
      if (i % 3 == 2) wait_batches();
    end
    wait_batches();
    $display("cover: %0d descriptors with bad re-seed fields completed DESC_FAULT", 8);
    foreach (good_job[i]) begin
      chandle batch = kn_model_batch_make(index, good_job[i], 16, $urandom, 0);
      post(id, 0, batch, RESEED_MIN_LEN, (good_job[i] == JOB_LOCATE) ? 20 : 0, -1, good_len[i],
           good_width[i]);
    end
    wait_batches();
  endtask

  // Re-seeds whose middle lies one base from an N. With minimum and re-seed length 2 and the
  // widest width, a fragment of two bases between Ns is an SMEM that qualifies, and its
  // re-seed anchor is its second base, next to the N after it. With minimum and re-seed
  // length 1, a single base between Ns qualifies too, and its re-seed starts from an
  // interval whose size is already below m.
  function automatic string n_read(int fragment);
    string bases = random_genome_read(40);
    bases = {bases, "N", random_bases(fragment), "N", random_genome_read(40)};
    return bases;
  endfunction

  function automatic int n_adjacent(chandle batch, int read, int min_len, int reseed_len);
    bit [255:0] list[$];
    int length = kn_model_batch_length(batch, read);
    int total = 0;
    model_smems(batch, read, list);
    foreach (list[i])
      if (qualifies(list[i], min_len, reseed_len, 'hffff)) begin
        int middle = (record_start(list[i]) + record_end(list[i])) / 2;
        if ((middle + 1 < length && base_code(kn_model_batch_byte(batch, read, middle + 1)) < 0) ||
            (middle >= 1 && base_code(kn_model_batch_byte(batch, read, middle - 1)) < 0))
          total++;
      end
    return total;
  endfunction

  task automatic test_reseed_n();
    int id;
    reseed_start();
    for (int fragment = 2; fragment >= 1; fragment--) begin
      string reads[$];
      chandle batch;
      int adjacent = 0;
      for (int i = 0; i < 12; i++) reads.push_back(n_read(fragment));
      batch = reseed_batch(JOB_SMEM, reads, fragment, 0, fragment, 'hffff);
      foreach (reads[i]) begin
        check_reseed_count(batch, i, fragment, fragment, 'hffff);
        if (!kn_model_expect_flags(batch, i)[`KN_FLAG_RESEED_OVERFLOW])
          adjacent += n_adjacent(batch, i, fragment, fragment) > 0;
      end
      show_model("n", batch, 0);
      $display("cover: %0d of %0d reads re-seed from a base next to an N (fragments of %0d)",
               adjacent, reads.size(), fragment);
      if (adjacent == 0) fail($sformatf("no re-seed next to an N with fragments of %0d", fragment));
      run_counted(id, 0, batch, fragment, 0, fragment, 'hffff, $sformatf("n%0d", fragment));
    end
  endtask

  // Re-seed test names; handled is 0 for a name that is not one of them
  task automatic run_reseed_test(string name, output bit handled);
    handled = 1;
    case (name)
      "reseed_s1": test_reseed_s1();
      "reseed_s2": test_reseed_s2();
      "reseed_overflow": test_reseed_overflow();
      "reseed_list": test_reseed_list();
      "reseed_result_overflow": test_reseed_result_overflow();
      "reseed_slverr": test_reseed_slverr();
      "reseed_abort": test_reseed_abort();
      "reseed_reset": test_reseed_reset();
      "reseed_desc": test_reseed_desc();
      "reseed_n": test_reseed_n();
      default: handled = 0;
    endcase
  endtask

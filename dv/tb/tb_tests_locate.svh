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

  // Locate test names; handled is 0 for a name that is not one of them
  task automatic run_locate_test(string name, output bit handled);
    handled = 1;
    case (name)
      "locate": test_locate();
      "locate_cap": test_locate_cap();
      "locate_overflow": test_locate_overflow();
      "locate_err_sample": test_locate_err_sample();
      default: handled = 0;
    endcase
  endtask

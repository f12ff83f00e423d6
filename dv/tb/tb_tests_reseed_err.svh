// Top-level tests of re-seeding under injected DRAM errors (included in tb)

  // Lines that one read's search reads, by round, with no line failing, and those that it
  // reads only after it has found a RESEED output
  task automatic reseed_err_lines(chandle batch, int read, int min_len, ref longint first[$],
                                  ref longint second[$], ref longint after[$]);
    int smems;
    int steps;
    bit read_early[longint];
    bit late[longint];
    path_first_lines.delete();
    path_reseed_lines.delete();
    path_line_order.delete();
    path_line_after.delete();
    path_logging = 1;
    void'(smem_path_fails(batch, read, min_len, smems, steps, RESEED_LEN, RESEED_WIDTH));
    path_logging = 0;
    first.delete();
    second.delete();
    after.delete();
    foreach (path_first_lines[line]) first.push_back(line);
    foreach (path_reseed_lines[line]) second.push_back(line);
    foreach (path_line_order[i])
      if (!path_line_after[i]) read_early[path_line_order[i]] = 1;
      else if (!read_early.exists(path_line_order[i])) late[path_line_order[i]] = 1;
    foreach (late[line]) after.push_back(line);
  endtask

  // Exact reads of the genome of 40 to 160 bases, whose first round finds one long SMEM of
  // size 1 and re-seeds it
  function automatic chandle reseed_err_exact_batch(int job, int count);
    string reads[$];
    for (int i = 0; i < count; i++) reads.push_back(random_genome_read($urandom_range(160, 40)));
    return directed_batch(job, reads);
  endfunction

  // Re-seeding at the defaults on SMEM and locate batches, with SLVERR on lines that only
  // re-seed searches read and on a few lines of first rounds and a 12-mer line. The scoreboard
  // judges every read by the testbench's trace of both rounds. We count the reads that fail
  // only in a re-seed search and those whose re-seeds read no failing line, and need both.
  task automatic test_reseed_err();
    chandle batches[$];
    int jobs[$];
    int ids[$];
    longint first[int][$];
    longint second[int][$];
    longint after[int][$];
    int batch_of[$];
    int read_of[$];
    int order[$];
    bit first_round_lines[longint];
    int reseed_only_lines = 0;
    int first_lines = 0;
    int after_lines = 0;
    int reseed_only_reads = 0;
    int reseed_clean_reads = 0;
    int first_fail_reads = 0;
    int reseed_before_fail = 0;
    int predicted_only = 0;
    int predicted_clean = 0;
    int ring_errors[2] = '{0, 0};
    int targets = 24;
    int id;
    void'($value$plusargs("targets=%d", targets));
    start_engine(2);

    batches.push_back(reseed_err_exact_batch(JOB_SMEM, 48));
    jobs.push_back(JOB_SMEM);
    batches.push_back(kn_model_batch_make(index, JOB_SMEM, 32, $urandom, 0));
    jobs.push_back(JOB_SMEM);
    batches.push_back(kn_model_batch_make(index, JOB_SMEM, 16, $urandom, READS_REPEATS));
    jobs.push_back(JOB_SMEM);
    batches.push_back(reseed_err_exact_batch(JOB_LOCATE, 16));
    jobs.push_back(JOB_LOCATE);
    foreach (batches[b]) begin
      kn_model_batch_params(batches[b], RESEED_MIN_LEN, (jobs[b] == JOB_LOCATE) ? 10 : 0);
      reseed_model_set(batches[b], RESEED_LEN, RESEED_WIDTH);
    end

    // Lines of every read, and the lines of any first round
    foreach (batches[b])
      for (int read = 0; read < kn_model_batch_read_count(batches[b]); read++) begin
        int n = batch_of.size();
        longint first_lines_of[$];
        longint second_lines_of[$];
        longint after_lines_of[$];
        reseed_err_lines(batches[b], read, RESEED_MIN_LEN, first_lines_of, second_lines_of,
                         after_lines_of);
        foreach (first_lines_of[i]) first_round_lines[first_lines_of[i]] = 1;
        first[n] = first_lines_of;
        second[n] = second_lines_of;
        after[n] = after_lines_of;
        batch_of.push_back(b);
        read_of.push_back(read);
        order.push_back(n);
      end
    order.shuffle();

    // Lines read by a re-seed search and by no first round, one for each target read, then
    // a line of the first round of a few other reads, a line that a few reads read only
    // after a RESEED output, and one 12-mer line
    foreach (order[i]) begin
      int n = order[i];
      longint choices[$];
      if (reseed_only_lines >= targets) break;
      foreach (second[n][j])
        if (!first_round_lines.exists(second[n][j])) choices.push_back(second[n][j]);
      if (choices.size() == 0) continue;
      dram_error_line[choices[$urandom_range(choices.size() - 1)]] = 1;
      reseed_only_lines++;
    end
    for (int i = order.size() - 1; i >= 0 && first_lines < 4; i--) begin
      int n = order[i];
      if (second[n].size() == 0 || first[n].size() < 8) continue;
      dram_error_line[first[n][$urandom_range(first[n].size() - 1)]] = 1;
      first_lines++;
    end
    foreach (order[i]) begin
      int n = order[i];
      if (after_lines >= 4) break;
      if (after[n].size() == 0) continue;
      dram_error_line[after[n][$urandom_range(after[n].size() - 1)]] = 1;
      after_lines++;
    end
    for (int read = 0; read < kn_model_batch_read_count(batches[1]); read++) begin
      int length = kn_model_batch_length(batches[1], read);
      longint value = 0;
      bit clean = 1;
      if (length < 12 || length > 320) continue;
      for (int i = 0; i < 12; i++) begin
        int code = base_code(kn_model_batch_byte(batches[1], read, i));
        if (code < 0) clean = 0;
        value = (value << 2) | (code & 3);
      end
      if (!clean) continue;
      dram_error_line[(idx_kmer_base + 16 * value) & ~longint'(63)] = 1;
      break;
    end
    $display("cover: SLVERR on %0d lines, %0d read by re-seed searches alone, %0d by first %s",
             dram_error_line.size(), reseed_only_lines, first_lines,
             $sformatf("rounds, %0d after a RESEED output", after_lines));

    // What the two rounds and the first round alone give with these lines failing
    foreach (batch_of[n]) begin
      chandle batch = batches[batch_of[n]];
      int read = read_of[n];
      int smems;
      int steps;
      int both = smem_path_fails(batch, read, RESEED_MIN_LEN, smems, steps, RESEED_LEN,
                                 RESEED_WIDTH);
      int alone = smem_path_fails(batch, read, RESEED_MIN_LEN, smems, steps);
      if (both == 1 && alone == 0) predicted_only++;
      if (both == 0 && reseed_model_count(batch, read) > 0) predicted_clean++;
    end
    $display("cover: the trace has %0d reads failing only in a re-seed search, %0d %s",
             predicted_only, predicted_clean, "with re-seeds that read no failing line");
    if (predicted_only == 0 || predicted_clean == 0)
      fail("the failing lines give no read of one kind; change the seed or +targets");

    foreach (batches[b]) begin
      post(id, b % 2, batches[b], RESEED_MIN_LEN, (jobs[b] == JOB_LOCATE) ? 10 : 0, -1, RESEED_LEN,
           RESEED_WIDTH);
      b_partial_ok[id] = 1;
      ids.push_back(id);
    end
    wait_batches();

    // The engine's statuses, which the scoreboard has judged by the trace
    foreach (batch_of[n]) begin
      chandle batch = batches[batch_of[n]];
      int read = read_of[n];
      int status = b_read_status[ids[batch_of[n]]][read];
      int smems;
      int steps;
      int alone = smem_path_fails(batch, read, RESEED_MIN_LEN, smems, steps);
      int both = smem_path_fails(batch, read, RESEED_MIN_LEN, smems, steps, RESEED_LEN,
                                 RESEED_WIDTH);
      if (status == ST_MEM_ERROR) ring_errors[b_ring[ids[batch_of[n]]]]++;
      if (both == 1 && alone == 0 && status == ST_MEM_ERROR) reseed_only_reads++;
      if (both == 0 && reseed_model_count(batch, read) > 0 && status == ST_OK)
        reseed_clean_reads++;
      if (both == 1 && alone == 1 && status == ST_MEM_ERROR) first_fail_reads++;
      if (both == 1 && status == ST_MEM_ERROR)
        foreach (path_reseed[i])
          if (path_reseed[i]) begin
            reseed_before_fail++;
            break;
          end
    end
    $display("cover: %0d reads ended MEM_ERROR in a re-seed search alone, %0d ended OK %s",
             reseed_only_reads, reseed_clean_reads, "after re-seeds that read no failing line");
    $display("cover: %0d reads ended MEM_ERROR with a failing read in the first round, %s",
             first_fail_reads, $sformatf("%0d MEM_ERROR reads after a RESEED record",
                                         reseed_before_fail));
    $display("cover: %0d DRAM error responses", dram_error_reads);
    if (reseed_only_reads == 0) fail("no read ended MEM_ERROR in a re-seed search alone");
    if (reseed_clean_reads == 0) fail("no read ended OK after re-seeds with no failing line");
    for (int q = 0; q < 2; q++)
      if (ring_errors[q] > 0) check_ring_error(q, ST_MEM_ERROR);
      else check_ring_clean(q);
    dram_error_line.delete();
  endtask

  // Re-seed-under-error test names; handled is 0 for a name that is not one of them
  task automatic run_reseed_err_test(string name, output bit handled);
    handled = 1;
    case (name)
      "reseed_err": test_reseed_err();
      default: handled = 0;
    endcase
  endtask

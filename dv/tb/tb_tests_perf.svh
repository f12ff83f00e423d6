// Performance runs and counter tests

  // Performance on a fixed 300-cycle DRAM

  task automatic read_counter(int number, output longint value);
    read64(16'(`KN_REG_COUNTER_BASE + 8 * number), value);
  endtask

  task automatic perf_run(int job, int reads_per_batch, int batches, int min_len, int cap,
                          int options);
    int id;
    longint window_cycles;
    longint start_cycle;
    longint start_ar[4];
    longint start_steps;
    longint start_positions;
    longint end_steps;
    longint end_positions;
    longint steps;
    longint positions;
    real reads_per_port[4];
    real worst_port;
    real steps_rate;
    real positions_rate;
    string positions_source = "counter 7";
    longint start_position_writes;
    longint post_cycle;
    int first_batch;
    window_cycles = 30000;
    void'($value$plusargs("window=%d", window_cycles));
    dram_fixed_latency = 1;
    host.awready_pct = 100;
    host.wready_pct = 100;
    host.arready_pct = 100;
    host.rvalid_pct = 100;
    host.bvalid_pct = 100;
    host.response_delay_max = 4;
    start_engine(16, 6, 6);
    axil.write(`KN_REG_CONTROL, 1);
    first_batch = batch_total;
    post_cycle = cycle;
    for (int b = 0; b < batches; b++)
      post(id, b % 16, kn_model_batch_make(index, job, reads_per_batch, $urandom, options),
           min_len, cap);
    $display("perf: longest read %0d steps, stall limit %0d cycles", open_steps_max(),
             stall_limit + STEP_CYCLES * open_steps_max());
    repeat (20000) @(posedge clk);

    start_cycle = cycle;
    foreach (start_ar[p]) start_ar[p] = dram_reads[p];
    read_counter(2, start_steps);
    read_counter(7, start_positions);
    start_position_writes = host.position_writes;
    repeat (window_cycles) @(posedge clk);
    read_counter(2, end_steps);
    read_counter(7, end_positions);
    window_cycles = cycle - start_cycle;
    if (pending_total() == 0) fail("the work ran out before the window ended");
    worst_port = 1.0e9;
    foreach (reads_per_port[p]) begin
      reads_per_port[p] = real'(dram_reads[p] - start_ar[p]) / real'(window_cycles);
      if (reads_per_port[p] < worst_port) worst_port = reads_per_port[p];
    end
    steps = end_steps - start_steps;
    positions = end_positions - start_positions;
    steps_rate = real'(steps) / real'(window_cycles);
    positions_rate = real'(positions) / real'(window_cycles);
    if (positions == 0) begin
      positions = host.position_writes - start_position_writes;
      positions_rate = real'(positions) / real'(window_cycles);
      positions_source = "position records written";
    end
    $display("perf: window of %0d cycles at a fixed 300-cycle DRAM latency", window_cycles);
    $display("perf: bucket reads per cycle per port %.3f %.3f %.3f %.3f (target >= 0.75 on SMEM)",
             reads_per_port[0], reads_per_port[1], reads_per_port[2], reads_per_port[3]);
    $display("perf: positions per cycle %.3f (target >= 0.12 at s = 5), from %s", positions_rate,
             positions_source);
    if (job == JOB_SMEM && worst_port < 0.75) fail("bucket reads per cycle per port below 0.75");
    if (job == JOB_LOCATE && positions_rate < 0.12) fail("positions per cycle below 0.12");
    wait_batches(max_cycles);

    // Without the step counter, the model's steps over the whole run
    if (job != JOB_LOCATE) begin
      longint total_steps = 0;
      real model_rate;
      foreach (b_handle[id]) if (id >= first_batch) total_steps += batch_steps(b_handle[id]);
      model_rate = real'(total_steps) / real'(cycle - post_cycle);
      $display("perf: extension steps per cycle %.3f (target >= 1.5), model steps over the %0d cycles from the first doorbell to the last completion",
               model_rate, cycle - post_cycle);
      if (steps == 0) steps_rate = model_rate;
    end
    if (steps != 0)
      $display("perf: extension steps per cycle %.3f (target >= 1.5), counter 2 in the window",
               steps_rate);
    else if (job == JOB_LOCATE)
      $display("perf: extension steps per cycle not measured on locate: counter 2 reads zero");
    if (job != JOB_LOCATE && steps_rate < 1.5) fail("extension steps per cycle below 1.5");
  endtask

  task automatic test_perf_count();
    perf_run(JOB_COUNT, 128, 48, 0, 0, READS_NO_N | READS_EXACT);
  endtask

  task automatic test_perf_smem();
    perf_run(JOB_SMEM, 64, 64, 19, 0, READS_NO_N);
  endtask

  task automatic test_perf_locate();
    perf_run(JOB_LOCATE, 32, 64, 19, 100, READS_REPEATS | READS_NO_N);
  endtask

  // Performance and counter test names; handled is 0 for any other name
  task automatic run_perf_test(string name, output bit handled);
    handled = 1;
    case (name)
      "perf_count": test_perf_count();
      "perf_smem": test_perf_smem();
      "perf_locate": test_perf_locate();
      default: handled = 0;
    endcase
  endtask

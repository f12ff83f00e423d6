// kn_ready_lists testbench: random pushes, takes and moves against a model of the lists
module tb_lists;

  localparam ENTRIES = `LISTS_ENTRIES;
  localparam LISTS = `LISTS_LISTS;
  localparam WIDTH = `LISTS_WIDTH;
`ifdef LISTS_READS
  localparam READS = `LISTS_READS;
`else
  localparam READS = 1;
`endif
  localparam ID_W = $clog2(ENTRIES);
  localparam LIST_W = (LISTS > 1) ? $clog2(LISTS) : 1;
  localparam REFILL = 3;
  localparam REFILL_SHARED = LISTS + 2;
  localparam ORDER_BOUND = ENTRIES + 3;
  // Entries on the free lists beside a held one, at a push rate of 0.9 a cycle
  localparam HELD_BACKLOG = 4 * LISTS + 8;
`ifdef LISTS_CYCLES
  localparam RANDOM_CYCLES = `LISTS_CYCLES;
`else
  localparam RANDOM_CYCLES = 20000;
`endif

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT
  logic                    push_valid = 1'b0;
  logic [        ID_W-1:0] push_id = '0;
  logic [      LIST_W-1:0] push_list = '0;
  logic [       WIDTH-1:0] push_data = '0;
  wire  [       LISTS-1:0] head_valid;
  wire  [  LISTS*ID_W-1:0] head_id;
  wire  [ LISTS*WIDTH-1:0] head_data;
  logic [       LISTS-1:0] head_take = '0;
  logic [       LISTS-1:0] head_move = '0;
  logic [LISTS*LIST_W-1:0] head_move_to = '0;
  wire  [          ID_W:0] count;
  wire                     busy;

  kn_ready_lists #(
      .ENTRIES(ENTRIES),
      .LISTS  (LISTS),
      .WIDTH  (WIDTH),
      .READS  (READS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (push_valid),
      .push_id     (push_id),
      .push_list   (push_list),
      .push_data   (push_data),
      .head_valid  (head_valid),
      .head_id     (head_id),
      .head_data   (head_data),
      .head_take   (head_take),
      .head_move   (head_move),
      .head_move_to(head_move_to),
      .count       (count),
      .busy        (busy)
  );

  // Model: where every id is, its data, and the departures of its list when it joined
  bit held[ENTRIES];
  int list_of[ENTRIES];
  logic [WIDTH-1:0] data_of[ENTRIES];
  int stamp_of[ENTRIES];
  bit headed[ENTRIES];
  int departures[LISTS];
  int list_count[LISTS];
  int gap[LISTS];
  bit shared[LISTS];
  int max_gap[LISTS];
  int max_shared_gap[LISTS];
  int expect_head[LISTS];
  int max_passed;
  int total;
  int free_ids[$];
  int errors;
  int cycles;
  int bypasses;
  int takes_done;
  int moves_done;

  // Traffic knobs
  int push_percent;
  int take_percent;
  int move_percent;
  bit [LISTS-1:0] held_lists;
  bit [LISTS-1:0] push_lists;
  int focus_list;  // pushes and moves of other lists go there when not negative
  int focus_take_percent;
  int repush_percent;

  function automatic int id_of(int list);
    return int'(head_id[list*ID_W+:ID_W]);
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycles, message);
  endtask

  task automatic clear_model();
    free_ids.delete();
    for (int id = 0; id < ENTRIES; id++) begin
      held[id]   = 1'b0;
      headed[id] = 1'b0;
      free_ids.push_back(id);
    end
    for (int list = 0; list < LISTS; list++) begin
      departures[list] = 0;
      list_count[list] = 0;
      gap[list] = 0;
      shared[list] = 1'b0;
      expect_head[list] = -1;
    end
    total = 0;
  endtask

  // Outputs of this cycle against the model
  task automatic check_outputs();
    bit [ENTRIES-1:0] seen;
    bit starving;
    seen = '0;
    for (int list = 0; list < LISTS; list++) begin
      int id;
      id = id_of(list);
      if (expect_head[list] >= 0 && !(head_valid[list] && id == expect_head[list]))
        fail($sformatf("list %0d: bypass of id %0d not at the head", list, expect_head[list]));
      expect_head[list] = -1;
      if (!head_valid[list]) continue;
      if (!held[id]) fail($sformatf("list %0d: head id %0d is not held", list, id));
      else if (list_of[id] != list)
        fail($sformatf("list %0d: head id %0d belongs to list %0d", list, id, list_of[id]));
      else if (head_data[list*WIDTH+:WIDTH] !== data_of[id])
        fail($sformatf("list %0d: head id %0d has the wrong data", list, id));
      if (seen[id]) fail($sformatf("id %0d is the head of two lists", id));
      seen[id] = 1'b1;
      if (held[id] && !headed[id]) begin
        headed[id] = 1'b1;
        if (departures[list] - stamp_of[id] > max_passed)
          max_passed = departures[list] - stamp_of[id];
        if (departures[list] - stamp_of[id] > ORDER_BOUND)
          fail($sformatf("id %0d waited %0d departures", id, departures[list] - stamp_of[id]));
      end
    end
    if (int'(count) != total) fail($sformatf("count %0d, model %0d", count, total));
    if (busy != (total != 0)) fail("busy does not match the entries held");

    // Refill: a list with entries and no head, and whether another list was without one too
    for (int list = 0; list < LISTS; list++) begin
      if (list_count[list] > 0 && !head_valid[list]) begin
        gap[list]++;
        starving = 1'b0;
        for (int other = 0; other < LISTS; other++) begin
          if (other != list && list_count[other] > 0 && !head_valid[other]) starving = 1'b1;
        end
        shared[list] = shared[list] || starving;
        if (shared[list]) begin
          if (gap[list] > max_shared_gap[list]) max_shared_gap[list] = gap[list];
          if (gap[list] > REFILL_SHARED - 1)
            fail($sformatf("list %0d without a head for %0d cycles", list, gap[list]));
        end else begin
          if (gap[list] > max_gap[list]) max_gap[list] = gap[list];
          if (gap[list] > REFILL - 1)
            fail($sformatf("list %0d alone without a head for %0d cycles", list, gap[list]));
        end
      end else begin
        gap[list] = 0;
        shared[list] = 1'b0;
      end
    end
  endtask

  // Inputs of this cycle, and their effect on the model
  task automatic drive_inputs(bit allow_push);
    int taken_ids[$];
    int left_count[LISTS];
    int move_source[LISTS];
    head_take  = '0;
    head_move  = '0;
    push_valid = 1'b0;
    for (int list = 0; list < LISTS; list++) begin
      left_count[list]  = list_count[list];
      move_source[list] = -1;
    end

    // Departures
    for (int list = 0; list < LISTS; list++) begin
      int roll;
      int target;
      if (!head_valid[list] || held_lists[list]) continue;
      roll = $urandom_range(99);
      if (list == focus_list) roll = (roll < focus_take_percent) ? 0 : 100 - move_percent;
      if (roll < take_percent || (list == focus_list && roll == 0)) begin
        head_take[list] = 1'b1;
        left_count[list]--;
        taken_ids.push_back(id_of(list));
      end else if (roll < take_percent + move_percent) begin
        target = (focus_list >= 0 && list != focus_list) ? focus_list : $urandom_range(LISTS - 1);
        head_move[list] = 1'b1;
        head_move_to[list*LIST_W+:LIST_W] = LIST_W'(target);
        left_count[list]--;
      end
    end

    // Push: a free id, or sometimes the id taken in this cycle
    if (allow_push && $urandom_range(99) < push_percent) begin
      int id;
      int target;
      id = -1;
      if (taken_ids.size() != 0 && $urandom_range(99) < repush_percent) begin
        id = taken_ids[$urandom_range(taken_ids.size()-1)];
      end else if (free_ids.size() != 0) begin
        int index;
        index = $urandom_range(free_ids.size() - 1);
        id = free_ids[index];
        free_ids[index] = free_ids[free_ids.size()-1];
        void'(free_ids.pop_back());
      end
      if (id >= 0) begin
        do
        target = (focus_list >= 0) ? focus_list : $urandom_range(LISTS - 1);
        while (!push_lists[target]);
        push_valid = 1'b1;
        push_id = ID_W'(id);
        push_list = LIST_W'(target);
        push_data = WIDTH'({$urandom, $urandom, $urandom});
      end
    end

    // Model: departures first, then joins
    for (int list = 0; list < LISTS; list++) begin
      int id;
      id = id_of(list);
      if (head_take[list]) begin
        held[id] = 1'b0;
        list_count[list]--;
        total--;
        departures[list]++;
        takes_done++;
        if (!(push_valid && int'(push_id) == id)) free_ids.push_back(id);
      end else if (head_move[list]) begin
        list_count[list]--;
        departures[list]++;
        moves_done++;
      end
    end
    if (push_valid) begin
      int id;
      int target;
      id = int'(push_id);
      target = int'(push_list);
      if (left_count[target] == 0) begin
        expect_head[target] = id;
        bypasses++;
      end
      left_count[target]++;
      held[id] = 1'b1;
      headed[id] = 1'b0;
      list_of[id] = target;
      data_of[id] = push_data;
      stamp_of[id] = departures[target];
      list_count[target]++;
      total++;
    end
    for (int list = 0; list < LISTS; list++) begin
      int id;
      int target;
      if (!head_move[list]) continue;
      id = id_of(list);
      target = int'(head_move_to[list*LIST_W+:LIST_W]);
      if (left_count[target] == 0) begin
        expect_head[target] = id;
        bypasses++;
      end
      left_count[target]++;
      list_of[id]  = target;
      headed[id]   = 1'b0;
      stamp_of[id] = departures[target];
      list_count[target]++;
    end
  endtask

  task automatic idle_inputs();
    push_valid = 1'b0;
    head_take  = '0;
    head_move  = '0;
  endtask

  task automatic run(int cycle_count, bit allow_push = 1'b1);
    repeat (cycle_count) begin
      @(negedge clk);
      cycles++;
      check_outputs();
      drive_inputs(allow_push);
    end
  endtask

  task automatic set_traffic(int push, int take, int move);
    push_percent = push;
    take_percent = take;
    move_percent = move;
    held_lists = '0;
    push_lists = '1;
    focus_list = -1;
    focus_take_percent = 50;
    repush_percent = 10;
  endtask

  // One list is never taken while the others, each with a backlog, take
  // every head they get and are pushed at 0.9 a cycle
  task automatic held_stretch(int held_list);
    int others_taken;
    int backlog;
    int start_backlog;
    int most_backlog;
    int starved;
    int window;
    set_traffic(100, 0, 0);
    focus_list = held_list;
    while (list_count[held_list] < ENTRIES / 2) run(1);
    set_traffic(100, 0, 0);
    push_lists[held_list] = 1'b0;
    while (total < ENTRIES / 2 + ENTRIES / 4) run(1);
    set_traffic(90, 100, 0);
    held_lists[held_list] = 1'b1;
    push_lists[held_list] = 1'b0;
    repush_percent = 0;
    window = RANDOM_CYCLES / 4;
    others_taken = takes_done;
    start_backlog = total - list_count[held_list];
    most_backlog = 0;
    starved = 0;
    repeat (window) begin
      run(1);
      backlog = total - list_count[held_list];
      if (backlog > most_backlog) most_backlog = backlog;
      for (int list = 0; list < LISTS; list++) begin
        if (list != held_list && list_count[list] > 0 && !head_valid[list]) starved++;
      end
    end
    others_taken = takes_done - others_taken;
    $display("held list %0d: others took %0d in %0d cycles, backlog %0d then at most %0d",
             held_list, others_taken, window, start_backlog, most_backlog);
    $display("held list %0d: %0d cycles of another list with entries and no head", held_list,
             starved);
    if (list_count[held_list] < ENTRIES / 2) fail("the held list lost entries");
    if (most_backlog > start_backlog + HELD_BACKLOG)
      fail($sformatf("the other lists built a backlog of %0d beside a held list", most_backlog));
    if (ENTRIES >= 64 && others_taken < window * 85 / 100)
      fail($sformatf("the other lists took %0d heads in %0d cycles", others_taken, window));
    drain();
  endtask

  // Every list has a backlog and takes every head it gets: the store
  // refills READS heads a cycle
  task automatic rate_stretch();
    int taken;
    int window;
    set_traffic(100, 0, 0);
    while (total < ENTRIES * 3 / 4) run(1);
    set_traffic(100, 100, 0);
    repush_percent = 100;
    window = ENTRIES / 4;
    run(4 * LISTS);
    taken = takes_done;
    run(window);
    taken = takes_done - taken;
    $display("rate: %0d heads taken in %0d cycles with every list behind", taken, window);
    if (ENTRIES >= 64 && taken < window * READS * 90 / 100)
      fail($sformatf("%0d heads taken in %0d cycles, below %0d a cycle", taken, window, READS));
    drain();
  endtask

  // Every list is topped up, gives one head and is left quiet, so its reads
  // fill all three places. Then every list takes each head it gets, and the
  // reads after the first cycles are urgent ones of all lists at once.
  task automatic burst_stretch();
    int level;
    int quiet;
    int rounds;
    int window;
    int start_takes  [LISTS];
    int early_takes;
    int early_ready;
    int window_takes;
    int window_start;
    level = (ENTRIES / LISTS < 16) ? ENTRIES / LISTS : 16;
    quiet = 3 * LISTS + 4;
    rounds = 16;
    window = 3 + 2 * LISTS;
    early_takes = 0;
    early_ready = 0;
    window_takes = 0;
    for (int round = 0; round < rounds; round++) begin

      // Top up every list
      for (int list = 0; list < LISTS; list++) begin
        while (list_count[list] < level && free_ids.size() != 0) begin
          set_traffic(100, 0, 0);
          focus_list = list;
          repush_percent = 0;
          run(1);
        end
      end

      // One head from every list, then quiet
      set_traffic(0, 0, 0);
      run(quiet, 1'b0);
      set_traffic(0, 100, 0);
      run(1, 1'b0);
      set_traffic(0, 0, 0);
      run(quiet, 1'b0);
      @(negedge clk);
      cycles++;
      check_outputs();
      for (int list = 0; list < LISTS; list++) begin
        if (list_count[list] > 0 && !head_valid[list])
          fail($sformatf("list %0d has no head after %0d quiet cycles", list, quiet));
        early_ready += (list_count[list] < 3) ? list_count[list] : 3;
        start_takes[list] = departures[list];
      end

      // Burst: every list takes whatever head it has
      set_traffic(0, 100, 0);
      window_start = takes_done;
      drive_inputs(1'b0);
      run(2, 1'b0);
      for (int list = 0; list < LISTS; list++) begin
        early_takes += departures[list] - start_takes[list];
      end
      run(window - 3, 1'b0);
      window_takes += takes_done - window_start;
    end
    $display("burst: %0d heads in the first 3 cycles of %0d held, %0d heads in %0d cycles",
             early_takes, early_ready, window_takes, rounds * window);
    if (early_takes != early_ready)
      fail($sformatf("bursts took %0d heads in their first 3 cycles, %0d were held", early_takes,
                     early_ready));
    drain();
  endtask

  // Take everything that is left
  task automatic drain();
    int limit;
    set_traffic(0, 100, 0);
    limit = 4 * ENTRIES + 100;
    while (total != 0 && limit != 0) begin
      run(1, 1'b0);
      limit--;
    end
    run(4, 1'b0);
    if (total != 0) fail($sformatf("%0d entries not drained", total));
  endtask

  task automatic reset_store(int low_cycles);
    @(negedge clk);
    idle_inputs();
    rst_n = 1'b0;
    repeat (low_cycles) @(negedge clk);
    clear_model();
    rst_n = 1'b1;
    drive_inputs(1'b1);
  endtask

  initial begin
    errors = 0;
    cycles = 0;
    max_passed = 0;
    bypasses = 0;
    takes_done = 0;
    moves_done = 0;
    for (int list = 0; list < LISTS; list++) begin
      max_gap[list] = 0;
      max_shared_gap[list] = 0;
    end
    clear_model();
    set_traffic(0, 0, 0);
    repeat (5) @(negedge clk);

    // A push in the first cycle after reset, then one into every idle list
    rst_n = 1'b1;
    set_traffic(100, 0, 0);
    drive_inputs(1'b1);
    run(1, 1'b0);
    for (int list = 0; list < LISTS; list++) begin
      set_traffic(100, 0, 0);
      focus_list = list;
      run(1);
    end
    drain();

    // Random traffic, with a list held for long stretches
    for (int stretch = 0; stretch < 10; stretch++) begin
      set_traffic($urandom_range(40, 95), $urandom_range(20, 70), $urandom_range(0, 30));
      if (stretch % 2 == 1) held_lists[$urandom_range(LISTS-1)] = 1'b1;
      run(RANDOM_CYCLES / 10);
    end
    drain();

    // Held list: the others keep their rate
    for (int held_list = 0; held_list < LISTS; held_list += (LISTS > 2) ? 3 : 1) begin
      held_stretch(held_list);
    end

    // Refill rate with every list behind
    rate_stretch();

    // Full store
    set_traffic(100, 0, 0);
    while (total < ENTRIES) run(1);
    run(3, 1'b0);
    if (int'(count) != ENTRIES) fail($sformatf("full store shows count %0d", count));
    set_traffic(100, 40, 40);
    run(RANDOM_CYCLES / 10);
    drain();

    // Push, take and move on one list in the same cycles
    for (int list = 0; list < LISTS; list++) begin
      set_traffic(80, 0, 60);
      focus_list = list;
      focus_take_percent = 50;
      run(RANDOM_CYCLES / (4 * LISTS));
    end
    drain();

    // Reset in mid-traffic, with a push in the first cycle after it
    for (int round = 0; round < 4; round++) begin
      set_traffic(70, 40, 20);
      run($urandom_range(20, 2 * ENTRIES));
      reset_store($urandom_range(1, 3));
      run(RANDOM_CYCLES / 20);
    end
    drain();

    // Bursts of takes from quiet lists
    burst_stretch();

    $display("cycles %0d takes %0d moves %0d bypasses %0d most departures waited %0d", cycles,
             takes_done, moves_done, bypasses, max_passed);
    for (int list = 0; list < LISTS; list++)
    $display(
        "list %0d: longest gap alone %0d, shared %0d", list, max_gap[list], max_shared_gap[list]
    );
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("lists test failed");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (40 * RANDOM_CYCLES + 200 * ENTRIES + 100000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $error("watchdog");
    $finish;
  end

endmodule

// Checker bound to every kn_ready_lists
module kn_ready_lists_chk #(
    parameter ENTRIES = 512,
    parameter LISTS   = 4,
    parameter WIDTH   = 74,
    parameter ID_W    = $clog2(ENTRIES),
    parameter LIST_W  = (LISTS > 1) ? $clog2(LISTS) : 1
) (
    input                    clk,
    input                    rst_n,
    input                    push_valid,
    input [        ID_W-1:0] push_id,
    input [      LIST_W-1:0] push_list,
    input [       WIDTH-1:0] push_data,
    input [       LISTS-1:0] head_valid,
    input [  LISTS*ID_W-1:0] head_id,
    input [ LISTS*WIDTH-1:0] head_data,
    input [       LISTS-1:0] head_take,
    input [       LISTS-1:0] head_move,
    input [LISTS*LIST_W-1:0] head_move_to,
    input [          ID_W:0] count,
    input                    busy
);

  // Cycles from a head's departure to the next head of its list: alone, and
  // while other lists also wait for a head and share the one RAM read a cycle
  localparam REFILL = 3;
  localparam REFILL_SHARED = LISTS + 2;
  // Departures of its list that a waiting entry may see before it is head
  localparam ORDER_BOUND = ENTRIES + 3;
  localparam NONE = -1;

  wire [LISTS-1:0] depart = head_take | head_move;

  function automatic int id_of(int list);
    return int'(head_id[list*ID_W+:ID_W]);
  endfunction

  function automatic int target_of(int list);
    return int'(head_move_to[list*LIST_W+:LIST_W]);
  endfunction

  // Model of the store: where every id is, the data it was pushed with and
  // its list's departures when it joined. Only the clocked block below
  // touches it, and that block checks an edge before it updates the model,
  // so the checks read what the previous edge left, as sampled values would.
  logic [ENTRIES-1:0] held;
  logic [ENTRIES-1:0] headed;
  int                 list_of          [ENTRIES];
  logic [  WIDTH-1:0] data_of          [ENTRIES];
  int                 stamp_of         [ENTRIES];
  int                 list_count       [  LISTS];
  int                 departures       [  LISTS];
  int                 total;
  int                 gap              [  LISTS];
  logic [  LISTS-1:0] shared;
  int                 oldest_wait      [  LISTS];
  logic               bounds_open;
  logic               lists_empty;
  bit                 was_reset = 1'b0;

  // Entries of each list that have not been head yet, in the order they
  // joined. An entry leaves its chain as soon as it is taken, shown as a
  // head or joins again, so the first of a chain is the oldest waiting one.
  logic [ENTRIES-1:0] linked;
  int                 next_of          [ENTRIES];
  int                 previous_of      [ENTRIES];
  int                 first_of         [  LISTS];
  int                 last_of          [  LISTS];

  function automatic void unlink(int id);
    if (id >= ENTRIES || !linked[id]) return;
    linked[id] = 1'b0;
    if (previous_of[id] == NONE) first_of[list_of[id]] = next_of[id];
    else next_of[previous_of[id]] = next_of[id];
    if (next_of[id] == NONE) last_of[list_of[id]] = previous_of[id];
    else previous_of[next_of[id]] = previous_of[id];
  endfunction

  // A push to an unknown list or one past LISTS leaves the entry out of every chain
  function automatic void join_list(int id, int list, logic known_list);
    if (id >= ENTRIES) return;
    unlink(id);
    list_of[id] = list;
    if (!known_list || list >= LISTS) return;
    stamp_of[id] = departures[list];
    linked[id] = 1'b1;
    next_of[id] = NONE;
    previous_of[id] = last_of[list];
    if (last_of[list] == NONE) first_of[list] = id;
    else next_of[last_of[list]] = id;
    last_of[list] = id;
  endfunction

  function automatic void clear_model();
    held = '0;
    headed = '0;
    linked = '0;
    total = 0;
    shared = '0;
    bounds_open = 1'b0;
    lists_empty = 1'b1;
    for (int list = 0; list < LISTS; list++) begin
      list_count[list] = 0;
      departures[list] = 0;
      gap[list] = 0;
      oldest_wait[list] = 0;
      first_of[list] = NONE;
      last_of[list] = NONE;
    end
  endfunction

  // Checks of one edge on the model as the previous edge left it
  task automatic check_edge(
      input logic seen_push_valid, input logic [ID_W-1:0] seen_push_id,
      input logic [LIST_W-1:0] seen_push_list, input logic [LISTS-1:0] seen_head_valid,
      input logic [LISTS*ID_W-1:0] seen_head_id, input logic [LISTS*WIDTH-1:0] seen_head_data,
      input logic [LISTS-1:0] seen_take, input logic [LISTS-1:0] seen_move,
      input logic [LISTS*LIST_W-1:0] seen_move_to, input logic [ID_W:0] seen_count,
      input logic seen_busy);
    // Caller: only new ids, and departures only of heads, one kind at a time
    if (seen_push_valid) begin
      logic taken_now = 1'b0;
      for (int list = 0; list < LISTS; list++) begin
        if (seen_take[list] && seen_head_id[list*ID_W+:ID_W] == seen_push_id) taken_now = 1'b1;
      end
      assert (int'(seen_push_id) < ENTRIES && int'(seen_push_list) < LISTS &&
              (!held[seen_push_id] || taken_now))
      else $error("kn_ready_lists_chk: push of id %0d, which is held", seen_push_id);
    end

    assert (((seen_take | seen_move) & ~seen_head_valid) == '0)
    else $error("kn_ready_lists_chk: take or move without a head");

    assert ((seen_take & seen_move) == '0)
    else $error("kn_ready_lists_chk: take and move of one head");

    // Count of entries, heads and waiting ones
    assert (int'(seen_count) == total && seen_busy == (total != 0))
    else $error("kn_ready_lists_chk: count %0d with %0d entries held", seen_count, total);

    // Every list's check holds trivially without a head, a move or an open bound
    if (seen_head_valid == '0 && seen_move == '0 && !bounds_open) return;

    for (int checked = 0; checked < LISTS; checked++) begin
      automatic logic [ID_W-1:0] list_head = seen_head_id[checked*ID_W+:ID_W];

      if (seen_move[checked]) begin
        assert (int'(seen_move_to[checked*LIST_W+:LIST_W]) < LISTS)
        else $error("kn_ready_lists_chk: list %0d moves its head to no list", checked);
      end

      // A head is held, on this list, with its pushed data, and on no other list
      if (seen_head_valid[checked]) begin
        assert (held[list_head] && list_of[list_head] == checked &&
                seen_head_data[checked*WIDTH+:WIDTH] == data_of[list_head])
        else
          $error(
              "kn_ready_lists_chk: list %0d shows id %0d, not held there or with other data",
              checked,
              list_head
          );

        for (int other = checked + 1; other < LISTS; other++) begin
          if (seen_head_valid[other]) begin
            assert (list_head != seen_head_id[other*ID_W+:ID_W])
            else
              $error(
                  "kn_ready_lists_chk: id %0d heads lists %0d and %0d", list_head, checked, other
              );
          end
        end
      end

      // Refill and order bounds
      assert (gap[checked] < (shared[checked] ? REFILL_SHARED : REFILL))
      else
        $error("kn_ready_lists_chk: list %0d without a head for %0d cycles", checked, gap[checked]);

      assert (oldest_wait[checked] <= ORDER_BOUND)
      else
        $error(
            "kn_ready_lists_chk: an entry of list %0d waited %0d departures",
            checked,
            oldest_wait[checked]
        );
    end
  endtask

  // Model update of one edge: departures, then joins
  function automatic void update_model();
    // Two-state, so a list with an unknown head_valid is not waiting and
    // never makes shared unknown
    bit   [LISTS-1:0] waiting;
    logic [LISTS-1:0] others;

    // Lists with entries and no head, before this edge's joins
    for (int list = 0; list < LISTS; list++) begin
      waiting[list] = list_count[list] > 0 && !head_valid[list];
    end
    if (!push_valid && depart == '0 && head_valid == '0 && waiting == '0 && !bounds_open) return;

    bounds_open = 1'b0;
    for (int list = 0; list < LISTS; list++) begin
      if (waiting[list]) begin
        gap[list]++;
        others = waiting;
        others[list] = 1'b0;
        shared[list] = shared[list] || others != '0;
      end else begin
        gap[list] = 0;
        shared[list] = 1'b0;
      end
      // An unknown departure gives an unknown sum, which an int holds as 0
      if ($isunknown(depart[list])) departures[list] = 0;
      else if (depart[list]) departures[list]++;
    end

    for (int list = 0; list < LISTS; list++) begin
      if (head_valid[list]) headed[id_of(list)] = 1'b1;
    end

    for (int list = 0; list < LISTS; list++) begin
      if (depart[list]) list_count[list]--;
      if (head_take[list]) begin
        held[id_of(list)] = 1'b0;
        total--;
      end
    end

    if (push_valid) begin
      held[push_id]   = 1'b1;
      headed[push_id] = 1'b0;
      if (!$isunknown(push_id)) begin
        join_list(int'(push_id), int'(push_list), !$isunknown(push_list));
        if (int'(push_id) < ENTRIES) data_of[push_id] = push_data;
      end
      list_count[push_list]++;
      total++;
    end

    for (int list = 0; list < LISTS; list++) begin
      if (head_move[list] && target_of(list) < LISTS) begin
        headed[id_of(list)] = 1'b0;
        join_list(id_of(list), target_of(list), 1'b1);
        list_count[target_of(list)]++;
      end
    end

    // Entries shown, taken or moved this edge that no longer wait
    for (int list = 0; list < LISTS; list++) begin
      if (head_valid[list] || depart[list]) begin
        if (id_of(list) < ENTRIES && !(held[id_of(list)] && !headed[id_of(list)]))
          unlink(id_of(list));
      end
    end
    if (push_valid && !$isunknown(
            push_id
        ) && int'(push_id) < ENTRIES && !(held[push_id] && !headed[push_id]))
      unlink(int'(push_id));

    lists_empty = 1'b1;
    for (int list = 0; list < LISTS; list++) begin
      oldest_wait[list] = (first_of[list] == NONE) ? 0 :
          departures[list] - stamp_of[first_of[list]];
      if (gap[list] != 0 || shared[list] || oldest_wait[list] != 0) bounds_open = 1'b1;
      if (list_count[list] != 0) lists_empty = 1'b0;
    end
  endfunction

  // We clear the model at the first edge after a reset edge, not at the reset
  // edge, and keep the ports seen at every reset edge. The edge at which rst_n
  // rises must still be checked, against the model the edge before left,
  // because a check disabled by a low rst_n reads rst_n after that edge.
  bit clear_pending = 1'b0;
  time reset_edge;
  logic release_push_valid;
  logic [ID_W-1:0] release_push_id;
  logic [LIST_W-1:0] release_push_list;
  logic [LISTS-1:0] release_head_valid;
  logic [LISTS*ID_W-1:0] release_head_id;
  logic [LISTS*WIDTH-1:0] release_head_data;
  logic [LISTS-1:0] release_take;
  logic [LISTS-1:0] release_move;
  logic [LISTS*LIST_W-1:0] release_move_to;
  logic [ID_W:0] release_count;
  logic release_busy;

  always @(posedge clk) begin
    // Nothing held after a reset cycle
    if (!rst_n && was_reset) begin
      assert (head_valid == '0 && count == '0 && !busy)
      else $error("kn_ready_lists_chk: head or count left after reset");
    end
    was_reset <= !rst_n;

    if (clear_pending) clear_model();
    clear_pending = !rst_n;

    if (!rst_n) begin
      reset_edge = $time;
      release_push_valid = push_valid;
      release_push_id = push_id;
      release_push_list = push_list;
      release_head_valid = head_valid;
      release_head_id = head_id;
      release_head_data = head_data;
      release_take = head_take;
      release_move = head_move;
      release_move_to = head_move_to;
      release_count = count;
      release_busy = busy;
    end else if (push_valid !== 1'b0 || head_valid !== '0 || head_take !== '0 ||
                 head_move !== '0 || count !== '0 || busy !== 1'b0 || total != 0 ||
                 lists_empty !== 1'b1 || bounds_open !== 1'b0) begin
      // An empty store with quiet ports passes every check and leaves the
      // model as it is. Unknown values are never quiet, so they are checked.
      check_edge(push_valid, push_id, push_list, head_valid, head_id, head_data, head_take,
                 head_move, head_move_to, count, busy);
      update_model();
    end
  end

  // Reset released by the clock edge itself
  always @(posedge rst_n) begin
    if (clear_pending && reset_edge == $time) begin
      check_edge(release_push_valid, release_push_id, release_push_list, release_head_valid,
                 release_head_id, release_head_data, release_take, release_move, release_move_to,
                 release_count, release_busy);
    end
  end

endmodule

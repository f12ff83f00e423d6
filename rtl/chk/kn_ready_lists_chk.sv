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

  wire [LISTS-1:0] depart = head_take | head_move;

  // For the model's block only: assertions take sampled slices instead
  function automatic int id_of(int list);
    return int'(head_id[list*ID_W+:ID_W]);
  endfunction

  function automatic int target_of(int list);
    return int'(head_move_to[list*LIST_W+:LIST_W]);
  endfunction

  // Model of the store: where every id is and the data it was pushed with.
  // The tables by id are written with blocking assignments, since the
  // assertions read their sampled values and this block reads them at once.
  logic [ENTRIES-1:0] held;
  int                 list_of          [ENTRIES];
  logic [  WIDTH-1:0] data_of          [ENTRIES];
  int                 serial_of        [ENTRIES];
  int                 stamp_of         [ENTRIES];
  logic [ENTRIES-1:0] headed;
  int                 list_count       [  LISTS];
  int                 departures       [  LISTS];
  int                 total;
  int                 serial;
  int                 gap              [  LISTS];
  logic [  LISTS-1:0] shared;
  int                 oldest_wait      [  LISTS];
  bit                 was_reset = 1'b0;

  // Entries of each list in the order they joined, with a serial to tell a
  // stale place from a new join of the same id
  typedef struct {
    int id;
    int serial;
  } join_t;
  join_t joined[LISTS][$];

  logic taken_now;
  always_comb begin
    taken_now = 1'b0;
    for (int list = 0; list < LISTS; list++) begin
      if (head_take[list] && head_id[list*ID_W+:ID_W] == push_id) taken_now = 1'b1;
    end
  end

  always @(posedge clk) begin
    was_reset <= !rst_n;
    if (!rst_n) begin
      held   <= '0;
      headed <= '0;
      total  <= 0;
      serial <= 0;
      shared <= '0;
      for (int list = 0; list < LISTS; list++) begin
        list_count[list] <= 0;
        departures[list] <= 0;
        gap[list] <= 0;
        oldest_wait[list] <= 0;
        joined[list].delete();
      end
    end else begin
      automatic int next_count[LISTS];
      automatic int next_departures[LISTS];
      automatic int next_serial = serial;
      automatic int next_total = total;
      automatic logic [ENTRIES-1:0] next_held = held;
      automatic logic [ENTRIES-1:0] next_headed = headed;

      for (int list = 0; list < LISTS; list++) begin
        next_count[list] = list_count[list];
        next_departures[list] = departures[list] + (depart[list] ? 1 : 0);
        if (head_valid[list]) next_headed[id_of(list)] = 1'b1;
      end

      // Departures, then joins
      for (int list = 0; list < LISTS; list++) begin
        if (depart[list]) next_count[list]--;
        if (head_take[list]) begin
          next_held[id_of(list)] = 1'b0;
          next_total--;
        end
      end
      if (push_valid) begin
        next_held[push_id] = 1'b1;
        next_headed[push_id] = 1'b0;
        list_of[push_id] = int'(push_list);
        data_of[push_id] = push_data;
        serial_of[push_id] = next_serial;
        stamp_of[push_id] = next_departures[push_list];
        joined[push_list].push_back('{int'(push_id), next_serial});
        next_serial++;
        next_count[push_list]++;
        next_total++;
      end
      for (int list = 0; list < LISTS; list++) begin
        if (head_move[list] && target_of(list) < LISTS) begin
          next_headed[id_of(list)] = 1'b0;
          list_of[id_of(list)] = target_of(list);
          serial_of[id_of(list)] = next_serial;
          stamp_of[id_of(list)] = next_departures[target_of(list)];
          joined[target_of(list)].push_back('{id_of(list), next_serial});
          next_serial++;
          next_count[target_of(list)]++;
        end
      end

      // Refill gaps, and whether another list was without a head as well
      for (int list = 0; list < LISTS; list++) begin
        automatic logic others = 1'b0;
        for (int other = 0; other < LISTS; other++) begin
          if (other != list && list_count[other] > 0 && !head_valid[other]) others = 1'b1;
        end
        if (list_count[list] > 0 && !head_valid[list]) begin
          gap[list] <= gap[list] + 1;
          shared[list] <= shared[list] || others;
        end else begin
          gap[list] <= 0;
          shared[list] <= 1'b0;
        end
      end

      // Oldest entry of each list that has not been head yet
      for (int list = 0; list < LISTS; list++) begin
        while (joined[list].size() != 0 &&
               (!next_held[joined[list][0].id] || next_headed[joined[list][0].id] ||
                serial_of[joined[list][0].id] != joined[list][0].serial)) begin
          void'(joined[list].pop_front());
        end
        oldest_wait[list] <= (joined[list].size() == 0) ? 0 :
            next_departures[list] - stamp_of[joined[list][0].id];
      end

      held   <= next_held;
      headed <= next_headed;
      total  <= next_total;
      serial <= next_serial;
      for (int list = 0; list < LISTS; list++) begin
        list_count[list] <= next_count[list];
        departures[list] <= next_departures[list];
      end
    end
  end

  // Nothing held after a reset cycle
  assert property (@(posedge clk) !rst_n && was_reset |-> head_valid == '0 && count == '0 && !busy)
  else $error("kn_ready_lists_chk: head or count left after reset");

  // Caller: only new ids, and departures only of heads, one kind at a time
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |->
                   int'(push_id) < ENTRIES && int'(push_list) < LISTS &&
                   (!held[push_id] || taken_now))
  else $error("kn_ready_lists_chk: push of id %0d, which is held", $sampled(push_id));

  assert property (@(posedge clk) disable iff (!rst_n) (depart & ~head_valid) == '0)
  else $error("kn_ready_lists_chk: take or move without a head");

  assert property (@(posedge clk) disable iff (!rst_n) (head_take & head_move) == '0)
  else $error("kn_ready_lists_chk: take and move of one head");

  // Count of entries, heads and waiting ones
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == total && busy == (total != 0))
  else
    $error("kn_ready_lists_chk: count %0d with %0d entries held", $sampled(count), $sampled(total));

  genvar checked;
  generate
    for (checked = 0; checked < LISTS; checked = checked + 1) begin : g_list
      wire [  ID_W-1:0] list_head = head_id[checked*ID_W+:ID_W];
      wire [LIST_W-1:0] list_target = head_move_to[checked*LIST_W+:LIST_W];

      assert property (@(posedge clk) disable iff (!rst_n) head_move[checked] |->
                       int'(list_target) < LISTS)
      else $error("kn_ready_lists_chk: list %0d moves its head to no list", checked);

      // A head is held, on this checked, with its pushed data, and on no other checked
      assert property (@(posedge clk) disable iff (!rst_n) head_valid[checked] |->
                       held[list_head] && list_of[list_head] == checked &&
                       head_data[checked*WIDTH+:WIDTH] == data_of[list_head])
      else
        $error(
            "kn_ready_lists_chk: list %0d shows id %0d, not held there or with other data",
            checked,
            $sampled(
                list_head
            )
        );

      for (genvar other = checked + 1; other < LISTS; other = other + 1) begin : g_other
        assert property (@(posedge clk) disable iff (!rst_n) head_valid[checked] &&
                         head_valid[other] |-> list_head != head_id[other*ID_W+:ID_W])
        else
          $error(
              "kn_ready_lists_chk: id %0d heads lists %0d and %0d",
              $sampled(
                  list_head
              ),
              checked,
              other
          );
      end

      // Refill and order bounds
      assert property (@(posedge clk) disable iff (!rst_n)
                       gap[checked] < (shared[checked] ? REFILL_SHARED : REFILL))
      else
        $error(
            "kn_ready_lists_chk: list %0d without a head for %0d cycles",
            checked,
            $sampled(
                gap[checked]
            )
        );

      assert property (@(posedge clk) disable iff (!rst_n) oldest_wait[checked] <= ORDER_BOUND)
      else
        $error(
            "kn_ready_lists_chk: an entry of list %0d waited %0d departures",
            checked,
            $sampled(
                oldest_wait[checked]
            )
        );

    end
  endgenerate

endmodule

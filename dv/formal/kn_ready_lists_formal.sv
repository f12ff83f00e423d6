// Proof harness of kn_ready_lists: nothing lost or duplicated, head data, refill and order bounds
module kn_ready_lists_formal #(
    parameter ENTRIES = 4,
    parameter LISTS   = 2,
    parameter WIDTH   = 2,
    parameter ID_W    = $clog2(ENTRIES),
    parameter LIST_W  = (LISTS > 1) ? $clog2(LISTS) : 1,
    parameter READS   = 1
) (
    input                    clk,
    input                    rst_n,
    input                    push_valid,
    input [        ID_W-1:0] push_id,
    input [      LIST_W-1:0] push_list,
    input [       WIDTH-1:0] push_data,
    input [       LISTS-1:0] head_take,
    input [       LISTS-1:0] head_move,
    input [LISTS*LIST_W-1:0] head_move_to
);

  localparam REFILL = 3;
  localparam REFILL_SHARED = LISTS + 2;
  localparam ORDER_BOUND = ENTRIES + 3;
  localparam COUNT_W = ID_W + 1;
  localparam WAIT_W = $clog2(ORDER_BOUND + 2);
  localparam GAP_W = $clog2(REFILL_SHARED + 2);

  wire [      LISTS-1:0] head_valid;
  wire [ LISTS*ID_W-1:0] head_id;
  wire [LISTS*WIDTH-1:0] head_data;
  wire [    COUNT_W-1:0] count;
  wire                   busy;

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

  // Reset in the first cycle; later resets are free
  reg started_reg = 1'b0;
  reg was_reset_reg = 1'b0;

  always @(posedge clk) begin
    started_reg   <= 1'b1;
    was_reset_reg <= !rst_n;
  end
  always @* if (!started_reg) assume (!rst_n);

  wire    [  LISTS-1:0] depart = head_take | head_move;

  // Model: where every id is and its data
  reg     [ENTRIES-1:0] held_reg;
  reg     [ENTRIES-1:0] headed_reg;
  reg     [ LIST_W-1:0] list_reg                       [0:ENTRIES-1];
  reg     [  WIDTH-1:0] data_reg                       [0:ENTRIES-1];
  reg     [ WAIT_W-1:0] wait_reg                       [0:ENTRIES-1];
  reg     [COUNT_W-1:0] list_count_reg                 [  0:LISTS-1];
  reg     [  GAP_W-1:0] gap_reg                        [  0:LISTS-1];
  reg     [  LISTS-1:0] shared_reg;
  reg                   bypass_expected_reg;
  reg     [ LIST_W-1:0] bypass_list_reg;
  reg     [   ID_W-1:0] bypass_id_reg;

  // Caller's side of the contract
  reg                   taken_now;
  reg     [COUNT_W-1:0] held_total;
  integer               list;
  integer               id;

  always @* begin
    taken_now  = 1'b0;
    held_total = {COUNT_W{1'b0}};
    for (list = 0; list < LISTS; list = list + 1) begin
      if (head_take[list] && head_id[list*ID_W+:ID_W] == push_id) taken_now = 1'b1;
    end
    for (id = 0; id < ENTRIES; id = id + 1) begin
      held_total = held_total + {{(COUNT_W - 1) {1'b0}}, held_reg[id]};
    end
  end

  always @* begin
    if (rst_n) begin
      assume ((depart & ~head_valid) == {LISTS{1'b0}});
      assume ((head_take & head_move) == {LISTS{1'b0}});
      if (push_valid) assume (!held_reg[push_id] || taken_now);
    end
  end

  // Lists without a head after a push into an idle list
  reg [COUNT_W-1:0] left_count[0:LISTS-1];
  reg [COUNT_W-1:0] next_count[0:LISTS-1];
  reg push_bypass;
  integer target;
  integer source;

  always @* begin
    for (list = 0; list < LISTS; list = list + 1) begin
      left_count[list] = list_count_reg[list] - {{(COUNT_W - 1) {1'b0}}, depart[list]};
    end
    for (list = 0; list < LISTS; list = list + 1) begin
      next_count[list] = left_count[list] +
          {{(COUNT_W - 1) {1'b0}}, push_valid && push_list == list};
      for (source = 0; source < LISTS; source = source + 1) begin
        next_count[list] = next_count[list] + {{(COUNT_W - 1) {1'b0}},
            head_move[source] && head_move_to[source*LIST_W+:LIST_W] == list};
      end
    end
    push_bypass = push_valid && left_count[push_list] == {COUNT_W{1'b0}};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= {ENTRIES{1'b0}};
      headed_reg <= {ENTRIES{1'b0}};
      shared_reg <= {LISTS{1'b0}};
      bypass_expected_reg <= 1'b0;
      for (list = 0; list < LISTS; list = list + 1) begin
        list_count_reg[list] <= {COUNT_W{1'b0}};
        gap_reg[list] <= {GAP_W{1'b0}};
      end
    end else begin
      // Departures count against every waiting entry of their list
      for (id = 0; id < ENTRIES; id = id + 1) begin
        if (held_reg[id] && !headed_reg[id] && depart[list_reg[id]] &&
            wait_reg[id] != {WAIT_W{1'b1}})
          wait_reg[id] <= wait_reg[id] + 1'b1;
      end
      for (list = 0; list < LISTS; list = list + 1) begin
        if (head_valid[list]) headed_reg[head_id[list*ID_W+:ID_W]] <= 1'b1;
        if (head_take[list]) held_reg[head_id[list*ID_W+:ID_W]] <= 1'b0;
        list_count_reg[list] <= next_count[list];
      end
      for (list = 0; list < LISTS; list = list + 1) begin
        if (head_move[list]) begin
          list_reg[head_id[list*ID_W+:ID_W]]   <= head_move_to[list*LIST_W+:LIST_W];
          headed_reg[head_id[list*ID_W+:ID_W]] <= 1'b0;
          wait_reg[head_id[list*ID_W+:ID_W]]   <= {WAIT_W{1'b0}};
        end
      end
      if (push_valid) begin
        held_reg[push_id]   <= 1'b1;
        headed_reg[push_id] <= 1'b0;
        list_reg[push_id]   <= push_list;
        data_reg[push_id]   <= push_data;
        wait_reg[push_id]   <= {WAIT_W{1'b0}};
      end

      // Refill gaps, and whether the other list was without a head too
      for (list = 0; list < LISTS; list = list + 1) begin
        if (list_count_reg[list] != {COUNT_W{1'b0}} && !head_valid[list]) begin
          if (gap_reg[list] != {GAP_W{1'b1}}) gap_reg[list] <= gap_reg[list] + 1'b1;
          for (target = 0; target < LISTS; target = target + 1) begin
            if (target != list && list_count_reg[target] != {COUNT_W{1'b0}} && !head_valid[target])
              shared_reg[list] <= 1'b1;
          end
        end else begin
          gap_reg[list] <= {GAP_W{1'b0}};
          shared_reg[list] <= 1'b0;
        end
      end

      bypass_expected_reg <= push_bypass;
      bypass_list_reg <= push_list;
      bypass_id_reg <= push_id;
    end
  end

  // Properties
  integer other;

  always @* begin
    if (rst_n && started_reg) begin
      // nothing lost or duplicated
      assert (count == held_total);
      assert (busy == (held_total != {COUNT_W{1'b0}}));
      for (list = 0; list < LISTS; list = list + 1) begin
        if (head_valid[list]) begin
          assert (held_reg[head_id[list*ID_W+:ID_W]]);
          assert (list_reg[head_id[list*ID_W+:ID_W]] == list);
          // head data
          assert (head_data[list*WIDTH+:WIDTH] == data_reg[head_id[list*ID_W+:ID_W]]);
        end
        for (other = list + 1; other < LISTS; other = other + 1) begin
          if (head_valid[list] && head_valid[other])
            assert (head_id[list*ID_W+:ID_W] != head_id[other*ID_W+:ID_W]);
        end
`ifdef KN_PROOF_BOUNDS
        // refill bound
        assert (gap_reg[list] < (shared_reg[list] ? REFILL_SHARED : REFILL));
`endif
      end
`ifdef KN_PROOF_BOUNDS
      // order bound
      for (id = 0; id < ENTRIES; id = id + 1) begin
        if (held_reg[id] && !headed_reg[id]) assert (wait_reg[id] <= ORDER_BOUND);
      end
      // bypass: a push into an idle list is its head in the next cycle
      if (bypass_expected_reg) begin
        assert (head_valid[bypass_list_reg]);
        assert (head_id[bypass_list_reg*ID_W+:ID_W] == bypass_id_reg);
      end
`endif
    end
    if (!rst_n && was_reset_reg) begin
      assert (head_valid == {LISTS{1'b0}});
      assert (count == {COUNT_W{1'b0}});
    end
  end

  // Invariants of the store's state, which make the properties above
  // inductive: every held id sits in exactly one place of its own list (the
  // waiting bitmap, the pick register, the read in flight or the queue), the
  // RAM and the queue hold its pushed data, and the queue fills from place 0.
  localparam SOURCES = 5 + READS;
  localparam PLACES_W = $clog2(LISTS * SOURCES * ENTRIES + 1);
  wire [LISTS*SOURCES*ENTRIES-1:0] located;
  wire [READS-1:0] read_valid;
  wire [READS*LIST_W-1:0] read_list;
  wire [READS*ID_W-1:0] read_id;

  genvar port;
  generate
    for (port = 0; port < READS; port = port + 1) begin : g_port
      assign read_valid[port] = dut.g_port[port].read_valid_reg;
      assign read_list[port*LIST_W+:LIST_W] = dut.g_port[port].read_list_reg;
      assign read_id[port*ID_W+:ID_W] = dut.g_port[port].read_id_reg;
      integer held_id;

      always @* begin
        if (rst_n && started_reg) begin
          if (read_valid[port])
            assert (dut.g_port[port].ram.g_array.rdata_reg == data_reg[read_id[port*ID_W+:ID_W]]);
          for (held_id = 0; held_id < ENTRIES; held_id = held_id + 1) begin
            if (held_reg[held_id])
              assert (dut.g_port[port].ram.g_array.memory[held_id] == data_reg[held_id]);
          end
        end
      end
    end
  endgenerate

  genvar state_list;
  generate
    for (state_list = 0; state_list < LISTS; state_list = state_list + 1) begin : g_state
      localparam BASE = state_list * SOURCES * ENTRIES;
      wire [2:0] place_valid = dut.g_list[state_list].place_valid_reg;
      wire [ID_W-1:0] place_id_0 = dut.g_list[state_list].place_id_reg[0];
      wire [ID_W-1:0] place_id_1 = dut.g_list[state_list].place_id_reg[1];
      wire [ID_W-1:0] place_id_2 = dut.g_list[state_list].place_id_reg[2];
      wire [WIDTH-1:0] place_data_1 = dut.g_list[state_list].place_data_reg[1];
      wire [WIDTH-1:0] place_data_2 = dut.g_list[state_list].place_data_reg[2];
      wire pick_valid = dut.g_list[state_list].pick_valid_reg;
      wire [ID_W-1:0] pick_id = dut.g_list[state_list].pick_id_reg;
      wire [COUNT_W-1:0] list_held = dut.g_list[state_list].held_reg;
      wire [READS-1:0] in_flight;
      reg [PLACES_W-1:0] located_count;
      integer position;

      assign located[BASE+:ENTRIES] = dut.g_list[state_list].waiting_reg[ENTRIES-1:0];
      assign located[BASE+ENTRIES+:ENTRIES] = {{(ENTRIES - 1) {1'b0}}, pick_valid} << pick_id;
      assign located[BASE+2*ENTRIES+:ENTRIES] = {{(ENTRIES - 1) {1'b0}}, place_valid[2]} <<
          place_id_2;
      assign located[BASE+3*ENTRIES+:ENTRIES] = {{(ENTRIES - 1) {1'b0}}, place_valid[0]} <<
          place_id_0;
      assign located[BASE+4*ENTRIES+:ENTRIES] = {{(ENTRIES - 1) {1'b0}}, place_valid[1]} <<
          place_id_1;
      for (port = 0; port < READS; port = port + 1) begin : g_flight
        assign in_flight[port] = read_valid[port] && read_list[port*LIST_W+:LIST_W] == state_list;
        assign located[BASE+(5+port)*ENTRIES+:ENTRIES] =
            {{(ENTRIES - 1) {1'b0}}, in_flight[port]} << read_id[port*ID_W+:ID_W];
      end

      always @* begin
        located_count = {PLACES_W{1'b0}};
        for (position = 0; position < SOURCES * ENTRIES; position = position + 1) begin
          located_count = located_count + {{(PLACES_W - 1) {1'b0}}, located[BASE+position]};
        end
        if (rst_n && started_reg) begin
          assert (place_valid[1] ? place_valid[0] : !place_valid[2]);
          assert (!(in_flight != {READS{1'b0}} && place_valid[2]));
          assert ((in_flight & (in_flight - 1'b1)) == {READS{1'b0}});
          assert (list_held == list_count_reg[state_list]);
          assert ({{(PLACES_W - COUNT_W) {1'b0}}, list_held} == located_count);
          if (place_valid[1]) assert (place_data_1 == data_reg[place_id_1]);
          if (place_valid[2]) assert (place_data_2 == data_reg[place_id_2]);
        end
      end
    end
  endgenerate

  reg [PLACES_W-1:0] places_of_id;
  integer source_index;

  always @* begin
    if (rst_n && started_reg) begin
      assert (dut.count_reg == held_total);
      for (id = 0; id < ENTRIES; id = id + 1) begin
        places_of_id = {PLACES_W{1'b0}};
        for (list = 0; list < LISTS; list = list + 1) begin
          for (source_index = 0; source_index < SOURCES; source_index = source_index + 1) begin
            places_of_id = places_of_id +
                {{(PLACES_W - 1) {1'b0}}, located[(list*SOURCES+source_index)*ENTRIES+id]};
          end
        end
        assert (places_of_id == {{(PLACES_W - 1) {1'b0}}, held_reg[id]});
        if (held_reg[id]) begin
          for (list = 0; list < LISTS; list = list + 1) begin
            for (source_index = 0; source_index < SOURCES; source_index = source_index + 1) begin
              if (located[(list*SOURCES+source_index)*ENTRIES+id]) assert (list_reg[id] == list);
            end
          end
        end
      end
    end
  end

  // Covers
  reg depart_reg;
  reg depart_twice_reg;

  always @(posedge clk) begin
    depart_reg <= rst_n && depart[0];
    depart_twice_reg <= rst_n && depart[0] && depart_reg;
  end

  always @* begin
    if (rst_n && started_reg) begin
      cover_take : cover (head_take != {LISTS{1'b0}});
      cover_move : cover (head_move != {LISTS{1'b0}});
      cover_refill : cover (head_valid[0] && gap_reg[0] != {GAP_W{1'b0}});
      cover_bypass : cover (bypass_expected_reg && head_valid[bypass_list_reg]);
      cover_departures_in_a_row : cover (depart[0] && depart_twice_reg);
      cover_full : cover (count == ENTRIES);
      cover_one_list_busy :
      cover (push_valid && push_list == 0 && depart[0] && head_move[1] &&
                                  head_move_to[LIST_W+:LIST_W] == 0);
    end
    cover_reset_with_entries : cover (started_reg && !rst_n && count != {COUNT_W{1'b0}});
  end

endmodule

// Store of one entry per requester, kept in LISTS ready lists
//
// Each list holds its waiting entries as a bitmap and picks them round robin
// by id, with a two-level find-first that starts above the id it picked last.
// A picked id waits in a register of its list for a read of the data RAM,
// which has READS copies (1 or 2) and so READS reads a cycle, and a list
// without a head goes first. The data lands in a three-place queue of flops
// whose first place is the head, so a list can lose a head every cycle while
// its reads keep up.
module kn_ready_lists #(
    parameter ENTRIES = 512,
    parameter LISTS   = 4,
    parameter WIDTH   = 74,
    parameter ID_W    = $clog2(ENTRIES),
    parameter LIST_W  = (LISTS > 1) ? $clog2(LISTS) : 1,
    parameter READS   = 1
) (
    input                     clk,
    input                     rst_n,
    input                     push_valid,
    input  [        ID_W-1:0] push_id,
    input  [      LIST_W-1:0] push_list,
    input  [       WIDTH-1:0] push_data,
    output [       LISTS-1:0] head_valid,
    output [  LISTS*ID_W-1:0] head_id,
    output [ LISTS*WIDTH-1:0] head_data,
    input  [       LISTS-1:0] head_take,
    input  [       LISTS-1:0] head_move,
    input  [LISTS*LIST_W-1:0] head_move_to,
    output [          ID_W:0] count,
    output                    busy
);

  localparam GROUP_SIZE = (ENTRIES < 32) ? ENTRIES : 32;
  localparam GROUPS = (ENTRIES + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam PADDED = GROUPS * GROUP_SIZE;
  localparam BIT_W = (GROUP_SIZE > 1) ? $clog2(GROUP_SIZE) : 1;
  localparam GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam COUNT_W = ID_W + 1;
  localparam PLACES = 3;
  localparam LAST_ENTRY = ENTRIES - 1;
  localparam [ID_W-1:0] LAST_ID = LAST_ENTRY[ID_W-1:0];

  // Lowest set bit, by a prefix OR
  function automatic [GROUP_SIZE-1:0] first_bit;
    input [GROUP_SIZE-1:0] bits;
    reg [GROUP_SIZE-1:0] below;
    reg [GROUP_SIZE-1:0] earlier;
    integer step;
    begin
      below = bits;
      for (step = 1; step < GROUP_SIZE; step = step * 2) below = below | (below << step);
      earlier = {GROUP_SIZE{1'b0}};
      for (step = 1; step < GROUP_SIZE; step = step + 1) earlier[step] = below[step-1];
      first_bit = bits & ~earlier;
    end
  endfunction

  function automatic [GROUPS-1:0] first_group;
    input [GROUPS-1:0] groups;
    reg [GROUPS-1:0] below;
    reg [GROUPS-1:0] earlier;
    integer step;
    begin
      below = groups;
      for (step = 1; step < GROUPS; step = step * 2) below = below | (below << step);
      earlier = {GROUPS{1'b0}};
      for (step = 1; step < GROUPS; step = step + 1) earlier[step] = below[step-1];
      first_group = groups & ~earlier;
    end
  endfunction

  function automatic [BIT_W-1:0] bit_index;
    input [GROUP_SIZE-1:0] onehot;
    integer position;
    begin
      bit_index = {BIT_W{1'b0}};
      for (position = 0; position < GROUP_SIZE; position = position + 1) begin
        if (onehot[position]) bit_index = bit_index | position[BIT_W-1:0];
      end
    end
  endfunction

  function automatic [GROUP_W-1:0] group_index;
    input [GROUPS-1:0] onehot;
    integer position;
    begin
      group_index = {GROUP_W{1'b0}};
      for (position = 0; position < GROUPS; position = position + 1) begin
        if (onehot[position]) group_index = group_index | position[GROUP_W-1:0];
      end
    end
  endfunction

  // Departures and joins
  wire [LISTS-1:0] depart = head_take | head_move;
  wire [LISTS*LISTS-1:0] move_here;  // [target*LISTS + source]
  wire [LISTS-1:0] push_here;
  wire [PADDED-1:0] push_decoded;
  wire [LISTS*PADDED-1:0] head_decoded;

  genvar list;
  genvar source;
  generate
    for (list = 0; list < LISTS; list = list + 1) begin : g_join
      localparam [LIST_W-1:0] LIST_INDEX = list;
      assign push_here[list] = push_valid && (push_list == LIST_INDEX);
      for (source = 0; source < LISTS; source = source + 1) begin : g_source
        assign move_here[list*LISTS+source] = head_move[source] &&
            (head_move_to[source*LIST_W+:LIST_W] == LIST_INDEX);
      end
      assign head_decoded[list*PADDED+:PADDED] =
          {{(PADDED - 1) {1'b0}}, head_valid[list]} << head_id[list*ID_W+:ID_W];
    end
  endgenerate

  assign push_decoded = {{(PADDED - 1) {1'b0}}, 1'b1} << push_id;

  // Data RAM: one copy a read port, every copy written by the push. Each
  // port grants one list a cycle, lists without a head first, and a list
  // granted by port 0 is not offered to port 1.
  wire [LISTS-1:0] urgent_request;
  wire [LISTS-1:0] normal_request;
  wire [LISTS*ID_W-1:0] pick_ids;
  wire [READS*LISTS-1:0] port_grant;
  wire [LISTS-1:0] read_grant;
  wire [READS-1:0] read_valid;
  wire [READS*LIST_W-1:0] read_list;
  wire [READS*ID_W-1:0] read_id;
  wire [READS*WIDTH-1:0] read_data;

  genvar port;
  generate
    for (port = 0; port < READS; port = port + 1) begin : g_port
      wire [LISTS-1:0] offered;
      wire [LISTS-1:0] urgent = urgent_request & offered;
      wire [LISTS-1:0] normal = normal_request & offered;
      wire [LISTS-1:0] urgent_grant;
      wire [LISTS-1:0] normal_grant;
      wire [LIST_W-1:0] urgent_index;
      wire [LIST_W-1:0] normal_index;
      wire urgent_any = |urgent;
      wire normal_any = |normal;
      wire [LISTS-1:0] grant = urgent_any ? urgent_grant : normal_grant;
      wire [LIST_W-1:0] grant_index = urgent_any ? urgent_index : normal_index;
      wire read_enable = urgent_any || normal_any;
      reg [ID_W-1:0] read_address;
      reg read_valid_reg;
      reg [LIST_W-1:0] read_list_reg;
      reg [ID_W-1:0] read_id_reg;
      integer granted;

      if (port == 0) begin : g_first
        assign offered = {LISTS{1'b1}};
      end else begin : g_second
        assign offered = ~port_grant[LISTS-1:0];
      end

      kn_rr_arb #(
          .N(LISTS)
      ) urgent_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (urgent),
          .grant      (urgent_grant),
          .grant_index(urgent_index),
          .advance    (urgent_any)
      );

      kn_rr_arb #(
          .N(LISTS)
      ) normal_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (normal),
          .grant      (normal_grant),
          .grant_index(normal_index),
          .advance    (normal_any && !urgent_any)
      );

      always @* begin
        read_address = {ID_W{1'b0}};
        for (granted = 0; granted < LISTS; granted = granted + 1) begin
          if (grant[granted]) read_address = read_address | pick_ids[granted*ID_W+:ID_W];
        end
      end

      kn_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(ENTRIES)
      ) ram (
          .clk  (clk),
          .wen  (push_valid),
          .waddr(push_id),
          .wdata(push_data),
          .ren  (read_enable),
          .raddr(read_address),
          .rdata(read_data[port*WIDTH+:WIDTH])
      );

      always @(posedge clk) begin
        if (!rst_n) begin
          read_valid_reg <= 1'b0;
        end else begin
          read_valid_reg <= read_enable;
        end
        read_list_reg <= grant_index;
        read_id_reg   <= read_address;
      end

      assign port_grant[port*LISTS+:LISTS] = grant;
      assign read_valid[port] = read_valid_reg;
      assign read_list[port*LIST_W+:LIST_W] = read_list_reg;
      assign read_id[port*ID_W+:ID_W] = read_id_reg;
    end

    if (READS > 1) begin : g_two_grants
      assign read_grant = port_grant[LISTS-1:0] | port_grant[LISTS+:LISTS];
    end else begin : g_one_grant
      assign read_grant = port_grant[LISTS-1:0];
    end
  endgenerate

  // Entries held
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg busy_reg;
  integer take_index;

  always @* begin
    count_next = count_reg + {{(COUNT_W - 1) {1'b0}}, push_valid};
    for (take_index = 0; take_index < LISTS; take_index = take_index + 1) begin
      count_next = count_next - {{(COUNT_W - 1) {1'b0}}, head_take[take_index]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
      busy_reg  <= 1'b0;
    end else begin
      count_reg <= count_next;
      busy_reg  <= (count_next != {COUNT_W{1'b0}});
    end
  end

  assign count = count_reg;
  assign busy  = busy_reg;

  // One list
  generate
    for (list = 0; list < LISTS; list = list + 1) begin : g_list
      localparam [LIST_W-1:0] LIST_INDEX = list;

      // Entries of the list, and whether it is empty once its head leaves
      reg [COUNT_W-1:0] held_reg;
      wire [LISTS-1:0] moves_in = move_here[list*LISTS+:LISTS];
      wire               emptied = (held_reg == {COUNT_W{1'b0}}) ||
          ((held_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1}) && depart[list]);
      reg [COUNT_W-1:0] arrivals;
      wire [COUNT_W-1:0] change = arrivals - {{(COUNT_W - 1) {1'b0}}, depart[list]};
      wire [COUNT_W-1:0] held_next = held_reg + change;
      integer join_index;

      // Joins of the cycle
      always @* begin
        arrivals = {{(COUNT_W - 1) {1'b0}}, push_here[list]};
        for (join_index = 0; join_index < LISTS; join_index = join_index + 1) begin
          arrivals = arrivals + {{(COUNT_W - 1) {1'b0}}, moves_in[join_index]};
        end
      end

      // Bypass of an emptied list: the push first, else the lowest move
      wire [LISTS-1:0] first_move = moves_in & (~moves_in + 1'b1);
      wire bypass_push = emptied && push_here[list];
      wire [LISTS-1:0] bypass_move = (emptied && !push_here[list]) ? first_move : {LISTS{1'b0}};
      wire bypass = bypass_push || (bypass_move != {LISTS{1'b0}});
      reg [ID_W-1:0] bypass_id;
      reg [WIDTH-1:0] bypass_data;
      integer bypass_source;

      always @* begin
        bypass_id   = push_id;
        bypass_data = push_data;
        if (!push_here[list]) begin
          bypass_id   = {ID_W{1'b0}};
          bypass_data = {WIDTH{1'b0}};
          for (bypass_source = 0; bypass_source < LISTS; bypass_source = bypass_source + 1) begin
            if (first_move[bypass_source]) begin
              bypass_id   = bypass_id | head_id[bypass_source*ID_W+:ID_W];
              bypass_data = bypass_data | head_data[bypass_source*WIDTH+:WIDTH];
            end
          end
        end
      end

      // Joins to the waiting bitmap
      wire [LISTS-1:0] moves_waiting = moves_in & ~bypass_move;
      reg [PADDED-1:0] join_bits;
      integer move_source;

      always @* begin
        join_bits = (push_here[list] && !bypass_push) ? push_decoded : {PADDED{1'b0}};
        for (move_source = 0; move_source < LISTS; move_source = move_source + 1) begin
          if (moves_waiting[move_source])
            join_bits = join_bits | head_decoded[move_source*PADDED+:PADDED];
        end
      end

      // Search: above the last pick in its group, then later groups, then from zero
      reg [PADDED-1:0] waiting_reg;
      reg [ID_W-1:0] last_reg;
      reg pick_valid_reg;
      reg [ID_W-1:0] pick_id_reg;
      wire [GROUP_W-1:0] last_group;
      wire [BIT_W-1:0] last_bit;
      reg [GROUPS-1:0] group_any;
      reg [GROUPS-1:0] later_groups;
      reg [GROUPS-1:0] last_group_onehot;
      reg [GROUP_SIZE-1:0] near_bits;
      reg [GROUP_SIZE-1:0] far_bits;
      reg [GROUP_SIZE-1:0] wrap_bits;
      reg [GROUP_SIZE-1:0] chosen_bits;
      reg [GROUPS-1:0] far_onehot;
      reg [GROUPS-1:0] wrap_onehot;
      reg [GROUPS-1:0] chosen_group;
      reg [GROUP_SIZE-1:0] chosen_bit;
      reg near_any;
      reg far_any;
      reg found;
      wire [ID_W-1:0] found_id;
      reg [PADDED-1:0] found_bits;
      integer group;
      integer position;

      if (GROUPS > 1) begin : g_split
        assign last_group = last_reg[ID_W-1:BIT_W];
        assign last_bit   = last_reg[BIT_W-1:0];
        assign found_id   = {group_index(chosen_group), bit_index(chosen_bit)};
      end else begin : g_single
        assign last_group = 1'b0;
        assign last_bit   = last_reg[BIT_W-1:0];
        assign found_id   = bit_index(chosen_bit);
      end

      always @* begin
        near_bits = {GROUP_SIZE{1'b0}};
        far_bits  = {GROUP_SIZE{1'b0}};
        wrap_bits = {GROUP_SIZE{1'b0}};
        for (group = 0; group < GROUPS; group = group + 1) begin
          group_any[group] = |waiting_reg[group*GROUP_SIZE+:GROUP_SIZE];
          later_groups[group] = (group[GROUP_W-1:0] > last_group);
          last_group_onehot[group] = (group[GROUP_W-1:0] == last_group);
        end
        for (group = 0; group < GROUPS; group = group + 1) begin
          if (last_group_onehot[group]) near_bits = waiting_reg[group*GROUP_SIZE+:GROUP_SIZE];
        end
        for (position = 0; position < GROUP_SIZE; position = position + 1) begin
          if (position <= last_bit) near_bits[position] = 1'b0;
        end
        near_any = |near_bits;
        far_any = |(group_any & later_groups);
        far_onehot = first_group(group_any & later_groups);
        wrap_onehot = first_group(group_any);
        for (group = 0; group < GROUPS; group = group + 1) begin
          if (far_onehot[group]) far_bits = far_bits | waiting_reg[group*GROUP_SIZE+:GROUP_SIZE];
          if (wrap_onehot[group]) wrap_bits = wrap_bits | waiting_reg[group*GROUP_SIZE+:GROUP_SIZE];
        end
        if (near_any) begin
          chosen_group = last_group_onehot;
          chosen_bits  = near_bits;
        end else if (far_any) begin
          chosen_group = far_onehot;
          chosen_bits  = far_bits;
        end else begin
          chosen_group = wrap_onehot;
          chosen_bits  = wrap_bits;
        end
        chosen_bit = first_bit(chosen_bits);
        found = |group_any;
        for (group = 0; group < GROUPS; group = group + 1) begin
          found_bits[group*GROUP_SIZE+:GROUP_SIZE] =
              chosen_group[group] ? chosen_bit : {GROUP_SIZE{1'b0}};
        end
      end

      // Pick register: refilled from the search when empty or read
      wire pick_load = !pick_valid_reg || read_grant[list];
      wire pick_take = pick_load && found;

      always @(posedge clk) begin
        if (!rst_n) begin
          waiting_reg    <= {PADDED{1'b0}};
          last_reg       <= LAST_ID;
          pick_valid_reg <= 1'b0;
          held_reg       <= {COUNT_W{1'b0}};
        end else begin
          waiting_reg <= (waiting_reg & ~(pick_take ? found_bits : {PADDED{1'b0}})) | join_bits;
          if (pick_take) last_reg <= found_id;
          if (pick_load) pick_valid_reg <= found;
          held_reg <= held_next;
        end
        if (pick_take) pick_id_reg <= found_id;
      end

      assign pick_ids[list*ID_W+:ID_W] = pick_id_reg;

      // Queue of read entries; place 0 is the head
      reg [PLACES-1:0] place_valid_reg;
      reg [ID_W-1:0] place_id_reg[0:PLACES-1];
      reg [WIDTH-1:0] place_data_reg[0:PLACES-1];
      reg arriving_read;
      reg [ID_W-1:0] read_arrival_id;
      reg [WIDTH-1:0] read_arrival_data;
      integer arrival_port;

      always @* begin
        arriving_read = 1'b0;
        read_arrival_id = {ID_W{1'b0}};
        read_arrival_data = {WIDTH{1'b0}};
        for (arrival_port = 0; arrival_port < READS; arrival_port = arrival_port + 1) begin
          if (read_valid[arrival_port] && read_list[arrival_port*LIST_W+:LIST_W] == LIST_INDEX)
          begin
            arriving_read = 1'b1;
            read_arrival_id = read_arrival_id | read_id[arrival_port*ID_W+:ID_W];
            read_arrival_data = read_arrival_data | read_data[arrival_port*WIDTH+:WIDTH];
          end
        end
      end

      wire arriving = arriving_read || bypass;
      wire [ID_W-1:0] arriving_id = arriving_read ? read_arrival_id : bypass_id;
      wire [WIDTH-1:0] arriving_data = arriving_read ? read_arrival_data : bypass_data;
      reg [PLACES-1:0] kept_valid;
      reg [PLACES-1:0] place_fill;
      integer place;

      always @* begin
        for (place = 0; place < PLACES; place = place + 1) begin
          if (place + 1 < PLACES)
            kept_valid[place] = depart[list] ? place_valid_reg[place+1] : place_valid_reg[place];
          else kept_valid[place] = !depart[list] && place_valid_reg[place];
        end
        for (place = 0; place < PLACES; place = place + 1) begin
          if (place == 0) place_fill[place] = arriving && !kept_valid[0];
          else place_fill[place] = arriving && kept_valid[place-1] && !kept_valid[place];
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          place_valid_reg <= {PLACES{1'b0}};
        end else begin
          place_valid_reg <= kept_valid | place_fill;
        end
        for (place = 0; place < PLACES; place = place + 1) begin
          if (place_fill[place]) begin
            place_id_reg[place]   <= arriving_id;
            place_data_reg[place] <= arriving_data;
          end else if (depart[list] && place + 1 < PLACES) begin
            place_id_reg[place]   <= place_id_reg[(place+1)%PLACES];
            place_data_reg[place] <= place_data_reg[(place+1)%PLACES];
          end
        end
      end

      // Read requests: without a head first, else while the queue has room
      assign urgent_request[list] = pick_valid_reg && !place_valid_reg[0] && !arriving_read;
      assign normal_request[list] = pick_valid_reg && !place_valid_reg[PLACES-1] &&
          !(place_valid_reg[PLACES-2] && arriving_read);

      assign head_valid[list] = place_valid_reg[0];
      assign head_id[list*ID_W+:ID_W] = place_id_reg[0];
      assign head_data[list*WIDTH+:WIDTH] = place_data_reg[0];
    end
  endgenerate

endmodule

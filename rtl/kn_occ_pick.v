// Lookup pick of the occurrence unit: bank picks, places and the aged step slot
`include "kn_defs.vh"

// Each cache bank picks on its own, round robin among the step list heads
// whose high line is in the bank and the LF list heads of both lanes for the
// bank, and only a head whose ports are all open this cycle. A pick takes
// its places at once, a two-bucket step both of them, and its low half goes
// later, from a pending register, ahead of that bank's other picks. A step
// that has waited AGE cycles leaves its list for the one aged slot, which
// takes each of its places as that port is open and sends the step once it
// holds them all.
module kn_occ_pick #(
    parameter CONTEXTS = 512,
    parameter SLOT_W   = $clog2(CONTEXTS) + 2,
    parameter ID_W     = $clog2(CONTEXTS)
) (
    input  wire                              clk,
    input  wire                              rst_n,
    // ports that this cycle's picks may take places on
    input  wire [             `KN_PORTS-1:0] port_open,
    output wire [`KN_PICK_PLACES_W*`KN_PORTS-1:0] rsv_count,
    // ports that a head or the aged slot waited for last cycle while closed
    output wire [             `KN_PORTS-1:0] picks_waiting,
    // step list heads, one list per port
    input  wire [             `KN_PORTS-1:0] step_valid,
    input  wire [        `KN_PORTS*ID_W-1:0] step_id,
    input  wire [             `KN_PORTS-1:0] step_two,
    input  wire [`KN_PORTS*`KN_LINE_W-1:0] step_low_line,
    input  wire [`KN_PORTS*`KN_LINE_W-1:0] step_high_line,
    input  wire [           2*`KN_PORTS-1:0] step_low_port,
    input  wire [           2*`KN_PORTS-1:0] step_high_port,
    input  wire [             `KN_PORTS-1:0] step_old,
    output wire [             `KN_PORTS-1:0] step_take,
    output wire [             `KN_PORTS-1:0] step_move,
    output wire [           2*`KN_PORTS-1:0] step_move_to,
    // LF list heads, index 8 * lane + 4 * bank + port
    input  wire [                      15:0] lf_valid,
    input  wire [               16*ID_W-1:0] lf_walk,
    input  wire [         16*`KN_LINE_W-1:0] lf_line,
    output wire [                      15:0] lf_take,
    // bucket lookups, one port per cache bank (bank = line bit 0)
    output wire [                       1:0] m_lk_valid,
    input  wire [                       1:0] m_lk_ready,
    output wire [          2*`KN_LINE_W-1:0] m_lk_line,
    output wire [              2*SLOT_W-1:0] m_lk_slot
);

  localparam PORTS = `KN_PORTS;
  localparam LINE_W = `KN_LINE_W;
  localparam PLACES_W = `KN_PICK_PLACES_W;
  localparam HEADS = 12;
  localparam LOOKUP_W = LINE_W + SLOT_W;

  // Bit i is set when a bit below i is set: a prefix OR shifted by one, so
  // the bits above the lowest set bit
  function automatic [2*HEADS-1:0] earlier_doubled;
    input [2*HEADS-1:0] bits;
    reg [2*HEADS-1:0] below;
    integer step;
    begin
      below = bits;
      for (step = 1; step < 2 * HEADS; step = step * 2) below = below | (below << step);
      earlier_doubled = below << 1;
    end
  endfunction

  function automatic [HEADS-1:0] earlier_heads;
    input [HEADS-1:0] bits;
    reg [HEADS-1:0] below;
    integer step;
    begin
      below = bits;
      for (step = 1; step < HEADS; step = step * 2) below = below | (below << step);
      earlier_heads = below << 1;
    end
  endfunction

  genvar bank;
  genvar list;
  genvar port;
  genvar low;

  // Ports of the step heads
  wire [PORTS-1:0] step_high_bank;
  wire [PORTS-1:0] step_low_bank;
  wire [PORTS-1:0] step_open;
  wire [PORTS-1:0] step_other_open;
  wire [2*PORTS-1:0] step_other;

  generate
    for (list = 0; list < PORTS; list = list + 1) begin : g_step
      localparam [1:0] OWN = list;
      wire [1:0] low_port = step_low_port[2*list+:2];
      wire [1:0] high_port = step_high_port[2*list+:2];
      assign step_high_bank[list] = step_high_line[list*LINE_W];
      assign step_low_bank[list] = step_low_line[list*LINE_W];
      assign step_open[list] = port_open[high_port] && (!step_two[list] || port_open[low_port]);
      assign step_other[2*list+:2] = (low_port == OWN) ? high_port : low_port;
      assign step_other_open[list] = port_open[step_other[2*list+:2]];
    end
  endgenerate

  // Pending low halves: pending[2 * picker + bank] holds the low half of a
  // step that bank picker picked, to be sent in bank. A bank picks a
  // two-bucket step only while its own register for the low half's bank is
  // free, so no decision depends on the other bank's.
  wire [3:0] pending_valid;
  wire [4*ID_W-1:0] pending_id;
  wire [4*LINE_W-1:0] pending_line;

  // Aged slot
  reg slot_valid_reg;
  reg [ID_W-1:0] slot_id_reg;
  reg slot_two_reg;
  reg [LINE_W-1:0] slot_low_line_reg;
  reg [LINE_W-1:0] slot_high_line_reg;
  reg [1:0] slot_low_port_reg;
  reg [1:0] slot_high_port_reg;
  reg slot_low_held_reg;
  reg slot_high_held_reg;
  reg slot_low_sent_reg;
  reg slot_high_sent_reg;

  wire slot_holds_all = slot_high_held_reg && (!slot_two_reg || slot_low_held_reg);
  wire slot_take_high = slot_valid_reg && !slot_high_held_reg && port_open[slot_high_port_reg];
  wire slot_take_low = slot_valid_reg && slot_two_reg && !slot_low_held_reg &&
      port_open[slot_low_port_reg];

  // Aged slot. An old head leaves its list for the slot while the slot is
  // free; the others wait in their lists, where the banks may pick them.
  wire [PORTS-1:0] slot_request = {PORTS{!slot_valid_reg}} & step_valid & step_old;
  wire [PORTS-1:0] slot_load;
  wire [1:0] slot_index;

  // Bank picks
  wire [1:0] lookup_ready;
  wire [1:0] lookup_valid;
  wire [2*LOOKUP_W-1:0] lookup_data;
  wire [2*HEADS-1:0] grant;
  wire [1:0] pending_send_own;
  wire [1:0] pending_send_cross;
  wire [1:0] slot_send_high;
  wire [1:0] slot_send_low;

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      localparam OTHER = 1 - bank;
      localparam [0:0] BANK_BIT = bank;

      // Sends that need no places: pending low halves and the aged slot
      wire own_pending = pending_valid[2*bank+bank];
      wire cross_pending = pending_valid[2*OTHER+bank];
      wire high_here = slot_valid_reg && slot_holds_all && !slot_high_sent_reg &&
          (slot_high_line_reg[0] == BANK_BIT);
      wire low_here = slot_valid_reg && slot_two_reg && slot_holds_all && !slot_low_sent_reg &&
          (slot_low_line_reg[0] == BANK_BIT);
      wire busy_sending = cross_pending || own_pending || high_here || low_here;

      // Heads: step lists 0 to 3, then LF lists of lane 0 and lane 1 by port
      wire [HEADS-1:0] request;
      wire [HEADS-1:0] choice;

      // Two-bucket heads take the bank's pending register for their low
      // half's bank in turn, so one of them never loses it to the others
      // while it waits for the register to free. The turn is worked out from
      // the heads alone and passes on when its head is picked or its ports
      // are closed, to keep the open bits off the turn. The head that the
      // aged slot takes is not offered.
      wire [PORTS-1:0] here;
      wire [PORTS-1:0] ready_one;
      wire [2*PORTS-1:0] wants_two;
      wire [2*PORTS-1:0] turn_two;

      for (list = 0; list < PORTS; list = list + 1) begin : g_step_ready
        assign here[list] = step_valid[list] && (step_high_bank[list] == BANK_BIT) &&
            !slot_load[list];
        assign ready_one[list] = here[list] && !step_two[list] && step_open[list];
        assign wants_two[list] = here[list] && step_two[list] && !step_low_bank[list];
        assign wants_two[PORTS+list] = here[list] && step_two[list] && step_low_bank[list];
      end

      for (low = 0; low < 2; low = low + 1) begin : g_pending_turn
        wire [1:0] turn_index;
        wire unused_turn_index = &{1'b0, turn_index};

        kn_rr_arb #(
            .N(PORTS)
        ) u_turn_arb (
            .clk        (clk),
            .rst_n      (rst_n),
            .req        (wants_two[low*PORTS+:PORTS]),
            .grant      (turn_two[low*PORTS+:PORTS]),
            .grant_index(turn_index),
            .advance    ((turn_two[low*PORTS+:PORTS] & (choice[PORTS-1:0] | ~step_open)) !=
                         {PORTS{1'b0}})
        );
      end

      assign request[PORTS-1:0] = ready_one | (step_open &
          ((turn_two[PORTS-1:0] & {PORTS{!pending_valid[2*bank]}}) |
           (turn_two[PORTS+:PORTS] & {PORTS{!pending_valid[2*bank+1]}})));
      for (port = 0; port < PORTS; port = port + 1) begin : g_lf_request
        assign request[PORTS+port] = lf_valid[4*bank+port] && port_open[port];
        assign request[2*PORTS+port] = lf_valid[8+4*bank+port] && port_open[port];
      end

      // Sends that need no places go first, in turn among themselves, except
      // that the bank's cycle right after one of them goes to the heads.
      // Pending halves and aged steps could otherwise take every cycle of the
      // bank. The turn does not look at the heads, to keep the open bits off
      // this path.
      reg priority_last_reg;
      wire send_ok = lookup_ready[bank] && !priority_last_reg;
      wire priority_send = send_ok && busy_sending;
      wire pick = lookup_ready[bank] && !priority_send;
      wire [2:0] send_turn;
      wire [1:0] send_index;
      wire unused_send_index = &{1'b0, send_index};

      kn_rr_arb #(
          .N(3)
      ) u_send_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        ({high_here || low_here, own_pending, cross_pending}),
          .grant      (send_turn),
          .grant_index(send_index),
          .advance    (send_ok)
      );

      assign pending_send_cross[bank] = send_ok && send_turn[0];
      assign pending_send_own[bank] = send_ok && send_turn[1];
      assign slot_send_high[bank] = send_ok && send_turn[2] && high_here;
      assign slot_send_low[bank] = send_ok && send_turn[2] && !high_here && low_here;

      always @(posedge clk) begin
        if (!rst_n) priority_last_reg <= 1'b0;
        else if (lookup_ready[bank]) priority_last_reg <= priority_send;
      end

      // Round robin over the heads. The requests at or above the pointer
      // and then all of them are searched as one doubled vector by a
      // prefix OR, because the open bits arrive late in the cycle.
      reg [HEADS-1:0] above_reg;
      wire [HEADS-1:0] offered = request & {HEADS{pick}};
      wire [2*HEADS-1:0] doubled = {offered, offered & above_reg};
      wire [2*HEADS-1:0] first = doubled & ~earlier_doubled(doubled);

      assign choice = first[HEADS-1:0] | first[2*HEADS-1:HEADS];

      always @(posedge clk) begin
        if (!rst_n) above_reg <= {HEADS{1'b1}};
        else if (choice != {HEADS{1'b0}}) above_reg <= earlier_heads(choice);
      end

      assign grant[bank*HEADS+:HEADS] = choice;

      // The lookup into the bank's skid buffer, an AND-OR over the one-hot
      // choice
      reg [LINE_W-1:0] head_line;
      reg [SLOT_W-1:0] head_slot;
      integer entry;

      always @* begin
        head_line = {LINE_W{1'b0}};
        head_slot = {SLOT_W{1'b0}};
        for (entry = 0; entry < PORTS; entry = entry + 1) begin
          head_line = head_line | ({LINE_W{choice[entry]}} & step_high_line[entry*LINE_W+:LINE_W]);
          head_slot = head_slot | ({SLOT_W{choice[entry]}} & {1'b0, step_id[entry*ID_W+:ID_W], 1'b1});
          head_line = head_line |
              ({LINE_W{choice[PORTS+entry]}} & lf_line[(4*bank+entry)*LINE_W+:LINE_W]) |
              ({LINE_W{choice[2*PORTS+entry]}} & lf_line[(8+4*bank+entry)*LINE_W+:LINE_W]);
          head_slot = head_slot |
              ({SLOT_W{choice[PORTS+entry]}} & {1'b1, lf_walk[(4*bank+entry)*ID_W+:ID_W], 1'b1}) |
              ({SLOT_W{choice[2*PORTS+entry]}} & {1'b1, lf_walk[(8+4*bank+entry)*ID_W+:ID_W], 1'b1});
        end
      end

      wire pending_pick = pending_send_cross[bank] || pending_send_own[bank];
      localparam [1:0] CROSS_INDEX = 2 * OTHER + bank;
      localparam [1:0] OWN_INDEX = 3 * bank;
      wire [1:0] pending_index = pending_send_cross[bank] ? CROSS_INDEX : OWN_INDEX;
      wire slot_pick = slot_send_high[bank] || slot_send_low[bank];

      wire [LINE_W-1:0] line = pending_pick ? pending_line[pending_index*LINE_W+:LINE_W] :
          slot_send_high[bank] ? slot_high_line_reg :
          slot_send_low[bank] ? slot_low_line_reg : head_line;
      wire [SLOT_W-1:0] slot = pending_pick ?
          {1'b0, pending_id[pending_index*ID_W+:ID_W], 1'b0} :
          slot_pick ? {1'b0, slot_id_reg, slot_send_high[bank]} : head_slot;

      assign lookup_valid[bank] = pending_pick || slot_pick || (choice != {HEADS{1'b0}});
      assign lookup_data[bank*LOOKUP_W+:LOOKUP_W] = {line, slot};

      kn_skid #(
          .WIDTH(LOOKUP_W)
      ) u_lookup_skid (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(lookup_valid[bank]),
          .s_ready(lookup_ready[bank]),
          .s_data (lookup_data[bank*LOOKUP_W+:LOOKUP_W]),
          .m_valid(m_lk_valid[bank]),
          .m_ready(m_lk_ready[bank]),
          .m_data ({m_lk_line[bank*LINE_W+:LINE_W], m_lk_slot[bank*SLOT_W+:SLOT_W]})
      );
    end
  endgenerate

  // Heads picked
  wire [PORTS-1:0] step_picked = grant[PORTS-1:0] | grant[HEADS+:PORTS];

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_lf_take
      for (port = 0; port < PORTS; port = port + 1) begin : g_port
        assign lf_take[4*bank+port] = grant[bank*HEADS+PORTS+port];
        assign lf_take[8+4*bank+port] = grant[bank*HEADS+2*PORTS+port];
      end
    end
  endgenerate

  // Pending low halves of the steps picked this cycle, by picker and the
  // bank of the low half
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_pending_picker
      for (low = 0; low < 2; low = low + 1) begin : g_pending_low
        localparam [0:0] LOW_BIT = low;
        wire [PORTS-1:0] picked = grant[bank*HEADS+:PORTS] & step_two &
            (LOW_BIT ? step_low_bank : ~step_low_bank);
        wire sent = (bank == low) ? pending_send_own[low] : pending_send_cross[low];
        reg valid_reg;
        reg [ID_W-1:0] id_reg;
        reg [LINE_W-1:0] line_reg;
        reg [ID_W-1:0] id;
        reg [LINE_W-1:0] line;
        integer entry;

        always @* begin
          id   = {ID_W{1'b0}};
          line = {LINE_W{1'b0}};
          for (entry = 0; entry < PORTS; entry = entry + 1) begin
            id   = id | ({ID_W{picked[entry]}} & step_id[entry*ID_W+:ID_W]);
            line = line | ({LINE_W{picked[entry]}} & step_low_line[entry*LINE_W+:LINE_W]);
          end
        end

        always @(posedge clk) begin
          if (!rst_n) valid_reg <= 1'b0;
          else if (picked != {PORTS{1'b0}}) valid_reg <= 1'b1;
          else if (sent) valid_reg <= 1'b0;
        end

        always @(posedge clk) begin
          if (picked != {PORTS{1'b0}}) begin
            id_reg   <= id;
            line_reg <= line;
          end
        end

        assign pending_valid[2*bank+low] = valid_reg;
        assign pending_id[(2*bank+low)*ID_W+:ID_W] = id_reg;
        assign pending_line[(2*bank+low)*LINE_W+:LINE_W] = line_reg;
      end
    end
  endgenerate

  kn_rr_arb #(
      .N(PORTS)
  ) u_slot_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (slot_request),
      .grant      (slot_load),
      .grant_index(slot_index),
      .advance    (1'b1)
  );

  wire slot_high_done = slot_high_sent_reg || (|slot_send_high);
  wire slot_low_done = !slot_two_reg || slot_low_sent_reg || (|slot_send_low);

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= 1'b0;
      slot_low_held_reg <= 1'b0;
      slot_high_held_reg <= 1'b0;
      slot_low_sent_reg <= 1'b0;
      slot_high_sent_reg <= 1'b0;
    end else if (!slot_valid_reg) begin
      slot_valid_reg <= slot_request != {PORTS{1'b0}};
      slot_low_held_reg <= 1'b0;
      slot_high_held_reg <= 1'b0;
      slot_low_sent_reg <= 1'b0;
      slot_high_sent_reg <= 1'b0;
    end else begin
      slot_valid_reg <= !(slot_high_done && slot_low_done);
      slot_low_held_reg <= slot_low_held_reg || slot_take_low;
      slot_high_held_reg <= slot_high_held_reg || slot_take_high;
      slot_low_sent_reg <= slot_low_sent_reg || (|slot_send_low);
      slot_high_sent_reg <= slot_high_sent_reg || (|slot_send_high);
    end
  end

  always @(posedge clk) begin
    if (!slot_valid_reg) begin
      slot_id_reg <= step_id[slot_index*ID_W+:ID_W];
      slot_two_reg <= step_two[slot_index];
      slot_low_line_reg <= step_low_line[slot_index*LINE_W+:LINE_W];
      slot_high_line_reg <= step_high_line[slot_index*LINE_W+:LINE_W];
      slot_low_port_reg <= step_low_port[2*slot_index+:2];
      slot_high_port_reg <= step_high_port[2*slot_index+:2];
    end
  end

  // A two-port head whose own port is open and the other closed moves to
  // the other port's list, so it never stands in the way of its own port
  assign step_take = step_picked | slot_load;
  assign step_move = step_valid & step_two & port_open & ~step_other_open & ~slot_load;
  assign step_move_to = step_other;

  // Places taken this cycle, reported a cycle later. At most two come from
  // each bank and two from the aged slot, so the count fits in PLACES_W.
  localparam TERMS = 3 * PORTS + 2;
  localparam TERMS_W = $clog2(TERMS + 1);

  function automatic [TERMS_W-1:0] ones;
    input [TERMS-1:0] bits;
    integer position;
    begin
      ones = {TERMS_W{1'b0}};
      for (position = 0; position < TERMS; position = position + 1) begin
        ones = ones + {{(TERMS_W - 1) {1'b0}}, bits[position]};
      end
    end
  endfunction

  reg [PLACES_W*PORTS-1:0] rsv_count_reg;
  wire [PLACES_W*PORTS-1:0] places;

  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_places
      localparam [1:0] PORT_BITS = port;
      wire [PORTS-1:0] high_here;
      wire [PORTS-1:0] low_here;
      wire [3:0] lf_here = {
        grant[HEADS+2*PORTS+port],
        grant[HEADS+PORTS+port],
        grant[2*PORTS+port],
        grant[PORTS+port]
      };
      wire [1:0] slot_here = {
        slot_take_low && (slot_low_port_reg == PORT_BITS),
        slot_take_high && (slot_high_port_reg == PORT_BITS)
      };

      for (list = 0; list < PORTS; list = list + 1) begin : g_step_places
        assign high_here[list] = step_picked[list] && (step_high_port[2*list+:2] == PORT_BITS);
        assign low_here[list] = step_picked[list] && step_two[list] &&
            (step_low_port[2*list+:2] == PORT_BITS);
      end

      wire [TERMS_W-1:0] count = ones({high_here, low_here, lf_here, slot_here});
      wire unused_count = &{1'b0, count[TERMS_W-1:PLACES_W]};

      assign places[PLACES_W*port+:PLACES_W] = count[PLACES_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) rsv_count_reg <= {(PLACES_W * PORTS) {1'b0}};
    else rsv_count_reg <= places;
  end

  assign rsv_count = rsv_count_reg;

  // Picks waiting per port, from the heads and the aged slot alone, so the
  // bit never depends on a bank's choice
  reg [PORTS-1:0] picks_waiting_reg;
  wire [PORTS-1:0] needed;

  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_needed
      localparam [1:0] PORT_BITS = port;
      wire [PORTS-1:0] step_needs;

      for (list = 0; list < PORTS; list = list + 1) begin : g_step_needs
        assign step_needs[list] = step_valid[list] &&
            ((step_high_port[2*list+:2] == PORT_BITS) ||
             (step_two[list] && (step_low_port[2*list+:2] == PORT_BITS)));
      end

      wire slot_needs = slot_valid_reg &&
          ((!slot_high_held_reg && (slot_high_port_reg == PORT_BITS)) ||
           (slot_two_reg && !slot_low_held_reg && (slot_low_port_reg == PORT_BITS)));

      assign needed[port] = (step_needs != {PORTS{1'b0}}) || slot_needs ||
          lf_valid[port] || lf_valid[4+port] || lf_valid[8+port] || lf_valid[12+port];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) picks_waiting_reg <= {PORTS{1'b0}};
    else picks_waiting_reg <= needed & ~port_open;
  end

  assign picks_waiting = picks_waiting_reg;

endmodule

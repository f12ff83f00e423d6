// Checker bound to every kn_occ: lookups, responses and completions per requester, and LF pairs
`include "kn_defs.vh"

module kn_occ_chk #(
    parameter CONTEXTS = 512,
    parameter SLOT_W   = $clog2(CONTEXTS) + 2,
    parameter LATENCY  = 16,
    // cycles a ready head waits for its pick (a two-bucket step head, which
    // also waits its turn for its low half's pending register, SPLIT_BOUND),
    // and the aged slot for its sends
    parameter PICK_BOUND  = 24,
    parameter SPLIT_BOUND = 120,
    parameter SLOT_BOUND  = 6
) (
    input                          clk,
    input                          rst_n,
    input [         `KN_ROW_W-1:0] cfg_primary,
    input                          s_step_valid,
    input                          s_step_ready,
    input [  $clog2(CONTEXTS)-1:0] s_step_ctx,
    input                          s_step_dir,
    input [         `KN_SYM_W-1:0] s_step_sym,
    input [         `KN_IVL_W-1:0] s_step_ivl,
    input [                   1:0] s_lf_valid,
    input [                   1:0] s_lf_ready,
    input [2*$clog2(CONTEXTS)-1:0] s_lf_walk,
    input [       2*`KN_ROW_W-1:0] s_lf_row,
    // pairs as they are formed: the carrying lane, and the walks of both lanes
    input                          pair,
    input                          pair_carrier,
    input [2*$clog2(CONTEXTS)-1:0] pair_walk,
    input [       2*`KN_ROW_W-1:0] pair_row,
    // crossing queues by destination lane, which the pairing keeps from filling
    input [                   1:0] cross_push,
    input [                   1:0] cross_ready,
    input [         `KN_PORTS-1:0] port_open,
    input [`KN_PICK_PLACES_W*`KN_PORTS-1:0] rsv_count,
    input [         `KN_PORTS-1:0] picks_waiting,
    // list heads and the picks: step lists by port, LF lists by 8 * lane +
    // 4 * bank + port, the banks' skid buffers and the aged slot
    input [         `KN_PORTS-1:0] step_head_valid,
    input [         `KN_PORTS-1:0] step_head_two,
    input [`KN_PORTS*`KN_LINE_W-1:0] step_head_low_line,
    input [`KN_PORTS*`KN_LINE_W-1:0] step_head_high_line,
    input [         `KN_PORTS-1:0] step_head_open,
    input [         `KN_PORTS-1:0] step_head_other_open,
    input [         `KN_PORTS-1:0] step_head_high_bank,
    input [         `KN_PORTS-1:0] step_head_low_bank,
    input [         `KN_PORTS-1:0] step_head_take,
    input [         `KN_PORTS-1:0] step_head_move,
    input [         `KN_PORTS-1:0] slot_load,
    input [                  15:0] lf_head_valid,
    input [                  15:0] lf_head_take,
    input [                   1:0] lookup_ready,
    input                          slot_valid,
    input                          slot_two,
    input                          slot_holds_all,
    input                          slot_low_bank,
    input                          slot_high_bank,
    input                          slot_low_sent,
    input                          slot_high_sent,
    input [                   1:0] slot_send,
    input [                   1:0] m_lk_valid,
    input [                   1:0] m_lk_ready,
    input [      2*`KN_LINE_W-1:0] m_lk_line,
    input [          2*SLOT_W-1:0] m_lk_slot,
    input [                   1:0] s_rsp_valid,
    input [          2*SLOT_W-1:0] s_rsp_slot,
    input [                   1:0] m_res_valid,
    input [2*$clog2(CONTEXTS)-1:0] m_res_ctx,
    input [    2*`KN_STATUS_W-1:0] m_res_status,
    input [                   1:0] m_lf_valid,
    input [2*$clog2(CONTEXTS)-1:0] m_lf_walk,
    input [    2*`KN_STATUS_W-1:0] m_lf_status,
    input                          busy
);

  localparam ID_W = $clog2(CONTEXTS);
  localparam KEY_W = ID_W + 1;
  localparam KEYS = 2 * CONTEXTS;
  localparam ROW_W = `KN_ROW_W;

  // Requester state, by key {walk, id}
  bit open[KEYS];
  bit two[KEYS];
  bit issued[KEYS][2];
  bit returned[KEYS][2];
  int open_count;
  longint cycle;

  // LF pairs: the walk a lookup carries besides its own, and the walks carried
  bit carries[KEYS];
  bit [KEY_W-1:0] carried_key[KEYS];
  bit carried[KEYS];

  // Completion order per lane: queue 0 for steps, 1 for LF steps of the
  // lane's own lookups, 2 for carried LF steps that cross from the other lane
  bit [KEY_W-1:0] done_key[2][3][KEYS];
  longint done_stamp[2][3][KEYS];
  int done_head[2][3];
  int done_count[2][3];

  function automatic bit needs_two(input bit dir, input [`KN_IVL_W-1:0] ivl);
    logic [ROW_W-1:0] x;
    logic [  ROW_W:0] low;
    logic [  ROW_W:0] high;
    x = dir ? ivl[`KN_IVL_L] : ivl[`KN_IVL_K];
    low = {1'b0, x} - 1;
    high = {1'b0, x} + {1'b0, ivl[`KN_IVL_S]} - 1;
    return (x != 0) && !high[ROW_W] && (low[ROW_W-1:7] != high[ROW_W-1:7]);
  endfunction

  function automatic [1:0] line_port(input [`KN_LINE_W-1:0] line);
    return `KN_PORT_FOLD(line);
  endfunction

  function automatic [KEY_W-1:0] slot_key(input [SLOT_W-1:0] slot);
    return {slot[SLOT_W-1], slot[SLOT_W-2:1]};
  endfunction

  wire step_take = s_step_valid && s_step_ready;
  wire [1:0] lf_take = s_lf_valid & s_lf_ready;
  wire [KEY_W-1:0] step_key = {1'b0, s_step_ctx};
  wire [KEY_W-1:0] carrier_key = {1'b1, pair_walk[pair_carrier*ID_W+:ID_W]};
  wire [KEY_W-1:0] partner_key = {1'b1, pair_walk[(!pair_carrier)*ID_W+:ID_W]};

  // Bookkeeping
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (open[key]) begin
        open[key] <= 1'b0;
        carries[key] <= 1'b0;
        carried[key] <= 1'b0;
        issued[key][0] <= 1'b0;
        issued[key][1] <= 1'b0;
        returned[key][0] <= 1'b0;
        returned[key][1] <= 1'b0;
      end
      foreach (done_head[lane, kind]) begin
        done_head[lane][kind]  <= 0;
        done_count[lane][kind] <= 0;
      end
      open_count <= 0;
      cycle <= 0;
    end else begin
      automatic int opened = 0;
      automatic int closed = 0;
      automatic int pushed[2][3] = '{default: 0};
      automatic int popped[2][3] = '{default: 0};
      cycle <= cycle + 1;

      if (step_take) begin
        open[step_key] <= 1'b1;
        two[step_key]  <= needs_two(s_step_dir, s_step_ivl);
        opened++;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (lf_take[lane]) begin
          automatic logic [KEY_W-1:0] key = {1'b1, s_lf_walk[lane*ID_W+:ID_W]};
          open[key] <= 1'b1;
          two[key]  <= 1'b0;
          opened++;
        end
      end

      if (pair) begin
        carries[carrier_key] <= 1'b1;
        carried_key[carrier_key] <= partner_key;
        carried[partner_key] <= 1'b1;
      end

      for (int bank = 0; bank < 2; bank++) begin
        if (m_lk_valid[bank] && m_lk_ready[bank]) begin
          issued[slot_key(m_lk_slot[bank*SLOT_W+:SLOT_W])][m_lk_slot[bank*SLOT_W]] <= 1'b1;
        end
      end

      for (int lane = 0; lane < 2; lane++) begin
        if (s_rsp_valid[lane]) begin
          automatic logic [SLOT_W-1:0] slot = s_rsp_slot[lane*SLOT_W+:SLOT_W];
          automatic logic [KEY_W-1:0] key = slot_key(slot);
          automatic bit kind = slot[SLOT_W-1];
          automatic bit last = !two[key] || returned[key][!slot[0]];
          returned[key][slot[0]] <= 1'b1;
          if (last) begin
            automatic
            int
            tail = (done_head[lane][kind] + done_count[lane][kind] + pushed[lane][kind]) % KEYS;
            done_key[lane][kind][tail]   <= key;
            done_stamp[lane][kind][tail] <= cycle;
            pushed[lane][kind]++;
          end
          if (kind && carries[key]) begin
            automatic int other = 1 - lane;
            automatic
            int
            tail = (done_head[other][2] + done_count[other][2] + pushed[other][2]) % KEYS;
            done_key[other][2][tail]   <= carried_key[key];
            done_stamp[other][2][tail] <= cycle;
            pushed[other][2]++;
          end
        end
      end

      for (int lane = 0; lane < 2; lane++) begin
        for (int kind = 0; kind < 2; kind++) begin
          if ((kind != 0) ? m_lf_valid[lane] : m_res_valid[lane]) begin
            automatic logic [KEY_W-1:0] key;
            key = (kind != 0) ? {1'b1, m_lf_walk[lane*ID_W+:ID_W]} : {1'b0, m_res_ctx[lane*ID_W+:ID_W]};
            open[key] <= 1'b0;
            issued[key][0] <= 1'b0;
            issued[key][1] <= 1'b0;
            returned[key][0] <= 1'b0;
            returned[key][1] <= 1'b0;
            carries[key] <= 1'b0;
            carried[key] <= 1'b0;
            // An LF answer is either the lane's own or a crossing one
            if (kind != 0 && done_count[lane][1] != 0 && done_key[lane][1][done_head[lane][1]] == key)
              popped[lane][1]++;
            else if (kind != 0) popped[lane][2]++;
            else popped[lane][0]++;
            closed++;
          end
        end
      end

      foreach (done_head[lane, kind]) begin
        done_head[lane][kind]  <= (done_head[lane][kind] + popped[lane][kind]) % KEYS;
        done_count[lane][kind] <= done_count[lane][kind] + pushed[lane][kind] - popped[lane][kind];
      end
      open_count <= open_count + opened - closed;
    end
  end

  // Requests: one at a time per requester, handshakes held
  assert property (@(posedge clk) disable iff (!rst_n) step_take |-> !open[step_key])
  else $error("kn_occ_chk: step for context %0d while one is open", s_step_ctx);

  // LF lanes: lane b carries walks with bit 0 = b, one step open per walk
  for (genvar lane = 0; lane < 2; lane++) begin : g_lf_lane
    wire [ID_W-1:0] walk = s_lf_walk[lane*ID_W+:ID_W];
    wire [ROW_W-1:0] row = s_lf_row[lane*ROW_W+:ROW_W];

    kn_hs_chk #(
        .WIDTH(ID_W + ROW_W)
    ) lf_handshake (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(s_lf_valid[lane]),
        .ready(s_lf_ready[lane]),
        .data ({walk, row})
    );

    assert property (@(posedge clk) disable iff (!rst_n) lf_take[lane] |-> !open[{1'b1, walk}])
    else $error("kn_occ_chk: LF step for walk %0d while one is open", walk);

    assert property (@(posedge clk) disable iff (!rst_n) s_lf_valid[lane] |-> walk[0] == lane)
    else $error("kn_occ_chk: LF step for walk %0d on lane %0d", walk, lane);

    assert property (@(posedge clk) disable iff (!rst_n) s_lf_valid[lane] |-> row != cfg_primary)
    else $error("kn_occ_chk: LF step at PRIMARY on lane %0d", lane);
  end

  // A pair joins two open LF steps of both lanes, neither looked up yet
  assert property (@(posedge clk) disable iff (!rst_n) pair |-> open[carrier_key] &&
      open[partner_key] && !issued[carrier_key][1] && !issued[partner_key][1] &&
      carrier_key[0] == pair_carrier && partner_key[0] != pair_carrier &&
      pair_row[ROW_W-1:`KN_BUCKET_OFS_W] == pair_row[2*ROW_W-1:ROW_W+`KN_BUCKET_OFS_W])
  else $error("kn_occ_chk: pair of walks %0h and %0h", carrier_key, partner_key);

  kn_hs_chk #(
      .WIDTH(ID_W + 1 + `KN_SYM_W + `KN_IVL_W)
  ) step_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_step_valid),
      .ready(s_step_ready),
      .data ({s_step_ctx, s_step_dir, s_step_sym, s_step_ivl})
  );

  // Lookups: right bank, only for an open requester, each half once
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    wire [SLOT_W-1:0] slot = m_lk_slot[bank*SLOT_W+:SLOT_W];
    wire taken = m_lk_valid[bank] && m_lk_ready[bank];

    kn_hs_chk #(
        .WIDTH(`KN_LINE_W + SLOT_W)
    ) lookup_handshake (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(m_lk_valid[bank]),
        .ready(m_lk_ready[bank]),
        .data ({m_lk_line[bank*`KN_LINE_W+:`KN_LINE_W], slot})
    );

    assert property (@(posedge clk) disable iff (!rst_n) m_lk_valid[bank] |->
        m_lk_line[bank*`KN_LINE_W] == bank)
    else $error("kn_occ_chk: lookup on bank %0d for a line of the other bank", bank);

    assert property (@(posedge clk) disable iff (!rst_n) taken |-> open[slot_key(slot)])
    else $error("kn_occ_chk: lookup for slot %0h with no open step", slot);

    assert property (@(posedge clk) disable iff (!rst_n) taken |-> !issued[slot_key(slot)][slot[0]])
    else $error("kn_occ_chk: second lookup for slot %0h", slot);

    assert property (@(posedge clk) disable iff (!rst_n) taken |-> !carried[slot_key(slot)])
    else $error("kn_occ_chk: lookup for slot %0h, which a pair carries", slot);

    assert property (@(posedge clk) disable iff (!rst_n) taken |-> slot[0] || two[slot_key(slot)])
    else $error("kn_occ_chk: half 0 lookup for a one-bucket step, slot %0h", slot);
  end

  assert property (@(posedge clk) disable iff (!rst_n) &(m_lk_valid & m_lk_ready) |->
      m_lk_slot[SLOT_W+:SLOT_W] != m_lk_slot[0+:SLOT_W])
  else $error("kn_occ_chk: one slot on both banks in a cycle");

  // Responses: on the slot's lane, only for an outstanding lookup
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    wire [SLOT_W-1:0] slot = s_rsp_slot[lane*SLOT_W+:SLOT_W];
    wire [  ID_W-1:0] res_ctx = m_res_ctx[lane*ID_W+:ID_W];
    wire [  ID_W-1:0] lf_walk = m_lf_walk[lane*ID_W+:ID_W];

    assert property (@(posedge clk) disable iff (!rst_n) s_rsp_valid[lane] |-> slot[1] == lane)
    else $error("kn_occ_chk: response for slot %0h on lane %0d", slot, lane);

    assert property (@(posedge clk) disable iff (!rst_n) s_rsp_valid[lane] |-> issued[slot_key(
        slot
    )][slot[0]] && !returned[slot_key(
        slot
    )][slot[0]])
    else $error("kn_occ_chk: response for slot %0h with no outstanding lookup", slot);

    // Every step completes exactly once, in the order its last half arrived
    assert property (@(posedge clk) disable iff (!rst_n) m_res_valid[lane] |->
        done_count[lane][0] != 0 && done_key[lane][0][done_head[lane][0]] == {1'b0, res_ctx})
    else $error("kn_occ_chk: result for context %0d that is not due on lane %0d", res_ctx, lane);

    // Every LF step is answered exactly once: its own lookup's answers in
    // response order, and the carried ones in the order of their carriers'
    // responses
    assert property (@(posedge clk) disable iff (!rst_n) m_lf_valid[lane] |->
        (done_count[lane][1] != 0 && done_key[lane][1][done_head[lane][1]] == {1'b1, lf_walk}) ||
        (done_count[lane][2] != 0 && done_key[lane][2][done_head[lane][2]] == {1'b1, lf_walk}))
    else $error("kn_occ_chk: LF result for walk %0d that is not due on lane %0d", lf_walk, lane);

    assert property (@(posedge clk) disable iff (!rst_n) m_lf_valid[lane] |-> lf_walk[0] == lane)
    else $error("kn_occ_chk: LF result for walk %0d on lane %0d", lf_walk, lane);

    assert property (@(posedge clk) disable iff (!rst_n) m_res_valid[lane] |-> res_ctx[0] == lane)
    else $error("kn_occ_chk: result for context %0d on lane %0d", res_ctx, lane);

    // A crossing answer waits for a cycle without an answer of the lane's
    // own, so only the other two kinds have a latency bound
    for (genvar kind = 0; kind < 2; kind++) begin : g_kind
      assert property (@(posedge clk) disable iff (!rst_n) done_count[lane][kind] != 0 |->
          cycle - done_stamp[lane][kind][done_head[lane][kind]] <= LATENCY)
      else $error("kn_occ_chk: lane %0d kind %0d result overdue", lane, kind);
    end

    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {m_res_valid[lane], m_lf_valid[lane]}
    ))
    else $error("kn_occ_chk: result valid unknown on lane %0d", lane);

    assert property (@(posedge clk) disable iff (!rst_n) m_res_valid[lane] |-> !$isunknown(
        {res_ctx, m_res_status[lane*`KN_STATUS_W+:`KN_STATUS_W]}
    ))
    else $error("kn_occ_chk: result fields unknown on lane %0d", lane);

    assert property (@(posedge clk) disable iff (!rst_n) m_lf_valid[lane] |-> !$isunknown(
        {lf_walk, m_lf_status[lane*`KN_STATUS_W+:`KN_STATUS_W]}
    ))
    else $error("kn_occ_chk: LF fields unknown on lane %0d", lane);
  end

  // The pairing keeps every crossing queue from refusing an answer
  for (genvar lane = 0; lane < 2; lane++) begin : g_cross
    assert property (@(posedge clk) disable iff (!rst_n) cross_push[lane] |-> cross_ready[lane])
    else $error("kn_occ_chk: crossing queue of lane %0d full", lane);
  end

  // Busy while anything is open, registered so a cycle late
  assert property (@(posedge clk) disable iff (!rst_n) busy == $past(open_count != 0))
  else $error("kn_occ_chk: busy %0d with %0d steps open a cycle before", busy, $past(open_count));

  // Port places. Picks reported in rsv_count were taken in the cycle
  // before, only on ports open then, and at most KN_PICK_PLACES a port. Each
  // place is sent to the cache exactly once: unsent counts places whose
  // lookup the cache has not taken, never goes below zero, and is zero
  // whenever no request is open, so a pair takes one place, and the aged
  // slot's places are each used by one of its lookups.

  // The aged slot as loaded from a step head, and the places it holds,
  // each taken in the first cycle its port is open
  logic [`KN_LINE_W-1:0] aged_low_line;
  logic [`KN_LINE_W-1:0] aged_high_line;
  logic aged_two;
  logic aged_low_held;
  logic aged_high_held;
  wire [1:0] aged_low_port = line_port(aged_low_line);
  wire [1:0] aged_high_port = line_port(aged_high_line);

  always @(posedge clk) begin
    if (!rst_n || !slot_valid) begin
      aged_low_held  <= 1'b0;
      aged_high_held <= 1'b0;
    end else begin
      if (port_open[aged_high_port]) aged_high_held <= 1'b1;
      if (aged_two && port_open[aged_low_port]) aged_low_held <= 1'b1;
    end
    if (!slot_valid) begin
      for (int list = 0; list < `KN_PORTS; list++) begin
        if (slot_load[list]) begin
          aged_low_line  <= step_head_low_line[list*`KN_LINE_W+:`KN_LINE_W];
          aged_high_line <= step_head_high_line[list*`KN_LINE_W+:`KN_LINE_W];
          aged_two       <= step_head_two[list];
        end
      end
    end
  end

  occ_slot_places :
  assert property (@(posedge clk) disable iff (!rst_n)
                   slot_valid |-> slot_two == aged_two &&
                   slot_holds_all == (aged_high_held && (!aged_two || aged_low_held)))
  else $error("kn_occ_chk: aged slot holds %0s its places", slot_holds_all ? "all" : "not all");

  wire [`KN_LINE_W-1:0] lookup_line0 = m_lk_line[0+:`KN_LINE_W];
  wire [`KN_LINE_W-1:0] lookup_line1 = m_lk_line[`KN_LINE_W+:`KN_LINE_W];
  wire [1:0] lookup_port[0:1];
  assign lookup_port[0] = `KN_PORT_FOLD(lookup_line0);
  assign lookup_port[1] = `KN_PORT_FOLD(lookup_line1);

  for (genvar port = 0; port < `KN_PORTS; port++) begin : g_port
    wire [`KN_PICK_PLACES_W-1:0] picked = rsv_count[`KN_PICK_PLACES_W*port+:`KN_PICK_PLACES_W];
    wire [1:0] sent = 2'(m_lk_valid[0] && m_lk_ready[0] && lookup_port[0] == port) +
        2'(m_lk_valid[1] && m_lk_ready[1] && lookup_port[1] == port);
    logic open_before;
    int unsent;

    always @(posedge clk) begin
      if (!rst_n) begin
        open_before <= 1'b0;
        unsent <= 0;
      end else begin
        open_before <= port_open[port];
        unsent <= unsent + int'(picked) - int'(sent);
      end
    end

    occ_pick_open :
    assert property (@(posedge clk) disable iff (!rst_n) picked != 0 |-> open_before)
    else $error("kn_occ_chk: %0d places taken on port %0d while it was closed", picked, port);

    // Picks waiting name a port that was closed the cycle before
    occ_picks_waiting_closed :
    assert property (@(posedge clk) disable iff (!rst_n) picks_waiting[port] |-> !open_before)
    else $error("kn_occ_chk: picks waiting on port %0d, which was open", port);

    // Lookups that need the port, by kind: step heads by the ports of their
    // lines, LF heads by their list, and the places the aged slot lacks
    logic [`KN_PORTS-1:0] step_needs;
    logic [3:0] lf_needs;

    always_comb begin
      for (int list = 0; list < `KN_PORTS; list++) begin
        step_needs[list] = step_head_valid[list] &&
            (line_port(step_head_high_line[list*`KN_LINE_W+:`KN_LINE_W]) == port ||
             (step_head_two[list] &&
              line_port(step_head_low_line[list*`KN_LINE_W+:`KN_LINE_W]) == port));
      end
      for (int lane_bank = 0; lane_bank < 4; lane_bank++)
        lf_needs[lane_bank] = lf_head_valid[4*lane_bank+port];
    end

    wire slot_needs = slot_valid && ((!aged_high_held && aged_high_port == port) ||
                                     (aged_two && !aged_low_held && aged_low_port == port));
    logic [2:0] waited_kinds;

    always @(posedge clk) begin
      if (!rst_n) waited_kinds <= 3'b000;
      else waited_kinds <= {slot_needs, lf_needs != 4'b0000, step_needs != '0} & {3{!port_open[port]}};
    end

    // Picks waiting are set exactly when a lookup of any kind needed the
    // port the cycle before while it was closed
    occ_picks_waiting_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
                     picks_waiting[port] == (waited_kinds != 3'b000))
    else
      $error("kn_occ_chk: picks waiting %0d on port %0d after the aged slot, LF heads and step heads waited for it closed: %b",
             $sampled(picks_waiting[port]), port, $sampled(waited_kinds));

    occ_pick_limit :
    assert property (@(posedge clk) disable iff (!rst_n) int'(picked) <= `KN_PICK_PLACES)
    else $error("kn_occ_chk: %0d places taken on port %0d in one cycle", picked, port);

    occ_pick_sent_once :
    assert property (@(posedge clk) disable iff (!rst_n) int'(sent) <= unsent + int'(picked))
    else $error("kn_occ_chk: lookup sent on port %0d with no place of its own", port);

    occ_pick_no_leak :
    assert property (@(posedge clk) disable iff (!rst_n)
        open_count == 0 |-> unsent + int'(picked) == 0)
    else $error("kn_occ_chk: %0d places on port %0d with no request open", unsent + int'(picked),
                port);
  end

  // Pick bound. A list head whose ports are all open is picked within
  // PICK_BOUND cycles in which the skid buffers of its banks take lookups,
  // or SPLIT_BOUND for a two-bucket step; the count starts again when a port
  // closes. A two-port step head whose own
  // port is open and whose other port is closed moves in the same cycle,
  // unless the aged slot takes it.
  int step_waited_most[`KN_PORTS];
  int split_waited_most[`KN_PORTS];
  int lf_waited_most[16];
  int slot_waited_most;

  for (genvar list = 0; list < `KN_PORTS; list++) begin : g_step_bound
    wire banks_ready = lookup_ready[step_head_high_bank[list]] &&
        (!step_head_two[list] || lookup_ready[step_head_low_bank[list]]);
    int waited;

    always @(posedge clk) begin
      if (!rst_n || !step_head_valid[list] || !step_head_open[list] || step_head_take[list] ||
          step_head_move[list])
        waited <= 0;
      else if (banks_ready) waited <= waited + 1;
      if (!rst_n) begin
        step_waited_most[list]  <= 0;
        split_waited_most[list] <= 0;
      end else if (step_head_two[list] && waited > split_waited_most[list]) begin
        split_waited_most[list] <= waited;
      end else if (!step_head_two[list] && waited > step_waited_most[list]) begin
        step_waited_most[list] <= waited;
      end
    end

    occ_step_pick_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        waited <= (step_head_two[list] ? SPLIT_BOUND : PICK_BOUND))
    else $error("kn_occ_chk: step list %0d head waits %0d cycles with its ports open", list, waited);

    occ_step_moves :
    assert property (@(posedge clk) disable iff (!rst_n)
        step_head_valid[list] && step_head_two[list] && port_open[list] &&
        !step_head_other_open[list] && !slot_load[list] |-> step_head_move[list])
    else $error("kn_occ_chk: step list %0d head stays while only its other port is closed", list);
  end

  for (genvar head = 0; head < 16; head++) begin : g_lf_bound
    localparam int PORT = head % 4;
    localparam int BANK = (head / 4) % 2;
    int waited;

    always @(posedge clk) begin
      if (!rst_n || !lf_head_valid[head] || !port_open[PORT] || lf_head_take[head]) waited <= 0;
      else if (lookup_ready[BANK]) waited <= waited + 1;
      if (!rst_n) lf_waited_most[head] <= 0;
      else if (waited > lf_waited_most[head]) lf_waited_most[head] <= waited;
    end

    occ_lf_pick_bound :
    assert property (@(posedge clk) disable iff (!rst_n) waited <= PICK_BOUND)
    else $error("kn_occ_chk: LF list %0d head waits %0d cycles with its port open", head, waited);
  end

  // The aged slot sends each half within SLOT_BOUND cycles in which its bank
  // takes lookups, once it holds all its places
  int slot_waited;
  wire slot_banks_ready = (slot_high_sent || lookup_ready[slot_high_bank]) &&
      (!slot_two || slot_low_sent || lookup_ready[slot_low_bank]);

  always @(posedge clk) begin
    if (!rst_n || !slot_valid || !slot_holds_all || slot_send != 2'b00) slot_waited <= 0;
    else if (slot_banks_ready) slot_waited <= slot_waited + 1;
    if (!rst_n) slot_waited_most <= 0;
    else if (slot_waited > slot_waited_most) slot_waited_most <= slot_waited;
  end

  // The longest waits seen, against the bounds
  final begin
    automatic int step_most = 0;
    automatic int split_most = 0;
    automatic int lf_most = 0;
    foreach (step_waited_most[list]) if (step_waited_most[list] > step_most) step_most = step_waited_most[list];
    foreach (split_waited_most[list])
      if (split_waited_most[list] > split_most) split_most = split_waited_most[list];
    foreach (lf_waited_most[head]) if (lf_waited_most[head] > lf_most) lf_most = lf_waited_most[head];
    $display("kn_occ_chk %m: longest pick wait %0d cycles for a one-bucket step head and %0d for an LF head (bound %0d), %0d for a two-bucket step head (bound %0d), aged slot send %0d (bound %0d)",
             step_most, lf_most, PICK_BOUND, split_most, SPLIT_BOUND, slot_waited_most, SLOT_BOUND);
  end

  occ_slot_send_bound :
  assert property (@(posedge clk) disable iff (!rst_n) slot_waited <= SLOT_BOUND)
  else $error("kn_occ_chk: aged slot holds its places %0d cycles unsent", slot_waited);

  // Cover the aged slot and a move
  occ_slot_used :
  cover property (@(posedge clk) disable iff (!rst_n) slot_load != '0);
  occ_step_moved :
  cover property (@(posedge clk) disable iff (!rst_n) step_head_move != '0);

  // Nothing is offered or taken in reset
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> m_lk_valid == 2'b00 && !s_step_ready && s_lf_ready == 2'b00 && m_res_valid == 2'b00 &&
      m_lf_valid == 2'b00)
  else $error("kn_occ_chk: handshake active in reset");

endmodule

bind kn_occ kn_occ_chk #(
    .CONTEXTS(CONTEXTS),
    .SLOT_W  (SLOT_W)
) occ_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_primary (cfg_primary),
    .s_step_valid(s_step_valid),
    .s_step_ready(s_step_ready),
    .s_step_ctx  (s_step_ctx),
    .s_step_dir  (s_step_dir),
    .s_step_sym  (s_step_sym),
    .s_step_ivl  (s_step_ivl),
    .s_lf_valid  (s_lf_valid),
    .s_lf_ready  (s_lf_ready),
    .s_lf_walk   (s_lf_walk),
    .s_lf_row    (s_lf_row),
    .pair        (u_lf.pair),
    .pair_carrier(u_lf.carrier),
    .pair_walk   (u_lf.accept_walk_reg),
    .pair_row    (u_lf.accept_row_reg),
    .cross_push  ({cross_valid[0], cross_valid[1]}),
    .cross_ready ({g_cross[1].queue_ready, g_cross[0].queue_ready}),
    .port_open   (port_open),
    .rsv_count   (rsv_count),
    .picks_waiting(picks_waiting),
    .step_head_valid(step_head_valid),
    .step_head_two(step_head_two),
    .step_head_low_line(step_head_low_line),
    .step_head_high_line(step_head_high_line),
    .step_head_open(u_pick.step_open),
    .step_head_other_open(u_pick.step_other_open),
    .step_head_high_bank(u_pick.step_high_bank),
    .step_head_low_bank(u_pick.step_low_bank),
    .step_head_take(step_head_take),
    .step_head_move(step_head_move),
    .slot_load   (u_pick.slot_load),
    .lf_head_valid(lf_head_valid),
    .lf_head_take(lf_head_take),
    .lookup_ready(u_pick.lookup_ready),
    .slot_valid  (u_pick.slot_valid_reg),
    .slot_two    (u_pick.slot_two_reg),
    .slot_holds_all(u_pick.slot_holds_all),
    .slot_low_bank(u_pick.slot_low_line_reg[0]),
    .slot_high_bank(u_pick.slot_high_line_reg[0]),
    .slot_low_sent(u_pick.slot_low_sent_reg),
    .slot_high_sent(u_pick.slot_high_sent_reg),
    .slot_send   (u_pick.slot_send_high | u_pick.slot_send_low),
    .m_lk_valid  (m_lk_valid),
    .m_lk_ready  (m_lk_ready),
    .m_lk_line   (m_lk_line),
    .m_lk_slot   (m_lk_slot),
    .s_rsp_valid (s_rsp_valid),
    .s_rsp_slot  (s_rsp_slot),
    .m_res_valid (m_res_valid),
    .m_res_ctx   (m_res_ctx),
    .m_res_status(m_res_status),
    .m_lf_valid  (m_lf_valid),
    .m_lf_walk   (m_lf_walk),
    .m_lf_status (m_lf_status),
    .busy        (busy)
);

// Occurrence counting: bucket requests, popcount, bidirectional update, LF step
`include "kn_defs.vh"

// A step and one LF step on each of the two LF lanes can be accepted every
// cycle. Steps (kn_occ_step) and LF steps (kn_occ_lf) find their bucket lines
// in stages that never stall and wait in issue queues, and each cache bank
// takes one lookup a cycle from the head step or the LF queue heads of that
// bank, in round-robin order among those whose ports have room. The pick
// reserves the lookup's place in its port queue, so a picked lookup never
// waits for a port. Each of the two response lanes (kn_occ_lane) counts one
// returned line a cycle and never stalls. The answer for the
// partner walk of a paired LF lookup crosses to its own lane through a small
// queue, and leaves whenever that lane has no answer of its own.
module kn_occ #(
    parameter CONTEXTS    = 512,
    parameter SLOT_W      = $clog2(CONTEXTS) + 2,
    parameter CROSS_DEPTH = 16
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [    `KN_MEM_ADDR_W-1:0] cfg_bucket_base,
    input  wire [         `KN_ROW_W-1:0] cfg_primary,
    input  wire [       4*`KN_ROW_W-1:0] cfg_c_count,
    input  wire [         `KN_ROW_W-1:0] cfg_text_len,
    // extension steps from the contexts
    input  wire                          s_step_valid,
    output wire                          s_step_ready,
    input  wire [  $clog2(CONTEXTS)-1:0] s_step_ctx,
    input  wire                          s_step_dir,
    input  wire [         `KN_SYM_W-1:0] s_step_sym,
    input  wire [         `KN_IVL_W-1:0] s_step_ivl,
    // LF steps from the walk engine, lane b for walks with bit 0 = b
    input  wire [                   1:0] s_lf_valid,
    output wire [                   1:0] s_lf_ready,
    input  wire [2*$clog2(CONTEXTS)-1:0] s_lf_walk,
    input  wire [       2*`KN_ROW_W-1:0] s_lf_row,
    // room in each port queue, and the places reserved by the last cycle's picks
    input  wire [             8*`KN_PORTS-1:0] port_room,
    output wire [             2*`KN_PORTS-1:0] rsv_count,
    // bucket lookups, one port per cache bank (bank = line bit 0)
    output wire [                   1:0] m_lk_valid,
    input  wire [                   1:0] m_lk_ready,
    output wire [      2*`KN_LINE_W-1:0] m_lk_line,
    output wire [          2*SLOT_W-1:0] m_lk_slot,
    // bucket lines from the cache, one lane each, never stalled
    input  wire [                   1:0] s_rsp_valid,
    input  wire [          2*SLOT_W-1:0] s_rsp_slot,
    input  wire [  2*`KN_MEM_DATA_W-1:0] s_rsp_data,
    input  wire [      2*`KN_MERR_W-1:0] s_rsp_err,
    // step results to the contexts, one lane each, never stalled
    output wire [                   1:0] m_res_valid,
    output wire [2*$clog2(CONTEXTS)-1:0] m_res_ctx,
    output wire [       2*`KN_IVL_W-1:0] m_res_ivl,
    output wire [    2*`KN_STATUS_W-1:0] m_res_status,
    // LF results to the walk engine, lane walk[0], never stalled
    output wire [                   1:0] m_lf_valid,
    output wire [2*$clog2(CONTEXTS)-1:0] m_lf_walk,
    output wire [       2*`KN_ROW_W-1:0] m_lf_row,
    output wire [    2*`KN_STATUS_W-1:0] m_lf_status,
    output wire                          busy
);

  localparam ID_W = $clog2(CONTEXTS);
  localparam ROW_W = `KN_ROW_W;
  localparam LINE_W = `KN_LINE_W;
  localparam OFS_W = `KN_BUCKET_OFS_W;
  localparam STATUS_W = `KN_STATUS_W;
  localparam INFLIGHT_W = ID_W + 2;

  // Positions never pass n, and bucket lines are 64-byte aligned
  wire unused_inputs = &{1'b0, cfg_text_len, cfg_bucket_base[5:0]};

  // Local copies of the index registers, which change only while the engine is idle
  reg  [ROW_W-1:0] primary_reg;
  reg  [LINE_W-1:0] base_line_reg;
  reg  [4*ROW_W-1:0] c_count_reg;

  always @(posedge clk) begin
    primary_reg   <= cfg_primary;
    base_line_reg <= cfg_bucket_base[`KN_MEM_ADDR_W-1:6];
    c_count_reg   <= cfg_c_count;
  end

  genvar bank;
  genvar lane;
  genvar queue;

  // Steps
  wire              step_table_wen;
  wire [  ID_W-1:0] step_table_id;
  wire              step_table_two;
  wire              step_table_dir;
  wire [       1:0] step_table_sym;
  wire              step_table_has0;
  wire              step_table_primary0;
  wire [ OFS_W-1:0] step_table_offset0;
  wire              step_table_has1;
  wire              step_table_primary1;
  wire [ OFS_W-1:0] step_table_offset1;
  wire              step_table_sent;
  wire [ ROW_W-1:0] step_table_other;
  wire              step_head_valid;
  wire [  ID_W-1:0] step_head_id;
  wire              step_head_two;
  wire [LINE_W-1:0] step_head_low_line;
  wire [LINE_W-1:0] step_head_high_line;
  wire [       1:0] step_head_low_port;
  wire [       1:0] step_head_high_port;
  wire              step_pop;

  kn_occ_step #(
      .CONTEXTS(CONTEXTS)
  ) u_step (
      .clk           (clk),
      .rst_n         (rst_n),
      .primary       (primary_reg),
      .base_line     (base_line_reg),
      .s_step_valid  (s_step_valid),
      .s_step_ready  (s_step_ready),
      .s_step_ctx    (s_step_ctx),
      .s_step_dir    (s_step_dir),
      .s_step_sym    (s_step_sym),
      .s_step_ivl    (s_step_ivl),
      .table_wen     (step_table_wen),
      .table_id      (step_table_id),
      .table_two     (step_table_two),
      .table_dir     (step_table_dir),
      .table_sym     (step_table_sym),
      .table_has0    (step_table_has0),
      .table_primary0(step_table_primary0),
      .table_offset0 (step_table_offset0),
      .table_has1    (step_table_has1),
      .table_primary1(step_table_primary1),
      .table_offset1 (step_table_offset1),
      .table_sent    (step_table_sent),
      .table_other   (step_table_other),
      .head_valid    (step_head_valid),
      .head_id       (step_head_id),
      .head_two      (step_head_two),
      .head_low_line (step_head_low_line),
      .head_high_line(step_head_high_line),
      .head_low_port (step_head_low_port),
      .head_high_port(step_head_high_port),
      .head_pop      (step_pop)
  );

  // LF steps
  wire [          1:0] lf_table_wen;
  wire [2*(ID_W-1)-1:0] lf_table_waddr;
  wire [          1:0] lf_table_primary;
  wire [  2*OFS_W-1:0] lf_table_offset;
  wire [          1:0] lf_table_pair;
  wire [2*(ID_W-1)-1:0] lf_table_partner;
  wire [  2*OFS_W-1:0] lf_table_partner_offset;
  wire [          3:0] lf_head_valid;
  wire [   4*ID_W-1:0] lf_head_walk;
  wire [ 4*LINE_W-1:0] lf_head_line;
  wire [          3:0] lf_head_taken;
  wire [          7:0] lf_head_port;
  wire [          1:0] cross_done;

  kn_occ_lf #(
      .CONTEXTS   (CONTEXTS),
      .CROSS_DEPTH(CROSS_DEPTH)
  ) u_lf (
      .clk                 (clk),
      .rst_n               (rst_n),
      .primary_bucket      (primary_reg[ROW_W-1:OFS_W]),
      .base_line           (base_line_reg),
      .s_lf_valid          (s_lf_valid),
      .s_lf_ready          (s_lf_ready),
      .s_lf_walk           (s_lf_walk),
      .s_lf_row            (s_lf_row),
      .table_wen           (lf_table_wen),
      .table_waddr         (lf_table_waddr),
      .table_primary       (lf_table_primary),
      .table_offset        (lf_table_offset),
      .table_pair          (lf_table_pair),
      .table_partner       (lf_table_partner),
      .table_partner_offset(lf_table_partner_offset),
      .head_valid          (lf_head_valid),
      .head_walk           (lf_head_walk),
      .head_line           (lf_head_line),
      .head_port           (lf_head_port),
      .head_taken          (lf_head_taken),
      .cross_done          (cross_done)
  );

  // Issue: one lookup per bank a cycle, its place reserved at the pick
  //
  // A bank picks among three requesters: the head step, which offers its one
  // or two lookups of this bank in either order, and the LF queue head of each
  // lane for this bank. A requester is picked only when its places fit the
  // room of its ports, and the pick reserves them. Bit m of port_room says
  // that m more places fit in kn_cluster_req's count, which the places we
  // reserved last cycle have not reached yet, so those shift it. The banks
  // decide one after the other within the cycle, taking turns to go first,
  // so two picks never take one last place. A step reserves both
  // halves at its first pick and sends them as its banks pick it. The skid
  // buffer behind each bank's pick is the offer to the cache.
  localparam PORTS = `KN_PORTS;
  localparam NEED_W = 2 * PORTS;
  localparam ROOM_W = 8;
  localparam FREE_LEVELS = 4;

  // Places of one or two lookups, as a 2-bit count per port
  function [NEED_W-1:0] place_of;
    input [1:0] line_port;
    begin
      place_of = {{(NEED_W - 2) {1'b0}}, 2'b01} << {line_port, 1'b0};
    end
  endfunction

  // need places fit on top of taken ones, given the free levels of each port
  function places_fit;
    input [NEED_W-1:0] need;
    input [NEED_W-1:0] taken;
    input [FREE_LEVELS*PORTS-1:0] levels;
    reg [2:0] total;
    integer p;
    begin
      places_fit = 1'b1;
      for (p = 0; p < PORTS; p = p + 1) begin
        total = {1'b0, need[2*p+:2]} + {1'b0, taken[2*p+:2]};
        case (total)
          3'd0: ;
          3'd1: if (!levels[p]) places_fit = 1'b0;
          3'd2: if (!levels[PORTS+p]) places_fit = 1'b0;
          3'd3: if (!levels[2*PORTS+p]) places_fit = 1'b0;
          3'd4: if (!levels[3*PORTS+p]) places_fit = 1'b0;
          default: places_fit = 1'b0;
        endcase
      end
    end
  endfunction

  // Round-robin pick among the requests at or above the pointer first
  function [2:0] round_robin;
    input [2:0] request;
    input [2:0] mask;
    reg [2:0] masked;
    begin
      masked = request & mask;
      round_robin = (masked != 3'b000) ? (masked & (~masked + 3'd1)) :
          (request & (~request + 3'd1));
    end
  endfunction

  // Free levels: free[k*PORTS+p] says port p has room for k+1 more picks
  reg  [           NEED_W-1:0] rsv_count_reg;
  wire [FREE_LEVELS*PORTS-1:0] free;

  genvar port;
  genvar level;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_free
      wire [ROOM_W-1:0] room = port_room[port*ROOM_W+:ROOM_W];
      wire [1:0] sent = rsv_count_reg[2*port+:2];
      for (level = 0; level < FREE_LEVELS; level = level + 1) begin : g_level
        localparam [2:0] MORE = level + 1;
        assign free[level*PORTS+port] = room[{1'b0, sent}+MORE];
      end
    end
  endgenerate

  // Step state: halves sent, and places taken
  reg step_low_done_reg;
  reg step_high_done_reg;
  reg step_reserved_reg;

  wire need_low = step_head_two && !step_low_done_reg;
  wire need_high = !step_high_done_reg;
  wire [NEED_W-1:0] step_places = place_of(step_head_high_port) +
      (step_head_two ? place_of(step_head_low_port) : {NEED_W{1'b0}});

  // Age limit of the head step
  //
  // A step that needs two places, or whose bank decides second whenever its
  // port frees one, can lose every free place to one-place LF picks. Once the
  // head step has waited AGE_LIMIT cycles without a pick, we hold the LF picks
  // for its ports until it is picked, so it takes the next places that free.
  // The hold is a register, to keep it off the room path.
  localparam AGE_LIMIT = 16;
  localparam AGE_W = $clog2(AGE_LIMIT + 1);

  reg [AGE_W-1:0] step_age_reg;
  reg [PORTS-1:0] step_hold_reg;
  wire [1:0] step_grant;
  wire [PORTS-1:0] step_ports = ({{(PORTS - 1) {1'b0}}, 1'b1} << step_head_high_port) |
      ({{(PORTS - 1) {1'b0}}, step_head_two} << step_head_low_port);
  wire step_waiting = step_head_valid && !step_reserved_reg && (step_grant == 2'b00);

  always @(posedge clk) begin
    if (!rst_n || !step_waiting) begin
      step_age_reg  <= {AGE_W{1'b0}};
      step_hold_reg <= {PORTS{1'b0}};
    end else if (step_age_reg != AGE_LIMIT[AGE_W-1:0]) begin
      step_age_reg  <= step_age_reg + {{(AGE_W - 1) {1'b0}}, 1'b1};
      step_hold_reg <= (step_age_reg == AGE_LIMIT[AGE_W-1:0] - 1'b1) ? step_ports : {PORTS{1'b0}};
    end
  end

  // LF heads offered to the banks
  wire [3:0] lf_offer;

  generate
    for (queue = 0; queue < 4; queue = queue + 1) begin : g_offer
      assign lf_offer[queue] = lf_head_valid[queue] && !step_hold_reg[lf_head_port[queue*2+:2]];
    end
  endgenerate

  // Requesters of each bank
  wire [1:0] lookup_ready;
  wire [1:0] low_here;
  wire [1:0] high_here;
  wire [1:0] step_here;
  wire [2*NEED_W-1:0] lane0_places;
  wire [2*NEED_W-1:0] lane1_places;
  wire [5:0] alone;

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_request
      assign low_here[bank] = step_head_valid && need_low && (step_head_low_line[0] == bank);
      assign high_here[bank] = step_head_valid && need_high && (step_head_high_line[0] == bank);
      assign step_here[bank] = low_here[bank] || high_here[bank];
      assign lane0_places[bank*NEED_W+:NEED_W] = place_of(lf_head_port[bank*2+:2]);
      assign lane1_places[bank*NEED_W+:NEED_W] = place_of(lf_head_port[(2+bank)*2+:2]);
      assign alone[bank*3+:3] = {3{lookup_ready[bank]}} & {
        lf_offer[2+bank] && places_fit(lane1_places[bank*NEED_W+:NEED_W], {NEED_W{1'b0}}, free),
        lf_offer[bank] && places_fit(lane0_places[bank*NEED_W+:NEED_W], {NEED_W{1'b0}}, free),
        step_here[bank] && (step_reserved_reg ||
            places_fit(step_places, {NEED_W{1'b0}}, free))
      };
    end
  endgenerate

  // First bank
  reg first_reg;
  reg [2:0] mask_reg[0:1];

  wire [2:0] first_alone = first_reg ? alone[5:3] : alone[2:0];
  wire [2:0] first_mask = first_reg ? mask_reg[1] : mask_reg[0];
  wire [NEED_W-1:0] first_lane0 = first_reg ? lane0_places[NEED_W+:NEED_W] : lane0_places[0+:NEED_W];
  wire [NEED_W-1:0] first_lane1 = first_reg ? lane1_places[NEED_W+:NEED_W] : lane1_places[0+:NEED_W];
  wire [2:0] first_grant = round_robin(first_alone, first_mask);
  wire first_step = first_grant[0] && !step_reserved_reg;
  wire [NEED_W-1:0] first_places = first_step ? step_places :
      first_grant[1] ? first_lane0 : first_grant[2] ? first_lane1 : {NEED_W{1'b0}};

  // Second bank, on the room the first one left. Its requests are worked out
  // for each pick the first bank can make, in parallel with that pick, which
  // then selects one set.
  wire second_ready = first_reg ? lookup_ready[0] : lookup_ready[1];
  wire second_lane0_valid = first_reg ? lf_offer[0] : lf_offer[1];
  wire second_lane1_valid = first_reg ? lf_offer[2] : lf_offer[3];
  wire second_step_here = first_reg ? step_here[0] : step_here[1];
  wire [2:0] second_mask = first_reg ? mask_reg[0] : mask_reg[1];
  wire [NEED_W-1:0] second_lane0 = first_reg ? lane0_places[0+:NEED_W] : lane0_places[NEED_W+:NEED_W];
  wire [NEED_W-1:0] second_lane1 = first_reg ? lane1_places[0+:NEED_W] : lane1_places[NEED_W+:NEED_W];
  wire [NEED_W-1:0] first_step_places = step_reserved_reg ? {NEED_W{1'b0}} : step_places;

  // After no pick, a step pick, or an LF pick of lane 0 or lane 1
  wire [2:0] after_none = first_reg ? alone[2:0] : alone[5:3];
  wire [2:0] after_step = {3{second_ready}} & {
    second_lane1_valid && places_fit(second_lane1, first_step_places, free),
    second_lane0_valid && places_fit(second_lane0, first_step_places, free),
    second_step_here
  };
  wire [2:0] after_lane0 = {3{second_ready}} & {
    second_lane1_valid && places_fit(second_lane1, first_lane0, free),
    second_lane0_valid && places_fit(second_lane0, first_lane0, free),
    second_step_here && (step_reserved_reg || places_fit(step_places, first_lane0, free))
  };
  wire [2:0] after_lane1 = {3{second_ready}} & {
    second_lane1_valid && places_fit(second_lane1, first_lane1, free),
    second_lane0_valid && places_fit(second_lane0, first_lane1, free),
    second_step_here && (step_reserved_reg || places_fit(step_places, first_lane1, free))
  };
  wire second_reserved = step_reserved_reg || first_grant[0];
  wire [2:0] second_request = first_grant[0] ? after_step : first_grant[1] ? after_lane0 :
      first_grant[2] ? after_lane1 : after_none;
  wire [2:0] second_grant = round_robin(second_request, second_mask);
  wire second_step = second_grant[0] && !second_reserved;
  wire [NEED_W-1:0] second_places = second_step ? step_places :
      second_grant[1] ? second_lane0 : second_grant[2] ? second_lane1 : {NEED_W{1'b0}};

  wire [5:0] grant = first_reg ? {first_grant, second_grant} : {second_grant, first_grant};

  // Turns. A bank that wanted a lookup but was refused while the other bank
  // picked decides first from the next cycle until it picks. Plain
  // alternation lets a port that frees places in step with the turns, such as
  // every fourth cycle, free them always when the same bank decides first.
  reg keep_first_reg;

  wire [1:0] bank_wants = lookup_ready & (lf_offer[1:0] | lf_offer[3:2] | step_here);
  wire first_refused = (first_reg ? bank_wants[1] : bank_wants[0]) && (first_grant == 3'b000);
  wire second_refused = (first_reg ? bank_wants[0] : bank_wants[1]) && (second_grant == 3'b000);
  wire first_picked = first_grant != 3'b000;
  wire second_picked = second_grant != 3'b000;
  wire swap_turns = second_refused && first_picked;
  wire keep_turns = first_refused && (second_picked || keep_first_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      first_reg <= 1'b0;
      keep_first_reg <= 1'b0;
      mask_reg[0] <= 3'b111;
      mask_reg[1] <= 3'b111;
      rsv_count_reg <= {NEED_W{1'b0}};
    end else begin
      first_reg <= keep_turns ? first_reg : !first_reg;
      keep_first_reg <= swap_turns || keep_turns;
      if (grant[2:0] != 3'b000) mask_reg[0] <= ~(grant[2:0] | (grant[2:0] - 3'd1));
      if (grant[5:3] != 3'b000) mask_reg[1] <= ~(grant[5:3] | (grant[5:3] - 3'd1));
      rsv_count_reg <= first_places + second_places;
    end
  end

  assign rsv_count = rsv_count_reg;

  // Lookups into the skid buffers
  localparam LOOKUP_W = LINE_W + SLOT_W;
  wire [1:0] lookup_valid;
  wire [1:0] send_low;

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire [2:0] pick = grant[bank*3+:3];
      wire [LINE_W-1:0] line = pick[1] ? lf_head_line[bank*LINE_W+:LINE_W] :
          pick[2] ? lf_head_line[(2+bank)*LINE_W+:LINE_W] :
          (low_here[bank] ? step_head_low_line : step_head_high_line);
      wire [SLOT_W-1:0] slot = pick[1] ? {1'b1, lf_head_walk[bank*ID_W+:ID_W], 1'b1} :
          pick[2] ? {1'b1, lf_head_walk[(2+bank)*ID_W+:ID_W], 1'b1} :
          {1'b0, step_head_id, !low_here[bank]};

      assign lookup_valid[bank] = pick != 3'b000;
      assign step_grant[bank] = pick[0];
      assign send_low[bank] = pick[0] && low_here[bank];
      assign lf_head_taken[bank] = pick[1];
      assign lf_head_taken[2+bank] = pick[2];

      kn_skid #(
          .WIDTH(LOOKUP_W)
      ) u_lookup_skid (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(lookup_valid[bank]),
          .s_ready(lookup_ready[bank]),
          .s_data ({line, slot}),
          .m_valid(m_lk_valid[bank]),
          .m_ready(m_lk_ready[bank]),
          .m_data ({m_lk_line[bank*LINE_W+:LINE_W], m_lk_slot[bank*SLOT_W+:SLOT_W]})
      );
    end
  endgenerate

  wire low_sent = |send_low;
  wire high_sent = |(step_grant & ~send_low);

  assign step_pop = step_head_valid && (!need_low || low_sent) && (!need_high || high_sent);

  always @(posedge clk) begin
    if (!rst_n) begin
      step_low_done_reg  <= 1'b0;
      step_high_done_reg <= 1'b0;
      step_reserved_reg  <= 1'b0;
    end else if (step_pop) begin
      step_low_done_reg  <= 1'b0;
      step_high_done_reg <= 1'b0;
      step_reserved_reg  <= 1'b0;
    end else begin
      step_low_done_reg  <= step_low_done_reg || low_sent;
      step_high_done_reg <= step_high_done_reg || high_sent;
      step_reserved_reg  <= step_reserved_reg || (|step_grant);
    end
  end

  // Response lanes, one per context parity
  wire [            1:0] lane_res_valid;
  wire [            1:0] own_valid;
  wire [     2*ID_W-1:0] own_walk;
  wire [    2*ROW_W-1:0] own_row;
  wire [ 2*STATUS_W-1:0] own_status;
  wire [            1:0] cross_valid;
  wire [     2*ID_W-1:0] cross_walk;
  wire [    2*ROW_W-1:0] cross_row;
  wire [ 2*STATUS_W-1:0] cross_status;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      kn_occ_lane #(
          .CONTEXTS(CONTEXTS),
          .SLOT_W  (SLOT_W)
      ) u_lane (
          .clk                    (clk),
          .rst_n                  (rst_n),
          .cfg_primary_offset     (primary_reg[OFS_W-1:0]),
          .cfg_c_count            (c_count_reg),
          .table_wen              (step_table_wen && (step_table_id[0] == lane)),
          .table_waddr            (step_table_id[ID_W-1:1]),
          .table_two              (step_table_two),
          .table_dir              (step_table_dir),
          .table_sym              (step_table_sym),
          .table_has0             (step_table_has0),
          .table_primary0         (step_table_primary0),
          .table_offset0          (step_table_offset0),
          .table_has1             (step_table_has1),
          .table_primary1         (step_table_primary1),
          .table_offset1          (step_table_offset1),
          .table_sent             (step_table_sent),
          .table_other            (step_table_other),
          .lf_table_wen           (lf_table_wen[lane]),
          .lf_table_waddr         (lf_table_waddr[lane*(ID_W-1)+:ID_W-1]),
          .lf_table_primary       (lf_table_primary[lane]),
          .lf_table_offset        (lf_table_offset[lane*OFS_W+:OFS_W]),
          .lf_table_pair          (lf_table_pair[lane]),
          .lf_table_partner       (lf_table_partner[lane*(ID_W-1)+:ID_W-1]),
          .lf_table_partner_offset(lf_table_partner_offset[lane*OFS_W+:OFS_W]),
          .s_rsp_valid            (s_rsp_valid[lane]),
          .s_rsp_slot             (s_rsp_slot[lane*SLOT_W+:SLOT_W]),
          .s_rsp_data             (s_rsp_data[lane*`KN_MEM_DATA_W+:`KN_MEM_DATA_W]),
          .s_rsp_err              (s_rsp_err[lane*`KN_MERR_W+:`KN_MERR_W]),
          .m_res_valid            (lane_res_valid[lane]),
          .m_res_ctx              (m_res_ctx[lane*ID_W+:ID_W]),
          .m_res_ivl              (m_res_ivl[lane*`KN_IVL_W+:`KN_IVL_W]),
          .m_res_status           (m_res_status[lane*STATUS_W+:STATUS_W]),
          .m_lf_valid             (own_valid[lane]),
          .m_lf_walk              (own_walk[lane*ID_W+:ID_W]),
          .m_lf_row               (own_row[lane*ROW_W+:ROW_W]),
          .m_lf_status            (own_status[lane*STATUS_W+:STATUS_W]),
          .m_cross_valid          (cross_valid[lane]),
          .m_cross_walk           (cross_walk[lane*ID_W+:ID_W]),
          .m_cross_row            (cross_row[lane*ROW_W+:ROW_W]),
          .m_cross_status         (cross_status[lane*STATUS_W+:STATUS_W])
      );
    end
  endgenerate

  assign m_res_valid = lane_res_valid;

  // Crossing queues: the partner answers that lane 1 - d made for lane d.
  // A pair is formed only with a place reserved here, so the queue never
  // refuses one, and its answers leave in cycles without an answer of the
  // lane's own.
  localparam CROSS_W = ID_W + ROW_W + STATUS_W;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_cross
      localparam OTHER = 1 - lane;
      wire               queue_valid;
      wire               queue_ready;
      wire [CROSS_W-1:0] queue_data;
      wire [$clog2(CROSS_DEPTH+1)-1:0] queue_count;

      kn_fifo #(
          .WIDTH(CROSS_W),
          .DEPTH(CROSS_DEPTH)
      ) u_cross_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(cross_valid[OTHER]),
          .s_ready(queue_ready),
          .s_data ({
            cross_walk[OTHER*ID_W+:ID_W],
            cross_row[OTHER*ROW_W+:ROW_W],
            cross_status[OTHER*STATUS_W+:STATUS_W]
          }),
          .m_valid(queue_valid),
          .m_ready(!own_valid[lane]),
          .m_data (queue_data),
          .count  (queue_count)
      );

      wire unused_queue = &{1'b0, queue_ready, queue_count};

      assign cross_done[lane] = queue_valid && !own_valid[lane];
      assign m_lf_valid[lane] = own_valid[lane] || queue_valid;
      assign m_lf_walk[lane*ID_W+:ID_W] = own_valid[lane] ? own_walk[lane*ID_W+:ID_W] :
          queue_data[CROSS_W-1-:ID_W];
      assign m_lf_row[lane*ROW_W+:ROW_W] = own_valid[lane] ? own_row[lane*ROW_W+:ROW_W] :
          queue_data[STATUS_W+:ROW_W];
      assign m_lf_status[lane*STATUS_W+:STATUS_W] = own_valid[lane] ?
          own_status[lane*STATUS_W+:STATUS_W] : queue_data[0+:STATUS_W];
    end
  endgenerate

  // Busy: requests accepted and not yet answered. A request is counted one
  // cycle after it is taken, to keep the count off the ready path, and busy
  // covers that cycle on its own.
  reg  [           2:0] take_reg;
  reg  [INFLIGHT_W-1:0] inflight_reg;
  reg                   busy_reg;
  wire [INFLIGHT_W-1:0] started = {{(INFLIGHT_W - 1) {1'b0}}, take_reg[0]} +
      {{(INFLIGHT_W - 1) {1'b0}}, take_reg[1]} + {{(INFLIGHT_W - 1) {1'b0}}, take_reg[2]};
  wire [INFLIGHT_W-1:0] finished = {{(INFLIGHT_W - 1) {1'b0}}, lane_res_valid[0]} +
      {{(INFLIGHT_W - 1) {1'b0}}, lane_res_valid[1]} + {{(INFLIGHT_W - 1) {1'b0}}, m_lf_valid[0]} +
      {{(INFLIGHT_W - 1) {1'b0}}, m_lf_valid[1]};

  always @(posedge clk) begin
    if (!rst_n) begin
      take_reg     <= 3'b000;
      inflight_reg <= {INFLIGHT_W{1'b0}};
      busy_reg     <= 1'b0;
    end else begin
      take_reg     <= {s_lf_valid & s_lf_ready, s_step_valid && s_step_ready};
      inflight_reg <= inflight_reg + started - finished;
      busy_reg     <= (|take_reg) || (inflight_reg != {INFLIGHT_W{1'b0}});
    end
  end

  // Registered busy
  assign busy = busy_reg;

endmodule

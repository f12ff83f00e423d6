// Occurrence counting: bucket requests, popcount, bidirectional update, LF step
`include "kn_defs.vh"

// A step and one LF step on each of the two LF lanes can be accepted every
// cycle. Steps (kn_occ_step) and LF steps (kn_occ_lf) find their bucket lines
// in stages that never stall and wait in issue queues, and each cache bank
// takes one lookup a cycle from the head step or the LF queue heads of that
// bank, in round-robin order among those whose port has room. A lookup whose
// room went before it reached the cache steps aside into a parking place. Each of the two response lanes (kn_occ_lane)
// counts one returned line a cycle and never stalls. The answer for the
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
    // bucket lookups, one port per cache bank (bank = line bit 0), and the
    // ports that can take a reservation
    input  wire [          `KN_PORTS-1:0] rsv_room,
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

  // Issue: one lookup per bank a cycle
  //
  // A bank has three requesters: the head step, which offers its one or two
  // lookups of this bank in either order, and the LF queue head of each lane
  // for this bank. Every head carries its line's port from a register. A
  // round-robin pointer per bank picks one among those whose port has
  // rsv_room, so a port with a full queue holds up only its own lookups. A
  // pick goes in only while the skid buffer behind it has room, so it never
  // stands waiting. The skid buffer keeps the pick and the line select off
  // the cache's port logic.
  reg step_low_done_reg;
  reg step_high_done_reg;

  wire need_low = step_head_two && !step_low_done_reg;
  wire need_high = !step_high_done_reg;
  wire [1:0] offer_low;
  wire [1:0] offer_high;
  wire [1:0] step_grant;
  wire [5:0] grant;
  wire [1:0] contended;
  wire [1:0] lookup_valid;
  wire [1:0] lookup_ready;
  wire [1:0] lookup_taken = lookup_valid & lookup_ready;
  wire [2*LINE_W-1:0] lookup_line;
  wire [2*SLOT_W-1:0] lookup_slot;
  wire [3:0] lookup_port;

  localparam LOOKUP_W = LINE_W + SLOT_W + 2;
  wire [1:0] buffer_valid;
  wire [1:0] buffer_take;
  wire [2*LOOKUP_W-1:0] buffer_data;

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire [1:0] lane0_port = lf_head_port[bank*2+:2];
      wire [1:0] lane1_port = lf_head_port[(2+bank)*2+:2];
      wire low_ok = step_head_valid && need_low && (step_head_low_line[0] == bank) &&
          rsv_room[step_head_low_port];
      wire high_ok = step_head_valid && need_high && (step_head_high_line[0] == bank) &&
          rsv_room[step_head_high_port];
      wire [2:0] want = {
        lf_head_valid[2+bank] && rsv_room[lane1_port],
        lf_head_valid[bank] && rsv_room[lane0_port],
        low_ok || high_ok
      };
      wire [1:0] arb_index;
      wire [2:0] pick = grant[bank*3+:3];

      assign offer_low[bank] = low_ok;
      assign offer_high[bank] = !low_ok;
      assign contended[bank] = (want != 3'b000) && ((want & (want - 3'd1)) != 3'b000);

      kn_rr_arb #(
          .N(3)
      ) u_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (want),
          .grant      (grant[bank*3+:3]),
          .grant_index(arb_index),
          .advance    (lookup_taken[bank])
      );

      assign step_grant[bank] = pick[0];
      assign lf_head_taken[bank] = lookup_taken[bank] && pick[1];
      assign lf_head_taken[2+bank] = lookup_taken[bank] && pick[2];
      assign lookup_valid[bank] = (pick != 3'b000) && lookup_ready[bank];
      assign lookup_line[bank*LINE_W+:LINE_W] =
          pick[1] ? lf_head_line[bank*LINE_W+:LINE_W] :
          pick[2] ? lf_head_line[(2+bank)*LINE_W+:LINE_W] :
          (low_ok ? step_head_low_line : step_head_high_line);
      assign lookup_slot[bank*SLOT_W+:SLOT_W] =
          pick[1] ? {1'b1, lf_head_walk[bank*ID_W+:ID_W], 1'b1} :
          pick[2] ? {1'b1, lf_head_walk[(2+bank)*ID_W+:ID_W], 1'b1} :
          {1'b0, step_head_id, !low_ok};
      assign lookup_port[bank*2+:2] = pick[1] ? lane0_port : pick[2] ? lane1_port :
          (low_ok ? step_head_low_port : step_head_high_port);

      wire unused_arb_index = &{1'b0, arb_index};

      kn_skid #(
          .WIDTH(LOOKUP_W)
      ) u_lookup_skid (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(lookup_valid[bank]),
          .s_ready(lookup_ready[bank]),
          .s_data ({
            lookup_line[bank*LINE_W+:LINE_W], lookup_slot[bank*SLOT_W+:SLOT_W],
            lookup_port[bank*2+:2]
          }),
          .m_valid(buffer_valid[bank]),
          .m_ready(buffer_take[bank]),
          .m_data (buffer_data[bank*LOOKUP_W+:LOOKUP_W])
      );
    end
  endgenerate

  wire low_sent = |(lookup_taken & step_grant & offer_low);
  wire high_sent = |(lookup_taken & step_grant & offer_high);

  assign step_pop = step_head_valid && (!need_low || low_sent) && (!need_high || high_sent);

  always @(posedge clk) begin
    if (!rst_n) begin
      step_low_done_reg  <= 1'b0;
      step_high_done_reg <= 1'b0;
    end else if (step_pop) begin
      step_low_done_reg  <= 1'b0;
      step_high_done_reg <= 1'b0;
    end else begin
      step_low_done_reg  <= step_low_done_reg || low_sent;
      step_high_done_reg <= step_high_done_reg || high_sent;
    end
  end

  // Offer: an output register and a parking place per bank
  //
  // A port's room can still go between the pick and the offer, when another
  // lookup for it entered first. Such a lookup is not offered. It moves to
  // the bank's parking place, so the lookups behind it go on, and comes back
  // to the output register once its port has room again. A lookup is offered
  // only while its port has room, and stays offered until the cache takes
  // it. So that its room cannot go meanwhile, a bank never offers a port that
  // the other bank is already offering. When both start on one port in the
  // same cycle, the bank named by first_reg goes, and first_reg turns.
  reg [1:0] out_valid_reg;
  reg [1:0] out_offered_reg;
  reg [2*LOOKUP_W-1:0] out_data_reg;
  reg [1:0] park_valid_reg;
  reg [2*LOOKUP_W-1:0] park_data_reg;
  reg first_reg;

  wire [1:0] out_port0 = out_data_reg[0+:2];
  wire [1:0] out_port1 = out_data_reg[LOOKUP_W+:2];
  wire [1:0] start = out_valid_reg & ~out_offered_reg &
      {rsv_room[out_port1], rsv_room[out_port0]};
  wire same_port = out_port0 == out_port1;
  wire conflict = (start == 2'b11) && same_port;
  wire [1:0] blocked = {
    (conflict && first_reg == 1'b0) || (out_offered_reg[0] && same_port),
    (conflict && first_reg == 1'b1) || (out_offered_reg[1] && same_port)
  };

  assign m_lk_valid = out_offered_reg | (start & ~blocked);

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_offer
      wire [LOOKUP_W-1:0] out_data = out_data_reg[bank*LOOKUP_W+:LOOKUP_W];
      wire [LOOKUP_W-1:0] park_data = park_data_reg[bank*LOOKUP_W+:LOOKUP_W];
      wire taken = m_lk_valid[bank] && m_lk_ready[bank];
      wire out_free = !out_valid_reg[bank] || taken;
      wire stuck = out_valid_reg[bank] && !out_offered_reg[bank] && !rsv_room[out_data[1:0]];
      wire park_room = park_valid_reg[bank] && rsv_room[park_data[1:0]];
      wire from_park = park_room && (out_free || stuck);
      wire to_park = stuck && (!park_valid_reg[bank] || park_room);

      assign buffer_take[bank] = buffer_valid[bank] && !from_park && (out_free || to_park);
      assign m_lk_line[bank*LINE_W+:LINE_W] = out_data[LOOKUP_W-1-:LINE_W];
      assign m_lk_slot[bank*SLOT_W+:SLOT_W] = out_data[2+:SLOT_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          out_valid_reg[bank]   <= 1'b0;
          out_offered_reg[bank] <= 1'b0;
          park_valid_reg[bank]  <= 1'b0;
        end else begin
          if (from_park || buffer_take[bank]) out_valid_reg[bank] <= 1'b1;
          else if (out_free || to_park) out_valid_reg[bank] <= 1'b0;
          out_offered_reg[bank] <= m_lk_valid[bank] && !m_lk_ready[bank];
          if (to_park) park_valid_reg[bank] <= 1'b1;
          else if (from_park) park_valid_reg[bank] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (from_park) out_data_reg[bank*LOOKUP_W+:LOOKUP_W] <= park_data;
        else if (buffer_take[bank]) out_data_reg[bank*LOOKUP_W+:LOOKUP_W] <=
            buffer_data[bank*LOOKUP_W+:LOOKUP_W];
        if (to_park) park_data_reg[bank*LOOKUP_W+:LOOKUP_W] <= out_data;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) first_reg <= 1'b0;
    else if (conflict) first_reg <= !first_reg;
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
  wire [INFLIGHT_W-1:0] started = {{(INFLIGHT_W - 1) {1'b0}}, take_reg[0]} +
      {{(INFLIGHT_W - 1) {1'b0}}, take_reg[1]} + {{(INFLIGHT_W - 1) {1'b0}}, take_reg[2]};
  wire [INFLIGHT_W-1:0] finished = {{(INFLIGHT_W - 1) {1'b0}}, lane_res_valid[0]} +
      {{(INFLIGHT_W - 1) {1'b0}}, lane_res_valid[1]} + {{(INFLIGHT_W - 1) {1'b0}}, m_lf_valid[0]} +
      {{(INFLIGHT_W - 1) {1'b0}}, m_lf_valid[1]};

  always @(posedge clk) begin
    if (!rst_n) begin
      take_reg     <= 3'b000;
      inflight_reg <= {INFLIGHT_W{1'b0}};
    end else begin
      take_reg     <= {s_lf_valid & s_lf_ready, s_step_valid && s_step_ready};
      inflight_reg <= inflight_reg + started - finished;
    end
  end

  assign busy = (|take_reg) || (inflight_reg != {INFLIGHT_W{1'b0}});

  wire unused_contended = &{1'b0, contended};

endmodule

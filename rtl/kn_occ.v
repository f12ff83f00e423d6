// Occurrence counting: bucket requests, popcount, bidirectional update, LF step
`include "kn_defs.vh"

// A step and one LF step on each of the two LF lanes can be accepted every
// cycle. Steps (kn_occ_step) and LF steps (kn_occ_lf) find their bucket lines
// in stages that never stall and wait in ready lists by port, and each cache
// bank picks one lookup a cycle among the list heads whose ports are open
// (kn_occ_pick). The pick takes the lookup's place in its port queue, so a
// picked lookup never waits for a port. Each of the two response lanes
// (kn_occ_lane) counts one returned line a cycle and never stalls. The answer
// for the partner walk of a paired LF lookup crosses to its own lane through
// a small queue, and leaves whenever that lane has no answer of its own.
module kn_occ #(
    parameter CONTEXTS    = 512,
    parameter SLOT_W      = $clog2(CONTEXTS) + 2,
    parameter CROSS_DEPTH = 16,
    parameter AGE         = 32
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
    // ports open to this cycle's picks, and the places picked the cycle before
    input  wire [                 `KN_PORTS-1:0] port_open,
    output wire [`KN_PICK_PLACES_W*`KN_PORTS-1:0] rsv_count,
    // ports whose lookups waited last cycle because they were closed
    output wire [                 `KN_PORTS-1:0] picks_waiting,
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

  genvar lane;

  localparam PORTS = `KN_PORTS;

  // Steps
  wire                    step_table_wen;
  wire [        ID_W-1:0] step_table_id;
  wire                    step_table_two;
  wire                    step_table_dir;
  wire [             1:0] step_table_sym;
  wire                    step_table_has0;
  wire                    step_table_primary0;
  wire [       OFS_W-1:0] step_table_offset0;
  wire                    step_table_has1;
  wire                    step_table_primary1;
  wire [       OFS_W-1:0] step_table_offset1;
  wire                    step_table_sent;
  wire [       ROW_W-1:0] step_table_other;
  wire [       PORTS-1:0] step_head_valid;
  wire [  PORTS*ID_W-1:0] step_head_id;
  wire [       PORTS-1:0] step_head_two;
  wire [PORTS*LINE_W-1:0] step_head_low_line;
  wire [PORTS*LINE_W-1:0] step_head_high_line;
  wire [     2*PORTS-1:0] step_head_low_port;
  wire [     2*PORTS-1:0] step_head_high_port;
  wire [       PORTS-1:0] step_head_old;
  wire [       PORTS-1:0] step_head_take;
  wire [       PORTS-1:0] step_head_move;
  wire [     2*PORTS-1:0] step_head_move_to;

  kn_occ_step #(
      .CONTEXTS(CONTEXTS),
      .AGE     (AGE)
  ) u_step (
      .clk           (clk),
      .rst_n         (rst_n),
      .primary       (primary_reg),
      .base_line     (base_line_reg),
      .port_open     (port_open),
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
      .head_old      (step_head_old),
      .head_take     (step_head_take),
      .head_move     (step_head_move),
      .head_move_to  (step_head_move_to)
  );

  // LF steps
  wire [           1:0] lf_table_wen;
  wire [2*(ID_W-1)-1:0] lf_table_waddr;
  wire [           1:0] lf_table_primary;
  wire [   2*OFS_W-1:0] lf_table_offset;
  wire [           1:0] lf_table_pair;
  wire [2*(ID_W-1)-1:0] lf_table_partner;
  wire [   2*OFS_W-1:0] lf_table_partner_offset;
  wire [          15:0] lf_head_valid;
  wire [   16*ID_W-1:0] lf_head_walk;
  wire [ 16*LINE_W-1:0] lf_head_line;
  wire [          15:0] lf_head_take;
  wire [           1:0] cross_done;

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
      .head_take           (lf_head_take),
      .cross_done          (cross_done)
  );

  // Lookups: one per bank a cycle, each with its places taken at the pick
  kn_occ_pick #(
      .CONTEXTS(CONTEXTS),
      .SLOT_W  (SLOT_W)
  ) u_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_open     (port_open),
      .rsv_count     (rsv_count),
      .picks_waiting (picks_waiting),
      .step_valid    (step_head_valid),
      .step_id       (step_head_id),
      .step_two      (step_head_two),
      .step_low_line (step_head_low_line),
      .step_high_line(step_head_high_line),
      .step_low_port (step_head_low_port),
      .step_high_port(step_head_high_port),
      .step_old      (step_head_old),
      .step_take     (step_head_take),
      .step_move     (step_head_move),
      .step_move_to  (step_head_move_to),
      .lf_valid      (lf_head_valid),
      .lf_walk       (lf_head_walk),
      .lf_line       (lf_head_line),
      .lf_take       (lf_head_take),
      .m_lk_valid    (m_lk_valid),
      .m_lk_ready    (m_lk_ready),
      .m_lk_line     (m_lk_line),
      .m_lk_slot     (m_lk_slot)
  );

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

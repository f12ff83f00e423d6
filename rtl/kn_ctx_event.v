// Event queues and the event pick of the context pipeline
//
// Step returns and retries wait in one queue per context parity, next to the
// 12-mer return queues and the start queue of kn_ctx. Each cycle serves one
// parity, even contexts in even cycles: that parity's arbiter picks one event
// and we register the choice before it addresses the context's RAMs.
`include "kn_defs.vh"

module kn_ctx_event #(
    parameter CONTEXTS = 512,
    parameter CTX_W    = $clog2(CONTEXTS),
    parameter RESULT_W = 128,
    parameter START_W  = 86
) (
    input  wire                  clk,
    input  wire                  rst_n,
    // event sources
    input  wire [           1:0] kret_valid,
    output wire [           1:0] kret_pop,
    input  wire [   2*CTX_W-1:0] kret_ctx,
    input  wire [2*RESULT_W-1:0] kret_result,
    input  wire                  start_valid,
    output wire                  start_pop,
    input  wire [   START_W-1:0] start_head,
    input  wire [           1:0] s_res_valid,
    input  wire [   2*CTX_W-1:0] s_res_ctx,
    input  wire                  self_event,
    input  wire [     CTX_W-1:0] self_ctx,
    output wire [           1:0] retry_push,
    output wire                  retry_pending,
    output wire [           1:0] lane_valid,
    output wire [           1:0] retry_valid,
    // this cycle's choice
    output wire                  parity,
    output wire                  event_valid,
    output wire [           1:0] event_kind,
    output wire [     CTX_W-1:0] event_ctx,
    // registered choice
    output wire                  pick_valid,
    output wire [           1:0] pick_kind,
    output wire [     CTX_W-1:0] pick_ctx,
    output wire [  RESULT_W-1:0] pick_kret,
    output wire [   START_W-1:0] pick_start
);

  localparam HALF = CONTEXTS / 2;
  localparam HALF_W = CTX_W - 1;

  // Event kinds, in the order of the arbiter's inputs
  localparam EVENT_KRET = 0;
  localparam EVENT_STEP = 1;
  localparam EVENT_START = 2;
  localparam EVENT_RETRY = 3;

  genvar bank;

  // Slot parity, even contexts in even cycles
  reg parity_reg;

  always @(posedge clk) begin
    if (!rst_n) parity_reg <= 1'b0;
    else parity_reg <= !parity_reg;
  end

  assign parity = parity_reg;

  // Retries enter their queue a cycle after the decision, to keep the queue's
  // count and ready off the decision path
  reg [       1:0] retry_push_reg;
  reg [HALF_W-1:0] retry_half_reg;

  assign retry_push = {2{self_event}} & {self_ctx[0], !self_ctx[0]};
  assign retry_pending = |retry_push_reg;

  always @(posedge clk) begin
    if (!rst_n) retry_push_reg <= 2'b00;
    else retry_push_reg <= retry_push;
  end

  always @(posedge clk) begin
    retry_half_reg <= self_ctx[CTX_W-1:1];
  end

  // Step returns and retries by parity
  wire [         1:0] lane_pop;
  wire [2*HALF_W-1:0] lane_head;
  wire [         1:0] retry_pop;
  wire [2*HALF_W-1:0] retry_head;

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_queue
      wire lane_queue_ready;
      wire retry_queue_ready;
      wire [$clog2(HALF+1)-1:0] lane_queue_count;
      wire [$clog2(HALF+1)-1:0] retry_queue_count;

      // Queues hold one entry per context of the parity, so they never fill
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_queue = &{1'b0, lane_queue_ready, retry_queue_ready, lane_queue_count,
          retry_queue_count};
      /* verilator lint_on UNUSEDSIGNAL */

      kn_fifo #(
          .WIDTH(HALF_W),
          .DEPTH(HALF)
      ) lane_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_res_valid[bank]),
          .s_ready(lane_queue_ready),
          .s_data (s_res_ctx[bank*CTX_W+1+:HALF_W]),
          .m_valid(lane_valid[bank]),
          .m_ready(lane_pop[bank]),
          .m_data (lane_head[bank*HALF_W+:HALF_W]),
          .count  (lane_queue_count)
      );

      kn_fifo #(
          .WIDTH(HALF_W),
          .DEPTH(HALF)
      ) retry_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(retry_push_reg[bank]),
          .s_ready(retry_queue_ready),
          .s_data (retry_half_reg),
          .m_valid(retry_valid[bank]),
          .m_ready(retry_pop[bank]),
          .m_data (retry_head[bank*HALF_W+:HALF_W]),
          .count  (retry_queue_count)
      );
    end
  endgenerate

  // Pick one event of this cycle's parity
  //
  // Each parity has its own arbiter and its own choice of context, and the
  // cycle's parity only picks between the two at the end, so it stays off the
  // arbitration and the queue heads.
  wire [CTX_W-1:0] start_head_ctx = start_head[CTX_W-1:0];
  wire [3:0] event_grant;
  wire [3:0] parity_grant[0:1];
  wire [1:0] parity_kind[0:1];
  wire [CTX_W-1:0] parity_ctx[0:1];

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_pick
      wire [3:0] request = {
        retry_valid[bank],
        start_valid && (start_head_ctx[0] == bank),
        lane_valid[bank],
        kret_valid[bank]
      };
      wire parity_bit = bank;

      kn_rr_arb #(
          .N(4)
      ) event_arbiter (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (request),
          .grant      (parity_grant[bank]),
          .grant_index(parity_kind[bank]),
          .advance    (parity_reg == parity_bit)
      );

      assign parity_ctx[bank] = parity_grant[bank][EVENT_KRET] ? kret_ctx[bank*CTX_W+:CTX_W] :
          parity_grant[bank][EVENT_STEP] ? {lane_head[bank*HALF_W+:HALF_W], parity_bit} :
          parity_grant[bank][EVENT_START] ? start_head_ctx :
          {retry_head[bank*HALF_W+:HALF_W], parity_bit};
    end
  endgenerate

  assign event_grant = parity_reg ? parity_grant[1] : parity_grant[0];
  assign event_kind = parity_reg ? parity_kind[1] : parity_kind[0];
  assign event_ctx = parity_reg ? parity_ctx[1] : parity_ctx[0];
  assign event_valid = |event_grant;
  assign kret_pop = {2{event_grant[EVENT_KRET]}} & {parity_reg, !parity_reg};
  assign start_pop = event_grant[EVENT_START];
  assign lane_pop = {2{event_grant[EVENT_STEP]}} & {parity_reg, !parity_reg};
  assign retry_pop = {2{event_grant[EVENT_RETRY]}} & {parity_reg, !parity_reg};

  // The picked event is registered before it addresses the state and result
  // RAMs, because the parity choice and the arbiter would otherwise drive
  // every RAM tile's address pins directly.
  reg                pick_valid_reg;
  reg [         1:0] pick_kind_reg;
  reg [   CTX_W-1:0] pick_ctx_reg;
  reg [RESULT_W-1:0] pick_kret_reg;
  reg [ START_W-1:0] pick_start_reg;

  always @(posedge clk) begin
    if (!rst_n) pick_valid_reg <= 1'b0;
    else pick_valid_reg <= event_valid;
  end

  // These load every cycle, to keep the grant off a wide enable
  always @(posedge clk) begin
    pick_kind_reg  <= event_kind;
    pick_ctx_reg   <= event_ctx;
    pick_kret_reg  <= parity_reg ? kret_result[2*RESULT_W-1:RESULT_W] : kret_result[RESULT_W-1:0];
    pick_start_reg <= start_head;
  end

  assign pick_valid = pick_valid_reg;
  assign pick_kind  = pick_kind_reg;
  assign pick_ctx   = pick_ctx_reg;
  assign pick_kret  = pick_kret_reg;
  assign pick_start = pick_start_reg;

  // Lane 0 carries even contexts and lane 1 odd ones, so the parity bit of a
  // step return is implied
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = &{1'b0, s_res_ctx[CTX_W], s_res_ctx[0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

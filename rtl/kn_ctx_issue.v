// Request queues of the context pipeline: 12-mer lookups, steps, summaries and records
//
// A request enters its queue one cycle after the decision, with its payload
// taken from the registered new state by kn_ctx_payload, so the decision
// drives a few flops and not the enables and data of every queue entry. A queue counts as ready only
// while it has room for the request on its way as well. Steps have a third
// place, their output register, so that they can still leave one a cycle
// while the port stalls now and then.
`include "kn_defs.vh"

module kn_ctx_issue #(
    parameter CTX_W        = 9,
    parameter LIST_W       = 6,
    parameter RESEED_DEPTH = `KN_RESEED_DEPTH,
    parameter INFO_W       = 78,
    parameter STATE_W      = 649
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // decision
    input  wire                         issue_kmer,
    input  wire                         issue_step,
    input  wire                         issue_summary,
    input  wire                         issue_record,
    output wire                         kmer_ready,
    output wire                         step_ready,
    output wire                         summary_ready,
    output wire                         record_ready,
    output wire                         records_drained,
    output wire                         holding,
    // registered new state, a cycle after the decision
    input  wire [            CTX_W-1:0] ctx,
    input  wire [          STATE_W-1:0] held_state,
    // requests out
    output wire                         m_kmer_valid,
    input  wire                         m_kmer_ready,
    output wire [            CTX_W-1:0] m_kmer_ctx,
    output wire [       `KN_KMER_W-1:0] m_kmer_value,
    output wire                         m_step_valid,
    input  wire                         m_step_ready,
    output wire [            CTX_W-1:0] m_step_ctx,
    output wire                         m_step_dir,
    output wire [        `KN_SYM_W-1:0] m_step_sym,
    output wire [        `KN_IVL_W-1:0] m_step_ivl,
    output wire                         m_sum_valid,
    input  wire                         m_sum_ready,
    output wire [      `KN_EPOCH_W-1:0] m_sum_epoch,
    output wire [   `KN_READ_IDX_W-1:0] m_sum_read,
    output wire [     `KN_STATUS_W-1:0] m_sum_status,
    output wire [       `KN_FLAG_W-1:0] m_sum_flags,
    output wire [`KN_SUM_PAYLOAD_W-1:0] m_sum_payload,
    output wire [            CTX_W-1:0] m_sum_ctx,
    output wire                         m_rec_valid,
    input  wire                         m_rec_ready,
    output wire [      `KN_EPOCH_W-1:0] m_rec_epoch,
    output wire [     `KN_RECORD_W-1:0] m_rec_data,
    output wire [            CTX_W-1:0] m_rec_ctx
);

  // Payloads
  wire [      `KN_EPOCH_W-1:0] epoch;
  wire [   `KN_READ_IDX_W-1:0] read_index;
  wire [       `KN_KMER_W-1:0] kmer_value;
  wire                         step_dir;
  wire [        `KN_SYM_W-1:0] step_sym;
  wire [        `KN_IVL_W-1:0] step_ivl;
  wire [     `KN_STATUS_W-1:0] summary_status;
  wire [       `KN_FLAG_W-1:0] summary_flags;
  wire [`KN_SUM_PAYLOAD_W-1:0] summary_payload;
  wire [     `KN_RECORD_W-1:0] record_data;

  kn_ctx_payload #(
      .LIST_W      (LIST_W),
      .RESEED_DEPTH(RESEED_DEPTH),
      .INFO_W      (INFO_W),
      .STATE_W     (STATE_W)
  ) payload (
      .held_state     (held_state),
      .epoch          (epoch),
      .read_index     (read_index),
      .kmer_value     (kmer_value),
      .step_dir       (step_dir),
      .step_sym       (step_sym),
      .step_ivl       (step_ivl),
      .summary_status (summary_status),
      .summary_flags  (summary_flags),
      .summary_payload(summary_payload),
      .record_data    (record_data)
  );

  localparam KMER_REQUEST_W = CTX_W + `KN_KMER_W;
  localparam STEP_REQUEST_W = CTX_W + 1 + `KN_SYM_W + `KN_IVL_W;
  localparam SUMMARY_W = CTX_W + `KN_EPOCH_W + `KN_READ_IDX_W + `KN_STATUS_W + `KN_FLAG_W +
      `KN_SUM_PAYLOAD_W;
  localparam RECORD_W = `KN_EPOCH_W + `KN_RECORD_W + CTX_W;
  localparam QUEUE_DEPTH = 2;
  localparam QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam STEP_QUEUE_DEPTH = 2;
  localparam STEP_COUNT_W = $clog2(STEP_QUEUE_DEPTH + 1) + 1;
  localparam [QUEUE_COUNT_W-1:0] QUEUE_LIMIT = QUEUE_DEPTH;
  localparam [STEP_COUNT_W-1:0] STEP_QUEUE_LIMIT = 3;

  wire [QUEUE_COUNT_W-1:0] kmer_queue_count;
  wire [ STEP_COUNT_W-2:0] step_queue_count;
  wire [QUEUE_COUNT_W-1:0] summary_queue_count;
  wire [QUEUE_COUNT_W-1:0] record_queue_count;
  wire                     kmer_push_ready;
  wire                     step_push_ready;
  wire                     summary_push_ready;
  wire                     record_push_ready;
  reg                      kmer_hold_reg;
  reg                      step_hold_reg;
  reg                      step_out_valid_reg;
  reg                      summary_hold_reg;
  reg                      record_hold_reg;

  // Requests on their way
  always @(posedge clk) begin
    if (!rst_n) begin
      kmer_hold_reg    <= 1'b0;
      step_hold_reg    <= 1'b0;
      summary_hold_reg <= 1'b0;
      record_hold_reg  <= 1'b0;
    end else begin
      kmer_hold_reg    <= issue_kmer;
      step_hold_reg    <= issue_step;
      summary_hold_reg <= issue_summary;
      record_hold_reg  <= issue_record;
    end
  end

  assign holding = kmer_hold_reg || step_hold_reg || summary_hold_reg || record_hold_reg;

  // Room in each queue
  assign kmer_ready = (kmer_queue_count + {{(QUEUE_COUNT_W - 1) {1'b0}}, kmer_hold_reg}) <
      QUEUE_LIMIT;
  assign step_ready = ({1'b0, step_queue_count} +
      {{(STEP_COUNT_W - 1) {1'b0}}, step_out_valid_reg} +
      {{(STEP_COUNT_W - 1) {1'b0}}, step_hold_reg}) < STEP_QUEUE_LIMIT;
  assign summary_ready = (summary_queue_count +
      {{(QUEUE_COUNT_W - 1) {1'b0}}, summary_hold_reg}) < QUEUE_LIMIT;
  assign record_ready = (record_queue_count +
      {{(QUEUE_COUNT_W - 1) {1'b0}}, record_hold_reg}) < QUEUE_LIMIT;
  assign records_drained = (record_queue_count == {QUEUE_COUNT_W{1'b0}}) && !record_hold_reg;

  // 12-mer lookups. The queue is a skid buffer, which holds the same two
  // entries with the same latency as a FIFO but drives the port from a
  // register. A FIFO's read pointer fans out to every bit, and the 12-mer
  // unit adds the table base behind the port.
  reg [QUEUE_COUNT_W-1:0] kmer_count_reg;
  wire kmer_pop = m_kmer_valid && m_kmer_ready;

  always @(posedge clk) begin
    if (!rst_n) kmer_count_reg <= {QUEUE_COUNT_W{1'b0}};
    else if (kmer_hold_reg && !kmer_pop) kmer_count_reg <= kmer_count_reg + 1'b1;
    else if (kmer_pop && !kmer_hold_reg) kmer_count_reg <= kmer_count_reg - 1'b1;
  end

  assign kmer_queue_count = kmer_count_reg;

  kn_skid #(
      .WIDTH(KMER_REQUEST_W)
  ) kmer_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(kmer_hold_reg),
      .s_ready(kmer_push_ready),
      .s_data ({kmer_value, ctx}),
      .m_valid(m_kmer_valid),
      .m_ready(m_kmer_ready),
      .m_data ({m_kmer_value, m_kmer_ctx})
  );

  // A step goes to the port straight from the registered new state when
  // nothing older waits, so it loses no cycle. Otherwise it waits in the
  // output register or behind it in the queue, and the queue's head moves
  // into the register as the port takes each step.
  wire step_queue_valid;
  wire [STEP_REQUEST_W-1:0] step_queue_head;
  wire [STEP_REQUEST_W-1:0] step_request = {step_ivl, step_sym, step_dir, ctx};
  reg [STEP_REQUEST_W-1:0] step_out_reg;
  wire step_out_taken = step_out_valid_reg && m_step_ready;
  wire step_from_queue = step_out_taken && step_queue_valid;
  wire step_from_hold = step_hold_reg && ((step_out_taken && !step_queue_valid) ||
      (!step_out_valid_reg && !m_step_ready));
  wire step_direct = step_hold_reg && !step_out_valid_reg && m_step_ready;
  wire step_push = step_hold_reg && !step_from_hold && !step_direct;

  wire step_out_valid_next = step_from_queue || step_from_hold ||
      (step_out_valid_reg && !m_step_ready);

  always @(posedge clk) begin
    if (!rst_n) step_out_valid_reg <= 1'b0;
    else step_out_valid_reg <= step_out_valid_next;
  end

  // The port's valid has a register of its own, equal to the OR of the
  // output and hold registers, because synthesis leaves the port only a
  // short time after the clock.
  reg step_port_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) step_port_valid_reg <= 1'b0;
    else step_port_valid_reg <= step_out_valid_next || issue_step;
  end

  always @(posedge clk) begin
    if (step_from_queue) step_out_reg <= step_queue_head;
    else if (step_from_hold) step_out_reg <= step_request;
  end

  assign m_step_valid = step_port_valid_reg;
  assign {m_step_ivl, m_step_sym, m_step_dir, m_step_ctx} = step_out_valid_reg ? step_out_reg :
      step_request;

  kn_fifo #(
      .WIDTH(STEP_REQUEST_W),
      .DEPTH(STEP_QUEUE_DEPTH)
  ) step_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(step_push),
      .s_ready(step_push_ready),
      .s_data (step_request),
      .m_valid(step_queue_valid),
      .m_ready(step_from_queue),
      .m_data (step_queue_head),
      .count  (step_queue_count)
  );

  // Summaries and records
  kn_fifo #(
      .WIDTH(SUMMARY_W),
      .DEPTH(QUEUE_DEPTH)
  ) summary_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(summary_hold_reg),
      .s_ready(summary_push_ready),
      .s_data ({summary_payload, summary_flags, summary_status, read_index, epoch, ctx}),
      .m_valid(m_sum_valid),
      .m_ready(m_sum_ready),
      .m_data ({m_sum_payload, m_sum_flags, m_sum_status, m_sum_read, m_sum_epoch, m_sum_ctx}),
      .count  (summary_queue_count)
  );

  kn_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(QUEUE_DEPTH)
  ) record_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(record_hold_reg),
      .s_ready(record_push_ready),
      .s_data ({record_data, epoch, ctx}),
      .m_valid(m_rec_valid),
      .m_ready(m_rec_ready),
      .m_data ({m_rec_data, m_rec_epoch, m_rec_ctx}),
      .count  (record_queue_count)
  );

  // The readiness above keeps every queue from overflowing
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = &{1'b0, kmer_push_ready, step_push_ready, summary_push_ready, record_push_ready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

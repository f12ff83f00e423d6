// 12-mer table lookups for one cluster's contexts
//
// A lookup turns a 12-mer value into a read of the table line that holds its
// entry, tagged with the context and the entry's slot in the line. We take a
// lookup only while a credit is free, and each credit owns one entry of the
// return queue, so a line return is always accepted at once. A credit comes
// back when the context takes the interval.
`include "kn_defs.vh"

module kn_kmer #(
    parameter CONTEXTS = 512,
    parameter CREDITS  = 32
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [  `KN_MEM_ADDR_W-1:0] cfg_kmer_base,
    // lookup requests from the contexts
    input  wire                        s_req_valid,
    output wire                        s_req_ready,
    input  wire [$clog2(CONTEXTS)-1:0] s_req_ctx,
    input  wire [      `KN_KMER_W-1:0] s_req_value,
    // line reads
    output wire                        m_mem_valid,
    input  wire                        m_mem_ready,
    output wire [      `KN_LINE_W-1:0] m_mem_line,
    output wire [      `KN_MTAG_W-1:0] m_mem_tag,
    // line returns (tag kind KMER)
    input  wire                        s_fill_valid,
    output wire                        s_fill_ready,
    input  wire [      `KN_MTAG_W-1:0] s_fill_tag,
    input  wire [  `KN_MEM_DATA_W-1:0] s_fill_data,
    input  wire [      `KN_MERR_W-1:0] s_fill_err,
    // intervals back to the contexts
    output wire                        m_ret_valid,
    input  wire                        m_ret_ready,
    output wire [$clog2(CONTEXTS)-1:0] m_ret_ctx,
    output wire [       `KN_IVL_W-1:0] m_ret_ivl,
    output wire [    `KN_STATUS_W-1:0] m_ret_status,
    output wire                        busy
);

  localparam CTX_W = $clog2(CONTEXTS);
  localparam CREDIT_W = $clog2(CREDITS + 1);
  localparam SLOT_W = 2;
  localparam INDEX_W = 11;
  localparam INDEX_PAD_W = INDEX_W - CTX_W - SLOT_W;
  localparam LINE_OFFSET_W = `KN_MEM_ADDR_W - `KN_LINE_W;
  localparam REQUEST_W = `KN_LINE_W + `KN_MTAG_W;
  localparam RETURN_W = CTX_W + `KN_IVL_W + `KN_STATUS_W;
  localparam [CREDIT_W-1:0] CREDIT_LIMIT = CREDITS;

  // Credits
  reg  [CREDIT_W-1:0] inflight_reg;
  wire                request_queue_ready;
  wire                request_take = s_req_valid && s_req_ready;
  wire                return_take = m_ret_valid && m_ret_ready;

  assign s_req_ready = request_queue_ready && (inflight_reg != CREDIT_LIMIT);

  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg <= {CREDIT_W{1'b0}};
    end else if (request_take && !return_take) begin
      inflight_reg <= inflight_reg + 1'b1;
    end else if (return_take && !request_take) begin
      inflight_reg <= inflight_reg - 1'b1;
    end
  end

  // Line address and tag
  wire [           1:0] request_queue_count;
  wire [   INDEX_W-1:0] request_index;
  wire [`KN_LINE_W-1:0] request_line;

  generate
    if (INDEX_PAD_W > 0) begin : g_index_pad
      assign request_index = {{INDEX_PAD_W{1'b0}}, s_req_ctx, s_req_value[SLOT_W-1:0]};
    end else begin : g_index_full
      assign request_index = {s_req_ctx, s_req_value[SLOT_W-1:0]};
    end
  endgenerate

  assign request_line = cfg_kmer_base[`KN_MEM_ADDR_W-1:LINE_OFFSET_W] +
      {{(`KN_LINE_W - `KN_KMER_W + SLOT_W) {1'b0}}, s_req_value[`KN_KMER_W-1:SLOT_W]};

  kn_fifo #(
      .WIDTH(REQUEST_W),
      .DEPTH(2)
  ) request_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(request_take),
      .s_ready(request_queue_ready),
      .s_data ({request_line, `KN_MTAG_KMER, request_index}),
      .m_valid(m_mem_valid),
      .m_ready(m_mem_ready),
      .m_data ({m_mem_line, m_mem_tag}),
      .count  (request_queue_count)
  );

  // Fill capture
  reg                   fill_valid_reg;
  reg                   fill_ready_reg;
  reg  [     CTX_W-1:0] fill_ctx_reg;
  reg  [`KN_KENT_W-1:0] fill_entry_reg;
  reg  [`KN_MERR_W-1:0] fill_err_reg;
  wire [    SLOT_W-1:0] fill_slot = s_fill_tag[SLOT_W-1:0];
  wire                  fill_take = s_fill_valid && s_fill_ready;

  assign s_fill_ready = fill_ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_valid_reg <= 1'b0;
      fill_ready_reg <= 1'b0;
    end else begin
      fill_valid_reg <= fill_take;
      fill_ready_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (fill_take) begin
      fill_ctx_reg <= s_fill_tag[SLOT_W+:CTX_W];
      case (fill_slot)
        2'd0: fill_entry_reg <= s_fill_data[`KN_KENT_W-1:0];
        2'd1: fill_entry_reg <= s_fill_data[2*`KN_KENT_W-1:`KN_KENT_W];
        2'd2: fill_entry_reg <= s_fill_data[3*`KN_KENT_W-1:2*`KN_KENT_W];
        default: fill_entry_reg <= s_fill_data[4*`KN_KENT_W-1:3*`KN_KENT_W];
      endcase
      fill_err_reg <= s_fill_err;
    end
  end

  // Entry check
  reg [`KN_STATUS_W-1:0] fill_status;
  reg [   `KN_IVL_W-1:0] fill_ivl;

  always @* begin
    fill_ivl = {fill_entry_reg[`KN_KENT_S], fill_entry_reg[`KN_KENT_L], fill_entry_reg[`KN_KENT_K]};
    if (fill_err_reg == `KN_MERR_SLVERR) begin
      fill_status = `KN_ST_MEM_ERROR;
      fill_ivl    = {`KN_IVL_W{1'b0}};
    end else if (fill_err_reg != `KN_MERR_OK || fill_entry_reg[`KN_KENT_RSVD] != 8'd0) begin
      fill_status = `KN_ST_FORMAT_ERROR;
      fill_ivl    = {`KN_IVL_W{1'b0}};
    end else begin
      fill_status = `KN_ST_OK;
    end
  end

  // Return queue, one entry per credit
  wire                return_queue_ready;
  wire [CREDIT_W-1:0] return_queue_count;
  kn_fifo #(
      .WIDTH(RETURN_W),
      .DEPTH(CREDITS)
  ) return_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fill_valid_reg),
      .s_ready(return_queue_ready),
      .s_data ({fill_status, fill_ivl, fill_ctx_reg}),
      .m_valid(m_ret_valid),
      .m_ready(m_ret_ready),
      .m_data ({m_ret_status, m_ret_ivl, m_ret_ctx}),
      .count  (return_queue_count)
  );

  // The return queue never fills, the tag kind is always KMER, and the table is line aligned
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = &{1'b0, return_queue_ready, return_queue_count, request_queue_count,
      s_fill_tag[`KN_MTAG_W-1:SLOT_W+CTX_W], cfg_kmer_base[LINE_OFFSET_W-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Busy, one cycle late
  wire busy_next = (inflight_reg != {CREDIT_W{1'b0}});
  reg busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else busy_reg <= busy_next;
  end

  assign busy = busy_reg;

endmodule

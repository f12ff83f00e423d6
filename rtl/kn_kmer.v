// 12-mer table lookups for one cluster's contexts
//
// A lookup turns a 12-mer value into a read of the table line that holds its
// entry, tagged with the context and the entry's slot in the line. The read
// waits in a store of one place per context, on the list of its line's port,
// and each port sends its own reads, so a port that takes nothing holds up
// only its own lookups. Every port has its own share of the return queue as
// credits, so a line return is always accepted at once.
`include "kn_defs.vh"

module kn_kmer #(
    parameter CONTEXTS = 512,
    parameter CREDITS  = 32
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [      `KN_MEM_ADDR_W-1:0] cfg_kmer_base,
    // lookup requests from the contexts
    input  wire                            s_req_valid,
    output wire                            s_req_ready,
    input  wire [    $clog2(CONTEXTS)-1:0] s_req_ctx,
    input  wire [          `KN_KMER_W-1:0] s_req_value,
    // line reads, one stream per port
    output wire [           `KN_PORTS-1:0] m_mem_valid,
    input  wire [           `KN_PORTS-1:0] m_mem_ready,
    output wire [`KN_PORTS*`KN_LINE_W-1:0] m_mem_line,
    output wire [`KN_PORTS*`KN_MTAG_W-1:0] m_mem_tag,
    // line returns (tag kind KMER)
    input  wire                            s_fill_valid,
    output wire                            s_fill_ready,
    input  wire [          `KN_MTAG_W-1:0] s_fill_tag,
    input  wire [      `KN_MEM_DATA_W-1:0] s_fill_data,
    input  wire [          `KN_MERR_W-1:0] s_fill_err,
    // intervals back to the contexts
    output wire                            m_ret_valid,
    input  wire                            m_ret_ready,
    output wire [    $clog2(CONTEXTS)-1:0] m_ret_ctx,
    output wire [           `KN_IVL_W-1:0] m_ret_ivl,
    output wire [        `KN_STATUS_W-1:0] m_ret_status,
    output wire                            busy
);

  localparam CTX_W = $clog2(CONTEXTS);
  localparam PORTS = `KN_PORTS;
  localparam PORT_W = 2;
  localparam LINE_W = `KN_LINE_W;
  localparam TAG_W = `KN_MTAG_W;
  localparam PORT_CREDITS = CREDITS / PORTS;
  localparam CREDIT_W = $clog2(PORT_CREDITS + 1);
  localparam SLOT_W = 2;
  localparam INDEX_W = 11;
  localparam INDEX_PAD_W = INDEX_W - CTX_W - SLOT_W;
  localparam LINE_OFFSET_W = `KN_MEM_ADDR_W - LINE_W;
  localparam ENTRY_W = LINE_W + SLOT_W;
  localparam RETURN_W = PORT_W + CTX_W + `KN_IVL_W + `KN_STATUS_W;
  localparam [CREDIT_W-1:0] CREDIT_LIMIT = PORT_CREDITS[CREDIT_W-1:0];

  // CREDITS must split evenly over the ports, and the context and slot must
  // fit the tag's index. Verilog-2005 has no elaboration error, so a bad
  // value instantiates a module that does not exist.
  generate
    if (PORT_CREDITS < 1 || PORT_CREDITS * PORTS != CREDITS || INDEX_PAD_W < 0) begin : g_bad_size
      kn_kmer_credits_must_split_over_the_ports u_stop ();
    end
  endgenerate

  // Accept, one a cycle. Every context has at most one lookup in the unit,
  // so the store always has its place and the ready needs no port.
  reg  s_ready_reg;
  wire request_take = s_req_valid && s_ready_reg;

  assign s_req_ready = s_ready_reg;

  always @(posedge clk) begin
    if (!rst_n) s_ready_reg <= 1'b0;
    else s_ready_reg <= 1'b1;
  end

  reg [LINE_W-1:0] base_reg;

  always @(posedge clk) begin
    base_reg <= cfg_kmer_base[`KN_MEM_ADDR_W-1:LINE_OFFSET_W];
  end

  // A: the request
  reg a_valid_reg;
  reg [CTX_W-1:0] a_ctx_reg;
  reg [`KN_KMER_W-1:0] a_value_reg;

  // B: line address and slot
  reg b_valid_reg;
  reg [CTX_W-1:0] b_ctx_reg;
  reg [SLOT_W-1:0] b_slot_reg;
  reg [LINE_W-1:0] b_line_reg;

  // C: port of the line
  reg c_valid_reg;
  reg [CTX_W-1:0] c_ctx_reg;
  reg [ENTRY_W-1:0] c_entry_reg;
  reg [PORT_W-1:0] c_port_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= request_take;
      b_valid_reg <= a_valid_reg;
      c_valid_reg <= b_valid_reg;
    end
  end

  always @(posedge clk) begin
    a_ctx_reg <= s_req_ctx;
    a_value_reg <= s_req_value;
    b_ctx_reg <= a_ctx_reg;
    b_slot_reg <= a_value_reg[SLOT_W-1:0];
    b_line_reg  <= base_reg +
        {{(LINE_W - `KN_KMER_W + SLOT_W) {1'b0}}, a_value_reg[`KN_KMER_W-1:SLOT_W]};
    c_ctx_reg <= b_ctx_reg;
    c_entry_reg <= {b_line_reg, b_slot_reg};
    c_port_reg <= `KN_PORT_FOLD(b_line_reg);
  end

  // Waiting reads, one list per port
  wire [PORTS-1:0] head_valid;
  wire [PORTS*CTX_W-1:0] head_ctx;
  wire [PORTS*ENTRY_W-1:0] head_entry;
  wire [PORTS-1:0] head_take;
  wire [CTX_W:0] store_count;
  wire store_busy;

  kn_ready_lists #(
      .ENTRIES(CONTEXTS),
      .LISTS  (PORTS),
      .WIDTH  (ENTRY_W)
  ) u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (c_valid_reg),
      .push_id     (c_ctx_reg),
      .push_list   (c_port_reg),
      .push_data   (c_entry_reg),
      .head_valid  (head_valid),
      .head_id     (head_ctx),
      .head_data   (head_entry),
      .head_take   (head_take),
      .head_move   ({PORTS{1'b0}}),
      .head_move_to({(PORTS * PORT_W) {1'b0}}),
      .count       (store_count),
      .busy        (store_busy)
  );

  // Per-port credits and line reads. A read takes its port's credit as it
  // leaves the store, and the credit comes back when the context takes the
  // interval.
  wire return_take = m_ret_valid && m_ret_ready;
  wire [PORT_W-1:0] return_port;
  wire [PORTS-1:0] port_busy;

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      localparam [PORT_W-1:0] PORT_INDEX = port;

      reg [CREDIT_W-1:0] used_reg;
      reg credit_reg;
      wire send_ready;
      wire [ENTRY_W-1:0] entry = head_entry[port*ENTRY_W+:ENTRY_W];
      wire [CTX_W-1:0] ctx = head_ctx[port*CTX_W+:CTX_W];
      wire send = head_valid[port] && credit_reg && send_ready;
      wire given_back = return_take && (return_port == PORT_INDEX);
      wire [CREDIT_W-1:0] used_next = used_reg + {{(CREDIT_W - 1) {1'b0}}, send} -
          {{(CREDIT_W - 1) {1'b0}}, given_back};
      wire [INDEX_W-1:0] index;

      assign head_take[port] = send;
      assign port_busy[port] = (used_reg != {CREDIT_W{1'b0}});

      always @(posedge clk) begin
        if (!rst_n) begin
          used_reg   <= {CREDIT_W{1'b0}};
          credit_reg <= 1'b0;
        end else begin
          used_reg   <= used_next;
          credit_reg <= (used_next != CREDIT_LIMIT);
        end
      end

      if (INDEX_PAD_W > 0) begin : g_index_pad
        assign index = {{INDEX_PAD_W{1'b0}}, ctx, entry[SLOT_W-1:0]};
      end else begin : g_index_full
        assign index = {ctx, entry[SLOT_W-1:0]};
      end

      kn_skid #(
          .WIDTH(LINE_W + TAG_W)
      ) u_read (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(send),
          .s_ready(send_ready),
          .s_data ({entry[SLOT_W+:LINE_W], `KN_MTAG_KMER, index}),
          .m_valid(m_mem_valid[port]),
          .m_ready(m_mem_ready[port]),
          .m_data ({m_mem_line[port*LINE_W+:LINE_W], m_mem_tag[port*TAG_W+:TAG_W]})
      );
    end
  endgenerate

  // F1: fill capture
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

  // Port of each context's read, for its credit when the interval leaves
  wire [PORT_W-1:0] fill_port;

  kn_ram_1r1w #(
      .WIDTH(PORT_W),
      .DEPTH(CONTEXTS)
  ) u_ports (
      .clk  (clk),
      .wen  (c_valid_reg),
      .waddr(c_ctx_reg),
      .wdata(c_port_reg),
      .ren  (fill_valid_reg),
      .raddr(fill_ctx_reg),
      .rdata(fill_port)
  );

  // F2: the interval and the port of its read
  reg                    checked_valid_reg;
  reg [       CTX_W-1:0] checked_ctx_reg;
  reg [`KN_STATUS_W-1:0] checked_status_reg;
  reg [   `KN_IVL_W-1:0] checked_ivl_reg;

  always @(posedge clk) begin
    if (!rst_n) checked_valid_reg <= 1'b0;
    else checked_valid_reg <= fill_valid_reg;
  end

  always @(posedge clk) begin
    checked_ctx_reg    <= fill_ctx_reg;
    checked_status_reg <= fill_status;
    checked_ivl_reg    <= fill_ivl;
  end

  // Return queue, one entry per credit
  wire                             return_queue_ready;
  wire [$clog2(CREDITS + 1) - 1:0] return_queue_count;

  kn_fifo #(
      .WIDTH(RETURN_W),
      .DEPTH(CREDITS)
  ) return_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(checked_valid_reg),
      .s_ready(return_queue_ready),
      .s_data ({fill_port, checked_status_reg, checked_ivl_reg, checked_ctx_reg}),
      .m_valid(m_ret_valid),
      .m_ready(m_ret_ready),
      .m_data ({return_port, m_ret_status, m_ret_ivl, m_ret_ctx}),
      .count  (return_queue_count)
  );

  // The credits keep the return queue from filling, the tag kind is always
  // KMER, the table is line aligned, and the store's busy stands for its count
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = &{1'b0, return_queue_ready, return_queue_count, store_count,
      s_fill_tag[`KN_MTAG_W-1:SLOT_W+CTX_W], cfg_kmer_base[LINE_OFFSET_W-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Busy, one cycle late
  wire busy_next = a_valid_reg || b_valid_reg || c_valid_reg || store_busy || (|port_busy);
  reg busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else busy_reg <= busy_next;
  end

  assign busy = busy_reg;

endmodule

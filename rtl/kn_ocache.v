// Bucket cache: two banks, four-way tags, 64 MSHRs with chained targets
//
// Each bank takes the lookups of its half of the lines (line bit 0), owns
// half of the MSHRs and sends its own line reads, so the cache issues up to
// two reads a cycle. A lookup comes with a place that kn_occ reserved in
// the cluster's queue for its line's port. Line returns come in on two
// inputs, so two can land in one cycle: input b carries the MSHR returns of
// bank b (bit 0 of the MSHR number) and the direct returns of lane b (bit 1
// of the slot), which wait in lane b's own direct buffer. Each lane of the
// switch takes the bank hit queues of its own lane, the two target walkers
// and its direct buffer, with round-robin priority.
`include "kn_defs.vh"

module kn_ocache #(
    parameter CONTEXTS = 512,
    parameter LINES    = 1024,
    parameter MSHRS    = 64,
    // MSHRs of each bank that a search miss leaves free for walk misses
    parameter RESERVE  = MSHRS / 8,
    parameter SLOT_W   = $clog2(CONTEXTS) + 2,
    // entries of each lane's direct buffer
    parameter DIRECT_DEPTH = 4
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        invalidate,
    // lookups, one port per bank
    input  wire [                 1:0] s_lk_valid,
    output wire [                 1:0] s_lk_ready,
    input  wire [    2*`KN_LINE_W-1:0] s_lk_line,
    input  wire [        2*SLOT_W-1:0] s_lk_slot,
    // responses after the lane switch (lane = slot context bit 0)
    output wire [                 1:0] m_rsp_valid,
    output wire [        2*SLOT_W-1:0] m_rsp_slot,
    output wire [2*`KN_MEM_DATA_W-1:0] m_rsp_data,
    output wire [    2*`KN_MERR_W-1:0] m_rsp_err,
    // places given back, one per bank
    output wire [                 1:0] rel_valid,
    output wire [                 3:0] rel_port,
    // miss and direct reads, one stream per bank
    output wire [                 1:0] m_mem_valid,
    input  wire [                 1:0] m_mem_ready,
    output wire [    2*`KN_LINE_W-1:0] m_mem_line,
    output wire [    2*`KN_MTAG_W-1:0] m_mem_tag,
    // line returns, input b: MSHR reads of bank b, direct reads of lane b
    input  wire [                 1:0] s_fill_valid,
    output wire [                 1:0] s_fill_ready,
    input  wire [    2*`KN_MTAG_W-1:0] s_fill_tag,
    input  wire [2*`KN_MEM_DATA_W-1:0] s_fill_data,
    input  wire [    2*`KN_MERR_W-1:0] s_fill_err,
    // one pulse per lookup that hit, per bank
    output wire [                 1:0] event_hit,
    output wire                        busy
);

  localparam DATA_W = `KN_MEM_DATA_W;
  localparam ERR_W = `KN_MERR_W;
  localparam INDEX_W = `KN_MTAG_W - 2;
  localparam SOURCES = 5;
  localparam SOURCE_W = 3;
  localparam DIRECT_W = SLOT_W + DATA_W + ERR_W;
  localparam OUTSTANDING_W = SLOT_W + 1;
  localparam [OUTSTANDING_W-1:0] ONE = 1;

  genvar b;
  genvar l;

  localparam DIRECT_COUNT_W = $clog2(DIRECT_DEPTH + 1);

  // Line returns: error class and kind, per input
  wire [INDEX_W-1:0] fill_index[0:1];
  wire [1:0] fill_to_mshr;
  wire [1:0] fill_to_direct;
  wire [ERR_W-1:0] fill_err[0:1];
  wire [1:0] bank_fill_ready;
  wire [1:0] direct_ready;

  generate
    for (b = 0; b < 2; b = b + 1) begin : g_fill
      wire [`KN_MTAG_W-1:0] tag = s_fill_tag[b*`KN_MTAG_W+:`KN_MTAG_W];
      wire [DATA_W-1:0] data = s_fill_data[b*DATA_W+:DATA_W];
      wire [ERR_W-1:0] err = s_fill_err[b*ERR_W+:ERR_W];
      wire reserved_set = |data[`KN_BKT_RSVD];
      wire unused_data = &{1'b0, data};

      assign fill_index[b] = tag[`KN_MTAG_INDEX];
      assign fill_to_mshr[b] = tag[`KN_MTAG_KIND] == `KN_MTAG_MSHR;
      assign fill_to_direct[b] = tag[`KN_MTAG_KIND] == `KN_MTAG_DIRECT;
      assign fill_err[b] = (err != `KN_MERR_OK) ? err :
          reserved_set ? `KN_MERR_FORMAT : `KN_MERR_OK;

      // Ready asks for room in both the bank's fill buffer and the lane's
      // direct buffer, so that it does not wait for the tag's kind: a path
      // from s_fill_tag to s_fill_ready would cross both port budgets in one
      // cycle. Each buffer therefore takes a return only with the other's
      // room too. Any other kind is not ours and is taken and dropped.
      assign s_fill_ready[b] = rst_n && bank_fill_ready[b] && direct_ready[b];
    end
  endgenerate

  // Banks
  wire [           1:0] bank_lk_ready;
  wire [           1:0] bank_rel_valid;
  wire [           1:0] request_valid;
  wire [           1:0] hit_valid     [0:1];
  wire [           1:0] hit_ready     [0:1];
  wire [  2*SLOT_W-1:0] hit_slot      [0:1];
  wire [  2*DATA_W-1:0] hit_data      [0:1];
  wire [           1:0] target_valid;
  wire [           1:0] target_ready;
  wire [    SLOT_W-1:0] target_slot   [0:1];
  wire [    DATA_W-1:0] target_data   [0:1];
  wire [     ERR_W-1:0] target_err    [0:1];
  wire [           1:0] bank_busy;

  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      kn_ocache_bank #(
          .BANK   (b),
          .LINES  (LINES),
          .MSHRS  (MSHRS),
          .RESERVE(RESERVE),
          .SLOT_W (SLOT_W)
      ) bank (
          .clk           (clk),
          .rst_n         (rst_n),
          .invalidate    (invalidate),
          .s_lk_valid    (s_lk_valid[b]),
          .s_lk_ready    (bank_lk_ready[b]),
          .s_lk_line     (s_lk_line[b*`KN_LINE_W+:`KN_LINE_W]),
          .s_lk_slot     (s_lk_slot[b*SLOT_W+:SLOT_W]),
          .s_fill_valid  (s_fill_valid[b] && fill_to_mshr[b] && direct_ready[b]),
          .s_fill_ready  (bank_fill_ready[b]),
          .s_fill_mshr   ({1'b0, fill_index[b][INDEX_W-1:1]}),
          .s_fill_data   (s_fill_data[b*DATA_W+:DATA_W]),
          .s_fill_err    (fill_err[b]),
          .rel_valid     (bank_rel_valid[b]),
          .rel_port      (rel_port[b*2+:2]),
          .m_req_valid   (request_valid[b]),
          .m_req_ready   (m_mem_ready[b]),
          .m_req_line    (m_mem_line[b*`KN_LINE_W+:`KN_LINE_W]),
          .m_req_tag     (m_mem_tag[b*`KN_MTAG_W+:`KN_MTAG_W]),
          .m_hit_valid   (hit_valid[b]),
          .m_hit_ready   (hit_ready[b]),
          .m_hit_slot    (hit_slot[b]),
          .m_hit_data    (hit_data[b]),
          .m_target_valid(target_valid[b]),
          .m_target_ready(target_ready[b]),
          .m_target_slot (target_slot[b]),
          .m_target_data (target_data[b]),
          .m_target_err  (target_err[b]),
          .event_hit     (event_hit[b]),
          .busy          (bank_busy[b])
      );
    end
  endgenerate

  assign s_lk_ready  = rst_n ? bank_lk_ready : 2'b00;
  assign rel_valid   = rst_n ? bank_rel_valid : 2'b00;
  assign m_mem_valid = rst_n ? request_valid : 2'b00;

  // Direct buffers, one per lane. Each is a FIFO rather than a skid
  // buffer, so that the lane grant moves only its pointers and never reaches
  // the enables of the 512-bit entries.
  wire [       1:0] direct_valid;
  wire [       1:0] direct_ready_out;
  wire [SLOT_W-1:0] direct_slot[0:1];
  wire [DATA_W-1:0] direct_data[0:1];
  wire [ ERR_W-1:0] direct_err [0:1];

  generate
    for (l = 0; l < 2; l = l + 1) begin : g_direct
      wire [DIRECT_COUNT_W-1:0] count;

      kn_fifo #(
          .WIDTH(DIRECT_W),
          .DEPTH(DIRECT_DEPTH)
      ) direct_buffer (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_fill_valid[l] && fill_to_direct[l] && bank_fill_ready[l]),
          .s_ready(direct_ready[l]),
          .s_data ({fill_index[l][SLOT_W-1:0], s_fill_data[l*DATA_W+:DATA_W], fill_err[l]}),
          .m_valid(direct_valid[l]),
          .m_ready(direct_ready_out[l]),
          .m_data ({direct_slot[l], direct_data[l], direct_err[l]}),
          .count  (count)
      );

      wire unused_count = |count;
    end
  endgenerate

  // Direct reads in flight. Sends and returns are counted a cycle late, so
  // that the request queue's tag select and the fill readies stay off the
  // counter's adder.
  reg [OUTSTANDING_W-1:0] direct_outstanding_reg;
  reg [1:0] direct_sent_reg;
  reg [1:0] direct_back_reg;
  wire [1:0] direct_sent;
  wire [1:0] direct_back = s_fill_valid & s_fill_ready & fill_to_direct;

  generate
    for (b = 0; b < 2; b = b + 1) begin : g_direct_sent
      assign direct_sent[b] = m_mem_valid[b] && m_mem_ready[b] &&
          (m_mem_tag[b*`KN_MTAG_W+`KN_MTAG_KIND_LO+:2] == `KN_MTAG_DIRECT);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      direct_sent_reg <= 2'b00;
      direct_back_reg <= 2'b00;
      direct_outstanding_reg <= {OUTSTANDING_W{1'b0}};
    end else begin
      direct_sent_reg <= direct_sent;
      direct_back_reg <= direct_back;
      direct_outstanding_reg <= direct_outstanding_reg + (direct_sent_reg[0] ? ONE : 0) +
          (direct_sent_reg[1] ? ONE : 0) - (direct_back_reg[0] ? ONE : 0) -
          (direct_back_reg[1] ? ONE : 0);
    end
  end

  // Lane switch. Sources of lane l: the lane-l hit queue and the walker of
  // bank 0, the same of bank 1, then the lane-l direct buffer.
  wire [SOURCES-1:0] lane_grant   [0:1];
  reg                rsp_valid_reg[0:1];
  reg  [ SLOT_W-1:0] rsp_slot_reg [0:1];
  reg  [ DATA_W-1:0] rsp_data_reg [0:1];
  reg  [  ERR_W-1:0] rsp_err_reg  [0:1];

  generate
    for (l = 0; l < 2; l = l + 1) begin : g_lane
      wire [SOURCES-1:0] lane_request = {
        direct_valid[l],
        target_valid[1] && (target_slot[1][1] == l),
        hit_valid[1][l],
        target_valid[0] && (target_slot[0][1] == l),
        hit_valid[0][l]
      };
      wire [SOURCE_W-1:0] grant_index;
      reg [SLOT_W-1:0] granted_slot;
      reg [DATA_W-1:0] granted_data;
      reg [ERR_W-1:0] granted_err;
      integer source;
      wire [SLOT_W-1:0] source_slot[0:SOURCES-1];
      wire [DATA_W-1:0] source_data[0:SOURCES-1];
      wire [ERR_W-1:0] source_err[0:SOURCES-1];

      assign source_slot[0] = hit_slot[0][l*SLOT_W+:SLOT_W];
      assign source_slot[1] = target_slot[0];
      assign source_slot[2] = hit_slot[1][l*SLOT_W+:SLOT_W];
      assign source_slot[3] = target_slot[1];
      assign source_slot[4] = direct_slot[l];
      assign source_data[0] = hit_data[0][l*DATA_W+:DATA_W];
      assign source_data[1] = target_data[0];
      assign source_data[2] = hit_data[1][l*DATA_W+:DATA_W];
      assign source_data[3] = target_data[1];
      assign source_data[4] = direct_data[l];
      assign source_err[0]  = `KN_MERR_OK;
      assign source_err[1]  = target_err[0];
      assign source_err[2]  = `KN_MERR_OK;
      assign source_err[3]  = target_err[1];
      assign source_err[4]  = direct_err[l];

      kn_rr_arb #(
          .N(SOURCES)
      ) arbiter (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (lane_request),
          .grant      (lane_grant[l]),
          .grant_index(grant_index),
          .advance    (1'b1)
      );

      // One-hot select of the granted source
      always @* begin
        granted_slot = {SLOT_W{1'b0}};
        granted_data = {DATA_W{1'b0}};
        granted_err  = {ERR_W{1'b0}};
        for (source = 0; source < SOURCES; source = source + 1) begin
          if (lane_grant[l][source]) begin
            granted_slot = granted_slot | source_slot[source];
            granted_data = granted_data | source_data[source];
            granted_err  = granted_err | source_err[source];
          end
        end
      end

      wire unused_index = |grant_index;

      always @(posedge clk) begin
        if (!rst_n) begin
          rsp_valid_reg[l] <= 1'b0;
        end else begin
          rsp_valid_reg[l] <= |lane_request;
        end
        rsp_slot_reg[l] <= granted_slot;
        rsp_data_reg[l] <= granted_data;
        rsp_err_reg[l]  <= granted_err;
      end

      assign m_rsp_valid[l]               = rst_n && rsp_valid_reg[l];
      assign m_rsp_slot[l*SLOT_W+:SLOT_W] = rsp_slot_reg[l];
      assign m_rsp_data[l*DATA_W+:DATA_W] = rsp_data_reg[l];
      assign m_rsp_err[l*ERR_W+:ERR_W]    = rsp_err_reg[l];

      assign hit_ready[0][l]              = lane_grant[l][0];
      assign hit_ready[1][l]              = lane_grant[l][2];
      assign direct_ready_out[l]          = lane_grant[l][4];
    end
  endgenerate

  assign target_ready[0] = lane_grant[0][1] || lane_grant[1][1];
  assign target_ready[1] = lane_grant[0][3] || lane_grant[1][3];

  // Busy: the banks' registered busies and our own, registered here
  reg glue_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) glue_busy_reg <= 1'b0;
    else
      glue_busy_reg <= (|direct_valid) || (direct_outstanding_reg != {OUTSTANDING_W{1'b0}}) ||
          (|direct_sent_reg) || rsp_valid_reg[0] || rsp_valid_reg[1];
  end

  assign busy = (|bank_busy) || glue_busy_reg;

endmodule

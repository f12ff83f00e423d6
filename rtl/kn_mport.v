// DRAM read port: cluster requests to AR, R beats back to clusters
//
// Requests from the clusters are taken round-robin and issued as single-beat
// reads, each under a token {id, slot} that also addresses that ID's two-deep
// destination queue in a 1R1W RAM. Tokens are handed out fresh after reset and
// then come back through a FIFO in return order, so one ID's slots are issued
// 0, 1, 0, 1 and a read pointer per ID finds the oldest. Each beat is
// registered, looks up its destination and waits in a small response FIFO in
// which RREADY has reserved it a place, so RREADY falls only while a cluster
// refuses a response.
`include "kn_defs.vh"

module kn_mport #(
    parameter CLUSTERS = 4,
    parameter PORT_IDS = 256
) (
    input  wire                           clk,
    input  wire                           rst_n,
    // requests from the clusters, one input each
    input  wire [           CLUSTERS-1:0] s_req_valid,
    output wire [           CLUSTERS-1:0] s_req_ready,
    input  wire [CLUSTERS*`KN_LINE_W-1:0] s_req_line,
    input  wire [CLUSTERS*`KN_MTAG_W-1:0] s_req_tag,
    // DRAM read address
    output wire                           m_axi_arvalid,
    input  wire                           m_axi_arready,
    output wire [     `KN_MEM_ADDR_W-1:0] m_axi_araddr,
    output wire [       `KN_MEM_ID_W-1:0] m_axi_arid,
    output wire [                    7:0] m_axi_arlen,
    output wire [                    2:0] m_axi_arsize,
    output wire [                    1:0] m_axi_arburst,
    // DRAM read data
    input  wire                           m_axi_rvalid,
    output wire                           m_axi_rready,
    input  wire [     `KN_MEM_DATA_W-1:0] m_axi_rdata,
    input  wire [       `KN_MEM_ID_W-1:0] m_axi_rid,
    input  wire [                    1:0] m_axi_rresp,
    input  wire                           m_axi_rlast,
    // responses to the clusters; data and error are shared, valid selects
    output wire [           CLUSTERS-1:0] m_rsp_valid,
    input  wire [           CLUSTERS-1:0] m_rsp_ready,
    output wire [CLUSTERS*`KN_MTAG_W-1:0] m_rsp_tag,
    output wire [     `KN_MEM_DATA_W-1:0] m_rsp_data,
    output wire [         `KN_MERR_W-1:0] m_rsp_err,
    // any read outstanding
    output wire                           busy
);

  localparam ID_WIDTH = (PORT_IDS > 1) ? $clog2(PORT_IDS) : 1;
  localparam CLUSTER_WIDTH = (CLUSTERS > 1) ? $clog2(CLUSTERS) : 1;
  localparam TOKENS = 2 * PORT_IDS;
  localparam TOKEN_COUNT_WIDTH = $clog2(TOKENS + 1);
  localparam DEST_WIDTH = CLUSTER_WIDTH + `KN_MTAG_W;
  localparam RESPONSE_DEPTH = 4;
  localparam RESPONSE_COUNT_WIDTH = $clog2(RESPONSE_DEPTH + 1);
  localparam RESPONSE_WIDTH = CLUSTER_WIDTH + `KN_MTAG_W + `KN_MERR_W + `KN_MEM_DATA_W;
  localparam AR_WIDTH = `KN_LINE_W + ID_WIDTH;
  localparam LINE_OFFSET_W = `KN_MEM_ADDR_W - `KN_LINE_W;
  localparam LAST_ID_VALUE = PORT_IDS - 1;
  localparam [ID_WIDTH-1:0] LAST_ID = LAST_ID_VALUE[ID_WIDTH-1:0];
  localparam [RESPONSE_COUNT_WIDTH:0] RESPONSE_LIMIT = RESPONSE_DEPTH;

  // Nothing is accepted until the cycle after reset
  reg ready_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) ready_enable_reg <= 1'b0;
    else ready_enable_reg <= 1'b1;
  end

  // Free list: fresh tokens after reset, then returned ones
  reg fresh_left_reg;
  reg fresh_pass_reg;
  reg [ID_WIDTH-1:0] fresh_id_reg;
  wire returned_valid;
  wire [ID_WIDTH:0] returned_token;
  wire [TOKEN_COUNT_WIDTH-1:0] returned_count;
  wire returned_ready;
  wire token_valid = fresh_left_reg || returned_valid;
  wire [ID_WIDTH:0] token = fresh_left_reg ? {fresh_id_reg, fresh_pass_reg} : returned_token;

  // Issue stage between the arbiter and the AR skid buffer
  reg issue_valid_reg;
  reg [CLUSTER_WIDTH-1:0] issue_cluster_reg;
  reg [`KN_MTAG_W-1:0] issue_tag_reg;
  reg [`KN_LINE_W-1:0] issue_line_reg;
  reg [ID_WIDTH:0] issue_token_reg;
  wire ar_ready;
  wire issue_advance = issue_valid_reg && ar_ready;

  // Arbitration
  wire take_ok = ready_enable_reg && token_valid && (!issue_valid_reg || issue_advance);
  wire [CLUSTERS-1:0] grant;
  wire [CLUSTER_WIDTH-1:0] grant_index;
  wire take = take_ok && rst_n && (s_req_valid != {CLUSTERS{1'b0}});

  kn_rr_arb #(
      .N(CLUSTERS)
  ) arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (s_req_valid),
      .grant      (grant),
      .grant_index(grant_index),
      .advance    (take)
  );

  // Handshake outputs are also gated by reset itself, because the registers
  // behind them hold anything until the first clock edge of reset
  assign s_req_ready = grant & {CLUSTERS{take_ok && rst_n}};

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_left_reg <= 1'b1;
      fresh_pass_reg <= 1'b0;
      fresh_id_reg   <= {ID_WIDTH{1'b0}};
    end else if (take && fresh_left_reg) begin
      fresh_id_reg <= fresh_id_reg + 1'b1;
      if (fresh_id_reg == LAST_ID) begin
        fresh_id_reg   <= {ID_WIDTH{1'b0}};
        fresh_pass_reg <= 1'b1;
        if (fresh_pass_reg) fresh_left_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg <= 1'b0;
    end else if (take) begin
      issue_valid_reg <= 1'b1;
    end else if (issue_advance) begin
      issue_valid_reg <= 1'b0;
    end
  end

  // Granted request, an AND-OR select on the one-hot grant
  reg [`KN_MTAG_W-1:0] granted_tag;
  reg [`KN_LINE_W-1:0] granted_line;
  integer requester;

  always @* begin
    granted_tag  = {`KN_MTAG_W{1'b0}};
    granted_line = {`KN_LINE_W{1'b0}};
    for (requester = 0; requester < CLUSTERS; requester = requester + 1) begin
      granted_tag = granted_tag |
          (s_req_tag[requester*`KN_MTAG_W+:`KN_MTAG_W] & {`KN_MTAG_W{grant[requester]}});
      granted_line = granted_line |
          (s_req_line[requester*`KN_LINE_W+:`KN_LINE_W] & {`KN_LINE_W{grant[requester]}});
    end
  end

  always @(posedge clk) begin
    if (take) begin
      issue_cluster_reg <= grant_index;
      issue_tag_reg     <= granted_tag;
      issue_line_reg    <= granted_line;
      issue_token_reg   <= token;
    end
  end

  // R beat capture; the destination lookup happens a cycle later so that
  // RID only goes to a register. The beat registers load every cycle with no
  // enable, because RVALID and RREADY would otherwise fan out to 530 flops
  // from an input port; capture_valid_reg says whether they hold a beat.
  reg                       rready_reg;
  reg                       capture_valid_reg;
  reg  [      ID_WIDTH-1:0] capture_id_reg;
  reg  [`KN_MEM_DATA_W-1:0] capture_data_reg;
  reg  [    `KN_MERR_W-1:0] capture_err_reg;
  wire                      beat_take = m_axi_rvalid && rready_reg;

  always @(posedge clk) begin
    if (!rst_n) capture_valid_reg <= 1'b0;
    else capture_valid_reg <= beat_take;
  end

  always @(posedge clk) begin
    capture_id_reg   <= m_axi_rid[ID_WIDTH-1:0];
    capture_data_reg <= m_axi_rdata;
    capture_err_reg  <= m_axi_rresp[1] ? `KN_MERR_SLVERR : `KN_MERR_OK;
  end

  // Destination queues, addressed by token; the oldest slot of an ID is
  // found by its read pointer
  reg [PORT_IDS-1:0] read_pointer_reg;
  wire [ID_WIDTH:0] capture_token = {capture_id_reg, read_pointer_reg[capture_id_reg]};
  wire [        PORT_IDS-1:0]   capture_select =
      {{(PORT_IDS - 1) {1'b0}}, capture_valid_reg} << capture_id_reg;
  wire [DEST_WIDTH-1:0] dest_rdata;

  always @(posedge clk) begin
    if (!rst_n) read_pointer_reg <= {PORT_IDS{1'b0}};
    else read_pointer_reg <= read_pointer_reg ^ capture_select;
  end

  kn_ram_1r1w #(
      .WIDTH(DEST_WIDTH),
      .DEPTH(TOKENS)
  ) destinations (
      .clk  (clk),
      .wen  (issue_advance),
      .waddr(issue_token_reg),
      .wdata({issue_cluster_reg, issue_tag_reg}),
      .ren  (capture_valid_reg),
      .raddr(capture_token),
      .rdata(dest_rdata)
  );

  // AR channel
  wire [AR_WIDTH-1:0] ar_data;
  wire                ar_valid;

  kn_skid #(
      .WIDTH(AR_WIDTH)
  ) ar_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue_valid_reg),
      .s_ready(ar_ready),
      .s_data ({issue_line_reg, issue_token_reg[ID_WIDTH:1]}),
      .m_valid(ar_valid),
      .m_ready(m_axi_arready && rst_n),
      .m_data (ar_data)
  );

  assign m_axi_arvalid = ar_valid && rst_n;
  assign m_axi_araddr  = {ar_data[AR_WIDTH-1:ID_WIDTH], {LINE_OFFSET_W{1'b0}}};
  generate
    if (ID_WIDTH < `KN_MEM_ID_W) begin : g_narrow_id
      assign m_axi_arid = {{(`KN_MEM_ID_W - ID_WIDTH) {1'b0}}, ar_data[ID_WIDTH-1:0]};
    end else begin : g_full_id
      assign m_axi_arid = ar_data[ID_WIDTH-1:0];
    end
  endgenerate
  assign m_axi_arlen   = 8'd0;
  assign m_axi_arsize  = 3'd6;
  assign m_axi_arburst = 2'b01;

  // Returned tokens; the list never overflows, as it holds at most TOKENS.
  // A skid buffer after it keeps the request inputs off the FIFO's counters.
  wire [ID_WIDTH:0] listed_token;
  wire              listed_valid;
  wire              listed_ready;

  kn_fifo #(
      .WIDTH(ID_WIDTH + 1),
      .DEPTH(TOKENS)
  ) free_list (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(capture_valid_reg),
      .s_ready(returned_ready),
      .s_data (capture_token),
      .m_valid(listed_valid),
      .m_ready(listed_ready),
      .m_data (listed_token),
      .count  (returned_count)
  );

  kn_skid #(
      .WIDTH(ID_WIDTH + 1)
  ) token_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(listed_valid),
      .s_ready(listed_ready),
      .s_data (listed_token),
      .m_valid(returned_valid),
      .m_ready(take && !fresh_left_reg),
      .m_data (returned_token)
  );

  // Beat waiting for its destination to be read
  reg                      lookup_valid_reg;
  reg [`KN_MEM_DATA_W-1:0] lookup_data_reg;
  reg [    `KN_MERR_W-1:0] lookup_err_reg;

  always @(posedge clk) begin
    if (!rst_n) lookup_valid_reg <= 1'b0;
    else lookup_valid_reg <= capture_valid_reg;
  end

  always @(posedge clk) begin
    if (capture_valid_reg) begin
      lookup_data_reg <= capture_data_reg;
      lookup_err_reg  <= capture_err_reg;
    end
  end

  // Response FIFO; RREADY reserves a place for every beat it accepts
  wire                            queued_valid;
  wire                            queued_ready;
  wire [      RESPONSE_WIDTH-1:0] queued_data;
  wire                            response_valid;
  wire                            response_ready;
  wire [      RESPONSE_WIDTH-1:0] response_data;
  wire [RESPONSE_COUNT_WIDTH-1:0] response_count;
  wire [       CLUSTER_WIDTH-1:0] response_cluster;
  wire                            response_pop;

  kn_fifo #(
      .WIDTH(RESPONSE_WIDTH),
      .DEPTH(RESPONSE_DEPTH)
  ) responses (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(lookup_valid_reg),
      .s_ready(response_ready),
      .s_data ({dest_rdata, lookup_err_reg, lookup_data_reg}),
      .m_valid(queued_valid),
      .m_ready(queued_ready),
      .m_data (queued_data),
      .count  (response_count)
  );

  // The clusters see registers only: the FIFO's read pointer fans out to
  // every data bit, which left too little of the cycle for the cluster side
  kn_skid #(
      .WIDTH(RESPONSE_WIDTH)
  ) response_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(queued_valid),
      .s_ready(queued_ready),
      .s_data (queued_data),
      .m_valid(response_valid),
      .m_ready(response_pop),
      .m_data (response_data)
  );

  // RREADY is a register. Every beat taken and not yet popped from the
  // response FIFO holds a place in it (capture, lookup or queued), and the
  // count of those places is kept a cycle ahead so that RREADY for the next
  // cycle is known at the clock edge.
  reg  [RESPONSE_COUNT_WIDTH:0] reserved_reg;
  wire [RESPONSE_COUNT_WIDTH:0] reserved_next;
  wire                          queued_pop = queued_valid && queued_ready;

  assign reserved_next = reserved_reg + {{RESPONSE_COUNT_WIDTH{1'b0}}, beat_take} -
      {{RESPONSE_COUNT_WIDTH{1'b0}}, queued_pop};

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_reg <= {(RESPONSE_COUNT_WIDTH + 1) {1'b0}};
      rready_reg   <= 1'b0;
    end else begin
      reserved_reg <= reserved_next;
      rready_reg   <= reserved_next < RESPONSE_LIMIT;
    end
  end

  assign m_axi_rready = rready_reg && rst_n;

  assign response_cluster = response_data[RESPONSE_WIDTH-1-:CLUSTER_WIDTH];
  assign response_pop = response_valid && rst_n && m_rsp_ready[response_cluster];

  genvar cluster;
  generate
    for (cluster = 0; cluster < CLUSTERS; cluster = cluster + 1) begin : g_response
      localparam [CLUSTER_WIDTH-1:0] CLUSTER_INDEX = cluster;
      assign m_rsp_valid[cluster] = response_valid && rst_n && (response_cluster == CLUSTER_INDEX);
      assign m_rsp_tag[cluster*`KN_MTAG_W+:`KN_MTAG_W] =
          response_data[`KN_MEM_DATA_W+`KN_MERR_W+:`KN_MTAG_W];
    end
  endgenerate

  assign m_rsp_data = response_data[`KN_MEM_DATA_W-1:0];
  assign m_rsp_err  = response_data[`KN_MEM_DATA_W+:`KN_MERR_W];

  // Tokens out of the free list
  reg [TOKEN_COUNT_WIDTH-1:0] outstanding_reg;

  always @(posedge clk) begin
    if (!rst_n) outstanding_reg <= {TOKEN_COUNT_WIDTH{1'b0}};
    else if (take && !capture_valid_reg) outstanding_reg <= outstanding_reg + 1'b1;
    else if (capture_valid_reg && !take) outstanding_reg <= outstanding_reg - 1'b1;
  end

  // Both FIFOs have room by construction (checked by the bound checker), every
  // beat is the last, and IDs above PORT_IDS are never issued
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`KN_MEM_ID_W:0] rid_padded = {1'b0, m_axi_rid};
  wire unused = &{1'b0, returned_ready, returned_count, response_ready, response_count, m_axi_rlast,
      rid_padded[`KN_MEM_ID_W:ID_WIDTH], m_axi_rresp[0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Busy, one cycle late. It takes the request accepted now as well, so that
  // a low busy still means the port is empty in that cycle.
  wire busy_next = (outstanding_reg != {TOKEN_COUNT_WIDTH{1'b0}}) || capture_valid_reg ||
      lookup_valid_reg || queued_valid || response_valid || (|(s_req_valid & s_req_ready));
  reg busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else busy_reg <= busy_next;
  end

  assign busy = busy_reg;

endmodule

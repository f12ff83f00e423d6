`include "kn_defs.vh"

// Proof properties of kn_mport, as concurrent assertions: ARID ownership,
// every beat routed to the oldest read of its ID, nothing lost or duplicated
module kn_mport_props #(
    parameter CLUSTERS = 4,
    parameter PORT_IDS = 256
) (
    input                           clk,
    input                           rst_n,
    input [           CLUSTERS-1:0] s_req_valid,
    input [           CLUSTERS-1:0] s_req_ready,
    input [CLUSTERS*`KN_LINE_W-1:0] s_req_line,
    input [CLUSTERS*`KN_MTAG_W-1:0] s_req_tag,
    input                           m_axi_arvalid,
    input                           m_axi_arready,
    input [    `KN_MEM_ADDR_W-1:0]  m_axi_araddr,
    input [      `KN_MEM_ID_W-1:0]  m_axi_arid,
    input                           m_axi_rvalid,
    input                           m_axi_rready,
    input [    `KN_MEM_DATA_W-1:0]  m_axi_rdata,
    input [      `KN_MEM_ID_W-1:0]  m_axi_rid,
    input [                   1:0]  m_axi_rresp,
    input [           CLUSTERS-1:0] m_rsp_valid,
    input [           CLUSTERS-1:0] m_rsp_ready,
    input [CLUSTERS*`KN_MTAG_W-1:0] m_rsp_tag,
    input [    `KN_MEM_DATA_W-1:0]  m_rsp_data,
    input [        `KN_MERR_W-1:0]  m_rsp_err,
    input                           busy
);

  localparam ID_WIDTH = (PORT_IDS > 1) ? $clog2(PORT_IDS) : 1;
  localparam CLUSTER_WIDTH = (CLUSTERS > 1) ? $clog2(CLUSTERS) : 1;
  localparam READ_W = CLUSTER_WIDTH + `KN_MTAG_W + `KN_LINE_W;
  localparam BEAT_W = CLUSTER_WIDTH + `KN_MTAG_W + `KN_MERR_W + `KN_MEM_DATA_W;
  // Bounds of the port's own pipeline
  localparam AR_BOUND = 2;
  localparam RESPONSE_BOUND = 4;

  wire                     ar_take = m_axi_arvalid && m_axi_arready;
  wire                     r_take = m_axi_rvalid && m_axi_rready;
  wire [     ID_WIDTH-1:0] ar_id = m_axi_arid[ID_WIDTH-1:0];
  wire [     ID_WIDTH-1:0] r_id = m_axi_rid[ID_WIDTH-1:0];
  wire [   `KN_LINE_W-1:0] ar_line = m_axi_araddr[`KN_MEM_ADDR_W-1-:`KN_LINE_W];
  wire                     any_answer = (m_rsp_valid & m_rsp_ready) != '0;

  // Requests taken and not yet on AR, in order (at most three)
  logic [READ_W-1:0] taken[4];
  logic [       2:0] taken_head;
  logic [       2:0] taken_tail;
  wire  [       2:0] taken_inside = taken_tail - taken_head;

  // Reads open at the slave, oldest first per ID
  logic [READ_W-1:0] open_read[PORT_IDS][2];
  logic [       1:0] open_count[PORT_IDS];
  logic [      15:0] open_total;

  // Beats taken and not yet answered, in order
  logic [BEAT_W-1:0] beat[8];
  logic [       3:0] beat_head;
  logic [       3:0] beat_tail;
  wire  [       3:0] beats_inside = beat_tail - beat_head;

  logic [       3:0] ar_wait;
  logic [       3:0] response_wait;

  // Granted request and answered response
  logic [READ_W-1:0] request;
  logic [BEAT_W-1:0] answer;
  logic              request_fire;

  always @* begin
    request = '0;
    request_fire = 1'b0;
    answer = '0;
    for (int c = 0; c < CLUSTERS; c++) begin
      if (s_req_valid[c] && s_req_ready[c]) begin
        request_fire = 1'b1;
        request = {CLUSTER_WIDTH'(c), s_req_tag[c*`KN_MTAG_W+:`KN_MTAG_W],
                   s_req_line[c*`KN_LINE_W+:`KN_LINE_W]};
      end
      if (m_rsp_valid[c] && m_rsp_ready[c])
        answer = {CLUSTER_WIDTH'(c), m_rsp_tag[c*`KN_MTAG_W+:`KN_MTAG_W], m_rsp_err, m_rsp_data};
    end
  end

  wire [READ_W-1:0] returning = open_read[r_id][0];
  wire [BEAT_W-1:0] returned_beat = {returning[READ_W-1:`KN_LINE_W],
      m_axi_rresp[1] ? `KN_MERR_SLVERR : `KN_MERR_OK, m_axi_rdata};

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_head    <= '0;
      taken_tail    <= '0;
      beat_head     <= '0;
      beat_tail     <= '0;
      open_total    <= '0;
      ar_wait       <= '0;
      response_wait <= '0;
      for (int id = 0; id < PORT_IDS; id++) open_count[id] <= '0;
    end else begin
      if (request_fire) begin
        taken[taken_tail[1:0]] <= request;
        taken_tail <= taken_tail + 1'b1;
      end
      if (r_take) begin
        open_read[r_id][0] <= open_read[r_id][1];
        beat[beat_tail[2:0]] <= returned_beat;
        beat_tail <= beat_tail + 1'b1;
      end
      if (ar_take) begin
        taken_head <= taken_head + 1'b1;
        if (r_take && r_id == ar_id) open_read[ar_id][0] <= taken[taken_head[1:0]];
        else open_read[ar_id][open_count[ar_id][0]] <= taken[taken_head[1:0]];
      end
      // Only the IDs of this cycle's AR and R change, unless a handshake or
      // ID is unknown
      if ($isunknown({ar_take, r_take}) || (ar_take && $isunknown(ar_id)) ||
          (r_take && $isunknown(r_id))) begin
        for (int id = 0; id < PORT_IDS; id++) begin
          open_count[id] <= open_count[id] + 2'(ar_take && ar_id == id) - 2'(r_take && r_id == id);
        end
      end else begin
        if (ar_take) open_count[ar_id] <= open_count[ar_id] + 2'd1 - 2'(r_take && r_id == ar_id);
        if (r_take && !(ar_take && ar_id == r_id)) open_count[r_id] <= open_count[r_id] - 2'd1;
      end
      open_total <= open_total + 16'(ar_take) - 16'(r_take);
      if (any_answer) beat_head <= beat_head + 1'b1;
      ar_wait <= (taken_inside != 0 && !m_axi_arvalid) ? ar_wait + 1'b1 : '0;
      response_wait <= (beats_inside != 0 && m_rsp_valid == '0) ? response_wait + 1'b1 : '0;
    end
  end

  // ARID ownership
  assert property (@(posedge clk) disable iff (!rst_n) ar_take |->
                   m_axi_arid < PORT_IDS && open_count[ar_id] != 2'd2)
  else $error("kn_mport_props: ARID %0d issued with two reads open", m_axi_arid);

  assert property (@(posedge clk) disable iff (!rst_n) ar_take |->
                   taken_inside != 0 && ar_line == taken[taken_head[1:0]][`KN_LINE_W-1:0])
  else $error("kn_mport_props: AR line %h is not the oldest request taken", ar_line);

  // Every beat belongs to an open read, and is answered in beat order
  assert property (@(posedge clk) disable iff (!rst_n) r_take |->
                   m_axi_rid < PORT_IDS && open_count[r_id] != 2'd0)
  else $error("kn_mport_props: R beat of ID %0d with no read open", m_axi_rid);

  assert property (@(posedge clk) disable iff (!rst_n) any_answer |->
                   beats_inside != 0 && answer == beat[beat_head[2:0]])
  else $error("kn_mport_props: response does not match the oldest beat taken");

  assert property (@(posedge clk) disable iff (!rst_n) !busy |->
                   taken_inside == 0 && open_total == 0 && beats_inside == 0)
  else $error("kn_mport_props: busy low with reads inside");

  // Progress of the port's own pipeline
  assert property (@(posedge clk) disable iff (!rst_n) ar_wait <= AR_BOUND)
  else $error("kn_mport_props: request not offered on AR within %0d cycles", AR_BOUND);

  assert property (@(posedge clk) disable iff (!rst_n) response_wait <= RESPONSE_BOUND)
  else $error("kn_mport_props: beat not offered to its cluster within %0d cycles", RESPONSE_BOUND);

endmodule

bind kn_mport kn_mport_props #(
    .CLUSTERS(CLUSTERS),
    .PORT_IDS(PORT_IDS)
) mport_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_req_valid  (s_req_valid),
    .s_req_ready  (s_req_ready),
    .s_req_line   (s_req_line),
    .s_req_tag    (s_req_tag),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arid   (m_axi_arid),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rresp  (m_axi_rresp),
    .m_rsp_valid  (m_rsp_valid),
    .m_rsp_ready  (m_rsp_ready),
    .m_rsp_tag    (m_rsp_tag),
    .m_rsp_data   (m_rsp_data),
    .m_rsp_err    (m_rsp_err),
    .busy         (busy)
);

`include "kn_defs.vh"

// Proof harness of kn_mport: ARID ownership, return routing, nothing lost or duplicated
//
// The harness is the DRAM slave. It keeps each ID's open reads in order and
// answers only those, with the line address in the low bits of RDATA. One
// request, the only one ever made with tag watched_tag by cluster
// watched_cluster, is followed from the request port to its response.
module kn_mport_formal #(
    parameter CLUSTERS = 2,
    parameter PORT_IDS = 2,
    parameter AR_BOUND = 2,
    parameter RESPONSE_BOUND = 4
) (
    input                              clk,
    input                              rst_n,
    input  [             CLUSTERS-1:0] s_req_valid,
    input  [ CLUSTERS*`KN_LINE_W-1:0]  s_req_line,
    input  [ CLUSTERS*`KN_MTAG_W-1:0]  s_req_tag,
    input                              m_axi_arready,
    input                              m_axi_rvalid,
    input  [       `KN_MEM_ID_W-1:0]   m_axi_rid,
    input  [                    1:0]   m_axi_rresp,
    input  [             CLUSTERS-1:0] m_rsp_ready,
    input                              watch,
    input  [((CLUSTERS > 1) ? $clog2(CLUSTERS) : 1)-1:0] watched_cluster_choice,
    input  [         `KN_MTAG_W-1:0]   watched_tag_choice
);

  localparam ID_WIDTH = (PORT_IDS > 1) ? $clog2(PORT_IDS) : 1;
  localparam CLUSTER_WIDTH = (CLUSTERS > 1) ? $clog2(CLUSTERS) : 1;
  localparam COUNT_WIDTH = 4;

  wire [             CLUSTERS-1:0] s_req_ready;
  wire                             m_axi_arvalid;
  wire [      `KN_MEM_ADDR_W-1:0]  m_axi_araddr;
  wire [        `KN_MEM_ID_W-1:0]  m_axi_arid;
  wire [                     7:0]  m_axi_arlen;
  wire [                     2:0]  m_axi_arsize;
  wire [                     1:0]  m_axi_arburst;
  wire                             m_axi_rready;
  wire [      `KN_MEM_DATA_W-1:0]  m_axi_rdata;
  wire [             CLUSTERS-1:0] m_rsp_valid;
  wire [ CLUSTERS*`KN_MTAG_W-1:0]  m_rsp_tag;
  wire [      `KN_MEM_DATA_W-1:0]  m_rsp_data;
  wire [          `KN_MERR_W-1:0]  m_rsp_err;
  wire                             busy;

  kn_mport #(
      .CLUSTERS(CLUSTERS),
      .PORT_IDS(PORT_IDS)
  ) dut (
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
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (1'b1),
      .m_rsp_valid  (m_rsp_valid),
      .m_rsp_ready  (m_rsp_ready),
      .m_rsp_tag    (m_rsp_tag),
      .m_rsp_data   (m_rsp_data),
      .m_rsp_err    (m_rsp_err),
      .busy         (busy)
  );

  // Reset in the first cycle, then held off so that the slave model stays valid
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  // Cluster contract: a request holds with its payload until taken
  reg [             CLUSTERS-1:0] req_held_reg;
  reg [ CLUSTERS*`KN_LINE_W-1:0]  req_line_reg;
  reg [ CLUSTERS*`KN_MTAG_W-1:0]  req_tag_reg;
  integer c;

  always @(posedge clk) begin
    req_held_reg <= s_req_valid & ~s_req_ready & {CLUSTERS{rst_n}};
    req_line_reg <= s_req_line;
    req_tag_reg  <= s_req_tag;
  end

  // The port carries lines and tags without looking at them, so a few values
  // of each are enough and keep the proof small
  always @* begin
    for (c = 0; c < CLUSTERS; c = c + 1) begin
      assume (s_req_line[c*`KN_LINE_W+:`KN_LINE_W] < 4);
      assume (s_req_tag[c*`KN_MTAG_W+:`KN_MTAG_W] < 4);
      if (req_held_reg[c]) begin
        assume (s_req_valid[c]);
        assume (s_req_line[c*`KN_LINE_W+:`KN_LINE_W] == req_line_reg[c*`KN_LINE_W+:`KN_LINE_W]);
        assume (s_req_tag[c*`KN_MTAG_W+:`KN_MTAG_W] == req_tag_reg[c*`KN_MTAG_W+:`KN_MTAG_W]);
      end
    end
  end

  // DRAM slave: open reads per ID, oldest first
  reg  [     `KN_LINE_W-1:0] open_line_reg [0:PORT_IDS-1][0:1];
  reg  [                1:0] open_count_reg[0:PORT_IDS-1];
  wire                       ar_take = m_axi_arvalid && m_axi_arready;
  wire                       r_take = m_axi_rvalid && m_axi_rready;
  wire [       ID_WIDTH-1:0] ar_id = m_axi_arid[ID_WIDTH-1:0];
  wire [       ID_WIDTH-1:0] r_id = m_axi_rid[ID_WIDTH-1:0];
  wire [     `KN_LINE_W-1:0] ar_line = m_axi_araddr[`KN_MEM_ADDR_W-1-:`KN_LINE_W];
  integer id;

  assign m_axi_rdata = {{(`KN_MEM_DATA_W - `KN_LINE_W) {1'b0}}, open_line_reg[r_id][0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      for (id = 0; id < PORT_IDS; id = id + 1) open_count_reg[id] <= 2'd0;
    end else begin
      if (r_take) begin
        open_line_reg[r_id][0] <= open_line_reg[r_id][1];
        open_count_reg[r_id]   <= open_count_reg[r_id] - 1'b1;
      end
      if (ar_take) begin
        if (r_take && r_id == ar_id) begin
          open_line_reg[ar_id][open_count_reg[ar_id]-1] <= ar_line;
          open_count_reg[ar_id] <= open_count_reg[ar_id];
        end else begin
          open_line_reg[ar_id][open_count_reg[ar_id][0]] <= ar_line;
          open_count_reg[ar_id] <= open_count_reg[ar_id] + 1'b1;
        end
      end
    end
  end

  // Slave contract: R only for an open read of an issued ID, held until taken
  reg                    r_held_reg;
  reg [`KN_MEM_ID_W-1:0] r_id_reg;
  reg [             1:0] r_resp_reg;

  always @(posedge clk) begin
    r_held_reg <= rst_n && m_axi_rvalid && !m_axi_rready;
    r_id_reg   <= m_axi_rid;
    r_resp_reg <= m_axi_rresp;
  end

  always @* begin
    if (m_axi_rvalid) begin
      assume (m_axi_rid < PORT_IDS);
      assume (open_count_reg[r_id] != 2'd0);
    end
    if (r_held_reg) assume (m_axi_rvalid && m_axi_rid == r_id_reg && m_axi_rresp == r_resp_reg);
  end

  // The watched request: its tag is used once by its cluster
  reg [CLUSTER_WIDTH-1:0] watched_cluster;
  reg [   `KN_MTAG_W-1:0] watched_tag;

  always @(posedge clk) begin
    if (!started_reg) begin
      watched_cluster <= watched_cluster_choice;
      watched_tag     <= watched_tag_choice;
    end
  end
  always @* assume (watched_cluster < CLUSTERS);

  localparam IDLE = 3'd0;
  localparam TAKEN = 3'd1;
  localparam ISSUED = 3'd2;
  localparam RETURNED = 3'd3;
  localparam ANSWERED = 3'd4;

  reg  [             2:0] state_reg;
  reg  [  `KN_LINE_W-1:0] watched_line_reg;
  reg  [COUNT_WIDTH-1:0] ahead_reg;
  reg  [   ID_WIDTH-1:0] watched_id_reg;
  reg                    watched_slot_reg;
  reg  [  `KN_MERR_W-1:0] watched_err_reg;
  reg  [COUNT_WIDTH-1:0] accepted_reg;
  reg  [COUNT_WIDTH-1:0] issued_reg;
  reg  [COUNT_WIDTH-1:0] beats_reg;
  reg  [COUNT_WIDTH-1:0] answers_reg;
  reg  [COUNT_WIDTH-1:0] ar_wait_reg;
  reg  [COUNT_WIDTH-1:0] response_wait_reg;

  wire                   watched_take = s_req_valid[watched_cluster] && s_req_ready[watched_cluster] &&
      (s_req_tag[watched_cluster*`KN_MTAG_W+:`KN_MTAG_W] == watched_tag);
  wire                   watched_answer = m_rsp_valid[watched_cluster] && m_rsp_ready[watched_cluster] &&
      (m_rsp_tag[watched_cluster*`KN_MTAG_W+:`KN_MTAG_W] == watched_tag);
  wire                   any_take = (s_req_valid & s_req_ready) != {CLUSTERS{1'b0}};
  wire [COUNT_WIDTH-1:0] in_port = accepted_reg - issued_reg;
  wire                   any_answer = (m_rsp_valid & m_rsp_ready) != {CLUSTERS{1'b0}};
  wire [COUNT_WIDTH-1:0] beats_inside = beats_reg - answers_reg;
  wire                   watched_beat = r_take && state_reg == ISSUED && r_id == watched_id_reg &&
      !watched_slot_reg;

  always @* if (state_reg != IDLE) assume (!watched_take);
  always @* if (state_reg == IDLE && watched_take) assume (watch);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= IDLE;
      accepted_reg      <= {COUNT_WIDTH{1'b0}};
      issued_reg        <= {COUNT_WIDTH{1'b0}};
      beats_reg         <= {COUNT_WIDTH{1'b0}};
      answers_reg       <= {COUNT_WIDTH{1'b0}};
      ar_wait_reg       <= {COUNT_WIDTH{1'b0}};
      response_wait_reg <= {COUNT_WIDTH{1'b0}};
    end else begin
      if (any_take) accepted_reg <= accepted_reg + 1'b1;
      if (ar_take) issued_reg <= issued_reg + 1'b1;
      if (r_take) beats_reg <= beats_reg + 1'b1;
      if (any_answer) answers_reg <= answers_reg + 1'b1;
      if (in_port != {COUNT_WIDTH{1'b0}} && !m_axi_arvalid) ar_wait_reg <= ar_wait_reg + 1'b1;
      else ar_wait_reg <= {COUNT_WIDTH{1'b0}};
      if (beats_inside != {COUNT_WIDTH{1'b0}} && m_rsp_valid == {CLUSTERS{1'b0}})
        response_wait_reg <= response_wait_reg + 1'b1;
      else response_wait_reg <= {COUNT_WIDTH{1'b0}};
      case (state_reg)
        IDLE:
        if (watched_take) begin
          state_reg <= TAKEN;
          ahead_reg <= in_port - (ar_take ? 1'b1 : 1'b0);
          watched_line_reg <= s_req_line[watched_cluster*`KN_LINE_W+:`KN_LINE_W];
        end
        TAKEN:
        if (ar_take) begin
          if (ahead_reg == {COUNT_WIDTH{1'b0}}) begin
            state_reg        <= ISSUED;
            watched_id_reg   <= ar_id;
            watched_slot_reg <= (open_count_reg[ar_id] != 2'd0) &&
                !(r_take && r_id == ar_id);
          end else begin
            ahead_reg <= ahead_reg - 1'b1;
          end
        end
        ISSUED:
        if (watched_beat) begin
          state_reg       <= RETURNED;
          watched_err_reg <= m_axi_rresp[1] ? `KN_MERR_SLVERR : `KN_MERR_OK;
        end else if (r_take && r_id == watched_id_reg) begin
          watched_slot_reg <= 1'b0;
        end
        RETURNED:
        if (watched_answer) state_reg <= ANSWERED;
        default: ;
      endcase
    end
  end

  integer slave_open;

  always @* begin
    slave_open = 0;
    for (id = 0; id < PORT_IDS; id = id + 1) slave_open = slave_open + open_count_reg[id];
  end

  always @* begin
    if (rst_n) begin
      // AR: one aligned beat of an ID with a free slot
      if (m_axi_arvalid) begin
        assert (m_axi_arid < PORT_IDS);
        assert (m_axi_arlen == 8'd0 && m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01);
      end
      if (ar_take) assert (open_count_reg[ar_id] != 2'd2);

      // the watched request leaves on AR in request order with its own line
      if (state_reg == TAKEN && ar_take && ahead_reg == {COUNT_WIDTH{1'b0}})
        assert (ar_line == watched_line_reg);

      // its response comes once, after its beat, to its cluster, with its data
      if (watched_answer) begin
        assert (state_reg == RETURNED);
        assert (m_rsp_data[`KN_LINE_W-1:0] == watched_line_reg);
        assert (m_rsp_err == watched_err_reg);
      end

      // nothing is inside the port while busy is low
      if (!busy) begin
        assert (slave_open == 0);
        assert (in_port == {COUNT_WIDTH{1'b0}});
        assert (state_reg != RETURNED);
        assert (beats_inside == {COUNT_WIDTH{1'b0}});
      end
      assert (in_port <= 4'd3);
      assert (beats_inside <= 4'd6);

      // progress: a request reaches AR, and a beat is offered to its cluster, within the bounds
      assert (ar_wait_reg <= AR_BOUND);
      assert (response_wait_reg <= RESPONSE_BOUND);
    end
  end

  // Key events
  always @* begin
    if (rst_n) begin
      cover_read_issued: cover (ar_take);
      cover_beat: cover (r_take);
      cover_response: cover (any_answer);
      cover_watched_response: cover (watched_answer);
      cover_all_ids_out: cover (slave_open == 2 * PORT_IDS);
      cover_id_reused: cover (ar_take && state_reg == RETURNED && ar_id == watched_id_reg);
    end
  end

endmodule

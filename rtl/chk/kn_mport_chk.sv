// Checker bound to every kn_mport
module kn_mport_chk #(
    parameter CLUSTERS = 4,
    parameter PORT_IDS = 256
) (
    input                            clk,
    input                            rst_n,
    input [            CLUSTERS-1:0] s_req_valid,
    input [            CLUSTERS-1:0] s_req_ready,
    input                            m_axi_arvalid,
    input                            m_axi_arready,
    input [                    39:0] m_axi_araddr,
    input [                     7:0] m_axi_arid,
    input [                     7:0] m_axi_arlen,
    input [                     2:0] m_axi_arsize,
    input [                     1:0] m_axi_arburst,
    input                            m_axi_rvalid,
    input                            m_axi_rready,
    input [                     7:0] m_axi_rid,
    input                            m_axi_rlast,
    input [            CLUSTERS-1:0] m_rsp_valid,
    input [            CLUSTERS-1:0] m_rsp_ready,
    input                            busy,
    input                            fresh_left,
    input                            fresh_pass,
    input [    $clog2(PORT_IDS)-1:0] fresh_id,
    input [$clog2(2*PORT_IDS+1)-1:0] returned_count,
    input [                     1:0] buffered_tokens,
    input                            returned_push,
    input                            returned_ready,
    input [$clog2(2*PORT_IDS+1)-1:0] outstanding,
    input                            response_push,
    input                            response_ready,
    input [                     2:0] response_count,
    input [                     3:0] reserved,
    input                            capture_valid,
    input                            issue_advance,
    input [      $clog2(PORT_IDS):0] issue_token
);

  localparam TOKENS = 2 * PORT_IDS;

  wire ar_take = m_axi_arvalid && m_axi_arready;
  wire r_take = m_axi_rvalid && m_axi_rready;

  // Nothing offered or accepted in reset
  assert property (@(posedge clk) !rst_n |-> s_req_ready == '0 && !m_axi_arvalid &&
                   !m_axi_rready && m_rsp_valid == '0)
  else $error("kn_mport_chk: valid or ready high in reset");

  // AR handshake holds its offer
  kn_hs_chk #(
      .WIDTH(48)
  ) ar_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_arvalid),
      .ready(m_axi_arready),
      .data ({m_axi_araddr, m_axi_arid})
  );

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
                   m_axi_arlen == 8'd0 && m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01 &&
                   m_axi_araddr[5:0] == 6'd0 && m_axi_arid < PORT_IDS)
  else $error("kn_mport_chk: AR is not one aligned 64-byte beat of a valid ID");

  // Responses: one cluster at a time, held until taken
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(m_rsp_valid))
  else $error("kn_mport_chk: response offered to two clusters");

  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid != '0 &&
                   (m_rsp_valid & m_rsp_ready) == '0 |=> $stable(
      m_rsp_valid
  ))
  else $error("kn_mport_chk: response withdrawn before it was taken");

  // RREADY falls only behind a response that a cluster is refusing
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !m_axi_rready |-> m_rsp_valid != '0)
  else $error("kn_mport_chk: RREADY low with no response waiting");

  // Reads outstanding per ID: never above two, and an R beat only for an ID
  // that has one
  int issued[PORT_IDS];
  int ids_open;

  // Only the IDs of this cycle's AR and R change. An unknown handshake or ID
  // takes the loop over every ID, which the counts' X handling needs.
  function automatic int issued_next(input int id);
    return issued[id] + ((ar_take && m_axi_arid == id) ? 1 : 0) -
        ((r_take && m_axi_rid == id) ? 1 : 0);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (issued[id]) issued[id] <= 0;
      ids_open <= 0;
    end else begin
      if (ar_take && m_axi_arid < PORT_IDS) begin
        assert (issued[m_axi_arid] < 2 || (r_take && m_axi_rid == m_axi_arid))
        else $error("kn_mport_chk: third read issued on ID %0d", m_axi_arid);
      end
      if (r_take) begin
        assert (m_axi_rid < PORT_IDS && issued[m_axi_rid] > 0)
        else $error("kn_mport_chk: R beat for ID %0d with no read outstanding", m_axi_rid);
        assert (m_axi_rlast)
        else $error("kn_mport_chk: R beat without RLAST");
      end
      if ($isunknown({ar_take, r_take}) || (ar_take && $isunknown(m_axi_arid)) ||
          (r_take && $isunknown(m_axi_rid))) begin
        automatic int open = 0;
        for (int id = 0; id < PORT_IDS; id++) begin
          automatic int next = issued_next(id);
          issued[id] <= next;
          if (next != 0) open++;
        end
        ids_open <= open;
      end else if (ar_take || r_take) begin
        automatic int open = ids_open;
        automatic int ar_index = int'(m_axi_arid);
        automatic int r_index = int'(m_axi_rid);
        if (ar_take && ar_index < PORT_IDS) begin
          automatic int next = issued_next(ar_index);
          issued[ar_index] <= next;
          open += int'(next != 0) - int'(issued[ar_index] != 0);
        end
        if (r_take && r_index < PORT_IDS && !(ar_take && ar_index == r_index)) begin
          automatic int next = issued_next(r_index);
          issued[r_index] <= next;
          open += int'(next != 0) - int'(issued[r_index] != 0);
        end
        ids_open <= open;
      end
    end
  end

  // Every ID comes back: when the port is idle no read is outstanding
  always @(posedge clk) begin
    if (rst_n && !busy && ids_open != 0) begin
      for (int id = 0; id < PORT_IDS; id++) begin
        assert (issued[id] == 0)
        else $error("kn_mport_chk: idle with ID %0d outstanding", id);
      end
    end
  end

  // The slots of one ID are used in turn, which the read pointers rely on
  bit next_slot[PORT_IDS];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (next_slot[id]) next_slot[id] <= 1'b0;
    end else if (issue_advance) begin
      assert (issue_token[0] == next_slot[issue_token[$clog2(PORT_IDS):1]])
      else $error("kn_mport_chk: ID %0d issued out of slot order", issue_token >> 1);
      next_slot[issue_token[$clog2(PORT_IDS):1]] <= !next_slot[issue_token[$clog2(PORT_IDS):1]];
    end
  end

  // A request offered by a cluster stays offered until it is taken
  genvar requester;
  generate
    for (requester = 0; requester < CLUSTERS; requester = requester + 1) begin : g_request
      assert property (@(posedge clk) disable iff (!rst_n)
                       s_req_valid[requester] && !s_req_ready[requester] |=>
                       s_req_valid[requester])
      else $error("kn_mport_chk: request of cluster %0d withdrawn", requester);
    end
  endgenerate

  // Free list: tokens are neither lost nor made, so the list is never over-full
  int fresh_tokens;

  always @* begin
    if (!fresh_left) fresh_tokens = 0;
    else if (fresh_pass) fresh_tokens = PORT_IDS - int'(fresh_id);
    else fresh_tokens = TOKENS - int'(fresh_id);
  end

  int token_total;
  assign token_total = fresh_tokens + int'(returned_count) + int'(buffered_tokens) +
      int'(outstanding);

  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> token_total == TOKENS)
  else $error("kn_mport_chk: %0d tokens accounted for, not %0d", token_total, TOKENS);

  assert property (@(posedge clk) disable iff (!rst_n) returned_push |-> returned_ready)
  else $error("kn_mport_chk: token returned to a full free list");

  assert property (@(posedge clk) disable iff (!rst_n) response_push |-> response_ready)
  else $error("kn_mport_chk: R beat with no room in the response FIFO");

  // The registered RREADY counts every beat between RREADY and the FIFO's head
  assert property (@(posedge clk) disable iff (!rst_n) int'(reserved) == int'(response_count) +
                   int'(capture_valid) + int'(response_push))
  else
    $error(
        "kn_mport_chk: %0d places reserved for %0d beats",
        reserved,
        int'(response_count) + int'(capture_valid) + int'(response_push)
    );

endmodule

bind kn_mport kn_mport_chk #(
    .CLUSTERS(CLUSTERS),
    .PORT_IDS(PORT_IDS)
) mport_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_req_valid    (s_req_valid),
    .s_req_ready    (s_req_ready),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_araddr   (m_axi_araddr),
    .m_axi_arid     (m_axi_arid),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_arsize   (m_axi_arsize),
    .m_axi_arburst  (m_axi_arburst),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rready   (m_axi_rready),
    .m_axi_rid      (m_axi_rid),
    .m_axi_rlast    (m_axi_rlast),
    .m_rsp_valid    (m_rsp_valid),
    .m_rsp_ready    (m_rsp_ready),
    .busy           (busy),
    .fresh_left     (fresh_left_reg),
    .fresh_pass     (fresh_pass_reg),
    .fresh_id       (fresh_id_reg),
    .returned_count (returned_count),
    .buffered_tokens({1'b0, token_buffer.main_valid_reg} + {1'b0, token_buffer.skid_valid_reg}),
    .returned_push  (capture_valid_reg),
    .returned_ready (returned_ready),
    .outstanding    (outstanding_reg),
    .response_push  (lookup_valid_reg),
    .response_ready (response_ready),
    .response_count (response_count),
    .reserved       (reserved_reg),
    .capture_valid  (capture_valid_reg),
    .issue_advance  (issue_advance),
    .issue_token    (issue_token_reg)
);

// Checker bound to kn_ocache: handshakes, reset, lanes, one answer per lookup
`include "kn_defs.vh"

module kn_ocache_chk #(
    parameter SLOT_W = 11,
    parameter MSHRS  = 64
) (
    input                      clk,
    input                      rst_n,
    input [               1:0] s_lk_valid,
    input [               1:0] s_lk_ready,
    input [  2*`KN_LINE_W-1:0] s_lk_line,
    input [      2*SLOT_W-1:0] s_lk_slot,
    input [               1:0] m_rsp_valid,
    input [      2*SLOT_W-1:0] m_rsp_slot,
    input [               1:0] rel_valid,
    input [               3:0] rel_port,
    input [               1:0] m_mem_valid,
    input [               1:0] m_mem_ready,
    input [  2*`KN_LINE_W-1:0] m_mem_line,
    input [  2*`KN_MTAG_W-1:0] m_mem_tag,
    input [               1:0] s_fill_valid,
    input [               1:0] s_fill_ready,
    input [  2*`KN_MTAG_W-1:0] s_fill_tag,
    input [2*`KN_MEM_DATA_W-1:0] s_fill_data,
    input [  2*`KN_MERR_W-1:0] s_fill_err,
    input                      busy,
    input [               1:0] direct_back,
    input [          SLOT_W:0] direct_outstanding
);

  localparam SLOTS = 1 << SLOT_W;

  genvar b;

  // Handshakes
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_port
      kn_hs_chk #(
          .WIDTH(`KN_LINE_W + SLOT_W)
      ) lookup_handshake (
          .clk  (clk),
          .rst_n(rst_n),
          .valid(s_lk_valid[b]),
          .ready(s_lk_ready[b]),
          .data ({s_lk_line[b*`KN_LINE_W+:`KN_LINE_W], s_lk_slot[b*SLOT_W+:SLOT_W]})
      );

      // A lookup goes to the bank of its line
      assert property (@(posedge clk) disable iff (!rst_n)
          s_lk_valid[b] |-> s_lk_line[b*`KN_LINE_W] == b)
      else $error("kn_ocache_chk: lookup on port %0d for a line of the other bank", b);

      // Lane rule
      assert property (@(posedge clk) disable iff (!rst_n)
          m_rsp_valid[b] |-> m_rsp_slot[b*SLOT_W+1] == b)
      else
        $error("kn_ocache_chk: response on lane %0d for slot %0d", b, m_rsp_slot[b*SLOT_W+:SLOT_W]);
    end
  endgenerate

  // Line reads: handshakes, tags, and the reservation each one uses. Every
  // place a lookup reserves is used by exactly one read of its bank on that
  // port or given back exactly once, so the places held per bank and port
  // never go below zero and are all back when the cache is idle.
  int held[2][`KN_PORTS];
  wire [`KN_LINE_W-1:0] read_line[0:1];
  wire [`KN_MTAG_W-1:0] read_tag[0:1];
  wire [1:0] read_port[0:1];
  // Every lookup brings the place that kn_occ reserved for it
  wire [1:0] brought = s_lk_valid & s_lk_ready;
  wire [1:0] brought_port[0:1];
  wire [`KN_LINE_W-1:0] brought_line0 = s_lk_line[0+:`KN_LINE_W];
  wire [`KN_LINE_W-1:0] brought_line1 = s_lk_line[`KN_LINE_W+:`KN_LINE_W];
  assign brought_port[0] = `KN_PORT_FOLD(brought_line0);
  assign brought_port[1] = `KN_PORT_FOLD(brought_line1);
  wire [1:0] read_fire = m_mem_valid & m_mem_ready;

  generate
    for (b = 0; b < 2; b = b + 1) begin : g_read
      assign read_line[b] = m_mem_line[b*`KN_LINE_W+:`KN_LINE_W];
      assign read_tag[b]  = m_mem_tag[b*`KN_MTAG_W+:`KN_MTAG_W];
      assign read_port[b] = `KN_PORT_FOLD(read_line[b]);

      kn_hs_chk #(
          .WIDTH(`KN_LINE_W + `KN_MTAG_W)
      ) memory_handshake (
          .clk  (clk),
          .rst_n(rst_n),
          .valid(m_mem_valid[b]),
          .ready(m_mem_ready[b]),
          .data ({read_line[b], read_tag[b]})
      );

      assert property (@(posedge clk) disable iff (!rst_n)
          m_mem_valid[b] && read_tag[b][`KN_MTAG_KIND] == `KN_MTAG_MSHR |->
          read_tag[b][`KN_MTAG_INDEX] < MSHRS && read_tag[b][0] == b && read_line[b][0] == b)
      else $error("kn_ocache_chk: bank %0d MSHR read with tag %h for line %h", b, read_tag[b],
                  read_line[b]);

      assert property (@(posedge clk) disable iff (!rst_n)
          m_mem_valid[b] |-> read_tag[b][`KN_MTAG_KIND] == `KN_MTAG_MSHR ||
          read_tag[b][`KN_MTAG_KIND] == `KN_MTAG_DIRECT)
      else $error("kn_ocache_chk: line read of kind %0d", read_tag[b][`KN_MTAG_KIND]);

      assert property (@(posedge clk) disable iff (!rst_n)
          read_fire[b] |-> held[b][read_port[b]] > 0)
      else $error("kn_ocache_chk: bank %0d reads on port %0d with no place reserved", b,
                  read_port[b]);

      assert property (@(posedge clk) disable iff (!rst_n)
          rel_valid[b] |-> held[b][rel_port[b*2+:2]] > 0)
      else $error("kn_ocache_chk: bank %0d gives back a place on port %0d it does not hold", b,
                  rel_port[b*2+:2]);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < 2; bank++)
        for (int port = 0; port < `KN_PORTS; port++) held[bank][port] <= 0;
    end else begin
      for (int bank = 0; bank < 2; bank++)
        for (int port = 0; port < `KN_PORTS; port++)
          held[bank][port] <= held[bank][port] +
              int'(brought[bank] && brought_port[bank] == port) -
              int'(rel_valid[bank] && rel_port[bank*2+:2] == port) -
              int'(read_fire[bank] && read_port[bank] == port);
    end
  end

  // Sampled like any signal, so the assertion sees the count of its own cycle
  bit nothing_held;

  always_comb begin
    nothing_held = 1'b1;
    for (int bank = 0; bank < 2; bank++)
      for (int port = 0; port < `KN_PORTS; port++) if (held[bank][port] != 0) nothing_held = 1'b0;
  end

  // Busy is registered, so it speaks for the cycle before
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> $past(nothing_held))
  else $error("kn_ocache_chk: places still reserved with the cache idle");

  // Places brought by lookups and given back, for the testbench
  longint reservations = 0;
  longint releases = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      reservations <= reservations + longint'(brought[0]) + longint'(brought[1]);
      releases <= releases + longint'(rel_valid[0]) + longint'(rel_valid[1]);
    end
  end

  // Fill inputs: handshake, kind and steering. Input b takes the MSHR
  // returns of bank b and the direct returns of lane b.
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_fill
      wire [`KN_MTAG_W-1:0] tag = s_fill_tag[b*`KN_MTAG_W+:`KN_MTAG_W];

      kn_hs_chk #(
          .WIDTH(`KN_MTAG_W + `KN_MEM_DATA_W + `KN_MERR_W)
      ) fill_handshake (
          .clk  (clk),
          .rst_n(rst_n),
          .valid(s_fill_valid[b]),
          .ready(s_fill_ready[b]),
          .data ({tag, s_fill_data[b*`KN_MEM_DATA_W+:`KN_MEM_DATA_W],
                  s_fill_err[b*`KN_MERR_W+:`KN_MERR_W]})
      );

      assert property (@(posedge clk) disable iff (!rst_n)
          s_fill_valid[b] |-> tag[`KN_MTAG_KIND] == `KN_MTAG_MSHR ||
          tag[`KN_MTAG_KIND] == `KN_MTAG_DIRECT)
      else $error("kn_ocache_chk: line return of kind %0d on input %0d", tag[`KN_MTAG_KIND], b);

      assert property (@(posedge clk) disable iff (!rst_n)
          s_fill_valid[b] && tag[`KN_MTAG_KIND] == `KN_MTAG_MSHR |-> tag[0] == b)
      else $error("kn_ocache_chk: MSHR %0d returns on input %0d", tag[`KN_MTAG_INDEX], b);

      assert property (@(posedge clk) disable iff (!rst_n)
          s_fill_valid[b] && tag[`KN_MTAG_KIND] == `KN_MTAG_DIRECT |-> tag[1] == b)
      else $error("kn_ocache_chk: direct return for slot %0d on input %0d", tag[`KN_MTAG_INDEX], b);

      cover property (@(posedge clk) disable iff (!rst_n)
          s_fill_valid[b] && !s_fill_ready[b]);
    end
  endgenerate

  // Two returns in one cycle, and two direct returns in one cycle
  cover property (@(posedge clk) disable iff (!rst_n) (s_fill_valid & s_fill_ready) == 2'b11);
  cover property (@(posedge clk) disable iff (!rst_n) direct_back == 2'b11);

  // Reset: no valid or ready output while rst_n is low
  assert property (@(posedge clk) !rst_n |->
      s_lk_ready == 2'b00 && m_rsp_valid == 2'b00 && m_mem_valid == 2'b00 && s_fill_ready == 2'b00 &&
      rel_valid == 2'b00)
  else $error("kn_ocache_chk: valid or ready output high in reset");

  // Every lookup is answered exactly once, and nothing else is answered
  reg [SLOTS-1:0] waiting_reg;
  wire [SLOT_W-1:0] lookup_slot[0:1];
  wire [SLOT_W-1:0] answer_slot[0:1];
  wire [1:0] lookup_fire = s_lk_valid & s_lk_ready;

  assign lookup_slot[0] = s_lk_slot[0+:SLOT_W];
  assign lookup_slot[1] = s_lk_slot[SLOT_W+:SLOT_W];
  assign answer_slot[0] = m_rsp_slot[0+:SLOT_W];
  assign answer_slot[1] = m_rsp_slot[SLOT_W+:SLOT_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg <= {SLOTS{1'b0}};
    end else begin
      if (m_rsp_valid[0]) waiting_reg[answer_slot[0]] <= 1'b0;
      if (m_rsp_valid[1]) waiting_reg[answer_slot[1]] <= 1'b0;
      if (lookup_fire[0]) waiting_reg[lookup_slot[0]] <= 1'b1;
      if (lookup_fire[1]) waiting_reg[lookup_slot[1]] <= 1'b1;
    end
  end

  generate
    for (b = 0; b < 2; b = b + 1) begin : g_answer
      assert property (@(posedge clk) disable iff (!rst_n)
          lookup_fire[b] |-> !waiting_reg[lookup_slot[b]])
      else $error("kn_ocache_chk: slot %0d looks up again before its answer", lookup_slot[b]);

      assert property (@(posedge clk) disable iff (!rst_n)
          m_rsp_valid[b] |-> waiting_reg[answer_slot[b]])
      else $error("kn_ocache_chk: answer for slot %0d, which has no lookup", answer_slot[b]);

      assert property (@(posedge clk) disable iff (!rst_n) waiting_reg != {SLOTS{1'b0}} |=> busy)
      else $error("kn_ocache_chk: busy low with a lookup unanswered");
    end
  endgenerate

  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_fire == 2'b11 |-> lookup_slot[0] != lookup_slot[1])
  else $error("kn_ocache_chk: one slot looks up on both ports");

  // A direct return needs a direct read in flight, two need two
  assert property (@(posedge clk) disable iff (!rst_n)
      direct_back != 2'b00 |-> direct_outstanding >= ($bits(direct_outstanding))'($countones(direct_back)))
  else $error("kn_ocache_chk: %0d direct returns with %0d direct reads in flight",
              $countones(direct_back), direct_outstanding);

  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_valid == 2'b11 |-> answer_slot[0] != answer_slot[1])
  else $error("kn_ocache_chk: one slot answered on both lanes");

endmodule

// Bound to the cache and to each of its banks
bind kn_ocache kn_ocache_chk #(
    .SLOT_W(SLOT_W),
    .MSHRS (MSHRS)
) chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_lk_valid        (s_lk_valid),
    .s_lk_ready        (s_lk_ready),
    .s_lk_line         (s_lk_line),
    .s_lk_slot         (s_lk_slot),
    .m_rsp_valid       (m_rsp_valid),
    .m_rsp_slot        (m_rsp_slot),
    .rel_valid         (rel_valid),
    .rel_port          (rel_port),
    .m_mem_valid       (m_mem_valid),
    .m_mem_ready       (m_mem_ready),
    .m_mem_line        (m_mem_line),
    .m_mem_tag         (m_mem_tag),
    .s_fill_valid      (s_fill_valid),
    .s_fill_ready      (s_fill_ready),
    .s_fill_tag        (s_fill_tag),
    .s_fill_data       (s_fill_data),
    .s_fill_err        (s_fill_err),
    .busy              (busy),
    .direct_back       (direct_back),
    .direct_outstanding(direct_outstanding_reg + (SLOT_W + 1)'(unsigned'($countones(direct_sent_reg))) -
                        (SLOT_W + 1)'(unsigned'($countones(direct_back_reg))))
);

bind kn_ocache_bank kn_ocache_bank_chk #(
    .SETS      (SETS),
    .SET_W     (SET_W),
    .TAG_W     (TAG_W),
    .KEY_W     (KEY_W),
    .BANK_MSHRS(BANK_MSHRS),
    .RESERVE   ((RESERVE < BANK_MSHRS) ? RESERVE : BANK_MSHRS)
) chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .invalidate   (invalidate),
    .p0_fill_good (p0_fill_good),
    .p0_set       (fill_set),
    .p0_tag       (fill_tag),
    .p0_victim    (p0_victim),
    .p0_ways_valid(fill_ways_valid),
    .p1_valid     (p1_lookup_reg),
    .p1_fill      (1'b0),
    .p1_set       (p1_set_reg),
    .p1_hit_ways  (p1_hit_ways),
    .p1_hit_way   (p1_hit_way),
    .p2_read      (p2_read),
    .p2_write     (p2_write),
    .p2_set       (p2_set_reg),
    .p2_way       (p2_way_reg),
    .p2_miss      (p2_miss),
    .p2_allocate  (p2_allocate),
    .p2_direct    (p2_direct),
    .p2_merge     (p2_merge),
    .p2_close     (p2_close),
    .p2_close_index(6'(p2_close_index_reg)),
    .p2_key       (p2_key),
    .mshr_valid   (mshr_valid),
    .fill_accept  (fill_accept),
    .fill_mshr    (6'(fill_mshr)),
    .mshr_keys    (mshr_keys),
    .p2_match     (mshr_match),
    .p2_walk      (p2_walk),
    .free_count   (7'(free_count)),
    .hit_push     (hit_push),
    .hit_ready    ({g_hit[1].hit_fifo.s_ready, g_hit[0].hit_fifo.s_ready}),
    .req_push     (req_push),
    .req_ready    (request_fifo.s_ready),
    .chain_push   (p2_close),
    .chain_ready  (chain_fifo.s_ready),
    .target_done  (m_target_valid && m_target_ready),
    .busy         (busy),
    .lookup_held  (in_valid_reg),
    .lookup_ready (s_lk_ready),
    .lookup_enters(p0_lookup)
);

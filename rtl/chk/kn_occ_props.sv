`include "kn_defs.vh"

// Proof properties of kn_occ, as concurrent assertions: every step and LF
// request makes each of its lookups once and completes exactly once
module kn_occ_props #(
    parameter CONTEXTS = 512,
    parameter SLOT_W   = $clog2(CONTEXTS) + 2
) (
    input                          clk,
    input                          rst_n,
    input                          s_step_valid,
    input                          s_step_ready,
    input [  $clog2(CONTEXTS)-1:0] s_step_ctx,
    input [                   1:0] s_lf_valid,
    input [                   1:0] s_lf_ready,
    input [2*$clog2(CONTEXTS)-1:0] s_lf_walk,
    input [                   1:0] m_lk_valid,
    input [                   1:0] m_lk_ready,
    input [          2*SLOT_W-1:0] m_lk_slot,
    input [                   1:0] s_rsp_valid,
    input [          2*SLOT_W-1:0] s_rsp_slot,
    input [                   1:0] m_res_valid,
    input [2*$clog2(CONTEXTS)-1:0] m_res_ctx,
    input [                   1:0] m_lf_valid,
    input [2*$clog2(CONTEXTS)-1:0] m_lf_walk,
    input                          busy
);

  localparam ID_W = $clog2(CONTEXTS);
  localparam SLOTS = 1 << SLOT_W;

  logic [CONTEXTS-1:0] step_open;
  logic [CONTEXTS-1:0] lf_open;
  logic [   SLOTS-1:0] looked;
  logic [   SLOTS-1:0] pending;

  wire       take_step = s_step_valid && s_step_ready;
  wire [1:0] take_lf = s_lf_valid & s_lf_ready;
  wire [1:0] lookup_taken = m_lk_valid & m_lk_ready;

  function automatic logic [SLOT_W-1:0] slot_of(input logic walk, input logic [ID_W-1:0] id,
                                                input logic half);
    return {walk, id, half};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      step_open <= '0;
      lf_open   <= '0;
      looked    <= '0;
      pending   <= '0;
    end else begin
      automatic logic [CONTEXTS-1:0] step_next = step_open;
      automatic logic [CONTEXTS-1:0] lf_next = lf_open;
      automatic logic [SLOTS-1:0] looked_next = looked;
      automatic logic [SLOTS-1:0] pending_next = pending;
      for (int lane = 0; lane < 2; lane++) begin
        if (lookup_taken[lane]) begin
          looked_next[m_lk_slot[lane*SLOT_W+:SLOT_W]]  = 1'b1;
          pending_next[m_lk_slot[lane*SLOT_W+:SLOT_W]] = 1'b1;
        end
        if (s_rsp_valid[lane]) pending_next[s_rsp_slot[lane*SLOT_W+:SLOT_W]] = 1'b0;
        if (m_res_valid[lane]) begin
          step_next[m_res_ctx[lane*ID_W+:ID_W]] = 1'b0;
          looked_next[slot_of(1'b0, m_res_ctx[lane*ID_W+:ID_W], 1'b0)] = 1'b0;
          looked_next[slot_of(1'b0, m_res_ctx[lane*ID_W+:ID_W], 1'b1)] = 1'b0;
        end
        if (m_lf_valid[lane]) begin
          lf_next[m_lf_walk[lane*ID_W+:ID_W]] = 1'b0;
          looked_next[slot_of(1'b1, m_lf_walk[lane*ID_W+:ID_W], 1'b1)] = 1'b0;
        end
      end
      if (take_step) step_next[s_step_ctx] = 1'b1;
      for (int lane = 0; lane < 2; lane++) begin
        if (take_lf[lane]) lf_next[s_lf_walk[lane*ID_W+:ID_W]] = 1'b1;
      end
      step_open <= step_next;
      lf_open   <= lf_next;
      looked    <= looked_next;
      pending   <= pending_next;
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    wire [SLOT_W-1:0] lookup = m_lk_slot[lane*SLOT_W+:SLOT_W];
    wire [  ID_W-1:0] lookup_id = lookup[1+:ID_W];
    wire [SLOT_W-1:0] answer = s_rsp_slot[lane*SLOT_W+:SLOT_W];
    wire [  ID_W-1:0] result_ctx = m_res_ctx[lane*ID_W+:ID_W];
    wire [  ID_W-1:0] result_walk = m_lf_walk[lane*ID_W+:ID_W];

    // Lookups: of an open request, each half once, LF on half 1
    assert property (@(posedge clk) disable iff (!rst_n) lookup_taken[lane] |->
                     !looked[lookup] && (lookup[SLOT_W-1] ? lf_open[lookup_id] && lookup[0] :
                                                            step_open[lookup_id]))
    else $error("kn_occ_props: lookup of slot %h not owed by an open request", lookup);

    // The cache answers only open lookups, on the lane of the requester's parity
    assert property (@(posedge clk) disable iff (!rst_n) s_rsp_valid[lane] |->
                     pending[answer] && answer[1] == lane)
    else $error("kn_occ_props: response for slot %h with no lookup open", answer);

    // Results: once, on the parity lane, after every lookup; one bucket uses half 1
    assert property (@(posedge clk) disable iff (!rst_n) m_res_valid[lane] |->
                     step_open[result_ctx] && result_ctx[0] == lane &&
                     !pending[slot_of(1'b0, result_ctx, 1'b0)] &&
                     !pending[slot_of(1'b0, result_ctx, 1'b1)] &&
                     !(looked[slot_of(1'b0, result_ctx, 1'b0)] &&
                       !looked[slot_of(1'b0, result_ctx, 1'b1)]))
    else $error("kn_occ_props: step result for context %0d not owed or early", result_ctx);

    // A walk paired into another walk's lookup makes none of its own
    assert property (@(posedge clk) disable iff (!rst_n) m_lf_valid[lane] |->
                     lf_open[result_walk] && result_walk[0] == lane &&
                     !pending[slot_of(1'b1, result_walk, 1'b1)])
    else $error("kn_occ_props: LF result for walk %0d not owed or early", result_walk);
  end

  assert property (@(posedge clk) disable iff (!rst_n) lookup_taken == 2'b11 |->
                   m_lk_slot[0+:SLOT_W] != m_lk_slot[SLOT_W+:SLOT_W])
  else $error("kn_occ_props: one slot looked up on both banks");

  // Requesters keep one request in flight
  assert property (@(posedge clk) disable iff (!rst_n) take_step |-> !step_open[s_step_ctx])
  else $error("kn_occ_props: second step of context %0d in flight", s_step_ctx);

  for (genvar lane = 0; lane < 2; lane++) begin : g_lf_lane
    wire [ID_W-1:0] walk = s_lf_walk[lane*ID_W+:ID_W];

    assert property (@(posedge clk) disable iff (!rst_n) take_lf[lane] |->
                     !lf_open[walk] && walk[0] == lane)
    else $error("kn_occ_props: second LF request of walk %0d in flight", walk);
  end

  assert property (@(posedge clk) disable iff (!rst_n) take_lf == 2'b11 |->
                   s_lf_walk[0+:ID_W] != s_lf_walk[ID_W+:ID_W])
  else $error("kn_occ_props: one walk on both LF lanes");

  // Busy is registered, so it speaks for the cycle before
  assert property (@(posedge clk) disable iff (!rst_n) !busy |->
                   $past(step_open == '0 && lf_open == '0 && pending == '0))
  else $error("kn_occ_props: busy low with a request in flight");

endmodule

bind kn_occ kn_occ_props #(
    .CONTEXTS(CONTEXTS),
    .SLOT_W  (SLOT_W)
) occ_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_step_valid(s_step_valid),
    .s_step_ready(s_step_ready),
    .s_step_ctx  (s_step_ctx),
    .s_lf_valid  (s_lf_valid),
    .s_lf_ready  (s_lf_ready),
    .s_lf_walk   (s_lf_walk),
    .m_lk_valid  (m_lk_valid),
    .m_lk_ready  (m_lk_ready),
    .m_lk_slot   (m_lk_slot),
    .s_rsp_valid (s_rsp_valid),
    .s_rsp_slot  (s_rsp_slot),
    .m_res_valid (m_res_valid),
    .m_res_ctx   (m_res_ctx),
    .m_lf_valid  (m_lf_valid),
    .m_lf_walk   (m_lf_walk),
    .busy        (busy)
);

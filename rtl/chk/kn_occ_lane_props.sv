`include "kn_defs.vh"

// Proof properties of kn_occ_lane, as concurrent assertions: every step and
// LF request written into the lane's tables gets exactly one result, after
// all its lines and within the lane's latency
module kn_occ_lane_props #(
    parameter CONTEXTS = 512,
    parameter SLOT_W   = $clog2(CONTEXTS) + 2
) (
    input                        clk,
    input                        rst_n,
    input                        table_wen,
    input [$clog2(CONTEXTS)-2:0] table_waddr,
    input                        table_two,
    input                        lf_table_wen,
    input [$clog2(CONTEXTS)-2:0] lf_table_waddr,
    input                        lf_table_pair,
    input [$clog2(CONTEXTS)-2:0] lf_table_partner,
    input                        s_rsp_valid,
    input [          SLOT_W-1:0] s_rsp_slot,
    input                        m_res_valid,
    input [$clog2(CONTEXTS)-1:0] m_res_ctx,
    input                        m_lf_valid,
    input [$clog2(CONTEXTS)-1:0] m_lf_walk,
    input                        m_cross_valid,
    input [$clog2(CONTEXTS)-1:0] m_cross_walk
);

  localparam ID_W = $clog2(CONTEXTS);
  localparam ENTRIES = CONTEXTS / 2;
  localparam EW = ID_W - 1;
  localparam LF_LATENCY = 5;
  localparam STEP_LATENCY = 8;

  logic [ENTRIES-1:0] step_open;
  logic [ENTRIES-1:0] step_two;
  logic [        1:0] step_answered[ENTRIES];
  logic [        3:0] step_age     [ENTRIES];
  logic [ENTRIES-1:0] lf_open;
  logic [ENTRIES-1:0] lf_answered;
  logic [ENTRIES-1:0] lf_pair;
  logic [     EW-1:0] lf_partner   [ENTRIES];
  logic [        3:0] lf_age       [ENTRIES];
  logic [ENTRIES-1:0] cross_owed;
  logic               parity;

  wire          rsp_walk = s_rsp_slot[SLOT_W-1];
  wire [EW-1:0] rsp_entry = s_rsp_slot[SLOT_W-2:2];
  wire          rsp_half = s_rsp_slot[0];
  wire [EW-1:0] res_entry = m_res_ctx[ID_W-1:1];
  wire [EW-1:0] lf_entry = m_lf_walk[ID_W-1:1];
  wire [EW-1:0] cross_entry = m_cross_walk[ID_W-1:1];

  function automatic logic complete(input logic two, input logic [1:0] answered);
    return answered == (two ? 2'b11 : 2'b10);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      step_open  <= '0;
      lf_open    <= '0;
      cross_owed <= '0;
    end else begin
      if (s_rsp_valid) parity <= s_rsp_slot[1];
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (complete(step_two[entry], step_answered[entry]) && step_age[entry] != 4'd15)
          step_age[entry] <= step_age[entry] + 1'b1;
        if (s_rsp_valid && !rsp_walk && rsp_entry == entry) begin
          step_answered[entry][rsp_half] <= 1'b1;
          step_age[entry] <= 4'd0;
        end
        if (m_res_valid && res_entry == entry) step_open[entry] <= 1'b0;
        if (table_wen && table_waddr == entry) begin
          step_open[entry]     <= 1'b1;
          step_two[entry]      <= table_two;
          step_answered[entry] <= 2'b00;
          step_age[entry]      <= 4'd0;
        end

        if (lf_answered[entry] && lf_age[entry] != 4'd15) lf_age[entry] <= lf_age[entry] + 1'b1;
        if (s_rsp_valid && rsp_walk && rsp_entry == entry) begin
          lf_answered[entry] <= 1'b1;
          lf_age[entry]      <= 4'd0;
        end
        if (m_lf_valid && lf_entry == entry) lf_open[entry] <= 1'b0;
        if (lf_table_wen && lf_table_waddr == entry) begin
          lf_open[entry]     <= 1'b1;
          lf_answered[entry] <= 1'b0;
          lf_pair[entry]     <= lf_table_pair;
          lf_partner[entry]  <= lf_table_partner;
        end
        if (m_cross_valid && cross_entry == entry) cross_owed[entry] <= 1'b0;
        if (lf_table_wen && lf_table_pair && lf_table_partner == entry) cross_owed[entry] <= 1'b1;
      end
    end
  end

  // Requests and lines: a free entry, each owed line once
  assert property (@(posedge clk) disable iff (!rst_n) table_wen |-> !step_open[table_waddr])
  else $error("kn_occ_lane_props: step table entry %0d written while in use", table_waddr);

  assert property (@(posedge clk) disable iff (!rst_n) lf_table_wen |-> !lf_open[lf_table_waddr])
  else $error("kn_occ_lane_props: LF table entry %0d written while in use", lf_table_waddr);

  assert property (@(posedge clk) disable iff (!rst_n) s_rsp_valid && !rsp_walk |->
                   step_open[rsp_entry] && !step_answered[rsp_entry][rsp_half] &&
                   (rsp_half || step_two[rsp_entry]))
  else $error("kn_occ_lane_props: line for step entry %0d half %0d not owed", rsp_entry, rsp_half);

  assert property (@(posedge clk) disable iff (!rst_n) s_rsp_valid && rsp_walk |->
                   lf_open[rsp_entry] && !lf_answered[rsp_entry] && rsp_half)
  else $error("kn_occ_lane_props: line for LF entry %0d not owed", rsp_entry);

  // Results: once, after every line, on the parity of the lane
  assert property (@(posedge clk) disable iff (!rst_n) m_res_valid |->
                   step_open[res_entry] && complete(step_two[res_entry], step_answered[res_entry]) &&
                   m_res_ctx[0] == parity)
  else $error("kn_occ_lane_props: step result for context %0d not owed or early", m_res_ctx);

  assert property (@(posedge clk) disable iff (!rst_n) m_lf_valid |->
                   lf_open[lf_entry] && lf_answered[lf_entry] && m_lf_walk[0] == parity)
  else $error("kn_occ_lane_props: LF result for walk %0d not owed or early", m_lf_walk);

  // A partner result leaves beside its pair's own, for the other lane's walk
  assert property (@(posedge clk) disable iff (!rst_n) m_cross_valid |->
                   m_lf_valid && lf_pair[lf_entry] && lf_partner[lf_entry] == cross_entry &&
                   cross_owed[cross_entry] && m_cross_walk[0] != parity)
  else $error("kn_occ_lane_props: partner result for walk %0d not owed", m_cross_walk);

  assert property (@(posedge clk) disable iff (!rst_n) m_lf_valid && lf_pair[lf_entry] |->
                   m_cross_valid)
  else $error("kn_occ_lane_props: paired LF result for walk %0d without its partner", m_lf_walk);

  // Nothing is lost: each result leaves within the latency
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    assert property (@(posedge clk) disable iff (!rst_n)
                     step_open[entry] && complete(step_two[entry], step_answered[entry]) |->
                     step_age[entry] < STEP_LATENCY)
    else $error("kn_occ_lane_props: step entry %0d late", entry);

    assert property (@(posedge clk) disable iff (!rst_n) lf_open[entry] && lf_answered[entry] |->
                     lf_age[entry] < LF_LATENCY)
    else $error("kn_occ_lane_props: LF entry %0d late", entry);
  end

endmodule

bind kn_occ_lane kn_occ_lane_props #(
    .CONTEXTS(CONTEXTS),
    .SLOT_W  (SLOT_W)
) lane_props (
    .clk             (clk),
    .rst_n           (rst_n),
    .table_wen       (table_wen),
    .table_waddr     (table_waddr),
    .table_two       (table_two),
    .lf_table_wen    (lf_table_wen),
    .lf_table_waddr  (lf_table_waddr),
    .lf_table_pair   (lf_table_pair),
    .lf_table_partner(lf_table_partner),
    .s_rsp_valid     (s_rsp_valid),
    .s_rsp_slot      (s_rsp_slot),
    .m_res_valid     (m_res_valid),
    .m_res_ctx       (m_res_ctx),
    .m_lf_valid      (m_lf_valid),
    .m_lf_walk       (m_lf_walk),
    .m_cross_valid   (m_cross_valid),
    .m_cross_walk    (m_cross_walk)
);

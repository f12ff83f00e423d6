`include "kn_defs.vh"

// Proof harness of kn_occ: every step and LF request completes exactly once,
// and every place picked is used by exactly one lookup
//
// The harness is the bucket cache. It answers every lookup once, in any order
// and after any delay, on the lane of the requester's parity, with free data.
// Each context has one step in flight and each walk one LF request, as the
// contexts and the walk engine guarantee. The open bits of the ports are
// free. The age limit is two cycles, so the aged slot is reached in depth.
module kn_occ_formal #(
    parameter CONTEXTS = 4
) (
    input                              clk,
    input                              rst_n,
    input                              s_step_valid,
    input  [      $clog2(CONTEXTS)-1:0] s_step_ctx,
    input                              s_step_dir,
    input  [             `KN_SYM_W-1:0] s_step_sym,
    input  [             `KN_IVL_W-1:0] s_step_ivl,
    input  [                       1:0] s_lf_valid,
    input  [    2*$clog2(CONTEXTS)-1:0] s_lf_walk,
    input  [           2*`KN_ROW_W-1:0] s_lf_row,
    input  [                       1:0] m_lk_ready,
    input  [             `KN_PORTS-1:0] port_open,
    input  [                       1:0] s_rsp_valid,
    input  [ 2*($clog2(CONTEXTS)+2)-1:0] s_rsp_slot,
    input  [      2*`KN_MEM_DATA_W-1:0] s_rsp_data,
    input  [          2*`KN_MERR_W-1:0] s_rsp_err,
    input  [        `KN_MEM_ADDR_W-1:0] cfg_bucket_base_choice,
    input  [             `KN_ROW_W-1:0] cfg_primary_choice,
    input  [           4*`KN_ROW_W-1:0] cfg_c_count_choice,
    input  [             `KN_ROW_W-1:0] cfg_text_len_choice
);

  localparam ID_W = $clog2(CONTEXTS);
  localparam SLOT_W = ID_W + 2;
  localparam SLOTS = 1 << SLOT_W;

  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  // Index registers, free in the first cycle and constant after it
  reg [`KN_MEM_ADDR_W-1:0] cfg_bucket_base;
  reg [     `KN_ROW_W-1:0] cfg_primary;
  reg [   4*`KN_ROW_W-1:0] cfg_c_count;
  reg [     `KN_ROW_W-1:0] cfg_text_len;

  always @(posedge clk) begin
    if (!started_reg) begin
      cfg_bucket_base <= cfg_bucket_base_choice;
      cfg_primary     <= cfg_primary_choice;
      cfg_c_count     <= cfg_c_count_choice;
      cfg_text_len    <= cfg_text_len_choice;
    end
  end

  wire                     s_step_ready;
  wire [              1:0] s_lf_ready;
  wire [              1:0] m_lk_valid;
  wire [ 2*`KN_LINE_W-1:0] m_lk_line;
  wire [     2*SLOT_W-1:0] m_lk_slot;
  wire [              1:0] m_res_valid;
  wire [         2*ID_W-1:0] m_res_ctx;
  wire [    2*`KN_IVL_W-1:0] m_res_ivl;
  wire [ 2*`KN_STATUS_W-1:0] m_res_status;
  wire [              1:0] m_lf_valid;
  wire [         2*ID_W-1:0] m_lf_walk;
  wire [    2*`KN_ROW_W-1:0] m_lf_row;
  wire [ 2*`KN_STATUS_W-1:0] m_lf_status;
  wire                     busy;
  wire [`KN_PICK_PLACES_W*`KN_PORTS-1:0] rsv_count;

  kn_occ #(
      .CONTEXTS(CONTEXTS),
      .AGE     (2)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_bucket_base(cfg_bucket_base),
      .cfg_primary    (cfg_primary),
      .cfg_c_count    (cfg_c_count),
      .cfg_text_len   (cfg_text_len),
      .s_step_valid   (s_step_valid),
      .s_step_ready   (s_step_ready),
      .s_step_ctx     (s_step_ctx),
      .s_step_dir     (s_step_dir),
      .s_step_sym     (s_step_sym),
      .s_step_ivl     (s_step_ivl),
      .s_lf_valid     (s_lf_valid),
      .s_lf_ready     (s_lf_ready),
      .s_lf_walk      (s_lf_walk),
      .s_lf_row       (s_lf_row),
      .m_lk_valid     (m_lk_valid),
      .m_lk_ready     (m_lk_ready),
      .port_open      (port_open),
      .rsv_count      (rsv_count),
      .m_lk_line      (m_lk_line),
      .m_lk_slot      (m_lk_slot),
      .s_rsp_valid    (s_rsp_valid),
      .s_rsp_slot     (s_rsp_slot),
      .s_rsp_data     (s_rsp_data),
      .s_rsp_err      (s_rsp_err),
      .m_res_valid    (m_res_valid),
      .m_res_ctx      (m_res_ctx),
      .m_res_ivl      (m_res_ivl),
      .m_res_status   (m_res_status),
      .m_lf_valid     (m_lf_valid),
      .m_lf_walk      (m_lf_walk),
      .m_lf_row       (m_lf_row),
      .m_lf_status    (m_lf_status),
      .busy           (busy)
  );

  // Requests in flight and lookups open, per requester
  reg  [CONTEXTS-1:0] step_open_reg;
  reg  [CONTEXTS-1:0] lf_open_reg;
  reg  [   SLOTS-1:0] looked_reg;
  reg  [   SLOTS-1:0] pending_reg;

  wire take_step = s_step_valid && s_step_ready;
  wire [1:0] take_lf = s_lf_valid & s_lf_ready;

  // Contract: requests hold until taken, one in flight per context and walk
  reg step_held_reg;
  reg [1:0] lf_held_reg;
  reg [ID_W-1:0] step_ctx_reg;
  reg [2*ID_W-1:0] lf_walk_reg;
  reg [`KN_IVL_W-1:0] step_ivl_reg;
  reg [2*`KN_ROW_W-1:0] lf_row_reg;
  reg step_dir_reg;
  reg [`KN_SYM_W-1:0] step_sym_reg;

  always @(posedge clk) begin
    step_held_reg <= rst_n && s_step_valid && !s_step_ready;
    lf_held_reg   <= {2{rst_n}} & s_lf_valid & ~s_lf_ready;
    step_ctx_reg  <= s_step_ctx;
    lf_walk_reg   <= s_lf_walk;
    step_ivl_reg  <= s_step_ivl;
    lf_row_reg    <= s_lf_row;
    step_dir_reg  <= s_step_dir;
    step_sym_reg  <= s_step_sym;
  end

  integer lane;
  integer slot;

  always @* begin
    if (step_held_reg) begin
      assume (s_step_valid && s_step_ctx == step_ctx_reg && s_step_ivl == step_ivl_reg);
      assume (s_step_dir == step_dir_reg && s_step_sym == step_sym_reg);
    end
    if (s_step_valid) assume (!step_open_reg[s_step_ctx]);

    // LF lane b carries walks of parity b, each held until taken
    for (lane = 0; lane < 2; lane = lane + 1) begin
      if (lf_held_reg[lane]) begin
        assume (s_lf_valid[lane] && s_lf_walk[lane*ID_W+:ID_W] == lf_walk_reg[lane*ID_W+:ID_W]);
        assume (s_lf_row[lane*`KN_ROW_W+:`KN_ROW_W] == lf_row_reg[lane*`KN_ROW_W+:`KN_ROW_W]);
      end
      if (s_lf_valid[lane]) begin
        assume (!lf_open_reg[s_lf_walk[lane*ID_W+:ID_W]]);
        assume (s_lf_walk[lane*ID_W] == lane);
      end
    end

    // the cache answers only open lookups, on the lane of the requester's parity
    for (lane = 0; lane < 2; lane = lane + 1) begin
      if (s_rsp_valid[lane]) begin
        assume (pending_reg[s_rsp_slot[lane*SLOT_W+:SLOT_W]]);
        assume (s_rsp_slot[lane*SLOT_W+1] == lane);
      end
    end
  end

  wire [SLOT_W-1:0] lookup_slot0 = m_lk_slot[0+:SLOT_W];
  wire [SLOT_W-1:0] lookup_slot1 = m_lk_slot[SLOT_W+:SLOT_W];
  wire [1:0] lookup_taken = m_lk_valid & m_lk_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_open_reg <= {CONTEXTS{1'b0}};
      lf_open_reg   <= {CONTEXTS{1'b0}};
      looked_reg    <= {SLOTS{1'b0}};
      pending_reg   <= {SLOTS{1'b0}};
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if ((lookup_taken[0] && lookup_slot0 == slot) || (lookup_taken[1] && lookup_slot1 == slot)) begin
          looked_reg[slot]  <= 1'b1;
          pending_reg[slot] <= 1'b1;
        end
        if ((s_rsp_valid[0] && s_rsp_slot[0+:SLOT_W] == slot) ||
            (s_rsp_valid[1] && s_rsp_slot[SLOT_W+:SLOT_W] == slot))
          pending_reg[slot] <= 1'b0;
      end
      for (slot = 0; slot < CONTEXTS; slot = slot + 1) begin
        if (take_step && s_step_ctx == slot) step_open_reg[slot] <= 1'b1;
        if ((take_lf[0] && s_lf_walk[0+:ID_W] == slot) || (take_lf[1] && s_lf_walk[ID_W+:ID_W] == slot))
          lf_open_reg[slot] <= 1'b1;
        for (lane = 0; lane < 2; lane = lane + 1) begin
          if (m_res_valid[lane] && m_res_ctx[lane*ID_W+:ID_W] == slot) begin
            step_open_reg[slot] <= 1'b0;
            looked_reg[{1'b0, slot[ID_W-1:0], 1'b0}] <= 1'b0;
            looked_reg[{1'b0, slot[ID_W-1:0], 1'b1}] <= 1'b0;
          end
          if (m_lf_valid[lane] && m_lf_walk[lane*ID_W+:ID_W] == slot) begin
            lf_open_reg[slot] <= 1'b0;
            looked_reg[{1'b1, slot[ID_W-1:0], 1'b0}] <= 1'b0;
            looked_reg[{1'b1, slot[ID_W-1:0], 1'b1}] <= 1'b0;
          end
        end
      end
    end
  end

  // Places: picked and reported in rsv_count, not yet used by a lookup
  localparam PLACES_W = `KN_PICK_PLACES_W;
  localparam UNSENT_W = 6;

  wire [`KN_LINE_W-1:0] lookup_line0 = m_lk_line[0+:`KN_LINE_W];
  wire [`KN_LINE_W-1:0] lookup_line1 = m_lk_line[`KN_LINE_W+:`KN_LINE_W];
  wire [1:0] lookup_port0 = `KN_PORT_FOLD(lookup_line0);
  wire [1:0] lookup_port1 = `KN_PORT_FOLD(lookup_line1);
  reg [UNSENT_W*`KN_PORTS-1:0] unsent_reg;
  reg [`KN_PORTS-1:0] open_before_reg;
  reg [UNSENT_W*`KN_PORTS-1:0] unsent_next;
  reg [UNSENT_W*`KN_PORTS-1:0] sent_now;
  integer port;

  always @* begin
    for (port = 0; port < `KN_PORTS; port = port + 1) begin
      sent_now[port*UNSENT_W+:UNSENT_W] =
          {{(UNSENT_W - 1) {1'b0}}, lookup_taken[0] && lookup_port0 == port} +
          {{(UNSENT_W - 1) {1'b0}}, lookup_taken[1] && lookup_port1 == port};
      unsent_next[port*UNSENT_W+:UNSENT_W] = unsent_reg[port*UNSENT_W+:UNSENT_W] +
          {{(UNSENT_W - PLACES_W) {1'b0}}, rsv_count[port*PLACES_W+:PLACES_W]} -
          sent_now[port*UNSENT_W+:UNSENT_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      unsent_reg <= {(UNSENT_W * `KN_PORTS) {1'b0}};
      open_before_reg <= {`KN_PORTS{1'b0}};
    end else begin
      unsent_reg <= unsent_next;
      open_before_reg <= port_open;
    end
  end

  reg warm_reg;
  reg idle_reg;

  always @(posedge clk) begin
    warm_reg <= rst_n;
    idle_reg <= step_open_reg == {CONTEXTS{1'b0}} && lf_open_reg == {CONTEXTS{1'b0}} &&
        pending_reg == {SLOTS{1'b0}};
  end

  // Lookup slots of one requester
  function [1:0] halves;
    input [SLOTS-1:0] bits;
    input walk;
    input [ID_W-1:0] id;
    begin
      halves = {bits[{walk, id, 1'b1}], bits[{walk, id, 1'b0}]};
    end
  endfunction

  always @* begin
    if (rst_n) begin
      // a lookup belongs to an open request, and each half is looked up once
      for (lane = 0; lane < 2; lane = lane + 1) begin
        if (lookup_taken[lane]) begin
          if (m_lk_slot[lane*SLOT_W+SLOT_W-1]) begin
            assert (lf_open_reg[m_lk_slot[lane*SLOT_W+1+:ID_W]]);
            assert (m_lk_slot[lane*SLOT_W]);
          end else begin
            assert (step_open_reg[m_lk_slot[lane*SLOT_W+1+:ID_W]]);
          end
          assert (!looked_reg[m_lk_slot[lane*SLOT_W+:SLOT_W]]);
        end
      end
      if (lookup_taken == 2'b11) assert (lookup_slot0 != lookup_slot1);

      // a result comes once per request, after every lookup it made is answered;
      // a step with one bucket uses half 1
      for (lane = 0; lane < 2; lane = lane + 1) begin
        if (m_res_valid[lane]) begin
          assert (step_open_reg[m_res_ctx[lane*ID_W+:ID_W]]);
          assert (m_res_ctx[lane*ID_W] == lane);
          assert ((halves(pending_reg, 1'b0, m_res_ctx[lane*ID_W+:ID_W])) == 2'b00);
          assert (halves(looked_reg, 1'b0, m_res_ctx[lane*ID_W+:ID_W]) != 2'b01);
        end
        if (m_lf_valid[lane]) begin
          assert (lf_open_reg[m_lf_walk[lane*ID_W+:ID_W]]);
          assert (m_lf_walk[lane*ID_W] == lane);
          assert (halves(pending_reg, 1'b1, m_lf_walk[lane*ID_W+:ID_W]) == 2'b00);
          // a walk paired into another walk's lookup makes none of its own
          assert (halves(looked_reg, 1'b1, m_lf_walk[lane*ID_W+:ID_W]) != 2'b01);
          assert (halves(looked_reg, 1'b1, m_lf_walk[lane*ID_W+:ID_W]) != 2'b11);
        end
      end

      // busy is registered: low means nothing was in flight a cycle before
      if (!busy && warm_reg) assert (idle_reg);

      // places: taken only on a port open the cycle before, at most
      // KN_PICK_PLACES a cycle, each used by one lookup, none left when no
      // request is open
      for (port = 0; port < `KN_PORTS; port = port + 1) begin
        if (rsv_count[port*PLACES_W+:PLACES_W] != 0) assert (open_before_reg[port]);
        assert (rsv_count[port*PLACES_W+:PLACES_W] <= `KN_PICK_PLACES);
        assert (sent_now[port*UNSENT_W+:UNSENT_W] <= unsent_reg[port*UNSENT_W+:UNSENT_W] +
                {{(UNSENT_W - PLACES_W) {1'b0}}, rsv_count[port*PLACES_W+:PLACES_W]});
        if (step_open_reg == {CONTEXTS{1'b0}} && lf_open_reg == {CONTEXTS{1'b0}})
          assert (unsent_next[port*UNSENT_W+:UNSENT_W] == {UNSENT_W{1'b0}});
      end
    end
  end

  // Key events within reach of this proof; the results lie deeper
  always @* begin
    if (rst_n) begin
      cover_step_lookup: cover (lookup_taken[0] && !lookup_slot0[SLOT_W-1] ||
                                lookup_taken[1] && !lookup_slot1[SLOT_W-1]);
      cover_lf_lookup: cover (lookup_taken[0] && lookup_slot0[SLOT_W-1] ||
                              lookup_taken[1] && lookup_slot1[SLOT_W-1]);
      cover_both_banks: cover (lookup_taken == 2'b11);
      cover_two_bucket_step: cover (looked_reg[0] && looked_reg[1]);
      cover_aged_step: cover (dut.u_pick.slot_load != 0);
      cover_aged_lookup: cover (lookup_taken != 2'b00 && dut.u_pick.slot_valid_reg &&
                                dut.u_pick.slot_high_sent_reg);
      cover_step_moved: cover (dut.u_pick.step_move != 0);
      cover_lf_pair: cover (dut.u_lf.pair);
    end
  end

endmodule

`include "kn_defs.vh"

// Proof properties of kn_ocache_bank, as concurrent assertions: one MSHR per
// line, one answer per target, the walk reserve, and one release or read for
// every lookup's place
module kn_ocache_bank_props #(
    parameter BANK       = 0,
    parameter SLOT_W     = 11,
    parameter KEY_W      = 33,
    parameter BANK_MSHRS = 32,
    parameter RESERVE    = 8
) (
    input                        clk,
    input                        rst_n,
    input                        s_lk_valid,
    input                        s_lk_ready,
    input [      `KN_LINE_W-1:0] s_lk_line,
    input [          SLOT_W-1:0] s_lk_slot,
    input                        rel_valid,
    input [                 1:0] rel_port,
    input                        m_req_valid,
    input                        m_req_ready,
    input [      `KN_LINE_W-1:0] m_req_line,
    input [      `KN_MTAG_W-1:0] m_req_tag,
    input [                 1:0] m_hit_valid,
    input [                 1:0] m_hit_ready,
    input [        2*SLOT_W-1:0] m_hit_slot,
    input                        m_target_valid,
    input                        m_target_ready,
    input [          SLOT_W-1:0] m_target_slot,
    input                        busy,
    input [      BANK_MSHRS-1:0] mshr_valid,
    input [BANK_MSHRS*KEY_W-1:0] mshr_keys,
    input                        p2_merge,
    input                        p2_allocate,
    input                        p2_direct,
    input                        p2_walk,
    input [          SLOT_W-1:0] p2_slot
);

  localparam SLOTS = 1 << SLOT_W;
  localparam INDEX_W = `KN_MTAG_W - 2;
  localparam [0:0] BANK_BIT = BANK;

  typedef enum logic [1:0] {
    IDLE,
    PENDING,
    TARGET
  } slot_state_t;

  wire lookup = s_lk_valid && s_lk_ready;
  wire read = m_req_valid && m_req_ready;
  wire read_direct = read && m_req_tag[`KN_MTAG_KIND] == `KN_MTAG_DIRECT;
  wire read_mshr = read && m_req_tag[`KN_MTAG_KIND] == `KN_MTAG_MSHR;
  wire [INDEX_W-1:0] read_index = m_req_tag[`KN_MTAG_INDEX];
  wire [INDEX_W-2:0] read_number = read_index[INDEX_W-1:1];
  wire [SLOT_W-1:0] direct_slot = read_index[SLOT_W-1:0];
  wire [1:0] hit = m_hit_valid & m_hit_ready;
  wire [SLOT_W-1:0] hit_slot_0 = m_hit_slot[0+:SLOT_W];
  wire [SLOT_W-1:0] hit_slot_1 = m_hit_slot[SLOT_W+:SLOT_W];
  wire target = m_target_valid && m_target_ready;
  wire [1:0] read_port = `KN_PORT_FOLD(m_req_line);
  wire [1:0] lookup_port = `KN_PORT_FOLD(s_lk_line);

  // Slots and MSHR reads as the cache around the bank sees them
  slot_state_t slot_state[SLOTS];
  logic [BANK_MSHRS-1:0] read_out;
  int held[4];
  int free_mshrs;
  logic slots_idle;
  logic places_free;
  logic one_mshr_per_line;

  // Each sum has its own block, so the pair search runs only when the MSHRs
  // change and not on every slot change
  always_comb begin
    free_mshrs = 0;
    for (int m = 0; m < BANK_MSHRS; m++) free_mshrs += !mshr_valid[m];
  end

  always_comb begin
    one_mshr_per_line = 1'b1;
    for (int m = 0; m < BANK_MSHRS; m++) begin
      for (int n = m + 1; n < BANK_MSHRS; n++) begin
        if (mshr_valid[m] && mshr_valid[n] &&
            mshr_keys[m*KEY_W+:KEY_W] == mshr_keys[n*KEY_W+:KEY_W])
          one_mshr_per_line = 1'b0;
      end
    end
  end

  always_comb places_free = held[0] == 0 && held[1] == 0 && held[2] == 0 && held[3] == 0;

  // Slots not idle, counted as they are written. An unknown state counts as
  // idle, as in a search of every slot. The states are written in place,
  // which only the sampled assertions read.
  int slots_owed;
  assign slots_idle = slots_owed == 0;

  function automatic int owed(input slot_state_t state);
    return int'((state != IDLE) === 1'b1);
  endfunction

  task automatic set_slot(input logic [SLOT_W-1:0] slot, input slot_state_t state);
    if (!$isunknown(slot)) begin
      slots_owed += owed(state) - owed(slot_state[slot]);
      slot_state[slot] = state;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (slot_state[s]) slot_state[s] = IDLE;
      slots_owed = 0;
      foreach (held[p]) held[p] <= 0;
      read_out <= '0;
    end else begin
      if (lookup) set_slot(s_lk_slot, PENDING);
      if (p2_merge || p2_allocate) set_slot(p2_slot, TARGET);
      if (hit[0]) set_slot(hit_slot_0, IDLE);
      if (hit[1]) set_slot(hit_slot_1, IDLE);
      if (target) set_slot(m_target_slot, IDLE);
      if (read_direct) set_slot(direct_slot, IDLE);
      if (read_mshr) read_out[read_number] <= 1'b1;
      for (int m = 0; m < BANK_MSHRS; m++) if (!mshr_valid[m]) read_out[m] <= 1'b0;
      foreach (held[p]) begin
        held[p] <= held[p] + int'(lookup && lookup_port == p) - int'(rel_valid && rel_port == p) -
            int'(read && read_port == p);
      end
    end
  end

  // One MSHR per line, and one line read per MSHR
  assert property (@(posedge clk) disable iff (!rst_n) one_mshr_per_line)
  else $error("kn_ocache_bank_props: two MSHRs hold one line");

  assert property (@(posedge clk) disable iff (!rst_n) read_mshr |->
                   read_index[0] == BANK_BIT && read_number < BANK_MSHRS &&
                   mshr_valid[read_number] && !read_out[read_number] &&
                   mshr_keys[read_number*KEY_W+:KEY_W] == m_req_line[`KN_LINE_W-1:1])
  else $error("kn_ocache_bank_props: line read of a closed or already read MSHR");

  // Walk reserve
  assert property (@(posedge clk) disable iff (!rst_n) p2_allocate && !p2_walk |->
                   free_mshrs > RESERVE)
  else $error("kn_ocache_bank_props: search miss took a reserved MSHR");

  assert property (@(posedge clk) disable iff (!rst_n) p2_direct |->
                   free_mshrs <= (p2_walk ? 0 : RESERVE))
  else $error("kn_ocache_bank_props: direct read while an MSHR could be taken");

  // Every answer goes to a slot that waits for it, once
  assert property (@(posedge clk) disable iff (!rst_n) p2_merge || p2_allocate |->
                   slot_state[p2_slot] == PENDING)
  else $error("kn_ocache_bank_props: target slot %0d not waiting", p2_slot);

  assert property (@(posedge clk) disable iff (!rst_n) hit[0] |->
                   slot_state[hit_slot_0] == PENDING && !hit_slot_0[1])
  else $error("kn_ocache_bank_props: hit for slot %0d not waiting on lane 0", hit_slot_0);

  assert property (@(posedge clk) disable iff (!rst_n) hit[1] |->
                   slot_state[hit_slot_1] == PENDING && hit_slot_1[1])
  else $error("kn_ocache_bank_props: hit for slot %0d not waiting on lane 1", hit_slot_1);

  assert property (@(posedge clk) disable iff (!rst_n) target |->
                   slot_state[m_target_slot] == TARGET &&
                   !(hit[0] && hit_slot_0 == m_target_slot) &&
                   !(hit[1] && hit_slot_1 == m_target_slot))
  else $error("kn_ocache_bank_props: target answer for slot %0d not owed", m_target_slot);

  assert property (@(posedge clk) disable iff (!rst_n) read_direct |->
                   slot_state[direct_slot] == PENDING && (read_index >> SLOT_W) == 0 &&
                   !(hit[0] && hit_slot_0 == direct_slot) &&
                   !(hit[1] && hit_slot_1 == direct_slot) &&
                   !(target && m_target_slot == direct_slot))
  else $error("kn_ocache_bank_props: direct read for slot %0d not owed", direct_slot);

  // Port places: every lookup brings one, used by its read or given back once
  for (genvar p = 0; p < 4; p++) begin : g_port
    bank_place_once :
    assert property (@(posedge clk) disable iff (!rst_n)
                     held[p] >= int'(rel_valid && rel_port == p) + int'(read && read_port == p))
    else $error("kn_ocache_bank_props: port %0d place used or given back twice", p);
  end

  // Nothing owed when the bank is idle
  assert property (@(posedge clk) disable iff (!rst_n) !busy |->
                   $past(slots_idle && places_free))
  else $error("kn_ocache_bank_props: busy low with an answer, a place or a read owed");

endmodule

bind kn_ocache_bank kn_ocache_bank_props #(
    .BANK      (BANK),
    .SLOT_W    (SLOT_W),
    .KEY_W     (KEY_W),
    .BANK_MSHRS(BANK_MSHRS),
    .RESERVE   ((RESERVE < BANK_MSHRS) ? RESERVE : BANK_MSHRS)
) bank_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_lk_valid    (s_lk_valid),
    .s_lk_ready    (s_lk_ready),
    .s_lk_line     (s_lk_line),
    .s_lk_slot     (s_lk_slot),
    .rel_valid     (rel_valid),
    .rel_port      (rel_port),
    .m_req_valid   (m_req_valid),
    .m_req_ready   (m_req_ready),
    .m_req_line    (m_req_line),
    .m_req_tag     (m_req_tag),
    .m_hit_valid   (m_hit_valid),
    .m_hit_ready   (m_hit_ready),
    .m_hit_slot    (m_hit_slot),
    .m_target_valid(m_target_valid),
    .m_target_ready(m_target_ready),
    .m_target_slot (m_target_slot),
    .busy          (busy),
    .mshr_valid    (mshr_valid),
    .mshr_keys     (mshr_keys),
    .p2_merge      (p2_merge),
    .p2_allocate   (p2_allocate),
    .p2_direct     (p2_direct),
    .p2_walk       (p2_walk),
    .p2_slot       (p2_slot_reg)
);

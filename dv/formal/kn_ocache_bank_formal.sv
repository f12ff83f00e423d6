`include "kn_defs.vh"

// Proof harness of kn_ocache_bank: MSHRs, target answers, walk reserve and port places
//
// The harness plays the cache around one bank at a small size. It gives every
// lookup slot one lookup at a time, returns every MSHR read once with the
// line's own address in the low data bits, and answers direct reads itself.
// Apart from the ports it reads only the MSHR view (mshr_valid, mshr_keys) and
// the data stage's decision (p2_merge, p2_allocate, p2_direct, p2_walk,
// p2_slot_reg).
module kn_ocache_bank_formal #(
    parameter BANK = 0,
    parameter LINES = 16,
    parameter MSHRS = 4,
    parameter RESERVE = 1,
    parameter SLOT_W = 3,
    parameter LINE_BITS = 6
) (
    input                          clk,
    input                          rst_n,
    input                          s_lk_valid,
    input  [     `KN_LINE_W-1:0]   s_lk_line,
    input  [         SLOT_W-1:0]   s_lk_slot,
    input                          s_fill_valid,
    input  [   `KN_MTAG_W-3:0]     s_fill_mshr,
    input  [ `KN_MEM_DATA_W-1:0]   s_fill_data,
    input  [     `KN_MERR_W-1:0]   s_fill_err,
    input                          m_req_ready,
    input  [                1:0]   m_hit_ready,
    input                          m_target_ready
);

  localparam SLOTS = 1 << SLOT_W;
  localparam BANK_MSHRS = MSHRS / 2;
  localparam KEY_W = `KN_LINE_W - 1;
  localparam DATA_W = `KN_MEM_DATA_W;
  localparam INDEX_W = `KN_MTAG_W - 2;
  localparam [0:0] BANK_BIT = BANK;
  localparam [1:0] IDLE = 2'd0;
  localparam [1:0] PENDING = 2'd1;
  localparam [1:0] TARGET = 2'd2;

  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  wire                        s_lk_ready;
  wire                        s_fill_ready;
  wire                        rel_valid;
  wire [                 1:0] rel_port;
  wire                        m_req_valid;
  wire [      `KN_LINE_W-1:0] m_req_line;
  wire [      `KN_MTAG_W-1:0] m_req_tag;
  wire [                 1:0] m_hit_valid;
  wire [        2*SLOT_W-1:0] m_hit_slot;
  wire [        2*DATA_W-1:0] m_hit_data;
  wire                        m_target_valid;
  wire [          SLOT_W-1:0] m_target_slot;
  wire [          DATA_W-1:0] m_target_data;
  wire [      `KN_MERR_W-1:0] m_target_err;
  wire                        event_hit;
  wire                        busy;

  kn_ocache_bank #(
      .BANK   (BANK),
      .LINES  (LINES),
      .MSHRS  (MSHRS),
      .RESERVE(RESERVE),
      .SLOT_W (SLOT_W)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .invalidate    (1'b0),
      .s_lk_valid    (s_lk_valid),
      .s_lk_ready    (s_lk_ready),
      .s_lk_line     (s_lk_line),
      .s_lk_slot     (s_lk_slot),
      .s_fill_valid  (s_fill_valid),
      .s_fill_ready  (s_fill_ready),
      .s_fill_mshr   (s_fill_mshr),
      .s_fill_data   (s_fill_data),
      .s_fill_err    (s_fill_err),
      .rel_valid     (rel_valid),
      .rel_port      (rel_port),
      .m_req_valid   (m_req_valid),
      .m_req_ready   (m_req_ready),
      .m_req_line    (m_req_line),
      .m_req_tag     (m_req_tag),
      .m_hit_valid   (m_hit_valid),
      .m_hit_ready   (m_hit_ready),
      .m_hit_slot    (m_hit_slot),
      .m_hit_data    (m_hit_data),
      .m_target_valid(m_target_valid),
      .m_target_ready(m_target_ready),
      .m_target_slot (m_target_slot),
      .m_target_data (m_target_data),
      .m_target_err  (m_target_err),
      .event_hit     (event_hit),
      .busy          (busy)
  );

  // Internal names
  wire [      BANK_MSHRS-1:0] mshr_valid = dut.mshr_valid;
  wire [BANK_MSHRS*KEY_W-1:0] mshr_keys = dut.mshr_keys;
  wire                        p2_merge = dut.p2_merge;
  wire                        p2_allocate = dut.p2_allocate;
  wire                        p2_direct = dut.p2_direct;
  wire                        p2_walk = dut.p2_walk;
  wire [          SLOT_W-1:0] p2_slot = dut.p2_slot_reg;

  // Handshakes
  wire lookup = s_lk_valid && s_lk_ready;

  wire [1:0] lookup_port = `KN_PORT_FOLD(s_lk_line);
  wire fill = s_fill_valid && s_fill_ready;
  wire read = m_req_valid && m_req_ready;
  wire read_direct = read && m_req_tag[`KN_MTAG_KIND] == `KN_MTAG_DIRECT;
  wire read_mshr = read && m_req_tag[`KN_MTAG_KIND] == `KN_MTAG_MSHR;
  wire [INDEX_W-1:0] read_index = m_req_tag[`KN_MTAG_INDEX];
  wire [INDEX_W-2:0] read_number = read_index[INDEX_W-1:1];
  wire [SLOT_W-1:0] direct_slot = read_index[SLOT_W-1:0];
  wire [1:0] hit = m_hit_valid & m_hit_ready;
  wire [SLOT_W-1:0] hit_slot[0:1];
  wire target = m_target_valid && m_target_ready;
  wire [1:0] read_port = `KN_PORT_FOLD(m_req_line);

  assign hit_slot[0] = m_hit_slot[0+:SLOT_W];
  assign hit_slot[1] = m_hit_slot[SLOT_W+:SLOT_W];

  // Requester slots and MSHR reads as the cache around the bank sees them
  reg [           1:0] slot_state_reg[0:SLOTS-1];
  reg [LINE_BITS-1:0] slot_line_reg [0:SLOTS-1];
  reg [BANK_MSHRS-1:0] read_out_reg;
  reg [LINE_BITS-1:0] read_line_reg [0:BANK_MSHRS-1];
  reg [           3:0] held_reg      [0:3];

  integer i;
  integer j;

  // Input contract
  always @* begin
    if (rst_n) begin
      // A lookup names a line of this bank, from a small set of lines
      assume (s_lk_line[0] == BANK_BIT);
      assume (s_lk_line[`KN_LINE_W-1:LINE_BITS] == 0);
      // One next pointer per slot, so a slot has one lookup at a time
      if (s_lk_valid) assume (slot_state_reg[s_lk_slot] == IDLE);
      // A line return answers an MSHR read of this bank that is out, once,
      // and carries the line's address in its low bits
      if (s_fill_valid) begin
        assume (s_fill_mshr < BANK_MSHRS);
        assume (read_out_reg[s_fill_mshr]);
        assume (s_fill_data[LINE_BITS-1:0] == read_line_reg[s_fill_mshr]);
        assume (s_fill_data[`KN_LINE_W-1:LINE_BITS] == 0);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < SLOTS; i = i + 1) slot_state_reg[i] <= IDLE;
      for (i = 0; i < 4; i = i + 1) held_reg[i] <= 4'd0;
      read_out_reg <= {BANK_MSHRS{1'b0}};
    end else begin
      if (lookup) begin
        slot_state_reg[s_lk_slot] <= PENDING;
        slot_line_reg[s_lk_slot]  <= s_lk_line[LINE_BITS-1:0];
      end
      if (p2_merge || p2_allocate) slot_state_reg[p2_slot] <= TARGET;
      for (j = 0; j < 2; j = j + 1) if (hit[j]) slot_state_reg[hit_slot[j]] <= IDLE;
      if (target) slot_state_reg[m_target_slot] <= IDLE;
      if (read_direct) slot_state_reg[direct_slot] <= IDLE;

      if (read_mshr) begin
        read_out_reg[read_number] <= 1'b1;
        read_line_reg[read_number] <= m_req_line[LINE_BITS-1:0];
      end
      if (fill) read_out_reg[s_fill_mshr] <= 1'b0;

      for (i = 0; i < 4; i = i + 1) begin
        held_reg[i] <= held_reg[i] + (lookup && lookup_port == i) - (rel_valid && rel_port == i) -
            (read && read_port == i);
      end
    end
  end

  // Nothing owed, as of the cycle before
  reg warm_reg;
  reg idle_reg;
  reg idle_now;

  always @* begin
    idle_now = read_out_reg == {BANK_MSHRS{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) if (slot_state_reg[i] != IDLE) idle_now = 1'b0;
    for (i = 0; i < 4; i = i + 1) if (held_reg[i] != 4'd0) idle_now = 1'b0;
  end

  always @(posedge clk) begin
    warm_reg <= rst_n && started_reg;
    idle_reg <= idle_now;
  end

  // Properties
  reg [2:0] free_mshrs;
  reg [3:0] held_out;

  always @* begin
    free_mshrs = 0;
    for (i = 0; i < BANK_MSHRS; i = i + 1) free_mshrs = free_mshrs + !mshr_valid[i];
  end

  always @* begin
    if (rst_n && started_reg) begin
      // a line in flight has one MSHR
      for (i = 0; i < BANK_MSHRS; i = i + 1)
      for (j = i + 1; j < BANK_MSHRS; j = j + 1)
      assert (!(mshr_valid[i] && mshr_valid[j] && mshr_keys[i*KEY_W+:KEY_W] == mshr_keys[j*KEY_W+:KEY_W]));
      if (read_mshr) begin
        assert (read_index[0] == BANK_BIT && read_number < BANK_MSHRS);
        assert (mshr_valid[read_number] && !read_out_reg[read_number]);
        assert (mshr_keys[read_number*KEY_W+:KEY_W] == m_req_line[`KN_LINE_W-1:1]);
      end

      // walk reserve, and a direct read only when no MSHR may be taken
      if (p2_allocate && !p2_walk) assert (free_mshrs > RESERVE);
      if (p2_direct && !p2_walk) assert (free_mshrs <= RESERVE);
      if (p2_direct && p2_walk) assert (free_mshrs == 0);

      // every answer goes to a slot that waits for it, once
      if (p2_merge || p2_allocate) assert (slot_state_reg[p2_slot] == PENDING);
      for (j = 0; j < 2; j = j + 1) begin
        if (hit[j]) begin
          assert (slot_state_reg[hit_slot[j]] == PENDING);
          assert (hit_slot[j][1] == j);
        end
      end
      if (hit[0] && hit[1]) assert (hit_slot[0] != hit_slot[1]);
      if (target) begin
        assert (slot_state_reg[m_target_slot] == TARGET);
        assert (m_target_data[LINE_BITS-1:0] == slot_line_reg[m_target_slot]);
        for (j = 0; j < 2; j = j + 1) if (hit[j]) assert (hit_slot[j] != m_target_slot);
      end
      if (read_direct) begin
        assert (slot_state_reg[direct_slot] == PENDING);
        assert ((read_index >> SLOT_W) == 0);
        assert (m_req_line[LINE_BITS-1:0] == slot_line_reg[direct_slot]);
        for (j = 0; j < 2; j = j + 1) if (hit[j]) assert (hit_slot[j] != direct_slot);
        if (target) assert (m_target_slot != direct_slot);
      end

      // every lookup brings a place on its port, used by its read or given back once
      for (i = 0; i < 4; i = i + 1) begin
        held_out = (rel_valid && rel_port == i) + (read && read_port == i);
        assert (held_reg[i] >= held_out);
        assert (held_reg[i] <= 4'd6);
      end

      // busy is registered: low means nothing was owed a cycle before
      if (!busy && warm_reg) assert (idle_reg);
    end
  end

  // Key events
  always @* begin
    if (rst_n && started_reg) begin
      cover_hit: cover (hit[0] || hit[1]);
      cover_allocate: cover (p2_allocate);
      cover_merge: cover (p2_merge);
      cover_line_read: cover (read_mshr);
      cover_direct_read: cover (read_direct);
      cover_fill: cover (fill);
      cover_target: cover (target);
    end
  end

endmodule

// One bucket-cache bank: tag pipeline, data array, MSHRs and the fill target walker
//
// Lookups and fills share one in-order pipeline of four stages, and a slot
// carries a fill, a lookup or both, the fill first. The tag stage reads the
// lookup's tag row and valid bits, and the fill reads its own row from a copy
// of the tag file, sets its valid bit and writes the row back in the compare
// stage, where the lookup picks its hit way and is compared with every MSHR.
// The data stage reads the data array for a hit or writes it for a fill,
// merges or allocates a miss and closes a filled MSHR, and the last stage
// queues hits by lane. A closed MSHR hands its chain of targets to the
// walker, which answers one a cycle from the fill buffer beside the
// pipeline, so targets never take a lookup slot.
// A search miss leaves the last RESERVE free MSHRs to walk misses, because
// the walks of one seed ask for the same lines and only an MSHR merges them.
// Every lookup arrives with a place already reserved in the queue of its
// line's port, and gives it back on a hit or a merge.
`include "kn_defs.vh"

module kn_ocache_bank #(
    parameter BANK = 0,
    parameter LINES = 1024,
    parameter MSHRS = 64,
    parameter RESERVE = 8,
    parameter SLOT_W = 11
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        invalidate,
    // lookups
    input  wire                        s_lk_valid,
    output wire                        s_lk_ready,
    input  wire [      `KN_LINE_W-1:0] s_lk_line,
    input  wire [          SLOT_W-1:0] s_lk_slot,
    // line returns for this bank's MSHRs
    input  wire                        s_fill_valid,
    output wire                        s_fill_ready,
    input  wire [      `KN_MTAG_W-3:0] s_fill_mshr,
    input  wire [  `KN_MEM_DATA_W-1:0] s_fill_data,
    input  wire [      `KN_MERR_W-1:0] s_fill_err,
    // places given back by lookups that send no read
    output wire                        rel_valid,
    output wire [                 1:0] rel_port,
    // miss and direct reads
    output wire                        m_req_valid,
    input  wire                        m_req_ready,
    output wire [      `KN_LINE_W-1:0] m_req_line,
    output wire [      `KN_MTAG_W-1:0] m_req_tag,
    // hit responses, one queue per lane
    output wire [                 1:0] m_hit_valid,
    input  wire [                 1:0] m_hit_ready,
    output wire [        2*SLOT_W-1:0] m_hit_slot,
    output wire [2*`KN_MEM_DATA_W-1:0] m_hit_data,
    // fill target responses
    output wire                        m_target_valid,
    input  wire                        m_target_ready,
    output wire [          SLOT_W-1:0] m_target_slot,
    output wire [  `KN_MEM_DATA_W-1:0] m_target_data,
    output wire [      `KN_MERR_W-1:0] m_target_err,
    // one pulse per lookup that hit
    output wire                        event_hit,
    output wire                        busy
);

  // Geometry
  localparam WAYS = 4;
  localparam SETS = LINES / 8;
  localparam SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam TAG_W = `KN_LINE_W - 1 - SET_W;
  localparam KEY_W = `KN_LINE_W - 1;
  localparam DATA_W = `KN_MEM_DATA_W;
  localparam ERR_W = `KN_MERR_W;

  localparam BANK_MSHRS = (MSHRS / 2 > 0) ? MSHRS / 2 : 1;
  localparam MSHR_W = (BANK_MSHRS > 1) ? $clog2(BANK_MSHRS) : 1;
  localparam FREE_W = $clog2(BANK_MSHRS + 1);

  // Fill buffer entries, queued line writes, hit queue and request queue depths
  localparam FILLS = 8;
  localparam FILL_W = 3;
  localparam WRITES = 4;
  localparam WRITE_COUNT_W = $clog2(WRITES + 1);
  localparam HIT_DEPTH = 4;
  localparam REQ_DEPTH = 4;
  localparam HIT_COUNT_W = $clog2(HIT_DEPTH + 1);
  localparam REQ_COUNT_W = $clog2(REQ_DEPTH + 1);
  localparam CHAIN_W = 2 * SLOT_W + FILL_W + ERR_W;
  localparam HIT_W = SLOT_W + DATA_W;
  localparam REQ_W = `KN_LINE_W + `KN_MTAG_W;
  localparam [3:0] HIT_LIMIT = HIT_DEPTH;
  localparam [3:0] REQ_LIMIT = REQ_DEPTH;

  localparam INDEX_W = `KN_MTAG_W - 2;
  localparam [0:0] BANK_BIT = BANK;

  integer i;

  // Fill buffer. An entry is free again once its line is written, or needs
  // no write, and its last target has left.
  reg [ FILLS-1:0] fill_used_reg;
  reg [ FILLS-1:0] fill_written_reg;
  reg [ FILLS-1:0] fill_answered_reg;
  reg [DATA_W-1:0] fill_data_reg   [0:FILLS-1];
  reg [ ERR_W-1:0] fill_err_reg    [0:FILLS-1];
  reg [MSHR_W-1:0] fill_mshr_reg   [0:FILLS-1];

  reg [FILL_W-1:0] fill_free_index;
  always @* begin
    fill_free_index = {FILL_W{1'b0}};
    for (i = FILLS - 1; i >= 0; i = i - 1) begin
      if (!fill_used_reg[i]) fill_free_index = i[FILL_W-1:0];
    end
  end

  wire fill_accept = s_fill_valid && s_fill_ready;
  assign s_fill_ready = !(&fill_used_reg);

  // MSHR view for the checker
  wire [      BANK_MSHRS-1:0] mshr_valid;
  wire [BANK_MSHRS*KEY_W-1:0] mshr_keys;
  wire [      BANK_MSHRS-1:0] mshr_match;
  wire [          FREE_W-1:0] free_count;
  wire [           KEY_W-1:0] fill_key;
  wire [          MSHR_W-1:0] fill_mshr = s_fill_mshr[MSHR_W-1:0];

  always @(posedge clk) begin
    if (fill_accept) begin
      fill_data_reg[fill_free_index] <= s_fill_data;
      fill_err_reg[fill_free_index]  <= s_fill_err;
      fill_mshr_reg[fill_free_index] <= fill_mshr;
    end
  end

  // Fills waiting for the tag stage carry their line and error class, so the
  // tag stage needs no lookup in the fill buffer
  wire              inject_valid;
  wire              inject_ready;
  wire [FILL_W-1:0] inject_index;
  wire [ KEY_W-1:0] inject_key;
  wire              inject_good;
  wire [       3:0] inject_count;
  wire              p0_fill;

  kn_fifo #(
      .WIDTH(FILL_W + KEY_W + 1),
      .DEPTH(FILLS)
  ) inject_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fill_accept),
      .s_ready(inject_ready),
      .s_data ({fill_free_index, fill_key, s_fill_err == `KN_MERR_OK}),
      .m_valid(inject_valid),
      .m_ready(p0_fill),
      .m_data ({inject_index, inject_key, inject_good}),
      .count  (inject_count)
  );

  // Pipeline registers. A slot holds a lookup, a fill or both, and its fill
  // comes first in pipeline order.
  reg                    p1_lookup_reg;
  reg  [      SET_W-1:0] p1_set_reg;
  reg  [      TAG_W-1:0] p1_tag_reg;
  reg  [     SLOT_W-1:0] p1_slot_reg;
  reg  [            1:0] p1_port_reg;
  reg  [       WAYS-1:0] p1_ways_valid_reg;
  reg                    p1_fill_reg;
  reg                    p1_fill_good_reg;
  reg  [      SET_W-1:0] p1_fill_set_reg;
  reg  [      TAG_W-1:0] p1_fill_tag_reg;
  reg  [     FILL_W-1:0] p1_fill_index_reg;
  reg  [     MSHR_W-1:0] p1_close_index_reg;
  reg  [            1:0] p1_way_reg;
  reg                    p1_same_set_reg;
  reg                    p1_same_tag_reg;

  reg                    p2_lookup_reg;
  reg                    p2_hit_reg;
  reg  [      SET_W-1:0] p2_set_reg;
  reg  [      TAG_W-1:0] p2_tag_reg;
  reg  [     SLOT_W-1:0] p2_slot_reg;
  reg  [            1:0] p2_port_reg;
  reg  [            1:0] p2_way_reg;
  reg                    p2_fill_reg;
  reg                    p2_fill_good_reg;
  reg  [      SET_W-1:0] p2_fill_set_reg;
  reg  [            1:0] p2_fill_way_reg;
  reg  [     FILL_W-1:0] p2_fill_index_reg;
  reg  [     MSHR_W-1:0] p2_close_index_reg;
  reg  [      ERR_W-1:0] p2_fill_err_reg;
  reg  [WAYS*TAG_W-1:0] p2_row_reg;

  reg                    p3_hit_reg;
  reg  [     SLOT_W-1:0] p3_slot_reg;

  // Credits: every lookup in flight may need an entry in the hit queue of
  // its lane and one in the request queue, so both are reserved when it
  // enters. Ready asks for room on both lanes to stay independent of the slot.
  wire [HIT_COUNT_W-1:0] hit_count                                [0:1];
  wire [REQ_COUNT_W-1:0] req_count;
  wire                   p1_lookup = p1_lookup_reg;
  wire                   p2_lookup = p2_lookup_reg;
  wire [            1:0] hit_room;

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_credit
      wire [3:0] reserved = {1'b0, hit_count[lane]} +
          {3'd0, p1_lookup && (p1_slot_reg[1] == lane)} +
          {3'd0, p2_lookup && (p2_slot_reg[1] == lane)} +
          {3'd0, p3_hit_reg && (p3_slot_reg[1] == lane)};
      assign hit_room[lane] = reserved < HIT_LIMIT;
    end
  endgenerate

  wire [3:0] req_reserved = {1'b0, req_count} + {3'd0, p1_lookup} + {3'd0, p2_lookup};
  wire       credit_ok = (&hit_room) && (req_reserved < REQ_LIMIT);

  // Write room: every good fill in the pipeline may still need a place in
  // the write queue. While none is left, neither fills nor lookups enter,
  // so that a cycle without a hit reaches the data stage and a write drains.
  wire [WRITE_COUNT_W-1:0] write_count;
  wire [WRITE_COUNT_W:0] write_claims = {1'b0, write_count} +
      {{WRITE_COUNT_W{1'b0}}, p1_fill_reg && p1_fill_good_reg} +
      {{WRITE_COUNT_W{1'b0}}, p2_fill_reg && p2_fill_good_reg};
  localparam [WRITE_COUNT_W:0] WRITE_LIMIT = WRITES;
  wire write_room = write_claims < WRITE_LIMIT;

  // Input register. A lookup waits here for a credit or write room, with its
  // port already folded for the release.
  reg                  in_valid_reg;
  reg [     KEY_W-1:0] in_key_reg;
  reg [    SLOT_W-1:0] in_slot_reg;
  reg [           1:0] in_port_reg;

  // Tag stage: a waiting fill and the held lookup enter together
  assign p0_fill = inject_valid && write_room;
  wire p0_lookup = in_valid_reg && credit_ok && write_room;

  assign s_lk_ready = !in_valid_reg || p0_lookup;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else if (s_lk_ready) begin
      in_valid_reg <= s_lk_valid;
    end
  end

  always @(posedge clk) begin
    if (s_lk_valid && s_lk_ready) begin
      in_key_reg  <= s_lk_line[`KN_LINE_W-1:1];
      in_slot_reg <= s_lk_slot;
      in_port_reg <= `KN_PORT_FOLD(s_lk_line);
    end
  end

  wire [SET_W-1:0] p0_set = in_key_reg[SET_W-1:0];
  wire [TAG_W-1:0] p0_tag = in_key_reg[KEY_W-1:SET_W];
  wire [SET_W-1:0] fill_set = inject_key[SET_W-1:0];
  wire [TAG_W-1:0] fill_tag = inject_key[KEY_W-1:SET_W];
  wire             p0_fill_good = p0_fill && inject_good;

  // Valid bits and victim pointers in flops
  reg  [ WAYS-1:0] way_valid_reg                                             [0:SETS-1];
  reg  [      1:0] victim_next_reg                                           [0:SETS-1];
  wire [ WAYS-1:0] p0_ways_valid = way_valid_reg[p0_set];
  wire [ WAYS-1:0] fill_ways_valid = way_valid_reg[fill_set];

  // Victim: the lowest invalid way, else the set's round-robin pointer
  reg  [      1:0] p0_victim;
  always @* begin
    p0_victim = victim_next_reg[fill_set];
    for (i = WAYS - 1; i >= 0; i = i - 1) begin
      if (!fill_ways_valid[i]) p0_victim = i[1:0];
    end
  end
  wire p0_all_valid = &fill_ways_valid;

  always @(posedge clk) begin
    if (!rst_n || invalidate) begin
      for (i = 0; i < SETS; i = i + 1) way_valid_reg[i] <= {WAYS{1'b0}};
    end else if (p0_fill_good) begin
      way_valid_reg[fill_set][p0_victim] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < SETS; i = i + 1) victim_next_reg[i] <= 2'd0;
    end else if (p0_fill_good && p0_all_valid) begin
      victim_next_reg[fill_set] <= victim_next_reg[fill_set] + 2'd1;
    end
  end

  // Tag file: one row holds the four ways of a set. The macros have no write
  // mask, so a fill reads its row at the tag stage and writes it back with
  // its way replaced one stage later. The lookup and the fill of a slot read
  // two copies of the file, which every fill writes. An operation right
  // behind a fill read its row before that write, so the compare stage takes
  // the row from the fill one stage ahead when the sets match.
  wire [WAYS*TAG_W-1:0] lookup_rdata;
  wire [WAYS*TAG_W-1:0] fill_rdata;
  wire [WAYS*TAG_W-1:0] lookup_row;
  wire [WAYS*TAG_W-1:0] fill_row;
  reg  [WAYS*TAG_W-1:0] fill_row_new;
  wire                  tag_write = p1_fill_reg && p1_fill_good_reg;
  wire                  ahead_good = p2_fill_reg && p2_fill_good_reg;

  kn_ram_1r1w #(
      .WIDTH(WAYS * TAG_W),
      .DEPTH(SETS)
  ) tags (
      .clk  (clk),
      .wen  (tag_write),
      .waddr(p1_fill_set_reg),
      .wdata(fill_row_new),
      .ren  (p0_lookup),
      .raddr(p0_set),
      .rdata(lookup_rdata)
  );

  kn_ram_1r1w #(
      .WIDTH(WAYS * TAG_W),
      .DEPTH(SETS)
  ) fill_tags (
      .clk  (clk),
      .wen  (tag_write),
      .waddr(p1_fill_set_reg),
      .wdata(fill_row_new),
      .ren  (p0_fill),
      .raddr(fill_set),
      .rdata(fill_rdata)
  );

  assign lookup_row = (ahead_good && (p2_fill_set_reg == p1_set_reg)) ? p2_row_reg : lookup_rdata;
  assign fill_row = (ahead_good && (p2_fill_set_reg == p1_fill_set_reg)) ? p2_row_reg : fill_rdata;

  always @* begin
    fill_row_new = fill_row;
    fill_row_new[p1_way_reg*TAG_W+:TAG_W] = p1_fill_tag_reg;
  end

  // A lookup that shares its slot with a good fill of its set sees the
  // fill's tag in the victim way, which the compare stage takes from the
  // tag stage's own compare
  wire p0_same_set = p0_fill_good && (fill_set == p0_set);

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_lookup_reg <= 1'b0;
      p1_fill_reg   <= 1'b0;
    end else begin
      p1_lookup_reg <= p0_lookup;
      p1_fill_reg   <= p0_fill;
    end
    p1_set_reg         <= p0_set;
    p1_tag_reg         <= p0_tag;
    p1_slot_reg        <= in_slot_reg;
    p1_port_reg        <= in_port_reg;
    // A lookup in the cycle of an invalidate already sees the cache empty
    p1_ways_valid_reg  <= invalidate ? {WAYS{1'b0}} : p0_ways_valid;
    p1_fill_good_reg   <= p0_fill_good;
    p1_fill_set_reg    <= fill_set;
    p1_fill_tag_reg    <= fill_tag;
    p1_fill_index_reg  <= inject_index;
    p1_close_index_reg <= fill_mshr_reg[inject_index];
    p1_way_reg         <= p0_victim;
    p1_same_set_reg    <= p0_fill && p0_same_set && !invalidate;
    p1_same_tag_reg    <= fill_tag == p0_tag;
  end

  // Compare stage
  reg [WAYS-1:0] p1_hit_ways;
  reg [     1:0] p1_hit_way;
  always @* begin
    p1_hit_way = 2'd0;
    for (i = 0; i < WAYS; i = i + 1) begin
      if (p1_same_set_reg && (p1_way_reg == i[1:0]))
        p1_hit_ways[i] = p1_same_tag_reg;
      else
        p1_hit_ways[i] = p1_ways_valid_reg[i] && (lookup_row[i*TAG_W+:TAG_W] == p1_tag_reg);
      if (p1_hit_ways[i]) p1_hit_way = i[1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      p2_lookup_reg <= 1'b0;
      p2_fill_reg   <= 1'b0;
    end else begin
      p2_lookup_reg <= p1_lookup_reg;
      p2_fill_reg   <= p1_fill_reg;
    end
    p2_hit_reg         <= |p1_hit_ways;
    p2_set_reg         <= p1_set_reg;
    p2_tag_reg         <= p1_tag_reg;
    p2_slot_reg        <= p1_slot_reg;
    p2_port_reg        <= p1_port_reg;
    p2_way_reg         <= p1_hit_way;
    p2_fill_good_reg   <= p1_fill_good_reg;
    p2_fill_set_reg    <= p1_fill_set_reg;
    p2_fill_way_reg    <= p1_way_reg;
    p2_fill_index_reg  <= p1_fill_index_reg;
    p2_close_index_reg <= p1_close_index_reg;
    p2_fill_err_reg    <= fill_err_reg[p1_fill_index_reg];
    p2_row_reg         <= fill_row_new;
  end

  // Data stage: the one data port reads for a hit and writes a fill's line,
  // now or from the write queue
  wire              p2_read = p2_lookup && p2_hit_reg;
  wire              p2_miss = p2_lookup && !p2_hit_reg;
  wire              p2_close = p2_fill_reg;
  wire              p2_fill_write = p2_close && p2_fill_good_reg;
  wire              p2_write;
  wire [FILL_W-1:0] write_index;
  wire [FILL_W-1:0] forward_index;
  wire [DATA_W-1:0] data_rdata;

  kn_ocache_data #(
      .SET_W (SET_W),
      .DEPTH (SETS * WAYS),
      .FILL_W(FILL_W),
      .DATA_W(DATA_W),
      .WRITES(WRITES)
  ) data_array (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_valid   (p2_read),
      .read_set     (p2_set_reg),
      .read_way     (p2_way_reg),
      .fill_valid   (p2_fill_write),
      .fill_set     (p2_fill_set_reg),
      .fill_way     (p2_fill_way_reg),
      .fill_index   (p2_fill_index_reg),
      .write_valid  (p2_write),
      .write_index  (write_index),
      .write_data   (fill_data_reg[write_index]),
      .write_count  (write_count),
      .forward_index(forward_index),
      .forward_data (fill_data_reg[forward_index]),
      .read_data    (data_rdata)
  );

  // Misses
  wire [KEY_W-1:0] p1_key = {p1_tag_reg, p1_set_reg};
  wire [KEY_W-1:0] p2_key = {p2_tag_reg, p2_set_reg};
  wire p2_walk = p2_slot_reg[SLOT_W-1];
  wire p2_merge;
  wire p2_allocate;
  wire p2_direct;
  wire [MSHR_W-1:0] free_index;
  wire [SLOT_W-1:0] match_head;
  wire [SLOT_W-1:0] close_head;
  wire [SLOT_W-1:0] close_tail;

  kn_ocache_mshr #(
      .BANK_MSHRS(BANK_MSHRS),
      .KEY_W     (KEY_W),
      .SLOT_W    (SLOT_W),
      .RESERVE   (RESERVE),
      .MSHR_W    (MSHR_W),
      .FREE_W    (FREE_W)
  ) mshrs (
      .clk           (clk),
      .rst_n         (rst_n),
      .fill_mshr     (fill_mshr),
      .fill_key      (fill_key),
      .p1_key        (p1_key),
      .p1_close      (p1_fill_reg),
      .p1_close_index(p1_close_index_reg),
      .p2_miss       (p2_miss),
      .p2_walk       (p2_walk),
      .p2_key        (p2_key),
      .p2_slot       (p2_slot_reg),
      .p2_close      (p2_close),
      .p2_close_index(p2_close_index_reg),
      .p2_merge      (p2_merge),
      .p2_allocate   (p2_allocate),
      .p2_direct     (p2_direct),
      .free_index    (free_index),
      .match_head    (match_head),
      .close_head    (close_head),
      .close_tail    (close_tail),
      .free_count    (free_count),
      .valid         (mshr_valid),
      .keys          (mshr_keys),
      .match         (mshr_match)
  );

  // Line reads: a new MSHR or a direct read for the slot
  wire [MSHR_W:0] mshr_number = {free_index, BANK_BIT};
  wire [INDEX_W-1:0] request_index = p2_direct ?
      {{(INDEX_W - SLOT_W) {1'b0}}, p2_slot_reg} :
      {{(INDEX_W - MSHR_W - 1) {1'b0}}, mshr_number};
  wire [`KN_LINE_W-1:0] request_line = {p2_key, BANK_BIT};
  wire [`KN_MTAG_W-1:0] request_tag = {p2_direct ? `KN_MTAG_DIRECT : `KN_MTAG_MSHR, request_index};
  wire req_push = p2_allocate || p2_direct;
  wire req_ready;

  // A lookup that leaves without a line read gives its place back
  reg rel_valid_reg;
  reg [1:0] rel_port_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rel_valid_reg <= 1'b0;
    end else begin
      rel_valid_reg <= p2_lookup && !req_push;
    end
    rel_port_reg <= p2_port_reg;
  end

  assign rel_valid = rel_valid_reg;
  assign rel_port  = rel_port_reg;

  kn_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(REQ_DEPTH)
  ) request_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(req_push),
      .s_ready(req_ready),
      .s_data ({request_line, request_tag}),
      .m_valid(m_req_valid),
      .m_ready(m_req_ready),
      .m_data ({m_req_line, m_req_tag}),
      .count  (req_count)
  );

  // Closed chains wait here for the walker
  wire [CHAIN_W-1:0] chain_in = {close_head, close_tail, p2_fill_index_reg, p2_fill_err_reg};
  wire chain_valid;
  wire chain_ready;
  wire [3:0] chain_count;
  wire chain_pop;
  wire chain_take = chain_valid && chain_pop;
  wire [SLOT_W-1:0] chain_head;
  wire [SLOT_W-1:0] chain_tail;
  wire [FILL_W-1:0] chain_fill_index;
  wire [ERR_W-1:0] chain_err;

  kn_fifo #(
      .WIDTH(CHAIN_W),
      .DEPTH(FILLS)
  ) chain_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(p2_close),
      .s_ready(chain_ready),
      .s_data (chain_in),
      .m_valid(chain_valid),
      .m_ready(chain_take),
      .m_data ({chain_head, chain_tail, chain_fill_index, chain_err}),
      .count  (chain_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      p3_hit_reg <= 1'b0;
    end else begin
      p3_hit_reg <= p2_read;
    end
    p3_slot_reg <= p2_slot_reg;
  end

  // Hit queues, one per lane, so that a hit waiting for a busy lane does not
  // hold back one for the other lane
  wire [1:0] hit_push;
  wire [1:0] hit_ready;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_hit
      assign hit_push[lane] = p3_hit_reg && (p3_slot_reg[1] == lane);

      kn_fifo #(
          .WIDTH(HIT_W),
          .DEPTH(HIT_DEPTH)
      ) hit_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(hit_push[lane]),
          .s_ready(hit_ready[lane]),
          .s_data ({p3_slot_reg, data_rdata}),
          .m_valid(m_hit_valid[lane]),
          .m_ready(m_hit_ready[lane]),
          .m_data ({m_hit_slot[lane*SLOT_W+:SLOT_W], m_hit_data[lane*DATA_W+:DATA_W]}),
          .count  (hit_count[lane])
      );
    end
  endgenerate

  // Target chains
  wire [FILL_W-1:0] target_fill_index;
  wire              target_last;

  kn_ocache_chain #(
      .SLOT_W(SLOT_W),
      .FILL_W(FILL_W),
      .ERR_W (ERR_W)
  ) chains (
      .clk                (clk),
      .rst_n              (rst_n),
      .link_valid         (p2_merge),
      .link_slot          (p2_slot_reg),
      .link_next          (match_head),
      .s_chain_valid      (chain_valid),
      .s_chain_ready      (chain_pop),
      .s_chain_head       (chain_head),
      .s_chain_tail       (chain_tail),
      .s_chain_fill_index (chain_fill_index),
      .s_chain_err        (chain_err),
      .m_target_valid     (m_target_valid),
      .m_target_ready     (m_target_ready),
      .m_target_slot      (m_target_slot),
      .m_target_fill_index(target_fill_index),
      .m_target_err       (m_target_err),
      .m_target_last      (target_last)
  );

  assign m_target_data = fill_data_reg[target_fill_index];
  wire walk_done = m_target_valid && m_target_ready && target_last;

  // A buffer entry is free once its line is written, or needs no write, and
  // its last target has left, in either order
  reg [FILLS-1:0] written_now;
  reg [FILLS-1:0] answered_now;

  always @* begin
    for (i = 0; i < FILLS; i = i + 1) begin
      written_now[i] = fill_written_reg[i] || (p2_write && (write_index == i[FILL_W-1:0])) ||
          (p2_close && !p2_fill_good_reg && (p2_fill_index_reg == i[FILL_W-1:0]));
      answered_now[i] = fill_answered_reg[i] ||
          (walk_done && (target_fill_index == i[FILL_W-1:0]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_used_reg <= {FILLS{1'b0}};
    end else begin
      for (i = 0; i < FILLS; i = i + 1) begin
        if (fill_accept && (fill_free_index == i[FILL_W-1:0])) fill_used_reg[i] <= 1'b1;
        else if (written_now[i] && answered_now[i]) fill_used_reg[i] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < FILLS; i = i + 1) begin
      if (fill_accept && (fill_free_index == i[FILL_W-1:0])) begin
        fill_written_reg[i]  <= 1'b0;
        fill_answered_reg[i] <= 1'b0;
      end else begin
        fill_written_reg[i]  <= written_now[i];
        fill_answered_reg[i] <= answered_now[i];
      end
    end
  end

  // Queue readies are covered by the credits, and the MSHR view serves the
  // checker
  wire unused = &{1'b0, inject_ready, inject_count, req_ready, chain_ready, chain_count, hit_ready,
      s_fill_mshr, mshr_keys, mshr_match, free_count};

  assign event_hit = p3_hit_reg;

  // Registered busy
  reg busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else
      busy_reg <= in_valid_reg || p1_lookup_reg || p1_fill_reg || p2_lookup_reg || p2_fill_reg ||
          p3_hit_reg || (|mshr_valid) ||
          (|fill_used_reg) || (|m_hit_valid) || rel_valid_reg ||
          (req_count != {REQ_COUNT_W{1'b0}});
  end

  assign busy = busy_reg;

endmodule

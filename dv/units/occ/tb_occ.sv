// Occurrence unit test: synthetic buckets, a behavioural cache and a reference occ
`include "kn_defs.vh"

`ifndef OCC_CONTEXTS
`define OCC_CONTEXTS 512
`endif

`ifndef OCC_RANDOM_JOBS
`define OCC_RANDOM_JOBS 12000
`endif

`ifndef OCC_SAME_PORT
`define OCC_SAME_PORT 0
`endif
`ifndef OCC_LF_RATE
`define OCC_LF_RATE 0
`endif
`ifndef OCC_LAST_PLACES
`define OCC_LAST_PLACES 0
`endif
`ifndef OCC_PORTS_RANDOM
`define OCC_PORTS_RANDOM 0
`endif
`ifndef OCC_STEPS_SLOW
`define OCC_STEPS_SLOW 0
`endif

module tb_occ;

  localparam CONTEXTS = `OCC_CONTEXTS;
  localparam ID_W = $clog2(CONTEXTS);
  localparam SLOT_W = ID_W + 2;
  localparam LINE_W = `KN_LINE_W;
  localparam KEYS = 2 * CONTEXTS;
  localparam longint ROW_MASK = (64'd1 << 40) - 1;
  localparam longint LINE_MASK = (64'd1 << LINE_W) - 1;
  localparam longint WATCHDOG_CYCLES = 20000;
  // Depth of a port queue, its places that picks may take, and the count up
  // to which the request path keeps a port open: the picks of two cycles,
  // KN_PICK_PLACES each, still fit below the last place
  localparam int QUEUE_DEPTH = 20;
  localparam int PICK_LIMIT = QUEUE_DEPTH - 1;
  localparam int OPEN_LIMIT = PICK_LIMIT - 2 * `KN_PICK_PLACES;

  logic clk = 1'b0;
  always #1 clk = !clk;

  // DUT
  logic                        rst_n = 1'b0;
  logic [  `KN_MEM_ADDR_W-1:0] cfg_bucket_base;
  logic [       `KN_ROW_W-1:0] cfg_primary;
  logic [     4*`KN_ROW_W-1:0] cfg_c_count;
  logic [       `KN_ROW_W-1:0] cfg_text_len;
  logic                        s_step_valid = 1'b0;
  wire                         s_step_ready;
  logic [            ID_W-1:0] s_step_ctx;
  logic                        s_step_dir;
  logic [       `KN_SYM_W-1:0] s_step_sym;
  logic [       `KN_IVL_W-1:0] s_step_ivl;
  logic [                 1:0] s_lf_valid = 2'b00;
  wire  [                 1:0] s_lf_ready;
  logic [          2*ID_W-1:0] s_lf_walk;
  logic [     2*`KN_ROW_W-1:0] s_lf_row;
  wire  [                 1:0] m_lk_valid;
  logic [                 1:0] m_lk_ready = 2'b00;
  logic [                 3:0] port_open = '0;
  wire  [`KN_PICK_PLACES_W*4-1:0] rsv_count;
  wire  [                 3:0] picks_waiting;
  wire  [                 1:0] lk_accept;
  wire  [        2*LINE_W-1:0] m_lk_line;
  wire  [        2*SLOT_W-1:0] m_lk_slot;
  logic [                 1:0] s_rsp_valid = 2'b00;
  logic [        2*SLOT_W-1:0] s_rsp_slot;
  logic [2*`KN_MEM_DATA_W-1:0] s_rsp_data;
  logic [    2*`KN_MERR_W-1:0] s_rsp_err;
  wire  [                 1:0] m_res_valid;
  wire  [          2*ID_W-1:0] m_res_ctx;
  wire  [     2*`KN_IVL_W-1:0] m_res_ivl;
  wire  [  2*`KN_STATUS_W-1:0] m_res_status;
  wire  [                 1:0] m_lf_valid;
  wire  [          2*ID_W-1:0] m_lf_walk;
  wire  [     2*`KN_ROW_W-1:0] m_lf_row;
  wire  [  2*`KN_STATUS_W-1:0] m_lf_status;
  wire                         busy;

  kn_occ #(
      .CONTEXTS(CONTEXTS)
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
      .port_open      (port_open),
      .rsv_count      (rsv_count),
      .picks_waiting  (picks_waiting),
      .m_lk_valid     (m_lk_valid),
      .m_lk_ready     (lk_accept),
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

  int errors = 0;
  longint cycle = 0;

  // Counters for the report
  int count_two = 0;
  int count_same_bank = 0;
  int count_back_to_back = 0;
  int count_far_apart = 0;
  int count_cross_32 = 0;
  int count_same_cycle_lanes = 0;
  int count_errors = 0;
  int count_lf = 0;
  int count_low_none = 0;
  int count_both_taken = 0;
  int count_both_banks = 0;
  int count_mixed_banks = 0;
  int count_contended = 0;
  int count_lf_both_taken = 0;
  int count_lf_same_bucket = 0;
  int count_lf_paired = 0;
  int count_lf_pair_refused = 0;
  int count_lf_pair_errors = 0;
  int count_lf_full[2] = '{0, 0};
  int count_lf_both_banks = 0;
  longint lf_taken_total = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // Synthetic index
  typedef struct {
    longint first;
    int buckets;
    longint base[4];
  } region_t;

  region_t regions[$];
  bit [511:0] bucket_lines[longint];
  longint c_count[4];
  longint primary;
  longint text_len;
  longint base_line;

  function automatic longint region_rows_end(input int index);
    longint last = (regions[index].first + regions[index].buckets) * 128 - 1;
    return (last > text_len) ? text_len : last;
  endfunction

  // Counts are cumulative inside a region and leave out PRIMARY and rows past n
  function automatic void build_index();
    bucket_lines.delete();
    foreach (regions[index]) begin
      longint running[4];
      for (int a = 0; a < 4; a++) running[a] = regions[index].base[a];
      for (int b = 0; b < regions[index].buckets; b++) begin
        longint bucket = regions[index].first + b;
        bit [511:0] line = '0;
        int mode = $urandom_range(9);
        int single = $urandom_range(3);
        for (int a = 0; a < 4; a++) line[40*a+:40] = running[a] & ROW_MASK;
        for (int j = 0; j < 128; j++) begin
          longint row = bucket * 128 + j;
          int code;
          if (mode == 0) code = single;
          else if (mode == 1) code = ($urandom_range(7) == 0) ? $urandom_range(3) : single;
          else code = $urandom_range(3);
          if (row == primary || row > text_len) code = 0;
          line[160+2*j+:2] = code[1:0];
          if (row != primary && row <= text_len) running[code]++;
        end
        bucket_lines[bucket] = line;
      end
    end
  endfunction

  function automatic int symbol_at(input longint row);
    bit [511:0] line = bucket_lines[row>>7];
    return line[160+2*(row&127)+:2];
  endfunction

  // Reference occ, straight from the definition
  function automatic longint occ(input int c, input longint i);
    longint bucket;
    longint count;
    bit [511:0] line;
    if (i < 0) return 0;
    bucket = i >> 7;
    if (!bucket_lines.exists(bucket)) begin
      fail($sformatf("reference reads bucket %0d outside the synthetic index", bucket));
      return 0;
    end
    line  = bucket_lines[bucket];
    count = line[40*c+:40];
    for (int j = 0; j <= (i & 127); j++) if (line[160+2*j+:2] == c) count++;
    if (c == 0 && primary >= bucket * 128 && primary <= i) count--;
    return count & ROW_MASK;
  endfunction

  function automatic void extend(input longint k, input longint l, input longint s, input int c,
                                 input bit dir, output longint new_k, output longint new_l,
                                 output longint new_s);
    longint tk[4];
    longint tl[4];
    longint size[4];
    longint x;
    longint other;
    longint opposite;
    int symbol;
    x = dir ? l : k;
    other = dir ? k : l;
    symbol = dir ? 3 - c : c;
    for (int a = 0; a < 4; a++) begin
      tk[a]   = occ(a, x - 1);
      tl[a]   = occ(a, x + s - 1);
      size[a] = (tl[a] - tk[a]) & ROW_MASK;
      if ((tk[a] >> 32) != (tl[a] >> 32)) count_cross_32++;
    end
    opposite = other + ((x <= primary && primary <= x + s - 1) ? 1 : 0);
    for (int a = symbol + 1; a < 4; a++) opposite += size[a];
    opposite &= ROW_MASK;
    new_s = size[symbol];
    if (dir) begin
      new_k = opposite;
      new_l = (c_count[symbol] + 1 + tk[symbol]) & ROW_MASK;
    end else begin
      new_k = (c_count[symbol] + 1 + tk[symbol]) & ROW_MASK;
      new_l = opposite;
    end
  endfunction

  function automatic longint line_of(input longint row);
    return (base_line + (row >> 7)) & LINE_MASK;
  endfunction

  // Jobs and requester records, keyed by walk * CONTEXTS + id
  typedef struct {
    bit lf;
    bit dir;
    int sym;
    longint k;
    longint l;
    longint s;
    longint row;
    int force_err[2];
    int pattern;
  } job_t;

  typedef struct {
    bit open;
    job_t job;
    bit two;
    longint line[2];
    bit need[2];
    bit waiting[2];
    int err_flags;
    longint exp_k;
    longint exp_l;
    longint exp_s;
    longint exp_row;
    longint first_cycle;
    // LF only: lane, take cycle, same-cycle partner in one bucket, and the
    // flags of the partner lookup that may have carried this step
    int lane;
    longint take_cycle;
    int partner;
    bit carried;
    int carried_flags;
    int credit;
    longint lookup_cycle;
  } record_t;

  job_t step_jobs[$];
  job_t lf_jobs[$];
  job_t lf_pair_jobs[$];
  record_t records[KEYS];
  int free_steps[$];
  int free_walks[2][$];
  int open_count = 0;
  int completed = 0;
  longint last_progress = 0;

  // Knobs
  int err_percent = 0;
  int ready_percent = 90;
  int gap_percent = 10;
  int chase_percent = 30;
  int lf_percent = 15;
  int pair_percent = 20;
  bit quick_responses = 1'b0;
  bit slow_responses = 1'b0;

  // Credit model: requests taken whose lookups are not all taken by the
  // cache, by kind.
  // An LF step paired with the other lane's step in one bucket gives its
  // credit back when the other step's lookup is sent, and the testbench
  // learns that it was paired only from its answer, so each LF lane keeps a
  // lower and an upper bound.
  localparam int CREDIT_NONE = 0;
  localparam int CREDIT_HELD = 1;
  localparam int CREDIT_MAYBE = 2;
  int pending[2] = '{0, 0};
  int lf_low[2] = '{0, 0};
  int lf_high[2] = '{0, 0};
  bit credit_known = 1'b0;

  function automatic void open_record(input int key, input job_t job);
    record_t record;
    longint  x;
    longint  low;
    longint  high;
    record.open = 1'b1;
    record.job = job;
    record.err_flags = 0;
    record.waiting = '{0, 0};
    record.first_cycle = -1;
    record.lane = key % 2;
    record.take_cycle = -1;
    record.partner = -1;
    record.carried = 1'b0;
    record.carried_flags = 0;
    record.credit = CREDIT_NONE;
    if (job.lf) begin
      record.two = 1'b0;
      record.line[1] = line_of(job.row);
      record.need = '{0, 1};
      record.exp_row = (c_count[symbol_at(job.row)] + occ(symbol_at(job.row), job.row)) & ROW_MASK;
      count_lf++;
    end else begin
      x = job.dir ? job.l : job.k;
      low = x - 1;
      high = x + job.s - 1;
      record.two = (low >= 0) && ((low >> 7) != (high >> 7));
      record.line[0] = record.two ? line_of(low) : 0;
      // With x = 0 and s = 0 both rows are -1, and the unit reads bucket 0
      record.line[1] = (high < 0) ? line_of(0) : line_of(high);
      record.need = '{record.two, 1};
      extend(job.k, job.l, job.s, job.sym, job.dir, record.exp_k, record.exp_l, record.exp_s);
      if (record.two) count_two++;
      if (record.two && record.line[0][0] == record.line[1][0]) count_same_bank++;
      if (low < 0) count_low_none++;
    end
    last_opened = key;
    records[key] = record;
    open_count++;
  endfunction

  // LF credits: held from the take until the lookup is sent
  function automatic void lf_credit_release(input int key, input bit low_only);
    int lane = records[key].lane;
    if (records[key].credit == CREDIT_HELD) begin
      lf_low[lane]--;
      if (!low_only) lf_high[lane]--;
      records[key].credit = low_only ? CREDIT_MAYBE : CREDIT_NONE;
    end else if (records[key].credit == CREDIT_MAYBE && !low_only) begin
      lf_high[lane]--;
      records[key].credit = CREDIT_NONE;
    end
  endfunction

  // A step that its partner's lookup may have carried, looked up itself, was
  // not paired: the crossing queue had no place for it.
  function automatic void lf_lookup_sent(input int key);
    if (records[key].credit == CREDIT_MAYBE) count_lf_pair_refused++;
    lf_credit_release(key, 1'b0);
  endfunction

  // The lookup of key may carry its same-cycle partner
  function automatic void mark_carried(input int key);
    int partner = records[key].partner;
    if (partner < 0 || !records[partner].open || records[partner].partner != key) return;
    if (!records[partner].need[1]) return;
    records[partner].carried_flags = records[key].err_flags;
    records[partner].line[1] = records[key].line[1];
    lf_credit_release(partner, 1'b1);
  endfunction

  // Port of a line, as the cluster folds it
  function automatic int port_of(input longint line);
    int port = 0;
    for (int i = 0; i < LINE_W; i += 2) port ^= int'((line >> i) & 3);
    return port;
  endfunction

  // A bank takes a lookup whenever it is ready, because its place is reserved
  assign lk_accept = m_lk_ready;

  // Port queues, counted as kn_cluster_req counts them: places reserved by
  // picks, held by lookups in the cache and by reads in the queue. A held
  // port frees no place. Side reads (12-mer and sample) enter one a cycle
  // while the count, with the picks reported this cycle, leaves a place.
  typedef struct {
    int port;
    longint due;
  } place_t;

  int used[4] = '{0, 0, 0, 0};
  int unsent[4] = '{0, 0, 0, 0};
  int seen_used[4] = '{0, 0, 0, 0};
  int seen_rsv[4] = '{0, 0, 0, 0};
  bit seen_open[4] = '{0, 0, 0, 0};
  place_t places[$];
  longint hold_until[4] = '{0, 0, 0, 0};
  bit hold[4] = '{0, 0, 0, 0};
  bit side_fill[4] = '{0, 0, 0, 0};
  int side_percent = 0;
  int room_percent = 0;
  int count_past_full = 0;
  int count_side = 0;
  int count_last_place = 0;
  int last_opened = 0;

  // The slow port takes a read every slow_period cycles, and side reads
  // always wait for it. They share it by the request path's rule: picks
  // waiting are held until the port opens, picks earn their places as credit
  // up to 2 x KN_PICK_PLACES, each side read spends one, and while picks
  // wait with no credit left a side read enters only where the port stays
  // open after it. While lookups wait for the closed port it must open
  // within PICK_WAIT_READS of its reads.
  localparam int CREDIT_MAX = 2 * `KN_PICK_PLACES;
  localparam int PICK_WAIT_READS = 4 * `KN_PICK_PLACES + 3;
  int slow_port = -1;
  int slow_period = 4;
  bit slow_side = 1'b0;
  bit share_wait = 1'b0;
  bit share_gate = 1'b0;
  int share_credit = 0;
  int slow_reads = 0;
  int slow_wait_reads = 0;
  int slow_wait_most = 0;
  int slow_gated = 0;

  function automatic bit slow_lookup_waits();
    for (int key = 0; key < KEYS; key++) begin
      if (records[key].open) begin
        for (int half = 0; half < 2; half++) begin
          if (records[key].need[half] && port_of(records[key].line[half]) == slow_port) return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic void share_update(input int picked, input int side, input int freed);
    int full = share_credit + (slow_side ? picked : 0);
    bit wait_next = !port_open[slow_port] && (share_wait || picks_waiting[slow_port]);
    if (full > CREDIT_MAX) full = CREDIT_MAX;
    share_credit = (side != 0 && full != 0) ? full - 1 : full;
    share_wait   = wait_next;
    share_gate   = wait_next && share_credit == 0;
    if (share_gate) slow_gated++;
    slow_reads += freed;
    if (!port_open[slow_port] && slow_lookup_waits()) begin
      slow_wait_reads += freed;
      if (slow_wait_reads > slow_wait_most) slow_wait_most = slow_wait_reads;
      if (freed != 0 && slow_wait_reads == PICK_WAIT_READS + 1)
        fail($sformatf("slow port %0d stays closed after %0d of its reads while lookups wait",
                       slow_port, slow_wait_reads));
    end else slow_wait_reads = 0;
  endfunction

  function automatic bit port_held_now(input int port);
    return hold[port] || cycle < hold_until[port];
  endfunction

  // Picks reported at this edge, before the lookups taken at it. They were
  // made in the cycle before, only on a port open then.
  function automatic void ports_picks();
    for (int port = 0; port < 4; port++) begin
      int picked = rsv_count[`KN_PICK_PLACES_W*port+:`KN_PICK_PLACES_W];
      if (picked != 0 && !seen_open[port])
        fail($sformatf("port %0d: %0d places taken while it was closed", port, picked));
      if (picked != 0 && seen_used[port] + seen_rsv[port] + picked > PICK_LIMIT) begin
        fail($sformatf("port %0d: %0d picks on %0d places held and %0d reserved, limit %0d", port,
                       picked, seen_used[port], seen_rsv[port], PICK_LIMIT));
      end
      if (picked != 0 && seen_used[port] + seen_rsv[port] + picked > OPEN_LIMIT)
        count_last_place++;
      unsent[port] += picked;
    end
  endfunction

  // Frees, side reads and the count the unit sees next cycle
  function automatic void ports_update();
    int freed[4] = '{0, 0, 0, 0};
    for (int index = places.size() - 1; index >= 0; index--) begin
      int port = places[index].port;
      int limit = (port != slow_port) ? 2 : (cycle % slow_period == 0) ? 1 : 0;
      if (places[index].due <= cycle && !port_held_now(port) && freed[port] < limit) begin
        freed[port]++;
        places.delete(index);
      end
    end
    for (int port = 0; port < 4; port++) begin
      int picked = rsv_count[`KN_PICK_PLACES_W*port+:`KN_PICK_PLACES_W];
      int side = 0;
      if (port == slow_port) begin
        if (slow_side && (port_open[port] || used[port] + picked <= PICK_LIMIT) &&
            (!share_gate || used[port] + picked + 1 <= OPEN_LIMIT)) begin
          side = 1;
          count_side++;
          places.push_back('{port, cycle + $urandom_range(1, 30)});
        end
        share_update(picked, side, freed[port]);
      end else if ((side_fill[port] && port_held_now(port)) ||
          (side_percent > 0 && $urandom_range(99) < side_percent)) begin
        if (port_open[port] || used[port] + seen_rsv_now(port) <= PICK_LIMIT) begin
          side = 1;
          count_side++;
          places.push_back('{port, cycle + $urandom_range(1, 30)});
        end
      end
      seen_used[port] = used[port];
      seen_rsv[port] = picked;
      seen_open[port] = port_open[port];
      used[port] = used[port] + picked + side - freed[port];
      if (used[port] > QUEUE_DEPTH) fail($sformatf("port %0d queue holds %0d places", port, used[port]));
      if (used[port] < 0) fail($sformatf("port %0d gave back more places than it held", port));
      port_open[port] <= used[port] <= OPEN_LIMIT;
    end
  endfunction

  function automatic int seen_rsv_now(input int port);
    return rsv_count[`KN_PICK_PLACES_W*port+:`KN_PICK_PLACES_W];
  endfunction

  function automatic void ports_clear();
    places.delete();
    used = '{0, 0, 0, 0};
    unsent = '{0, 0, 0, 0};
    seen_used = '{0, 0, 0, 0};
    seen_rsv = '{0, 0, 0, 0};
    seen_open = '{0, 0, 0, 0};
    port_open <= 4'b1111;
  endfunction

  // Hold a port: it frees nothing and side reads take its last place
  task automatic hold_port(input int port);
    hold[port] = 1'b1;
    side_fill[port] = 1'b1;
    repeat (QUEUE_DEPTH + 4) @(negedge clk);
  endtask

  task automatic free_port(input int port);
    hold[port] = 1'b0;
    side_fill[port] = 1'b0;
  endtask

  // Behavioural cache: random ready, random delay, reordering per lane
  typedef struct {
    int key;
    bit [SLOT_W-1:0] slot;
    bit [511:0] data;
    bit [1:0] err;
    longint due;
    bit chase;
  } response_t;

  response_t responses[2][$];

  function automatic void take_lookup(input int bank);
    bit [SLOT_W-1:0] slot = m_lk_slot[bank*SLOT_W+:SLOT_W];
    longint line = m_lk_line[bank*LINE_W+:LINE_W];
    int half = slot[0];
    int key = slot[SLOT_W-1] * CONTEXTS + slot[SLOT_W-2:1];
    int lane = slot[1];
    int err;
    int roll;
    response_t response;
    longint bucket = (line - base_line) & LINE_MASK;

    if (!records[key].open || !records[key].need[half]) begin
      fail($sformatf("unexpected lookup slot %0h line %0h", slot, line));
      return;
    end
    if (line != records[key].line[half]) begin
      fail($sformatf(
           "slot %0h half %0d line %0h, expected %0h", slot, half, line, records[key].line[half]));
    end
    if (line[0] != bank) fail($sformatf("line %0h on bank %0d", line, bank));
    records[key].need[half] = 1'b0;
    records[key].waiting[half] = 1'b1;
    records[key].lookup_cycle = cycle;
    if (unsent[port_of(line)] == 0) begin
      fail($sformatf("lookup of line %0h taken with no place reserved on port %0d", line,
                     port_of(line)));
    end else begin
      unsent[port_of(line)]--;
    end
    // A hit gives its place back within a few cycles, and a read leaves the
    // queue when its port takes it
    places.push_back('{port_of(line), cycle + (quick_responses ? $urandom_range(2, 5) :
                                               $urandom_range(1, 40))});
    for (int port = 0; port < 4; port++) begin
      if (port != port_of(line) && seen_used[port] + seen_rsv[port] > OPEN_LIMIT)
        count_past_full++;
    end
    if (room_percent > 0 && $urandom_range(99) < room_percent) begin
      hold_until[port_of(line)] = cycle + $urandom_range(20, 200);
      side_fill[port_of(line)] = 1'b1;
    end
    if (records[key].job.lf) lf_lookup_sent(key);
    else if (!records[key].need[0] && !records[key].need[1]) pending[0]--;

    err = records[key].job.force_err[half];
    if (err < 0) begin
      err = 0;
      if ($urandom_range(99) < err_percent) err = $urandom_range(1, 3);
    end
    response.key  = key;
    response.slot = slot;
    response.err  = `KN_MERR_OK;
    if (bucket_lines.exists(bucket)) response.data = bucket_lines[bucket];
    else begin
      fail($sformatf("lookup of line %0h outside the synthetic index", line));
      response.data = '0;
    end
    case (err)
      1: begin
        response.err = `KN_MERR_SLVERR;
        response.data = {
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom()
        };
        records[key].err_flags |= 1;
      end
      2: begin
        response.err = `KN_MERR_FORMAT;
        records[key].err_flags |= 2;
      end
      3: begin
        response.data[416+$urandom_range(95)] = 1'b1;
        records[key].err_flags |= 2;
      end
      default: ;
    endcase
    if (err != 0) count_errors++;
    if (records[key].job.lf) mark_carried(key);

    roll = $urandom_range(99);
    if (slow_responses) response.due = cycle + $urandom_range(100, 300);
    else if (quick_responses || roll < 55) response.due = cycle + $urandom_range(0, 3);
    else if (roll < 90) response.due = cycle + $urandom_range(4, 40);
    else response.due = cycle + $urandom_range(41, 300);
    response.chase = 1'b0;
    responses[lane].push_back(response);
  endfunction

  // One response a lane a cycle, where a half may pull its sibling right behind it
  function automatic void deliver(input int lane, output bit valid, output response_t picked);
    int ready[$];
    int choice;
    int sibling;
    int pattern;
    valid = 1'b0;
    for (int index = 0; index < responses[lane].size(); index++) begin
      if (responses[lane][index].due <= cycle) begin
        if (responses[lane][index].chase) begin
          ready.delete();
          ready.push_back(index);
          break;
        end
        ready.push_back(index);
      end
    end
    if (ready.size() == 0) return;
    choice = ready[$urandom_range(ready.size()-1)];
    picked = responses[lane][choice];
    responses[lane].delete(choice);
    valid = 1'b1;

    records[picked.key].waiting[picked.slot[0]] = 1'b0;
    if (records[picked.key].two) begin
      if (records[picked.key].first_cycle < 0) records[picked.key].first_cycle = cycle;
      else if (cycle - records[picked.key].first_cycle == 1) count_back_to_back++;
      else if (cycle - records[picked.key].first_cycle >= 100) count_far_apart++;
    end
    pattern = records[picked.key].job.pattern;
    if (pattern == 0) pattern = ($urandom_range(99) < chase_percent) ? 1 : 0;
    sibling = -1;
    for (int index = 0; index < responses[lane].size(); index++) begin
      if (responses[lane][index].key == picked.key) sibling = index;
    end
    if (sibling >= 0) begin
      if (pattern == 1) begin
        responses[lane][sibling].due   = cycle + 1;
        responses[lane][sibling].chase = 1'b1;
      end else if (pattern == 2) begin
        responses[lane][sibling].due = cycle + 150 + $urandom_range(100);
      end
    end
  endfunction

  // Results against the reference
  function automatic int expected_status(input int flags);
    if (flags & 1) return `KN_ST_MEM_ERROR;
    if (flags & 2) return `KN_ST_FORMAT_ERROR;
    return `KN_ST_OK;
  endfunction

  function automatic void check_done(input int key, input int lane, input bit lf);
    record_t record;
    if (!records[key].open || records[key].job.lf != lf) begin
      fail($sformatf("%s result for key %0d that is not open", lf ? "LF" : "step", key));
      return;
    end
    // An LF step with no lookup of its own was carried by its partner's
    if (lf && records[key].need[1]) begin
      if (records[key].credit != CREDIT_MAYBE) begin
        fail($sformatf("LF walk %0d answered with no lookup for it or its partner", key % CONTEXTS));
      end else begin
        lf_credit_release(key, 1'b0);
        records[key].need[1] = 1'b0;
        records[key].err_flags = records[key].carried_flags;
        records[key].carried = 1'b1;
        count_lf_paired++;
        if (records[key].carried_flags != 0) count_lf_pair_errors++;
      end
    end
    record = records[key];
    if (record.need[0] || record.need[1] || record.waiting[0] || record.waiting[1]) begin
      fail($sformatf("key %0d finished with lookups missing or in flight", key));
    end
    if ((key % CONTEXTS) % 2 != lane) fail($sformatf("key %0d finished on lane %0d", key, lane));
    if (lf) begin
      int status = m_lf_status[lane*8+:8];
      longint row = m_lf_row[lane*40+:40];
      if (status != expected_status(record.err_flags)) begin
        fail($sformatf(
             "LF walk %0d status %0h, expected %0h",
             key % CONTEXTS,
             status,
             expected_status(
                 record.err_flags
             )
             ));
      end else if (record.err_flags == 0 && row != record.exp_row) begin
        fail($sformatf(
             "LF walk %0d row %0d: got %0h, expected %0h",
             key % CONTEXTS,
             record.job.row,
             row,
             record.exp_row
             ));
      end
    end else begin
      int status = m_res_status[lane*8+:8];
      bit [119:0] ivl = m_res_ivl[lane*120+:120];
      bit [119:0] expected = {record.exp_s[39:0], record.exp_l[39:0], record.exp_k[39:0]};
      if (record.err_flags != 0) expected = '0;
      if (status != expected_status(record.err_flags) || ivl != expected) begin
        fail($sformatf(
             "ctx %0d dir %0d sym %0d (k %0h, l %0h, s %0h): got %0h (k %0h l %0h s %0h), expected %0h (k %0h l %0h s %0h) flags %0d",
             key,
             record.job.dir,
             record.job.sym,
             record.job.k,
             record.job.l,
             record.job.s,
             status,
             ivl[39:0],
             ivl[79:40],
             ivl[119:80],
             expected_status(
                 record.err_flags
             ),
             expected[39:0],
             expected[79:40],
             expected[119:80],
             record.err_flags
             ));
      end
    end
    records[key].open = 1'b0;
    open_count--;
    completed++;
    last_progress = cycle;
    if (lf) free_walks[(key%CONTEXTS)%2].push_back(key % CONTEXTS);
    else free_steps.push_back(key);
  endfunction

  function automatic int take_free(inout int pool[$]);
    int index = $urandom_range(pool.size() - 1);
    int id = pool[index];
    pool.delete(index);
    return id;
  endfunction

  // Reset control, owned by the cycle loop
  int reset_request = 0;
  int reset_left = 0;
  bit first_cycle_jobs = 1'b0;
  int reset_edges = 0;

  function automatic void drop_all();
    for (int key = 0; key < KEYS; key++) records[key].open = 1'b0;
    open_count = 0;
    responses[0].delete();
    responses[1].delete();
    free_steps.delete();
    free_walks[0].delete();
    free_walks[1].delete();
    pending = '{0, 0};
    lf_low = '{0, 0};
    lf_high = '{0, 0};
    ports_clear();
    for (int id = 0; id < CONTEXTS; id++) begin
      free_steps.push_back(id);
      free_walks[id%2].push_back(id);
    end
  endfunction

  function automatic void start_step();
    job_t job = step_jobs.pop_front();
    int   id = take_free(free_steps);
    open_record(id, job);
    s_step_valid <= 1'b1;
    s_step_ctx   <= id[ID_W-1:0];
    s_step_dir   <= job.dir;
    s_step_sym   <= job.sym[1:0];
    s_step_ivl   <= {job.s[39:0], job.l[39:0], job.k[39:0]};
  endfunction

  function automatic void offer_lf(input int lane, input job_t job);
    int id = take_free(free_walks[lane]);
    open_record(CONTEXTS + id, job);
    s_lf_valid[lane] <= 1'b1;
    s_lf_walk[lane*ID_W+:ID_W] <= id[ID_W-1:0];
    s_lf_row[lane*40+:40] <= job.row[39:0];
  endfunction

  function automatic void start_lf(input int lane);
    offer_lf(lane, lf_jobs.pop_front());
  endfunction

  // Two rows of one bucket, one on each lane in the same cycle
  function automatic void start_lf_pair();
    job_t first = lf_pair_jobs.pop_front();
    job_t second = lf_pair_jobs.pop_front();
    offer_lf(0, first);
    offer_lf(1, second);
  endfunction

  function automatic bit lf_lane_free(input int lane);
    return !(s_lf_valid[lane] && !s_lf_ready[lane]) && free_walks[lane].size() > 0;
  endfunction

  // Cycle loop: sample before the edge, drive with nonblocking assignments
  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (!rst_n) begin
      // The first reset edge has not cleared the registers yet
      if (reset_edges > 0 && (m_lk_valid != 0 || m_res_valid != 0 || m_lf_valid != 0 ||
                              s_step_ready || s_lf_ready != 2'b00 || busy)) begin
        fail("a handshake signal or busy is high in reset");
      end
      reset_edges++;
      credit_known = 1'b0;
      s_rsp_valid <= 2'b00;
      m_lk_ready  <= 2'b00;

      // Offer work through the reset, so it is there in the first cycle after it
      if (first_cycle_jobs) begin
        first_cycle_jobs = 1'b0;
        if (step_jobs.size() > 0) start_step();
        if (lf_pair_jobs.size() > 0) start_lf_pair();
        else if (lf_jobs.size() > 0) start_lf(0);
      end
      if (reset_left > 0) reset_left--;
      if (reset_left == 0 && reset_request == 0) begin
        rst_n <= 1'b1;
        reset_edges   = 0;
        last_progress = cycle;
      end
    end else if (reset_request != 0) begin
      reset_left = reset_request;
      reset_request = 0;
      rst_n <= 1'b0;
      credit_known = 1'b0;
      s_step_valid <= 1'b0;
      s_lf_valid   <= 2'b00;
      s_rsp_valid  <= 2'b00;
      m_lk_ready   <= 2'b00;
      drop_all();
    end else begin
      bit valid;
      response_t picked;

      // Every requester has a place of its own, so both readies stay high
      if (credit_known) begin
        if (s_step_ready !== 1'b1) fail("step ready low out of reset");
        for (int lane = 0; lane < 2; lane++) begin
          if (s_lf_ready[lane] !== 1'b1) begin
            fail($sformatf("LF ready low on lane %0d out of reset", lane));
            count_lf_full[lane]++;
          end
        end
      end

      // Inputs taken at this edge
      if (s_step_valid && s_step_ready) begin
        s_step_valid <= 1'b0;
        pending[0]++;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (s_lf_valid[lane] && s_lf_ready[lane]) begin
          automatic int key = CONTEXTS + s_lf_walk[lane*ID_W+:ID_W];
          s_lf_valid[lane] <= 1'b0;
          lf_low[lane]++;
          lf_high[lane]++;
          records[key].credit = CREDIT_HELD;
          records[key].take_cycle = cycle;
          lf_taken_total++;
        end
      end
      if ((s_lf_valid & s_lf_ready) == 2'b11) begin
        automatic int key0 = CONTEXTS + s_lf_walk[0+:ID_W];
        automatic int key1 = CONTEXTS + s_lf_walk[ID_W+:ID_W];
        count_lf_both_taken++;
        if ((s_lf_row[0+:40] >> 7) == (s_lf_row[40+:40] >> 7)) begin
          records[key0].partner = key1;
          records[key1].partner = key0;
          count_lf_same_bucket++;
        end
      end
      if (s_step_valid && s_step_ready && (s_lf_valid & s_lf_ready) != 2'b00) count_both_taken++;
      if ((m_lk_valid & lk_accept) == 2'b11) begin
        count_both_banks++;
        if (m_lk_slot[SLOT_W-1] != m_lk_slot[2*SLOT_W-1]) count_mixed_banks++;
        if (m_lk_slot[SLOT_W-1] && m_lk_slot[2*SLOT_W-1]) count_lf_both_banks++;
      end
      if ($countones(dut.u_pick.g_bank[0].request) > 1 ||
          $countones(dut.u_pick.g_bank[1].request) > 1)
        count_contended++;
      ports_picks();
      for (int bank = 0; bank < 2; bank++)
      if (m_lk_valid[bank] && lk_accept[bank]) take_lookup(bank);
      ports_update();
      for (int port = 0; port < 4; port++) begin
        if (!hold[port] && hold_until[port] != 0 && cycle >= hold_until[port]) begin
          hold_until[port] = 0;
          side_fill[port]  = 1'b0;
        end
      end
      credit_known = 1'b1;
      for (int lane = 0; lane < 2; lane++) begin
        if (m_res_valid[lane]) check_done(m_res_ctx[lane*ID_W+:ID_W], lane, 1'b0);
        if (m_lf_valid[lane]) check_done(CONTEXTS + m_lf_walk[lane*ID_W+:ID_W], lane, 1'b1);
      end

      // Responses
      for (int lane = 0; lane < 2; lane++) begin
        deliver(lane, valid, picked);
        s_rsp_valid[lane] <= valid;
        s_rsp_slot[lane*SLOT_W+:SLOT_W] <= picked.slot;
        s_rsp_data[lane*512+:512] <= picked.data;
        s_rsp_err[lane*2+:2] <= picked.err;
      end
      if (s_rsp_valid == 2'b11) count_same_cycle_lanes++;

      for (int bank = 0; bank < 2; bank++) m_lk_ready[bank] <= $urandom_range(99) < ready_percent;

      // New requests
      if (!(s_step_valid && !s_step_ready) && step_jobs.size() > 0 && free_steps.size() > 0 &&
          $urandom_range(
              99
          ) >= gap_percent) begin
        start_step();
      end
      if (lf_pair_jobs.size() > 0 && lf_lane_free(0) && lf_lane_free(1) && $urandom_range(
              99
          ) >= gap_percent) begin
        start_lf_pair();
      end else begin
        for (int lane = 0; lane < 2; lane++) begin
          if (lf_lane_free(lane) && lf_jobs.size() > 0 && $urandom_range(99) >= gap_percent) begin
            start_lf(lane);
          end
        end
      end

      if (open_count > 0 && cycle - last_progress > WATCHDOG_CYCLES) begin
        $display("TEST FAILED: watchdog, %0d requests open, no result for %0d cycles", open_count,
                 WATCHDOG_CYCLES);
        $error("watchdog");
        $finish;
      end
    end
  end

  // Job builders
  function automatic job_t step_job(input longint x, input longint s, input longint other,
                                    input int sym, input bit dir);
    job_t job;
    job.lf = 1'b0;
    job.dir = dir;
    job.sym = sym;
    job.k = dir ? other : x;
    job.l = dir ? x : other;
    job.s = s;
    job.row = 0;
    job.force_err = '{-1, -1};
    job.pattern = 0;
    return job;
  endfunction

  function automatic job_t lf_job(input longint row);
    job_t job;
    job.lf = 1'b1;
    job.dir = 1'b0;
    job.sym = 0;
    job.k = 0;
    job.l = 0;
    job.s = 0;
    job.row = row;
    job.force_err = '{-1, -1};
    job.pattern = 0;
    return job;
  endfunction

  function automatic bit inside_index(input longint first, input longint last);
    if (first < 0 || last > text_len || last < first) return 1'b0;
    foreach (regions[index]) begin
      longint start = regions[index].first * 128;
      if (first >= start && last <= region_rows_end(index)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic longint random_other();
    case ($urandom_range(
        3
    ))
      0: return {$urandom(), $urandom()} & ROW_MASK;
      1: return ROW_MASK - $urandom_range(300);
      default: return $urandom_range(1000000);
    endcase
  endfunction

  // Every symbol in both directions for one (x, s)
  function automatic void add_steps(input longint x, input longint s, input int pattern,
                                    input int err0, input int err1);
    longint low = (x > 0) ? x - 1 : x;
    longint high = (x + s > 0) ? x + s - 1 : 0;
    if (!inside_index(low, high)) return;
    for (int dir = 0; dir < 2; dir++) begin
      for (int sym = 0; sym < 4; sym++) begin
        job_t job = step_job(x, s, random_other(), sym, dir[0]);
        job.pattern   = pattern;
        job.force_err = '{err0, err1};
        step_jobs.push_back(job);
      end
    end
  endfunction

  function automatic void add_lf(input longint row, input int err);
    job_t job;
    if (!inside_index(row, row) || row == primary) return;
    job = lf_job(row);
    job.force_err = '{0, err};
    lf_jobs.push_back(job);
  endfunction

  // Two LF steps offered on both lanes in one cycle, usually in one bucket
  function automatic void add_lf_pair(input longint row0, input longint row1, input int err0,
                                      input int err1);
    job_t job0;
    job_t job1;
    if (!inside_index(row0, row0) || row0 == primary) return;
    if (!inside_index(row1, row1) || row1 == primary) return;
    job0 = lf_job(row0);
    job1 = lf_job(row1);
    job0.force_err = '{0, err0};
    job1.force_err = '{0, err1};
    lf_pair_jobs.push_back(job0);
    lf_pair_jobs.push_back(job1);
  endfunction

  // Directed cases around bucket edges, x = 0, PRIMARY and the count crossings
  function automatic void add_directed();
    longint p = primary;
    longint pb = (primary >> 7) * 128;
    int quiet[2] = '{0, 0};

    foreach (regions[index]) begin
      longint first = regions[index].first;
      int picks[4] = '{0, 1, regions[index].buckets / 2, regions[index].buckets - 3};
      foreach (picks[n]) begin
        longint base = (first + picks[n]) * 128;
        for (int pattern = 0; pattern < 3; pattern++) begin
          add_steps(base + 128, 1, pattern, 0, 0);
          add_steps(base + 128, 128, pattern, 0, 0);
          add_steps(base, 1, pattern, 0, 0);
          add_steps(base + 5, 300, pattern, 0, 0);
        end
        add_steps(base + 1, 127, 0, 0, 0);
        add_steps(base + 1, 1, 0, 0, 0);
        add_steps(base + 64, 1, 0, 0, 0);
        add_steps(base + 5, 0, 0, 0, 0);
        add_steps(base + 127, 2, 1, 0, 0);
        add_lf(base, 0);
        add_lf(base + 127, 0);
        add_lf(base + 128, 0);
        add_lf(base + 64, 0);
        add_lf_pair(base, base + 127, 0, 0);
        add_lf_pair(base + 127, base, 0, 0);
        add_lf_pair(base + 64, base + 64, 0, 0);
        add_lf_pair(base + 3, base + 90, 0, 0);
        add_lf_pair(base + 127, base + 128, 0, 0);
      end
    end

    // x - 1 = -1
    add_steps(0, 0, 0, 0, 0);
    add_steps(0, 1, 0, 0, 0);
    add_steps(0, 5, 0, 0, 0);
    add_steps(0, 128, 0, 0, 0);
    add_steps(0, 200, 1, 0, 0);
    add_steps(1, 127, 0, 0, 0);
    add_lf(0, 0);
    add_lf(text_len, 0);
    add_steps(text_len - 3, 4, 0, 0, 0);
    add_steps(text_len, 1, 0, 0, 0);

    // PRIMARY inside, below and above the counted part, and in the interval
    add_steps(p, 1, 0, 0, 0);
    add_steps(p + 1, 1, 0, 0, 0);
    add_steps(p - 3, 3, 0, 0, 0);
    add_steps(p - 3, 4, 0, 0, 0);
    add_steps(p + 1, 5, 0, 0, 0);
    add_steps(p + 2, 3, 0, 0, 0);
    add_steps(pb, 128, 0, 0, 0);
    add_steps(pb + 1, 127, 0, 0, 0);
    add_steps(pb + 1, 200, 1, 0, 0);
    add_steps(p - 130, 131, 1, 0, 0);
    add_steps(p - 130, 130, 2, 0, 0);
    add_steps(p + 1, 150, 1, 0, 0);
    add_steps(p, 200, 0, 0, 0);
    add_steps(pb + 128, 5, 0, 0, 0);
    add_steps(pb - 10, 10, 0, 0, 0);
    add_lf(p - 1, 0);
    add_lf(p + 1, 0);
    add_lf(pb, 0);
    add_lf(pb + 127, 0);
    add_lf_pair(p - 1, p + 1, 0, 0);
    add_lf_pair(pb, pb + 127, 0, 0);
    add_lf_pair(pb + 127, p + 1, 0, 0);
    add_lf_pair(p - 1, pb, 0, 0);

    // Errors on either half, both halves, one-bucket steps and LF steps
    for (int pattern = 0; pattern < 3; pattern++) begin
      add_steps(pb + 100, 100, pattern, 1, 0);
      add_steps(pb + 100, 100, pattern, 0, 1);
      add_steps(pb + 100, 100, pattern, 1, 1);
      add_steps(pb + 100, 100, pattern, 2, 0);
      add_steps(pb + 100, 100, pattern, 0, 3);
      add_steps(pb + 100, 100, pattern, 3, 1);
      add_steps(pb + 100, 300, pattern, 1, 0);
      add_steps(pb + 100, 300, pattern, 0, 2);
    end
    add_steps(pb + 10, 5, 0, 0, 1);
    add_steps(pb + 10, 5, 0, 0, 2);
    add_steps(pb + 10, 5, 0, 0, 3);
    add_steps(0, 5, 0, 0, 1);
    add_lf(pb + 10, 1);
    add_lf(pb + 11, 2);
    add_lf(pb + 12, 3);
    for (int err = 1; err < 4; err++) begin
      add_lf_pair(pb + 20, pb + 21, err, 0);
      add_lf_pair(pb + 30, pb + 31, 0, err);
      add_lf_pair(pb + 40, pb + 41, err, err);
    end
  endfunction

  function automatic void add_random(input int count);
    for (int n = 0; n < count; n++) begin
      int index = $urandom_range(regions.size() - 1);
      longint start = regions[index].first * 128;
      longint last = region_rows_end(index);
      if ($urandom_range(99) < lf_percent) begin
        longint row = start + {$urandom(), $urandom()} % (last - start + 1);
        if ($urandom_range(99) < pair_percent) begin
          // A second row in the same bucket, as when walks wake together
          longint other = (row & ~longint'(127)) + $urandom_range(127);
          if (other > last) other = row;
          add_lf_pair(row, other, 0, 0);
        end else if (row != primary) begin
          lf_jobs.push_back(lf_job(row));
        end
      end else begin
        longint s;
        longint x;
        int roll = $urandom_range(99);
        if (roll < 40) s = $urandom_range(1, 8);
        else if (roll < 70) s = $urandom_range(9, 128);
        else if (roll < 92) s = $urandom_range(129, 400);
        else if (roll < 95) s = 0;
        else s = $urandom_range(1, 3);
        if (roll >= 95 && index == 0) x = 0;
        else x = start + 1 + {$urandom(), $urandom()} % (last - start);
        if (x + s - 1 > last) s = last - x + 1;
        if (s == 0 && x == 0) s = 1;
        step_jobs.push_back(step_job(x, s, random_other(), $urandom_range(3), $urandom_range(1)));
      end
    end
  endfunction

  // Phase control
  task automatic set_primary(input longint row);
    primary = row;
    cfg_primary = row[39:0];
    build_index();
  endtask

  task automatic drain(input string name);
    int side_before;
    while (step_jobs.size() > 0 || lf_jobs.size() > 0 || lf_pair_jobs.size() > 0 || open_count > 0 ||
           s_step_valid || s_lf_valid != 2'b00)
      @(negedge clk);
    repeat (20) @(negedge clk);
    // No side read enters while the places drain
    side_before = side_percent;
    side_percent = 0;
    while (places.size() > 0) @(negedge clk);
    repeat (2) @(negedge clk);
    if (busy) fail($sformatf("%s: busy after the last result", name));
    foreach (used[port]) begin
      if (used[port] != 0 || unsent[port] != 0) begin
        fail($sformatf("%s: port %0d holds %0d places, %0d picks never sent", name, port,
                       used[port], unsent[port]));
      end
    end
    if (responses[0].size() + responses[1].size() != 0) fail($sformatf("%s: responses left", name));
    $display("%s: done at cycle %0d, %0d results so far, %0d errors", name, cycle, completed,
             errors);
    side_percent = side_before;
  endtask

  initial begin
    longint p_bucket;
    int random_jobs;

    random_jobs = `OCC_RANDOM_JOBS;
    regions.push_back('{0, 40, '{0, 0, 0, 0}});
    regions.push_back(
        '{4096 + $urandom_range(100), 48,
        '{(64'd1 << 32) - 50, (64'd1 << 32) - 700, (64'd1 << 32) - 1300, (64'd1 << 32) - 20}});
    regions.push_back('{300000 + $urandom_range(1000), 40,
                      '{
                          {$urandom_range(3), $urandom()},
                          {$urandom_range(3), $urandom()},
                          {$urandom_range(3), $urandom()},
                          {$urandom_range(3), $urandom()}
                      }
                      });
    regions.push_back(
        '{(64'd1 << 26) - 40, 40,
        '{(64'd1 << 39) - 30, (64'd1 << 39) - 900, (64'd1 << 39) + 5, (64'd1 << 39) - 400}});
    text_len = ((64'd1 << 26) * 128) - 37;
    cfg_text_len = text_len[39:0];

    c_count[0] = 0;
    c_count[1] = (64'd1 << 32) - 7 + $urandom_range(5);
    c_count[2] = (64'd1 << 39) - 3;
    c_count[3] = {$urandom_range(255), $urandom()} & ROW_MASK;
    cfg_c_count = {c_count[3][39:0], c_count[2][39:0], c_count[1][39:0], c_count[0][39:0]};

    base_line = 64'h0_FFFF_FF00 + $urandom_range(255);
    cfg_bucket_base = {base_line[33:0], 6'd0};

    p_bucket = regions[2].first + 1 + $urandom_range(regions[2].buckets - 3);
    set_primary(p_bucket * 128 + $urandom_range(1, 126));
    drop_all();
    first_cycle_jobs = 1'b0;
    reset_left = 5;
    $display("occ test: CONTEXTS %0d, PRIMARY %0h, base line %0h", CONTEXTS, primary, base_line);

    wait (rst_n);
    @(negedge clk);

    if (`OCC_LF_RATE != 0) begin
      lf_rate();
      finish_test();
    end
    if (`OCC_SAME_PORT != 0) begin
      same_port_stream();
      finish_test();
    end
    if (`OCC_LAST_PLACES != 0) begin
      split_step_last_places();
      both_banks_last_place();
      finish_test();
    end
    if (`OCC_PORTS_RANDOM != 0) begin
      ports_random();
      finish_test();
    end
    if (`OCC_STEPS_SLOW != 0) begin
      steps_slow_port();
      finish_test();
    end

    // Directed, PRIMARY inside a bucket
    add_directed();
    drain("directed, PRIMARY mid-bucket");

    // Directed, PRIMARY at offsets 0 and 127
    set_primary(p_bucket * 128);
    add_directed();
    drain("directed, PRIMARY at offset 0");
    set_primary(p_bucket * 128 + 127);
    add_directed();
    drain("directed, PRIMARY at offset 127");

    // PRIMARY in the first region, where x - 1 = -1 cases live
    set_primary(128 + $urandom_range(127));
    add_directed();
    drain("directed, PRIMARY near row 0");

    // Random traffic, few errors
    set_primary(p_bucket * 128 + $urandom_range(127));
    err_percent = 2;
    add_random(random_jobs);
    drain("random");

    // Errors and backpressure
    err_percent   = 25;
    ready_percent = 40;
    chase_percent = 60;
    add_random(random_jobs / 4);
    drain("random, errors and backpressure");

    // Reset in mid-traffic, with work offered in the first cycle after it
    err_percent   = 2;
    ready_percent = 90;
    add_random(random_jobs / 4);
    repeat (300 + $urandom_range(200)) @(negedge clk);
    step_jobs.delete();
    lf_jobs.delete();
    lf_pair_jobs.delete();
    add_directed();
    first_cycle_jobs = 1'b1;
    reset_request = 4;
    wait (!rst_n);
    wait (rst_n);
    drain("reset in traffic");
    add_random(random_jobs / 4);
    drain("random after reset");

    // LF pairs only, with slow responses, so that pairs in flight outnumber
    // the places of the crossing queues
    lf_percent = 100;
    pair_percent = 100;
    slow_responses = 1'b1;
    add_random(random_jobs / 12);
    drain("LF pairs, slow responses");
    lf_percent = 15;
    pair_percent = 20;
    slow_responses = 1'b0;

    // One port without room: the other ports' lookups of the same bank go on
    port_held();
    room_percent = 5;
    side_percent = 10;
    add_random(random_jobs / 4);
    drain("random, ports filling after lookups");
    $display("lookups taken while another port was full: %0d, picks past the open limit: %0d, side reads: %0d",
             count_past_full, count_last_place, count_side);
    if (CONTEXTS >= 64 && (count_past_full == 0 || count_last_place == 0))
      fail("no port filled up");
    room_percent = 0;
    side_percent = 0;

    // Steps and LF requests offered every cycle, both banks always ready
    begin : saturated
      longint first_cycle;
      int steps_before;
      int lfs_before;
      real rate;
      gap_percent = 0;
      ready_percent = 100;
      err_percent = 0;
      lf_percent = 50;
      quick_responses = 1'b1;
      add_random(random_jobs / 2);
      first_cycle = cycle;
      drain("steps and LF every cycle");
      rate = real'(random_jobs / 2) / real'(cycle - 20 - first_cycle);
      $display("steps and LF every cycle: %0.3f requests taken a cycle", rate);
      // Two banks and two lanes carry well over one request a cycle, unless
      // a few contexts and the response delay hold the rate down.
      if (CONTEXTS >= 64 && rate < 1.2) fail($sformatf("%0.3f requests a cycle, under 1.2", rate));
      gap_percent = 10;
      ready_percent = 90;
      lf_percent = 15;
      quick_responses = 1'b0;
    end

    $display("LF: both lanes taken in one cycle %0d, in one bucket %0d, paired %0d (%0d with errors), not paired %0d",
             count_lf_both_taken, count_lf_same_bucket, count_lf_paired, count_lf_pair_errors,
             count_lf_pair_refused);
    $display("LF ready low in %0d and %0d cycles, LF lookups on both banks %0d",
             count_lf_full[0], count_lf_full[1], count_lf_both_banks);
    if (count_lf_both_taken == 0 || count_lf_same_bucket == 0 || count_lf_paired == 0 ||
        count_lf_pair_errors == 0 || count_lf_both_banks == 0) begin
      fail("a required LF case was never reached");
    end
    // With few walks a lane never holds all its credits or fills a crossing queue
    if (CONTEXTS >= 64 && count_lf_pair_refused == 0) fail("no pair found the crossing queue full");
    $display("two-bucket %0d, same bank %0d, x-1 = -1 %0d, halves back-to-back %0d, far apart %0d",
             count_two, count_same_bank, count_low_none, count_back_to_back, count_far_apart);
    $display("both lanes in one cycle %0d, error responses %0d, LF %0d, counts across 2^32 %0d",
             count_same_cycle_lanes, count_errors, count_lf, count_cross_32);
    $display(
        "step and LF taken in one cycle %0d, both banks %0d, step and LF on the banks %0d, a bank wanted by both %0d",
        count_both_taken, count_both_banks, count_mixed_banks, count_contended);
    if (count_both_taken == 0 || count_both_banks == 0 || count_mixed_banks == 0 ||
        count_contended == 0 ||
        count_two == 0 || count_same_bank == 0 || count_back_to_back == 0 || count_far_apart == 0 ||
        count_cross_32 == 0 ||
        count_same_cycle_lanes == 0 || count_errors == 0 || count_lf == 0 || count_low_none == 0) begin
      fail("a required case was never reached");
    end
    finish_test();
  end

  // A row in the middle of a bucket whose line has this bank and port
  function automatic longint row_for(input int bank, input int port, input longint avoid);
    foreach (regions[index]) begin
      for (longint bucket = regions[index].first + 1;
           bucket < regions[index].first + regions[index].buckets - 1; bucket++) begin
        longint row = bucket * 128 + 64;
        longint line = line_of(row);
        if (line[0] == bank && port_of(line) == port && bucket != (primary >> 7) &&
            bucket != (avoid >> 7) && inside_index(row - 2, row + 2)) begin
          return row;
        end
      end
    end
    return -1;
  endfunction

  // Requester kinds: 0 and 1 the LF lanes, 2 the step queue
  function automatic int offer_kind(input int kind, input longint row);
    if (kind == 2) begin
      step_jobs.push_back(step_job(row, 2, random_other(), $urandom_range(3), $urandom_range(1)));
      start_step();
    end else begin
      offer_lf(kind, lf_job(row));
    end
    return last_opened;
  endfunction

  // The reviewer's case: the port of the first lookup has no room for 200
  // cycles, and a lookup of the same bank for another port, from another
  // requester, must still go to the cache within a few cycles
  task automatic port_held();
    localparam int HOLD_CYCLES = 200;
    localparam int LOOKUP_LIMIT = 12;
    int kinds[6][2] = '{'{0, 1}, '{1, 0}, '{0, 2}, '{2, 0}, '{1, 2}, '{2, 1}};
    ready_percent = 100;
    err_percent = 0;
    foreach (kinds[index]) begin
      int bank = $urandom_range(1);
      int held_port = $urandom_range(3);
      int other_port = (held_port + 1 + $urandom_range(2)) % 4;
      longint held_row = row_for(bank, held_port, -1);
      longint other_row = row_for(bank, other_port, held_row);
      longint start;
      longint offered;
      int held_key;
      int other_key;
      if (held_row < 0 || other_row < 0) begin
        fail($sformatf("no rows for bank %0d ports %0d and %0d", bank, held_port, other_port));
        continue;
      end
      hold_port(held_port);
      start = cycle;
      held_key = offer_kind(kinds[index][0], held_row);
      repeat (4) @(negedge clk);
      offered = cycle;
      other_key = offer_kind(kinds[index][1], other_row);
      while (records[other_key].open && records[other_key].need[1] && cycle - offered < 100)
        @(negedge clk);
      if (records[other_key].need[1]) begin
        fail($sformatf("port %0d held: lookup for port %0d not taken", held_port, other_port));
      end else if (records[other_key].lookup_cycle - offered > LOOKUP_LIMIT) begin
        fail($sformatf("port %0d held: lookup for port %0d taken after %0d cycles", held_port,
                       other_port, records[other_key].lookup_cycle - offered));
      end
      $display("port %0d held, bank %0d, requesters %0d then %0d: other port's lookup after %0d cycles",
               held_port, bank, kinds[index][0], kinds[index][1],
               records[other_key].lookup_cycle - offered);
      while (cycle - start < HOLD_CYCLES) @(negedge clk);
      if (!records[held_key].need[1]) fail($sformatf("lookup for port %0d taken without room", held_port));
      free_port(held_port);
      drain("port held");
    end
    ready_percent = 90;
    err_percent = 2;
  endtask

  // Four LF lookups for one port from one lane, back to back, and the port's
  // room falls after the first of them enters. A lookup of the same bank for
  // another port, from the other lane, must still go within a few cycles.
  task automatic same_port_stream();
    localparam int LOOKUP_LIMIT = 12;
    int bank = $urandom_range(1);
    int held_port = $urandom_range(3);
    int other_port = (held_port + 1 + $urandom_range(2)) % 4;
    longint held_row = row_for(bank, held_port, -1);
    longint other_row = row_for(bank, other_port, held_row);
    longint offered;
    int other_key;
    int first_key;
    ready_percent = 100;
    err_percent = 0;
    for (int n = 0; n < 4; n++) begin
      int key;
      while (s_lf_valid[0]) @(negedge clk);
      key = offer_kind(0, held_row + n);
      if (n == 0) first_key = key;
      @(negedge clk);
    end
    while (records[first_key].need[1]) @(negedge clk);
    hold[held_port] = 1'b1;
    side_fill[held_port] = 1'b1;
    offered = cycle;
    other_key = offer_kind(1, other_row);
    while (records[other_key].need[1] && cycle - offered < 300) @(negedge clk);
    if (records[other_key].need[1]) begin
      fail($sformatf("lookup for port %0d still waits %0d cycles after port %0d lost its room",
                     other_port, cycle - offered, held_port));
    end else if (records[other_key].lookup_cycle - offered > LOOKUP_LIMIT) begin
      fail($sformatf("lookup for port %0d waited %0d cycles behind port %0d", other_port,
                     records[other_key].lookup_cycle - offered, held_port));
    end
    repeat (200) @(negedge clk);
    free_port(held_port);
    drain("same-port stream");
  endtask

  // Places taken on a held port, as reads that wait in its queue
  function automatic void preload(input int port, input int count);
    for (int n = 0; n < count; n++) places.push_back('{port, cycle});
    used[port] += count;
    port_open[port] <= used[port] <= OPEN_LIMIT;
  endfunction

  // A held port gives back one of its places, so it opens for one cycle
  function automatic void free_one(input int port);
    for (int index = 0; index < places.size(); index++) begin
      if (places[index].port == port) begin
        places.delete(index);
        used[port]--;
        return;
      end
    end
    fail($sformatf("port %0d has no place to give back", port));
  endfunction

  // Two rows x - 1 and x + s - 1 in different buckets of one region, whose
  // lines fold to the two given ports
  function automatic bit split_rows(input int low_port, input int high_port, output longint low,
                                    output longint high);
    for (int attempt = 0; attempt < 2000; attempt++) begin
      int index = $urandom_range(regions.size() - 1);
      longint first = regions[index].first + 1;
      longint low_bucket = first + $urandom_range(regions[index].buckets - 4);
      longint high_bucket = low_bucket + 1 + $urandom_range(1);
      low = low_bucket * 128 + $urandom_range(1, 126);
      high = high_bucket * 128 + $urandom_range(1, 126);
      if (port_of(line_of(low)) == low_port && port_of(line_of(high)) == high_port &&
          (low >> 7) != (primary >> 7) && (high >> 7) != (primary >> 7) &&
          inside_index(low, high))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Two-bucket steps across two ports that open for one cycle, while both LF
  // lanes go for those ports. A step is picked whole or not at all, and
  // while it waits in its list, an LF lookup for a third port still goes
  // within a few cycles.
  task automatic split_step_last_places();
    localparam int ROUNDS = 24;
    localparam int LOOKUP_LIMIT = 12;
    int step_first = 0;
    int lanes_first = 0;
    ready_percent = 100;
    err_percent = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      int port_a = $urandom_range(3);
      int port_b = (port_a + 1 + $urandom_range(2)) % 4;
      int port_c = 0;
      longint low;
      longint high;
      longint lf_a;
      longint lf_b;
      longint lf_c;
      int bank_a;
      int step_key;
      int lane_key[2];
      int other_key;
      longint offered;
      for (int port = 0; port < 4; port++) if (port != port_a && port != port_b) port_c = port;
      if (!split_rows(port_a, port_b, low, high)) begin
        fail($sformatf("no two-bucket step on ports %0d and %0d", port_a, port_b));
        continue;
      end
      // The third port's lookup comes from an LF queue that no waiting head holds
      bank_a = $urandom_range(1);
      lf_a = row_for(bank_a, port_a, -1);
      lf_b = row_for($urandom_range(1), port_b, lf_a);
      lf_c = row_for(1 - bank_a, port_c, -1);
      if (lf_a < 0 || lf_b < 0 || lf_c < 0) begin
        fail($sformatf("no LF rows on ports %0d, %0d and %0d", port_a, port_b, port_c));
        continue;
      end
      hold[port_a] = 1'b1;
      hold[port_b] = 1'b1;
      @(negedge clk);
      preload(port_a, OPEN_LIMIT + 1);
      preload(port_b, OPEN_LIMIT + 1);
      repeat (2) @(negedge clk);
      step_jobs.push_back(step_job(low + 1, high - low, random_other(), $urandom_range(3),
                                   1'b0));
      start_step();
      step_key = last_opened;
      repeat ($urandom_range(0, 6)) @(negedge clk);
      while (s_lf_valid != 2'b00) @(negedge clk);
      offer_lf(0, lf_job(lf_a));
      lane_key[0] = last_opened;
      offer_lf(1, lf_job(lf_b));
      lane_key[1] = last_opened;
      // The picks of a cycle reach the count two cycles later, so a port that
      // gives back one place is open for two cycles. In odd rounds the two
      // ports open apart and the step cannot go.
      repeat (8) @(negedge clk);
      free_one(port_a);
      if (round % 2 == 1) repeat (3) @(negedge clk);
      free_one(port_b);
      repeat (32) @(negedge clk);
      if (records[step_key].need[0] != records[step_key].need[1])
        fail($sformatf("round %0d: one half of the step went, the other waits", round));
      if (!records[step_key].need[1]) step_first++;
      else begin
        lanes_first++;
        // The step waits at the head: an LF lookup for the third port goes on
        while (s_lf_valid != 2'b00) @(negedge clk);
        offered = cycle;
        offer_lf(0, lf_job(lf_c));
        other_key = last_opened;
        while (records[other_key].need[1] && cycle - offered < 100) @(negedge clk);
        if (records[other_key].need[1] || records[other_key].lookup_cycle - offered > LOOKUP_LIMIT)
          fail($sformatf("round %0d: LF lookup for port %0d waited behind the step", round,
                         port_c));
        if (records[step_key].need[0] != records[step_key].need[1])
          fail($sformatf("round %0d: one half of the waiting step went", round));
      end
      hold[port_a] = 1'b0;
      hold[port_b] = 1'b0;
      drain("two-bucket step at the last places");
    end
    $display("last places: the step took them in %0d rounds, the LF lanes in %0d", step_first,
             lanes_first);
    if (step_first == 0 || lanes_first == 0) fail("the step and the LF lanes did not each win");
  endtask

  // Both banks go for a port that gives back one place, from both LF lanes
  // and the step. The port is open for the two cycles before that cycle's
  // picks reach its count, so each bank picks in both and all three
  // lookups go, without passing the last place. The lookups of both banks
  // for the other ports, from the other two LF lanes' lists, go on.
  task automatic both_banks_last_place();
    localparam int ROUNDS = 16;
    for (int round = 0; round < ROUNDS; round++) begin
      int port_a = $urandom_range(3);
      int port_c = (port_a + 1 + $urandom_range(2)) % 4;
      longint row0 = row_for(0, port_a, -1);
      longint row1 = row_for(1, port_a, row0);
      longint step_row = row_for($urandom_range(1), port_a, row1);
      longint other0 = row_for(1, port_c, -1);
      longint other1 = row_for(0, port_c, other0);
      int keys[3];
      int others[2];
      int sent;
      if (row0 < 0 || row1 < 0 || step_row < 0 || other0 < 0 || other1 < 0) begin
        fail($sformatf("no rows for ports %0d and %0d", port_a, port_c));
        continue;
      end
      hold[port_a] = 1'b1;
      @(negedge clk);
      preload(port_a, OPEN_LIMIT + 1);
      repeat (2) @(negedge clk);
      while (s_lf_valid != 2'b00 || s_step_valid) @(negedge clk);
      offer_lf(0, lf_job(row0));
      keys[0] = last_opened;
      offer_lf(1, lf_job(row1));
      keys[1] = last_opened;
      step_jobs.push_back(step_job(step_row, 2, random_other(), $urandom_range(3), 1'b0));
      start_step();
      keys[2] = last_opened;
      repeat (8) @(negedge clk);
      free_one(port_a);
      repeat (22) @(negedge clk);
      while (s_lf_valid != 2'b00) @(negedge clk);
      offer_lf(0, lf_job(other0));
      others[0] = last_opened;
      offer_lf(1, lf_job(other1));
      others[1] = last_opened;
      repeat (30) @(negedge clk);
      sent = 0;
      foreach (keys[k]) if (!records[keys[k]].need[1]) sent++;
      if (sent != 3) fail($sformatf("round %0d: %0d lookups took places of port %0d in its open cycles",
                                    round, sent, port_a));
      foreach (others[k])
        if (records[others[k]].need[1])
          fail($sformatf("round %0d: lookup for port %0d waited behind port %0d", round, port_c,
                         port_a));
      hold[port_a] = 1'b0;
      drain("both banks at one place");
    end
  endtask

  // Random holds, side reads, releases and backpressure for at least 20,000 cycles
  task automatic ports_random();
    longint first_cycle = cycle;
    room_percent = 8;
    side_percent = 25;
    ready_percent = 60;
    err_percent = 5;
    lf_percent = 40;
    while (cycle - first_cycle < 20000) begin
      add_random(2000);
      drain("random holds, side reads and backpressure");
    end
    $display("ports random: %0d cycles, %0d lookups past a full port, %0d picks past the open limit, %0d side reads",
             cycle - first_cycle, count_past_full, count_last_place, count_side);
    if (count_past_full == 0 || count_last_place == 0 || count_side == 0)
      fail("no port filled up");
    room_percent = 0;
    side_percent = 0;
  endtask

  task automatic finish_test();
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("occ test failed");
    end
    $finish;
  endtask

  // Search steps whose buckets all lie on the slow port or all off it
  function automatic void add_slow_steps(input int count, input int slow_percent);
    int added = 0;
    while (added < count) begin
      int index = $urandom_range(regions.size() - 1);
      longint start = regions[index].first * 128;
      longint last = region_rows_end(index);
      int roll = $urandom_range(99);
      longint s;
      longint x = start + 1 + {$urandom(), $urandom()} % (last - start);
      longint low;
      longint high;
      bit two;
      bit on_slow;
      bit off_slow;
      if (roll < 50) s = $urandom_range(1, 8);
      else if (roll < 80) s = $urandom_range(9, 128);
      else s = $urandom_range(129, 400);
      if (x + s - 1 > last) s = last - x + 1;
      low = x - 1;
      high = x + s - 1;
      two = (low >> 7) != (high >> 7);
      on_slow = port_of(line_of(high)) == slow_port &&
          (!two || port_of(line_of(low)) == slow_port);
      off_slow = port_of(line_of(high)) != slow_port &&
          (!two || port_of(line_of(low)) != slow_port);
      if ($urandom_range(99) < slow_percent ? on_slow : off_slow) begin
        step_jobs.push_back(step_job(x, s, random_other(), $urandom_range(3), $urandom_range(1)));
        added++;
      end
    end
  endfunction

  // Search steps alone, no LF step. A quarter of them are for the slow port
  // at a read every four cycles and then every two, where a step that
  // waited at its head for the port ages after 16 to 20 reads. Then one in
  // fifty at a read every three cycles, where the port drains from full in
  // about the time a step takes to age, so the aged slot often takes a step
  // as the port opens and may have to wait for it alone.
  task automatic steps_slow_port();
    int slot_loads = 0;
    slow_port = $urandom_range(3);
    slow_side = 1'b1;
    ready_percent = 100;
    err_percent = 0;
    quick_responses = 1'b1;
    fork
      begin : count_slot
        forever begin
          @(posedge clk);
          if (rst_n && dut.u_pick.slot_load != 4'b0000) slot_loads++;
        end
      end
    join_none
    add_slow_steps(4000, 25);
    while (step_jobs.size() > 0) @(negedge clk);
    slow_period = 2;
    add_slow_steps(4000, 25);
    while (step_jobs.size() > 0) @(negedge clk);
    slow_period = 3;
    add_slow_steps(8000, 2);
    while (step_jobs.size() > 0 || open_count > 0) @(negedge clk);
    slow_side = 1'b0;
    drain("search steps alone on a slow port");
    disable count_slot;
    $display(
        "steps alone on slow port %0d: %0d side reads, %0d reads of the port, %0d cycles gated, longest wait %0d reads of the port with lookups waiting (bound %0d), aged slot loaded %0d times",
        slow_port, count_side, slow_reads, slow_gated, slow_wait_most, PICK_WAIT_READS, slot_loads);
    if (slot_loads == 0 || slow_gated == 0) fail("the aged slot or the gate was never used");
    slow_port = -1;
  endtask

  // LF steps offered on both lanes every cycle, both banks always ready and
  // quick responses: the accept rate is measured while steps are offered
  task automatic lf_rate();
    longint first_cycle;
    longint taken_before;
    longint two_before;
    real rate;
    gap_percent = 0;
    ready_percent = 100;
    err_percent = 0;
    lf_percent = 100;
    pair_percent = 0;
    quick_responses = 1'b1;
    add_random(`OCC_RANDOM_JOBS);
    first_cycle = cycle;
    taken_before = lf_taken_total;
    two_before = count_lf_both_taken;
    while (lf_jobs.size() > 0) @(negedge clk);
    rate = real'(lf_taken_total - taken_before) / real'(cycle - first_cycle);
    $display("LF steps offered on both lanes: %0d taken in %0d cycles, %0.3f a cycle, two in %0d cycles",
             lf_taken_total - taken_before, cycle - first_cycle, rate,
             count_lf_both_taken - two_before);
    drain("LF rate");
    if (rate < 1.4) fail($sformatf("LF accept rate %0.3f a cycle, under 1.4", rate));
    if (count_lf_both_taken == two_before) fail("never two LF steps taken in one cycle");
  endtask

endmodule

// Bucket cache testbench: random and directed traffic checked against line contents
`include "kn_defs.vh"

module tb;

`ifdef OCACHE_FULL
  parameter CONTEXTS = 512;
  parameter LINES = 1024;
  parameter MSHRS = 64;
  parameter RESERVE = 8;
`elsif OCACHE_MID
  parameter CONTEXTS = 32;
  parameter LINES = 128;
  parameter MSHRS = 8;
  parameter RESERVE = 2;
`else
  parameter CONTEXTS = 8;
  parameter LINES = 64;
  parameter MSHRS = 2;
  parameter RESERVE = 0;
`endif

  localparam SLOT_W = $clog2(CONTEXTS) + 2;
  localparam SLOTS = 1 << SLOT_W;
  // Slots with the top bit set belong to walks
  localparam WALK = SLOTS / 2;
  localparam SETS = LINES / 8;
  localparam SET_W = $clog2(SETS);
  localparam LINE_W = `KN_LINE_W;
  localparam DATA_W = `KN_MEM_DATA_W;
  localparam MTAG_W = `KN_MTAG_W;
  localparam ERR_W = `KN_MERR_W;
  // MSHRs are split between the banks
  localparam BANK_MSHRS = MSHRS / 2;

  // Clock, reset and the cycle count
  logic clk = 1'b0;
  always #1 clk = !clk;
  logic   rst_n = 1'b0;
  logic   invalidate = 1'b0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Design under test
  logic [         1:0] s_lk_valid = '0;
  wire  [         1:0] s_lk_ready;
  logic [2*LINE_W-1:0] s_lk_line = '0;
  logic [2*SLOT_W-1:0] s_lk_slot = '0;
  wire  [         1:0] m_rsp_valid;
  wire  [2*SLOT_W-1:0] m_rsp_slot;
  wire  [2*DATA_W-1:0] m_rsp_data;
  wire  [ 2*ERR_W-1:0] m_rsp_err;
  wire  [         1:0] rel_valid;
  wire  [         3:0] rel_port;
  wire  [         1:0] m_mem_valid;
  logic [         1:0] m_mem_ready = '0;
  wire  [2*LINE_W-1:0] m_mem_line;
  wire  [2*MTAG_W-1:0] m_mem_tag;
  logic [         1:0] s_fill_valid = '0;
  wire  [         1:0] s_fill_ready;
  logic [2*MTAG_W-1:0] s_fill_tag = '0;
  logic [2*DATA_W-1:0] s_fill_data = '0;
  logic [ 2*ERR_W-1:0] s_fill_err = '0;
  wire  [         1:0] event_hit;
  wire                 busy;

  kn_ocache #(
      .CONTEXTS(CONTEXTS),
      .LINES   (LINES),
      .MSHRS   (MSHRS),
      .RESERVE (RESERVE)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .invalidate  (invalidate),
      .s_lk_valid  (s_lk_valid),
      .s_lk_ready  (s_lk_ready),
      .s_lk_line   (s_lk_line),
      .s_lk_slot   (s_lk_slot),
      .m_rsp_valid (m_rsp_valid),
      .m_rsp_slot  (m_rsp_slot),
      .m_rsp_data  (m_rsp_data),
      .m_rsp_err   (m_rsp_err),
      .rel_valid   (rel_valid),
      .rel_port    (rel_port),
      .m_mem_valid (m_mem_valid),
      .m_mem_ready (m_mem_ready),
      .m_mem_line  (m_mem_line),
      .m_mem_tag   (m_mem_tag),
      .s_fill_valid(s_fill_valid),
      .s_fill_ready(s_fill_ready),
      .s_fill_tag  (s_fill_tag),
      .s_fill_data (s_fill_data),
      .s_fill_err  (s_fill_err),
      .event_hit   (event_hit),
      .busy        (busy)
  );

  int errors = 0;

  task automatic fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endtask

  // ---------------------------------------------------------------------
  // Line contents: a hash of line and generation. A new generation stands
  // for a new index, loaded only while idle and followed by an invalidate.
  // ---------------------------------------------------------------------
  int unsigned generation = 1;
  int bad_rate = 0;  // lines per 1024 with reserved bits set
  bit forced_bad[logic [LINE_W-1:0]];

  function automatic logic [63:0] mix(input logic [63:0] x);
    x = x + 64'h9E3779B97F4A7C15;
    x = (x ^ (x >> 30)) * 64'hBF58476D1CE4E5B9;
    x = (x ^ (x >> 27)) * 64'h94D049BB133111EB;
    return x ^ (x >> 31);
  endfunction

  function automatic logic [63:0] line_hash(input logic [LINE_W-1:0] line, input int word);
    return mix({line, 30'(generation)} ^ (64'(word) << 58));
  endfunction

  function automatic bit bad_line(input logic [LINE_W-1:0] line);
    if (forced_bad.exists(line)) return 1'b1;
    return (line_hash(line, 15) % 1024) < bad_rate;
  endfunction

  function automatic logic [DATA_W-1:0] line_data(input logic [LINE_W-1:0] line);
    logic [DATA_W-1:0] data;
    for (int word = 0; word < 8; word++) data[64*word+:64] = line_hash(line, word);
    data[`KN_BKT_RSVD] = '0;
    if (bad_line(line)) data[416+(line_hash(line, 14)%96)] = 1'b1;
    return data;
  endfunction

  function automatic logic [LINE_W-1:0] make_line(input int bank, input int set, input int tag);
    return (LINE_W'(tag) << (SET_W + 1)) | (LINE_W'(set) << 1) | LINE_W'(bank);
  endfunction

  // ---------------------------------------------------------------------
  // Requesters: one slot has at most one lookup in flight
  // ---------------------------------------------------------------------
  bit pending[SLOTS];
  bit offered[SLOTS];
  logic [LINE_W-1:0] pending_line[SLOTS];
  longint accept_cycle[SLOTS];
  // A bank holds an accepted lookup in its input register until it enters
  // the tag stage, which the bank's p0_lookup marks. Hits are judged from
  // that entry.
  bit entered[SLOTS];
  int entry_queue[2][$];
  int pending_count = 0;

  // Random traffic knobs
  int issue_rate[2] = '{0, 0};  // percent per cycle
  int tag_range = 4;
  int set_base = 0;
  int set_range = 1;

  // Directed lookups per bank
  logic [LINE_W-1:0] directed_line[2][$];
  int directed_slot[2][$];

  // Statistics
  longint lookups = 0;
  longint responses = 0;
  longint response_ok = 0;
  longint response_slverr = 0;
  longint response_format = 0;
  longint mshr_reads = 0;
  longint direct_reads = 0;
  int reads_of_line[logic [LINE_W-1:0]];

  logic [1:0] lk_fire;
  logic [1:0] mem_fire;
  logic [LINE_W-1:0] mem_fire_line[2];
  logic [MTAG_W-1:0] mem_fire_tag[2];
  logic [1:0] entry_fire;
  logic [1:0] rel_fire;
  logic [1:0] rel_fire_port[2];
  logic [1:0] fill_fire;
  longint fill_stalls = 0;
  longint fill_stalls_input[2] = '{0, 0};
  longint fills_taken = 0;
  // Cycles with two returns taken: both MSHR, MSHR and direct, both direct,
  // and with an error on either
  longint fill_pairs[4] = '{0, 0, 0, 0};

  // Hit events against our own bounds, from the fills seen at the port. The
  // victim is the lowest invalid way, else the set's round-robin pointer,
  // whose position we do not know. So the n-th fill of a set since the
  // invalidate survives at least 4 - n later fills for n < 4, none for
  // n = 4 and three for n > 4, and it is certainly gone once four later
  // fills have settled and the set has had eight. A lookup can hit only if
  // an OK fill of its line came before it and did not certainly leave; it
  // must hit if that fill settled FILL_SETTLE cycles before and it certainly
  // stayed.
  localparam FILL_SETTLE = 8;
  longint hit_events = 0;
  longint hits_possible = 0;
  longint hits_certain = 0;
  bit certain_hit[SLOTS];
  longint filled_cycle[logic [LINE_W-1:0]];
  int filled_order[logic [LINE_W-1:0]];
  longint set_fills[int][$];
  logic invalidate_fire;
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    invalidate_fire <= invalidate;
    reset_seen <= !rst_n;
    if (rst_n) begin
      if ($isunknown(event_hit)) fail("event_hit is unknown");
      else hit_events <= hit_events + event_hit[0] + event_hit[1];
    end else if (reset_seen && event_hit !== 2'b00) begin
      fail("event_hit is high in reset");
    end
  end

  function automatic int set_key(input logic [LINE_W-1:0] line);
    return int'(line[SET_W:0]);
  endfunction

  task automatic classify_lookup(input int slot, input logic [LINE_W-1:0] line);
    bit possible = !invalidate_fire && filled_cycle.exists(line);
    int key = set_key(line);
    int order;
    int later = 0;
    certain_hit[slot] = 1'b0;
    if (possible) begin
      order = filled_order[line];
      for (int k = order + 1; k < set_fills[key].size(); k++) begin
        if (set_fills[key][k] + FILL_SETTLE <= cycle) later++;
      end
      if (later >= 4 && order + 1 + later >= 8) possible = 1'b0;
      certain_hit[slot] = (cycle - filled_cycle[line] >= FILL_SETTLE) &&
          (set_fills[key].size() - 1 - order <= ((order < 3) ? 3 - order : (order == 3) ? 0 : 3));
    end
    if (possible) hits_possible++;
  endtask

  task automatic record_fill(input logic [LINE_W-1:0] line, input logic [MTAG_W-1:0] tag,
                             input logic [ERR_W-1:0] err);
    if (tag[`KN_MTAG_KIND] == `KN_MTAG_MSHR && err == `KN_MERR_OK && !bad_line(line)) begin
      filled_cycle[line] = cycle;
      filled_order[line] = set_fills[set_key(line)].size();
      set_fills[set_key(line)].push_back(cycle);
    end
  endtask

  task automatic forget_lines();
    filled_cycle.delete();
    filled_order.delete();
    set_fills.delete();
  endtask

  // Every lookup has been answered when this runs
  task automatic check_hits(input string where);
    if (hit_events < hits_certain || hit_events > hits_possible)
      fail($sformatf(
           "%s: %0d hit events, expected between %0d and %0d",
           where,
           hit_events,
           hits_certain,
           hits_possible
           ));
  endtask

  task automatic restart_hit_count();
    hit_events = 0;
    hits_possible = 0;
    hits_certain = 0;
  endtask

  // Directed tests know their hits exactly
  longint hit_mark = 0;

  task automatic expect_hits(input string where, input longint count);
    if (hit_events - hit_mark != count)
      fail($sformatf("%s: %0d hit events, expected %0d", where, hit_events - hit_mark, count));
  endtask

  function automatic bit return_failed(input int in);
    logic [DATA_W-1:0] data = s_fill_data[in*DATA_W+:DATA_W];
    return s_fill_err[in*ERR_W+:ERR_W] != `KN_MERR_OK || (|data[`KN_BKT_RSVD]);
  endfunction

  always @(posedge clk) begin
    lk_fire <= s_lk_valid & s_lk_ready;
    mem_fire <= m_mem_valid & m_mem_ready;
    entry_fire <= {dut.g_bank[1].bank.p0_lookup, dut.g_bank[0].bank.p0_lookup};
    rel_fire <= rel_valid;
    for (int bank = 0; bank < 2; bank++) begin
      mem_fire_line[bank] <= m_mem_line[bank*LINE_W+:LINE_W];
      mem_fire_tag[bank]  <= m_mem_tag[bank*MTAG_W+:MTAG_W];
      rel_fire_port[bank] <= rel_port[bank*2+:2];
    end
    fill_fire <= s_fill_valid & s_fill_ready;
    for (int in = 0; in < 2; in++) begin
      if (rst_n && s_fill_valid[in] && !s_fill_ready[in])
        fill_stalls_input[in] <= fill_stalls_input[in] + 1;
    end
    if (rst_n && (s_fill_valid & ~s_fill_ready) != 2'b00) fill_stalls <= fill_stalls + 1;
    if (rst_n) fills_taken <= fills_taken + $countones(s_fill_valid & s_fill_ready);
    if (rst_n && (s_fill_valid & s_fill_ready) == 2'b11) begin
      fill_pairs[$countones({s_fill_tag[`KN_MTAG_KIND] == `KN_MTAG_DIRECT,
                             s_fill_tag[MTAG_W+`KN_MTAG_KIND_LO+:2] == `KN_MTAG_DIRECT})] <=
          fill_pairs[$countones({s_fill_tag[`KN_MTAG_KIND] == `KN_MTAG_DIRECT,
                                 s_fill_tag[MTAG_W+`KN_MTAG_KIND_LO+:2] == `KN_MTAG_DIRECT})] + 1;
      if (return_failed(0) || return_failed(1)) fill_pairs[3] <= fill_pairs[3] + 1;
    end
  end

  // Paired slots: a fill beside a lookup, a fill write queued behind a hit,
  // a hit taking its line from a queued write or from the fill of its own
  // slot, and a lookup beside a fill of its own set
  longint paired_slots = 0;
  longint writes_queued = 0;
  longint hits_forwarded = 0;
  longint hits_forwarded_own = 0;
  longint same_set_pairs = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      paired_slots <= paired_slots + (dut.g_bank[0].bank.p0_fill && dut.g_bank[0].bank.p0_lookup) +
          (dut.g_bank[1].bank.p0_fill && dut.g_bank[1].bank.p0_lookup);
      writes_queued <= writes_queued + dut.g_bank[0].bank.data_array.push +
          dut.g_bank[1].bank.data_array.push;
      hits_forwarded <= hits_forwarded + (dut.g_bank[0].bank.p2_read && dut.g_bank[0].bank.data_array.forward) +
          (dut.g_bank[1].bank.p2_read && dut.g_bank[1].bank.data_array.forward);
      hits_forwarded_own <= hits_forwarded_own +
          (dut.g_bank[0].bank.p2_read && dut.g_bank[0].bank.p2_fill_write &&
           dut.g_bank[0].bank.data_array.fill_addr == dut.g_bank[0].bank.data_array.read_addr) +
          (dut.g_bank[1].bank.p2_read && dut.g_bank[1].bank.p2_fill_write &&
           dut.g_bank[1].bank.data_array.fill_addr == dut.g_bank[1].bank.data_array.read_addr);
      same_set_pairs <= same_set_pairs + (dut.g_bank[0].bank.p1_lookup_reg && dut.g_bank[0].bank.p1_same_set_reg) +
          (dut.g_bank[1].bank.p1_lookup_reg && dut.g_bank[1].bank.p1_same_set_reg);
    end
  end

  function automatic int pick_free_slot();
    int slot;
    int range = SLOTS;
    for (int attempt = 0; attempt < 8; attempt++) begin
      slot = $urandom_range(range - 1);
      if (!pending[slot] && !offered[slot]) return slot;
    end
    slot = $urandom_range(range - 1);
    for (int step = 0; step < range; step++) begin
      if (!pending[(slot+step)%range] && !offered[(slot+step)%range]) return (slot + step) % range;
    end
    return -1;
  endfunction

  task automatic drive_lookups();
    int slot;
    logic [LINE_W-1:0] line;
    for (int bank = 0; bank < 2; bank++) begin
      if (entry_fire[bank]) begin
        if (entry_queue[bank].size() == 0) begin
          fail($sformatf("bank %0d reserved a place with no lookup waiting", bank));
        end else begin
          slot = entry_queue[bank].pop_front();
          entered[slot] = 1'b1;
          accept_cycle[slot] = cycle;
          classify_lookup(slot, pending_line[slot]);
        end
      end
      if (lk_fire[bank]) begin
        slot = s_lk_slot[bank*SLOT_W+:SLOT_W];
        offered[slot] = 1'b0;
        pending[slot] = 1'b1;
        entered[slot] = 1'b0;
        pending_line[slot] = s_lk_line[bank*LINE_W+:LINE_W];
        entry_queue[bank].push_back(slot);
        if (entry_queue[bank].size() > 1)
          fail($sformatf("bank %0d took a lookup with its input register full", bank));
        pending_count++;
        lookups++;
      end
      if (!s_lk_valid[bank] || lk_fire[bank]) begin
        s_lk_valid[bank] = 1'b0;
        slot = -1;
        if (directed_line[bank].size() != 0) begin
          if (!pending[directed_slot[bank][0]] && !offered[directed_slot[bank][0]] &&
              port_room(port_of(directed_line[bank][0]))) begin
            slot = directed_slot[bank].pop_front();
            line = directed_line[bank].pop_front();
          end
        end else if ($urandom_range(99) < issue_rate[bank]) begin
          slot = pick_free_slot();
          line = make_line(bank, (set_base + $urandom_range(set_range - 1)) % SETS,
                           $urandom_range(tag_range - 1));
          if (!port_room(port_of(line))) slot = -1;
        end
        // The place is reserved as the lookup is picked, as kn_occ does
        if (slot >= 0) begin
          reserved[port_of(line)]++;
          reservation_count++;
          offered[slot] = 1'b1;
          s_lk_valid[bank] = 1'b1;
          s_lk_slot[bank*SLOT_W+:SLOT_W] = SLOT_W'(slot);
          s_lk_line[bank*LINE_W+:LINE_W] = line;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Responses: the right slot, lane, line and error, exactly once
  // ---------------------------------------------------------------------
  longint slverr_cycle[logic [LINE_W-1:0]];

  task automatic check_responses();
    int slot;
    logic [DATA_W-1:0] data;
    logic [ERR_W-1:0] err;
    logic [LINE_W-1:0] line;
    for (int lane = 0; lane < 2; lane++) begin
      if (m_rsp_valid[lane]) begin
        slot = m_rsp_slot[lane*SLOT_W+:SLOT_W];
        data = m_rsp_data[lane*DATA_W+:DATA_W];
        err  = m_rsp_err[lane*ERR_W+:ERR_W];
        line = pending_line[slot];
        responses++;
        if (slot[1] != lane) fail($sformatf("slot %0d answered on lane %0d", slot, lane));
        if (!pending[slot]) begin
          fail($sformatf("response for slot %0d, which has no lookup in flight", slot));
          continue;
        end
        case (err)
          `KN_MERR_OK: begin
            response_ok++;
            if (bad_line(line))
              fail($sformatf("line %h has reserved bits set but came back OK", line));
            else if (data !== line_data(line))
              fail($sformatf("slot %0d line %h: wrong data", slot, line));
          end
          `KN_MERR_SLVERR: begin
            response_slverr++;
            if (!slverr_cycle.exists(line) || slverr_cycle[line] < accept_cycle[slot])
              fail($sformatf(
                   "slot %0d line %h: SLVERR without a failed read since its lookup", slot, line));
          end
          `KN_MERR_FORMAT: begin
            response_format++;
            if (!bad_line(line)) fail($sformatf("line %h reported FORMAT but is clean", line));
          end
          default: fail($sformatf("slot %0d: error code %0d", slot, err));
        endcase
        if (certain_hit[slot]) hits_certain++;
        pending[slot] = 1'b0;
        pending_count--;
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Memory: random latency, any order, SLVERR, returns held on request
  // ---------------------------------------------------------------------
  // The cluster side: one request queue per port, whose places are taken by
  // queued reads plus reservations. The testbench picks lookups as kn_occ
  // does, so it reserves their places itself.
  typedef struct {
    logic [LINE_W-1:0] line;
    logic [MTAG_W-1:0] tag;
    longint due;
    bit held;
    bit queued;
    int port;
    longint id;
  } read_t;

  localparam PORTS = `KN_PORTS;
  localparam PORT_DEPTH = 8;
  localparam longint NOT_DUE = 64'h7fff_ffff_ffff_ffff;

  read_t reads[$];
  read_t offer[2];
  longint read_id = 0;
  longint port_queue[PORTS][$];
  int reserved[PORTS];
  bit port_blocked[PORTS];
  int port_rate = 100;
  int mem_ready_rate = 80;
  bit [1:0] mem_ready_hold = 2'b00;
  int fill_rate = 100;
  int latency_min = 1;
  int latency_max = 40;
  int slverr_rate = 0;  // per 1024 reads
  bit hold_returns = 1'b0;
  logic [LINE_W-1:0] slverr_line;
  bit slverr_line_set = 1'b0;
  longint reads_on_port[PORTS];
  longint reservation_count = 0;
  longint release_count = 0;
  longint reads_taken = 0;

  function automatic int port_of(input logic [LINE_W-1:0] line);
    int port = 0;
    for (int k = 0; k < LINE_W; k += 2) port ^= int'(line[k+:2]);
    return port;
  endfunction

  // Input b of the cache takes the MSHR returns of bank b and the direct
  // returns of lane b
  function automatic int input_of(input logic [MTAG_W-1:0] tag);
    return (tag[`KN_MTAG_KIND] == `KN_MTAG_MSHR) ? int'(tag[0]) : int'(tag[1]);
  endfunction

  function automatic bit mshr_read_open(input logic [MTAG_W-1:0] tag, input logic [LINE_W-1:0] line,
                                        output string why);
    foreach (reads[k]) begin
      if (reads[k].tag[`KN_MTAG_KIND] != `KN_MTAG_MSHR) continue;
      if (reads[k].tag == tag) begin
        why = "its MSHR already has a read in flight";
        return 1'b1;
      end
      if (reads[k].line == line) begin
        why = "its line already has an MSHR read in flight";
        return 1'b1;
      end
    end
    for (int in = 0; in < 2; in++) begin
      if (s_fill_valid[in] && offer[in].tag[`KN_MTAG_KIND] == `KN_MTAG_MSHR) begin
        if (offer[in].tag == tag || offer[in].line == line) begin
          why = "the same MSHR or line is returning now";
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic bit direct_read_open(input logic [MTAG_W-1:0] tag);
    foreach (reads[k]) if (reads[k].tag == tag) return 1'b1;
    return (s_fill_valid[0] && offer[0].tag == tag) || (s_fill_valid[1] && offer[1].tag == tag);
  endfunction

  task automatic take_read(input int bank);
    read_t read;
    string why;
    int slot;
    read.line = mem_fire_line[bank];
    read.tag = mem_fire_tag[bank];
    read.due = NOT_DUE;
    read.held = hold_returns;
    read.queued = 1'b1;
    read.port = port_of(read.line);
    read.id = read_id++;
    reads_taken++;
    reads_of_line[read.line] = reads_of_line.exists(read.line) ? reads_of_line[read.line] + 1 : 1;
    if (read.line[0] != bank) fail($sformatf("bank %0d read line %h of the other bank", bank, read.line));
    if (reserved[read.port] == 0)
      fail($sformatf("bank %0d read on port %0d with no place reserved", bank, read.port));
    else reserved[read.port]--;
    if (port_queue[read.port].size() >= PORT_DEPTH)
      fail($sformatf("port %0d queue overflows", read.port));
    case (read.tag[`KN_MTAG_KIND])
      `KN_MTAG_MSHR: begin
        mshr_reads++;
        if (read.tag[`KN_MTAG_INDEX] >= MSHRS) fail($sformatf("MSHR number %0d", read.tag[10:0]));
        if (mshr_read_open(read.tag, read.line, why))
          fail($sformatf("MSHR read of line %h: %s", read.line, why));
      end
      `KN_MTAG_DIRECT: begin
        direct_reads++;
        slot = read.tag[`KN_MTAG_INDEX];
        if (slot >= SLOTS || !pending[slot] || pending_line[slot] != read.line)
          fail($sformatf(
               "direct read of line %h for slot %0d, which does not wait for it", read.line, slot
               ));
        if (direct_read_open(read.tag)) fail($sformatf("second direct read for slot %0d", slot));
      end
      default: fail($sformatf("line read with tag kind %0d", read.tag[`KN_MTAG_KIND]));
    endcase
    port_queue[read.port].push_back(read.id);
    reads.push_back(read);
  endtask

  // A pick fits while the port's queue and reservations leave it one place
  // short of the depth, the last place being kept for 12-mer and sample reads
  function automatic bit port_room(input int port);
    return port_queue[port].size() + reserved[port] + 1 <= PORT_DEPTH - 1;
  endfunction

  task automatic drive_ports();
    longint id;
    for (int bank = 0; bank < 2; bank++) begin
      if (rel_fire[bank]) begin
        if (reserved[rel_fire_port[bank]] == 0)
          fail($sformatf("bank %0d gave back a place on port %0d it did not hold", bank,
                         rel_fire_port[bank]));
        else reserved[rel_fire_port[bank]]--;
        release_count++;
      end
    end
    for (int bank = 0; bank < 2; bank++) if (mem_fire[bank]) take_read(bank);
    // Each port sends one read a cycle on to the memory
    for (int port = 0; port < PORTS; port++) begin
      if (port_blocked[port] || port_queue[port].size() == 0) continue;
      if ($urandom_range(99) >= port_rate) continue;
      id = port_queue[port].pop_front();
      reads_on_port[port]++;
      foreach (reads[k]) begin
        if (reads[k].id == id) begin
          reads[k].queued = 1'b0;
          reads[k].due = cycle + $urandom_range(latency_max, latency_min);
        end
      end
    end
    for (int bank = 0; bank < 2; bank++)
      m_mem_ready[bank] = !mem_ready_hold[bank] && ($urandom_range(99) < mem_ready_rate);
  endtask

  task automatic drive_memory();
    int ready[$];
    int index;
    drive_ports();
    for (int in = 0; in < 2; in++) begin
      if (fill_fire[in] && s_fill_err[in*ERR_W+:ERR_W] == `KN_MERR_SLVERR)
        slverr_cycle[offer[in].line] = cycle;
      if (fill_fire[in]) record_fill(offer[in].line, offer[in].tag, s_fill_err[in*ERR_W+:ERR_W]);
      if (!s_fill_valid[in] || fill_fire[in]) begin
        s_fill_valid[in] = 1'b0;
        ready.delete();
        if ($urandom_range(99) < fill_rate) begin
          foreach (reads[k])
            if (!reads[k].held && reads[k].due <= cycle && input_of(reads[k].tag) == in)
              ready.push_back(k);
          if (ready.size() != 0) begin
            index = ready[$urandom_range(ready.size()-1)];
            offer[in] = reads[index];
            reads.delete(index);
            s_fill_valid[in] = 1'b1;
            s_fill_tag[in*MTAG_W+:MTAG_W] = offer[in].tag;
            if (($urandom_range(1023) < slverr_rate) ||
                (slverr_line_set && offer[in].line == slverr_line)) begin
              s_fill_err[in*ERR_W+:ERR_W]    = `KN_MERR_SLVERR;
              s_fill_data[in*DATA_W+:DATA_W] = {16{$urandom()}};
            end else begin
              s_fill_err[in*ERR_W+:ERR_W]    = `KN_MERR_OK;
              s_fill_data[in*DATA_W+:DATA_W] = line_data(offer[in].line);
            end
          end
        end
      end
    end
  endtask

  task automatic release_line(input logic [LINE_W-1:0] line);
    foreach (reads[k]) begin
      if (reads[k].line == line) begin
        reads[k].held = 1'b0;
        if (!reads[k].queued) reads[k].due = cycle;
      end
    end
  endtask

  task automatic release_all();
    foreach (reads[k]) reads[k].held = 1'b0;
  endtask

  // ---------------------------------------------------------------------
  // Main loop on the falling edge. Reset is held for four cycles; the
  // lookups queued meanwhile are offered in the first cycle after it.
  // ---------------------------------------------------------------------
  bit in_reset = 1'b1;
  bit reset_start = 1'b0;
  int reset_cycles = 0;
  logic [1:0] first_offer;

  task automatic clear_traffic();
    lookups -= pending_count;
    s_lk_valid   = 2'b00;
    s_fill_valid = 2'b00;
    foreach (pending[k]) begin
      pending[k] = 1'b0;
      offered[k] = 1'b0;
    end
    pending_count = 0;
    reads.delete();
    for (int port = 0; port < PORTS; port++) begin
      port_queue[port].delete();
      reserved[port] = 0;
      port_blocked[port] = 1'b0;
    end
    m_mem_ready = '0;
    reservation_count = 0;
    release_count = 0;
    reads_taken = 0;
    mem_ready_hold = 2'b00;
    for (int bank = 0; bank < 2; bank++) begin
      directed_line[bank].delete();
      directed_slot[bank].delete();
      entry_queue[bank].delete();
    end
  endtask

  always @(negedge clk) begin
    if (reset_start) begin
      reset_start = 1'b0;
      check_hits("before the reset");
      restart_hit_count();
      forget_lines();
      rst_n = 1'b0;
      in_reset = 1'b1;
      reset_cycles = 0;
      clear_traffic();
    end else if (in_reset) begin
      reset_cycles++;
      if (s_lk_ready != 2'b00 || m_rsp_valid != 2'b00 || m_mem_valid != 2'b00 || s_fill_ready != 2'b00 ||
          rel_valid != 2'b00)
        fail("a valid or ready output is high in reset");
      if (reset_cycles == 4) begin
        rst_n = 1'b1;
        in_reset = 1'b0;
        drive_ports();
        drive_lookups();
        first_offer = s_lk_valid;
      end
    end else begin
      if (pending_count != 0 || reads.size() != 0 || s_fill_valid != 2'b00) begin
        if (!busy) fail("busy is low with lookups or reads in flight");
      end
      drive_lookups();
      check_responses();
      if (invalidate_fire) forget_lines();
      drive_memory();
    end
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Everything answered and returned, then busy must fall
  task automatic drain(input int limit = 20000);
    int waited = 0;
    issue_rate   = '{0, 0};
    hold_returns = 1'b0;
    mem_ready_hold = 2'b00;
    for (int port = 0; port < PORTS; port++) port_blocked[port] = 1'b0;
    release_all();
    while (pending_count != 0 || reads.size() != 0 || s_fill_valid != 2'b00 || s_lk_valid != 2'b00 ||
           directed_line[0].size() != 0 || directed_line[1].size() != 0) begin
      @(negedge clk);
      if (++waited > limit) begin
        $display("TEST FAILED: watchdog, %0d lookups unanswered, %0d reads in flight",
                 pending_count, reads.size());
        $error("watchdog");
        $finish;
      end
    end
    waited = 0;
    while (busy) begin
      @(negedge clk);
      if (++waited > 50) begin
        fail("busy stays high with nothing in flight");
        break;
      end
    end
    check_hits("drained");
    wait_cycles(2);
    if (reservation_count != release_count + reads_taken)
      fail($sformatf("drained: %0d places reserved, %0d given back and %0d used by reads",
                     reservation_count, release_count, reads_taken));
    for (int port = 0; port < PORTS; port++)
      if (reserved[port] != 0)
        fail($sformatf("drained: %0d places still reserved on port %0d", reserved[port], port));
  endtask

  task automatic new_index(input int bad);
    drain();
    generation++;
    bad_rate = bad;
    forced_bad.delete();
    slverr_line_set = 1'b0;
    invalidate = 1'b1;
    @(negedge clk);
    invalidate = 1'b0;
  endtask

  task automatic reset_counts();
    mshr_reads = 0;
    direct_reads = 0;
    response_ok = 0;
    response_slverr = 0;
    response_format = 0;
    reads_of_line.delete();
  endtask

  task automatic directed(input logic [LINE_W-1:0] line, input int slot);
    directed_line[line[0]].push_back(line);
    directed_slot[line[0]].push_back(slot);
  endtask

  task automatic wait_accepted();
    while (directed_line[0].size() != 0 || directed_line[1].size() != 0 || s_lk_valid != 2'b00)
      @(negedge clk);
    wait_cycles(8);
    while (m_mem_valid != 2'b00) @(negedge clk);
    wait_cycles(8);
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------

  // One line asked for by many slots while its read is held: one DRAM read
  task automatic test_storm(input int mode);
    logic [LINE_W-1:0] line;
    int count = (SLOTS < 128) ? SLOTS : 128;
    new_index(0);
    line = make_line($urandom_range(1), $urandom_range(SETS - 1), 1000 + mode);
    if (mode == 2) forced_bad[line] = 1'b1;
    if (mode == 1) begin
      slverr_line = line;
      slverr_line_set = 1'b1;
    end
    reset_counts();
    hit_mark = hit_events;
    hold_returns = 1'b1;
    for (int slot = 0; slot < count; slot++) directed(line, slot);
    wait_accepted();
    if (mshr_reads != 1 || direct_reads != 0)
      fail($sformatf(
           "storm of %0d: %0d MSHR and %0d direct reads, expected one MSHR read",
           count,
           mshr_reads,
           direct_reads
           ));
    drain();
    case (mode)
      0: if (response_ok != count) fail($sformatf("storm: %0d OK of %0d", response_ok, count));
      1:
      if (response_slverr != count)
        fail($sformatf("storm: %0d SLVERR of %0d", response_slverr, count));
      default:
      if (response_format != count)
        fail($sformatf("storm: %0d FORMAT of %0d", response_format, count));
    endcase
    // A failed line is never cached
    slverr_line_set = 1'b0;
    reset_counts();
    directed(line, 0);
    drain();
    if (mshr_reads != ((mode == 0) ? 0 : 1))
      fail($sformatf("storm mode %0d: lookup after the storm made %0d reads", mode, mshr_reads));
    expect_hits($sformatf("storm mode %0d", mode), (mode == 0) ? 1 : 0);
    $display("storm mode %0d: %0d targets on one line, passed", mode, count);
  endtask

  // More lines than MSHRs: the rest go direct, merges still merge, and
  // direct reads leave nothing in the cache. Walk slots may take every MSHR.
  task automatic test_exhaust();
    logic [LINE_W-1:0] line;
    int count = BANK_MSHRS + 6;
    int slot = WALK;
    new_index(0);
    reset_counts();
    hold_returns = 1'b1;
    for (int k = 0; k < count; k++) directed(make_line(0, k % SETS, 50 + k), slot++);
    wait_accepted();
    if (mshr_reads != BANK_MSHRS || direct_reads != count - BANK_MSHRS)
      fail(
          $sformatf(
          "exhaustion: %0d MSHR and %0d direct reads for %0d lines", mshr_reads, direct_reads, count
          ));
    // A second lookup of an MSHR line merges; one of a direct line goes direct again
    directed(make_line(0, 0, 50), slot++);
    directed(make_line(0, (count - 1) % SETS, 50 + count - 1), slot++);
    wait_accepted();
    if (mshr_reads != BANK_MSHRS || direct_reads != count - BANK_MSHRS + 1)
      fail($sformatf("exhaustion merge: %0d MSHR and %0d direct reads", mshr_reads, direct_reads));
    drain();
    // Lines that went direct were not filled
    reset_counts();
    hit_mark = hit_events;
    for (int k = 0; k < count; k++) directed(make_line(0, k % SETS, 50 + k), WALK + k);
    drain();
    expect_hits("exhaustion", BANK_MSHRS);
    for (int k = 0; k < count; k++) begin
      line = make_line(0, k % SETS, 50 + k);
      if (k < BANK_MSHRS && reads_of_line.exists(line))
        fail($sformatf("exhaustion: filled line %h read again", line));
      if (k >= BANK_MSHRS && !reads_of_line.exists(line))
        fail($sformatf("exhaustion: direct line %h was cached", line));
    end
    $display("exhaustion: %0d MSHRs per bank, passed", BANK_MSHRS);
  endtask

  // A group of walks on one line: with every MSHR busy each member is read
  // directly, and with one MSHR free the group costs one read
  task automatic test_walk_group();
    int bank = $urandom_range(1);
    int group = (SLOTS / 2 < 40) ? SLOTS / 2 - BANK_MSHRS : 32;
    logic [LINE_W-1:0] line = make_line(bank, 1 % SETS, 900);
    for (int busy_mshrs = 0; busy_mshrs < 2; busy_mshrs++) begin
      new_index(0);
      reset_counts();
      hold_returns = 1'b1;
      if (busy_mshrs == 1) begin
        for (int k = 0; k < BANK_MSHRS; k++)
          directed(make_line(bank, k % SETS, 800 + k), WALK + k);
        wait_accepted();
      end
      for (int k = 0; k < group; k++) directed(line, WALK + BANK_MSHRS + k);
      wait_accepted();
      drain();
      if (reads_of_line[line] != ((busy_mshrs == 1) ? group : 1))
        fail($sformatf("walk group: %0d reads for a group of %0d with %s", reads_of_line[line],
                       group, (busy_mshrs == 1) ? "every MSHR busy" : "an MSHR free"));
    end
    $display("walk group: %0d walks on one line, one read with an MSHR free, passed", group);
  endtask

  function automatic int refused_count();
    return dut.g_bank[0].bank.chk.search_refused + dut.g_bank[1].bank.chk.search_refused;
  endfunction

  function automatic int reserved_count();
    return dut.g_bank[0].bank.chk.walk_reserved + dut.g_bank[1].bank.chk.walk_reserved;
  endfunction

  // The reserve: search misses leave the last RESERVE free MSHRs of a bank
  // to walk misses, walk misses take any free MSHR, and a lookup of a line in
  // flight merges whatever its kind
  task automatic test_reserve();
    int bank = $urandom_range(1);
    int search_lines = BANK_MSHRS - RESERVE;
    int refused_before = refused_count();
    int reserved_before = reserved_count();
    longint expect_mshr;
    longint expect_direct;
    new_index(0);
    reset_counts();
    hit_mark = hit_events;
    hold_returns = 1'b1;

    // Search misses on as many lines as the bank has MSHRs
    for (int k = 0; k < BANK_MSHRS; k++) directed(make_line(bank, k % SETS, 300 + k), k);
    wait_accepted();
    if (mshr_reads != search_lines || direct_reads != RESERVE)
      fail($sformatf(
           "reserve, search misses: %0d MSHR and %0d direct reads, expected %0d and %0d",
           mshr_reads,
           direct_reads,
           search_lines,
           RESERVE
           ));

    // Merges of both kinds into a search line, with the reserve still free
    if (search_lines > 0) begin
      directed(make_line(bank, 0, 300), BANK_MSHRS);
      directed(make_line(bank, 0, 300), WALK);
      wait_accepted();
    end

    // Walk misses take the reserved MSHRs, then find none
    for (int k = 0; k < RESERVE + 1; k++)
      directed(make_line(bank, k % SETS, 400 + k), WALK + 1 + k);
    wait_accepted();
    expect_mshr   = BANK_MSHRS;
    expect_direct = RESERVE + 1;
    if (mshr_reads != expect_mshr || direct_reads != expect_direct)
      fail($sformatf(
           "reserve, walk misses: %0d MSHR and %0d direct reads, expected %0d and %0d",
           mshr_reads,
           direct_reads,
           expect_mshr,
           expect_direct
           ));

    // With every MSHR busy, merges of both kinds into a walk line and into a
    // search line still merge, and a new search line goes direct
    if (RESERVE > 0) begin
      directed(make_line(bank, 0, 400), BANK_MSHRS + 1);
      directed(make_line(bank, 0, 400), WALK + RESERVE + 2);
    end
    if (search_lines > 0) begin
      directed(make_line(bank, (search_lines - 1) % SETS, 300 + search_lines - 1), BANK_MSHRS + 2);
      directed(make_line(bank, (search_lines - 1) % SETS, 300 + search_lines - 1),
               WALK + RESERVE + 3);
    end
    directed(make_line(bank, 1 % SETS, 500), BANK_MSHRS + 3);
    wait_accepted();
    expect_direct++;
    if (mshr_reads != expect_mshr || direct_reads != expect_direct)
      fail($sformatf(
           "reserve, merges with every MSHR busy: %0d MSHR and %0d direct reads, expected %0d and %0d",
           mshr_reads,
           direct_reads,
           expect_mshr,
           expect_direct
           ));
    drain();

    // Exactly the MSHR lines were cached
    reset_counts();
    for (int k = 0; k < search_lines; k++) directed(make_line(bank, k % SETS, 300 + k), k);
    for (int k = 0; k < RESERVE; k++) directed(make_line(bank, k % SETS, 400 + k), WALK + 1 + k);
    drain();
    expect_hits("reserve", BANK_MSHRS);
    if (mshr_reads + direct_reads != 0)
      fail($sformatf("reserve: %0d reads for lines that were filled", mshr_reads + direct_reads));

    // With the MSHRs free again, a search miss allocates
    reset_counts();
    if (search_lines > 0) begin
      directed(make_line(bank, 2 % SETS, 600), 0);
      drain();
      if (mshr_reads != 1 || direct_reads != 0)
        fail($sformatf(
             "reserve, search miss after the drain: %0d MSHR and %0d direct reads",
             mshr_reads,
             direct_reads
             ));
    end

    if (RESERVE > 0 && refused_count() == refused_before)
      fail("no search miss was refused at the reserve");
    if (RESERVE > 0 && reserved_count() == reserved_before)
      fail("no walk miss took a reserved MSHR");
    $display("reserve: %0d of %0d MSHRs per bank kept for walks, passed", RESERVE, BANK_MSHRS);
  endtask

  // A fill into a full set while one of its lines is hit every cycle, for
  // each line and several arrival offsets; the victim is the way under the
  // hits in some of them
  task automatic test_same_set();
    int bank = $urandom_range(1);
    int set = $urandom_range(SETS - 1);
    int covered_before = dut.g_bank[0].bank.chk.victim_in_flight +
        dut.g_bank[1].bank.chk.victim_in_flight;
    for (int target = 0; target < 4; target++) begin
      for (int offset = 0; offset < 6; offset++) begin
        logic [LINE_W-1:0] incoming = make_line(bank, set, 4 + offset);
        new_index(0);
        for (int t = 0; t < 4; t++) begin
          directed(make_line(bank, set, t), t);
          drain();
        end
        hold_returns = 1'b1;
        directed(incoming, 0);
        wait_accepted();
        for (int k = 0; k < 16; k++) directed(make_line(bank, set, target), 4 + k);
        wait_cycles(offset);
        release_line(incoming);
        drain();
      end
    end
    if (dut.g_bank[0].bank.chk.victim_in_flight + dut.g_bank[1].bank.chk.victim_in_flight ==
        covered_before)
      fail("no fill chose a victim that a hit in flight was reading");
    $display(
        "same-set fills: %0d fills took a way under a hit in flight, passed",
        dut.g_bank[0].bank.chk.victim_in_flight + dut.g_bank[1].bank.chk.victim_in_flight - covered_before);
  endtask

  // Both banks answer slots of one lane for many cycles in a row
  task automatic test_one_lane();
    int slot;
    new_index(0);
    for (int bank = 0; bank < 2; bank++)
      for (int t = 0; t < 4; t++) begin
        directed(make_line(bank, 0, t), 4 * bank + t);
        drain();
      end
    reset_counts();
    hit_mark = hit_events;
    for (int lane = 0; lane < 2; lane++) begin
      for (int k = 0; k < 200; k++) begin
        // slots with bit 1 equal to the lane, spread over the slot space
        slot = ((k % (SLOTS / 4)) * 4) | (lane << 1) | (k & 1);
        directed(make_line(k & 1, 0, (k / 2) % 4), slot);
      end
      drain();
    end
    if (mshr_reads != 0 || response_ok != 400)
      fail($sformatf("one-lane hits: %0d OK answers and %0d reads", response_ok, mshr_reads));
    expect_hits("one-lane hits", 400);
    $display("one-lane hits from both banks: passed");
  endtask

  // Lookups of a line every cycle across its fill: those ahead of the fill
  // merge, those behind it hit, and the line is read once
  task automatic test_fill_then_hit();
    logic [LINE_W-1:0] line;
    int slots = (SLOTS < 64) ? SLOTS : 64;
    for (int offset = 0; offset < 4; offset++) begin
      new_index(0);
      line = make_line($urandom_range(1), $urandom_range(SETS - 1), 7);
      reset_counts();
      hold_returns = 1'b1;
      directed(line, 0);
      wait_accepted();
      for (int slot = 1; slot < slots; slot++) directed(line, slot);
      wait_cycles(offset + 2);
      release_line(line);
      drain();
      if (reads_of_line[line] != 1)
        fail($sformatf("line %h read %0d times", line, reads_of_line[line]));
    end
    if (dut.g_bank[0].bank.chk.merge_then_close + dut.g_bank[1].bank.chk.merge_then_close == 0)
      fail("no merge came right ahead of the fill that closed its chain");
    $display("lookups across a fill: passed");
  endtask

  // Many lines return at once into full fill buffers while they are looked
  // up again: the lookups merge, and every line is read once
  task automatic test_queued_fills();
    int lines = (BANK_MSHRS < 12) ? BANK_MSHRS : 12;
    int slot = WALK;
    longint stalls_before = fill_stalls;
    new_index(0);
    reset_counts();
    hold_returns = 1'b1;
    for (int k = 0; k < lines; k++)
      for (int bank = 0; bank < 2; bank++) directed(make_line(bank, k % SETS, 200 + k), slot++);
    wait_accepted();
    fill_rate = 100;
    release_all();
    for (int round = 0; round < 3; round++)
      for (int k = 0; k < lines; k++)
        for (int bank = 0; bank < 2; bank++) directed(make_line(bank, k % SETS, 200 + k), slot++);
    drain();
    foreach (reads_of_line[line])
      if (reads_of_line[line] != 1)
        fail($sformatf("line %h read %0d times", line, reads_of_line[line]));
    // More returns than fill-buffer entries must have met a full buffer
    if (lines > 4 && fill_stalls == stalls_before)
      fail("line returns never met a full fill buffer");
    $display("queued fills with merges: %0d lines, %0d cycles of return backpressure, passed",
             2 * lines, fill_stalls - stalls_before);
  endtask

  // Misses on a line while its fill answers a chain of three, with the line
  // good and failed
  task automatic test_chain_merge();
    logic [LINE_W-1:0] line;
    for (int mode = 0; mode < 2; mode++) begin
      for (int offset = 0; offset < 4; offset++) begin
        new_index(0);
        line = make_line($urandom_range(1), $urandom_range(SETS - 1), 9);
        if (mode == 1) begin
          slverr_line = line;
          slverr_line_set = 1'b1;
        end
        reset_counts();
        hold_returns = 1'b1;
        for (int slot = 0; slot < 3; slot++) directed(line, slot);
        wait_accepted();
        release_line(line);
        wait_cycles(offset);
        for (int slot = 3; slot < 12; slot++) directed(line, slot);
        drain();
        if (mode == 0 && reads_of_line[line] != 1)
          fail($sformatf("good line %h read %0d times", line, reads_of_line[line]));
      end
    end
    slverr_line_set = 1'b0;
    $display("misses during a chain: passed");
  endtask

  // Returns on both inputs at once: a burst of misses held at the memory,
  // the first to MSHRs and the rest direct, then released together. Slots
  // are taken from one lane only when lane0 is set.
  task automatic fill_burst(input int count, input bit lane0, output real rate);
    int slot = 0;
    longint fills_before;
    longint start;
    new_index(bad_rate);
    reset_counts();
    hold_returns = 1'b1;
    for (int k = 0; k < count; k++) begin
      if (lane0 && slot[1]) slot += 2;
      directed(make_line(k % 2, (k / 2) % SETS, 300 + k / (2 * SETS)), slot++);
    end
    wait_accepted();
    fills_before = fills_taken;
    start = cycle;
    release_all();
    while (reads.size() != 0 || s_fill_valid != 2'b00) @(negedge clk);
    rate = real'(fills_taken - fills_before) / real'(cycle - start);
    drain();
  endtask

  // Two returns a cycle in every pairing of kinds, with SLVERR and FORMAT
  task automatic test_fill_pairs();
    int count = (WALK < 320) ? WALK : 320;
    real rate;
    longint pairs_before[4];
    pairs_before = fill_pairs;
    bad_rate = 60;
    slverr_rate = 120;
    fill_burst(MSHRS - 2 * RESERVE, 1'b0, rate);
    // Two MSHR returns meet in one cycle only when their random latencies
    // line up, which some seeds never give, so the MSHR burst is tried again
    for (int attempt = 1; attempt < 4 && WALK >= 64 && fill_pairs[0] == pairs_before[0]; attempt++)
      fill_burst(MSHRS - 2 * RESERVE, 1'b0, rate);
    fill_burst(count, 1'b0, rate);
    bad_rate = 0;
    slverr_rate = 0;
    new_index(0);
    $display("fill pairs: %0d MSHR and MSHR, %0d MSHR and direct, %0d direct and direct, %0d with an error",
             fill_pairs[0] - pairs_before[0], fill_pairs[1] - pairs_before[1],
             fill_pairs[2] - pairs_before[2], fill_pairs[3] - pairs_before[3]);
    // A small cache sends too few reads to be sure of every pairing
    if (WALK >= 64)
      for (int k = 0; k < 4; k++)
        if (fill_pairs[k] == pairs_before[k])
          fail($sformatf("fill pairs: no cycle with two returns of pairing %0d", k));
    $display("fill pairs: passed");
  endtask

  // Direct returns all of lane 0: lane 0 of the switch is the bottleneck, so
  // at full size input 0 must meet a full direct buffer
  task automatic test_direct_backpressure();
    int count = (WALK < 320) ? WALK / 2 : 320;
    real rate;
    longint stalls_before[2];
    stalls_before = fill_stalls_input;
    fill_burst(count, 1'b1, rate);
    $display("direct backpressure: %0d and %0d cycles refused on inputs 0 and 1, %.2f returns a cycle",
             fill_stalls_input[0] - stalls_before[0], fill_stalls_input[1] - stalls_before[1], rate);
`ifdef OCACHE_FULL
    if (fill_stalls_input[0] == stalls_before[0])
      fail("direct backpressure: input 0 never met a full direct buffer");
`endif
    $display("direct backpressure: passed");
  endtask

  // Return rate: MSHR returns alone, then a burst that is mostly direct, as
  // in the locate mix
  task automatic test_fill_rate();
    real mshr_rate;
    real mixed_rate;
    fill_burst(MSHRS - 2 * RESERVE, 1'b0, mshr_rate);
    fill_burst((WALK < 512) ? WALK : 512, 1'b0, mixed_rate);
    $display("fill rate: %.2f returns a cycle with MSHR returns only, %.2f with %0d MSHR and %0d direct reads",
             mshr_rate, mixed_rate, mshr_reads, direct_reads);
`ifdef OCACHE_FULL
    if (mshr_rate < 1.4)
      fail($sformatf("fill rate: %.2f returns a cycle with MSHR returns only, below 1.4", mshr_rate));
    if (mixed_rate < 1.4) fail($sformatf("fill rate: %.2f returns a cycle, below 1.4", mixed_rate));
`endif
    $display("fill rate: passed");
  endtask

  // Invalidate: nothing of the old index survives
  task automatic test_invalidate();
    longint reads_before;
    tag_range  = 6;
    set_base   = 0;
    set_range  = 2;
    issue_rate = '{60, 60};
    wait_cycles(400);
    new_index(0);
    reset_counts();
    tag_range  = 6;
    issue_rate = '{60, 60};
    wait_cycles(400);
    drain();
    if (mshr_reads == 0) fail("no line was read after the invalidate");
    // A lookup in the cycle of the invalidate misses too
    for (int t = 0; t < 2; t++) directed(make_line(0, 0, t), t);
    drain();
    generation++;
    reset_counts();
    hit_mark   = hit_events;
    invalidate = 1'b1;
    directed(make_line(0, 0, 0), 0);
    @(negedge clk);
    invalidate = 1'b0;
    drain();
    if (mshr_reads != 1) fail($sformatf("lookup with the invalidate made %0d reads", mshr_reads));
    expect_hits("lookup with the invalidate", 0);
    $display("invalidate: passed");
  endtask

  // Random traffic in several mixes
  task automatic test_random(input int cycles, input int mix);
    case (mix)
      0: begin  // few lines, hits and merges
        tag_range = 8;
        set_base = 0;
        set_range = 2;
        issue_rate = '{70, 70};
        latency_min = 1;
        latency_max = 30;
        slverr_rate = 0;
      end
      1: begin  // set conflicts, evictions under pending hits
        tag_range = 12;
        set_base = $urandom_range(SETS - 1);
        set_range = 1;
        issue_rate = '{75, 75};
        latency_min = 1;
        latency_max = 20;
        slverr_rate = 20;
      end
      2: begin  // wide, mostly misses, long latency
        tag_range = 4096;
        set_base = 0;
        set_range = SETS;
        issue_rate = '{50, 50};
        latency_min = 50;
        latency_max = 300;
        slverr_rate = 10;
      end
      default: begin  // everything, with slow memory acceptance and returns
        tag_range = 16;
        set_base = 0;
        set_range = SETS;
        issue_rate = '{80, 80};
        latency_min = 1;
        latency_max = 100;
        slverr_rate = 30;
        mem_ready_rate = 40;
        fill_rate = 50;
      end
    endcase
    wait_cycles(cycles);
    drain(40000);
    mem_ready_rate = 80;
    fill_rate = 100;
    slverr_rate = 0;
    latency_min = 1;
    latency_max = 40;
    $display("random mix %0d: %0d lookups, %0d MSHR and %0d direct reads so far", mix, lookups,
             mshr_reads, direct_reads);
    $display("random mix %0d: %0d hit events, between %0d and %0d expected", mix, hit_events,
             hits_certain, hits_possible);
  endtask

  // Lookup rate when every lookup hits
  task automatic test_hit_rate();
    longint start_lookups;
    longint start_cycle;
    real rate;
    new_index(0);
    tag_range  = 4;
    set_base   = 0;
    set_range  = 1;
    issue_rate = '{100, 100};
    wait_cycles(200);
    start_lookups = lookups;
    start_cycle   = cycle;
    hit_mark      = hit_events;
    wait_cycles(2000);
    rate = real'(lookups - start_lookups) / real'(cycle - start_cycle);
    start_lookups = lookups - start_lookups;
    drain();
    // The lines were all filled in the warm-up, so every lookup of the window
    // hits. The count also takes the events of the few lookups accepted just
    // before the window and of those still offered when it closed.
    if (hit_events - hit_mark < start_lookups || hit_events - hit_mark > start_lookups + 12)
      fail($sformatf(
           "hit rate: %0d hit events for %0d lookups", hit_events - hit_mark, start_lookups));
    $display("hit rate: %0.2f lookups per cycle on two banks", rate);
    if (rate < 1.5) fail($sformatf("hit lookups %0.2f per cycle, below 1.5", rate));
  endtask

  // Miss rate: lookups of lines that are never cached yet, so that the
  // cache alone limits the line reads issued per cycle. At full size the
  // issue rate of the two banks is measured first with the returns held,
  // over a window short enough for the free slots. Then the returns flow,
  // most misses take an MSHR and every MSHR read comes back as a fill
  // beside the lookups. Both must reach 1.4 at full size, and the flowing
  // run 0.75, the port rate of the requirements, at the small sizes.
  task automatic miss_window(input int cycles, output real rate);
    longint start_reads;
    longint start_mshr;
    longint start_cycle;
    longint port_start[PORTS];
    start_reads = mshr_reads + direct_reads;
    start_mshr  = mshr_reads;
    start_cycle = cycle;
    port_start  = reads_on_port;
    wait_cycles(cycles);
    rate = real'(mshr_reads + direct_reads - start_reads) / real'(cycle - start_cycle);
    $display("miss rate: per port %0d %0d %0d %0d reads in %0d cycles, %0d of them MSHR reads",
             reads_on_port[0] - port_start[0], reads_on_port[1] - port_start[1],
             reads_on_port[2] - port_start[2], reads_on_port[3] - port_start[3],
             cycle - start_cycle, mshr_reads - start_mshr);
  endtask

  task automatic test_miss_rate();
    real rate;
    real mshr_share;
    longint start_mshr;
    longint start_direct;
    new_index(0);
    tag_range = 1 << 20;
    set_base = 0;
    set_range = SETS;
    mem_ready_rate = 100;
    if (WALK >= 1024) begin
      hold_returns = 1'b1;
      issue_rate = '{100, 100};
      wait_cycles(50);
      miss_window(400, rate);
      issue_rate = '{0, 0};
      drain();
      $display("miss rate, returns held: %0.2f line reads per cycle", rate);
      if (rate < 1.4) fail($sformatf("line reads %0.2f per cycle with returns held, below 1.4", rate));
    end
    latency_min = 10;
    latency_max = 30;
    issue_rate = '{100, 100};
    wait_cycles(400);
    miss_window(3000, rate);
    drain();
    mem_ready_rate = 80;
    latency_min = 1;
    latency_max = 40;
    $display("miss rate: %0.2f line reads per cycle", rate);
    if (rate < 0.75) fail($sformatf("line reads %0.2f per cycle, below 0.75", rate));
`ifdef OCACHE_FULL
    if (rate < 1.4) fail($sformatf("line reads %0.2f per cycle with fills returning, below 1.4", rate));
    // With a short memory latency and lookups offered 75% of cycles, which
    // the two return inputs can carry, the MSHRs free up before they run
    // out, so nearly every miss allocates one and is filled
    latency_min = 1;
    latency_max = 6;
    mem_ready_rate = 100;
    issue_rate = '{75, 75};
    wait_cycles(400);
    start_mshr = mshr_reads;
    start_direct = direct_reads;
    miss_window(3000, rate);
    drain();
    mshr_share = real'(mshr_reads - start_mshr) /
        real'(mshr_reads - start_mshr + direct_reads - start_direct);
    $display("miss rate, short latency: %0.2f line reads per cycle, %0.3f of them MSHR reads", rate,
             mshr_share);
    if (rate < 1.4) fail($sformatf("line reads %0.2f per cycle at short latency, below 1.4", rate));
    mem_ready_rate = 80;
    latency_min = 1;
    latency_max = 40;
`endif
  endtask

  // One port's queue held full: lookups for the other ports, hits and fills
  // go on, and the lookup for the full port waits at the bank's input
  function automatic logic [LINE_W-1:0] line_on_port(input int bank, input int port,
                                                     input int set, input int tag);
    logic [LINE_W-1:0] line;
    for (int t = tag; ; t++) begin
      line = make_line(bank, set, t);
      if (port_of(line) == port) return line;
    end
  endfunction

  // Every MSHR taken and one port's queue held full: a lookup for the full
  // port is not picked, the other ports' walk misses go on as direct reads,
  // hits go on, and every place comes back once the port drains
  task automatic test_port_full();
    int full = $urandom_range(PORTS - 1);
    int slot = 0;
    int walk = WALK;
    int tag = 700;
    int blocked;
    longint reads_before;
    logic [LINE_W-1:0] hit_line;
    new_index(0);
    hit_line = line_on_port(1, (full + 1) % PORTS, 0, 690);
    directed(hit_line, slot++);
    drain();
    reset_counts();
    hit_mark = hit_events;
    hold_returns = 1'b1;
    port_blocked[full] = 1'b1;
    // Search misses take what they may, walk misses the walk reserve
    for (int bank = 0; bank < 2; bank++) begin
      for (int m = 0; m < BANK_MSHRS; m++) begin
        directed(line_on_port(bank, (full + 1 + m % 3) % PORTS, (m + 1) % SETS, tag), slot++);
        tag += 3;
      end
      for (int m = 0; m < RESERVE; m++) begin
        directed(line_on_port(bank, (full + 1 + m % 3) % PORTS, (m + 2) % SETS, tag), walk++);
        tag += 3;
      end
    end
    wait_accepted();
    if (!(&dut.g_bank[0].bank.mshr_valid) || !(&dut.g_bank[1].bank.mshr_valid))
      fail("port full: not every MSHR is taken");
    // Walk misses fill the full port up to the place that picks leave free
    for (int k = 0; k < PORT_DEPTH - 1; k++) begin
      directed(line_on_port(k % 2, full, (k + 3) % SETS, tag), walk++);
      tag += 3;
    end
    wait_accepted();
    if (port_queue[full].size() != PORT_DEPTH - 1)
      fail($sformatf("port full: %0d reads queued on the full port", port_queue[full].size()));
    // The next lookup for it waits with its requester, and bank 1 goes on
    blocked = walk;
    directed(line_on_port(0, full, 4 % SETS, tag), walk++);
    tag += 3;
    reads_before = mshr_reads + direct_reads;
    for (int k = 0; k < 8; k++) begin
      directed(line_on_port(1, (full + 1 + k % 3) % PORTS, (k + 5) % SETS, tag), walk++);
      tag += 3;
    end
    directed(hit_line, slot++);
    wait_cycles(150);
    if (offered[blocked] || pending[blocked]) fail("port full: lookup for the full port was picked");
    if (directed_line[1].size() != 0) fail("port full: the other bank stalled");
    if (mshr_reads + direct_reads - reads_before < 8)
      fail($sformatf("port full: only %0d reads for the other ports",
                     mshr_reads + direct_reads - reads_before));
    if (hit_events - hit_mark != 1) fail("port full: the hit did not go on");
    port_blocked[full] = 1'b0;
    drain();
    $display("port %0d held full with every MSHR taken: other ports and hits went on, passed",
             full);
  endtask

  // m_mem_ready low for long stretches on one bank: the other bank's reads
  // go on, the held bank's hits too, and nothing is lost
  task automatic test_mem_ready();
    int slot = 0;
    longint reads_before;
    new_index(0);
    for (int bank = 0; bank < 2; bank++) begin
      directed(make_line(bank, 0, 950), slot++);
      drain();
    end
    reset_counts();
    hit_mark = hit_events;
    for (int held = 0; held < 2; held++) begin
      mem_ready_hold[held] = 1'b1;
      for (int k = 0; k < 10; k++) directed(make_line(held, (k + 1) % SETS, 960 + k), slot++);
      for (int k = 0; k < 10; k++) directed(make_line(1 - held, (k + 1) % SETS, 980 + k), slot++);
      directed(make_line(held, 0, 950), slot++);
      wait_cycles(200);
      if (reads_of_line.exists(make_line(held, 1, 960)))
        fail($sformatf("m_mem_ready: bank %0d read while held", held));
      for (int k = 0; k < 10; k++)
        if (!reads_of_line.exists(make_line(1 - held, (k + 1) % SETS, 980 + k)))
          fail($sformatf("m_mem_ready: bank %0d stalled behind bank %0d", 1 - held, held));
      mem_ready_hold[held] = 1'b0;
      drain();
    end
    expect_hits("m_mem_ready", 2);
    $display("m_mem_ready held low per bank: passed");
  endtask

  // Reset in mid-traffic, and a lookup in the first cycle after it
  task automatic test_reset();
    tag_range = 16;
    set_base = 0;
    set_range = SETS;
    issue_rate = '{80, 80};
    latency_min = 1;
    latency_max = 60;
    slverr_rate = 20;
    wait_cycles(300 + $urandom_range(200));
    issue_rate  = '{0, 0};
    slverr_rate = 0;
    generation++;
    reset_start = 1'b1;
    @(negedge clk);
    reset_counts();
    directed(make_line(0, 0, 0), 0);
    directed(make_line(1, 0, 0), 4);
    while (in_reset) @(negedge clk);
    hit_mark = hit_events;
    if (first_offer != 2'b11) fail("no lookup offered in the first cycle after reset");
    drain();
    if (mshr_reads != 2) fail($sformatf("%0d reads after reset, expected 2", mshr_reads));
    expect_hits("after reset", 0);
    $display("reset in traffic: passed");
  endtask

  string test_name;
  int rounds;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 1;
    $display("ocache test %s: CONTEXTS=%0d LINES=%0d MSHRS=%0d RESERVE=%0d", test_name, CONTEXTS,
             LINES, MSHRS, RESERVE);
    while (in_reset) @(negedge clk);
    wait_cycles(2);

    if (test_name == "all" || test_name == "storm") begin
      test_storm(0);
      test_storm(1);
      test_storm(2);
    end
    if (test_name == "all" || test_name == "exhaust") test_exhaust();
    if (test_name == "all" || test_name == "reserve") test_reserve();
    if (test_name == "all" || test_name == "walk_group") test_walk_group();
    if (test_name == "all" || test_name == "same_set") test_same_set();
    if (test_name == "all" || test_name == "one_lane") test_one_lane();
    if (test_name == "all" || test_name == "fill_then_hit") test_fill_then_hit();
    if (test_name == "all" || test_name == "queued_fills") test_queued_fills();
    if (test_name == "all" || test_name == "chain_merge") test_chain_merge();
    if (test_name == "all" || test_name == "fill_pairs") test_fill_pairs();
    if (test_name == "all" || test_name == "direct_backpressure") test_direct_backpressure();
    if (test_name == "fill_rate") begin
      test_fill_rate();
      test_fill_pairs();
      test_direct_backpressure();
    end
    if (test_name == "all" || test_name == "invalidate") test_invalidate();
    if (test_name == "all" || test_name == "hit_rate") test_hit_rate();
    if (test_name == "all" || test_name == "miss_rate") test_miss_rate();
    if (test_name == "all" || test_name == "port_full") test_port_full();
    if (test_name == "all" || test_name == "mem_ready") test_mem_ready();
    if (test_name == "all" || test_name == "random") begin
      for (int round = 0; round < rounds; round++) begin
        new_index(round % 2 ? 30 : 0);
        for (int mix = 0; mix < 4; mix++) test_random(3000, mix);
      end
    end
    if (test_name == "all" || test_name == "reset") test_reset();
    drain();

    $display("lookups %0d, responses %0d, MSHR reads %0d, direct reads %0d", lookups, responses,
             mshr_reads, direct_reads);
    $display("hit events %0d, expected between %0d and %0d since the last reset", hit_events,
             hits_certain, hits_possible);
    $display("paired slots %0d, of one set %0d; fill writes queued %0d; hits forwarded %0d, from their own slot %0d",
             paired_slots, same_set_pairs, writes_queued, hits_forwarded, hits_forwarded_own);
    if (errors == 0 && lookups != 0 && lookups == responses) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("ocache test failed");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    wait (cycle > 400000);
    $display("TEST FAILED: watchdog at %0d cycles", cycle);
    $error("watchdog");
    $finish;
  end

endmodule

// Walk engine unit test: LF answers and sample lines from the reference model
`include "kn_defs.vh"

`ifndef WALK_WALKS
`define WALK_WALKS 512
`endif

module tb_walk;

  import "DPI-C" function chandle kn_model_index_build(
    int seed,
    longint genome_length,
    int sample_shift,
    int options
  );
  import "DPI-C" function void kn_model_index_free(chandle index);
  import "DPI-C" function longint kn_model_index_value(
    chandle index,
    int address
  );
  import "DPI-C" function void kn_model_dram_line(
    chandle index,
    longint address,
    output bit [511:0] line
  );
  import "DPI-C" function longint kn_model_lf(
    chandle index,
    longint row
  );
  import "DPI-C" function longint kn_model_sa(
    chandle index,
    longint row
  );

  localparam WALKS = `WALK_WALKS;
  localparam CONTEXTS = WALKS;
  localparam ID_W = $clog2(CONTEXTS);
  localparam WALK_W = $clog2(WALKS);
  localparam longint ROW_MASK = (64'd1 << 40) - 1;
  localparam longint LINE_MASK = (64'd1 << 34) - 1;
  localparam int DROP_RING = 5;
  localparam int OPT_HIGH_BASES = 2;
  localparam int PORTS = `KN_PORTS;

  logic clk = 1'b0;
  always #1 clk = !clk;

  // DUT
  logic                            rst_n = 1'b0;
  logic [      `KN_MEM_ADDR_W-1:0] cfg_sample_base = '0;
  logic [        `KN_SSHIFT_W-1:0] cfg_sample_shift = '0;
  logic [           `KN_ROW_W-1:0] cfg_primary = '0;
  logic [           `KN_ROW_W-1:0] cfg_text_len = '0;
  logic [           `KN_RINGS-1:0] ring_drop = '0;
  logic                            s_loc_valid = 1'b0;
  wire                             s_loc_ready;
  logic [         `KN_EPOCH_W-1:0] s_loc_epoch;
  logic [          `KN_RING_W-1:0] s_loc_ring;
  logic [      `KN_READ_IDX_W-1:0] s_loc_read;
  logic [           `KN_ROW_W-1:0] s_loc_k;
  logic [           `KN_ROW_W-1:0] s_loc_s;
  logic [     `KN_LOC_COUNT_W-1:0] s_loc_count;
  logic                            s_loc_capped;
  logic [           `KN_LEN_W-1:0] s_loc_len;
  logic [       `KN_REC_IDX_W-1:0] s_loc_slot;
  wire  [                     1:0] m_lf_valid;
  logic [                     1:0] m_lf_ready = 2'b00;
  wire  [              2*ID_W-1:0] m_lf_walk;
  wire  [         2*`KN_ROW_W-1:0] m_lf_row;
  logic [                     1:0] s_lfret_valid = 2'b00;
  logic [              2*ID_W-1:0] s_lfret_walk;
  logic [         2*`KN_ROW_W-1:0] s_lfret_row;
  logic [      2*`KN_STATUS_W-1:0] s_lfret_status;
  wire  [           `KN_PORTS-1:0] m_mem_valid;
  logic [           `KN_PORTS-1:0] m_mem_ready = '0;
  wire  [`KN_PORTS*`KN_LINE_W-1:0] m_mem_line;
  wire  [`KN_PORTS*`KN_MTAG_W-1:0] m_mem_tag;
  logic                            s_fill_valid = 1'b0;
  logic [          `KN_MTAG_W-1:0] s_fill_tag;
  logic [      `KN_MEM_DATA_W-1:0] s_fill_data;
  logic [          `KN_MERR_W-1:0] s_fill_err;
  wire                             m_walk_valid;
  logic                            m_walk_ready = 1'b0;
  wire  [         `KN_EPOCH_W-1:0] m_walk_epoch;
  wire  [      `KN_READ_IDX_W-1:0] m_walk_read;
  wire  [       `KN_REC_IDX_W-1:0] m_walk_slot;
  wire  [     `KN_LOC_COUNT_W-1:0] m_walk_occ;
  wire  [           `KN_LEN_W-1:0] m_walk_len;
  wire  [           `KN_ROW_W-1:0] m_walk_sa;
  wire  [        `KN_STATUS_W-1:0] m_walk_status;
  wire                             busy;

  kn_loc_walk #(
      .CONTEXTS(CONTEXTS),
      .WALKS   (WALKS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_sample_base (cfg_sample_base),
      .cfg_sample_shift(cfg_sample_shift),
      .cfg_primary     (cfg_primary),
      .cfg_text_len    (cfg_text_len),
      .ring_drop       (ring_drop),
      .s_loc_valid     (s_loc_valid),
      .s_loc_ready     (s_loc_ready),
      .s_loc_epoch     (s_loc_epoch),
      .s_loc_ring      (s_loc_ring),
      .s_loc_read      (s_loc_read),
      .s_loc_k         (s_loc_k),
      .s_loc_s         (s_loc_s),
      .s_loc_count     (s_loc_count),
      .s_loc_capped    (s_loc_capped),
      .s_loc_len       (s_loc_len),
      .s_loc_slot      (s_loc_slot),
      .m_lf_valid      (m_lf_valid),
      .m_lf_ready      (m_lf_ready),
      .m_lf_walk       (m_lf_walk),
      .m_lf_row        (m_lf_row),
      .s_lfret_valid   (s_lfret_valid),
      .s_lfret_walk    (s_lfret_walk),
      .s_lfret_row     (s_lfret_row),
      .s_lfret_status  (s_lfret_status),
      .m_mem_valid     (m_mem_valid),
      .m_mem_ready     (m_mem_ready),
      .m_mem_line      (m_mem_line),
      .m_mem_tag       (m_mem_tag),
      .s_fill_valid    (s_fill_valid),
      .s_fill_tag      (s_fill_tag),
      .s_fill_data     (s_fill_data),
      .s_fill_err      (s_fill_err),
      .m_walk_valid    (m_walk_valid),
      .m_walk_ready    (m_walk_ready),
      .m_walk_epoch    (m_walk_epoch),
      .m_walk_read     (m_walk_read),
      .m_walk_slot     (m_walk_slot),
      .m_walk_occ      (m_walk_occ),
      .m_walk_len      (m_walk_len),
      .m_walk_sa       (m_walk_sa),
      .m_walk_status   (m_walk_status),
      .busy            (busy)
  );

  // Settings
  int model_seed = 1;
  longint genome = 20000;
  int shifts = 8'hFF;
  int items_per_phase = 400;
  int position_budget = 20000;
  int options = 0;
  int lf_error = 0;
  int sample_error = 0;
  int drop_shift = -1;
  int drop_after = 3000;
  int max_delay = 40;
  int lf_ready_percent = 80;
  int mem_ready_percent = 70;
  int walk_ready_percent = 70;
  int item_gap_percent = 30;
  int watchdog = 20000;
  int corrupt_lf = 0;
  int hold_port = -1;
  int hold_from = 0;
  int hold_cycles = 0;
  int read_bound = 0;
  int min_free_reads = 0;
  bit second_first = 1'b0;
  longint step_limit_cut = 0;

  int errors = 0;
  longint cycle = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // Index of the running phase
  chandle index;
  longint text_len;
  longint step_limit;
  longint primary;
  longint sample_base;
  int shift;

  // Errors are a function of the row or line, so the expected end of every
  // walk follows from its chain alone
  function automatic longint unsigned mix(input longint unsigned value);
    longint unsigned z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic int lf_fault(input longint row);
    longint unsigned h;
    if (lf_error == 0) return `KN_ST_OK;
    h = mix(row ^ (longint'(model_seed) << 44) ^ (longint'(shift) << 56));
    if ((h % 1000) >= lf_error) return `KN_ST_OK;
    return (h[40]) ? `KN_ST_FORMAT_ERROR : `KN_ST_MEM_ERROR;
  endfunction

  // A corrupt index: with +corrupt_lf some unsampled rows map to themselves
  // under LF, so a walk that reaches one never ends by itself
  function automatic bit lf_loops(input longint row);
    longint unsigned h;
    if (corrupt_lf == 0 || sampled(row) || row == primary) return 1'b0;
    h = mix(row ^ 64'h00C0_FFEE_0000_0000 ^ (longint'(model_seed) << 44));
    return (h % 1000) < corrupt_lf;
  endfunction

  function automatic longint lf_answer(input longint row);
    return lf_loops(row) ? row : kn_model_lf(index, row);
  endfunction

  function automatic bit sample_fault(input longint line);
    longint unsigned h;
    if (sample_error == 0) return 1'b0;
    h = mix(line ^ 64'h5A5A_0000_0000_0000 ^ (longint'(model_seed) << 44));
    return (h % 1000) < sample_error;
  endfunction

  // With +random_samples the sample area holds random 40-bit entries in place
  // of the suffix array, so every byte of an entry and every carry of
  // sample + steps matters
  function automatic longint sample_entry(input longint number);
    return longint'(mix(number ^ 64'h0123_4567_89AB_CDEF ^ longint'(model_seed))) & ROW_MASK;
  endfunction

  function automatic bit [511:0] sample_line(input longint line);
    bit [511:0] data = '0;
    for (int b = 0; b < 64; b++) begin
      longint address = (line << 6) + b;
      longint offset = (address - sample_base) & ROW_MASK;
      if (offset < 5 * (text_len / (longint'(1) << shift) + 1)) begin
        longint entry = sample_entry(offset / 5);
        data[8*b+:8] = entry >> (8 * (offset % 5));
      end
    end
    return data;
  endfunction

  function automatic bit sampled(input longint row);
    return (row & ((longint'(1) << shift) - 1)) == 0;
  endfunction

  // Expected positions, by record slot
  typedef struct {
    int epoch;
    int ring;
    int read;
    int occ;
    int len;
    longint row;
    int status;
    longint sa;
    bit after_drop;
  } position_t;

  typedef struct {
    int epoch;
    int ring;
    int read;
    longint k;
    longint s;
    int count;
    bit capped;
    int len;
    longint slot;
  } item_t;

  position_t expected[longint];
  item_t items[$];
  longint next_slot = 1000;
  int positions_left = 0;
  int planned = 0;

  // Cover counts
  int count_positions = 0;
  int count_ok = 0;
  int count_primary_end = 0;
  int count_primary_sampled = 0;
  int count_through_primary = 0;
  int count_straddle = 0;
  int count_page_end = 0;
  int count_both_lanes = 0;
  int count_lf_error = 0;
  int count_sample_error = 0;
  int count_aborted = 0;
  int count_capped = 0;
  int count_cap1 = 0;
  int count_cap1023 = 0;
  int count_lf = 0;
  int count_lf_two = 0;
  int count_runaway = 0;
  int count_at_limit = 0;
  int most_walks = 0;
  longint busy_cycles = 0;
  longint full_cycles = 0;
  longint full_lf = 0;
  longint both_cycles = 0;
  longint both_lf = 0;
  int queued_run = 0;
  int both_run = 0;
  int min_lf_rate = 0;
  int min_both_rate = 0;
  int min_busy_rate = 0;
  bit random_samples = 1'b0;
  int reset_at = 0;
  bit reset_done = 1'b0;
  int count_resets = 0;
  int drop_ring_open = 0;
  int count_lost = 0;

  // Expected end of a walk, from the model's LF and the specification's rule
  function automatic void walk_chain(input longint row, output int status, output longint sa);
    longint r = row;
    longint steps = 0;
    bit passed_primary = 1'b0;
    forever begin
      if (sampled(r)) begin
        longint number = r >> shift;
        longint address = (sample_base + 5 * number) & ROW_MASK;
        longint line = address >> 6;
        bit straddle = (address & 63) >= 60;
        if (sample_fault(line) || (straddle && sample_fault((line + 1) & LINE_MASK))) begin
          status = `KN_ST_MEM_ERROR;
          sa = 0;
        end else begin
          status = `KN_ST_OK;
          if (random_samples) sa = (sample_entry(number) + steps) & ROW_MASK;
          else sa = kn_model_sa(index, row);
        end
        if (r == primary && steps == 0) count_primary_sampled++;
        if (steps == step_limit && status == `KN_ST_OK) count_at_limit++;
        return;
      end
      if (r == primary) begin
        status = `KN_ST_OK;
        sa = kn_model_sa(index, row);
        if (sa != steps)
          fail($sformatf("model SA %0d of row %0d is not its %0d steps to PRIMARY", sa, row, steps
               ));
        count_primary_end++;
        if (steps == step_limit) count_at_limit++;
        return;
      end
      if (steps == step_limit) begin
        status = `KN_ST_FORMAT_ERROR;
        sa = 0;
        count_runaway++;
        return;
      end
      status = lf_fault(r);
      if (status != `KN_ST_OK) begin
        sa = 0;
        return;
      end
      r = lf_answer(r);
      steps++;
      if (steps > text_len + 2) begin
        fail($sformatf("the LF chain of row %0d does not end", row));
        status = `KN_ST_OK;
        sa = 0;
        return;
      end
    end
  endfunction

  function automatic void add_item(input longint k, input longint s, input int cap);
    item_t item;
    if (s < 1 || k < 0 || k + s > text_len + 1) return;
    item.epoch = $urandom_range(127);
    // In the phase of a drop, a quarter of the items belong to the dropped ring
    item.ring = (shift == drop_shift && $urandom_range(3) == 0) ? DROP_RING : $urandom_range(15);
    item.read = $urandom_range(4095);
    item.k = k;
    item.s = s;
    item.count = (s > cap) ? cap : int'(s);
    item.capped = (s > cap);
    item.len = $urandom_range(1, 320);
    item.slot = next_slot;
    next_slot += item.count + $urandom_range(3);
    items.push_back(item);
    planned += item.count;
    if (item.capped) count_capped++;
    if (item.capped && cap == 1) count_cap1++;
    if (item.capped && cap == 1023) count_cap1023++;
  endfunction

  // Positions of an item as it is handed over
  function automatic void expect_item(input item_t item, input bit after_drop);
    longint step = item.capped ? (item.s / item.count) : 1;
    for (int j = 0; j < item.count; j++) begin
      position_t position;
      position.epoch = item.epoch;
      position.ring = item.ring;
      position.read = item.read;
      position.occ = j;
      position.len = item.len;
      position.row = item.k + j * step;
      position.after_drop = after_drop;
      walk_chain(position.row, position.status, position.sa);
      if (expected.exists(item.slot + j)) fail($sformatf("slot %0d used twice", item.slot + j));
      expected[item.slot+j] = position;
      if (item.ring == DROP_RING) drop_ring_open++;
      positions_left++;
    end
  endfunction

  // Rows of the phase
  function automatic void make_items();
    longint earlier[$];
    longint previous[longint];
    longint r;
    int found;
    int budget;
    int edge_caps[5] = '{1, 2, 3, 7, 100};

    // Row 0, whose sample is the first entry, and PRIMARY
    add_item(0, 1, 1);
    add_item(primary, 1, 1);

    // Rows a few LF steps before PRIMARY
    for (longint row = 0; row <= text_len; row++) begin
      if (row != primary) previous[kn_model_lf(index, row)] = row;
    end
    r = primary;
    for (int back = 0; back < 6 && previous.exists(r); back++) begin
      r = previous[r];
      earlier.push_back(r);
    end
    foreach (earlier[i]) begin
      add_item(earlier[i], 1, 1);
      count_through_primary++;
    end

    // Sampled rows whose entries straddle a line
    found = 0;
    for (longint number = 0; found < 6 && (number << shift) <= text_len; number++) begin
      if (((sample_base + 5 * number) & 63) >= 60) begin
        add_item(number << shift, 1, 1);
        found++;
      end
    end

    // Caps at the quotient edges: s = cap - 1, cap, cap + 1, 2 cap + 1
    foreach (edge_caps[i]) begin
      int cap = edge_caps[i];
      longint sizes[4] = '{cap - 1, cap, cap + 1, 2 * cap + 1};
      foreach (sizes[n]) begin
        if (sizes[n] >= 1)
          add_item($urandom_range(0, int'(text_len + 1 - sizes[n])), sizes[n], cap);
      end
    end
    add_item($urandom_range(0, 100), text_len - 200, 1);

    // Cap 1,023, one case a phase, since each makes up to 1,023 walks
    begin
      longint sizes[5] = '{1022, 1023, 1024, 2047, text_len - 5000};
      longint size = sizes[shift%5];
      if (shift <= 5) add_item($urandom_range(0, int'(text_len + 1 - size)), size, 1023);
    end

    // Random items, up to a number of positions that keeps the LF steps of
    // every phase about equal
    budget = (position_budget >> shift) + 200;
    for (int i = 0; i < items_per_phase && planned < budget; i++) begin
      longint size;
      int cap;
      case ($urandom_range(
          3
      ))
        0: size = $urandom_range(1, 4);
        1: size = $urandom_range(1, 40);
        2: size = $urandom_range(1, 400);
        default: size = $urandom_range(1, int'(text_len / 2));
      endcase
      case ($urandom_range(
          7
      ))
        0, 1: cap = 1;
        2, 3: cap = $urandom_range(2, 20);
        4, 5, 6: cap = $urandom_range(1, 60);
        default: cap = 1023;
      endcase
      add_item($urandom_range(0, int'(text_len + 1 - size)), size, cap);
    end
  endfunction

  // Requests in flight, by walk
  bit lf_open[WALKS];
  int sample_open[WALKS];
  bit [1:0] half_sent[WALKS];
  bit [1:0] half_want[WALKS];
  longint half_line[WALKS];
  int open_walks = 0;

  // Sample requests taken by the engine, for the wait of their reads
  longint asked_at[WALKS];
  int count_second_first = 0;
  int count_free_reads = 0;
  int count_late_free_reads = 0;
  int count_held_waits = 0;
  longint longest_free_wait = 0;
  int count_two_ports = 0;

  typedef struct {
    longint due;
    int walk;
    longint row;
    int status;
  } answer_t;

  typedef struct {
    longint due;
    logic [`KN_MTAG_W-1:0] tag;
    bit [511:0] data;
    logic [`KN_MERR_W-1:0] err;
  } fill_t;

  answer_t answers[2] [$];
  fill_t   fills  [$];

  function automatic longint delay();
    int roll = $urandom_range(99);
    if (roll < 40) return $urandom_range(1, 3);
    if (roll < 90) return $urandom_range(1, max_delay);
    return $urandom_range(1, 5 * max_delay);
  endfunction

  function automatic void take_lf(input int lane, input int walk, input longint row);
    answer_t answer;
    if (walk >= WALKS) begin
      fail($sformatf("LF step for walk %0d", walk));
      return;
    end
    if (lf_open[walk] || sample_open[walk] != 0) begin
      fail($sformatf("LF step for walk %0d, which has a read outstanding", walk));
    end
    if (row == primary || row > text_len) fail($sformatf("LF step of row %0d", row));
    if (walk % 2 != lane) fail($sformatf("LF step for walk %0d on lane %0d", walk, lane));
    lf_open[walk]   = 1'b1;
    half_sent[walk] = 2'b00;
    half_want[walk] = 2'b00;
    open_walks++;
    if (open_walks > most_walks) most_walks = open_walks;
    answer.due = cycle + delay();
    answer.walk = walk;
    answer.status = lf_fault(row);
    answer.row = (answer.status == `KN_ST_OK) ? lf_answer(row) : 0;
    if (answer.status != `KN_ST_OK) count_lf_error++;
    answers[walk%2].push_back(answer);
    count_lf++;
  endfunction

  function automatic int port_of_line(input longint line);
    int port = 0;
    for (int group = 0; group < 17; group++) port ^= int'((line >> (2 * group)) & 3);
    return port;
  endfunction

  function automatic void take_read(input longint line, input logic [`KN_MTAG_W-1:0] tag);
    fill_t fill;
    int walk = tag[1+:WALK_W];
    bit half = tag[0];
    if (tag[`KN_MTAG_KIND] != `KN_MTAG_SAMPLE || (tag[`KN_MTAG_INDEX] >> (WALK_W + 1)) != 0) begin
      fail($sformatf("line read with tag %0h", tag));
      return;
    end
    // The halves of a straddling entry leave on their own ports, in either
    // order or in one cycle
    if (lf_open[walk] || !half_want[walk][half] || half_sent[walk][half]) begin
      fail($sformatf(
           "sample read of half %0d for walk %0d, which is not asked or already sent", half, walk));
    end else if (line != ((half_line[walk] + half) & LINE_MASK)) begin
      fail($sformatf(
           "half %0d of walk %0d at line %0h, expected %0h",
           half,
           walk,
           line,
           (half_line[walk] + half) & LINE_MASK
           ));
    end
    if (half_sent[walk] == 2'b00 && sample_open[walk] == 0) begin
      open_walks++;
      if (open_walks > most_walks) most_walks = open_walks;
    end
    half_sent[walk][half] = 1'b1;
    if (half) begin
      count_straddle++;
      if ((line & 63) == 0) count_page_end++;
    end
    sample_open[walk]++;
    fill.due = cycle + delay();
    fill.tag = tag;
    if (random_samples) fill.data = sample_line(line);
    else kn_model_dram_line(index, line << 6, fill.data);
    fill.err = sample_fault(line) ? `KN_MERR_SLVERR : `KN_MERR_OK;
    if (fill.err != `KN_MERR_OK) begin
      count_sample_error++;
      fill.data = {16{$urandom()}};
    end
    fills.push_back(fill);
  endfunction

  function automatic void check_walk();
    longint slot = m_walk_slot;
    position_t position;
    if (!expected.exists(slot)) begin
      fail($sformatf("walk for slot %0d, which is not expected or already done", slot));
      return;
    end
    position = expected[slot];
    expected.delete(slot);
    if (position.ring == DROP_RING) drop_ring_open--;
    positions_left--;
    count_positions++;
    if (m_walk_epoch != position.epoch || m_walk_read != position.read ||
        m_walk_occ != position.occ || m_walk_len != position.len) begin
      fail($sformatf(
           "slot %0d: epoch %0d read %0d occ %0d len %0d, expected %0d %0d %0d %0d",
           slot,
           m_walk_epoch,
           m_walk_read,
           m_walk_occ,
           m_walk_len,
           position.epoch,
           position.read,
           position.occ,
           position.len
           ));
    end
    if (m_walk_status == `KN_ST_ABORTED) begin
      count_aborted++;
      if (!(position.ring == DROP_RING && ring_drop[DROP_RING])) begin
        fail(
            $sformatf(
            "slot %0d (row %0d, ring %0d) ABORTED without a drop", slot, position.row, position.ring
            ));
      end
      return;
    end
    if (position.after_drop) begin
      fail($sformatf(
           "slot %0d of a ring dropped before its item ends with status %0h", slot, m_walk_status));
    end
    if (m_walk_status != position.status) begin
      fail($sformatf(
           "slot %0d (row %0d): status %0h, expected %0h",
           slot,
           position.row,
           m_walk_status,
           position.status
           ));
    end else if (position.status == `KN_ST_OK) begin
      count_ok++;
      if (m_walk_sa != position.sa) begin
        fail($sformatf(
             "slot %0d (row %0d): SA %0d, expected %0d", slot, position.row, m_walk_sa, position.sa
             ));
      end
    end
  endfunction

  // Main loop
  int phase_shift = -1;
  bit phase_running = 1'b0;
  bit drop_done = 1'b0;
  longint phase_start = 0;
  longint last_progress = 0;
  int reset_cycles = 5;
  int reset_edges = 0;

  function automatic void start_phase(input int s);
    shift = s;
    index = kn_model_index_build(model_seed, genome, s, options);
    if (index == null) begin
      $display("TEST FAILED: the model could not build the index");
      $error("index");
      $finish;
      return;
    end
    text_len = kn_model_index_value(index, 'h0140);
    primary = kn_model_index_value(index, 'h0118);
    sample_base = kn_model_index_value(index, 'h0108);
    if (kn_model_index_value(index, 'h0150) != s) fail("model index has another sample shift");
    cfg_sample_base = sample_base;
    cfg_sample_shift = s;
    cfg_primary = primary;
    step_limit = text_len;
    if (step_limit_cut > 0) step_limit = step_limit_cut;
    cfg_text_len = step_limit;
    planned = 0;
    make_items();
    $display("phase s = %0d: n = %0d, PRIMARY = %0d, sample base %0h, %0d items, %0d positions", s,
             text_len, primary, sample_base, items.size(), planned);
    phase_start = cycle;
    drop_done = 1'b0;
    phase_running = 1'b1;
  endfunction

  function automatic void end_phase();
    for (int walk = 0; walk < WALKS; walk++) begin
      if (lf_open[walk] || sample_open[walk] != 0)
        fail($sformatf("walk %0d still has a read", walk));
    end
    if (expected.size() != 0) fail($sformatf("%0d positions never came back", expected.size()));
    kn_model_index_free(index);
    ring_drop <= '0;
    phase_running = 1'b0;
  endfunction

  initial begin
    void'($value$plusargs("seed=%d", model_seed));
    void'($value$plusargs("genome=%d", genome));
    void'($value$plusargs("shifts=%h", shifts));
    void'($value$plusargs("items=%d", items_per_phase));
    void'($value$plusargs("positions=%d", position_budget));
    void'($value$plusargs("options=%d", options));
    void'($value$plusargs("lf_error=%d", lf_error));
    void'($value$plusargs("sample_error=%d", sample_error));
    void'($value$plusargs("drop_shift=%d", drop_shift));
    void'($value$plusargs("drop_after=%d", drop_after));
    void'($value$plusargs("max_delay=%d", max_delay));
    void'($value$plusargs("lf_ready=%d", lf_ready_percent));
    void'($value$plusargs("mem_ready=%d", mem_ready_percent));
    void'($value$plusargs("walk_ready=%d", walk_ready_percent));
    void'($value$plusargs("item_gap=%d", item_gap_percent));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("min_lf_rate=%d", min_lf_rate));
    void'($value$plusargs("min_both_rate=%d", min_both_rate));
    void'($value$plusargs("min_busy_rate=%d", min_busy_rate));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("corrupt_lf=%d", corrupt_lf));
    void'($value$plusargs("step_limit=%d", step_limit_cut));
    void'($value$plusargs("hold_port=%d", hold_port));
    void'($value$plusargs("hold_from=%d", hold_from));
    void'($value$plusargs("hold_cycles=%d", hold_cycles));
    void'($value$plusargs("read_bound=%d", read_bound));
    void'($value$plusargs("min_free_reads=%d", min_free_reads));
    second_first   = $test$plusargs("second_first");
    random_samples = $test$plusargs("random_samples");
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (!rst_n) begin
      // The first reset edge has not cleared the registers yet
      if (reset_edges > 0 && (s_loc_ready || m_lf_valid != 2'b00 || m_mem_valid != '0 || m_walk_valid || busy)) begin
        fail("a handshake signal or busy is high in reset");
      end
      reset_edges++;
      if (reset_cycles > 0) reset_cycles--;
      else begin
        rst_n <= 1'b1;
        reset_edges   = 0;
        last_progress = cycle;
      end

      // Offer the next item through the end of reset, so it is there in the
      // first cycle after it
      if (reset_cycles == 0 && phase_running && items.size() > 0 && !s_loc_valid) begin
        automatic item_t item = items[0];
        s_loc_valid <= 1'b1;
        s_loc_epoch <= item.epoch;
        s_loc_ring <= item.ring;
        s_loc_read <= item.read;
        s_loc_k <= item.k;
        s_loc_s <= item.s;
        s_loc_count <= item.count;
        s_loc_capped <= item.capped;
        s_loc_len <= item.len;
        s_loc_slot <= item.slot;
      end
    end else begin
      // Transfers at this edge
      if (s_loc_valid && s_loc_ready) begin
        automatic item_t item = items.pop_front();
        expect_item(item, item.ring == DROP_RING && ring_drop[DROP_RING]);
        s_loc_valid <= 1'b0;
        last_progress = cycle;
      end
      begin
        automatic int issued = 0;
        for (int lane = 0; lane < 2; lane++) begin
          if (m_lf_valid[lane] && m_lf_ready[lane]) begin
            take_lf(lane, m_lf_walk[lane*ID_W+:ID_W], m_lf_row[lane*40+:40]);
            issued++;
          end
        end
        if (issued == 2) count_lf_two++;

        // LF issue rate while the engine holds LF steps in its queues, in
        // either bank and in both. These figures and the rows of the sample
        // requests are all that the bench reads inside the engine.
        if (dut.lf_valid != 2'b00) queued_run++;
        else queued_run = 0;
        if (queued_run > 3) begin
          full_cycles++;
          full_lf += issued;
        end
        if (dut.lf_valid == 2'b11) both_run++;
        else both_run = 0;
        if (both_run > 3) begin
          both_cycles++;
          both_lf += issued;
        end
      end
      if (busy) busy_cycles++;
      begin
        automatic int reads = 0;
        automatic
        bit
        held = hold_port >= 0 && cycle - phase_start >= hold_from &&
            cycle - phase_start < hold_from + hold_cycles;
        // A sample request taken from a bank names the row, and the model's
        // address rule gives the lines its reads must name
        for (int bank = 0; bank < 2; bank++) begin
          if (dut.u_sample.s_req_valid[bank] && dut.u_sample.s_req_ready[bank]) begin
            automatic int walk = {dut.u_sample.s_req_walk[bank*(WALK_W-1)+:WALK_W-1], bank[0]};
            automatic longint row = dut.u_sample.s_req_row[bank*40+:40];
            automatic longint address = (sample_base + 5 * (row >> shift)) & ROW_MASK;
            if (lf_open[walk] || half_want[walk] != half_sent[walk] || sample_open[walk] != 0)
              fail($sformatf("sample request for walk %0d, which has a read outstanding", walk));
            asked_at[walk]  = cycle;
            half_sent[walk] = 2'b00;
            half_want[walk] = ((address & 63) >= 60) ? 2'b11 : 2'b01;
            half_line[walk] = address >> 6;
          end
        end
        for (int port = 0; port < PORTS; port++) begin
          if (m_mem_valid[port] && m_mem_ready[port]) begin
            automatic int walk = m_mem_tag[port*`KN_MTAG_W+1+:WALK_W];
            take_read(m_mem_line[port*`KN_LINE_W+:`KN_LINE_W],
                      m_mem_tag[port*`KN_MTAG_W+:`KN_MTAG_W]);
            reads++;
            if (held) begin
              if (port == hold_port) fail($sformatf("read on the held port %0d", port));
              count_free_reads++;
              if (cycle - phase_start >= hold_from + hold_cycles - 1000) count_late_free_reads++;
              if (cycle - asked_at[walk] > longest_free_wait)
                longest_free_wait = cycle - asked_at[walk];
              if (read_bound > 0 && cycle - asked_at[walk] > read_bound) begin
                fail($sformatf(
                     "sample read of walk %0d on free port %0d left %0d cycles after its request",
                     walk,
                     port,
                     cycle - asked_at[walk]
                     ));
              end
            end
          end
        end
        if (held && m_mem_valid[hold_port]) count_held_waits++;

        // A sample read for a free port never waits past the bound while the
        // hold is on, sent or not
        if (held && read_bound > 0) begin
          for (int walk = 0; walk < WALKS; walk++) begin
            if (cycle - asked_at[walk] == read_bound + 1) begin
              for (int half = 0; half < 2; half++) begin
                if (half_want[walk][half] && !half_sent[walk][half] && port_of_line(
                        (half_line[walk] + half) & LINE_MASK
                    ) != hold_port)
                  fail($sformatf(
                       "half %0d of walk %0d still waits %0d cycles after its request",
                       half,
                       walk,
                       read_bound + 1
                       ));
              end
            end
          end
        end
        if (reads > 1) count_two_ports++;
      end
      if (m_walk_valid && m_walk_ready) begin
        check_walk();
        last_progress = cycle;
      end

      // LF answers, one a lane a cycle, in random order among those due
      for (int lane = 0; lane < 2; lane++) begin
        automatic int due[$];
        for (int i = 0; i < answers[lane].size(); i++)
        if (answers[lane][i].due <= cycle) due.push_back(i);
        if (due.size() > 0) begin
          automatic int pick = due[$urandom_range(due.size()-1)];
          automatic answer_t answer = answers[lane][pick];
          answers[lane].delete(pick);
          s_lfret_valid[lane] <= 1'b1;
          s_lfret_walk[lane*ID_W+:ID_W] <= answer.walk;
          s_lfret_row[lane*40+:40] <= answer.row;
          s_lfret_status[lane*8+:8] <= answer.status;
          lf_open[answer.walk] = 1'b0;
          open_walks--;
        end else begin
          s_lfret_valid[lane] <= 1'b0;
          s_lfret_walk[lane*ID_W+:ID_W] <= 'x;
          s_lfret_row[lane*40+:40] <= 'x;
        end
      end
      if (s_lfret_valid == 2'b11) count_both_lanes++;

      // Sample lines, one a cycle. With +second_first the line of half 0
      // waits while half 1 of the same walk is still to come back.
      begin
        automatic int due[$];
        foreach (fills[i]) begin
          automatic bit wait_for_other = 1'b0;
          if (second_first && !fills[i].tag[0] && half_sent[fills[i].tag[1+:WALK_W]][1]) begin
            foreach (fills[j]) begin
              if (fills[j].tag[1+:WALK_W] == fills[i].tag[1+:WALK_W] && fills[j].tag[0])
                wait_for_other = 1'b1;
            end
          end
          if (fills[i].due <= cycle && !wait_for_other) due.push_back(i);
        end
        if (due.size() > 0) begin
          automatic int pick = due[$urandom_range(due.size()-1)];
          automatic fill_t fill = fills[pick];
          automatic int walk = fill.tag[1+:WALK_W];
          fills.delete(pick);
          if (fill.tag[0]) begin
            automatic bit first_back = 1'b0;
            foreach (fills[j]) begin
              if (fills[j].tag[1+:WALK_W] == walk && !fills[j].tag[0]) first_back = 1'b1;
            end
            if (first_back) count_second_first++;
          end
          s_fill_valid <= 1'b1;
          s_fill_tag   <= fill.tag;
          s_fill_data  <= fill.data;
          s_fill_err   <= fill.err;
          sample_open[walk]--;
          if (sample_open[walk] == 0) open_walks--;
        end else begin
          s_fill_valid <= 1'b0;
          s_fill_tag   <= 'x;
          s_fill_data  <= 'x;
        end
      end

      for (int lane = 0; lane < 2; lane++)
      m_lf_ready[lane] <= $urandom_range(99) < lf_ready_percent;
      // One draw a cycle for all four ports, one byte each, so the bench
      // draws as many numbers as with one stream and a seed gives the same
      // items as before
      begin
        automatic int unsigned roll = $urandom();
        for (int port = 0; port < PORTS; port++) begin
          automatic
          bit
          held = port == hold_port && cycle + 1 - phase_start >= hold_from &&
              cycle + 1 - phase_start < hold_from + hold_cycles;
          automatic int unsigned share = ((roll >> (8 * port)) & 255) * 100 / 256;
          m_mem_ready[port] <= !held && share < mem_ready_percent;
        end
      end
      m_walk_ready <= $urandom_range(99) < walk_ready_percent;

      // Phases
      if (!phase_running) begin
        while (phase_shift < 8 && !((shifts >> (phase_shift + 1)) & 1)) phase_shift++;
        phase_shift++;
        if (phase_shift >= 8) begin
          if (count_positions == 0) fail("no position was checked");
          $display("positions %0d (OK %0d), LF steps %0d, ends at PRIMARY %0d, PRIMARY sampled %0d",
                   count_positions, count_ok, count_lf, count_primary_end, count_primary_sampled);
          $display("rows before PRIMARY %0d, straddling samples %0d, at a page end %0d",
                   count_through_primary, count_straddle, count_page_end);
          $display("both lanes in a cycle %0d, LF errors %0d, sample errors %0d, aborted %0d",
                   count_both_lanes, count_lf_error, count_sample_error, count_aborted);
          $display("capped items %0d (cap 1: %0d, cap 1023: %0d), most walks with a read %0d",
                   count_capped, count_cap1, count_cap1023, most_walks);
          $display("cycles busy %0d, LF steps per busy cycle %0.3f", busy_cycles,
                   real'(count_lf) / real'(busy_cycles));
          $display("cycles with LF steps queued %0d, LF steps per such cycle %0.3f", full_cycles,
                   (full_cycles > 0) ? real'(full_lf) / real'(full_cycles) : 0.0);
          $display("cycles with LF steps queued in both banks %0d, LF steps per such cycle %0.3f",
                   both_cycles, (both_cycles > 0) ? real'(both_lf) / real'(both_cycles) : 0.0);
          $display("cycles with two LF steps issued %0d", count_lf_two);
          $display("reads outstanding at the end %0d", dut.walk_chk.open_count);
          $display("half 1 back before half 0 %0d, sample reads on two ports in a cycle %0d",
                   count_second_first, count_two_ports);
          if (hold_port >= 0) begin
            $display(
                "port %0d held for %0d cycles a phase: %0d reads left on the other ports (%0d in the last 1,000 cycles of the holds), the longest %0d cycles after its request, %0d cycles with a held read",
                hold_port, hold_cycles, count_free_reads, count_late_free_reads, longest_free_wait,
                count_held_waits);
            if (count_late_free_reads == 0)
              fail("no read left on the free ports in the last 1,000 cycles of a hold");
            if (count_free_reads < min_free_reads)
              fail($sformatf(
                   "only %0d reads left on the free ports while port %0d was held",
                   count_free_reads,
                   hold_port
                   ));
            if (count_held_waits == 0) fail("no read waited on the held port");
          end
          if (second_first && count_second_first == 0)
            fail("no half 1 came back before its half 0");
          $display("walks ended at the step limit %0d, ended OK with exactly that many steps %0d",
                   count_runaway, count_at_limit);
          if ((corrupt_lf > 0 || step_limit_cut > 0) && count_runaway == 0)
            fail("no walk reached the step limit");
          if (step_limit_cut > 0 && count_at_limit == 0)
            fail("no walk ended OK after exactly the step limit");
          if (min_lf_rate > 0 && (full_cycles == 0 || full_lf * 1000 < min_lf_rate * full_cycles)) begin
            fail($sformatf("LF issue rate below %0d per 1000 cycles with steps queued", min_lf_rate
                 ));
          end
          if (min_both_rate > 0 && (both_cycles == 0 || both_lf * 1000 < min_both_rate * both_cycles)) begin
            fail($sformatf(
                 "LF issue rate below %0d per 1000 cycles with steps queued in both banks",
                 min_both_rate
                 ));
          end
          if (min_busy_rate > 0 && count_lf * 1000 < min_busy_rate * busy_cycles) begin
            fail($sformatf("LF issue rate below %0d per 1000 busy cycles", min_busy_rate));
          end
          if (count_lf_two == 0) fail("the two LF lanes never issued in one cycle");
          if (count_both_lanes == 0) fail("the two LF lanes never answered in one cycle");
          if (count_straddle == 0) fail("no sample straddled a line");
          if (lf_error > 0 && count_lf_error == 0) fail("no LF error was injected");
          if (sample_error > 0 && count_sample_error == 0) fail("no sample error was injected");
          if (drop_shift >= 0 && count_aborted == 0) fail("no walk was aborted");
          if (reset_at > 0 && (count_resets == 0 || count_lost == 0)) fail("no reset in mid-walk");
          if (errors == 0) $display("TEST PASSED");
          else $display("TEST FAILED: %0d errors", errors);
          $finish;
        end else begin
          // Under Verilator the process runs on after $finish
          start_phase(phase_shift);
        end
      end else begin
        // Items
        if (!(s_loc_valid && !s_loc_ready) && items.size() > 0 && $urandom_range(
                99
            ) >= item_gap_percent) begin
          automatic item_t item = items[0];
          s_loc_valid <= 1'b1;
          s_loc_epoch <= item.epoch;
          s_loc_ring <= item.ring;
          s_loc_read <= item.read;
          s_loc_k <= item.k;
          s_loc_s <= item.s;
          s_loc_count <= item.count;
          s_loc_capped <= item.capped;
          s_loc_len <= item.len;
          s_loc_slot <= item.slot;
        end

        // Ring drop in mid-walk
        // The drop waits for a walk of the ring to be in the engine, so that
        // it lands in mid-walk however fast the engine drains the ring
        if (shift == drop_shift && !drop_done && cycle - phase_start >= drop_after &&
            drop_ring_open > 0) begin
          ring_drop[DROP_RING] <= 1'b1;
          drop_done = 1'b1;
          $display("ring %0d dropped at cycle %0d of the phase with %0d of its positions open",
                   DROP_RING, cycle - phase_start, drop_ring_open);
        end

        // Reset in mid-walk: everything handed over so far is lost
        if (reset_at > 0 && !reset_done && cycle - phase_start >= reset_at) begin
          reset_done = 1'b1;
          count_resets++;
          count_lost = expected.size();
          expected.delete();
          drop_ring_open = 0;
          positions_left = 0;
          answers[0].delete();
          answers[1].delete();
          fills.delete();
          foreach (lf_open[walk]) begin
            lf_open[walk] = 1'b0;
            sample_open[walk] = 0;
            half_sent[walk] = 2'b00;
            half_want[walk] = 2'b00;
          end
          open_walks = 0;
          rst_n <= 1'b0;
          reset_cycles = 4;
          s_loc_valid   <= 1'b0;
          s_lfret_valid <= 2'b00;
          s_fill_valid  <= 1'b0;
          $display("reset at cycle %0d with %0d positions in the engine", cycle, count_lost);
        end else if (items.size() == 0 && !s_loc_valid && positions_left == 0 && !busy) begin
          end_phase();
        end

        if (cycle - last_progress > watchdog) begin
          $display("TEST FAILED: watchdog, %0d positions left, no walk for %0d cycles",
                   positions_left, watchdog);
          $error("watchdog");
          $finish;
        end
      end
    end
  end

endmodule

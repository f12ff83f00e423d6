// 12-mer unit test: lookups of many contexts against a table image in the bench
`include "kn_defs.vh"

`ifndef KMER_CONTEXTS
`define KMER_CONTEXTS 512
`endif

module tb_kmer;

  localparam CONTEXTS = `KMER_CONTEXTS;
  localparam CREDITS = 32;
  localparam CTX_W = $clog2(CONTEXTS);
  localparam PORTS = `KN_PORTS;
  localparam PORT_CREDITS = CREDITS / PORTS;
  localparam LINE_W = `KN_LINE_W;
  localparam TAG_W = `KN_MTAG_W;
  localparam ENTRIES = 4096;
  localparam longint unsigned LINE_MASK = (64'd1 << LINE_W) - 1;

  logic clk = 1'b0;
  always #1 clk = !clk;

  // DUT
  logic                      rst_n = 1'b0;
  logic [`KN_MEM_ADDR_W-1:0] cfg_kmer_base = '0;
  logic                      s_req_valid = 1'b0;
  wire                       s_req_ready;
  logic [         CTX_W-1:0] s_req_ctx;
  logic [    `KN_KMER_W-1:0] s_req_value;
  wire  [         PORTS-1:0] m_mem_valid;
  logic [         PORTS-1:0] m_mem_ready = '0;
  wire  [  PORTS*LINE_W-1:0] m_mem_line;
  wire  [   PORTS*TAG_W-1:0] m_mem_tag;
  logic                      s_fill_valid = 1'b0;
  wire                       s_fill_ready;
  logic [         TAG_W-1:0] s_fill_tag;
  logic [`KN_MEM_DATA_W-1:0] s_fill_data;
  logic [    `KN_MERR_W-1:0] s_fill_err;
  wire                       m_ret_valid;
  logic                      m_ret_ready = 1'b0;
  wire  [         CTX_W-1:0] m_ret_ctx;
  wire  [     `KN_IVL_W-1:0] m_ret_ivl;
  wire  [  `KN_STATUS_W-1:0] m_ret_status;
  wire                       busy;

  kn_kmer #(
      .CONTEXTS(CONTEXTS),
      .CREDITS (CREDITS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_kmer_base(cfg_kmer_base),
      .s_req_valid  (s_req_valid),
      .s_req_ready  (s_req_ready),
      .s_req_ctx    (s_req_ctx),
      .s_req_value  (s_req_value),
      .m_mem_valid  (m_mem_valid),
      .m_mem_ready  (m_mem_ready),
      .m_mem_line   (m_mem_line),
      .m_mem_tag    (m_mem_tag),
      .s_fill_valid (s_fill_valid),
      .s_fill_ready (s_fill_ready),
      .s_fill_tag   (s_fill_tag),
      .s_fill_data  (s_fill_data),
      .s_fill_err   (s_fill_err),
      .m_ret_valid  (m_ret_valid),
      .m_ret_ready  (m_ret_ready),
      .m_ret_ctx    (m_ret_ctx),
      .m_ret_ivl    (m_ret_ivl),
      .m_ret_status (m_ret_status),
      .busy         (busy)
  );

  // Settings
  int seed = 1;
  int lookups = 20000;
  int req_gap_percent = 20;
  int req_rate_percent = 95;
  int mem_ready_percent = 70;
  int ret_ready_percent = 70;
  int max_delay = 100;
  int slverr = 0;
  int reserved = 0;
  int hold_port = -1;
  int hold_from = 0;
  int hold_cycles = 0;
  int stuck_contexts = 0;
  int slow_port = -1;
  int slow_from = 0;
  int slow_cycles = 0;
  int slow_delay = 0;
  int read_bound = 0;
  int min_free_reads = 0;
  int ret_pause_from = -1;
  int ret_pause_cycles = 0;
  int reset_at = 0;
  int resets = 0;
  int watchdog = 20000;

  int errors = 0;
  longint cycle = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  function automatic longint unsigned mix(input longint unsigned value);
    longint unsigned z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic int fold(input longint unsigned line);
    int port = 0;
    for (int group = 0; group < LINE_W / 2; group++) port ^= int'((line >> (2 * group)) & 3);
    return port;
  endfunction

  // Table image: ENTRIES entries from value value_first on, at the line
  // base_line + value / 4. Some entries have a reserved byte set.
  bit [127:0] image[ENTRIES];
  longint unsigned base_line;
  int value_first;

  function automatic bit [127:0] entry_of(input longint unsigned value);
    longint unsigned offset = value - longint'(value_first);
    bit [127:0] entry;
    if (value >= value_first && offset < ENTRIES) return image[offset];
    entry = {mix(value ^ 64'h1111), mix(value ^ 64'h2222)};
    entry[127:120] = 8'hA5;
    return entry;
  endfunction

  function automatic bit [511:0] line_data(input longint unsigned line);
    bit [511:0] data;
    longint unsigned first = ((line - base_line) & LINE_MASK) << 2;
    for (int slot = 0; slot < 4; slot++) data[128*slot+:128] = entry_of(first + slot);
    return data;
  endfunction

  // Contexts
  typedef enum {
    IDLE,
    WANT,
    ASKED
  } ctx_state_t;

  ctx_state_t state[CONTEXTS];
  longint ready_at[CONTEXTS];
  int value_of[CONTEXTS];
  longint asked_at[CONTEXTS];
  bit read_seen[CONTEXTS];
  bit line_back[CONTEXTS];
  int port_of[CONTEXTS];
  int status_of[CONTEXTS];
  bit [119:0] ivl_of[CONTEXTS];

  typedef struct {
    longint due;
    int ctx;
    logic [TAG_W-1:0] tag;
    bit [511:0] data;
    logic [`KN_MERR_W-1:0] err;
  } fill_t;

  fill_t fills[$];

  int issued = 0;
  int returned = 0;
  int in_flight[PORTS];
  int most_in_flight[PORTS];
  int count_slverr = 0;
  int count_reserved = 0;
  int count_free_reads = 0;
  int count_late_free_reads = 0;
  int count_held_waits = 0;
  int count_first_cycle = 0;
  int count_resets = 0;
  int count_lost = 0;
  int count_two_ports = 0;
  longint longest_free_wait = 0;
  longint last_progress = 0;
  int reset_cycles = 5;
  int reset_edges = 0;
  bit first_pending = 1'b0;
  longint released_at = 0;

  function automatic bit in_window(input longint at, input int from, input int cycles);
    return at >= from && at < from + cycles;
  endfunction

  function automatic bit port_held_at(input longint at);
    return hold_port >= 0 && in_window(at, hold_from, hold_cycles);
  endfunction

  // A value for a context. While the hold is on, only the first
  // stuck_contexts contexts may ask for a line of the held port.
  function automatic int pick_value(input int ctx);
    int value;
    do begin
      value = value_first + $urandom_range(0, ENTRIES - 1);
    end while (port_held_at(
        cycle
    ) && ctx >= stuck_contexts && fold(
        (base_line + (value >> 2)) & LINE_MASK
    ) == hold_port);
    return value;
  endfunction

  function automatic void clear_all();
    foreach (state[ctx]) begin
      state[ctx] = IDLE;
      ready_at[ctx] = cycle + $urandom_range(0, 20);
    end
    foreach (in_flight[port]) in_flight[port] = 0;
    fills.delete();
  endfunction

  function automatic void take_read(input int port);
    logic [TAG_W-1:0] tag = m_mem_tag[port*TAG_W+:TAG_W];
    longint unsigned line = m_mem_line[port*LINE_W+:LINE_W];
    int ctx = tag[2+:CTX_W];
    fill_t fill;
    longint unsigned expected_line;
    if (tag[`KN_MTAG_KIND] != `KN_MTAG_KMER || (tag[`KN_MTAG_INDEX] >> (CTX_W + 2)) != 0) begin
      fail($sformatf("line read with tag %0h", tag));
      return;
    end
    if (state[ctx] != ASKED || read_seen[ctx]) begin
      fail($sformatf("line read for context %0d, which has no lookup waiting", ctx));
      return;
    end
    expected_line = (base_line + (value_of[ctx] >> 2)) & LINE_MASK;
    if (line != expected_line || tag[1:0] != value_of[ctx][1:0]) begin
      fail($sformatf(
           "context %0d value %0h: line %0h slot %0d, expected line %0h slot %0d",
           ctx,
           value_of[ctx],
           line,
           tag[1:0],
           expected_line,
           value_of[ctx][1:0]
           ));
    end
    if (fold(line) != port) fail($sformatf("line %0h on port %0d", line, port));
    read_seen[ctx] = 1'b1;
    port_of[ctx]   = port;
    in_flight[port]++;
    if (in_flight[port] > most_in_flight[port]) most_in_flight[port] = in_flight[port];
    if (in_flight[port] > PORT_CREDITS)
      fail($sformatf("%0d lookups in flight on port %0d", in_flight[port], port));

    // Reads on ports other than the held and the slow one leave within the
    // bound while the hold is on
    if (port_held_at(cycle) && port != hold_port && port != slow_port) begin
      count_free_reads++;
      if (cycle >= hold_from + hold_cycles - 1000) count_late_free_reads++;
      if (cycle - asked_at[ctx] > longest_free_wait) longest_free_wait = cycle - asked_at[ctx];
      if (read_bound > 0 && cycle - asked_at[ctx] > read_bound) begin
        fail($sformatf(
             "read of context %0d on free port %0d left %0d cycles after its request",
             ctx,
             port,
             cycle - asked_at[ctx]
             ));
      end
    end

    fill.ctx = ctx;
    fill.tag = tag;
    fill.due = cycle + 1 + $urandom_range(0, max_delay);
    if (port == slow_port && in_window(cycle, slow_from, slow_cycles)) fill.due += slow_delay;
    fill.data = line_data(line);
    fill.err  = ($urandom_range(0, 999) < slverr) ? `KN_MERR_SLVERR : `KN_MERR_OK;
    if (fill.err == `KN_MERR_SLVERR) begin
      count_slverr++;
      status_of[ctx] = `KN_ST_MEM_ERROR;
      ivl_of[ctx] = '0;
      fill.data = {16{$urandom()}};
    end else begin
      bit [127:0] entry = entry_of(value_of[ctx]);
      if (entry[127:120] != 8'd0) begin
        count_reserved++;
        status_of[ctx] = `KN_ST_FORMAT_ERROR;
        ivl_of[ctx] = '0;
      end else begin
        status_of[ctx] = `KN_ST_OK;
        ivl_of[ctx] = entry[119:0];
      end
    end
    fills.push_back(fill);
  endfunction

  function automatic void check_return();
    int ctx = m_ret_ctx;
    if (state[ctx] != ASKED || !line_back[ctx]) begin
      fail($sformatf("interval for context %0d, which has no line back", ctx));
      return;
    end
    if (m_ret_status != status_of[ctx] || m_ret_ivl != ivl_of[ctx]) begin
      fail($sformatf(
           "context %0d value %0h: status %0h interval %h, expected %0h %h",
           ctx,
           value_of[ctx],
           m_ret_status,
           m_ret_ivl,
           status_of[ctx],
           ivl_of[ctx]
           ));
    end
    in_flight[port_of[ctx]]--;
    state[ctx] = IDLE;
    ready_at[ctx] = cycle + (($urandom_range(0, 99) < req_gap_percent) ? $urandom_range(1, 40) : 0);
    returned++;
    last_progress = cycle;
  endfunction

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("lookups=%d", lookups));
    void'($value$plusargs("req_gap=%d", req_gap_percent));
    void'($value$plusargs("req_rate=%d", req_rate_percent));
    void'($value$plusargs("mem_ready=%d", mem_ready_percent));
    void'($value$plusargs("ret_ready=%d", ret_ready_percent));
    void'($value$plusargs("max_delay=%d", max_delay));
    void'($value$plusargs("slverr=%d", slverr));
    void'($value$plusargs("reserved=%d", reserved));
    void'($value$plusargs("hold_port=%d", hold_port));
    void'($value$plusargs("hold_from=%d", hold_from));
    void'($value$plusargs("hold_cycles=%d", hold_cycles));
    void'($value$plusargs("stuck_contexts=%d", stuck_contexts));
    void'($value$plusargs("slow_port=%d", slow_port));
    void'($value$plusargs("slow_from=%d", slow_from));
    void'($value$plusargs("slow_cycles=%d", slow_cycles));
    void'($value$plusargs("slow_delay=%d", slow_delay));
    void'($value$plusargs("read_bound=%d", read_bound));
    void'($value$plusargs("min_free_reads=%d", min_free_reads));
    void'($value$plusargs("ret_pause_from=%d", ret_pause_from));
    void'($value$plusargs("ret_pause_cycles=%d", ret_pause_cycles));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("watchdog=%d", watchdog));

    // A base whose line numbers carry through bit 20 within the table
    base_line = ((longint'($urandom()) << 2) ^ longint'($urandom())) & LINE_MASK;
    base_line = (base_line | 64'hF_FFFF) - 64'd300;
    cfg_kmer_base = base_line << 6;
    value_first = 4 * $urandom_range(0, ((1 << `KN_KMER_W) - ENTRIES) / 4);
    foreach (image[i]) begin
      image[i] = {mix(longint'(i) ^ (longint'(seed) << 32)), mix(~longint'(i) ^ longint'(seed))};
      image[i][127:120] = ($urandom_range(0, 999) < reserved) ? 8'($urandom_range(1, 255)) : 8'd0;
    end
    foreach (most_in_flight[port]) most_in_flight[port] = 0;
    clear_all();
    $display("%0d contexts, table base %h, values %0h to %0h", CONTEXTS, cfg_kmer_base,
             value_first, value_first + ENTRIES - 1);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (!rst_n) begin
      // The first reset edge has not cleared the registers yet
      if (reset_edges > 0 && (s_req_ready || s_fill_ready || m_mem_valid != '0 || m_ret_valid || busy))
        fail("a handshake signal or busy is high in reset");
      reset_edges++;
      if (reset_cycles > 0) reset_cycles--;
      else begin
        rst_n <= 1'b1;
        reset_edges = 0;
        last_progress = cycle;
        first_pending = 1'b1;
        released_at = cycle + 1;

        // A request in the first cycle after reset
        state[0] = WANT;
        s_req_valid <= 1'b1;
        s_req_ctx   <= 0;
        value_of[0] = pick_value(0);
        s_req_value <= value_of[0];
      end
    end else begin
      // Transfers at this edge
      if (s_req_valid && s_req_ready) begin
        automatic int ctx = s_req_ctx;
        if (first_pending) begin
          if (ctx != 0 || cycle - released_at > 1)
            fail($sformatf(
                 "the request of the first cycle after reset taken %0d cycles late",
                 cycle - released_at
                 ));
          count_first_cycle++;
          first_pending = 1'b0;
        end
        state[ctx] = ASKED;
        read_seen[ctx] = 1'b0;
        line_back[ctx] = 1'b0;
        asked_at[ctx] = cycle;
        issued++;
        s_req_valid <= 1'b0;
      end

      begin
        automatic int reads = 0;
        for (int port = 0; port < PORTS; port++) begin
          if (m_mem_valid[port] && m_mem_ready[port]) begin
            take_read(port);
            reads++;
          end
        end
        if (reads > 1) count_two_ports++;
        if (port_held_at(cycle) && m_mem_valid[hold_port]) count_held_waits++;
      end

      if (s_fill_valid) begin
        if (!s_fill_ready) fail("line return stalled");
      end

      // A lookup for a free port never waits past the bound while the hold
      // is on, read or not
      if (read_bound > 0 && port_held_at(cycle)) begin
        foreach (state[ctx]) begin
          if (state[ctx] == ASKED && !read_seen[ctx] && cycle - asked_at[ctx] == read_bound + 1) begin
            automatic int port = fold((base_line + (value_of[ctx] >> 2)) & LINE_MASK);
            if (port != hold_port && port != slow_port)
              fail($sformatf(
                   "read of context %0d for free port %0d still waits %0d cycles after its request",
                   ctx,
                   port,
                   read_bound + 1
                   ));
          end
        end
      end

      if (m_ret_valid && m_ret_ready) check_return();

      // Line returns, one a cycle, in random order among those due
      begin
        automatic int due[$];
        foreach (fills[i]) if (fills[i].due <= cycle) due.push_back(i);
        if (due.size() > 0) begin
          automatic int pick = due[$urandom_range(due.size()-1)];
          automatic fill_t fill = fills[pick];
          fills.delete(pick);
          s_fill_valid <= 1'b1;
          s_fill_tag   <= fill.tag;
          s_fill_data  <= fill.data;
          s_fill_err   <= fill.err;
          line_back[fill.ctx] = 1'b1;
        end else begin
          s_fill_valid <= 1'b0;
          s_fill_tag   <= 'x;
          s_fill_data  <= 'x;
          s_fill_err   <= 'x;
        end
      end

      // Readies
      for (int port = 0; port < PORTS; port++) begin
        if (port == hold_port && port_held_at(cycle + 1)) m_mem_ready[port] <= 1'b0;
        else m_mem_ready[port] <= $urandom_range(0, 99) < mem_ready_percent;
      end
      m_ret_ready <= (ret_pause_from >= 0 && in_window(
          cycle + 1, ret_pause_from, ret_pause_cycles
      )) ? 1'b0 : ($urandom_range(
          0, 99
      ) < ret_ready_percent);

      // Requests: a context with nothing outstanding asks again after its gap
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (state[ctx] == IDLE && ready_at[ctx] <= cycle && issued < lookups) state[ctx] = WANT;
      end
      if (!(s_req_valid && !s_req_ready) && issued < lookups) begin
        automatic int wanting[$];
        foreach (state[ctx]) if (state[ctx] == WANT) wanting.push_back(ctx);
        if (wanting.size() > 0 && $urandom_range(0, 99) < req_rate_percent) begin
          automatic int ctx = wanting[$urandom_range(wanting.size()-1)];
          value_of[ctx] = pick_value(ctx);
          s_req_valid <= 1'b1;
          s_req_ctx   <= ctx;
          s_req_value <= value_of[ctx];
        end
      end

      // Reset in mid-traffic: whatever the unit holds is lost
      if (count_resets < resets && cycle >= reset_at * (count_resets + 1)) begin
        count_resets++;
        foreach (state[ctx]) if (state[ctx] == ASKED) count_lost++;
        $display("reset at cycle %0d with %0d lookups open", cycle, issued - returned);
        issued = returned;
        clear_all();
        rst_n <= 1'b0;
        reset_cycles = 4;
        s_req_valid  <= 1'b0;
        s_fill_valid <= 1'b0;
      end else if (issued >= lookups && issued == returned && !s_req_valid) begin
        // Busy falls within two cycles of the last interval
        repeat (3) @(posedge clk);
        if (busy) fail("busy after the last interval");
        $display("lookups %0d, SLVERR %0d, reserved byte set %0d, resets %0d (%0d lookups lost)",
                 returned, count_slverr, count_reserved, count_resets, count_lost);
        $display(
            "requests in the first cycle after reset taken %0d, reads on two ports in a cycle %0d",
            count_first_cycle, count_two_ports);
        $display("most lookups in flight by port: %0d %0d %0d %0d (credits %0d each)",
                 most_in_flight[0], most_in_flight[1], most_in_flight[2], most_in_flight[3],
                 PORT_CREDITS);
        if (hold_port >= 0) begin
          $display(
              "port %0d held for %0d cycles: %0d reads left on the free ports (%0d in its last 1,000 cycles), the longest %0d cycles after its request, %0d cycles with a held read",
              hold_port, hold_cycles, count_free_reads, count_late_free_reads, longest_free_wait,
              count_held_waits);
          if (count_late_free_reads == 0)
            fail("no read left on the free ports in the last 1,000 cycles of the hold");
          if (count_free_reads < min_free_reads)
            fail($sformatf(
                 "only %0d reads left on the free ports while port %0d was held",
                 count_free_reads,
                 hold_port
                 ));
          if (count_held_waits == 0) fail("no read waited on the held port");
        end
        if (slow_port >= 0 && most_in_flight[slow_port] != PORT_CREDITS)
          fail($sformatf("the slow port %0d never used all its credits", slow_port));
        if (ret_pause_from >= 0) begin
          foreach (most_in_flight[port]) begin
            if (most_in_flight[port] != PORT_CREDITS)
              fail($sformatf("port %0d never used all its credits", port));
          end
        end
        if (slverr > 0 && count_slverr == 0) fail("no SLVERR was returned");
        if (reserved > 0 && count_reserved == 0) fail("no entry had its reserved byte set");
        if (count_first_cycle < 1 + resets)
          fail("a request in the first cycle after reset was lost");
        if (resets > 0 && count_lost == 0) fail("no reset in mid-traffic");
        if (errors == 0) $display("TEST PASSED");
        else $display("TEST FAILED: %0d errors", errors);
        $finish;
      end

      if (cycle - last_progress > watchdog) begin
        $display("TEST FAILED: watchdog, %0d lookups open, no interval for %0d cycles",
                 issued - returned, watchdog);
        $error("watchdog");
        $finish;
      end
    end
  end

endmodule

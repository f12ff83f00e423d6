// kn_loc_contig testbench: cluster drivers, table loads and a reference from the specification
`include "kn_defs.vh"

module tb_contig;

`ifdef TB_CONTIGS
  localparam CONTIGS = `TB_CONTIGS;
`else
  localparam CONTIGS = 16384;
`endif
  localparam CLUSTERS = 4;
  localparam COUNT_W = $clog2(CONTIGS + 1);
  localparam INDEX_W = $clog2(CONTIGS);
  localparam WALK_LIMIT = 400000;
  localparam longint unsigned MAX_FWD_LEN = 64'h1_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic [CLUSTERS-1:0] s_walk_valid;
  logic [CLUSTERS-1:0] s_walk_ready;
  logic [CLUSTERS*7-1:0] s_walk_epoch;
  logic [CLUSTERS*12-1:0] s_walk_read;
  logic [CLUSTERS*27-1:0] s_walk_slot;
  logic [CLUSTERS*10-1:0] s_walk_occ;
  logic [CLUSTERS*9-1:0] s_walk_len;
  logic [CLUSTERS*40-1:0] s_walk_sa;
  logic [CLUSTERS*8-1:0] s_walk_status;
  logic m_pos_valid;
  logic m_pos_ready;
  logic [6:0] m_pos_epoch;
  logic [26:0] m_pos_slot;
  logic [255:0] m_pos_data;
  logic [39:0] cfg_fwd_len;
  logic [COUNT_W-1:0] cfg_contig_count;
  logic contig_wr_valid;
  logic [INDEX_W-1:0] contig_wr_index;
  logic [39:0] contig_wr_start;
  logic busy;

  kn_loc_contig #(
      .CLUSTERS(CLUSTERS),
      .CONTIGS (CONTIGS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_walk_valid    (s_walk_valid),
      .s_walk_ready    (s_walk_ready),
      .s_walk_epoch    (s_walk_epoch),
      .s_walk_read     (s_walk_read),
      .s_walk_slot     (s_walk_slot),
      .s_walk_occ      (s_walk_occ),
      .s_walk_len      (s_walk_len),
      .s_walk_sa       (s_walk_sa),
      .s_walk_status   (s_walk_status),
      .m_pos_valid     (m_pos_valid),
      .m_pos_ready     (m_pos_ready),
      .m_pos_epoch     (m_pos_epoch),
      .m_pos_slot      (m_pos_slot),
      .m_pos_data      (m_pos_data),
      .cfg_fwd_len     (cfg_fwd_len),
      .cfg_contig_count(cfg_contig_count),
      .contig_wr_valid (contig_wr_valid),
      .contig_wr_index (contig_wr_index),
      .contig_wr_start (contig_wr_start),
      .busy            (busy)
  );

  // Reference table, as the host wrote it
  longint unsigned starts[CONTIGS];
  int contig_count;
  longint unsigned fwd_len;

  // Largest index below the count whose start is at or below x (upper bound, minus one)
  function automatic int contig_of(longint unsigned x);
    int low = 0;
    int high = contig_count;
    while (low < high) begin
      int middle = (low + high) / 2;
      if (starts[middle] <= x) low = middle + 1;
      else high = middle;
    end
    return low - 1;
  endfunction

  // The same by a plain scan, to check the search above on small tables
  function automatic int contig_scan(longint unsigned x);
    int found = -1;
    for (int i = 0; i < contig_count; i++) if (starts[i] <= x) found = i;
    return found;
  endfunction

  typedef struct {
    logic [6:0]  epoch;
    logic [11:0] read;
    logic [26:0] slot;
    logic [9:0]  occ;
    logic [8:0]  len;
    logic [39:0] sa;
    logic [7:0]  status;
  } walk_t;

  // Position record of a walk, from the specification's "Contigs and
  // strands", "Position record" and "Locate" sections
  function automatic logic [255:0] expected_record(walk_t walk);
    logic [255:0] record = '0;
    longint unsigned p = walk.sa;
    longint unsigned m = walk.len;
    longint unsigned x;
    logic reverse;
    logic boundary = 1'b0;
    int first, last;
    record[127:120] = 8'h02;
    record[143:128] = 16'(walk.read);
    record[119:104] = 16'(walk.occ);
    record[103:96]  = walk.status;
    if (walk.status != `KN_ST_OK) return record;

    record[183:144] = walk.sa;
    reverse = (p >= fwd_len);
    record[87:80] = {7'd0, reverse};
    if (!reverse && p + m > fwd_len) boundary = 1'b1;
    else if (reverse && p + m > 2 * fwd_len) boundary = 1'b1;
    else begin
      x = reverse ? 2 * fwd_len - p - m : p;
      first = contig_of(x);
      last = contig_of(x + m - 1);
      if (contig_count <= 64) begin
        if (first != contig_scan(x) || last != contig_scan(x + m - 1)) begin
          errors++;
          $display("ERROR reference: search and scan disagree at %0d", x);
        end
      end
      if (first != last) boundary = 1'b1;
      else begin
        record[39:0]  = 40'(x - starts[first]);
        record[79:64] = 16'(first);
      end
    end
    record[95:88] = {7'd0, boundary};
    return record;
  endfunction

  // Scoreboard by record slot, which is unique per walk in this bench
  logic [255:0] expected_data[int unsigned];
  logic [6:0] expected_epoch[int unsigned];
  int sent = 0;
  int received = 0;
  int boundary_seen = 0;
  int reverse_seen = 0;
  int mapped_seen = 0;
  int failed_seen = 0;
  int first_contig_seen = 0;
  int last_contig_seen = 0;

  // Cluster drivers
  walk_t queue[CLUSTERS][$];
  int offer_percent = 100;
  int accept_percent = 100;
  logic driving = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_walk_valid <= '0;
    end else begin
      for (int cluster = 0; cluster < CLUSTERS; cluster++) begin
        automatic logic taken_now = s_walk_valid[cluster] && s_walk_ready[cluster];
        if (taken_now) begin
          automatic walk_t taken = queue[cluster].pop_front();
          expected_data[taken.slot]  = expected_record(taken);
          expected_epoch[taken.slot] = taken.epoch;
          sent++;
          s_walk_valid[cluster] <= 1'b0;
        end
        if ((!s_walk_valid[cluster] || taken_now) && queue[cluster].size() > 0 && $urandom_range(
                99
            ) < offer_percent) begin
          automatic walk_t next = queue[cluster][0];
          s_walk_valid[cluster] <= 1'b1;
          s_walk_epoch[cluster*7+:7] <= next.epoch;
          s_walk_read[cluster*12+:12] <= next.read;
          s_walk_slot[cluster*27+:27] <= next.slot;
          s_walk_occ[cluster*10+:10] <= next.occ;
          s_walk_len[cluster*9+:9] <= next.len;
          s_walk_sa[cluster*40+:40] <= next.sa;
          s_walk_status[cluster*8+:8] <= next.status;
        end
      end
    end
  end

  // Output side: random backpressure, with long stalls now and then
  int stall_left = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      m_pos_ready <= 1'b0;
      stall_left  <= 0;
    end else begin
      if (m_pos_valid && m_pos_ready) begin
        automatic int unsigned slot = m_pos_slot;
        received++;
        if (!expected_data.exists(slot)) begin
          errors++;
          $display("ERROR record for slot %0d that was not sent or was already written", slot);
        end else begin
          if (m_pos_data !== expected_data[slot] || m_pos_epoch !== expected_epoch[slot]) begin
            errors++;
            if (errors < 20) begin
              $display("ERROR slot %0d: got epoch %h record %h", slot, m_pos_epoch, m_pos_data);
              $display("ERROR slot %0d: expected epoch %h record %h", slot, expected_epoch[slot],
                       expected_data[slot]);
            end
          end
          if (m_pos_data[103:96] != 8'h00) failed_seen++;
          else if (m_pos_data[88]) boundary_seen++;
          else begin
            mapped_seen++;
            if (m_pos_data[79:64] == 16'd0) first_contig_seen++;
            if (m_pos_data[79:64] == 16'(contig_count - 1)) last_contig_seen++;
          end
          if (m_pos_data[103:96] == 8'h00 && m_pos_data[80]) reverse_seen++;
          expected_data.delete(slot);
          expected_epoch.delete(slot);
        end
      end
      if (stall_left > 0) begin
        stall_left  <= stall_left - 1;
        m_pos_ready <= 1'b0;
      end else if (accept_percent < 100 && $urandom_range(999) == 0) begin
        stall_left  <= $urandom_range(200, 20);
        m_pos_ready <= 1'b0;
      end else begin
        m_pos_ready <= ($urandom_range(99) < accept_percent);
      end
    end
  end

  // Table loading through the write port, while the stage is empty
  task automatic write_table();
    if (busy) begin
      errors++;
      $display("ERROR table written while busy");
    end
    for (int i = 0; i < contig_count; i++) begin
      contig_wr_valid <= 1'b1;
      contig_wr_index <= INDEX_W'(i);
      contig_wr_start <= 40'(starts[i]);
      @(posedge clk);
    end
    contig_wr_valid  <= 1'b0;
    cfg_contig_count <= COUNT_W'(contig_count);
    cfg_fwd_len      <= 40'(fwd_len);
    repeat (3) @(posedge clk);
  endtask

  // Contig lengths: 0 mixed, 1 all one base, 2 long enough to reach L near 2^32
  task automatic make_table(int count, int kind);
    longint unsigned position = 0;
    longint unsigned limit = MAX_FWD_LEN / count;
    contig_count = count;
    for (int i = 0; i < count; i++) begin
      longint unsigned length;
      starts[i] = position;
      case (kind)
        1: length = 1;
        2: length = (longint'($urandom()) % limit) + 1;
        default: begin
          case ($urandom_range(
              4
          ))
            0: length = 1;
            1: length = $urandom_range(8, 1);
            2: length = $urandom_range(400, 9);
            3: length = $urandom_range(5000, 300);
            default: length = $urandom_range(100000, 1);
          endcase
        end
      endcase
      position += length;
    end
    fwd_len = position;
    write_table();
  endtask

  // End of contig i (exclusive)
  function automatic longint unsigned contig_end(int i);
    return (i + 1 < contig_count) ? starts[i+1] : fwd_len;
  endfunction

  int unsigned next_slot = 0;

  function automatic walk_t new_walk(longint unsigned sa, int len, logic [7:0] status);
    walk_t walk;
    walk.epoch = 7'($urandom());
    walk.read  = 12'($urandom());
    walk.slot  = 27'(next_slot);
    next_slot++;
    walk.occ = 10'($urandom());
    walk.len = 9'(len);
    walk.sa = 40'(sa);
    walk.status = status;
    return walk;
  endfunction

  // Seed of length m at forward coordinate x on either strand
  function automatic walk_t seed_at(longint unsigned x, int m, logic reverse);
    return new_walk(reverse ? 2 * fwd_len - x - m : x, m, `KN_ST_OK);
  endfunction

  function automatic int max_len(longint unsigned room);
    return (room < 320) ? int'(room) : 320;
  endfunction

  function automatic walk_t random_walk();
    int   kind = $urandom_range(99);
    logic reverse = $urandom_range(1);
    if (kind < 8) begin
      // failed walk: the rest of its fields are anything
      logic [7:0] codes[3] = '{`KN_ST_MEM_ERROR, `KN_ST_FORMAT_ERROR, `KN_ST_ABORTED};
      return new_walk({$urandom(), $urandom()}, $urandom_range(511), codes[$urandom_range(2)]);
    end else if (kind < 30) begin
      // anywhere in the text
      longint unsigned p = {$urandom(), $urandom()} % (2 * fwd_len);
      return new_walk(p, $urandom_range(max_len(2 * fwd_len - p), 1), `KN_ST_OK);
    end else if (kind < 70) begin
      // near a contig start or end, fitting or crossing by a little
      int i = $urandom_range(contig_count - 1);
      int m = $urandom_range(max_len(fwd_len), 1);
      longint x;
      if ($urandom_range(1)) x = longint'(starts[i]) + $urandom_range(6) - 3;
      else x = longint'(contig_end(i)) - m + $urandom_range(4) - 2;
      if (x < 0) x = 0;
      if (x + m > fwd_len) x = fwd_len - m;
      return seed_at(x, m, reverse);
    end else if (kind < 80) begin
      // exactly one contig, a whole short one or the tail of a long one
      int i = $urandom_range(contig_count - 1);
      longint unsigned length = contig_end(i) - starts[i];
      int m = max_len(length);
      return seed_at(contig_end(i) - m, m, reverse);
    end else if (kind < 90) begin
      // across the strand boundary, or ending exactly on it
      int m = $urandom_range(max_len(fwd_len), 1);
      longint unsigned back = (m > 1 && $urandom_range(3) != 0) ? $urandom_range(m - 1, 1) : m;
      return new_walk(fwd_len - back, m, `KN_ST_OK);
    end else begin
      // first and last base of the forward text
      case ($urandom_range(
          4
      ))
        0: return seed_at(0, $urandom_range(max_len(fwd_len), 1), reverse);
        1: return seed_at(fwd_len - 1, 1, reverse);
        2: begin
          int m = $urandom_range(max_len(fwd_len), 1);
          return seed_at(fwd_len - m, m, reverse);
        end
        3: begin
          // a damaged sample: a reverse seed that runs past the end of the text
          int m = $urandom_range(max_len(fwd_len), 2);
          return new_walk(2 * fwd_len - $urandom_range(m - 1, 1), m, `KN_ST_OK);
        end
        default: return new_walk(fwd_len, 1, `KN_ST_OK);
      endcase
    end
  endfunction

  task automatic queue_walks(int count);
    for (int n = 0; n < count; n++) begin
      int cluster = $urandom_range(CLUSTERS - 1);
      queue[cluster].push_back(random_walk());
    end
  endtask

  function automatic int queued();
    int total = 0;
    for (int cluster = 0; cluster < CLUSTERS; cluster++) total += queue[cluster].size();
    return total;
  endfunction

  // Wait until every queued walk has come back
  task automatic drain(string what);
    longint start = cycle;
    while (queued() != 0 || expected_data.size() != 0 || busy) begin
      @(posedge clk);
      if (cycle - start > 200000) begin
        $display("TEST FAILED: %s did not drain (%0d queued, %0d outstanding)", what, queued(),
                 expected_data.size());
        $error("drain watchdog");
        $finish;
      end
    end
    $display("%s: %0d walks done", what, sent);
  endtask

  task automatic run_table(string what, int count, int kind, int walks);
    if (count > CONTIGS) count = CONTIGS;
    make_table(count, kind);
    offer_percent  = $urandom_range(100, 30);
    accept_percent = $urandom_range(100, 30);
    queue_walks(walks);
    drain($sformatf("%s (%0d contigs, L %0d)", what, count, fwd_len));
  endtask

  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      #0;
      if (m_pos_valid || s_walk_ready != '0) begin
        errors++;
        $display("ERROR valid or ready high in reset");
      end
    end
    rst_n <= 1'b1;
  endtask

  int walks_per_table;

  initial begin
    s_walk_valid = '0;
    contig_wr_valid = 1'b0;
    contig_wr_index = '0;
    contig_wr_start = '0;
    cfg_contig_count = COUNT_W'(1);
    cfg_fwd_len = 40'd1;
    contig_count = 1;
    starts[0] = 0;
    fwd_len = 1;
    walks_per_table = (CONTIGS > 1024) ? 3000 : 1500;
    apply_reset(5);
    repeat (2) @(posedge clk);

`ifdef TEST_RATE
    // Every cluster always offers and the output never stalls
    make_table(CONTIGS, 0);
    offer_percent  = 100;
    accept_percent = 100;
    queue_walks(4000);
    begin
      longint first_cycle;
      int first_received;
      wait (received > 0);
      first_cycle = cycle;
      first_received = received;
      drain("rate");
      $display(
          "contig stage: %.3f walks per cycle over %0d walks (target 0.12 positions per cycle)",
          real'(received - first_received) / real'(cycle - first_cycle), received - first_received);
      if (real'(received - first_received) / real'(cycle - first_cycle) < 0.12) begin
        errors++;
        $display("ERROR contig stage below 0.12 walks per cycle");
      end
    end
`elsif TEST_RESET
    // Reset in mid-traffic, then walks from the first cycle after it
    make_table(CONTIGS, 0);
    for (int round = 0; round < 4; round++) begin
      offer_percent  = 100;
      accept_percent = $urandom_range(100, 20);
      queue_walks(600);
      repeat ($urandom_range(300, 20)) @(posedge clk);
      // Two cycles at least: the checkers' disable iff sees the current
      // reset, which a one-cycle pulse has already released at its only edge
      apply_reset($urandom_range(4, 2));
      sent -= expected_data.size();
      for (int cluster = 0; cluster < CLUSTERS; cluster++) queue[cluster].delete();
      expected_data.delete();
      expected_epoch.delete();
      queue_walks(400);
      drain($sformatf("after reset %0d", round));
    end
`else
    // One contig, two, a full table of one-base contigs, then random sizes
    run_table("one contig", 1, 0, walks_per_table / 2);
    run_table("two contigs", 2, 0, walks_per_table / 2);
    run_table("full, one-base contigs", CONTIGS, 1, walks_per_table);
    run_table("reload, fewer contigs", $urandom_range(CONTIGS / 2, 1), 0, walks_per_table);
    run_table("full, mixed", CONTIGS, 0, walks_per_table);
    run_table("reload, three contigs", 3, 2, walks_per_table);
    run_table("full, long contigs", CONTIGS, 2, walks_per_table);
    run_table("reload, one fewer", CONTIGS - 1, 0, walks_per_table);
    for (int round = 0; round < 4; round++) begin
      run_table("random", $urandom_range(CONTIGS, 1), $urandom_range(2), walks_per_table);
    end
`endif

    $display(
        "records: %0d mapped (%0d in contig 0, %0d in the last), %0d reverse, %0d boundary, %0d failed",
        mapped_seen, first_contig_seen, last_contig_seen, reverse_seen, boundary_seen, failed_seen);
    if (sent != received) begin
      errors++;
      $display("ERROR %0d walks sent, %0d records received", sent, received);
    end
`ifndef TEST_RESET
    if (boundary_seen == 0 || reverse_seen == 0 || failed_seen == 0 || last_contig_seen == 0) begin
      errors++;
      $display("ERROR a record kind was never produced");
    end
`endif
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("tb_contig failed");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    wait (cycle > 2_000_000);
    $display("TEST FAILED: watchdog");
    $error("watchdog");
    $finish;
  end

endmodule

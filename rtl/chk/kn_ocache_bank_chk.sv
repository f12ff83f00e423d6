// Checker bound to kn_ocache_bank: set contents, MSHRs, credits and the walker
`include "kn_defs.vh"

module kn_ocache_bank_chk #(
    parameter SETS       = 128,
    parameter SET_W      = 7,
    parameter TAG_W      = 26,
    parameter KEY_W      = 33,
    parameter BANK_MSHRS = 32,
    parameter RESERVE    = 8
) (
    input                        clk,
    input                        rst_n,
    input                        invalidate,
    // tag stage
    input                        p0_fill_good,
    input [           SET_W-1:0] p0_set,
    input [           TAG_W-1:0] p0_tag,
    input [                 1:0] p0_victim,
    input [                 3:0] p0_ways_valid,
    // compare and data stages
    input                        p1_valid,
    input                        p1_fill,
    input [           SET_W-1:0] p1_set,
    input [                 3:0] p1_hit_ways,
    input [                 1:0] p1_hit_way,
    input                        p2_read,
    input                        p2_write,
    input [           SET_W-1:0] p2_set,
    input [                 1:0] p2_way,
    input                        p2_miss,
    input                        p2_allocate,
    input                        p2_direct,
    input                        p2_merge,
    input                        p2_close,
    input [                 5:0] p2_close_index,
    input [           KEY_W-1:0] p2_key,
    // MSHRs
    input [      BANK_MSHRS-1:0] mshr_valid,
    input                        fill_accept,
    input [                 5:0] fill_mshr,
    input [BANK_MSHRS*KEY_W-1:0] mshr_keys,
    input [      BANK_MSHRS-1:0] p2_match,
    input                        p2_walk,
    input [                 6:0] free_count,
    // queues
    input [                 1:0] hit_push,
    input [                 1:0] hit_ready,
    input                        req_push,
    input                        req_ready,
    input                        chain_push,
    input                        chain_ready,
    // targets of the MSHRs
    input                        target_done,
    input                        busy,
    input                        lookup_held,
    input                        lookup_ready,
    input                        lookup_enters
);

  // Input register: a lookup is taken only while the register is empty or
  // its lookup enters the tag stage, and only a held lookup enters
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_ready == (!lookup_held || lookup_enters))
  else $error("kn_ocache_bank_chk: lookup ready %b with the input register %b and entry %b",
              lookup_ready, lookup_held, lookup_enters);

  assert property (@(posedge clk) disable iff (!rst_n) lookup_enters |-> lookup_held)
  else $error("kn_ocache_bank_chk: a lookup entered with the input register empty");

  // Busy is registered, so it follows one cycle later
  assert property (@(posedge clk) disable iff (!rst_n) lookup_held |=> busy)
  else $error("kn_ocache_bank_chk: busy low with a lookup in the input register");

  integer             i;

  // A miss merges, allocates or goes direct, exactly one of the three, and
  // nothing else does
  assert property (@(posedge clk) disable iff (!rst_n)
                   $onehot0({p2_allocate, p2_merge, p2_direct}) &&
                   (p2_miss == (p2_allocate || p2_merge || p2_direct)))
  else $error("kn_ocache_bank_chk: a miss did not take exactly one path");



  // Shadow of the tags, to find a tag written twice into one set
  reg     [TAG_W-1:0] shadow_tag  [0:SETS-1] [0:3];
  reg     [      3:0] shadow_valid[0:SETS-1];

  always @(posedge clk) begin
    if (!rst_n || invalidate) begin
      for (i = 0; i < SETS; i = i + 1) shadow_valid[i] <= 4'b0000;
    end else if (p0_fill_good) begin
      shadow_tag[p0_set][p0_victim]   <= p0_tag;
      shadow_valid[p0_set][p0_victim] <= 1'b1;
    end
  end

  wire [4*TAG_W-1:0] set_tags = {
    shadow_tag[p0_set][3], shadow_tag[p0_set][2], shadow_tag[p0_set][1], shadow_tag[p0_set][0]
  };
  wire [3:0] set_valid = shadow_valid[p0_set];

  function automatic bit tag_in_other_way(input logic [1:0] way, input logic [TAG_W-1:0] tag,
                                          input logic [4*TAG_W-1:0] tags, input logic [3:0] valid);
    for (int other = 0; other < 4; other++) begin
      if (other != way && valid[other] && tags[other*TAG_W+:TAG_W] == tag) return 1'b1;
    end
    return 1'b0;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n || invalidate)
      p0_fill_good |-> !tag_in_other_way(
      p0_victim, p0_tag, set_tags, set_valid
  ))
  else $error("kn_ocache_bank_chk: set %0d would hold tag %h twice", p0_set, p0_tag);

  assert property (@(posedge clk) disable iff (!rst_n) p0_fill_good |-> p0_ways_valid == set_valid)
  else $error("kn_ocache_bank_chk: valid bits of set %0d differ from the shadow", p0_set);

  // A hit matches one way only
  assert property (@(posedge clk) disable iff (!rst_n) p1_valid && !p1_fill |-> $onehot0(
      p1_hit_ways
  ))
  else $error("kn_ocache_bank_chk: lookup hits %b in set %0d", p1_hit_ways, p1_set);

  // One MSHR per line, and a direct read only with every MSHR busy
  function automatic bit key_in_mshrs(input logic [KEY_W-1:0] key,
                                      input logic [BANK_MSHRS-1:0] valid,
                                      input logic [BANK_MSHRS*KEY_W-1:0] keys);
    for (int m = 0; m < BANK_MSHRS; m++) begin
      if (valid[m] && keys[m*KEY_W+:KEY_W] == key) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A lookup comes after the fill of its own slot, so the MSHR that the fill
  // closes in this cycle is already gone for it
  logic [BANK_MSHRS-1:0] mshr_open;

  always_comb begin
    mshr_open = mshr_valid;
    if (p2_close) mshr_open[p2_close_index] = 1'b0;
  end

  assert property (@(posedge clk) disable iff (!rst_n) p2_allocate |-> !key_in_mshrs(
      p2_key, mshr_open, mshr_keys
  ))
  else $error("kn_ocache_bank_chk: second MSHR for line key %h", p2_key);


  // The match registered in the compare stage is the search of the MSHRs
  // as they stand now
  function automatic logic [BANK_MSHRS-1:0] mshrs_of_key(input logic [KEY_W-1:0] key,
                                                         input logic [BANK_MSHRS-1:0] valid,
                                                         input logic [BANK_MSHRS*KEY_W-1:0] keys);
    for (int m = 0; m < BANK_MSHRS; m++) mshrs_of_key[m] = valid[m] && keys[m*KEY_W+:KEY_W] == key;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n) p2_miss |-> p2_match == mshrs_of_key(
      p2_key, mshr_open, mshr_keys
  ))
  else
    $error(
        "kn_ocache_bank_chk: registered MSHR match %b for line key %h is stale", p2_match, p2_key
    );

  // A direct read finds no MSHR of its line, and none free that it may take:
  // a search miss may not take the last RESERVE
  localparam int Keep = RESERVE;
  logic [6:0] free_mshrs;
  wire        search_room = int'(free_mshrs) > Keep;

  always_comb begin
    free_mshrs = '0;
    for (int m = 0; m < BANK_MSHRS; m++) free_mshrs += {6'd0, !mshr_valid[m]};
  end

  assert property (@(posedge clk) disable iff (!rst_n) free_count == free_mshrs)
  else $error("kn_ocache_bank_chk: free count %0d, but %0d MSHRs free", free_count, free_mshrs);

  assert property (@(posedge clk) disable iff (!rst_n)
                   p2_direct |-> (&mshr_valid || (!p2_walk && !search_room)) &&
                   !key_in_mshrs(p2_key, mshr_open, mshr_keys))
  else $error("kn_ocache_bank_chk: direct read with an MSHR it may take or one holding the line");

  assert property (@(posedge clk) disable iff (!rst_n) p2_allocate && !p2_walk |-> search_room)
  else $error("kn_ocache_bank_chk: search miss took one of the last %0d free MSHRs", RESERVE);

  // Cover: a search miss refused at the reserve, and a walk miss taking one
  // of the reserved MSHRs
  int search_refused = 0;
  int walk_reserved = 0;

  always @(posedge clk) begin
    if (rst_n && p2_direct && !p2_walk && !(&mshr_valid)) search_refused <= search_refused + 1;
    if (rst_n && p2_allocate && p2_walk && !search_room) walk_reserved <= walk_reserved + 1;
  end

  cover property (@(posedge clk) disable iff (!rst_n) p2_direct && !p2_walk && !(&mshr_valid));
  cover property (@(posedge clk) disable iff (!rst_n) p2_allocate && p2_walk && !search_room);


  // Every MSHR target is answered exactly once by the walker: the targets
  // taken by allocations and merges, less those answered, never go below
  // zero and are all answered once the bank is idle
  longint targets_open = 0;

  always @(posedge clk) begin
    if (!rst_n) targets_open <= 0;
    else
      targets_open <= targets_open + longint'(p2_allocate) + longint'(p2_merge) -
          longint'(target_done);
  end

  assert property (@(posedge clk) disable iff (!rst_n) target_done |-> targets_open > 0)
  else $error("kn_ocache_bank_chk: MSHR target answered with none open");

  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> $past(targets_open == 0))
  else $error("kn_ocache_bank_chk: bank idle with %0d MSHR targets unanswered", targets_open);

  // A line returns only to an MSHR that waits for it
  assert property (@(posedge clk) disable iff (!rst_n) fill_accept |-> mshr_valid[fill_mshr])
  else $error("kn_ocache_bank_chk: line return for idle MSHR %0d", fill_mshr);

  // Reserved queue space is really there
  assert property (@(posedge clk) disable iff (!rst_n) (hit_push & ~hit_ready) == 2'b00)
  else $error("kn_ocache_bank_chk: hit queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) req_push |-> req_ready)
  else $error("kn_ocache_bank_chk: request queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) chain_push |-> chain_ready)
  else $error("kn_ocache_bank_chk: chain queue overflow");

  // The data port serves one access a cycle
  assert property (@(posedge clk) disable iff (!rst_n) !(p2_read && p2_write))
  else $error("kn_ocache_bank_chk: read and write of the data array in one cycle");

  // Miss statistics by requester kind, printed at the end with +ocache_stats.
  // A direct read counts as repeated when its line had a direct read in the
  // last 300 cycles, which an MSHR would have merged.
  longint stat_hit[2] = '{0, 0};
  longint stat_merge[2] = '{0, 0};
  longint stat_allocate[2] = '{0, 0};
  longint stat_direct[2] = '{0, 0};
  longint stat_repeat[2] = '{0, 0};
  longint stat_cycles = 0;
  longint stat_free = 0;
  longint last_direct[logic [KEY_W-1:0]];

  // The counts can be limited to a window of clock cycles counted from the
  // start of the run (+ocache_stats_from, +ocache_stats_to), for instance a
  // performance test's measuring window, and are then printed at its end
  longint stat_from = 0;
  longint stat_to = 0;
  longint stat_clock = 0;
  bit stat_printed = 1'b0;

  initial begin
    void'($value$plusargs("ocache_stats_from=%d", stat_from));
    void'($value$plusargs("ocache_stats_to=%d", stat_to));
  end

  wire stat_window = stat_clock >= stat_from && (stat_to == 0 || stat_clock < stat_to);

  always @(posedge clk) begin
    stat_clock <= stat_clock + 1;
    if (stat_to != 0 && stat_clock == stat_to) begin
      print_stats();
      stat_printed = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && stat_window) begin
      stat_cycles <= stat_cycles + 1;
      stat_free   <= stat_free + longint'(free_mshrs);
      if (p2_read) stat_hit[p2_walk] <= stat_hit[p2_walk] + 1;
      if (p2_merge) stat_merge[p2_walk] <= stat_merge[p2_walk] + 1;
      if (p2_allocate) stat_allocate[p2_walk] <= stat_allocate[p2_walk] + 1;
      if (p2_direct) begin
        stat_direct[p2_walk] <= stat_direct[p2_walk] + 1;
        if (last_direct.exists(p2_key) && stat_cycles - last_direct[p2_key] < 300)
          stat_repeat[p2_walk] <= stat_repeat[p2_walk] + 1;
        last_direct[p2_key] = stat_cycles;
      end
    end
  end

  final begin
    if (!stat_printed) print_stats();
  end

  function automatic void print_stats();
    if ($test$plusargs("ocache_stats") && stat_cycles != 0)
      $display(
          "%m: search hit %0d merge %0d allocate %0d direct %0d (repeated %0d); walk hit %0d merge %0d allocate %0d direct %0d (repeated %0d); mean free MSHRs %0.1f",
          stat_hit[0],
          stat_merge[0],
          stat_allocate[0],
          stat_direct[0],
          stat_repeat[0],
          stat_hit[1],
          stat_merge[1],
          stat_allocate[1],
          stat_direct[1],
          stat_repeat[1],
          real'(stat_free) / real'(stat_cycles)
      );
  endfunction

  // Cover: a fill takes the way that a hit still in the pipeline reads
  wire victim_read_next = p1_valid && !p1_fill && (|p1_hit_ways) && p1_set == p0_set &&
      p1_hit_way == p0_victim;
  wire victim_read_later = p2_read && p2_set == p0_set && p2_way == p0_victim;
  int victim_in_flight = 0;

  always @(posedge clk) begin
    if (rst_n && p0_fill_good && (victim_read_next || victim_read_later))
      victim_in_flight <= victim_in_flight + 1;
  end

  cover property (@(posedge clk) disable iff (!rst_n) p0_fill_good && victim_read_next);
  cover property (@(posedge clk) disable iff (!rst_n) p0_fill_good && victim_read_later);

  // Cover: a merge right ahead of the fill that closes the chain, whose next
  // pointer is written in the cycle of the close
  reg merge_last_reg;
  int merge_then_close = 0;

  always @(posedge clk) begin
    merge_last_reg <= rst_n && p2_merge;
    if (rst_n && merge_last_reg && p2_close) merge_then_close <= merge_then_close + 1;
  end

  cover property (@(posedge clk) disable iff (!rst_n) merge_last_reg && p2_close);

endmodule

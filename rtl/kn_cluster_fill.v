// Line returns of a cluster: one fill queue per port, steered by tag kind
`include "kn_defs.vh"

// Each port's returns land in a fill queue of their own. Queue heads go by tag
// to one of the cache's two fill inputs (an MSHR return by bit 0 of the MSHR
// number, which is its bank, a direct return by bit 1 of the slot, which is
// its lane), the 12-mer unit (KMER) or the walk engine (SAMPLE). The two
// cache inputs and the 12-mer unit each take their lines from a register
// slice, and the queue that feeds a slice is picked a cycle ahead into a
// register, so the select of the 512-bit line is a flop. A queue whose head
// leaves in a cycle is not picked for the next one, because its new head is
// not known yet. The walk engine never stalls a sample line, so its pick
// goes straight through into an output register.
module kn_cluster_fill #(
    parameter DEPTH = 4
) (
    input  wire                                clk,
    input  wire                                rst_n,
    // line returns, one input per port
    input  wire [               `KN_PORTS-1:0] s_mrsp_valid,
    output wire [               `KN_PORTS-1:0] s_mrsp_ready,
    input  wire [    `KN_PORTS*`KN_MTAG_W-1:0] s_mrsp_tag,
    input  wire [`KN_PORTS*`KN_MEM_DATA_W-1:0] s_mrsp_data,
    input  wire [    `KN_PORTS*`KN_MERR_W-1:0] s_mrsp_err,
    // to the cache, one output per cache fill input
    output wire [                         1:0] m_cache_valid,
    input  wire [                         1:0] m_cache_ready,
    output wire [            2*`KN_MTAG_W-1:0] m_cache_tag,
    output wire [        2*`KN_MEM_DATA_W-1:0] m_cache_data,
    output wire [            2*`KN_MERR_W-1:0] m_cache_err,
    // to the 12-mer unit
    output wire                                m_kmer_valid,
    input  wire                                m_kmer_ready,
    output wire [              `KN_MTAG_W-1:0] m_kmer_tag,
    output wire [          `KN_MEM_DATA_W-1:0] m_kmer_data,
    output wire [              `KN_MERR_W-1:0] m_kmer_err,
    // to the walk engine, never stalled
    output wire                                m_walk_valid,
    output wire [              `KN_MTAG_W-1:0] m_walk_tag,
    output wire [          `KN_MEM_DATA_W-1:0] m_walk_data,
    output wire [              `KN_MERR_W-1:0] m_walk_err,
    output wire                                busy
);

  localparam PORTS = `KN_PORTS;
  localparam FILL_W = `KN_MTAG_W + `KN_MERR_W + `KN_MEM_DATA_W;
  localparam [PORTS-1:0] ONE = 1;

  // Fill queues
  wire [PORTS-1:0] queue_valid;
  wire [PORTS-1:0] queue_pop;
  wire [PORTS*FILL_W-1:0] queue_data;
  wire [PORTS-1:0] head_cache[0:1];
  wire [PORTS-1:0] head_kmer;
  wire [PORTS-1:0] head_walk;

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_queue
      wire [1:0] head_kind = queue_data[p*FILL_W+`KN_MTAG_KIND_LO+:2];
      wire [$clog2(DEPTH+1)-1:0] count;

      kn_fifo #(
          .WIDTH(FILL_W),
          .DEPTH(DEPTH)
      ) u_fill_queue (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(s_mrsp_valid[p]),
          .s_ready(s_mrsp_ready[p]),
          .s_data({
            s_mrsp_data[p*`KN_MEM_DATA_W+:`KN_MEM_DATA_W],
            s_mrsp_err[p*`KN_MERR_W+:`KN_MERR_W],
            s_mrsp_tag[p*`KN_MTAG_W+:`KN_MTAG_W]
          }),
          .m_valid(queue_valid[p]),
          .m_ready(queue_pop[p]),
          .m_data(queue_data[p*FILL_W+:FILL_W]),
          .count(count)
      );

      wire unused_count = &{1'b0, count};

      wire head_mshr = head_kind == `KN_MTAG_MSHR;
      wire head_direct = head_kind == `KN_MTAG_DIRECT;
      wire head_input = head_mshr ? queue_data[p*FILL_W] : queue_data[p*FILL_W+1];

      assign head_cache[0][p] = queue_valid[p] & (head_mshr | head_direct) & !head_input;
      assign head_cache[1][p] = queue_valid[p] & (head_mshr | head_direct) & head_input;
      assign head_kmer[p] = queue_valid[p] & (head_kind == `KN_MTAG_KMER);
      assign head_walk[p] = queue_valid[p] & (head_kind == `KN_MTAG_SAMPLE);
    end
  endgenerate

  // Registered picks for the cache inputs and the 12-mer unit
  wire kmer_slice_ready;
  reg kmer_pick_valid_reg;
  reg [1:0] kmer_pick_reg;

  wire kmer_take = kmer_pick_valid_reg && kmer_slice_ready;

  // Walk engine: straight round-robin
  wire [PORTS-1:0] walk_grant;
  wire [1:0] walk_pick;
  wire walk_take = |head_walk;

  kn_rr_arb #(
      .N(PORTS)
  ) u_walk_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (head_walk),
      .grant      (walk_grant),
      .grant_index(walk_pick),
      .advance    (walk_take)
  );

  wire [2*PORTS-1:0] cache_pop;
  wire [PORTS-1:0] kmer_pop = {PORTS{kmer_take}} & (ONE << kmer_pick_reg);
  wire [PORTS-1:0] walk_pop = walk_take ? walk_grant : {PORTS{1'b0}};

  assign queue_pop = cache_pop[0+:PORTS] | cache_pop[PORTS+:PORTS] | kmer_pop | walk_pop;

  // Next picks come from heads that stay put this cycle. A head has exactly
  // one destination, so no two picks can hold the same queue.
  wire kmer_keep = kmer_pick_valid_reg && !kmer_slice_ready;
  wire [PORTS-1:0] kmer_candidates = head_kmer & ~queue_pop;
  wire [PORTS-1:0] kmer_grant;
  wire [1:0] kmer_next;
  wire kmer_load = !kmer_keep && (|kmer_candidates);

  kn_rr_arb #(
      .N(PORTS)
  ) u_kmer_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (kmer_candidates),
      .grant      (kmer_grant),
      .grant_index(kmer_next),
      .advance    (kmer_load)
  );

  always @(posedge clk) begin
    if (!rst_n) kmer_pick_valid_reg <= 1'b0;
    else kmer_pick_valid_reg <= kmer_keep || kmer_load;
  end

  always @(posedge clk) begin
    if (kmer_load) kmer_pick_reg <= kmer_next;
  end

  // Register slices in front of the cache inputs and the 12-mer unit
  wire [2*FILL_W-1:0] cache_out;
  wire [FILL_W-1:0] kmer_out;
  wire [FILL_W-1:0] walk_entry = queue_data[walk_pick*FILL_W+:FILL_W];
  wire [2*PORTS-1:0] cache_grant;

  genvar i;
  generate
    for (i = 0; i < 2; i = i + 1) begin : g_cache
      reg pick_valid_reg;
      reg [1:0] pick_reg;
      wire slice_ready;
      wire take = pick_valid_reg && slice_ready;
      wire keep = pick_valid_reg && !slice_ready;
      wire [PORTS-1:0] candidates = head_cache[i] & ~queue_pop;
      wire [1:0] next;
      wire load = !keep && (|candidates);

      kn_rr_arb #(
          .N(PORTS)
      ) u_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (candidates),
          .grant      (cache_grant[i*PORTS+:PORTS]),
          .grant_index(next),
          .advance    (load)
      );

      assign cache_pop[i*PORTS+:PORTS] = {PORTS{take}} & (ONE << pick_reg);

      always @(posedge clk) begin
        if (!rst_n) pick_valid_reg <= 1'b0;
        else pick_valid_reg <= keep || load;
      end

      always @(posedge clk) begin
        if (load) pick_reg <= next;
      end

      kn_skid #(
          .WIDTH(FILL_W)
      ) u_slice (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(pick_valid_reg),
          .s_ready(slice_ready),
          .s_data (queue_data[pick_reg*FILL_W+:FILL_W]),
          .m_valid(m_cache_valid[i]),
          .m_ready(m_cache_ready[i]),
          .m_data (cache_out[i*FILL_W+:FILL_W])
      );

      assign {m_cache_data[i*`KN_MEM_DATA_W+:`KN_MEM_DATA_W], m_cache_err[i*`KN_MERR_W+:`KN_MERR_W],
          m_cache_tag[i*`KN_MTAG_W+:`KN_MTAG_W]} = cache_out[i*FILL_W+:FILL_W];
    end
  endgenerate

  kn_skid #(
      .WIDTH(FILL_W)
  ) u_kmer_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(kmer_pick_valid_reg),
      .s_ready(kmer_slice_ready),
      .s_data (queue_data[kmer_pick_reg*FILL_W+:FILL_W]),
      .m_valid(m_kmer_valid),
      .m_ready(m_kmer_ready),
      .m_data (kmer_out)
  );

  assign {m_kmer_data, m_kmer_err, m_kmer_tag} = kmer_out;

  reg walk_valid_reg;
  reg [FILL_W-1:0] walk_data_reg;

  always @(posedge clk) begin
    if (!rst_n) walk_valid_reg <= 1'b0;
    else walk_valid_reg <= walk_take;
  end

  always @(posedge clk) begin
    if (walk_take) walk_data_reg <= walk_entry;
  end

  assign m_walk_valid = walk_valid_reg;
  assign {m_walk_data, m_walk_err, m_walk_tag} = walk_data_reg;

  // Grants go by index
  wire unused = &{1'b0, cache_grant, kmer_grant};

  // Registered busy
  reg busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else busy_reg <= (|queue_valid) | (|m_cache_valid) | m_kmer_valid | walk_valid_reg;
  end

  assign busy = busy_reg;

endmodule

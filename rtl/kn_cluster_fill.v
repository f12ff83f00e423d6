// Line returns of a cluster: one fill queue per port, steered by tag kind
`include "kn_defs.vh"

// Each port's returns land in a fill queue of their own. Queue heads go by tag
// kind to the cache (MSHR and DIRECT), the 12-mer unit (KMER) or the walk
// engine (SAMPLE). The cache and the 12-mer unit each take their lines from a
// register slice, and the queue that feeds a slice is picked a cycle ahead
// into a register, so the select of the 512-bit line is a flop. A queue
// whose head leaves in a cycle is not picked for the next one, because its
// new head is not known yet. The walk engine never stalls a sample line, so
// its pick goes straight through into an output register.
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
    // to the cache
    output wire                                m_cache_valid,
    input  wire                                m_cache_ready,
    output wire [              `KN_MTAG_W-1:0] m_cache_tag,
    output wire [          `KN_MEM_DATA_W-1:0] m_cache_data,
    output wire [              `KN_MERR_W-1:0] m_cache_err,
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
  wire [PORTS-1:0] head_cache;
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

      assign head_cache[p] = queue_valid[p] &
          ((head_kind == `KN_MTAG_MSHR) | (head_kind == `KN_MTAG_DIRECT));
      assign head_kmer[p] = queue_valid[p] & (head_kind == `KN_MTAG_KMER);
      assign head_walk[p] = queue_valid[p] & (head_kind == `KN_MTAG_SAMPLE);
    end
  endgenerate

  // Registered picks for the cache and the 12-mer unit
  wire cache_slice_ready;
  wire kmer_slice_ready;
  reg cache_pick_valid_reg;
  reg kmer_pick_valid_reg;
  reg [1:0] cache_pick_reg;
  reg [1:0] kmer_pick_reg;

  wire cache_take = cache_pick_valid_reg && cache_slice_ready;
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

  wire [PORTS-1:0] cache_pop = {PORTS{cache_take}} & (ONE << cache_pick_reg);
  wire [PORTS-1:0] kmer_pop = {PORTS{kmer_take}} & (ONE << kmer_pick_reg);
  wire [PORTS-1:0] walk_pop = walk_take ? walk_grant : {PORTS{1'b0}};

  assign queue_pop = cache_pop | kmer_pop | walk_pop;

  // Next picks come from heads that stay put this cycle
  wire cache_keep = cache_pick_valid_reg && !cache_slice_ready;
  wire kmer_keep = kmer_pick_valid_reg && !kmer_slice_ready;
  wire [PORTS-1:0] cache_candidates = head_cache & ~queue_pop;
  wire [PORTS-1:0] kmer_candidates = head_kmer & ~queue_pop;
  wire [PORTS-1:0] cache_grant;
  wire [PORTS-1:0] kmer_grant;
  wire [1:0] cache_next;
  wire [1:0] kmer_next;
  wire cache_load = !cache_keep && (|cache_candidates);
  wire kmer_load = !kmer_keep && (|kmer_candidates);

  kn_rr_arb #(
      .N(PORTS)
  ) u_cache_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (cache_candidates),
      .grant      (cache_grant),
      .grant_index(cache_next),
      .advance    (cache_load)
  );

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
    if (!rst_n) begin
      cache_pick_valid_reg <= 1'b0;
      kmer_pick_valid_reg  <= 1'b0;
    end else begin
      cache_pick_valid_reg <= cache_keep || cache_load;
      kmer_pick_valid_reg  <= kmer_keep || kmer_load;
    end
  end

  always @(posedge clk) begin
    if (cache_load) cache_pick_reg <= cache_next;
    if (kmer_load) kmer_pick_reg <= kmer_next;
  end

  // Register slices in front of the cache and the 12-mer unit
  wire [FILL_W-1:0] cache_out;
  wire [FILL_W-1:0] kmer_out;
  wire [FILL_W-1:0] walk_entry = queue_data[walk_pick*FILL_W+:FILL_W];

  kn_skid #(
      .WIDTH(FILL_W)
  ) u_cache_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(cache_pick_valid_reg),
      .s_ready(cache_slice_ready),
      .s_data (queue_data[cache_pick_reg*FILL_W+:FILL_W]),
      .m_valid(m_cache_valid),
      .m_ready(m_cache_ready),
      .m_data (cache_out)
  );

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

  assign {m_cache_data, m_cache_err, m_cache_tag} = cache_out;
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

  assign busy = (|queue_valid) | m_cache_valid | m_kmer_valid | walk_valid_reg;

endmodule

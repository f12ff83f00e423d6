// Result writer locate work: one queue for every cluster's work, balanced
//
// Locate work items leave the placement pipeline in record order into one
// shared queue. The item at its head goes to the cluster with the fewest
// walks outstanding, as counted here: the item's count is added when it is
// handed to the cluster's queue, and each finished walk the cluster sends
// takes one off. Ties go round-robin. When the chosen cluster's queue is
// full the head waits and is chosen again later, so the placement pipeline,
// which only checks the shared queue's space, and the position channel never
// wait for a cluster.
`include "kn_defs.vh"

module kn_ret_loc #(
    parameter CLUSTERS      = 4,
    parameter WORK_W        = 150,
    parameter COUNT_LO      = 37,
    parameter SHARED_DEPTH  = 8,
    parameter CLUSTER_DEPTH = 3,
    parameter OUTSTANDING_W = 20
) (
    input  wire                                clk,
    input  wire                                rst_n,
    // work from stage C of the placement pipeline
    input  wire                                s_valid,
    input  wire [                  WORK_W-1:0] s_work,
    output wire [  $clog2(SHARED_DEPTH+1)-1:0] queued,
    // finished walks accepted from each cluster
    input  wire [                CLUSTERS-1:0] walk_done,
    // work to the clusters
    output wire [                CLUSTERS-1:0] m_valid,
    input  wire [                CLUSTERS-1:0] m_ready,
    output wire [         CLUSTERS*WORK_W-1:0] m_work,
    output wire [  CLUSTERS*OUTSTANDING_W-1:0] outstanding,
    output wire                                busy
);

  localparam CL_W = (CLUSTERS > 1) ? $clog2(CLUSTERS) : 1;
  localparam COUNT_W = `KN_LOC_COUNT_W;
  localparam QUEUE_DEPTH = CLUSTER_DEPTH - 1;
  localparam QUEUE_QW = $clog2(QUEUE_DEPTH + 1);

  // Shared queue
  wire              head_valid;
  wire              head_take;
  wire [WORK_W-1:0] head_work;
  wire              shared_ready;

  kn_fifo #(
      .WIDTH(WORK_W),
      .DEPTH(SHARED_DEPTH)
  ) shared_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(shared_ready),
      .s_data (s_work),
      .m_valid(head_valid),
      .m_ready(head_take),
      .m_data (head_work),
      .count  (queued)
  );

  wire [COUNT_W-1:0] head_count = head_work[COUNT_LO+:COUNT_W];

  // Outstanding walks per cluster. Finished walks are registered first, so
  // they reach the counts a cycle after their handshake.
  reg  [OUTSTANDING_W-1:0] count_reg[0:CLUSTERS-1];
  reg  [     CLUSTERS-1:0] done_reg;

  always @(posedge clk) begin
    if (!rst_n) done_reg <= {CLUSTERS{1'b0}};
    else done_reg <= walk_done;
  end

  // Fewest outstanding, every cluster tied at the least being a candidate,
  // found from the counts and registered. A handoff's count is registered
  // before it is added, so the compare, the choice and the add each have a
  // cycle of their own. To keep every earlier handoff in the choice, two
  // cycles without a handoff follow each one; work items are rare enough
  // that one every third cycle is plenty. Finished walks reach the choice
  // three cycles after their pulse.
  reg     [CLUSTERS-1:0] fewest;
  reg     [CLUSTERS-1:0] fewest_reg;
  reg                    pause_reg;
  reg                    pause_more_reg;
  reg     [ COUNT_W-1:0] add_reg      [0:CLUSTERS-1];
  integer                cluster;
  integer                other;

  always @* begin
    for (cluster = 0; cluster < CLUSTERS; cluster = cluster + 1) begin
      fewest[cluster] = 1'b1;
      for (other = 0; other < CLUSTERS; other = other + 1) begin
        if (count_reg[other] < count_reg[cluster]) fewest[cluster] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fewest_reg     <= {CLUSTERS{1'b0}};
      pause_reg      <= 1'b0;
      pause_more_reg <= 1'b0;
    end else begin
      fewest_reg     <= fewest;
      pause_reg      <= head_take;
      pause_more_reg <= pause_reg;
    end
  end

  // Ties round-robin. The pointer moves only when the head is handed out.
  wire [CLUSTERS-1:0] choice;
  wire [    CL_W-1:0] choice_index;
  wire [CLUSTERS-1:0] room;

  kn_rr_arb #(
      .N(CLUSTERS)
  ) tie_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (fewest_reg),
      .grant      (choice),
      .grant_index(choice_index),
      .advance    (head_take)
  );

  assign head_take = head_valid && !pause_reg && !pause_more_reg &&
      ((choice & room) != {CLUSTERS{1'b0}});
  wire [CLUSTERS-1:0] hand = head_take ? choice : {CLUSTERS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      for (cluster = 0; cluster < CLUSTERS; cluster = cluster + 1) begin
        add_reg[cluster]   <= {COUNT_W{1'b0}};
        count_reg[cluster] <= {OUTSTANDING_W{1'b0}};
      end
    end else begin
      for (cluster = 0; cluster < CLUSTERS; cluster = cluster + 1) begin
        add_reg[cluster] <= head_count & {COUNT_W{hand[cluster]}};
        count_reg[cluster] <= count_reg[cluster] +
            {{(OUTSTANDING_W - COUNT_W) {1'b0}}, add_reg[cluster]} -
            {{(OUTSTANDING_W - 1) {1'b0}}, done_reg[cluster]};
      end
    end
  end

  // Cluster queues, each ending in a register so the outputs come from flops
  wire [CLUSTERS-1:0] waiting;
  wire [CLUSTERS*COUNT_W-1:0] adding;
  genvar c;
  generate
    for (c = 0; c < CLUSTERS; c = c + 1) begin : g_cluster
      wire                queue_valid;
      wire                queue_ready;
      wire [  WORK_W-1:0] queue_work;
      wire [QUEUE_QW-1:0] queue_count;
      reg                 out_valid_reg;
      reg  [  WORK_W-1:0] out_work_reg;

      kn_fifo #(
          .WIDTH(WORK_W),
          .DEPTH(QUEUE_DEPTH)
      ) queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(hand[c]),
          .s_ready(room[c]),
          .s_data (head_work),
          .m_valid(queue_valid),
          .m_ready(queue_ready),
          .m_data (queue_work),
          .count  (queue_count)
      );

      assign queue_ready = !out_valid_reg || m_ready[c];

      always @(posedge clk) begin
        if (!rst_n) out_valid_reg <= 1'b0;
        else if (queue_ready) out_valid_reg <= queue_valid;
      end

      always @(posedge clk) begin
        if (queue_ready && queue_valid) out_work_reg <= queue_work;
      end

      assign waiting[c] = queue_valid;
      assign m_valid[c] = out_valid_reg;
      assign m_work[c*WORK_W+:WORK_W] = out_work_reg;
      assign outstanding[c*OUTSTANDING_W+:OUTSTANDING_W] = count_reg[c];
      assign adding[c*COUNT_W+:COUNT_W] = add_reg[c];

      wire unused_count = |queue_count;
    end
  endgenerate

  // Busy, one cycle late
  wire busy_next = head_valid || (|waiting) || (|m_valid);
  reg  busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else busy_reg <= busy_next;
  end

  assign busy = busy_reg;

  // Pushes are gated by the placement pipeline's space count
  wire unused_bits = |{shared_ready, choice_index, adding};

endmodule

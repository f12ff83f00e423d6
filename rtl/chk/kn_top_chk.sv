// Checker bound to kn_top: counter increments and the port fold
`include "kn_defs.vh"

module kn_top_chk #(
    parameter CLUSTERS = 4,
    parameter SOURCES  = CLUSTERS + 1,
    parameter CTX_W    = 9
) (
    input                                     clk,
    input                                     rst_n,
    input                                     counter_clear,
    input                                     event_desc,
    input [                      SOURCES-1:0] event_summary,
    input [                   2*CLUSTERS-1:0] event_step,
    input [                   2*CLUSTERS-1:0] event_lookup,
    input [                   2*CLUSTERS-1:0] event_hit,
    input [                    `KN_PORTS-1:0] event_dram,
    input [                     CLUSTERS-1:0] event_direct,
    input                                     event_position,
    input [   `KN_COUNTERS*`KN_CNT_INC_W-1:0] count_inc,
    input [           `KN_PORTS*CLUSTERS-1:0] port_request,
    input [`KN_PORTS*CLUSTERS*`KN_LINE_W-1:0] port_line,
    input [                      SOURCES-1:0] summary_valid,
    input [                      SOURCES-1:0] summary_ready,
    input [               CLUSTERS*CTX_W-1:0] summary_ctx,
    input [                     CLUSTERS-1:0] record_valid,
    input [               CLUSTERS*CTX_W-1:0] record_ctx,
    input [                     CLUSTERS-1:0] source_summary_valid,
    input [                     CLUSTERS-1:0] source_summary_ready,
    input [               CLUSTERS*CTX_W-1:0] source_summary_ctx,
    input [                     CLUSTERS-1:0] source_record_valid,
    input [                     CLUSTERS-1:0] source_record_ready,
    input [               CLUSTERS*CTX_W-1:0] source_record_ctx
);

  localparam int INC_W = `KN_CNT_INC_W;
  localparam int LATENCY = 4;

  // Every counter's events fit its increment
  initial begin
    assert (2 * CLUSTERS < (1 << INC_W) && SOURCES < (1 << INC_W))
    else
      $fatal(1, "kn_top_chk: %0d clusters overflow a %0d-bit counter increment", CLUSTERS, INC_W);
  end

  // Events of this cycle, per counter
  logic [`KN_COUNTERS*INC_W-1:0] expected;
  always_comb begin
    expected = '0;
    expected[`KN_CNT_DESC*INC_W+:INC_W] = INC_W'(event_desc);
    expected[`KN_CNT_READS*INC_W+:INC_W] = INC_W'(unsigned'($countones(event_summary)));
    expected[`KN_CNT_STEPS*INC_W+:INC_W] = INC_W'(unsigned'($countones(event_step)));
    expected[`KN_CNT_LOOKUPS*INC_W+:INC_W] = INC_W'(unsigned'($countones(event_lookup)));
    expected[`KN_CNT_HITS*INC_W+:INC_W] = INC_W'(unsigned'($countones(event_hit)));
    expected[`KN_CNT_DRAM*INC_W+:INC_W] = INC_W'(unsigned'($countones(event_dram)));
    expected[`KN_CNT_DIRECT*INC_W+:INC_W] = INC_W'(unsigned'($countones(event_direct)));
    expected[`KN_CNT_POSITIONS*INC_W+:INC_W] = INC_W'(event_position);
  end

  // Clears and resets of the last four cycles
  logic [LATENCY-1:0] clear_history;
  always_ff @(posedge clk) clear_history <= {clear_history[LATENCY-2:0], counter_clear | !rst_n};

  // No event lost or doubled: each increment is the events of four cycles
  // before, unless a clear or reset came in between
  for (genvar c = 0; c < `KN_COUNTERS; c++) begin : g_counter
    assert property (@(posedge clk) disable iff (!rst_n) clear_history == '0 |->
                     count_inc[c*INC_W+:INC_W] == $past(
        expected[c*INC_W+:INC_W], LATENCY
    ))
    else $error("kn_top_chk: counter %0d increment is not the events of four cycles before", c);
  end

  // Every line read reaches the port its line folds to
  for (genvar q = 0; q < `KN_PORTS * CLUSTERS; q++) begin : g_queue
    // The XOR of the line's bit pairs, as two masked reductions
    localparam logic [`KN_LINE_W-1:0] EVEN = {(`KN_LINE_W / 2) {2'b01}};
    wire [`KN_LINE_W-1:0] line = port_line[q*`KN_LINE_W+:`KN_LINE_W];
    wire [1:0] fold = {^(line & (EVEN << 1)), ^(line & EVEN)};

    assert property (@(posedge clk) disable iff (!rst_n) port_request[q] |-> fold == q / CLUSTERS)
    else
      $error(
          "kn_top_chk: cluster %0d line read offered to port %0d, not its fold %0d",
          q % CLUSTERS,
          q / CLUSTERS,
          fold
      );
  end

  // A summary reaches the result writer only after every record of its
  // context, and an offered summary stays offered
  for (genvar k = 0; k < CLUSTERS; k++) begin : g_order
    assert property (@(posedge clk) disable iff (!rst_n)
                     summary_valid[k] && summary_ready[k] && record_valid[k] |->
                     record_ctx[k*CTX_W+:CTX_W] != summary_ctx[k*CTX_W+:CTX_W])
    else
      $error(
          "kn_top_chk: cluster %0d summary of context %0d passed one of its records",
          k,
          summary_ctx[k*CTX_W+:CTX_W]
      );

    assert property (@(posedge clk) disable iff (!rst_n)
                     summary_valid[k] && !summary_ready[k] |=> summary_valid[k])
    else $error("kn_top_chk: cluster %0d summary withdrawn before it was taken", k);
  end

  // From the cluster's summary until the result writer takes it, no record
  // of the same context may leave the cluster. Such a record belongs to the
  // context's next read, and the slice rule above would take it for one of
  // the summary's own and let it pass.
  for (genvar k = 0; k < CLUSTERS; k++) begin : g_next_read
    logic [(1<<CTX_W)-1:0] summary_on_way;
    wire [CTX_W-1:0] sent_ctx = source_summary_ctx[k*CTX_W+:CTX_W];
    wire [CTX_W-1:0] taken_ctx = summary_ctx[k*CTX_W+:CTX_W];
    wire [CTX_W-1:0] next_ctx = source_record_ctx[k*CTX_W+:CTX_W];

    always_ff @(posedge clk) begin
      if (!rst_n) summary_on_way <= '0;
      else begin
        if (summary_valid[k] && summary_ready[k]) summary_on_way[taken_ctx] <= 1'b0;
        if (source_summary_valid[k] && source_summary_ready[k]) summary_on_way[sent_ctx] <= 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
                     source_record_valid[k] && source_record_ready[k] |->
                     !summary_on_way[next_ctx])
    else
      $error(
          "kn_top_chk: cluster %0d record of context %0d sent while its last summary was on its way",
          k,
          next_ctx
      );
  end

endmodule

bind kn_top kn_top_chk #(
    .CLUSTERS(CLUSTERS),
    .SOURCES (SOURCES),
    .CTX_W   (CTX_W)
) top_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .counter_clear       (counter_clear),
    .event_desc          (event_desc),
    .event_summary       (event_summary),
    .event_step          (event_step),
    .event_lookup        (event_lookup),
    .event_hit           (event_hit),
    .event_dram          (event_dram),
    .event_direct        (event_direct),
    .event_position      (event_position),
    .count_inc           (count_inc),
    .port_request        (mp_req_valid),
    .port_line           (mp_req_line),
    .summary_valid       (sum_valid),
    .summary_ready       (sum_ready),
    .summary_ctx         (sum_ctx),
    .record_valid        (rec_valid),
    .record_ctx          (rec_ctx),
    .source_summary_valid(src_sum_valid[CLUSTERS-1:0]),
    .source_summary_ready(src_sum_ready[CLUSTERS-1:0]),
    .source_summary_ctx  (src_sum_ctx),
    .source_record_valid (src_rec_valid),
    .source_record_ready (src_rec_ready),
    .source_record_ctx   (src_rec_ctx)
);

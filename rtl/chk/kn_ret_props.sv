`include "kn_defs.vh"

// Proof properties of kn_ret, as concurrent assertions: completion records
// leave in ring order, each only after its epoch has drained
//
// A completion record is told from a result write by its address, which lies
// in the completion ring of the epoch's ring. Drained means every read of the
// batch has sent its summary and every result write of the epoch has been
// acknowledged; the record slot count is not followed here. The settled bits
// are held against the test they replaced on count jobs, which reserve no
// record slot and drop no position, so there the test is data responses
// equal to reads.
module kn_ret_props #(
    parameter EPOCHS  = 128,
    parameter EW      = 7,
    parameter SOURCES = 5
) (
    input                                 clk,
    input                                 rst_n,
    input [`KN_RINGS*`KN_HOST_ADDR_W-1:0] cpl_base,
    input [`KN_RINGS*`KN_SIZE_LOG2_W-1:0] cpl_size_log2,
    input [     `KN_RINGS*`KN_RIDX_W-1:0] cpl_prod,
    input                                 s_alloc_valid,
    input                                 s_alloc_ready,
    input [               `KN_RING_W-1:0] s_alloc_ring,
    input [              `KN_EPOCH_W-1:0] s_alloc_epoch,
    input                                 s_ep_valid,
    input                                 s_ep_ready,
    input [              `KN_EPOCH_W-1:0] s_ep_epoch,
    input [               `KN_RIDX_W-1:0] s_ep_seq,
    input [           `KN_READ_CNT_W-1:0] s_ep_count,
    input [             `KN_STATUS_W-1:0] s_ep_status,
    input [           `KN_JOB_BYTE_W-1:0] s_ep_job,
    input [                   EPOCHS-1:0] settled,
    input [                  SOURCES-1:0] s_sum_valid,
    input [                  SOURCES-1:0] s_sum_ready,
    input [      SOURCES*`KN_EPOCH_W-1:0] s_sum_epoch,
    input                                 m_wr_valid,
    input                                 m_wr_ready,
    input [          `KN_HOST_ADDR_W-1:0] m_wr_addr,
    input [          `KN_HOST_DATA_W-1:0] m_wr_data,
    input [              `KN_EPOCH_W-1:0] m_wr_epoch,
    input                                 s_ack_valid,
    input [              `KN_EPOCH_W-1:0] s_ack_epoch,
    input                                 s_ack_error,
    input [                `KN_RINGS-1:0] ring_clear
);

  localparam RINGS = `KN_RINGS;
  localparam RW = `KN_RING_W;
  localparam COUNT_W = `KN_READ_CNT_W;
  localparam PROD_BOUND = 4;

  // Per-epoch bookkeeping
  logic [     EPOCHS-1:0] open;
  logic [     EPOCHS-1:0] setup;
  logic [     EPOCHS-1:0] completed;
  logic [     EPOCHS-1:0] older      [EPOCHS];
  logic [         RW-1:0] ring_of    [EPOCHS];
  logic [ `KN_RIDX_W-1:0] seq        [EPOCHS];
  logic [    COUNT_W-1:0] reads      [EPOCHS];
  logic [    COUNT_W-1:0] finished   [EPOCHS];
  logic [           27:0] writes     [EPOCHS];

  // Per-ring completion state
  logic [      RINGS-1:0] record_open;
  logic [      RINGS-1:0] stopped;
  logic [ `KN_RIDX_W-1:0] completions[RINGS];

  wire              alloc_fire = s_alloc_valid && s_alloc_ready;
  wire [    EW-1:0] alloc_epoch = s_alloc_epoch[EW-1:0];
  wire              ep_fire = s_ep_valid && s_ep_ready;
  wire [    EW-1:0] ep_epoch = s_ep_epoch[EW-1:0];
  wire              wr_fire = m_wr_valid && m_wr_ready;
  wire [    EW-1:0] wr_epoch = m_wr_epoch[EW-1:0];
  wire [    RW-1:0] wr_ring = ring_of[wr_epoch];
  wire [    EW-1:0] ack_epoch = s_ack_epoch[EW-1:0];
  wire              ack_completion = s_ack_valid && completed[ack_epoch] && writes[ack_epoch] == 0;

  // A write into the completion ring of its epoch's ring is a completion record
  wire [`KN_HOST_ADDR_W-1:0] ring_base = cpl_base[wr_ring*`KN_HOST_ADDR_W+:`KN_HOST_ADDR_W];
  wire [`KN_HOST_ADDR_W-1:0] ring_bytes =
      `KN_HOST_ADDR_W'(32'd32) << cpl_size_log2[wr_ring*`KN_SIZE_LOG2_W+:`KN_SIZE_LOG2_W];
  wire wr_completion = (m_wr_addr - ring_base) < ring_bytes;

  wire [`KN_RIDX_W-1:0] record_seq = m_wr_data[79:64];
  wire [          15:0] record_ok = m_wr_data[143:128];
  wire [          15:0] record_other = m_wr_data[159:144];

  // Summaries of this cycle, counted per epoch so that two sources on one
  // epoch are both seen
  logic summary_overrun;

  always @* begin
    summary_overrun = 1'b0;
    for (int s = 0; s < SOURCES; s++) begin
      automatic logic [EW-1:0] epoch = s_sum_epoch[s*`KN_EPOCH_W+:EW];
      automatic int same = 0;
      if (s_sum_valid[s] && s_sum_ready[s]) begin
        for (int t = 0; t <= s; t++) begin
          if (s_sum_valid[t] && s_sum_ready[t] && s_sum_epoch[t*`KN_EPOCH_W+:EW] == epoch)
            same++;
        end
        if (!setup[epoch] || 32'(finished[epoch]) + unsigned'(same) > 32'(reads[epoch])) summary_overrun = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      open        <= '0;
      setup       <= '0;
      completed   <= '0;
      record_open <= '0;
      stopped     <= '0;
      for (int q = 0; q < RINGS; q++) completions[q] <= '0;
    end else begin
      for (int e = 0; e < EPOCHS; e++) begin
        automatic int summaries = 0;
        for (int s = 0; s < SOURCES; s++) begin
          if (s_sum_valid[s] && s_sum_ready[s] && s_sum_epoch[s*`KN_EPOCH_W+:EW] == e)
            summaries++;
        end
        if (alloc_fire && alloc_epoch == e) begin
          open[e]      <= 1'b1;
          setup[e]     <= 1'b0;
          completed[e] <= 1'b0;
          ring_of[e]   <= s_alloc_ring;
          finished[e]  <= '0;
          writes[e]    <= '0;
          for (int o = 0; o < EPOCHS; o++)
            older[e][o] <= o != e && open[o] && !completed[o] && ring_of[o] == s_alloc_ring;
        end else begin
          if (ep_fire && ep_epoch == e) begin
            setup[e] <= 1'b1;
            reads[e] <= (s_ep_status == `KN_ST_OK) ? s_ep_count : '0;
            seq[e]   <= s_ep_seq;
          end
          if (wr_fire && wr_completion && wr_epoch == e) completed[e] <= 1'b1;
          if (ack_completion && ack_epoch == e) open[e] <= 1'b0;
          if (wr_fire && wr_completion) older[e][wr_epoch] <= 1'b0;
          // an epoch freed without a record and taken again is younger now
          if (alloc_fire) older[e][alloc_epoch] <= 1'b0;
          if (ring_clear[ring_of[e]]) open[e] <= 1'b0;
          finished[e] <= finished[e] + COUNT_W'(unsigned'(summaries));
          writes[e] <= writes[e] + 28'(wr_fire && !wr_completion && wr_epoch == e) -
              28'(s_ack_valid && ack_epoch == e && !ack_completion);
        end
      end
      for (int q = 0; q < RINGS; q++) begin
        if (wr_fire && wr_completion && wr_ring == q) record_open[q] <= 1'b1;
        if (ack_completion && ring_of[ack_epoch] == q) begin
          record_open[q] <= 1'b0;
          if (s_ack_error) stopped[q] <= 1'b1;
          else completions[q] <= completions[q] + 1'b1;
        end
        if (ring_clear[q]) begin
          stopped[q]     <= 1'b0;
          completions[q] <= '0;
        end
      end
    end
  end

  // Older epochs of the ring that were set up and have no record yet. After a
  // failed completion write the ring frees its epochs without records, so its
  // order is not followed until it is cleared.
  wire [EPOCHS-1:0] waiting_older = older[wr_epoch] & setup & open & ~completed;

  // Drain and order
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire && wr_completion |->
                   open[wr_epoch] && setup[wr_epoch] && !completed[wr_epoch] &&
                   finished[wr_epoch] == reads[wr_epoch] && writes[wr_epoch] == 0)
  else $error("kn_ret_props: completion of epoch %0d before it drained", wr_epoch);

  assert property (@(posedge clk) disable iff (!rst_n) wr_fire && wr_completion && !stopped[wr_ring]
                   |-> waiting_older == '0 && !record_open[wr_ring])
  else $error("kn_ret_props: completion of epoch %0d ahead of an older epoch of ring %0d",
              wr_epoch, wr_ring);

  assert property (@(posedge clk) disable iff (!rst_n) wr_fire && wr_completion |->
                   record_seq == seq[wr_epoch] && 32'(record_ok) + 32'(record_other) ==
                   32'(reads[wr_epoch]))
  else $error("kn_ret_props: completion record of epoch %0d has the wrong sequence or counts",
              wr_epoch);

  // Result writes only for a set-up epoch without its record
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire && !wr_completion |->
                   open[wr_epoch] && setup[wr_epoch] && !completed[wr_epoch])
  else $error("kn_ret_props: result write for epoch %0d outside its batch", wr_epoch);

  // The count of unfinished reads never goes below zero
  assert property (@(posedge clk) disable iff (!rst_n) !summary_overrun)
  else $error("kn_ret_props: summary for an epoch with no read unfinished");

  // Settled bits on count jobs: a data response reaches the bit in 4 cycles
  // and a setup in 5, so an epoch quiet for that long has settled exactly
  // when its responses equal its reads
  localparam ACK_LAG = 4;
  localparam SETUP_LAG = 5;

  for (genvar e = 0; e < EPOCHS; e++) begin : g_settled
    logic               count_job;
    logic [COUNT_W-1:0] responses;
    logic [        2:0] ack_age;
    logic [        2:0] setup_age;

    always @(posedge clk) begin
      if (!rst_n || (alloc_fire && alloc_epoch == e)) begin
        count_job <= 1'b0;
        responses <= '0;
        ack_age   <= '0;
        setup_age <= '0;
      end else begin
        if (s_ack_valid && ack_epoch == e && !ack_completion) begin
          responses <= responses + 1'b1;
          ack_age   <= '0;
        end else if (ack_age != 3'd7) begin
          ack_age <= ack_age + 1'b1;
        end
        if (ep_fire && ep_epoch == e) begin
          count_job <= s_ep_job[`KN_JOB_W-1:0] == `KN_JOB_COUNT;
          setup_age <= 3'd1;
        end else if (setup_age != 3'd0 && setup_age != 3'd7) begin
          setup_age <= setup_age + 1'b1;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
                     open[e] && setup[e] && count_job && settled[e] |-> responses == reads[e])
    else $error("kn_ret_props: epoch %0d settled with %0d of %0d responses", e, responses, reads[e]);

    assert property (@(posedge clk) disable iff (!rst_n)
                     open[e] && setup[e] && count_job && setup_age >= SETUP_LAG &&
                     ack_age >= ACK_LAG && responses == reads[e] |-> settled[e])
    else $error("kn_ret_props: epoch %0d drained but not settled", e);
  end

  // Every acknowledged completion advances CPL_PROD once, a few cycles later
  for (genvar q = 0; q < RINGS; q++) begin : g_prod
    wire [`KN_RIDX_W-1:0] behind = completions[q] - cpl_prod[q*`KN_RIDX_W+:`KN_RIDX_W];
    logic [3:0] prod_wait;

    always @(posedge clk) begin
      if (!rst_n || ring_clear[q]) prod_wait <= '0;
      else prod_wait <= (behind != 0) ? prod_wait + 1'b1 : '0;
    end

    assert property (@(posedge clk) disable iff (!rst_n || ring_clear[q] || stopped[q])
                     behind <= 1 && prod_wait <= PROD_BOUND)
    else $error("kn_ret_props: ring %0d CPL_PROD does not follow its completions", q);
  end

endmodule

bind kn_ret kn_ret_props #(
    .EPOCHS (EPOCHS),
    .EW     (EW),
    .SOURCES(SOURCES)
) ret_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .cpl_base     (cpl_base),
    .cpl_size_log2(cpl_size_log2),
    .cpl_prod     (cpl_prod),
    .s_alloc_valid(s_alloc_valid),
    .s_alloc_ready(s_alloc_ready),
    .s_alloc_ring (s_alloc_ring),
    .s_alloc_epoch(s_alloc_epoch),
    .s_ep_valid   (s_ep_valid),
    .s_ep_ready   (s_ep_ready),
    .s_ep_epoch   (s_ep_epoch),
    .s_ep_seq     (s_ep_seq),
    .s_ep_count   (s_ep_count),
    .s_ep_status  (s_ep_status),
    .s_ep_job     (s_ep_job),
    .settled      (settled),
    .s_sum_valid  (s_sum_valid),
    .s_sum_ready  (s_sum_ready),
    .s_sum_epoch  (s_sum_epoch),
    .m_wr_valid   (m_wr_valid),
    .m_wr_ready   (m_wr_ready),
    .m_wr_addr    (m_wr_addr),
    .m_wr_data    (m_wr_data),
    .m_wr_epoch   (m_wr_epoch),
    .s_ack_valid  (s_ack_valid),
    .s_ack_epoch  (s_ack_epoch),
    .s_ack_error  (s_ack_error),
    .ring_clear   (ring_clear)
);

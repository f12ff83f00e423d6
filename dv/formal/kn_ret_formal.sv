`include "kn_defs.vh"

// Proof harness of kn_ret: completion order and drain
//
// Two rings take epochs; each batch is a count job of up to three reads whose
// summaries come from a cluster and from the read decoder. Completion records
// are told from result writes by their address: the completion rings sit in
// the upper half of the address space and result areas in the lower.
module kn_ret_formal #(
    parameter EPOCHS      = 4,
    parameter MAX_READS   = 3,
    parameter LATE_COVERS = 0
) (
    input                              clk,
    input                              rst_n,
    input  [                      1:0] cons_step,
    input                              s_alloc_valid,
    input  [           `KN_RING_W-1:0] s_alloc_ring,
    input                              s_ep_valid,
    input  [          `KN_EPOCH_W-1:0] s_ep_epoch,
    input  [           `KN_RIDX_W-1:0] s_ep_seq,
    input  [            `KN_TAG_W-1:0] s_ep_tag,
    input  [       `KN_READ_CNT_W-1:0] s_ep_count,
    input  [      `KN_HOST_ADDR_W-1:0] s_ep_res_addr,
    input  [                     31:0] s_ep_res_size,
    input  [                      1:0] s_sum_valid,
    input  [        2*`KN_EPOCH_W-1:0] s_sum_epoch,
    input  [     2*`KN_READ_IDX_W-1:0] s_sum_read,
    input  [       2*`KN_STATUS_W-1:0] s_sum_status,
    input  [         2*`KN_FLAG_W-1:0] s_sum_flags,
    input  [  2*`KN_SUM_PAYLOAD_W-1:0] s_sum_payload,
    input                              s_sum_ctx,
    input                              m_loc_ready,
    input                              m_wr_ready,
    input                              s_ack_valid,
    input  [          `KN_EPOCH_W-1:0] s_ack_epoch
);

  localparam RINGS = `KN_RINGS;
  localparam USED_RINGS = 2;
  localparam EW = $clog2(EPOCHS);
  localparam CPL_SIZE_LOG2 = 2;
  localparam COUNT_W = 8;
  localparam PROD_BOUND = 4;

  // Unit under proof
  wire [           `KN_RING_W-1:0] ep_ring;
  wire [RINGS*`KN_HOST_ADDR_W-1:0] cpl_base;
  wire [RINGS*`KN_SIZE_LOG2_W-1:0] cpl_size_log2;
  wire [     RINGS*`KN_RIDX_W-1:0] cpl_cons;
  wire [     RINGS*`KN_RIDX_W-1:0] cpl_prod;
  wire [                RINGS-1:0] ring_credit;
  wire                             s_alloc_ready;
  wire [          `KN_EPOCH_W-1:0] s_alloc_epoch;
  wire                             s_ep_ready;
  wire [                      1:0] s_sum_ready;
  wire                             m_wr_valid;
  wire [      `KN_HOST_ADDR_W-1:0] m_wr_addr;
  wire [      `KN_HOST_DATA_W-1:0] m_wr_data;
  wire [      `KN_HOST_STRB_W-1:0] m_wr_strb;
  wire [          `KN_EPOCH_W-1:0] m_wr_epoch;
  wire [                RINGS-1:0] ring_open;
  wire [                RINGS-1:0] irq_cpl_event;
  wire                             busy;

  kn_ret #(
      .CLUSTERS(1),
      .CONTEXTS(2),
      .EPOCHS  (EPOCHS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cpl_base     (cpl_base),
      .cpl_size_log2(cpl_size_log2),
      .cpl_cons     (cpl_cons),
      .cpl_prod     (cpl_prod),
      .ring_credit  (ring_credit),
      .s_alloc_valid(s_alloc_valid),
      .s_alloc_ready(s_alloc_ready),
      .s_alloc_ring (s_alloc_ring),
      .s_alloc_epoch(s_alloc_epoch),
      .s_ep_valid   (s_ep_valid),
      .s_ep_ready   (s_ep_ready),
      .s_ep_epoch   (s_ep_epoch),
      .s_ep_ring    (ep_ring),
      .s_ep_seq     (s_ep_seq),
      .s_ep_tag     (s_ep_tag),
      .s_ep_job     ({{(`KN_JOB_BYTE_W - `KN_JOB_W) {1'b0}}, `KN_JOB_COUNT}),
      .s_ep_count   (s_ep_count),
      .s_ep_res_addr(s_ep_res_addr),
      .s_ep_res_size(s_ep_res_size),
      .s_ep_status  (`KN_ST_OK),
      .s_sum_valid  (s_sum_valid),
      .s_sum_ready  (s_sum_ready),
      .s_sum_epoch  (s_sum_epoch),
      .s_sum_read   (s_sum_read),
      .s_sum_status (s_sum_status),
      .s_sum_flags  (s_sum_flags),
      .s_sum_payload(s_sum_payload),
      .s_sum_ctx    (s_sum_ctx),
      .s_rec_valid  (1'b0),
      .s_rec_ready  (),
      .s_rec_epoch  ({`KN_EPOCH_W{1'b0}}),
      .s_rec_data   ({`KN_RECORD_W{1'b0}}),
      .s_rec_ctx    (1'b0),
      .walk_done    (1'b0),
      .m_loc_valid  (),
      .m_loc_ready  (m_loc_ready),
      .m_loc_epoch  (),
      .m_loc_ring   (),
      .m_loc_read   (),
      .m_loc_k      (),
      .m_loc_s      (),
      .m_loc_count  (),
      .m_loc_capped (),
      .m_loc_len    (),
      .m_loc_slot   (),
      .s_pos_valid  (1'b0),
      .s_pos_ready  (),
      .s_pos_epoch  ({`KN_EPOCH_W{1'b0}}),
      .s_pos_slot   ({`KN_REC_IDX_W{1'b0}}),
      .s_pos_data   ({`KN_RECORD_W{1'b0}}),
      .m_wr_valid   (m_wr_valid),
      .m_wr_ready   (m_wr_ready),
      .m_wr_addr    (m_wr_addr),
      .m_wr_data    (m_wr_data),
      .m_wr_strb    (m_wr_strb),
      .m_wr_epoch   (m_wr_epoch),
      .s_ack_valid  (s_ack_valid),
      .s_ack_epoch  (s_ack_epoch),
      .s_ack_error  (1'b0),
      .ring_drop    ({RINGS{1'b0}}),
      .ring_clear   ({RINGS{1'b0}}),
      .ring_open    (ring_open),
      .irq_cpl_event(irq_cpl_event),
      .m_rerr_valid (),
      .m_rerr_ring  (),
      .m_rerr_code  (),
      .m_err_valid  (),
      .m_err_ring   (),
      .m_err_code   (),
      .busy         (busy)
  );

  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  // Completion rings: ring q at 0x8000_0000_0000_0000 + 4 KB * q, four slots
  // each, read back by a host that steps CPL_CONS toward CPL_PROD
  reg [`KN_RIDX_W-1:0] cons_reg[0:USED_RINGS-1];
  genvar q;
  generate
    for (q = 0; q < RINGS; q = q + 1) begin : g_ring
      assign cpl_base[q*`KN_HOST_ADDR_W+:`KN_HOST_ADDR_W] = {1'b1, 47'd0, 4'(q), 12'd0};
      assign cpl_size_log2[q*`KN_SIZE_LOG2_W+:`KN_SIZE_LOG2_W] = CPL_SIZE_LOG2;
      if (q < USED_RINGS) begin : g_used
        assign cpl_cons[q*`KN_RIDX_W+:`KN_RIDX_W] = cons_reg[q];
        always @(posedge clk) begin
          if (!rst_n) cons_reg[q] <= {`KN_RIDX_W{1'b0}};
          else if (cons_step[q] && cons_reg[q] != cpl_prod[q*`KN_RIDX_W+:`KN_RIDX_W])
            cons_reg[q] <= cons_reg[q] + 1'b1;
        end
      end else begin : g_idle
        assign cpl_cons[q*`KN_RIDX_W+:`KN_RIDX_W] = {`KN_RIDX_W{1'b0}};
      end
    end
  endgenerate

  // Epoch bookkeeping, per epoch
  reg  [     EPOCHS-1:0] open_reg;
  reg  [     EPOCHS-1:0] setup_reg;
  reg  [     EPOCHS-1:0] completed_reg;
  reg  [     EPOCHS-1:0] older_reg       [0:EPOCHS-1];
  reg  [ `KN_RING_W-1:0] ring_of_reg     [0:EPOCHS-1];
  reg  [ `KN_RIDX_W-1:0] seq_reg         [0:EPOCHS-1];
  reg  [        COUNT_W-1:0] reads_reg   [0:EPOCHS-1];
  reg  [        COUNT_W-1:0] finished_reg[0:EPOCHS-1];
  reg  [        COUNT_W-1:0] writes_reg  [0:EPOCHS-1];
  reg  [                3:0] offered_reg [0:EPOCHS-1];
  reg  [     USED_RINGS-1:0] cpl_open_reg;
  reg  [             EW-1:0] cpl_epoch_reg[0:USED_RINGS-1];
  reg  [        COUNT_W-1:0] cpl_done_reg[0:USED_RINGS-1];
  reg  [                3:0] prod_wait_reg[0:USED_RINGS-1];

  assign ep_ring = ring_of_reg[s_ep_epoch[EW-1:0]];

  wire                   alloc_fire = s_alloc_valid && s_alloc_ready;
  wire [         EW-1:0] alloc_epoch = s_alloc_epoch[EW-1:0];
  wire                   ep_fire = s_ep_valid && s_ep_ready;
  wire [         EW-1:0] ep_epoch = s_ep_epoch[EW-1:0];
  wire                   wr_fire = m_wr_valid && m_wr_ready;
  wire [         EW-1:0] wr_epoch = m_wr_epoch[EW-1:0];
  wire                   wr_completion = m_wr_addr[`KN_HOST_ADDR_W-1];
  wire [ `KN_RING_W-1:0] wr_ring = m_wr_addr[15:12];
  wire [         EW-1:0] ack_epoch = s_ack_epoch[EW-1:0];
  wire                   ack_completion = s_ack_valid && completed_reg[ack_epoch] &&
      writes_reg[ack_epoch] == 0;
  wire [`KN_RIDX_W-1:0] record_seq = m_wr_data[79:64];
  wire [          15:0] record_ok = m_wr_data[143:128];
  wire [          15:0] record_other = m_wr_data[159:144];

  // Input contract
  reg        alloc_held_reg;
  reg [3:0]  alloc_ring_reg;
  reg [1:0]  sum_held_reg;
  reg [2*`KN_EPOCH_W-1:0] sum_epoch_reg;
  reg [2*`KN_READ_IDX_W-1:0] sum_read_reg;
  reg [2*`KN_STATUS_W-1:0] sum_status_reg;
  integer s;
  integer e;

  always @(posedge clk) begin
    alloc_held_reg <= rst_n && s_alloc_valid && !s_alloc_ready;
    alloc_ring_reg <= s_alloc_ring;
    sum_held_reg   <= {2{rst_n}} & s_sum_valid & ~s_sum_ready;
    sum_epoch_reg  <= s_sum_epoch;
    sum_read_reg   <= s_sum_read;
    sum_status_reg <= s_sum_status;
  end

  always @* begin
    // allocation: rings 0 and 1, held until taken
    if (s_alloc_valid) assume (s_alloc_ring < USED_RINGS);
    if (alloc_held_reg) assume (s_alloc_valid && s_alloc_ring == alloc_ring_reg);

    // setup: once per allocated epoch, three reads at most, an area that holds them
    if (s_ep_valid) begin
      assume (s_ep_epoch < EPOCHS);
      assume (open_reg[ep_epoch] && !setup_reg[ep_epoch]);
      assume (s_ep_count <= MAX_READS);
      assume (s_ep_res_addr[`KN_HOST_ADDR_W-1:40] == 0 && s_ep_res_addr[4:0] == 0);
      assume (s_ep_res_size >= 64);
    end

    // summaries: one per read of a set-up epoch, held until taken, two
    // sources never on one read
    for (s = 0; s < 2; s = s + 1) begin
      if (sum_held_reg[s]) begin
        assume (s_sum_valid[s]);
        assume (s_sum_epoch[s*`KN_EPOCH_W+:`KN_EPOCH_W] == sum_epoch_reg[s*`KN_EPOCH_W+:`KN_EPOCH_W]);
        assume (s_sum_read[s*`KN_READ_IDX_W+:`KN_READ_IDX_W] ==
                sum_read_reg[s*`KN_READ_IDX_W+:`KN_READ_IDX_W]);
        assume (s_sum_status[s*`KN_STATUS_W+:`KN_STATUS_W] ==
                sum_status_reg[s*`KN_STATUS_W+:`KN_STATUS_W]);
      end else if (s_sum_valid[s]) begin
        assume (s_sum_epoch[s*`KN_EPOCH_W+:`KN_EPOCH_W] < EPOCHS);
        assume (setup_reg[s_sum_epoch[s*`KN_EPOCH_W+:EW]]);
        assume (s_sum_read[s*`KN_READ_IDX_W+:`KN_READ_IDX_W] <
                reads_reg[s_sum_epoch[s*`KN_EPOCH_W+:EW]]);
        assume (!offered_reg[s_sum_epoch[s*`KN_EPOCH_W+:EW]][s_sum_read[s*`KN_READ_IDX_W+:2]]);
      end
    end
    if (s_sum_valid == 2'b11 && !sum_held_reg[1] && !sum_held_reg[0])
      assume (s_sum_epoch[0+:`KN_EPOCH_W] != s_sum_epoch[`KN_EPOCH_W+:`KN_EPOCH_W] ||
              s_sum_read[1:0] != s_sum_read[`KN_READ_IDX_W+:2]);
    if (s_sum_valid == 2'b11 && (sum_held_reg != 2'b00) && (sum_held_reg != 2'b11))
      assume (s_sum_epoch[0+:`KN_EPOCH_W] != s_sum_epoch[`KN_EPOCH_W+:`KN_EPOCH_W] ||
              s_sum_read[1:0] != s_sum_read[`KN_READ_IDX_W+:2]);

    // write responses only for writes made, a completion response only for
    // its ring's record in flight
    if (s_ack_valid) begin
      assume (s_ack_epoch < EPOCHS);
      assume (writes_reg[ack_epoch] != 0 ||
              (completed_reg[ack_epoch] && cpl_open_reg[ring_of_reg[ack_epoch]] &&
               cpl_epoch_reg[ring_of_reg[ack_epoch]] == ack_epoch));
    end
  end

  // Bookkeeping updates
  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg      <= {EPOCHS{1'b0}};
      setup_reg     <= {EPOCHS{1'b0}};
      completed_reg <= {EPOCHS{1'b0}};
      cpl_open_reg  <= {USED_RINGS{1'b0}};
      // The response assumption reads these before an epoch is first
      // allocated, so they start at zero here as well as at allocation
      for (e = 0; e < EPOCHS; e = e + 1) writes_reg[e] <= {COUNT_W{1'b0}};
      for (e = 0; e < USED_RINGS; e = e + 1) begin
        cpl_done_reg[e]  <= {COUNT_W{1'b0}};
        prod_wait_reg[e] <= 4'd0;
      end
    end else begin
      for (e = 0; e < EPOCHS; e = e + 1) begin
        if (alloc_fire && alloc_epoch == e) begin
          open_reg[e]      <= 1'b1;
          setup_reg[e]     <= 1'b0;
          completed_reg[e] <= 1'b0;
          ring_of_reg[e]   <= s_alloc_ring;
          older_reg[e]     <= open_reg & ~completed_reg & same_ring(s_alloc_ring);
          finished_reg[e]  <= {COUNT_W{1'b0}};
          writes_reg[e]    <= {COUNT_W{1'b0}};
          offered_reg[e]   <= 4'd0;
        end else begin
          if (ep_fire && ep_epoch == e) begin
            setup_reg[e] <= 1'b1;
            reads_reg[e] <= s_ep_count[COUNT_W-1:0];
            seq_reg[e]   <= s_ep_seq;
          end
          if (wr_fire && wr_completion && wr_epoch == e) begin
            completed_reg[e] <= 1'b1;
          end
          for (s = 0; s < EPOCHS; s = s + 1) begin
            if (wr_fire && wr_completion && wr_epoch == s) older_reg[e][s] <= 1'b0;
            if (alloc_fire && alloc_epoch == s) older_reg[e][s] <= 1'b0;
          end
          finished_reg[e] <= finished_reg[e] +
              ((s_sum_valid[0] && s_sum_ready[0] && s_sum_epoch[0+:EW] == e) ? 1'b1 : 1'b0) +
              ((s_sum_valid[1] && s_sum_ready[1] && s_sum_epoch[`KN_EPOCH_W+:EW] == e) ? 1'b1 : 1'b0);
          writes_reg[e] <= writes_reg[e] +
              ((wr_fire && !wr_completion && wr_epoch == e) ? 1'b1 : 1'b0) -
              ((s_ack_valid && ack_epoch == e && !ack_completion) ? 1'b1 : 1'b0);
          for (s = 0; s < 2; s = s + 1) begin
            if (s_sum_valid[s] && s_sum_epoch[s*`KN_EPOCH_W+:EW] == e)
              offered_reg[e][s_sum_read[s*`KN_READ_IDX_W+:2]] <= 1'b1;
          end
        end
      end
      for (e = 0; e < USED_RINGS; e = e + 1) begin
        prod_wait_reg[e] <= (cpl_done_reg[e] != cpl_prod[e*`KN_RIDX_W+:COUNT_W]) ?
            prod_wait_reg[e] + 1'b1 : 4'd0;
        if (wr_fire && wr_completion && wr_ring == e) begin
          cpl_open_reg[e]  <= 1'b1;
          cpl_epoch_reg[e] <= wr_epoch;
        end
        if (s_ack_valid && ack_completion && ring_of_reg[ack_epoch] == e) begin
          cpl_open_reg[e] <= 1'b0;
          cpl_done_reg[e] <= cpl_done_reg[e] + 1'b1;
        end
      end
    end
  end

  function [EPOCHS-1:0] same_ring;
    input [`KN_RING_W-1:0] ring;
    integer i;
    begin
      for (i = 0; i < EPOCHS; i = i + 1) same_ring[i] = (ring_of_reg[i] == ring);
    end
  endfunction

  always @* begin
    if (rst_n) begin
      // a completion record goes out only for a drained epoch, oldest of its ring first
      if (wr_fire && wr_completion) begin
        assert (wr_ring < USED_RINGS && wr_ring == ring_of_reg[wr_epoch]);
        assert (open_reg[wr_epoch] && setup_reg[wr_epoch] && !completed_reg[wr_epoch]);
        assert (finished_reg[wr_epoch] == reads_reg[wr_epoch]);
        assert (writes_reg[wr_epoch] == 0);
        assert (older_reg[wr_epoch] == 0);
        assert (!cpl_open_reg[wr_ring]);
        assert (record_seq == seq_reg[wr_epoch]);
        assert (record_ok + record_other == reads_reg[wr_epoch]);
      end

      // result writes belong to a set-up epoch that has not completed
      if (wr_fire && !wr_completion) begin
        assert (open_reg[wr_epoch] && setup_reg[wr_epoch] && !completed_reg[wr_epoch]);
      end

      // every acknowledged completion advances CPL_PROD once, a few cycles later
      for (e = 0; e < USED_RINGS; e = e + 1) begin
        assert (cpl_done_reg[e] - cpl_prod[e*`KN_RIDX_W+:COUNT_W] <= 1);
        assert (prod_wait_reg[e] <= PROD_BOUND);
      end
    end
  end

  // Settled bits against the test they replaced: an epoch with nothing in
  // flight has settled exactly when its reads plus reserved slots equal its
  // data responses plus dropped positions. This harness reserves no slot and
  // drops no position, so the test is responses equal to reads. A response
  // reaches the bit in 4 cycles and a setup in 5.
  localparam ACK_LAG = 4;
  localparam SETUP_LAG = 5;

  wire [EPOCHS-1:0] settled = dut.settled;
  wire              retire = dut.retire_fire;
  reg  [COUNT_W-1:0] acks_reg     [0:EPOCHS-1];
  reg  [        2:0] ack_age_reg  [0:EPOCHS-1];
  reg  [        2:0] setup_age_reg[0:EPOCHS-1];

  always @(posedge clk) begin
    for (e = 0; e < EPOCHS; e = e + 1) begin
      if (!rst_n || (alloc_fire && alloc_epoch == e)) begin
        acks_reg[e]      <= {COUNT_W{1'b0}};
        ack_age_reg[e]   <= 3'd0;
        setup_age_reg[e] <= 3'd0;
      end else begin
        if (s_ack_valid && ack_epoch == e && !ack_completion) begin
          acks_reg[e]    <= acks_reg[e] + 1'b1;
          ack_age_reg[e] <= 3'd0;
        end else if (ack_age_reg[e] != 3'd7) begin
          ack_age_reg[e] <= ack_age_reg[e] + 1'b1;
        end
        if (ep_fire && ep_epoch == e) setup_age_reg[e] <= 3'd1;
        else if (setup_age_reg[e] != 3'd0 && setup_age_reg[e] != 3'd7)
          setup_age_reg[e] <= setup_age_reg[e] + 1'b1;
      end
    end
  end

  always @* begin
    if (rst_n) begin
      for (e = 0; e < EPOCHS; e = e + 1) begin
        if (open_reg[e] && settled[e]) begin
          assert (setup_reg[e]);
          assert (acks_reg[e] == reads_reg[e]);
        end
        if (open_reg[e] && setup_reg[e] && setup_age_reg[e] >= SETUP_LAG && ack_age_reg[e] >= ACK_LAG)
          assert (settled[e] == (acks_reg[e] == reads_reg[e]));
      end
    end
  end

  // Key events. An epoch with reads settles and is released only after
  // cycle 16, so those covers belong to the deeper task.
  always @* begin
    if (rst_n) begin
      cover_result_write: cover (wr_fire && !wr_completion);
      cover_settled: cover ((settled & open_reg & setup_reg) != {EPOCHS{1'b0}});
      cover_record: cover (wr_fire && wr_completion);
      cover_record_acknowledged: cover (s_ack_valid && ack_completion);
    end
  end

  generate
    if (LATE_COVERS) begin : g_late
      always @* begin
        if (rst_n) begin
          cover_settled_with_reads: cover (open_reg[0] && settled[0] && reads_reg[0] != 0);
          cover_released: cover (retire);
          cover_released_with_reads: cover (retire && reads_reg[dut.retire_epoch[EW-1:0]] != 0);
        end
      end
    end
  endgenerate

endmodule

// Proof harness of kn_ret_epoch: the settled bits with reserved slots and
// dropped positions
//
// The harness stands in for the rest of the result writer. Each batch has up
// to MAX_READS reads, and while one of its summaries is still to be placed a
// record may reserve one or two slots, which the harness writes into the
// epoch's room row as stage C does. Every reserved slot later comes back
// once as a position, written or dropped, and every summary and written
// position is a write that gets one response.
module kn_ret_epoch_formal #(
    parameter EPOCHS    = 2,
    parameter EW        = 1,
    parameter MAX_READS = 3,
    parameter MAX_SLOTS = 4,
    parameter REUSE     = 0
) (
    input                  clk,
    input                  rst_n,
    input                  alloc_fire,
    input [        EW-1:0] alloc_epoch,
    input [`KN_RING_W-1:0] alloc_ring,
    input                  retire_fire,
    input [        EW-1:0] retire_epoch,
    input                  setup_valid,
    input [        EW-1:0] setup_epoch,
    input [           1:0] setup_reads,
    input                  place_summary,
    input [        EW-1:0] place_epoch,
    input                  place_ok,
    input                  reserve_valid,
    input [        EW-1:0] reserve_epoch,
    input                  reserve_two,
    input                  pos_valid,
    input [        EW-1:0] pos_epoch,
    input                  pos_dropped,
    input                  ack_data,
    input [        EW-1:0] ack_epoch,
    input                  ack_error,
    input [ `KN_RINGS-1:0] ring_drop,
    input                  query_valid,
    input [        EW-1:0] query_epoch
);

  localparam DROP_DEPTH = 8;
  localparam N_W = 4;
  localparam REMAIN_W = `KN_READ_CNT_W;
  localparam REC_W = `KN_REC_IDX_W;
  localparam ACK_LAG = 2;
  localparam SETUP_LAG = 5;

  // Start pipeline: the room row is written four cycles after the setup
  reg          start1_valid_reg;
  reg          start2_valid_reg;
  reg          start3_valid_reg;
  reg          start4_valid_reg;
  reg [EW-1:0] start1_epoch_reg;
  reg [EW-1:0] start2_epoch_reg;
  reg [EW-1:0] start3_epoch_reg;
  reg [EW-1:0] start4_epoch_reg;
  reg [   1:0] start1_reads_reg;
  reg [   1:0] start2_reads_reg;
  reg [   1:0] start3_reads_reg;
  reg [   1:0] start4_reads_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start1_valid_reg <= 1'b0;
      start2_valid_reg <= 1'b0;
      start3_valid_reg <= 1'b0;
      start4_valid_reg <= 1'b0;
    end else begin
      start1_valid_reg <= setup_valid;
      start2_valid_reg <= start1_valid_reg;
      start3_valid_reg <= start2_valid_reg;
      start4_valid_reg <= start3_valid_reg;
    end
    start1_epoch_reg <= setup_epoch;
    start2_epoch_reg <= start1_epoch_reg;
    start3_epoch_reg <= start2_epoch_reg;
    start4_epoch_reg <= start3_epoch_reg;
    start1_reads_reg <= setup_reads;
    start2_reads_reg <= start1_reads_reg;
    start3_reads_reg <= start2_reads_reg;
    start4_reads_reg <= start3_reads_reg;
  end

  // Room rows and their count read port, data a cycle later with the row as
  // it was before a write in the cycle of the read
  wire              count_valid;
  wire    [ EW-1:0] count_epoch;
  reg     [    1:0] row_reads_reg                             [0:EPOCHS-1];
  reg     [N_W-1:0] row_taken_reg                             [0:EPOCHS-1];
  reg     [    1:0] count_reads_reg;
  reg     [N_W-1:0] count_taken_reg;
  wire    [N_W-1:0] reserve_slots = reserve_two ? 4'd2 : 4'd1;
  integer           e;

  always @(posedge clk) begin
    if (count_valid) begin
      count_reads_reg <= row_reads_reg[count_epoch];
      count_taken_reg <= row_taken_reg[count_epoch];
    end
    if (start4_valid_reg) begin
      row_reads_reg[start4_epoch_reg] <= start4_reads_reg;
      row_taken_reg[start4_epoch_reg] <= {N_W{1'b0}};
    end else if (reserve_valid) begin
      row_taken_reg[reserve_epoch] <= row_taken_reg[reserve_epoch] + reserve_slots;
    end
  end

  // Unit under proof
  wire [$clog2(DROP_DEPTH+1)-1:0] drops_queued;
  wire                            drop_stalled;
  wire [   EPOCHS*`KN_RING_W-1:0] epoch_ring;
  wire [              EPOCHS-1:0] epoch_drop;
  wire [              EPOCHS-1:0] allocated;
  wire [              EPOCHS-1:0] settled;
  wire [          `KN_RING_W-1:0] ack_ring;
  wire                            ack_first_error;
  wire [          `KN_RING_W-1:0] place_ring;
  wire [          `KN_RING_W-1:0] pos_ring;
  wire                            query_error;
  wire [            REMAIN_W-1:0] query_ok;

  kn_ret_epoch #(
      .EPOCHS    (EPOCHS),
      .EW        (EW),
      .DROP_DEPTH(DROP_DEPTH)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_fire     (alloc_fire),
      .alloc_epoch    (alloc_epoch),
      .alloc_ring     (alloc_ring),
      .retire_fire    (retire_fire),
      .retire_epoch   (retire_epoch),
      .setup_valid    (setup_valid),
      .setup_epoch    (setup_epoch),
      .start_valid    (start4_valid_reg),
      .start_epoch    (start4_epoch_reg),
      .start_empty    (start4_reads_reg == 2'd0),
      .place_summary  (place_summary),
      .place_epoch    (place_epoch),
      .place_status   (place_ok ? `KN_ST_OK : `KN_ST_MEM_ERROR),
      .pos_valid      (pos_valid),
      .pos_epoch      (pos_epoch),
      .pos_dropped    (pos_dropped),
      .drops_queued   (drops_queued),
      .drop_stalled   (drop_stalled),
      .ack_data       (ack_data),
      .ack_epoch      (ack_epoch),
      .ack_error      (ack_error),
      .count_valid    (count_valid),
      .count_epoch    (count_epoch),
      .count_reads    ({{(REMAIN_W - 2) {1'b0}}, count_reads_reg}),
      .count_records  ({{(REC_W - N_W) {1'b0}}, count_taken_reg}),
      .ring_drop      (ring_drop),
      .epoch_ring     (epoch_ring),
      .epoch_drop     (epoch_drop),
      .allocated      (allocated),
      .settled        (settled),
      .ack_ring       (ack_ring),
      .ack_first_error(ack_first_error),
      .place_ring     (place_ring),
      .pos_ring       (pos_ring),
      .query_valid    (query_valid),
      .query_epoch    (query_epoch),
      .query_error    (query_error),
      .query_ok       (query_ok)
  );

  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  // Batch bookkeeping, per epoch
  reg [    EPOCHS-1:0] open_reg;
  reg [    EPOCHS-1:0] setup_reg;
  reg [    EPOCHS-1:0] row_reg;
  reg [       N_W-1:0] reads_reg      [0:EPOCHS-1];
  reg [       N_W-1:0] placed_reg     [0:EPOCHS-1];
  reg [       N_W-1:0] ok_reg         [0:EPOCHS-1];
  reg [       N_W-1:0] taken_reg      [0:EPOCHS-1];
  reg [       N_W-1:0] returned_reg   [0:EPOCHS-1];
  reg [       N_W-1:0] writes_reg     [0:EPOCHS-1];
  reg [       N_W-1:0] acks_reg       [0:EPOCHS-1];
  reg [       N_W-1:0] drops_reg      [0:EPOCHS-1];
  reg [       N_W-1:0] queued_reg     [0:EPOCHS-1];
  reg [           2:0] count_age_reg  [0:EPOCHS-1];
  reg [           2:0] setup_age_reg  [0:EPOCHS-1];
  reg [`KN_RING_W-1:0] ring_of_reg    [0:EPOCHS-1];
  reg [    EPOCHS-1:0] ring_set_reg;
  reg [    EPOCHS-1:0] reused_reg;
  reg [    EPOCHS-1:0] recount_reg;
  reg                  drop_only1_reg;
  reg                  drop_only2_reg;

  always @(posedge clk) begin
    drop_only1_reg <= count_valid && !ack_data;
    drop_only2_reg <= drop_only1_reg;
  end

  wire              take_drop = dut.take_drop;
  wire [    EW-1:0] take_epoch = dut.drop_epoch;
  wire [   N_W-1:0] owed                        [0:EPOCHS-1];
  wire [   N_W-1:0] done                        [0:EPOCHS-1];
  wire [EPOCHS-1:0] finished;
  wire [EPOCHS-1:0] quiet;

  genvar g;
  generate
    for (g = 0; g < EPOCHS; g = g + 1) begin : g_sum
      assign owed[g] = reads_reg[g] + taken_reg[g];
      assign done[g] = acks_reg[g] + drops_reg[g];
      assign finished[g] = row_reg[g] && placed_reg[g] == reads_reg[g] &&
          returned_reg[g] == taken_reg[g] && writes_reg[g] == 0 && queued_reg[g] == 0;
      assign quiet[g] = setup_age_reg[g] >= SETUP_LAG && count_age_reg[g] >= ACK_LAG &&
          queued_reg[g] == 0;
    end
  endgenerate

  // Input contract, as the rest of the result writer keeps it
  always @* begin
    if (alloc_fire) assume (!open_reg[alloc_epoch] && alloc_epoch < EPOCHS);
    if (retire_fire) assume (open_reg[retire_epoch] && settled[retire_epoch]);
    if (setup_valid) begin
      assume (open_reg[setup_epoch] && !setup_reg[setup_epoch]);
      assume (setup_reads <= MAX_READS);
    end

    // one item a cycle leaves placement; a record of a batch comes before
    // the summary of its read, so it finds a summary still to be placed
    assume (!(place_summary && reserve_valid));
    if (place_summary)
      assume (row_reg[place_epoch] && placed_reg[place_epoch] != reads_reg[place_epoch]);
    if (reserve_valid) begin
      assume (row_reg[reserve_epoch] && placed_reg[reserve_epoch] != reads_reg[reserve_epoch]);
      assume (taken_reg[reserve_epoch] + reserve_slots <= MAX_SLOTS);
      assume (!start4_valid_reg);
    end

    // each reserved slot comes back once, the drop queue never overflows
    if (pos_valid) assume (row_reg[pos_epoch] && returned_reg[pos_epoch] != taken_reg[pos_epoch]);
    if (pos_valid && pos_dropped) assume (drops_queued < DROP_DEPTH);

    // one response for each write made
    if (ack_data) assume (writes_reg[ack_epoch] != 0);
  end

  always @(posedge clk) begin
    for (e = 0; e < EPOCHS; e = e + 1) begin
      if (!rst_n) begin
        open_reg[e]      <= 1'b0;
        setup_reg[e]     <= 1'b0;
        row_reg[e]       <= 1'b0;
        ring_set_reg[e]  <= 1'b0;
        reused_reg[e]    <= 1'b0;
        recount_reg[e]   <= 1'b0;
        writes_reg[e]    <= {N_W{1'b0}};
        queued_reg[e]    <= {N_W{1'b0}};
        count_age_reg[e] <= 3'd7;
        setup_age_reg[e] <= 3'd0;
      end else if (alloc_fire && alloc_epoch == e) begin
        open_reg[e]      <= 1'b1;
        setup_reg[e]     <= 1'b0;
        row_reg[e]       <= 1'b0;
        ring_set_reg[e]  <= 1'b0;
        ring_of_reg[e]   <= alloc_ring;
        setup_age_reg[e] <= 3'd0;
      end else begin
        if (retire_fire && retire_epoch == e) begin
          open_reg[e]   <= 1'b0;
          reused_reg[e] <= 1'b1;
        end
        ring_set_reg[e] <= open_reg[e];
        if (setup_valid && setup_epoch == e) begin
          setup_reg[e]     <= 1'b1;
          reads_reg[e]     <= {2'b00, setup_reads};
          placed_reg[e]    <= {N_W{1'b0}};
          ok_reg[e]        <= {N_W{1'b0}};
          taken_reg[e]     <= {N_W{1'b0}};
          returned_reg[e]  <= {N_W{1'b0}};
          acks_reg[e]      <= {N_W{1'b0}};
          drops_reg[e]     <= {N_W{1'b0}};
          setup_age_reg[e] <= 3'd1;
          recount_reg[e]   <= reused_reg[e] && acks_reg[e] != 0;
        end else begin
          if (setup_age_reg[e] != 3'd0 && setup_age_reg[e] != 3'd7)
            setup_age_reg[e] <= setup_age_reg[e] + 1'b1;
          if (place_summary && place_epoch == e) begin
            placed_reg[e] <= placed_reg[e] + 1'b1;
            if (place_ok) ok_reg[e] <= ok_reg[e] + 1'b1;
          end
          if (reserve_valid && reserve_epoch == e) taken_reg[e] <= taken_reg[e] + reserve_slots;
          if (pos_valid && pos_epoch == e) returned_reg[e] <= returned_reg[e] + 1'b1;
          if (ack_data && ack_epoch == e) acks_reg[e] <= acks_reg[e] + 1'b1;
          if (pos_valid && pos_dropped && pos_epoch == e) drops_reg[e] <= drops_reg[e] + 1'b1;
        end
        if (start4_valid_reg && start4_epoch_reg == e) row_reg[e] <= 1'b1;
        writes_reg[e] <= writes_reg[e] +
            (((place_summary && place_epoch == e) ? 1'b1 : 1'b0) +
             ((pos_valid && !pos_dropped && pos_epoch == e) ? 1'b1 : 1'b0)) -
            ((ack_data && ack_epoch == e) ? 1'b1 : 1'b0);
        queued_reg[e] <= queued_reg[e] + ((pos_valid && pos_dropped && pos_epoch == e) ? 1'b1 : 1'b0) -
            ((take_drop && take_epoch == e) ? 1'b1 : 1'b0);
        if (count_valid && count_epoch == e) count_age_reg[e] <= 3'd0;
        else if (count_age_reg[e] != 3'd7) count_age_reg[e] <= count_age_reg[e] + 1'b1;
      end
    end
  end

  // A completion record reads its epoch's OK count a cycle after the query
  reg          query1_valid_reg;
  reg [EW-1:0] query1_epoch_reg;

  always @(posedge clk) begin
    query1_valid_reg <= rst_n && query_valid && open_reg[query_epoch] && settled[query_epoch];
    query1_epoch_reg <= query_epoch;
  end

  always @* begin
    if (rst_n) begin
      assert (allocated == open_reg);
      for (e = 0; e < EPOCHS; e = e + 1) begin
        // a settled epoch has nothing left: every read placed and answered,
        // every slot back, no dropped position waiting
        if (open_reg[e] && settled[e]) begin
          assert (finished[e]);
          assert (owed[e] == done[e]);
        end

        // and settles once nothing of it is in flight
        if (open_reg[e] && setup_reg[e] && quiet[e]) assert (settled[e] == finished[e]);

        // the ring set at allocation
        if (open_reg[e] && ring_set_reg[e])
          assert (epoch_ring[e*`KN_RING_W+:`KN_RING_W] == ring_of_reg[e]);
      end
      if (query1_valid_reg)
        assert (query_ok == {{(REMAIN_W - N_W) {1'b0}}, ok_reg[query1_epoch_reg]});
    end
  end

  // Key events: releases of batches with reads, reserved slots and dropped
  // positions, and the update hazards of the design review. The reuse task
  // follows a small batch into the next batch of its epoch number, whose
  // first update must not start from the count of the one before.
  generate
    if (!REUSE) begin : g_batch_covers
      always @* begin
        if (rst_n) begin
          cover_released_with_reads : cover (retire_fire && reads_reg[retire_epoch] != 0);
          cover_released_with_slots : cover (retire_fire && taken_reg[retire_epoch] != 0);
          cover_released_with_drop : cover (retire_fire && drops_reg[retire_epoch] != 0);
          cover_released_all :
          cover (retire_fire && reads_reg[retire_epoch] >= 2 && taken_reg[retire_epoch] >= 2 &&
                 drops_reg[retire_epoch] != 0 && acks_reg[retire_epoch] > reads_reg[retire_epoch]);
          cover_settled_by_drop :
          cover (dut.c2_valid_reg && dut.c2_done_reg == dut.c2_owed_reg && drop_only2_reg);
          cover_forward_near : cover (dut.c1_valid_reg && dut.c1_near_reg);
          cover_forward_next : cover (dut.c1_valid_reg && dut.c1_next_reg && !dut.c1_near_reg);
          cover_read_beside_row_write :
          cover (count_valid && reserve_valid && count_epoch == reserve_epoch);
          cover_ack_and_drop : cover (dut.c1_valid_reg && dut.c1_step_reg == 2'd2);
          cover_set_up_again : cover (setup_valid && reused_reg[setup_epoch]);
        end
      end
    end else begin : g_reuse_covers
      always @* begin
        if (rst_n) begin
          cover_set_up_after_count :
          cover (setup_valid && reused_reg[setup_epoch] && acks_reg[setup_epoch] != 0);
          cover_recount_settled :
          cover (dut.c2_valid_reg && dut.c2_done_reg == dut.c2_owed_reg &&
                 recount_reg[dut.c2_epoch_reg] && reads_reg[dut.c2_epoch_reg] != 0);
          cover_recount_released :
          cover (retire_fire && recount_reg[retire_epoch] && reads_reg[retire_epoch] != 0);
        end
      end
    end
  endgenerate

endmodule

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
      .s_ep_job     (`KN_JOB_COUNT),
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

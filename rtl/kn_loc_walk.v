// Walk engine of one cluster: locate rows resolved to suffix-array values by LF walks
`include "kn_defs.vh"

// Work items are expanded into rows, and each row becomes a walk in a free
// slot. Slots are split into two banks by walk number bit 0, and bank b owns
// LF lane b both ways: it issues its own LF step a cycle and takes the answers
// of its lane. A walk takes LF steps until its row is sampled, then reads its
// sample, or ends at PRIMARY. Finished walks leave in a round-robin over the
// banks' done queues.
module kn_loc_walk #(
    parameter CONTEXTS = 512,
    parameter WALKS    = CONTEXTS,
    parameter ID_W     = $clog2(CONTEXTS)
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [      `KN_MEM_ADDR_W-1:0] cfg_sample_base,
    input  wire [        `KN_SSHIFT_W-1:0] cfg_sample_shift,
    input  wire [           `KN_ROW_W-1:0] cfg_primary,
    input  wire [           `KN_ROW_W-1:0] cfg_text_len,
    input  wire [           `KN_RINGS-1:0] ring_drop,
    // locate work
    input  wire                            s_loc_valid,
    output wire                            s_loc_ready,
    input  wire [         `KN_EPOCH_W-1:0] s_loc_epoch,
    input  wire [          `KN_RING_W-1:0] s_loc_ring,
    input  wire [      `KN_READ_IDX_W-1:0] s_loc_read,
    input  wire [           `KN_ROW_W-1:0] s_loc_k,
    input  wire [           `KN_ROW_W-1:0] s_loc_s,
    input  wire [     `KN_LOC_COUNT_W-1:0] s_loc_count,
    input  wire                            s_loc_capped,
    input  wire [           `KN_LEN_W-1:0] s_loc_len,
    input  wire [       `KN_REC_IDX_W-1:0] s_loc_slot,
    // LF steps to the occurrence unit, one lane per walk parity
    output wire [                     1:0] m_lf_valid,
    input  wire [                     1:0] m_lf_ready,
    output wire [              2*ID_W-1:0] m_lf_walk,
    output wire [         2*`KN_ROW_W-1:0] m_lf_row,
    // LF answers, one lane per walk parity, never stalled
    input  wire [                     1:0] s_lfret_valid,
    input  wire [              2*ID_W-1:0] s_lfret_walk,
    input  wire [         2*`KN_ROW_W-1:0] s_lfret_row,
    input  wire [      2*`KN_STATUS_W-1:0] s_lfret_status,
    // sample line reads, one stream per port
    output wire [           `KN_PORTS-1:0] m_mem_valid,
    input  wire [           `KN_PORTS-1:0] m_mem_ready,
    output wire [`KN_PORTS*`KN_LINE_W-1:0] m_mem_line,
    output wire [`KN_PORTS*`KN_MTAG_W-1:0] m_mem_tag,
    // sample lines, never stalled
    input  wire                            s_fill_valid,
    input  wire [          `KN_MTAG_W-1:0] s_fill_tag,
    input  wire [      `KN_MEM_DATA_W-1:0] s_fill_data,
    input  wire [          `KN_MERR_W-1:0] s_fill_err,
    // finished walks
    output wire                            m_walk_valid,
    input  wire                            m_walk_ready,
    output wire [         `KN_EPOCH_W-1:0] m_walk_epoch,
    output wire [      `KN_READ_IDX_W-1:0] m_walk_read,
    output wire [       `KN_REC_IDX_W-1:0] m_walk_slot,
    output wire [     `KN_LOC_COUNT_W-1:0] m_walk_occ,
    output wire [           `KN_LEN_W-1:0] m_walk_len,
    output wire [           `KN_ROW_W-1:0] m_walk_sa,
    output wire [        `KN_STATUS_W-1:0] m_walk_status,
    output wire                            busy
);

  localparam ROW_W = `KN_ROW_W;
  localparam STATUS_W = `KN_STATUS_W;
  localparam WALK_W = $clog2(WALKS);
  localparam BANK_W = WALK_W - 1;
  localparam SLOTS = WALKS / 2;

  // WALKS must be a power of two from 4 to 1,024 and at most CONTEXTS, because
  // walk numbers share the requester-slot field of the cache. Verilog-2005
  // has no elaboration error, so a bad value instantiates a module that does
  // not exist.
  generate
    if (WALKS < 4 || WALKS > 1024 || WALKS > CONTEXTS || (WALKS & (WALKS - 1)) != 0) begin : g_bad_walks
      kn_loc_walk_walks_must_be_a_power_of_two_from_4_to_1024 u_stop ();
    end
  endgenerate

  // Rows to start
  wire                       row_valid;
  wire                       row_ready;
  wire [          ROW_W-1:0] row_row;
  wire [    `KN_EPOCH_W-1:0] row_epoch;
  wire [     `KN_RING_W-1:0] row_ring;
  wire [ `KN_READ_IDX_W-1:0] row_read;
  wire [  `KN_REC_IDX_W-1:0] row_slot;
  wire [`KN_LOC_COUNT_W-1:0] row_occ;
  wire [      `KN_LEN_W-1:0] row_len;
  wire                       expand_busy;

  kn_loc_walk_expand u_expand (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_loc_valid (s_loc_valid),
      .s_loc_ready (s_loc_ready),
      .s_loc_epoch (s_loc_epoch),
      .s_loc_ring  (s_loc_ring),
      .s_loc_read  (s_loc_read),
      .s_loc_k     (s_loc_k),
      .s_loc_s     (s_loc_s),
      .s_loc_count (s_loc_count),
      .s_loc_capped(s_loc_capped),
      .s_loc_len   (s_loc_len),
      .s_loc_slot  (s_loc_slot),
      .m_row_valid (row_valid),
      .m_row_ready (row_ready),
      .m_row_row   (row_row),
      .m_row_epoch (row_epoch),
      .m_row_ring  (row_ring),
      .m_row_read  (row_read),
      .m_row_slot  (row_slot),
      .m_row_occ   (row_occ),
      .m_row_len   (row_len),
      .busy        (expand_busy)
  );

  // Bank choice for a new walk: a bank can start one when its lane and its
  // finished samples leave the event cycle free. Ties alternate to keep the
  // lanes even.
  wire [1:0] start_ready;
  wire [1:0] start_valid;
  reg        prefer_reg;
  wire       choose_one = start_ready[1] && (!start_ready[0] || prefer_reg);

  assign start_valid = {row_valid && choose_one, row_valid && start_ready[0] && !choose_one};
  assign row_ready   = |start_ready;

  always @(posedge clk) begin
    if (!rst_n) prefer_reg <= 1'b0;
    else if (row_valid && row_ready) prefer_reg <= !choose_one;
  end

  // Banks
  wire [1:0] lf_valid;
  wire [1:0] lf_ready;
  wire [2*BANK_W-1:0] lf_walk;
  wire [2*ROW_W-1:0] lf_row;
  wire [1:0] smp_valid;
  wire [1:0] smp_ready;
  wire [2*BANK_W-1:0] smp_walk;
  wire [2*ROW_W-1:0] smp_row;
  wire [1:0] done_valid;
  wire [1:0] done_ready;
  wire [2*`KN_EPOCH_W-1:0] done_epoch;
  wire [2*`KN_READ_IDX_W-1:0] done_read;
  wire [2*`KN_REC_IDX_W-1:0] done_slot;
  wire [2*`KN_LOC_COUNT_W-1:0] done_occ;
  wire [2*`KN_LEN_W-1:0] done_len;
  wire [2*ROW_W-1:0] done_sa;
  wire [2*STATUS_W-1:0] done_status;
  wire [1:0] bank_busy;

  wire cmp_valid;
  wire [WALK_W-1:0] cmp_walk;
  wire [`KN_SAMPLE_W-1:0] cmp_value;
  wire [STATUS_W-1:0] cmp_status;

  // LF walk numbers above WALKS never occur
  wire unused_walk_high;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      kn_loc_walk_bank #(
          .SLOTS(SLOTS)
      ) u_bank (
          .clk             (clk),
          .rst_n           (rst_n),
          .cfg_primary     (cfg_primary),
          .cfg_sample_shift(cfg_sample_shift),
          .cfg_text_len    (cfg_text_len),
          .ring_drop       (ring_drop),
          .s_ans_valid     (s_lfret_valid[bank]),
          .s_ans_walk      (s_lfret_walk[bank*ID_W+1+:BANK_W]),
          .s_ans_row       (s_lfret_row[bank*ROW_W+:ROW_W]),
          .s_ans_status    (s_lfret_status[bank*STATUS_W+:STATUS_W]),
          .s_smp_valid     (cmp_valid && (cmp_walk[0] == bank)),
          .s_smp_walk      (cmp_walk[WALK_W-1:1]),
          .s_smp_value     (cmp_value),
          .s_smp_status    (cmp_status),
          .s_start_valid   (start_valid[bank]),
          .s_start_ready   (start_ready[bank]),
          .s_start_row     (row_row),
          .s_start_epoch   (row_epoch),
          .s_start_ring    (row_ring),
          .s_start_read    (row_read),
          .s_start_slot    (row_slot),
          .s_start_occ     (row_occ),
          .s_start_len     (row_len),
          .m_lf_valid      (lf_valid[bank]),
          .m_lf_ready      (lf_ready[bank]),
          .m_lf_walk       (lf_walk[bank*BANK_W+:BANK_W]),
          .m_lf_row        (lf_row[bank*ROW_W+:ROW_W]),
          .m_smp_valid     (smp_valid[bank]),
          .m_smp_ready     (smp_ready[bank]),
          .m_smp_walk      (smp_walk[bank*BANK_W+:BANK_W]),
          .m_smp_row       (smp_row[bank*ROW_W+:ROW_W]),
          .m_done_valid    (done_valid[bank]),
          .m_done_ready    (done_ready[bank]),
          .m_done_epoch    (done_epoch[bank*`KN_EPOCH_W+:`KN_EPOCH_W]),
          .m_done_read     (done_read[bank*`KN_READ_IDX_W+:`KN_READ_IDX_W]),
          .m_done_slot     (done_slot[bank*`KN_REC_IDX_W+:`KN_REC_IDX_W]),
          .m_done_occ      (done_occ[bank*`KN_LOC_COUNT_W+:`KN_LOC_COUNT_W]),
          .m_done_len      (done_len[bank*`KN_LEN_W+:`KN_LEN_W]),
          .m_done_sa       (done_sa[bank*ROW_W+:ROW_W]),
          .m_done_status   (done_status[bank*STATUS_W+:STATUS_W]),
          .busy            (bank_busy[bank])
      );
    end
  endgenerate

  generate
    if (ID_W > WALK_W) begin : g_walk_high
      assign unused_walk_high = &{1'b0, s_lfret_walk[ID_W-1:WALK_W],
                                  s_lfret_walk[ID_W+WALK_W+:ID_W-WALK_W], s_lfret_walk[0],
                                  s_lfret_walk[ID_W]};
    end else begin : g_walk_exact
      assign unused_walk_high = &{1'b0, s_lfret_walk[0], s_lfret_walk[ID_W]};
    end
  endgenerate

  // LF steps: bank b drives lane b straight from its queue
  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lf_lane
      localparam [0:0] PARITY = lane;
      assign m_lf_walk[lane*ID_W+:ID_W] = {
        {(ID_W - WALK_W) {1'b0}}, lf_walk[lane*BANK_W+:BANK_W], PARITY
      };
    end
  endgenerate

  assign m_lf_valid = lf_valid;
  assign lf_ready   = m_lf_ready;
  assign m_lf_row   = lf_row;

  // Sample reads
  wire sample_busy;

  kn_loc_walk_sample #(
      .WALKS(WALKS)
  ) u_sample (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_sample_base (cfg_sample_base),
      .cfg_sample_shift(cfg_sample_shift),
      .s_req_valid     (smp_valid),
      .s_req_ready     (smp_ready),
      .s_req_walk      (smp_walk),
      .s_req_row       (smp_row),
      .m_mem_valid     (m_mem_valid),
      .m_mem_ready     (m_mem_ready),
      .m_mem_line      (m_mem_line),
      .m_mem_tag       (m_mem_tag),
      .s_fill_valid    (s_fill_valid),
      .s_fill_tag      (s_fill_tag),
      .s_fill_data     (s_fill_data),
      .s_fill_err      (s_fill_err),
      .m_cmp_valid     (cmp_valid),
      .m_cmp_walk      (cmp_walk),
      .m_cmp_value     (cmp_value),
      .m_cmp_status    (cmp_status),
      .busy            (sample_busy)
  );

  // Finished walks
  localparam OUT_W = `KN_EPOCH_W + `KN_READ_IDX_W + `KN_REC_IDX_W + `KN_LOC_COUNT_W + `KN_LEN_W +
      ROW_W + STATUS_W;

  wire out_ready;
  wire [OUT_W-1:0] done_pick;
  wire [OUT_W-1:0] out_data;

  // The banks take turns at the output buffer. The turn is a register, so
  // the queue pops do not wait on a pick, and a bank with nothing to send
  // passes its turn on the next cycle. An offer that is not taken keeps the
  // turn, so it stays stable.
  reg done_bank_reg;
  wire done_bank = done_bank_reg;
  wire done_offer = done_valid[done_bank_reg];

  always @(posedge clk) begin
    if (!rst_n) done_bank_reg <= 1'b0;
    else if (!done_offer || out_ready) done_bank_reg <= !done_bank_reg;
  end

  assign done_ready = {done_bank, !done_bank} & {2{out_ready}};
  assign done_pick = done_bank ? {
    done_epoch[`KN_EPOCH_W+:`KN_EPOCH_W],
    done_read[`KN_READ_IDX_W+:`KN_READ_IDX_W],
    done_slot[`KN_REC_IDX_W+:`KN_REC_IDX_W],
    done_occ[`KN_LOC_COUNT_W+:`KN_LOC_COUNT_W],
    done_len[`KN_LEN_W+:`KN_LEN_W],
    done_sa[ROW_W+:ROW_W],
    done_status[STATUS_W+:STATUS_W]
  } : {
    done_epoch[0+:`KN_EPOCH_W],
    done_read[0+:`KN_READ_IDX_W],
    done_slot[0+:`KN_REC_IDX_W],
    done_occ[0+:`KN_LOC_COUNT_W],
    done_len[0+:`KN_LEN_W],
    done_sa[0+:ROW_W],
    done_status[0+:STATUS_W]
  };

  wire out_valid;

  kn_skid #(
      .WIDTH(OUT_W)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(done_offer),
      .s_ready(out_ready),
      .s_data (done_pick),
      .m_valid(out_valid),
      .m_ready(m_walk_ready),
      .m_data (out_data)
  );

  // The output valid comes from a copy of the buffer's valid register that
  // loads nothing but the port, because the cluster's border leaves this port
  // little time. The copy follows the buffer's next state: the buffer's skid
  // entry is full exactly when it holds a main entry and is not ready. Keep
  // stops synthesis from joining the copy with its equal.
  (* keep *) reg port_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) port_valid_reg <= 1'b0;
    else
      port_valid_reg <= (done_offer && out_ready) || (out_valid && (!out_ready || !m_walk_ready));
  end

  assign m_walk_valid = port_valid_reg;
  assign {m_walk_epoch, m_walk_read, m_walk_slot, m_walk_occ, m_walk_len, m_walk_sa, m_walk_status} =
      out_data;

  wire unused_lf_walk = &{1'b0, unused_walk_high};

  // Busy. The parts register their own busy, so only the glue terms get a
  // register here and every term reaches the output one cycle late.
  wire glue_busy_next = (|m_lf_valid) || out_valid;
  reg  glue_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) glue_busy_reg <= 1'b0;
    else glue_busy_reg <= glue_busy_next;
  end

  assign busy = expand_busy || (|bank_busy) || sample_busy || glue_busy_reg;

endmodule

// Result writer: epoch table, result placement, write accounting, completions
//
// Every batch holds one epoch from before its descriptor fetch until its
// completion record is acknowledged. Summaries, SMEM records and position
// records are placed in the batch's result area, and locate work goes to
// the clusters. Each epoch counts what is still pending (unfinished reads,
// writes not yet acknowledged, reserved slots not yet filled); once that is
// zero the epoch has settled and the completion unit writes its record in
// ring order.
`include "kn_defs.vh"

module kn_ret #(
    parameter CLUSTERS = 4,
    parameter CONTEXTS = 512,
    parameter EPOCHS   = 128,
    parameter SOURCES  = CLUSTERS + 1
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    // completion rings
    input  wire [`KN_RINGS*`KN_HOST_ADDR_W-1:0] cpl_base,
    input  wire [`KN_RINGS*`KN_SIZE_LOG2_W-1:0] cpl_size_log2,
    input  wire [     `KN_RINGS*`KN_RIDX_W-1:0] cpl_cons,
    output wire [     `KN_RINGS*`KN_RIDX_W-1:0] cpl_prod,
    // epoch allocation
    output wire [                `KN_RINGS-1:0] ring_credit,
    input  wire                                 s_alloc_valid,
    output wire                                 s_alloc_ready,
    input  wire [               `KN_RING_W-1:0] s_alloc_ring,
    output wire [              `KN_EPOCH_W-1:0] s_alloc_epoch,
    // epoch setup
    input  wire                                 s_ep_valid,
    output wire                                 s_ep_ready,
    input  wire [              `KN_EPOCH_W-1:0] s_ep_epoch,
    input  wire [               `KN_RING_W-1:0] s_ep_ring,
    input  wire [               `KN_RIDX_W-1:0] s_ep_seq,
    input  wire [                `KN_TAG_W-1:0] s_ep_tag,
    input  wire [           `KN_JOB_BYTE_W-1:0] s_ep_job,
    input  wire [           `KN_READ_CNT_W-1:0] s_ep_count,
    input  wire [          `KN_HOST_ADDR_W-1:0] s_ep_res_addr,
    input  wire [                         31:0] s_ep_res_size,
    input  wire [             `KN_STATUS_W-1:0] s_ep_status,
    // read summaries: the clusters, then the read decoder
    input  wire [                  SOURCES-1:0] s_sum_valid,
    output wire [                  SOURCES-1:0] s_sum_ready,
    input  wire [      SOURCES*`KN_EPOCH_W-1:0] s_sum_epoch,
    input  wire [   SOURCES*`KN_READ_IDX_W-1:0] s_sum_read,
    input  wire [     SOURCES*`KN_STATUS_W-1:0] s_sum_status,
    input  wire [       SOURCES*`KN_FLAG_W-1:0] s_sum_flags,
    input  wire [SOURCES*`KN_SUM_PAYLOAD_W-1:0] s_sum_payload,
    input  wire [CLUSTERS*$clog2(CONTEXTS)-1:0] s_sum_ctx,
    // SMEM records from the clusters
    input  wire [                 CLUSTERS-1:0] s_rec_valid,
    output wire [                 CLUSTERS-1:0] s_rec_ready,
    input  wire [     CLUSTERS*`KN_EPOCH_W-1:0] s_rec_epoch,
    input  wire [    CLUSTERS*`KN_RECORD_W-1:0] s_rec_data,
    input  wire [CLUSTERS*$clog2(CONTEXTS)-1:0] s_rec_ctx,
    // locate work, one stream per cluster
    output wire [                 CLUSTERS-1:0] m_loc_valid,
    input  wire [                 CLUSTERS-1:0] m_loc_ready,
    output wire [     CLUSTERS*`KN_EPOCH_W-1:0] m_loc_epoch,
    output wire [      CLUSTERS*`KN_RING_W-1:0] m_loc_ring,
    output wire [  CLUSTERS*`KN_READ_IDX_W-1:0] m_loc_read,
    output wire [       CLUSTERS*`KN_ROW_W-1:0] m_loc_k,
    output wire [       CLUSTERS*`KN_ROW_W-1:0] m_loc_s,
    output wire [ CLUSTERS*`KN_LOC_COUNT_W-1:0] m_loc_count,
    output wire [                 CLUSTERS-1:0] m_loc_capped,
    output wire [       CLUSTERS*`KN_LEN_W-1:0] m_loc_len,
    output wire [   CLUSTERS*`KN_REC_IDX_W-1:0] m_loc_slot,
    input  wire [                 CLUSTERS-1:0] walk_done,
    // position records from the contig stage
    input  wire                                 s_pos_valid,
    output wire                                 s_pos_ready,
    input  wire [              `KN_EPOCH_W-1:0] s_pos_epoch,
    input  wire [            `KN_REC_IDX_W-1:0] s_pos_slot,
    input  wire [             `KN_RECORD_W-1:0] s_pos_data,
    // host writes
    output wire                                 m_wr_valid,
    input  wire                                 m_wr_ready,
    output wire [          `KN_HOST_ADDR_W-1:0] m_wr_addr,
    output wire [          `KN_HOST_DATA_W-1:0] m_wr_data,
    output wire [          `KN_HOST_STRB_W-1:0] m_wr_strb,
    output wire [              `KN_EPOCH_W-1:0] m_wr_epoch,
    input  wire                                 s_ack_valid,
    input  wire [              `KN_EPOCH_W-1:0] s_ack_epoch,
    input  wire                                 s_ack_error,
    // ring state
    input  wire [                `KN_RINGS-1:0] ring_drop,
    input  wire [                `KN_RINGS-1:0] ring_clear,
    output wire [                `KN_RINGS-1:0] ring_open,
    output wire [                `KN_RINGS-1:0] irq_cpl_event,
    output wire                                 m_rerr_valid,
    output wire [               `KN_RING_W-1:0] m_rerr_ring,
    output wire [             `KN_STATUS_W-1:0] m_rerr_code,
    output wire                                 m_err_valid,
    output wire [               `KN_RING_W-1:0] m_err_ring,
    output wire [             `KN_STATUS_W-1:0] m_err_code,
    output wire                                 busy
);

  localparam RW = `KN_RING_W;
  localparam EW = (EPOCHS > 1) ? $clog2(EPOCHS) : 1;
  localparam REMAIN_W = `KN_READ_CNT_W;
  localparam REC_W = `KN_REC_IDX_W;
  localparam ADDR_W = `KN_HOST_ADDR_W;
  localparam SUM_DEPTH = 8;
  localparam REC_DEPTH = 8;
  localparam POS_DEPTH = 8;
  localparam CPL_DEPTH = 4;
  localparam LOC_DEPTH = 8;
  localparam CLUSTER_LOC_DEPTH = 3;
  localparam OUTSTANDING_W = 20;
  localparam LOC_W = `KN_EPOCH_W + RW + `KN_READ_IDX_W + 2 * `KN_ROW_W + `KN_LOC_COUNT_W + 1 +
      `KN_LEN_W + REC_W;
  localparam LOC_COUNT_LO = `KN_LEN_W + 1 + REC_W;

  // Ports enabled from the first cycle after reset
  reg live_reg;

  always @(posedge clk) begin
    if (!rst_n) live_reg <= 1'b0;
    else live_reg <= 1'b1;
  end

  // Epoch table
  wire [         EPOCHS-1:0] allocated;
  wire [         EPOCHS-1:0] settled;
  wire [      EPOCHS*RW-1:0] epoch_ring;
  wire [         EPOCHS-1:0] epoch_drop;

  // Setup: table fields now, record base and room two cycles later
  wire [       EW-1:0] ep_epoch = s_ep_epoch[EW-1:0];
  wire                 ep_fault = (s_ep_status != `KN_ST_OK);
  wire                 ep_fire = s_ep_valid && s_ep_ready;
  wire [ REMAIN_W-1:0] ep_reads = ep_fault ? {REMAIN_W{1'b0}} : s_ep_count;
  reg                  ep1_valid_reg;
  reg  [       EW-1:0] ep1_epoch_reg;
  reg  [   ADDR_W-1:0] ep1_res_addr_reg;
  reg  [`KN_JOB_W-1:0] ep1_job_reg;
  reg  [ REMAIN_W-1:0] ep1_count_reg;
  reg  [         31:0] ep1_res_size_reg;
  reg                  ep1_fault_reg;
  reg                  ep2_valid_reg;
  reg  [       EW-1:0] ep2_epoch_reg;
  reg  [   ADDR_W-1:0] ep2_res_addr_reg;
  reg  [`KN_JOB_W-1:0] ep2_job_reg;
  reg  [         32:0] ep2_low_reg;
  reg  [    REC_W-1:0] ep2_room_reg;
  reg  [ REMAIN_W-1:0] ep2_reads_reg;
  reg                  ep3_valid_reg;
  reg  [       EW-1:0] ep3_epoch_reg;
  reg  [    REC_W-1:0] ep3_room_reg;
  reg  [ REMAIN_W-1:0] ep3_reads_reg;
  reg                  ep4_valid_reg;
  reg  [       EW-1:0] ep4_epoch_reg;
  reg  [    REC_W-1:0] ep4_room_reg;
  reg  [ REMAIN_W-1:0] ep4_reads_reg;

  assign s_ep_ready = live_reg;

  // The summary table takes align32(16 * count) bytes, so half as many beats
  wire [REMAIN_W-1:0] table_beats = (ep1_count_reg >> 1) + {{(REMAIN_W - 1) {1'b0}}, ep1_count_reg[0]};
  wire [REC_W-1:0] area_beats = ep1_res_size_reg[31:5];
  wire [REC_W-1:0] table_beats_wide = {{(REC_W - REMAIN_W) {1'b0}}, table_beats};
  wire [REC_W-1:0] ep1_room = (ep1_fault_reg || (area_beats < table_beats_wide)) ?
      {REC_W{1'b0}} : (area_beats - table_beats_wide);
  wire [32:0] ep1_low = {1'b0, ep1_res_addr_reg[31:0]} + {15'd0, table_beats, 5'd0};

  always @(posedge clk) begin
    if (!rst_n) begin
      ep1_valid_reg <= 1'b0;
      ep2_valid_reg <= 1'b0;
      ep3_valid_reg <= 1'b0;
      ep4_valid_reg <= 1'b0;
    end else begin
      ep1_valid_reg <= ep_fire;
      ep2_valid_reg <= ep1_valid_reg;
      ep3_valid_reg <= ep2_valid_reg;
      ep4_valid_reg <= ep3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (ep_fire) begin
      ep1_epoch_reg    <= ep_epoch;
      ep1_res_addr_reg <= s_ep_res_addr;
      ep1_job_reg      <= s_ep_job[`KN_JOB_W-1:0];
      ep1_count_reg    <= s_ep_count;
      ep1_res_size_reg <= s_ep_res_size;
      ep1_fault_reg    <= ep_fault;
    end
    if (ep1_valid_reg) begin
      ep2_epoch_reg    <= ep1_epoch_reg;
      ep2_res_addr_reg <= ep1_res_addr_reg;
      ep2_job_reg      <= ep1_job_reg;
      ep2_low_reg      <= ep1_low;
      ep2_room_reg     <= ep1_room;
      ep2_reads_reg    <= ep1_fault_reg ? {REMAIN_W{1'b0}} : ep1_count_reg;
    end
    ep3_epoch_reg <= ep2_epoch_reg;
    ep3_room_reg  <= ep2_room_reg;
    ep3_reads_reg <= ep2_reads_reg;
    ep4_epoch_reg <= ep3_epoch_reg;
    ep4_room_reg  <= ep3_room_reg;
    ep4_reads_reg <= ep3_reads_reg;
  end

  wire [ADDR_W-1:0] ep2_record_base = {
    ep2_res_addr_reg[63:32] + {31'd0, ep2_low_reg[32]}, ep2_low_reg[31:0]
  };
  wire setup_busy = ep1_valid_reg || ep2_valid_reg || ep3_valid_reg || ep4_valid_reg;

  // Placement takes items only outside setup; it registers the hold itself.
  // The room row is written four cycles after the setup, in a cycle that no
  // record selected before the hold can reach stage C, and read from the
  // cycle after.
  wire place_open_next = !(ep_fire || ep1_valid_reg || ep2_valid_reg || ep3_valid_reg);

  // Write responses
  reg ack1_valid_reg;
  reg [EW-1:0] ack1_epoch_reg;
  reg ack1_error_reg;

  always @(posedge clk) begin
    if (!rst_n) ack1_valid_reg <= 1'b0;
    else ack1_valid_reg <= s_ack_valid;
  end

  always @(posedge clk) begin
    ack1_epoch_reg <= s_ack_epoch[EW-1:0];
    ack1_error_reg <= s_ack_error;
  end

  wire [RW-1:0] ack1_ring;

  // Allocation, ring lists and completion records
  wire alloc_fire;
  wire [EW-1:0] alloc_epoch;

  assign s_alloc_epoch = {{(`KN_EPOCH_W - EW) {1'b0}}, alloc_epoch};
  wire retire_fire;
  wire [3:0] retire_ring;
  wire [EW-1:0] retire_epoch;
  wire [EPOCHS-1:0] issued;
  wire [EW-1:0] issue_epoch;
  wire query_error;
  wire [REMAIN_W-1:0] query_ok;
  wire [REC_W-1:0] query_records;
  wire ack1_completion;
  wire ack1_data;
  wire cpl_fire;
  wire [3:0] issue_ring;
  wire cpl_valid;
  wire [ADDR_W-1:0] cpl_addr;
  wire [159:0] cpl_data;
  wire [EW-1:0] cpl_epoch;
  wire [$clog2(CPL_DEPTH+1)-1:0] cpl_queued;
  wire cpl_busy;

  kn_ret_cpl #(
      .EPOCHS   (EPOCHS),
      .EW       (EW),
      .CPL_DEPTH(CPL_DEPTH)
  ) completion (
      .clk           (clk),
      .rst_n         (rst_n),
      .live          (live_reg),
      .cpl_base      (cpl_base),
      .cpl_size_log2 (cpl_size_log2),
      .cpl_cons      (cpl_cons),
      .cpl_prod      (cpl_prod),
      .ring_credit   (ring_credit),
      .s_alloc_valid (s_alloc_valid),
      .s_alloc_ready (s_alloc_ready),
      .s_alloc_ring  (s_alloc_ring),
      .alloc_fire    (alloc_fire),
      .alloc_epoch   (alloc_epoch),
      .setup_valid   (ep_fire),
      .setup_epoch   (ep_epoch),
      .setup_seq     (s_ep_seq),
      .setup_tag     (s_ep_tag),
      .setup_job     (s_ep_job),
      .setup_reads   (ep_reads),
      .setup_status  (s_ep_status),
      .retire_fire   (retire_fire),
      .retire_ring   (retire_ring),
      .retire_epoch  (retire_epoch),
      .settled       (settled),
      .issued        (issued),
      .issue_epoch   (issue_epoch),
      .query_error   (query_error),
      .query_ok      (query_ok),
      .query_records (query_records),
      .ack_valid     (ack1_valid_reg),
      .ack_epoch     (ack1_epoch_reg),
      .ack_error     (ack1_error_reg),
      .ack_ring      (ack1_ring),
      .ack_completion(ack1_completion),
      .ack_data      (ack1_data),
      .cpl_fire      (cpl_fire),
      .issue_ring    (issue_ring),
      .m_cpl_valid   (cpl_valid),
      .m_cpl_addr    (cpl_addr),
      .m_cpl_data    (cpl_data),
      .m_cpl_epoch   (cpl_epoch),
      .cpl_queued    (cpl_queued),
      .ring_drop     (ring_drop),
      .ring_clear    (ring_clear),
      .ring_open     (ring_open),
      .irq_cpl_event (irq_cpl_event),
      .busy          (cpl_busy)
  );

  // Summaries, SMEM records and locate work
  wire                           sum_valid;
  wire [             ADDR_W-1:0] sum_addr;
  wire                           sum_upper;
  wire [      `KN_SUMMARY_W-1:0] sum_entry;
  wire [                 EW-1:0] sum_epoch;
  wire [$clog2(SUM_DEPTH+1)-1:0] sum_queued;
  wire                           rec_valid;
  wire [             ADDR_W-1:0] rec_addr;
  wire [       `KN_RECORD_W-1:0] rec_data;
  wire [                 EW-1:0] rec_epoch;
  wire [$clog2(REC_DEPTH+1)-1:0] rec_queued;
  wire                           place_event_valid;
  wire                           place_event_summary;
  wire [                 EW-1:0] place_event_epoch;
  wire [       `KN_STATUS_W-1:0] place_event_status;
  wire                           count_valid;
  wire [                 EW-1:0] count_epoch;
  wire [               REMAIN_W-1:0] count_reads;
  wire [                  REC_W-1:0] count_records;
  wire                           place_busy;
  wire                           work_valid;
  wire [                LOC_W-1:0] work;
  wire [$clog2(LOC_DEPTH+1)-1:0] work_queued;

  kn_ret_place #(
      .CLUSTERS (CLUSTERS),
      .CONTEXTS (CONTEXTS),
      .EPOCHS   (EPOCHS),
      .EW       (EW),
      .SOURCES  (SOURCES),
      .SUM_DEPTH(SUM_DEPTH),
      .REC_DEPTH(REC_DEPTH),
      .LOC_DEPTH(LOC_DEPTH),
      .LOC_W    (LOC_W)
  ) place (
      .clk          (clk),
      .rst_n        (rst_n),
      .open_next    (place_open_next),
      .area_valid   (ep2_valid_reg),
      .area_epoch   (ep2_epoch_reg),
      .area_job     (ep2_job_reg),
      .area_res_addr(ep2_res_addr_reg),
      .area_base    (ep2_record_base),
      .start_valid  (ep4_valid_reg),
      .start_epoch  (ep4_epoch_reg),
      .start_reads  (ep4_reads_reg),
      .start_room   (ep4_room_reg),
      .epoch_drop   (epoch_drop),
      .epoch_ring   (epoch_ring),
      .query_valid  (cpl_fire),
      .query_epoch  (issue_epoch),
      .query_records(query_records),
      .count_valid  (count_valid),
      .count_epoch  (count_epoch),
      .count_reads  (count_reads),
      .count_records(count_records),
      .s_sum_valid  (s_sum_valid),
      .s_sum_ready  (s_sum_ready),
      .s_sum_epoch  (s_sum_epoch),
      .s_sum_read   (s_sum_read),
      .s_sum_status (s_sum_status),
      .s_sum_flags  (s_sum_flags),
      .s_sum_payload(s_sum_payload),
      .s_sum_ctx    (s_sum_ctx),
      .s_rec_valid  (s_rec_valid),
      .s_rec_ready  (s_rec_ready),
      .s_rec_epoch  (s_rec_epoch),
      .s_rec_data   (s_rec_data),
      .s_rec_ctx    (s_rec_ctx),
      .m_loc_valid  (work_valid),
      .m_loc_work   (work),
      .loc_queued   (work_queued),
      .m_sum_valid  (sum_valid),
      .m_sum_addr   (sum_addr),
      .m_sum_upper  (sum_upper),
      .m_sum_entry  (sum_entry),
      .m_sum_epoch  (sum_epoch),
      .sum_queued   (sum_queued),
      .m_rec_valid  (rec_valid),
      .m_rec_addr   (rec_addr),
      .m_rec_data   (rec_data),
      .m_rec_epoch  (rec_epoch),
      .rec_queued   (rec_queued),
      .event_valid  (place_event_valid),
      .event_summary(place_event_summary),
      .event_epoch  (place_event_epoch),
      .event_status (place_event_status),
      .busy         (place_busy)
  );

  // Locate work to the cluster with the fewest walks outstanding
  wire [        CLUSTERS*LOC_W-1:0] cluster_work;
  wire [CLUSTERS*OUTSTANDING_W-1:0] outstanding;
  wire                              locate_busy;

  kn_ret_loc #(
      .CLUSTERS     (CLUSTERS),
      .WORK_W       (LOC_W),
      .COUNT_LO     (LOC_COUNT_LO),
      .SHARED_DEPTH (LOC_DEPTH),
      .CLUSTER_DEPTH(CLUSTER_LOC_DEPTH),
      .OUTSTANDING_W(OUTSTANDING_W)
  ) locate (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (work_valid),
      .s_work     (work),
      .queued     (work_queued),
      .walk_done  (walk_done),
      .m_valid    (m_loc_valid),
      .m_ready    (m_loc_ready),
      .m_work     (cluster_work),
      .outstanding(outstanding),
      .busy       (locate_busy)
  );

  genvar c;
  generate
    for (c = 0; c < CLUSTERS; c = c + 1) begin : g_work_out
      assign {
        m_loc_epoch[c*`KN_EPOCH_W+:`KN_EPOCH_W],
        m_loc_ring[c*RW+:RW],
        m_loc_read[c*`KN_READ_IDX_W+:`KN_READ_IDX_W],
        m_loc_k[c*`KN_ROW_W+:`KN_ROW_W],
        m_loc_s[c*`KN_ROW_W+:`KN_ROW_W],
        m_loc_count[c*`KN_LOC_COUNT_W+:`KN_LOC_COUNT_W],
        m_loc_capped[c],
        m_loc_len[c*`KN_LEN_W+:`KN_LEN_W],
        m_loc_slot[c*REC_W+:REC_W]
      } = cluster_work[c*LOC_W+:LOC_W];
    end
  endgenerate

  // Position records
  wire                           pos_valid;
  wire [             ADDR_W-1:0] pos_addr;
  wire [       `KN_RECORD_W-1:0] pos_data;
  wire [                 EW-1:0] pos_epoch;
  wire [$clog2(POS_DEPTH+1)-1:0] pos_queued;
  wire                           pos_event_valid;
  wire [                 EW-1:0] pos_event_epoch;
  wire                           pos_event_dropped;
  wire [       `KN_STATUS_W-1:0] pos_event_status;
  wire                           pos_busy;
  wire [$clog2(POS_DEPTH+1)-1:0] drops_queued;
  wire                           drop_stalled;

  kn_ret_pos #(
      .EPOCHS   (EPOCHS),
      .EW       (EW),
      .POS_DEPTH(POS_DEPTH)
  ) positions (
      .clk          (clk),
      .rst_n        (rst_n),
      .live         (live_reg),
      .area_valid   (ep2_valid_reg),
      .area_epoch   (ep2_epoch_reg),
      .area_base    (ep2_record_base),
      .epoch_drop   (epoch_drop),
      .s_pos_valid  (s_pos_valid),
      .s_pos_ready  (s_pos_ready),
      .s_pos_epoch  (s_pos_epoch),
      .s_pos_slot   (s_pos_slot),
      .s_pos_data   (s_pos_data),
      .m_pos_valid  (pos_valid),
      .m_pos_addr   (pos_addr),
      .m_pos_data   (pos_data),
      .m_pos_epoch  (pos_epoch),
      .pos_queued   (pos_queued),
      .drops_queued (drops_queued),
      .event_valid  (pos_event_valid),
      .event_epoch  (pos_event_epoch),
      .event_dropped(pos_event_dropped),
      .event_status (pos_event_status),
      .busy         (pos_busy)
  );

  wire ack1_first_write_error;
  wire [RW-1:0] place_event_ring;
  wire [RW-1:0] pos_event_ring;

  kn_ret_epoch #(
      .EPOCHS    (EPOCHS),
      .EW        (EW),
      .DROP_DEPTH(POS_DEPTH)
  ) epochs (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_fire     (alloc_fire),
      .alloc_epoch    (alloc_epoch),
      .alloc_ring     (s_alloc_ring),
      .retire_fire    (retire_fire),
      .retire_epoch   (retire_epoch),
      .setup_valid    (ep_fire),
      .setup_epoch    (ep_epoch),
      .start_valid    (ep4_valid_reg),
      .start_epoch    (ep4_epoch_reg),
      .start_empty    (ep4_reads_reg == {REMAIN_W{1'b0}}),
      .place_summary  (place_event_summary),
      .place_epoch    (place_event_epoch),
      .place_status   (place_event_status),
      .pos_valid      (pos_event_valid),
      .pos_epoch      (pos_event_epoch),
      .pos_dropped    (pos_event_dropped),
      .drops_queued   (drops_queued),
      .drop_stalled   (drop_stalled),
      .ack_data       (ack1_data),
      .ack_epoch      (ack1_epoch_reg),
      .ack_error      (ack1_error_reg),
      .count_valid    (count_valid),
      .count_epoch    (count_epoch),
      .count_reads    (count_reads),
      .count_records  (count_records),
      .ring_drop      (ring_drop),
      .epoch_ring     (epoch_ring),
      .epoch_drop     (epoch_drop),
      .allocated      (allocated),
      .settled        (settled),
      .ack_ring       (ack1_ring),
      .ack_first_error(ack1_first_write_error),
      .place_ring     (place_event_ring),
      .pos_ring       (pos_event_ring),
      .query_valid    (cpl_fire),
      .query_epoch    (issue_epoch),
      .query_error    (query_error),
      .query_ok       (query_ok)
  );

  // Write failures and error reports
  wire report_busy;

  kn_ret_report report (
      .clk            (clk),
      .rst_n          (rst_n),
      .ack_completion (ack1_completion),
      .ack_error      (ack1_error_reg),
      .ack_first_error(ack1_first_write_error),
      .ack_ring       (ack1_ring),
      .place_valid    (place_event_valid),
      .place_summary  (place_event_summary),
      .place_status   (place_event_status),
      .place_ring     (place_event_ring),
      .pos_valid      (pos_event_valid),
      .pos_status     (pos_event_status),
      .pos_ring       (pos_event_ring),
      .ring_clear     (ring_clear),
      .m_rerr_valid   (m_rerr_valid),
      .m_rerr_ring    (m_rerr_ring),
      .m_rerr_code    (m_rerr_code),
      .m_err_valid    (m_err_valid),
      .m_err_ring     (m_err_ring),
      .m_err_code     (m_err_code),
      .busy           (report_busy)
  );

  // Write port
  wire out_busy;

  kn_ret_out #(
      .EPOCH_W  (EW),
      .SUM_DEPTH(SUM_DEPTH),
      .REC_DEPTH(REC_DEPTH),
      .POS_DEPTH(POS_DEPTH),
      .CPL_DEPTH(CPL_DEPTH)
  ) out (
      .clk       (clk),
      .rst_n     (rst_n),
      .hold      (drop_stalled),
      .sum_valid (sum_valid),
      .sum_addr  (sum_addr),
      .sum_upper (sum_upper),
      .sum_entry (sum_entry),
      .sum_epoch (sum_epoch),
      .sum_count (sum_queued),
      .rec_valid (rec_valid),
      .rec_addr  (rec_addr),
      .rec_data  (rec_data),
      .rec_epoch (rec_epoch),
      .rec_count (rec_queued),
      .pos_valid (pos_valid),
      .pos_addr  (pos_addr),
      .pos_data  (pos_data),
      .pos_epoch (pos_epoch),
      .pos_count (pos_queued),
      .cpl_valid (cpl_valid),
      .cpl_addr  (cpl_addr),
      .cpl_data  (cpl_data),
      .cpl_epoch (cpl_epoch),
      .cpl_count (cpl_queued),
      .m_wr_valid(m_wr_valid),
      .m_wr_ready(m_wr_ready),
      .m_wr_addr (m_wr_addr),
      .m_wr_data (m_wr_data),
      .m_wr_strb (m_wr_strb),
      .m_wr_epoch(m_wr_epoch[EW-1:0]),
      .busy      (out_busy)
  );

  generate
    if (`KN_EPOCH_W > EW) begin : g_epoch_pad
      assign m_wr_epoch[`KN_EPOCH_W-1:EW] = {(`KN_EPOCH_W - EW) {1'b0}};
    end
  endgenerate

  // Busy. The parts register their own busy, so only the glue terms get a
  // register here and every term reaches the output one cycle late. The
  // glue takes the work taken in now as well.
  wire taken = alloc_fire || ep_fire || (|(s_sum_valid & s_sum_ready)) ||
      (|(s_rec_valid & s_rec_ready)) || (s_pos_valid && s_pos_ready);
  reg glue_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) glue_busy_reg <= 1'b0;
    else glue_busy_reg <= (|ring_open) || setup_busy || taken;
  end

  assign busy = place_busy || locate_busy || pos_busy || cpl_busy || out_busy || report_busy ||
      glue_busy_reg;

  // The setup ring repeats the allocation's; low result-size bits are zero.
  // Epoch ports are wider than the table when EPOCHS is small.
  wire unused_bits = |{s_ep_ring, ep1_res_size_reg[4:0], retire_ring, issued, cpl_fire,
      issue_ring, s_ep_epoch, s_ack_epoch, outstanding, allocated};

endmodule

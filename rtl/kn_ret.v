// Result writer: epoch table, result placement, write accounting, completions
//
// Every batch holds one epoch from before its descriptor fetch until its
// completion record is acknowledged. Summaries and records are placed in the
// batch's result area and counted per epoch as writes issued and acknowledged;
// an epoch is drained when all its reads have finished and all its writes are
// acknowledged. Each ring keeps its epochs in a linked list in allocation
// order. A ring writes one completion record at a time, in list order, and
// CPL_PROD advances at the head once that record's response is back, while
// the other rings write theirs in between.
`include "kn_defs.vh"

module kn_ret #(
    parameter CLUSTERS = 4,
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
    input  wire [                `KN_JOB_W-1:0] s_ep_job,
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
    // SMEM records from the clusters
    input  wire [                 CLUSTERS-1:0] s_rec_valid,
    output wire [                 CLUSTERS-1:0] s_rec_ready,
    input  wire [     CLUSTERS*`KN_EPOCH_W-1:0] s_rec_epoch,
    input  wire [    CLUSTERS*`KN_RECORD_W-1:0] s_rec_data,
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

  localparam RINGS = `KN_RINGS;
  localparam EW = (EPOCHS > 1) ? $clog2(EPOCHS) : 1;
  localparam OPEN_W = $clog2(EPOCHS + 1);
  localparam REMAIN_W = `KN_READ_CNT_W;
  localparam PEND_W = 16;
  localparam REC_W = 27;
  localparam ADDR_W = `KN_HOST_ADDR_W;
  localparam SUM_DEPTH = 8;
  localparam REC_DEPTH = 8;
  localparam CPL_DEPTH = 4;
  localparam SUM_RAM_W = ADDR_W + `KN_JOB_W;
  localparam CPL_RAM_W = `KN_TAG_W + `KN_RIDX_W + `KN_JOB_W + REMAIN_W;
  localparam SRC_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;
  localparam CL_W = (CLUSTERS > 1) ? $clog2(CLUSTERS) : 1;
  localparam [OPEN_W-1:0] EPOCH_COUNT = EPOCHS;

  // Ports enabled from the first cycle after reset
  reg live_reg;

  always @(posedge clk) begin
    if (!rst_n) live_reg <= 1'b0;
    else live_reg <= 1'b1;
  end

  // Epoch table in flops
  reg  [      EPOCHS-1:0] allocated_reg;
  reg  [      EPOCHS-1:0] setup_reg;
  reg  [      EPOCHS-1:0] issued_reg;
  reg  [      EPOCHS-1:0] acked_reg;
  reg  [      EPOCHS-1:0] cpl_error_reg;
  reg  [      EPOCHS-1:0] write_error_reg;
  reg  [      EPOCHS-1:0] drained_reg;
  reg  [  `KN_RING_W-1:0] ring_of_reg     [0:EPOCHS-1];
  reg  [`KN_STATUS_W-1:0] status_reg      [0:EPOCHS-1];
  reg  [    REMAIN_W-1:0] remaining_reg   [0:EPOCHS-1];
  reg  [    REMAIN_W-1:0] ok_reg          [0:EPOCHS-1];
  reg  [      PEND_W-1:0] pending_reg     [0:EPOCHS-1];
  reg  [       REC_W-1:0] records_reg     [0:EPOCHS-1];
  reg  [       REC_W-1:0] room_reg        [0:EPOCHS-1];
  reg  [          EW-1:0] next_reg        [0:EPOCHS-1];

  // Ring lists and completion state
  reg  [      OPEN_W-1:0] open_count_reg  [ 0:RINGS-1];
  reg  [      OPEN_W-1:0] unissued_reg    [ 0:RINGS-1];
  reg  [          EW-1:0] head_reg        [ 0:RINGS-1];
  reg  [          EW-1:0] tail_reg        [ 0:RINGS-1];
  reg  [          EW-1:0] issue_ptr_reg   [ 0:RINGS-1];
  reg  [  `KN_RIDX_W-1:0] prod_reg        [ 0:RINGS-1];
  reg  [  `KN_RIDX_W-1:0] slot_reg        [ 0:RINGS-1];
  reg  [  `KN_RIDX_W-1:0] claimed_reg     [ 0:RINGS-1];
  reg  [       RINGS-1:0] cpl_busy_reg;
  reg  [       RINGS-1:0] cpl_fault_reg;
  reg  [       RINGS-1:0] cpl_stopped_reg;
  reg  [       RINGS-1:0] credit_reg;
  reg  [       RINGS-1:0] irq_reg;

  // Drained: every read finished, every write acknowledged, no record issued
  wire [      EPOCHS-1:0] drained_now;

  genvar e;
  generate
    for (e = 0; e < EPOCHS; e = e + 1) begin : g_drained
      assign drained_now[e] = allocated_reg[e] && setup_reg[e] && !issued_reg[e] &&
          (remaining_reg[e] == {REMAIN_W{1'b0}}) && (pending_reg[e] == {PEND_W{1'b0}});
    end
  endgenerate

  // Allocation: never-used epochs first, then the free list
  reg  [OPEN_W-1:0] fresh_reg;
  wire              fresh_available = (fresh_reg != EPOCH_COUNT);
  wire              free_valid;
  wire [    EW-1:0] free_epoch;
  wire [    EW-1:0] alloc_epoch = fresh_available ? fresh_reg[EW-1:0] : free_epoch;
  reg  [ RINGS-1:0] alloc_last_reg;

  assign ring_credit   = credit_reg & ~alloc_last_reg;
  assign s_alloc_ready = live_reg && (fresh_available || free_valid) && ring_credit[s_alloc_ring];
  assign s_alloc_epoch = {{(`KN_EPOCH_W - EW) {1'b0}}, alloc_epoch};

  wire       alloc_fire = s_alloc_valid && s_alloc_ready;
  wire [3:0] alloc_ring = s_alloc_ring;

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg      <= {OPEN_W{1'b0}};
      alloc_last_reg <= {RINGS{1'b0}};
    end else begin
      if (alloc_fire && fresh_available) fresh_reg <= fresh_reg + 1'b1;
      alloc_last_reg <= alloc_fire ? ({{(RINGS - 1) {1'b0}}, 1'b1} << alloc_ring) : {RINGS{1'b0}};
    end
  end

  // Retire selection, declared here because the free list takes its epoch
  wire                        retire_fire;
  wire [                 3:0] retire_ring;
  wire [              EW-1:0] retire_epoch;
  wire                        retire_with_record;

  // The free list holds every epoch at most once, so it never fills
  wire                        free_list_ready;
  wire [$clog2(EPOCHS+1)-1:0] free_list_count;

  kn_fifo #(
      .WIDTH(EW),
      .DEPTH(EPOCHS)
  ) free_list (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(retire_fire),
      .s_ready(free_list_ready),
      .s_data (retire_epoch),
      .m_valid(free_valid),
      .m_ready(alloc_fire && !fresh_available),
      .m_data (free_epoch),
      .count  (free_list_count)
  );

  // Setup: table fields now, record base and room two cycles later
  wire [      EW-1:0] ep_epoch = s_ep_epoch[EW-1:0];
  wire                ep_fault = (s_ep_status != `KN_ST_OK);
  wire                ep_fire = s_ep_valid && s_ep_ready;
  reg                 ep1_valid_reg;
  reg  [      EW-1:0] ep1_epoch_reg;
  reg  [  ADDR_W-1:0] ep1_res_addr_reg;
  reg  [REMAIN_W-1:0] ep1_count_reg;
  reg  [        31:0] ep1_res_size_reg;
  reg                 ep1_fault_reg;
  reg                 ep2_valid_reg;
  reg  [      EW-1:0] ep2_epoch_reg;
  reg  [        31:0] ep2_high_reg;
  reg  [        32:0] ep2_low_reg;
  reg  [   REC_W-1:0] ep2_room_reg;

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
    end else begin
      ep1_valid_reg <= ep_fire;
      ep2_valid_reg <= ep1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (ep_fire) begin
      ep1_epoch_reg    <= ep_epoch;
      ep1_res_addr_reg <= s_ep_res_addr;
      ep1_count_reg    <= s_ep_count;
      ep1_res_size_reg <= s_ep_res_size;
      ep1_fault_reg    <= ep_fault;
    end
    if (ep1_valid_reg) begin
      ep2_epoch_reg <= ep1_epoch_reg;
      ep2_high_reg  <= ep1_res_addr_reg[63:32];
      ep2_low_reg   <= ep1_low;
      ep2_room_reg  <= ep1_room;
    end
  end

  wire [ADDR_W-1:0] ep2_record_base = {ep2_high_reg + {31'd0, ep2_low_reg[32]}, ep2_low_reg[31:0]};
  wire setup_busy = ep_fire || ep1_valid_reg || ep2_valid_reg;

  // Table RAMs
  wire [SUM_RAM_W-1:0] sum_ram_rdata;
  wire [ADDR_W-1:0] rec_ram_rdata;
  wire [CPL_RAM_W-1:0] cpl_ram_rdata;
  wire [REMAIN_W-1:0] ep_reads = ep_fault ? {REMAIN_W{1'b0}} : s_ep_count;

  wire sum_fire;
  wire [EW-1:0] sum_fire_epoch;
  wire rec1_read;
  wire [EW-1:0] rec1_read_epoch;
  wire cpl_fire;
  wire [EW-1:0] cpl_fire_epoch;

  kn_ram_1r1w #(
      .WIDTH(SUM_RAM_W),
      .DEPTH(EPOCHS)
  ) sum_ram (
      .clk  (clk),
      .wen  (ep_fire),
      .waddr(ep_epoch),
      .wdata({s_ep_job, s_ep_res_addr}),
      .ren  (sum_fire),
      .raddr(sum_fire_epoch),
      .rdata(sum_ram_rdata)
  );

  kn_ram_1r1w #(
      .WIDTH(ADDR_W),
      .DEPTH(EPOCHS)
  ) rec_ram (
      .clk  (clk),
      .wen  (ep2_valid_reg),
      .waddr(ep2_epoch_reg),
      .wdata(ep2_record_base),
      .ren  (rec1_read),
      .raddr(rec1_read_epoch),
      .rdata(rec_ram_rdata)
  );

  kn_ram_1r1w #(
      .WIDTH(CPL_RAM_W),
      .DEPTH(EPOCHS)
  ) cpl_ram (
      .clk  (clk),
      .wen  (ep_fire),
      .waddr(ep_epoch),
      .wdata({ep_reads, s_ep_job, s_ep_seq, s_ep_tag}),
      .ren  (cpl_fire),
      .raddr(cpl_fire_epoch),
      .rdata(cpl_ram_rdata)
  );

  // Output queues and their free space
  wire [$clog2(SUM_DEPTH+1)-1:0] sum_queued;
  wire [$clog2(REC_DEPTH+1)-1:0] rec_queued;
  wire [$clog2(CPL_DEPTH+1)-1:0] cpl_queued;

  // Summary stage 0: pick a source
  reg sum1_valid_reg;
  reg sum2_valid_reg;
  wire sum_space = ({1'b0, sum_queued} + sum1_valid_reg + sum2_valid_reg) < SUM_DEPTH;
  wire [SOURCES-1:0] sum_request = s_sum_valid & {SOURCES{sum_space && live_reg}};
  wire [SOURCES-1:0] sum_grant;
  wire [SRC_W-1:0] sum_index;

  kn_rr_arb #(
      .N(SOURCES)
  ) sum_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (sum_request),
      .grant      (sum_grant),
      .grant_index(sum_index),
      .advance    (|sum_request)
  );

  assign s_sum_ready = sum_grant;
  assign sum_fire = |sum_request;
  // One-hot select, so that no index can pass the last source
  reg [`KN_EPOCH_W-1:0] sum_pick_epoch;
  reg [`KN_READ_IDX_W-1:0] sum_pick_read;
  reg [`KN_STATUS_W-1:0] sum_pick_status;
  reg [`KN_FLAG_W-1:0] sum_pick_flags;
  reg [`KN_SUM_PAYLOAD_W-1:0] sum_pick_payload;
  integer source;

  always @* begin
    sum_pick_epoch   = {`KN_EPOCH_W{1'b0}};
    sum_pick_read    = {`KN_READ_IDX_W{1'b0}};
    sum_pick_status  = {`KN_STATUS_W{1'b0}};
    sum_pick_flags   = {`KN_FLAG_W{1'b0}};
    sum_pick_payload = {`KN_SUM_PAYLOAD_W{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (sum_grant[source]) begin
        sum_pick_epoch = sum_pick_epoch | s_sum_epoch[source*`KN_EPOCH_W+:`KN_EPOCH_W];
        sum_pick_read = sum_pick_read | s_sum_read[source*`KN_READ_IDX_W+:`KN_READ_IDX_W];
        sum_pick_status = sum_pick_status | s_sum_status[source*`KN_STATUS_W+:`KN_STATUS_W];
        sum_pick_flags = sum_pick_flags | s_sum_flags[source*`KN_FLAG_W+:`KN_FLAG_W];
        sum_pick_payload = sum_pick_payload |
            s_sum_payload[source*`KN_SUM_PAYLOAD_W+:`KN_SUM_PAYLOAD_W];
      end
    end
  end

  assign sum_fire_epoch = sum_pick_epoch[EW-1:0];

  reg [EW-1:0] sum1_epoch_reg;
  reg [`KN_READ_IDX_W-1:0] sum1_read_reg;
  reg [`KN_STATUS_W-1:0] sum1_status_reg;
  reg [`KN_FLAG_W-1:0] sum1_flags_reg;
  reg [`KN_SUM_PAYLOAD_W-1:0] sum1_payload_reg;

  always @(posedge clk) begin
    if (!rst_n) sum1_valid_reg <= 1'b0;
    else sum1_valid_reg <= sum_fire;
  end

  always @(posedge clk) begin
    if (sum_fire) begin
      sum1_epoch_reg   <= sum_fire_epoch;
      sum1_read_reg    <= sum_pick_read;
      sum1_status_reg  <= sum_pick_status;
      sum1_flags_reg   <= sum_pick_flags;
      sum1_payload_reg <= sum_pick_payload;
    end
  end

  // Summary stage 1: place the entry; the epoch counts are updated here
  wire [ADDR_W-1:0] sum1_res_addr = sum_ram_rdata[ADDR_W-1:0];
  wire [`KN_JOB_W-1:0] sum1_job = sum_ram_rdata[ADDR_W+:`KN_JOB_W];
  wire [32:0] sum1_low = {1'b0, sum1_res_addr[31:0]} + {17'd0, sum1_read_reg, 4'd0};
  wire [`KN_SUMMARY_W-1:0] sum1_entry = (sum1_job == `KN_JOB_COUNT) ?
      {sum1_status_reg, sum1_payload_reg} :
      {sum1_status_reg, sum1_flags_reg, sum1_payload_reg[`KN_SUM_PAYLOAD_W-9:0]};

  reg [EW-1:0] sum2_epoch_reg;
  reg [31:0] sum2_high_reg;
  reg [32:0] sum2_low_reg;
  reg [`KN_SUMMARY_W-1:0] sum2_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) sum2_valid_reg <= 1'b0;
    else sum2_valid_reg <= sum1_valid_reg;
  end

  always @(posedge clk) begin
    if (sum1_valid_reg) begin
      sum2_epoch_reg <= sum1_epoch_reg;
      sum2_high_reg  <= sum1_res_addr[63:32];
      sum2_low_reg   <= sum1_low;
      sum2_entry_reg <= sum1_entry;
    end
  end

  // Summary stage 2: upper address half
  wire [ADDR_W-1:0] sum2_addr = {
    sum2_high_reg + {31'd0, sum2_low_reg[32]}, sum2_low_reg[31:5], 5'd0
  };

  // Record stage 0: pick a cluster; held off while an epoch is being set up
  reg rec1_valid_reg;
  reg rec2_valid_reg;
  reg rec3_valid_reg;
  wire rec_space = ({1'b0, rec_queued} + rec1_valid_reg + rec2_valid_reg + rec3_valid_reg) <
      REC_DEPTH;
  wire [CLUSTERS-1:0] rec_request = s_rec_valid & {CLUSTERS{rec_space && live_reg && !setup_busy}};
  wire [CLUSTERS-1:0] rec_grant;
  wire [CL_W-1:0] rec_index;

  kn_rr_arb #(
      .N(CLUSTERS)
  ) rec_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rec_request),
      .grant      (rec_grant),
      .grant_index(rec_index),
      .advance    (|rec_request)
  );

  assign s_rec_ready = rec_grant;
  wire rec_fire = |rec_request;

  reg [EW-1:0] rec1_epoch_reg;
  reg [`KN_RECORD_W-1:0] rec1_data_reg;

  always @(posedge clk) begin
    if (!rst_n) rec1_valid_reg <= 1'b0;
    else rec1_valid_reg <= rec_fire;
  end

  always @(posedge clk) begin
    if (rec_fire) begin
      rec1_epoch_reg <= s_rec_epoch[rec_index*`KN_EPOCH_W+:EW];
      rec1_data_reg  <= s_rec_data[rec_index*`KN_RECORD_W+:`KN_RECORD_W];
    end
  end

  // Record stage 1: claim a slot, or drop the record after a write error,
  // an abort or once the area is full
  wire [REC_W-1:0] rec1_index = records_reg[rec1_epoch_reg];
  wire rec1_drop = write_error_reg[rec1_epoch_reg] || ring_drop[ring_of_reg[rec1_epoch_reg]] ||
      (room_reg[rec1_epoch_reg] == {REC_W{1'b0}});
  wire rec1_keep = rec1_valid_reg && !rec1_drop;

  assign rec1_read = rec1_valid_reg;
  assign rec1_read_epoch = rec1_epoch_reg;

  reg [EW-1:0] rec2_epoch_reg;
  reg [REC_W-1:0] rec2_index_reg;
  reg [`KN_RECORD_W-1:0] rec2_data_reg;

  always @(posedge clk) begin
    if (!rst_n) rec2_valid_reg <= 1'b0;
    else rec2_valid_reg <= rec1_keep;
  end

  always @(posedge clk) begin
    if (rec1_keep) begin
      rec2_epoch_reg <= rec1_epoch_reg;
      rec2_index_reg <= rec1_index;
      rec2_data_reg  <= rec1_data_reg;
    end
  end

  // Record stage 2: slot address, lower half
  wire [32:0] rec2_low = {1'b0, rec_ram_rdata[31:0]} + {1'b0, rec2_index_reg, 5'd0};
  reg [EW-1:0] rec3_epoch_reg;
  reg [31:0] rec3_high_reg;
  reg [32:0] rec3_low_reg;
  reg [`KN_RECORD_W-1:0] rec3_data_reg;

  always @(posedge clk) begin
    if (!rst_n) rec3_valid_reg <= 1'b0;
    else rec3_valid_reg <= rec2_valid_reg;
  end

  always @(posedge clk) begin
    if (rec2_valid_reg) begin
      rec3_epoch_reg <= rec2_epoch_reg;
      rec3_high_reg  <= rec_ram_rdata[63:32];
      rec3_low_reg   <= rec2_low;
      rec3_data_reg  <= rec2_data_reg;
    end
  end

  wire [ADDR_W-1:0] rec3_addr = {rec3_high_reg + {31'd0, rec3_low_reg[32]}, rec3_low_reg[31:0]};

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

  wire ack1_completion = ack1_valid_reg && issued_reg[ack1_epoch_reg];
  wire ack1_data = ack1_valid_reg && !issued_reg[ack1_epoch_reg];
  wire [3:0] ack1_ring = ring_of_reg[ack1_epoch_reg];
  wire ack1_first_write_error = ack1_data && ack1_error_reg && !write_error_reg[ack1_epoch_reg];

  reg err_valid_reg;
  reg [3:0] err_ring_reg;
  reg [`KN_STATUS_W-1:0] err_code_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= (ack1_completion && ack1_error_reg) || ack1_first_write_error;
    end
  end

  always @(posedge clk) begin
    err_ring_reg <= ack1_ring;
    err_code_reg <= ack1_completion ? `KN_ST_RING_FAULT : `KN_ST_WRITE_ERROR;
  end

  // Reads that ended on a DRAM or format error, as their summaries pass
  reg rerr_valid_reg;
  reg [3:0] rerr_ring_reg;
  reg [`KN_STATUS_W-1:0] rerr_code_reg;
  wire sum1_read_error = (sum1_status_reg == `KN_ST_MEM_ERROR) ||
      (sum1_status_reg == `KN_ST_FORMAT_ERROR);

  always @(posedge clk) begin
    if (!rst_n) rerr_valid_reg <= 1'b0;
    else rerr_valid_reg <= sum1_valid_reg && sum1_read_error;
  end

  always @(posedge clk) begin
    rerr_ring_reg <= ring_of_reg[sum1_epoch_reg];
    rerr_code_reg <= sum1_status_reg;
  end

  assign m_rerr_valid = rerr_valid_reg;
  assign m_rerr_ring  = rerr_ring_reg;
  assign m_rerr_code  = rerr_code_reg;

  assign m_err_valid  = err_valid_reg;
  assign m_err_ring   = err_ring_reg;
  assign m_err_code   = err_code_reg;

  // Completion issue: the next drained epoch of a ring, one ring a cycle.
  // A ring issues its next record only after the response to the previous
  // one, because a failed record must not be followed by another. This also
  // covers the cycle in which the issue pointer moves on.
  reg cpl1_valid_reg;
  reg cpl2_valid_reg;
  wire cpl_space = ({1'b0, cpl_queued} + cpl1_valid_reg + cpl2_valid_reg) < CPL_DEPTH;
  reg [RINGS-1:0] issue_request;

  integer ring;
  always @* begin
    for (ring = 0; ring < RINGS; ring = ring + 1) begin
      issue_request[ring] = (unissued_reg[ring] != {OPEN_W{1'b0}}) && !cpl_busy_reg[ring] &&
          !cpl_fault_reg[ring] && drained_reg[issue_ptr_reg[ring]] && cpl_space;
    end
  end

  wire [RINGS-1:0] issue_grant;
  wire [3:0] issue_ring;

  kn_rr_arb #(
      .N(RINGS)
  ) issue_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (issue_request),
      .grant      (issue_grant),
      .grant_index(issue_ring),
      .advance    (|issue_request)
  );

  assign cpl_fire = |issue_request;
  assign cpl_fire_epoch = issue_ptr_reg[issue_ring];

  reg [3:0] cpl1_ring_reg;
  reg [EW-1:0] cpl1_epoch_reg;
  reg [`KN_RIDX_W-1:0] cpl1_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) cpl1_valid_reg <= 1'b0;
    else cpl1_valid_reg <= cpl_fire;
  end

  always @(posedge clk) begin
    if (cpl_fire) begin
      cpl1_ring_reg  <= issue_ring;
      cpl1_epoch_reg <= cpl_fire_epoch;
      cpl1_slot_reg  <= slot_reg[issue_ring];
    end
  end

  // Completion stage 1: build the record
  wire [`KN_TAG_W-1:0] cpl1_tag = cpl_ram_rdata[`KN_TAG_W-1:0];
  wire [`KN_RIDX_W-1:0] cpl1_seq = cpl_ram_rdata[`KN_TAG_W+:`KN_RIDX_W];
  wire [`KN_JOB_W-1:0] cpl1_job = cpl_ram_rdata[`KN_TAG_W+`KN_RIDX_W+:`KN_JOB_W];
  wire [REMAIN_W-1:0] cpl1_reads = cpl_ram_rdata[CPL_RAM_W-1-:REMAIN_W];
  wire [`KN_STATUS_W-1:0] cpl1_table_status = status_reg[cpl1_epoch_reg];
  wire [`KN_STATUS_W-1:0] cpl1_status = (cpl1_table_status != `KN_ST_OK) ? cpl1_table_status :
      ring_drop[cpl1_ring_reg] ? `KN_ST_ABORTED : `KN_ST_OK;
  wire [REMAIN_W-1:0] cpl1_ok = ok_reg[cpl1_epoch_reg];
  wire [REMAIN_W-1:0] cpl1_other = cpl1_reads - cpl1_ok;
  wire [REC_W-1:0] cpl1_records = records_reg[cpl1_epoch_reg];
  wire [159:0] cpl1_data = {
    {(16 - REMAIN_W) {1'b0}},
    cpl1_other,
    {(16 - REMAIN_W) {1'b0}},
    cpl1_ok,
    {(32 - REC_W) {1'b0}},
    cpl1_records,
    {(8 - `KN_JOB_W) {1'b0}},
    cpl1_job,
    cpl1_status,
    cpl1_seq,
    cpl1_tag
  };

  wire [`KN_SIZE_LOG2_W-1:0] cpl1_size = cpl_size_log2[cpl1_ring_reg*`KN_SIZE_LOG2_W+:`KN_SIZE_LOG2_W];
  wire [`KN_RIDX_W-1:0] cpl1_mask = ({{(`KN_RIDX_W - 1) {1'b0}}, 1'b1} << cpl1_size) - 1'b1;
  wire [`KN_RIDX_W-1:0] cpl1_index = cpl1_slot_reg & cpl1_mask;
  wire [ADDR_W-1:0] cpl1_base = cpl_base[cpl1_ring_reg*ADDR_W+:ADDR_W];
  wire [32:0] cpl1_low = {1'b0, cpl1_base[31:0]} + {12'd0, cpl1_index, 5'd0};

  reg [EW-1:0] cpl2_epoch_reg;
  reg [31:0] cpl2_high_reg;
  reg [32:0] cpl2_low_reg;
  reg [159:0] cpl2_data_reg;

  always @(posedge clk) begin
    if (!rst_n) cpl2_valid_reg <= 1'b0;
    else cpl2_valid_reg <= cpl1_valid_reg;
  end

  always @(posedge clk) begin
    if (cpl1_valid_reg) begin
      cpl2_epoch_reg <= cpl1_epoch_reg;
      cpl2_high_reg  <= cpl1_base[63:32];
      cpl2_low_reg   <= cpl1_low;
      cpl2_data_reg  <= cpl1_data;
    end
  end

  wire [ADDR_W-1:0] cpl2_addr = {cpl2_high_reg + {31'd0, cpl2_low_reg[32]}, cpl2_low_reg[31:0]};

  // Retire at the head of each ring. An acknowledged record advances
  // CPL_PROD until one fails; from then on no record is issued and the
  // ring's epochs are freed without one once drained.
  reg  [ RINGS-1:0] retire_record;
  reg  [ RINGS-1:0] retire_failed;
  reg  [ RINGS-1:0] retire_quiet;
  reg  [ RINGS-1:0] retire_request;

  always @* begin
    for (ring = 0; ring < RINGS; ring = ring + 1) begin
      retire_record[ring] = (open_count_reg[ring] != {OPEN_W{1'b0}}) &&
          acked_reg[head_reg[ring]] && !cpl_error_reg[head_reg[ring]] && !cpl_stopped_reg[ring];
      retire_failed[ring] = (open_count_reg[ring] != {OPEN_W{1'b0}}) &&
          acked_reg[head_reg[ring]] && cpl_error_reg[head_reg[ring]];
      retire_quiet[ring] = (open_count_reg[ring] != {OPEN_W{1'b0}}) && cpl_stopped_reg[ring] &&
          drained_now[head_reg[ring]];
      retire_request[ring] = retire_record[ring] || retire_failed[ring] || retire_quiet[ring];
    end
  end

  wire [RINGS-1:0] retire_grant;

  kn_rr_arb #(
      .N(RINGS)
  ) retire_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (retire_request),
      .grant      (retire_grant),
      .grant_index(retire_ring),
      .advance    (|retire_request)
  );

  assign retire_fire = |retire_request;
  assign retire_epoch = head_reg[retire_ring];
  assign retire_with_record = retire_record[retire_ring];

  // One-hot decodes of every table access
  localparam [RINGS-1:0] RING_ONE = {{(RINGS - 1) {1'b0}}, 1'b1};
  localparam [EPOCHS-1:0] EPOCH_ONE = {{(EPOCHS - 1) {1'b0}}, 1'b1};
  wire [RINGS-1:0] alloc_ring_hot = alloc_fire ? (RING_ONE << alloc_ring) : {RINGS{1'b0}};
  wire [RINGS-1:0] retire_ring_hot = retire_fire ? (RING_ONE << retire_ring) : {RINGS{1'b0}};
  wire [RINGS-1:0] issue_ring_hot = issue_grant;
  wire [RINGS-1:0] cpl1_ring_hot = cpl1_valid_reg ? (RING_ONE << cpl1_ring_reg) : {RINGS{1'b0}};
  wire [RINGS-1:0] cpl_ack_ring_hot = ack1_completion ? (RING_ONE << ack1_ring) : {RINGS{1'b0}};
  wire [RINGS-1:0] cpl_fault_hot = ack1_error_reg ? cpl_ack_ring_hot : {RINGS{1'b0}};
  wire [EPOCHS-1:0] alloc_hot = alloc_fire ? (EPOCH_ONE << alloc_epoch) : {EPOCHS{1'b0}};
  wire [EPOCHS-1:0] link_hot = (alloc_fire && (open_count_reg[alloc_ring] != {OPEN_W{1'b0}})) ?
      (EPOCH_ONE << tail_reg[alloc_ring]) : {EPOCHS{1'b0}};
  wire [EPOCHS-1:0] retire_hot = retire_fire ? (EPOCH_ONE << retire_epoch) : {EPOCHS{1'b0}};
  wire [EPOCHS-1:0] setup_hot = ep_fire ? (EPOCH_ONE << ep_epoch) : {EPOCHS{1'b0}};
  wire [EPOCHS-1:0] room_hot = ep2_valid_reg ? (EPOCH_ONE << ep2_epoch_reg) : {EPOCHS{1'b0}};
  wire [EPOCHS-1:0] sum_hot = sum1_valid_reg ? (EPOCH_ONE << sum1_epoch_reg) : {EPOCHS{1'b0}};
  wire [EPOCHS-1:0] rec_hot = rec1_keep ? (EPOCH_ONE << rec1_epoch_reg) : {EPOCHS{1'b0}};
  wire [EPOCHS-1:0] data_ack_hot = ack1_data ? (EPOCH_ONE << ack1_epoch_reg) : {EPOCHS{1'b0}};
  wire [EPOCHS-1:0] cpl_ack_hot = ack1_completion ? (EPOCH_ONE << ack1_epoch_reg) : {EPOCHS{1'b0}};
  wire [EPOCHS-1:0] issue_hot = cpl_fire ? (EPOCH_ONE << cpl_fire_epoch) : {EPOCHS{1'b0}};

  // Ring lists, indices and credit

  always @(posedge clk) begin
    if (!rst_n) begin
      for (ring = 0; ring < RINGS; ring = ring + 1) begin
        open_count_reg[ring] <= {OPEN_W{1'b0}};
        unissued_reg[ring]   <= {OPEN_W{1'b0}};
        head_reg[ring]       <= {EW{1'b0}};
        tail_reg[ring]       <= {EW{1'b0}};
        issue_ptr_reg[ring]  <= {EW{1'b0}};
        prod_reg[ring]       <= {`KN_RIDX_W{1'b0}};
        slot_reg[ring]       <= {`KN_RIDX_W{1'b0}};
        claimed_reg[ring]    <= {`KN_RIDX_W{1'b0}};
      end
      cpl_busy_reg    <= {RINGS{1'b0}};
      cpl_fault_reg   <= {RINGS{1'b0}};
      cpl_stopped_reg <= {RINGS{1'b0}};
      credit_reg      <= {RINGS{1'b0}};
      irq_reg         <= {RINGS{1'b0}};
    end else begin
      for (ring = 0; ring < RINGS; ring = ring + 1) begin
        // Open epochs and the list
        open_count_reg[ring] <= open_count_reg[ring] +
            {{(OPEN_W - 1) {1'b0}}, alloc_ring_hot[ring]} -
            {{(OPEN_W - 1) {1'b0}}, retire_ring_hot[ring]};
        unissued_reg[ring] <= unissued_reg[ring] +
            {{(OPEN_W - 1) {1'b0}}, alloc_ring_hot[ring]} -
            {{(OPEN_W - 1) {1'b0}}, issue_ring_hot[ring]} -
            {{(OPEN_W - 1) {1'b0}}, retire_ring_hot[ring] && !issued_reg[retire_epoch]};

        if (alloc_ring_hot[ring]) begin
          tail_reg[ring] <= alloc_epoch;
          if (open_count_reg[ring] == {OPEN_W{1'b0}}) head_reg[ring] <= alloc_epoch;
          if (unissued_reg[ring] == {OPEN_W{1'b0}}) issue_ptr_reg[ring] <= alloc_epoch;
        end

        if (retire_ring_hot[ring]) begin
          if ((open_count_reg[ring] == {{(OPEN_W - 1) {1'b0}}, 1'b1}) && alloc_ring_hot[ring])
            head_reg[ring] <= alloc_epoch;
          else head_reg[ring] <= next_reg[head_reg[ring]];
        end

        // Record in flight and issue pointer
        if (issue_ring_hot[ring]) cpl_busy_reg[ring] <= 1'b1;
        else if (cpl_ack_ring_hot[ring]) cpl_busy_reg[ring] <= 1'b0;
        if (cpl1_ring_hot[ring] && (unissued_reg[ring] != {OPEN_W{1'b0}}))
          issue_ptr_reg[ring] <= next_reg[cpl1_epoch_reg];
        if (issue_ring_hot[ring]) slot_reg[ring] <= slot_reg[ring] + 1'b1;

        // CPL_PROD and the slots claimed by open epochs
        irq_reg[ring] <= retire_ring_hot[ring] && retire_with_record;
        if (retire_ring_hot[ring] && retire_with_record) prod_reg[ring] <= prod_reg[ring] + 1'b1;
        claimed_reg[ring] <= claimed_reg[ring] +
            {{(`KN_RIDX_W - 1) {1'b0}}, alloc_ring_hot[ring]} -
            {{(`KN_RIDX_W - 1) {1'b0}}, retire_ring_hot[ring] && !retire_with_record};

        // Completion write failures
        if (cpl_fault_hot[ring]) cpl_fault_reg[ring] <= 1'b1;
        if (retire_ring_hot[ring] && retire_failed[ring]) cpl_stopped_reg[ring] <= 1'b1;

        if (ring_clear[ring]) begin
          prod_reg[ring]        <= {`KN_RIDX_W{1'b0}};
          slot_reg[ring]        <= {`KN_RIDX_W{1'b0}};
          claimed_reg[ring]     <= {`KN_RIDX_W{1'b0}};
          cpl_fault_reg[ring]   <= 1'b0;
          cpl_stopped_reg[ring] <= 1'b0;
        end

        // Credit: open epochs plus unread completions below the ring size
        credit_reg[ring] <= ({1'b0, claimed_reg[ring] - cpl_cons[ring*`KN_RIDX_W+:`KN_RIDX_W]} <
            ({{`KN_RIDX_W{1'b0}}, 1'b1} << cpl_size_log2[ring*`KN_SIZE_LOG2_W+:`KN_SIZE_LOG2_W]))
            && !ring_clear[ring];
      end
    end
  end

  // Epoch table updates
  integer epoch;
  always @(posedge clk) begin
    if (!rst_n) begin
      allocated_reg   <= {EPOCHS{1'b0}};
      setup_reg       <= {EPOCHS{1'b0}};
      issued_reg      <= {EPOCHS{1'b0}};
      acked_reg       <= {EPOCHS{1'b0}};
      cpl_error_reg   <= {EPOCHS{1'b0}};
      write_error_reg <= {EPOCHS{1'b0}};
      drained_reg     <= {EPOCHS{1'b0}};
      for (epoch = 0; epoch < EPOCHS; epoch = epoch + 1) begin
        remaining_reg[epoch] <= {REMAIN_W{1'b0}};
        pending_reg[epoch]   <= {PEND_W{1'b0}};
        ok_reg[epoch]        <= {REMAIN_W{1'b0}};
        records_reg[epoch]   <= {REC_W{1'b0}};
        room_reg[epoch]      <= {REC_W{1'b0}};
        status_reg[epoch]    <= `KN_ST_OK;
        ring_of_reg[epoch]   <= 4'd0;
        next_reg[epoch]      <= {EW{1'b0}};
      end
    end else begin
      drained_reg <= drained_now;
      for (epoch = 0; epoch < EPOCHS; epoch = epoch + 1) begin
        // Allocation and the list link from the ring's tail
        if (alloc_hot[epoch]) begin
          allocated_reg[epoch]   <= 1'b1;
          setup_reg[epoch]       <= 1'b0;
          issued_reg[epoch]      <= 1'b0;
          acked_reg[epoch]       <= 1'b0;
          cpl_error_reg[epoch]   <= 1'b0;
          write_error_reg[epoch] <= 1'b0;
          ring_of_reg[epoch]     <= alloc_ring;
          records_reg[epoch]     <= {REC_W{1'b0}};
          room_reg[epoch]        <= {REC_W{1'b0}};
          pending_reg[epoch]     <= {PEND_W{1'b0}};
        end
        if (link_hot[epoch]) next_reg[epoch] <= alloc_epoch;
        if (retire_hot[epoch]) allocated_reg[epoch] <= 1'b0;

        // Setup
        if (setup_hot[epoch]) begin
          setup_reg[epoch]     <= 1'b1;
          status_reg[epoch]    <= s_ep_status;
          remaining_reg[epoch] <= ep_reads;
          ok_reg[epoch]        <= {REMAIN_W{1'b0}};
        end else if (sum_hot[epoch]) begin
          remaining_reg[epoch] <= remaining_reg[epoch] - 1'b1;
          if (sum1_status_reg == `KN_ST_OK) ok_reg[epoch] <= ok_reg[epoch] + 1'b1;
        end
        if (room_hot[epoch]) room_reg[epoch] <= ep2_room_reg;

        // Writes issued and acknowledged
        if (!(alloc_hot[epoch])) begin
          pending_reg[epoch] <= pending_reg[epoch] +
              {{(PEND_W - 1) {1'b0}}, sum_hot[epoch]} +
              {{(PEND_W - 1) {1'b0}}, rec_hot[epoch]} -
              {{(PEND_W - 1) {1'b0}}, data_ack_hot[epoch]};
        end
        if (rec_hot[epoch]) begin
          records_reg[epoch] <= records_reg[epoch] + 1'b1;
          room_reg[epoch]    <= room_reg[epoch] - 1'b1;
        end
        if (data_ack_hot[epoch] && ack1_error_reg) begin
          write_error_reg[epoch] <= 1'b1;
          if (status_reg[epoch] == `KN_ST_OK) status_reg[epoch] <= `KN_ST_WRITE_ERROR;
        end

        // Completion record
        if (issue_hot[epoch]) issued_reg[epoch] <= 1'b1;
        if (cpl_ack_hot[epoch]) begin
          acked_reg[epoch]     <= 1'b1;
          cpl_error_reg[epoch] <= ack1_error_reg;
        end
      end
    end
  end

  // Write port
  wire out_busy;

  kn_ret_out #(
      .EPOCH_W  (EW),
      .SUM_DEPTH(SUM_DEPTH),
      .REC_DEPTH(REC_DEPTH),
      .CPL_DEPTH(CPL_DEPTH)
  ) out (
      .clk       (clk),
      .rst_n     (rst_n),
      .sum_valid (sum2_valid_reg),
      .sum_addr  (sum2_addr),
      .sum_upper (sum2_low_reg[4]),
      .sum_entry (sum2_entry_reg),
      .sum_epoch (sum2_epoch_reg),
      .sum_count (sum_queued),
      .rec_valid (rec3_valid_reg),
      .rec_addr  (rec3_addr),
      .rec_data  (rec3_data_reg),
      .rec_epoch (rec3_epoch_reg),
      .rec_count (rec_queued),
      .cpl_valid (cpl2_valid_reg),
      .cpl_addr  (cpl2_addr),
      .cpl_data  (cpl2_data_reg),
      .cpl_epoch (cpl2_epoch_reg),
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

  // Ring outputs
  reg [RINGS-1:0] open_any;
  always @* begin
    for (ring = 0; ring < RINGS; ring = ring + 1)
    open_any[ring] = (open_count_reg[ring] != {OPEN_W{1'b0}});
  end

  assign ring_open = open_any;
  assign irq_cpl_event = irq_reg;
  assign busy = (|open_any) || sum1_valid_reg || sum2_valid_reg || rec1_valid_reg ||
      rec2_valid_reg || rec3_valid_reg || cpl1_valid_reg || cpl2_valid_reg || out_busy;

  genvar q;
  generate
    for (q = 0; q < RINGS; q = q + 1) begin : g_prod_out
      assign cpl_prod[q*`KN_RIDX_W+:`KN_RIDX_W] = prod_reg[q];
    end
  endgenerate

  // Setup fields the table does not keep
  // The setup ring repeats the allocation's; low address bits are constant
  wire unused_bits = |{free_list_ready, free_list_count, s_ep_ring, retire_grant, ep1_res_size_reg[4:0], sum2_low_reg[3:0], sum_index, sum_pick_epoch};

endmodule

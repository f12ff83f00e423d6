// Result writer placement: summaries and records into the batch's result area
//
// Records and summaries share one three-stage pipeline, one item a cycle. A
// record reserves its slot and the slots of its positions in the record
// stream, and a table per context of every cluster counts what the read got
// (SMEM records written, positions reserved, a failed reservation); the
// read's summary takes those counts and clears the entry. Each written
// locate record also becomes a locate work item for the cluster that sent it.
`include "kn_defs.vh"

module kn_ret_place #(
    parameter CLUSTERS  = 4,
    parameter CONTEXTS  = 512,
    parameter EPOCHS    = 128,
    parameter EW        = 7,
    parameter SOURCES   = CLUSTERS + 1,
    parameter SUM_DEPTH = 8,
    parameter REC_DEPTH = 8,
    parameter LOC_DEPTH = 4
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 open,
    // epoch setup and allocation
    input  wire                                 area_valid,
    input  wire [                       EW-1:0] area_epoch,
    input  wire [                `KN_JOB_W-1:0] area_job,
    input  wire [          `KN_HOST_ADDR_W-1:0] area_res_addr,
    input  wire [          `KN_HOST_ADDR_W-1:0] area_base,
    input  wire [            `KN_REC_IDX_W-1:0] area_room,
    input  wire                                 alloc_fire,
    input  wire [                       EW-1:0] alloc_epoch,
    input  wire [                   EPOCHS-1:0] epoch_drop,
    input  wire [        EPOCHS*`KN_RING_W-1:0] epoch_ring,
    input  wire [                       EW-1:0] query_epoch,
    output wire [            `KN_REC_IDX_W-1:0] query_records,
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
    // writes
    output wire                                 m_sum_valid,
    output wire [          `KN_HOST_ADDR_W-1:0] m_sum_addr,
    output wire                                 m_sum_upper,
    output wire [            `KN_SUMMARY_W-1:0] m_sum_entry,
    output wire [                       EW-1:0] m_sum_epoch,
    input  wire [      $clog2(SUM_DEPTH+1)-1:0] sum_queued,
    output wire                                 m_rec_valid,
    output wire [          `KN_HOST_ADDR_W-1:0] m_rec_addr,
    output wire [             `KN_RECORD_W-1:0] m_rec_data,
    output wire [                       EW-1:0] m_rec_epoch,
    input  wire [      $clog2(REC_DEPTH+1)-1:0] rec_queued,
    // epoch accounting: a summary, or a written record with its walks
    output wire                                 event_valid,
    output wire                                 event_summary,
    output wire [                       EW-1:0] event_epoch,
    output wire [             `KN_STATUS_W-1:0] event_status,
    output wire [                         16:0] event_add,
    output wire                                 busy
);

  localparam RW = `KN_RING_W;
  localparam CTX_W = $clog2(CONTEXTS);
  localparam CL_W = (CLUSTERS > 1) ? $clog2(CLUSTERS) : 1;
  localparam TABLE_AW = CL_W + CTX_W;
  localparam TABLE_DEPTH = 1 << TABLE_AW;
  localparam [TABLE_AW-1:0] TABLE_LAST = TABLE_DEPTH - 1;
  localparam REQUESTERS = CLUSTERS + SOURCES;
  localparam REQ_W = $clog2(REQUESTERS);
  localparam ADDR_W = `KN_HOST_ADDR_W;
  localparam REC_W = `KN_REC_IDX_W;
  localparam SMEMS_W = 16;
  localparam NEED_W = 17;
  localparam ENTRY_W = 1 + REC_W + SMEMS_W;
  localparam AREA_W = `KN_JOB_W + 2 * ADDR_W;
  localparam LOC_W = `KN_EPOCH_W + RW + `KN_READ_IDX_W + 2 * `KN_ROW_W + `KN_LOC_COUNT_W + 1 +
      `KN_LEN_W + REC_W;

  // Summary fields as carried in the item data
  localparam SUM_FLAGS_LO = `KN_SUM_PAYLOAD_W;
  localparam SUM_STATUS_LO = SUM_FLAGS_LO + `KN_FLAG_W;
  localparam SUM_READ_LO = SUM_STATUS_LO + `KN_STATUS_W;
  localparam SUM_ITEM_W = SUM_READ_LO + `KN_READ_IDX_W;

  // Table clear after reset, one entry a cycle; the clusters wait meanwhile
  reg                sweeping_reg;
  reg [TABLE_AW-1:0] sweep_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweeping_reg <= 1'b1;
      sweep_reg    <= {TABLE_AW{1'b0}};
    end else if (sweeping_reg) begin
      sweep_reg <= sweep_reg + 1'b1;
      if (sweep_reg == TABLE_LAST) sweeping_reg <= 1'b0;
    end
  end

  // Per-epoch room, next slot and job
  reg [ REC_W-1:0] room_reg   [0:EPOCHS-1];
  reg [ REC_W-1:0] records_reg[0:EPOCHS-1];
  reg [EPOCHS-1:0] locate_reg;

  assign query_records = records_reg[query_epoch];

  // Pipeline valid bits, declared here for the space checks
  reg b_valid_reg;
  reg b_rec_reg;
  reg [CL_W-1:0] b_cluster_reg;
  reg c_sum_valid_reg;
  reg c_rec_valid_reg;
  reg c_loc_valid_reg;
  reg [CL_W-1:0] c_cluster_reg;

  wire [CLUSTERS*($clog2(LOC_DEPTH+1))-1:0] loc_queued;
  wire [CLUSTERS-1:0] loc_space;
  wire b_sum = b_valid_reg && !b_rec_reg;
  wire b_rec = b_valid_reg && b_rec_reg;
  wire sum_space = ({1'b0, sum_queued} + b_sum + c_sum_valid_reg) < SUM_DEPTH;
  wire rec_space = ({1'b0, rec_queued} + b_rec + c_rec_valid_reg) < REC_DEPTH;

  genvar c;
  generate
    for (c = 0; c < CLUSTERS; c = c + 1) begin : g_loc_space
      wire [$clog2(
LOC_DEPTH+1
)-1:0] queued = loc_queued[c*$clog2(
          LOC_DEPTH+1
      )+:$clog2(
          LOC_DEPTH+1
      )];
      wire in_b = b_rec && (b_cluster_reg == c);
      wire in_c = c_rec_valid_reg && (c_cluster_reg == c);
      assign loc_space[c] = ({1'b0, queued} + in_b + in_c) < LOC_DEPTH;
    end
  endgenerate

  // Stage A: one item from the clusters' records and every summary source.
  // Nothing enters while an epoch is being set up, because its area row and
  // room land two cycles after the setup. An item of the epoch in the cycle
  // of its setup itself is ruled out by the read decoder, which dispatches a
  // batch's reads only after setting it up (the checker asserts it).
  wire [  CLUSTERS-1:0] rec_request = s_rec_valid & loc_space &
      {CLUSTERS{open && rec_space && !sweeping_reg}};
  wire [SOURCES-1:0] sum_open = {{(SOURCES - CLUSTERS) {1'b1}}, {CLUSTERS{!sweeping_reg}}};
  wire [SOURCES-1:0] sum_request = s_sum_valid & sum_open & {SOURCES{open && sum_space}};
  wire [REQUESTERS-1:0] request = {sum_request, rec_request};
  wire [REQUESTERS-1:0] grant;
  wire [REQ_W-1:0] grant_index;

  kn_rr_arb #(
      .N(REQUESTERS)
  ) item_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (request),
      .grant      (grant),
      .grant_index(grant_index),
      .advance    (|request)
  );

  assign s_rec_ready = grant[CLUSTERS-1:0];
  assign s_sum_ready = grant[REQUESTERS-1:CLUSTERS];
  wire                       a_fire = |request;

  // One-hot select, so that no index can pass the last source
  reg     [ `KN_EPOCH_W-1:0] a_epoch_port;
  reg     [       CTX_W-1:0] a_ctx;
  reg     [        CL_W-1:0] a_cluster;
  reg     [`KN_RECORD_W-1:0] a_data;
  reg                        a_rec;
  reg                        a_table;
  integer                    source;

  always @* begin
    a_epoch_port = {`KN_EPOCH_W{1'b0}};
    a_ctx        = {CTX_W{1'b0}};
    a_cluster    = {CL_W{1'b0}};
    a_data       = {`KN_RECORD_W{1'b0}};
    a_rec        = 1'b0;
    a_table      = 1'b0;
    for (source = 0; source < CLUSTERS; source = source + 1) begin
      if (grant[source]) begin
        a_epoch_port = a_epoch_port | s_rec_epoch[source*`KN_EPOCH_W+:`KN_EPOCH_W];
        a_ctx = a_ctx | s_rec_ctx[source*CTX_W+:CTX_W];
        a_cluster = a_cluster | source[CL_W-1:0];
        a_data = a_data | s_rec_data[source*`KN_RECORD_W+:`KN_RECORD_W];
        a_rec = 1'b1;
        a_table = 1'b1;
      end
    end
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (grant[CLUSTERS+source]) begin
        a_epoch_port = a_epoch_port | s_sum_epoch[source*`KN_EPOCH_W+:`KN_EPOCH_W];
        a_data[SUM_ITEM_W-1:0] = a_data[SUM_ITEM_W-1:0] | {
          s_sum_read[source*`KN_READ_IDX_W+:`KN_READ_IDX_W],
          s_sum_status[source*`KN_STATUS_W+:`KN_STATUS_W],
          s_sum_flags[source*`KN_FLAG_W+:`KN_FLAG_W],
          s_sum_payload[source*`KN_SUM_PAYLOAD_W+:`KN_SUM_PAYLOAD_W]
        };
        if (source < CLUSTERS) begin
          a_ctx = a_ctx | s_sum_ctx[source*CTX_W+:CTX_W];
          a_cluster = a_cluster | source[CL_W-1:0];
          a_table = 1'b1;
        end
      end
    end
  end

  wire [EW-1:0] a_epoch = a_epoch_port[EW-1:0];
  wire [TABLE_AW-1:0] a_row = {a_cluster, a_ctx};

  // Room and next slot, with the update of the record now in stage B
  reg [EW-1:0] b_epoch_reg;
  wire [REC_W-1:0] b_room_next;
  wire [REC_W-1:0] b_records_next;
  wire a_behind = b_rec && (b_epoch_reg == a_epoch);
  wire [REC_W-1:0] a_room = a_behind ? b_room_next : room_reg[a_epoch];
  wire [REC_W-1:0] a_records = a_behind ? b_records_next : records_reg[a_epoch];
  wire [SMEMS_W-1:0] a_positions = locate_reg[a_epoch] ? a_data[`KN_SREC_POSITIONS] :
      {SMEMS_W{1'b0}};

  // Area row: job, result address and record base
  wire [AREA_W-1:0] area_rdata;

  kn_ram_1r1w #(
      .WIDTH(AREA_W),
      .DEPTH(EPOCHS)
  ) area_ram (
      .clk  (clk),
      .wen  (area_valid),
      .waddr(area_epoch),
      .wdata({area_job, area_res_addr, area_base}),
      .ren  (a_fire),
      .raddr(a_epoch),
      .rdata(area_rdata)
  );

  // Context table
  wire                table_wen;
  wire [TABLE_AW-1:0] table_waddr;
  wire [ ENTRY_W-1:0] table_wdata;
  wire [ ENTRY_W-1:0] table_rdata;

  kn_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(TABLE_DEPTH)
  ) context_table (
      .clk  (clk),
      .wen  (table_wen),
      .waddr(table_waddr),
      .wdata(table_wdata),
      .ren  (a_fire && a_table),
      .raddr(a_row),
      .rdata(table_rdata)
  );

  reg                    b_table_reg;
  reg                    b_locate_reg;
  reg                    b_drop_reg;
  reg [    TABLE_AW-1:0] b_row_reg;
  reg [`KN_RECORD_W-1:0] b_data_reg;
  reg [     SMEMS_W-1:0] b_positions_reg;
  reg [       REC_W-1:0] b_room_reg;
  reg [       REC_W-1:0] b_records_reg;

  always @(posedge clk) begin
    if (!rst_n) b_valid_reg <= 1'b0;
    else b_valid_reg <= a_fire;
  end

  always @(posedge clk) begin
    if (a_fire) begin
      b_rec_reg       <= a_rec;
      b_table_reg     <= a_table;
      b_locate_reg    <= locate_reg[a_epoch];
      b_drop_reg      <= epoch_drop[a_epoch];
      b_epoch_reg     <= a_epoch;
      b_cluster_reg   <= a_cluster;
      b_row_reg       <= a_row;
      b_data_reg      <= a_data;
      b_positions_reg <= a_positions;
      b_room_reg      <= a_room;
      b_records_reg   <= a_records;
    end
  end

  // Stage B: the table entry, with the write of the cycle before forwarded
  reg fwd_valid_reg;
  reg [TABLE_AW-1:0] fwd_row_reg;
  reg [ENTRY_W-1:0] fwd_entry_reg;

  wire [ENTRY_W-1:0] b_entry = (fwd_valid_reg && (fwd_row_reg == b_row_reg)) ? fwd_entry_reg :
      table_rdata;
  wire b_failed = b_entry[ENTRY_W-1];
  wire [REC_W-1:0] b_reserved = b_entry[SMEMS_W+:REC_W];
  wire [SMEMS_W-1:0] b_smems = b_entry[SMEMS_W-1:0];

  // Reservation: the record and all its positions fit, and none failed before.
  // Adding the complement of the positions takes one slot more than them.
  wire [REC_W:0] b_left = {1'b0, b_room_reg} + {{(REC_W + 1 - SMEMS_W) {1'b1}}, ~b_positions_reg};
  wire b_try = b_rec && !b_drop_reg && !b_failed;
  wire b_write = b_try && !b_left[REC_W];
  wire b_overflow = b_try && b_left[REC_W];

  assign b_room_next = b_write ? b_left[REC_W-1:0] : b_room_reg;
  assign b_records_next = b_write ?
      (b_records_reg + {{(REC_W - SMEMS_W) {1'b0}}, b_positions_reg} + 1'b1) : b_records_reg;

  // A record adds to its entry; a summary clears it
  // The sums are formed before the reservation is known and chosen after
  wire [REC_W-1:0] b_reserved_sum = b_reserved + {{(REC_W - SMEMS_W) {1'b0}}, b_positions_reg};
  wire [SMEMS_W-1:0] b_smems_sum = b_smems + 1'b1;
  wire [REC_W-1:0] b_reserved_next = b_write ? b_reserved_sum : b_reserved;
  wire [SMEMS_W-1:0] b_smems_next = b_write ? b_smems_sum : b_smems;
  wire [ENTRY_W-1:0] b_entry_next = b_rec_reg ?
      {b_failed || b_overflow, b_reserved_next, b_smems_next} : {ENTRY_W{1'b0}};

  assign table_wen   = sweeping_reg || (b_valid_reg && b_table_reg);
  assign table_waddr = sweeping_reg ? sweep_reg : b_row_reg;
  assign table_wdata = sweeping_reg ? {ENTRY_W{1'b0}} : b_entry_next;

  always @(posedge clk) begin
    if (!rst_n) fwd_valid_reg <= 1'b0;
    else fwd_valid_reg <= b_valid_reg && b_table_reg;
  end

  always @(posedge clk) begin
    fwd_row_reg   <= b_row_reg;
    fwd_entry_reg <= b_entry_next;
  end

  // Per-epoch room and slots: allocation clears, setup fills, records take
  integer epoch;
  always @(posedge clk) begin
    if (!rst_n) begin
      locate_reg <= {EPOCHS{1'b0}};
      for (epoch = 0; epoch < EPOCHS; epoch = epoch + 1) begin
        room_reg[epoch]    <= {REC_W{1'b0}};
        records_reg[epoch] <= {REC_W{1'b0}};
      end
    end else begin
      if (alloc_fire) records_reg[alloc_epoch] <= {REC_W{1'b0}};
      if (area_valid) begin
        room_reg[area_epoch]   <= area_room;
        locate_reg[area_epoch] <= (area_job == `KN_JOB_LOCATE);
      end
      if (b_rec) begin
        room_reg[b_epoch_reg]    <= b_room_next;
        records_reg[b_epoch_reg] <= b_records_next;
      end
    end
  end

  // Summary entry: SMEM and locate reads take the table's counts
  wire [`KN_JOB_W-1:0] b_job = area_rdata[AREA_W-1-:`KN_JOB_W];
  wire [ADDR_W-1:0] b_res_addr = area_rdata[ADDR_W+:ADDR_W];
  wire [ADDR_W-1:0] b_base = area_rdata[ADDR_W-1:0];
  wire [`KN_SUM_PAYLOAD_W-1:0] b_payload = b_data_reg[`KN_SUM_PAYLOAD_W-1:0];
  wire [`KN_FLAG_W-1:0] b_flags = b_data_reg[SUM_FLAGS_LO+:`KN_FLAG_W];
  wire [`KN_STATUS_W-1:0] b_status = b_data_reg[SUM_STATUS_LO+:`KN_STATUS_W];
  wire [`KN_READ_IDX_W-1:0] b_read = b_data_reg[SUM_READ_LO+:`KN_READ_IDX_W];
  wire b_counted = b_table_reg && (b_job != `KN_JOB_COUNT);
  wire [`KN_SUM_PAYLOAD_W-9:0] b_counted_payload = {
    b_payload[`KN_SUM_PAYLOAD_W-9:48], {(32 - REC_W) {1'b0}}, b_reserved, b_smems
  };
  wire [`KN_FLAG_W-1:0] b_overflow_flag = {{(`KN_FLAG_W - 1) {1'b0}}, b_failed} <<
      `KN_FLAG_RESULT_OVERFLOW;
  wire [`KN_SUM_PAYLOAD_W-9:0] b_sum_payload = b_counted ? b_counted_payload :
      b_payload[`KN_SUM_PAYLOAD_W-9:0];
  wire [`KN_FLAG_W-1:0] b_sum_flags = b_counted ? (b_flags | b_overflow_flag) : b_flags;
  wire [`KN_SUMMARY_W-1:0] b_entry_out = (b_job == `KN_JOB_COUNT) ? {b_status, b_payload} :
      {b_status, b_sum_flags, b_sum_payload};

  // Write address: a summary at its read, a record at its slot. The add is
  // split over stages B and C, because its operands come straight from the
  // area RAM.
  wire [ADDR_W-1:0] b_start = b_rec_reg ? b_base : b_res_addr;
  wire [31:0] b_offset = b_rec_reg ? {b_records_reg, 5'd0} : {16'd0, b_read, 4'd0};
  wire [16:0] b_low = {1'b0, b_start[15:0]} + {1'b0, b_offset[15:0]};

  // Stage C: rest of the address, writes, locate work and epoch events
  reg [EW-1:0] c_epoch_reg;
  reg [47:0] c_start_reg;
  reg [15:0] c_offset_reg;
  reg [16:0] c_low_reg;
  reg [`KN_RECORD_W-1:0] c_data_reg;
  reg [REC_W-1:0] c_slot_reg;
  reg [`KN_STATUS_W-1:0] c_status_reg;
  reg [NEED_W-1:0] c_add_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_sum_valid_reg <= 1'b0;
      c_rec_valid_reg <= 1'b0;
      c_loc_valid_reg <= 1'b0;
    end else begin
      c_sum_valid_reg <= b_sum;
      c_rec_valid_reg <= b_write;
      c_loc_valid_reg <= b_write && b_locate_reg && (b_positions_reg != {SMEMS_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (b_valid_reg) begin
      c_epoch_reg <= b_epoch_reg;
      c_cluster_reg <= b_cluster_reg;
      c_start_reg <= b_start[ADDR_W-1:16];
      c_offset_reg <= b_offset[31:16];
      c_low_reg <= b_low;
      c_data_reg <= b_rec_reg ? b_data_reg : {{(`KN_RECORD_W - `KN_SUMMARY_W) {1'b0}}, b_entry_out};
      c_slot_reg <= b_records_reg;
      c_status_reg <= b_status;
      c_add_reg <= b_rec_reg ? ({1'b0, b_positions_reg} + 1'b1) : {{(NEED_W - 1) {1'b0}}, 1'b1};
    end
  end

  wire [16:0] c_middle = {1'b0, c_start_reg[15:0]} + {1'b0, c_offset_reg} + {16'd0, c_low_reg[16]};
  wire [ADDR_W-1:0] c_addr = {
    c_start_reg[47:16] + {31'd0, c_middle[16]}, c_middle[15:0], c_low_reg[15:0]
  };

  assign m_sum_valid = c_sum_valid_reg;
  assign m_sum_addr = {c_addr[ADDR_W-1:5], 5'd0};
  assign m_sum_upper = c_low_reg[4];
  assign m_sum_entry = c_data_reg[`KN_SUMMARY_W-1:0];
  assign m_sum_epoch = c_epoch_reg;
  assign m_rec_valid = c_rec_valid_reg;
  assign m_rec_addr = c_addr;
  assign m_rec_data = c_data_reg;
  assign m_rec_epoch = c_epoch_reg;

  assign event_valid = c_sum_valid_reg || c_rec_valid_reg;
  assign event_summary = c_sum_valid_reg;
  assign event_epoch = c_epoch_reg;
  assign event_status = c_status_reg;
  assign event_add = c_add_reg;

  // Locate work item of the record in stage C
  wire [`KN_EPOCH_W-1:0] c_epoch_port = {{(`KN_EPOCH_W - EW) {1'b0}}, c_epoch_reg};
  wire [15:0] c_length = c_data_reg[`KN_SREC_END] - c_data_reg[`KN_SREC_START];
  wire [REC_W-1:0] c_first = c_slot_reg + 1'b1;
  wire [LOC_W-1:0] c_work = {
    c_epoch_port,
    epoch_ring[c_epoch_reg*RW+:RW],
    c_data_reg[128+:`KN_READ_IDX_W],
    c_data_reg[`KN_SREC_K],
    c_data_reg[`KN_SREC_S],
    c_data_reg[176+:`KN_LOC_COUNT_W],
    c_data_reg[192+`KN_FLAG_CAPPED],
    c_length[`KN_LEN_W-1:0],
    c_first
  };

  generate
    for (c = 0; c < CLUSTERS; c = c + 1) begin : g_loc_queue
      wire             push_ready;
      wire [LOC_W-1:0] work;

      kn_fifo #(
          .WIDTH(LOC_W),
          .DEPTH(LOC_DEPTH)
      ) loc_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(c_loc_valid_reg && (c_cluster_reg == c)),
          .s_ready(push_ready),
          .s_data (c_work),
          .m_valid(m_loc_valid[c]),
          .m_ready(m_loc_ready[c]),
          .m_data (work),
          .count  (loc_queued[c*$clog2(LOC_DEPTH+1)+:$clog2(LOC_DEPTH+1)])
      );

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
      } = work;

      // Pushes are gated by the space count above
      wire unused_ready = push_ready;
    end
  endgenerate

  // Busy has its own register, so that the output does not load the stage valids
  reg busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else busy_reg <= a_fire || b_valid_reg;
  end

  assign busy = busy_reg || (|m_loc_valid);

  // Record bits the work item does not carry; the epoch port is wider than EW
  wire unused_bits = |{grant_index, a_epoch_port, c_length, c_data_reg[`KN_SREC_READ]};

endmodule

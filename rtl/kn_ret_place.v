// Result writer placement: summaries and records into the batch's result area
//
// Records and summaries wait in one input slot per source and share one
// pipeline, one item a cycle: a selection stage, then stages A (epoch
// lookups and fit), B (reservation) and C (context table write and output).
// A record reserves its slot and the slots of its positions in the record
// stream, and a table per context of every cluster counts what the read got
// (SMEM records written, positions reserved, a failed reservation); the
// read's summary takes those counts and clears the entry. Each written locate
// record also becomes a locate work item. A record is selected only when the
// locate work queue has room for it and for every record already in stages A
// to C, so the pipeline itself never stalls.
`include "kn_defs.vh"

module kn_ret_place #(
    parameter CLUSTERS  = 4,
    parameter CONTEXTS  = 512,
    parameter EPOCHS    = 128,
    parameter EW        = 7,
    parameter SOURCES   = CLUSTERS + 1,
    parameter SUM_DEPTH = 8,
    parameter REC_DEPTH = 8,
    parameter LOC_DEPTH = 8,
    parameter LOC_W     = 150
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 open_next,
    // epoch setup and allocation
    input  wire                                 area_valid,
    input  wire [                       EW-1:0] area_epoch,
    input  wire [                `KN_JOB_W-1:0] area_job,
    input  wire [          `KN_HOST_ADDR_W-1:0] area_res_addr,
    input  wire [          `KN_HOST_ADDR_W-1:0] area_base,
    input  wire                                 start_valid,
    input  wire [                       EW-1:0] start_epoch,
    input  wire [           `KN_READ_CNT_W-1:0] start_reads,
    input  wire [            `KN_REC_IDX_W-1:0] start_room,
    input  wire [                   EPOCHS-1:0] epoch_drop,
    input  wire [        EPOCHS*`KN_RING_W-1:0] epoch_ring,
    // per-epoch row reads for the completion records and the accounting
    input  wire                                 query_valid,
    input  wire [                       EW-1:0] query_epoch,
    output wire [            `KN_REC_IDX_W-1:0] query_records,
    input  wire                                 count_valid,
    input  wire [                       EW-1:0] count_epoch,
    output wire [           `KN_READ_CNT_W-1:0] count_reads,
    output wire [            `KN_REC_IDX_W-1:0] count_records,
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
    // locate work, in record order
    output wire                                 m_loc_valid,
    output wire [                    LOC_W-1:0] m_loc_work,
    input  wire [      $clog2(LOC_DEPTH+1)-1:0] loc_queued,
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
    // epoch accounting: a summary placed or a record written
    output wire                                 event_valid,
    output wire                                 event_summary,
    output wire [                       EW-1:0] event_epoch,
    output wire [             `KN_STATUS_W-1:0] event_status,
    output wire                                 busy
);

  localparam RW = `KN_RING_W;
  localparam CTX_W = $clog2(CONTEXTS);
  localparam CL_W = (CLUSTERS > 1) ? $clog2(CLUSTERS) : 1;
  localparam TABLE_AW = CL_W + CTX_W;
  localparam TABLE_DEPTH = 1 << TABLE_AW;
  localparam REQUESTERS = CLUSTERS + SOURCES;
  localparam REQ_W = $clog2(REQUESTERS);
  localparam [REQ_W-1:0] FIRST_SUMMARY = CLUSTERS;
  localparam ADDR_W = `KN_HOST_ADDR_W;
  localparam REC_W = `KN_REC_IDX_W;
  localparam READS_W = `KN_READ_CNT_W;
  localparam SMEMS_W = 16;
  localparam COUNTS_W = REC_W + SMEMS_W;
  localparam ENTRY_W = 1 + COUNTS_W;
  localparam AREA_W = `KN_JOB_W + 2 * ADDR_W;
  localparam SUM_QW = $clog2(SUM_DEPTH + 1);
  localparam REC_QW = $clog2(REC_DEPTH + 1);
  localparam LOC_QW = $clog2(LOC_DEPTH + 1);

  // Summary fields as carried in the item data
  localparam SUM_FLAGS_LO = `KN_SUM_PAYLOAD_W;
  localparam SUM_STATUS_LO = SUM_FLAGS_LO + `KN_FLAG_W;
  localparam SUM_READ_LO = SUM_STATUS_LO + `KN_STATUS_W;
  localparam SUM_ITEM_W = SUM_READ_LO + `KN_READ_IDX_W;

  // Per-epoch room, slots taken and job, read and written further down
  wire [  EPOCHS-1:0] locate_reg;
  wire [READS_W-1:0] a_reads;
  wire [  REC_W-1:0] a_room_read;
  wire [  REC_W-1:0] a_used_read;

  // Stage valids, declared here for the space counts
  reg                 a_valid_reg;
  reg                 a_rec_reg;
  reg                 b_valid_reg;
  reg                 b_rec_reg;
  reg  [      EW-1:0] b_epoch_reg;
  reg                 c_valid_reg;
  reg  [      EW-1:0] c_room_epoch_reg;
  reg  [   REC_W-1:0] c_left_reg;
  reg  [   REC_W-1:0] c_taken_reg;
  reg  [ READS_W-1:0] c_reads_reg;
  reg                 c_table_reg;
  reg  [TABLE_AW-1:0] c_row_reg;
  reg                 c_sum_valid_reg;
  reg                 c_rec_valid_reg;
  reg                 c_loc_valid_reg;

  wire                a_sum = a_valid_reg && !a_rec_reg;
  wire                a_rec = a_valid_reg && a_rec_reg;
  wire                b_sum = b_valid_reg && !b_rec_reg;
  wire                b_rec = b_valid_reg && b_rec_reg;

  // Queue space and the setup hold, registered. Each count takes the queue
  // and every item on its way to it, plus the item selected now, and ignores
  // the cycle's pop, so a set bit is never optimistic for the next cycle.
  reg                 sum_open_reg;
  reg                 rec_open_reg;
  reg                 loc_space_reg;

  // Input slots, one item for each source. A slot takes a new item in the
  // cycle its item is selected, so a source can still send one a cycle, and
  // the arbiter and the wide select see only registers.
  localparam SUM_SLOT_W = SUM_ITEM_W + `KN_EPOCH_W;
  localparam REC_SLOT_W = `KN_RECORD_W + `KN_EPOCH_W + CTX_W;

  reg                   accept_reg;
  reg  [  CLUSTERS-1:0] rec_full_reg;
  reg  [  CLUSTERS-1:0] rec_first_reg;
  reg  [  CLUSTERS-1:0] rec_locate_reg;
  reg  [  CLUSTERS-1:0] rec_positions_reg;
  wire [  CLUSTERS-1:0] rec_work = rec_locate_reg & rec_positions_reg;
  reg  [   SOURCES-1:0] sum_full_reg;
  reg  [REC_SLOT_W-1:0] rec_slot_reg  [0:CLUSTERS-1];
  reg  [SUM_SLOT_W-1:0] sum_slot_reg  [ 0:SOURCES-1];
  reg  [     CTX_W-1:0] sum_ctx_reg   [0:CLUSTERS-1];
  wire [REQUESTERS-1:0] grant;

  assign s_rec_ready = {CLUSTERS{accept_reg}} & (~rec_full_reg | grant[CLUSTERS-1:0]);
  assign s_sum_ready = {SOURCES{accept_reg}} & (~sum_full_reg | grant[REQUESTERS-1:CLUSTERS]);
  wire [CLUSTERS-1:0] rec_load = s_rec_valid & s_rec_ready;
  wire [ SOURCES-1:0] sum_load = s_sum_valid & s_sum_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      accept_reg    <= 1'b0;
      rec_full_reg  <= {CLUSTERS{1'b0}};
      rec_first_reg <= {CLUSTERS{1'b0}};
      sum_full_reg  <= {SOURCES{1'b0}};
    end else begin
      accept_reg    <= 1'b1;
      rec_full_reg  <= (rec_full_reg & ~grant[CLUSTERS-1:0]) | rec_load;
      rec_first_reg <= sum_load[CLUSTERS-1:0] | (rec_first_reg & ~rec_load);
      sum_full_reg  <= (sum_full_reg & ~grant[REQUESTERS-1:CLUSTERS]) | sum_load;
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < CLUSTERS; slot = slot + 1) begin : g_rec_slot
      wire [EW-1:0] load_epoch = s_rec_epoch[slot*`KN_EPOCH_W+:EW];
      wire [EW-1:0] slot_epoch = rec_slot_reg[slot][`KN_RECORD_W+:EW];
      wire load_positions = s_rec_data[slot*`KN_RECORD_W+176+:SMEMS_W] != {SMEMS_W{1'b0}};

      // A setup of the slot's epoch while the record waits changes its flag
      always @(posedge clk) begin
        if (rec_load[slot]) begin
          rec_positions_reg[slot] <= load_positions;
          rec_locate_reg[slot] <= (area_valid && (area_epoch == load_epoch)) ?
              (area_job == `KN_JOB_LOCATE) : locate_reg[load_epoch];
          rec_slot_reg[slot] <= {
            s_rec_ctx[slot*CTX_W+:CTX_W],
            s_rec_epoch[slot*`KN_EPOCH_W+:`KN_EPOCH_W],
            s_rec_data[slot*`KN_RECORD_W+:`KN_RECORD_W]
          };
        end else if (area_valid && (area_epoch == slot_epoch)) begin
          rec_locate_reg[slot] <= (area_job == `KN_JOB_LOCATE);
        end
        if (sum_load[slot]) sum_ctx_reg[slot] <= s_sum_ctx[slot*CTX_W+:CTX_W];
      end
    end
    for (slot = 0; slot < SOURCES; slot = slot + 1) begin : g_sum_slot
      always @(posedge clk) begin
        if (sum_load[slot]) begin
          sum_slot_reg[slot] <= {
            s_sum_epoch[slot*`KN_EPOCH_W+:`KN_EPOCH_W],
            s_sum_read[slot*`KN_READ_IDX_W+:`KN_READ_IDX_W],
            s_sum_status[slot*`KN_STATUS_W+:`KN_STATUS_W],
            s_sum_flags[slot*`KN_FLAG_W+:`KN_FLAG_W],
            s_sum_payload[slot*`KN_SUM_PAYLOAD_W+:`KN_SUM_PAYLOAD_W]
          };
        end
      end
    end
  endgenerate

  // Selection: one item from the slots. A locate record with positions also
  // needs room in the locate work queue. Whether a record is of a locate job
  // is found as its slot is loaded and again if its epoch is set up while it
  // waits, so the selection path has no epoch lookup. A summary never needs
  // the locate bit. Nothing is taken while an epoch is being set up, because
  // its area row lands two cycles after the setup and its room row four. An item of the epoch in the cycle of its setup itself is ruled
  // out by the read decoder, which dispatches a batch's reads only after
  // setting it up (the checker asserts it). A cluster's record and summary
  // slots are taken in the order they were filled, because a summary must
  // find its read's records counted and a record of the context's next read
  // must find the entry cleared.
  wire [CLUSTERS-1:0] rec_behind = sum_full_reg[CLUSTERS-1:0] & ~rec_first_reg;
  wire [CLUSTERS-1:0] sum_behind = rec_full_reg & rec_first_reg;
  wire [CLUSTERS-1:0] rec_request = rec_full_reg & ~rec_behind & {CLUSTERS{rec_open_reg}} &
      (~rec_work | {CLUSTERS{loc_space_reg}});
  wire [SOURCES-1:0] sum_open = {
    {(SOURCES - CLUSTERS) {sum_open_reg}}, {CLUSTERS{sum_open_reg}} & ~sum_behind
  };
  wire [SOURCES-1:0] sum_request = sum_full_reg & sum_open;
  wire [REQUESTERS-1:0] request = {sum_request, rec_request};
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

  wire                       select_fire = |request;
  wire                       select_rec = |grant[CLUSTERS-1:0];
  wire                       select_work = |(grant[CLUSTERS-1:0] & rec_work);
  wire                       select_sum = |grant[REQUESTERS-1:CLUSTERS];

  // The item is chosen by the grant's index, so that the ready outputs do
  // not also drive the wide select
  reg     [ `KN_EPOCH_W-1:0] select_epoch;
  reg     [       CTX_W-1:0] select_ctx;
  reg     [        CL_W-1:0] select_cluster;
  reg     [`KN_RECORD_W-1:0] select_data;
  reg                        select_table;
  integer                    source;

  always @* begin
    select_epoch   = {`KN_EPOCH_W{1'b0}};
    select_ctx     = {CTX_W{1'b0}};
    select_cluster = {CL_W{1'b0}};
    select_data    = {`KN_RECORD_W{1'b0}};
    select_table   = 1'b0;
    for (source = 0; source < CLUSTERS; source = source + 1) begin
      if (grant_index == source[REQ_W-1:0]) begin
        select_ctx = rec_slot_reg[source][REC_SLOT_W-1-:CTX_W];
        select_epoch = rec_slot_reg[source][`KN_RECORD_W+:`KN_EPOCH_W];
        select_data = rec_slot_reg[source][`KN_RECORD_W-1:0];
        select_cluster = source[CL_W-1:0];
        select_table = 1'b1;
      end
    end
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (grant_index == source[REQ_W-1:0] + FIRST_SUMMARY) begin
        select_epoch = sum_slot_reg[source][SUM_SLOT_W-1-:`KN_EPOCH_W];
        select_data[SUM_ITEM_W-1:0] = sum_slot_reg[source][SUM_ITEM_W-1:0];
        if (source < CLUSTERS) begin
          select_ctx = sum_ctx_reg[source];
          select_cluster = source[CL_W-1:0];
          select_table = 1'b1;
        end
      end
    end
  end

  // Stage B registers of the reservation: the record's room and slots taken
  // before it, and whether it fits. Room and slots after it follow.
  reg [TABLE_AW-1:0] b_row_reg;
  reg b_table_reg;
  reg b_fits_reg;
  reg b_may_write_reg;
  reg [SMEMS_W-1:0] b_may_positions_reg;
  reg [REC_W-1:0] b_room_reg;
  reg [REC_W-1:0] b_used_reg;
  reg [SMEMS_W-1:0] b_positions_reg;
  wire b_write;
  wire [REC_W-1:0] b_left = b_room_reg + {{(REC_W - SMEMS_W) {1'b1}}, ~b_positions_reg};
  wire [REC_W-1:0] b_taken = b_used_reg + {{(REC_W - SMEMS_W) {1'b0}}, b_positions_reg} + 1'b1;

  // Stage A registers
  reg a_table_reg;
  reg a_behind_reg;
  reg a_locate_reg;
  reg a_after_c_reg;
  reg a_near_reg;
  reg [REC_W-1:0] a_near_left_reg;
  reg [REC_W-1:0] a_near_taken_reg;
  reg [EW-1:0] a_epoch_reg;
  reg [TABLE_AW-1:0] a_row_reg;
  reg [`KN_RECORD_W-1:0] a_data_reg;

  reg a_work_reg;
  reg b_work_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
      a_work_reg  <= 1'b0;
      b_work_reg  <= 1'b0;
    end else begin
      a_valid_reg <= select_fire;
      a_work_reg  <= select_work;
      b_work_reg  <= a_work_reg;
    end
  end

  always @(posedge clk) begin
    if (select_fire) begin
      a_rec_reg       <= select_rec;
      a_table_reg     <= select_table;
      a_behind_reg    <= a_rec && (a_epoch_reg == select_epoch[EW-1:0]);
      a_locate_reg    <= |(grant[CLUSTERS-1:0] & rec_locate_reg);
      a_after_c_reg   <= b_rec && (b_epoch_reg == select_epoch[EW-1:0]);
      a_near_reg      <= c_rec_valid_reg && (c_room_epoch_reg == select_epoch[EW-1:0]);
      a_near_left_reg <= c_left_reg;
      a_near_taken_reg <= c_taken_reg;
      a_epoch_reg     <= select_epoch[EW-1:0];
      a_row_reg       <= {select_cluster, select_ctx};
      a_data_reg      <= select_data;
    end
  end

  // Space counts for the next cycle
  wire [SUM_QW:0] sum_ahead = {1'b0, sum_queued} + a_sum + b_sum + c_sum_valid_reg + select_sum;
  wire [REC_QW:0] rec_ahead = {1'b0, rec_queued} + a_rec + b_rec + c_rec_valid_reg + select_rec;
  wire [LOC_QW:0] loc_ahead = {1'b0, loc_queued} + a_work_reg + b_work_reg + c_loc_valid_reg +
      select_work;

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_open_reg  <= 1'b0;
      rec_open_reg  <= 1'b0;
      loc_space_reg <= 1'b0;
    end else begin
      sum_open_reg  <= open_next && (sum_ahead < SUM_DEPTH);
      rec_open_reg  <= open_next && (rec_ahead < REC_DEPTH);
      loc_space_reg <= loc_ahead < LOC_DEPTH;
    end
  end

  // Stage A: when the record ahead, now in stage B, is of the same epoch,
  // its reservation is not known until late in the cycle. So stage A finds
  // whether this record fits both after that one is written and after it
  // is not, and stage B chooses by the outcome, registered by then. A record
  // fits when the room exceeds its positions, or behind a written record
  // exceeds both records' positions by one. The compares take only the low
  // bits, since any higher room bit set is enough.
  localparam FIT_W = SMEMS_W + 1;

  // The epoch's room and slots taken are read from the row RAM at selection.
  // Rows are written from stage C, so the record written there in the cycle
  // of the read, and the one written there now, come from their registers.
  wire [REC_W-1:0] a_room_stored = a_near_reg ? a_near_left_reg : a_room_read;
  wire [REC_W-1:0] a_used_stored = a_near_reg ? a_near_taken_reg : a_used_read;

  wire a_after_write = a_after_c_reg && c_rec_valid_reg;
  wire [REC_W-1:0] a_room = a_after_write ? c_left_reg : a_room_stored;
  wire [REC_W-1:0] a_used = a_after_write ? c_taken_reg : a_used_stored;

  wire [SMEMS_W-1:0] a_positions = a_locate_reg ? a_data_reg[`KN_SREC_POSITIONS] : {SMEMS_W{1'b0}};
  wire [FIT_W-1:0] a_need_behind = {1'b0, a_positions} + {1'b0, b_positions_reg} + 1'b1;
  wire a_fits_alone = (a_room[REC_W-1:SMEMS_W] != 0) || (a_room[SMEMS_W-1:0] > a_positions);
  wire a_fits_kept = (b_room_reg[REC_W-1:SMEMS_W] != 0) || (b_room_reg[SMEMS_W-1:0] > a_positions);
  wire a_fits_written = (b_room_reg[REC_W-1:FIT_W] != 0) || (b_room_reg[FIT_W-1:0] > a_need_behind);
  wire a_fits = a_behind_reg ? (b_write ? a_fits_written : a_fits_kept) : a_fits_alone;

  // The record writes if it fits, its ring was not dropped and its read has
  // not failed; all but the last are known before stage B
  wire a_may_write = a_rec_reg && !epoch_drop[a_epoch_reg] && a_fits;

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
      .ren  (a_valid_reg),
      .raddr(a_epoch_reg),
      .rdata(area_rdata)
  );

  // Context table: the counts in RAM, the failed bits in flops. An entry is
  // read in stage A and written in stage C, so the two items ahead may still
  // change it. Stage B takes the write of the cycle before from a register.
  // For the item in stage C it takes the new failed bit, and stage C adds
  // that item's counts, or starts from zero after a summary. The row matches
  // are compared a stage early.
  wire                table_wen;
  wire [TABLE_AW-1:0] table_waddr;
  wire [ ENTRY_W-1:0] table_wdata;
  wire [COUNTS_W-1:0] table_rdata;

  kn_ram_1r1w #(
      .WIDTH(COUNTS_W),
      .DEPTH(TABLE_DEPTH)
  ) context_table (
      .clk  (clk),
      .wen  (table_wen),
      .waddr(table_waddr),
      .wdata(table_wdata[COUNTS_W-1:0]),
      .ren  (a_valid_reg && a_table_reg),
      .raddr(a_row_reg),
      .rdata(table_rdata)
  );

  reg [     ENTRY_W-1:0] last_entry_reg;

  // Rows written since reset, and failed bits. The table RAM is not cleared,
  // so a row that was never written reads as zero; reset clears these bits
  // in one cycle. The failed bits are flops so that the reservation knows
  // early in stage B whether the record is written.
  reg [ TABLE_DEPTH-1:0] written_reg;
  reg [ TABLE_DEPTH-1:0] failed_reg;

  // Stage B registers
  reg                    b_locate_reg;
  reg                    b_drop_reg;
  reg                    b_ahead_c_reg;
  reg                    b_ahead_last_reg;
  reg                    b_written_reg;
  reg                    b_failed_read_reg;
  reg  [   READS_W-1:0]    b_reads_reg;
  reg [`KN_RECORD_W-1:0] b_data_reg;

  always @(posedge clk) begin
    if (!rst_n) b_valid_reg <= 1'b0;
    else b_valid_reg <= a_valid_reg;
  end

  always @(posedge clk) begin
    if (a_valid_reg) begin
      b_rec_reg           <= a_rec_reg;
      b_table_reg         <= a_table_reg;
      b_locate_reg        <= a_locate_reg;
      b_drop_reg          <= epoch_drop[a_epoch_reg];
      b_fits_reg          <= a_fits;
      b_may_write_reg     <= a_may_write;
      b_may_positions_reg <= a_may_write ? a_positions : {SMEMS_W{1'b0}};
      b_room_reg          <= a_behind_reg ? (b_write ? b_left : b_room_reg) : a_room;
      b_used_reg          <= a_behind_reg ? (b_write ? b_taken : b_used_reg) : a_used;
      b_failed_read_reg   <= failed_reg[a_row_reg];
      b_epoch_reg         <= a_epoch_reg;
      b_row_reg           <= a_row_reg;
      b_ahead_c_reg       <= b_valid_reg && b_table_reg && (b_row_reg == a_row_reg);
      b_ahead_last_reg    <= c_valid_reg && c_table_reg && (c_row_reg == a_row_reg);
      b_written_reg       <= written_reg[a_row_reg];
      b_data_reg          <= a_data_reg;
      b_positions_reg     <= a_positions;
      b_reads_reg         <= a_reads;
    end
  end

  // Stage B: the failed bit, with both writes ahead forwarded, and the
  // reservation: the record and all its positions fit, and none failed before
  reg c_failed_reg;
  reg c_rec_reg;
  reg [SMEMS_W-1:0] c_positions_reg;
  wire                b_failed = b_ahead_c_reg ? c_failed_reg :
      b_ahead_last_reg ? last_entry_reg[ENTRY_W-1] : b_failed_read_reg;
  wire [COUNTS_W-1:0] b_counts = b_ahead_last_reg ? last_entry_reg[COUNTS_W-1:0] :
      (table_rdata & {COUNTS_W{b_written_reg}});
  wire b_after_summary = b_ahead_c_reg && !c_rec_reg;
  wire [SMEMS_W-1:0] b_ahead_positions = (b_ahead_c_reg && c_rec_valid_reg) ? c_positions_reg :
      {SMEMS_W{1'b0}};
  wire b_ahead_write = b_ahead_c_reg && c_rec_valid_reg;
  wire b_try = b_rec && !b_drop_reg && !b_failed;
  wire b_overflow = b_try && !b_fits_reg;

  // What this item and the one ahead add to the entry. The table's failed
  // bit arrives late, so the sums are formed without it and cleared by it
  // afterwards. A failed entry adds nothing: the item ahead wrote nothing
  // either, since then the failed bit would not be set.
  wire b_may_write = b_may_write_reg;
  wire [SMEMS_W-1:0] b_may_positions = b_may_positions_reg;
  wire [SMEMS_W:0] b_added = {1'b0, b_ahead_positions} + {1'b0, b_may_positions};
  wire [1:0] b_records_added = {1'b0, b_ahead_write} + {1'b0, b_may_write};

  assign b_write = b_valid_reg && b_may_write && !b_failed;

  // Per-epoch room and slots taken: setup writes the row with the room and
  // no slots, and written records take room and slots from stage C
  kn_ret_room #(
      .EPOCHS(EPOCHS),
      .EW    (EW)
  ) rooms (
      .clk          (clk),
      .rst_n        (rst_n),
      .area_valid   (area_valid),
      .area_epoch   (area_epoch),
      .area_job     (area_job),
      .start_valid  (start_valid),
      .start_epoch  (start_epoch),
      .start_reads  (start_reads),
      .start_room   (start_room),
      .write_valid  (c_rec_valid_reg),
      .write_epoch  (c_room_epoch_reg),
      .write_reads  (c_reads_reg),
      .write_left   (c_left_reg),
      .write_taken  (c_taken_reg),
      .read_valid   (select_fire),
      .read_epoch   (select_epoch[EW-1:0]),
      .read_reads   (a_reads),
      .read_room    (a_room_read),
      .read_taken   (a_used_read),
      .query_valid  (query_valid),
      .query_epoch  (query_epoch),
      .query_records(query_records),
      .count_valid  (count_valid),
      .count_epoch  (count_epoch),
      .count_reads  (count_reads),
      .count_records(count_records),
      .locate       (locate_reg)
  );

  always @(posedge clk) begin
    c_room_epoch_reg <= b_epoch_reg;
    c_left_reg       <= b_left;
    c_taken_reg      <= b_taken;
    c_reads_reg      <= b_reads_reg;
  end

  // Summary entry: SMEM and locate reads take the table's counts in stage C
  wire [`KN_JOB_W-1:0] b_job = area_rdata[AREA_W-1-:`KN_JOB_W];
  wire [ADDR_W-1:0] b_res_addr = area_rdata[ADDR_W+:ADDR_W];
  wire [ADDR_W-1:0] b_base = area_rdata[ADDR_W-1:0];
  wire [`KN_SUM_PAYLOAD_W-1:0] b_payload = b_data_reg[`KN_SUM_PAYLOAD_W-1:0];
  wire [`KN_FLAG_W-1:0] b_flags = b_data_reg[SUM_FLAGS_LO+:`KN_FLAG_W];
  wire [`KN_STATUS_W-1:0] b_status = b_data_reg[SUM_STATUS_LO+:`KN_STATUS_W];
  wire [`KN_READ_IDX_W-1:0] b_read = b_data_reg[SUM_READ_LO+:`KN_READ_IDX_W];
  wire b_counted = b_table_reg && (b_job != `KN_JOB_COUNT);
  wire [`KN_FLAG_W-1:0] b_overflow_flag = {{(`KN_FLAG_W - 1) {1'b0}}, b_failed} <<
      `KN_FLAG_RESULT_OVERFLOW;
  wire [`KN_SUM_PAYLOAD_W-9:0] b_sum_payload = b_counted ?
      {b_payload[`KN_SUM_PAYLOAD_W-9:48], 48'd0} : b_payload[`KN_SUM_PAYLOAD_W-9:0];
  wire [`KN_FLAG_W-1:0] b_sum_flags = b_counted ? (b_flags | b_overflow_flag) : b_flags;
  wire [`KN_SUMMARY_W-1:0] b_entry_out = (b_job == `KN_JOB_COUNT) ? {b_status, b_payload} :
      {b_status, b_sum_flags, b_sum_payload};

  // Write address: a summary at its read, a record at its slot. The add is
  // split over stages B and C, because its operands come straight from the
  // area RAM.
  wire [ADDR_W-1:0] b_start = b_rec_reg ? b_base : b_res_addr;
  wire [31:0] b_offset = b_rec_reg ? {b_used_reg, 5'd0} : {16'd0, b_read, 4'd0};
  wire [16:0] b_low = {1'b0, b_start[15:0]} + {1'b0, b_offset[15:0]};

  // Stage C registers
  reg c_counted_reg;
  reg [EW-1:0] c_epoch_reg;
  reg [47:0] c_start_reg;
  reg [15:0] c_offset_reg;
  reg [16:0] c_low_reg;
  reg [`KN_RECORD_W-1:0] c_data_reg;
  reg [REC_W-1:0] c_slot_reg;
  reg [`KN_STATUS_W-1:0] c_status_reg;
  reg [COUNTS_W-1:0] c_base_reg;
  reg [SMEMS_W:0] c_added_reg;
  reg [1:0] c_records_added_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg     <= 1'b0;
      c_sum_valid_reg <= 1'b0;
      c_rec_valid_reg <= 1'b0;
      c_loc_valid_reg <= 1'b0;
    end else begin
      c_valid_reg     <= b_valid_reg;
      c_sum_valid_reg <= b_sum;
      c_rec_valid_reg <= b_write;
      c_loc_valid_reg <= b_write && b_locate_reg && (b_positions_reg != {SMEMS_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (b_valid_reg) begin
      c_rec_reg <= b_rec_reg;
      c_table_reg <= b_table_reg;
      c_counted_reg <= b_counted;
      c_failed_reg <= b_rec_reg && (b_failed || b_overflow);
      c_row_reg <= b_row_reg;
      c_epoch_reg <= b_epoch_reg;
      c_start_reg <= b_start[ADDR_W-1:16];
      c_offset_reg <= b_offset[31:16];
      c_low_reg <= b_low;
      c_data_reg <= b_rec_reg ? b_data_reg : {{(`KN_RECORD_W - `KN_SUMMARY_W) {1'b0}}, b_entry_out};
      c_slot_reg <= b_used_reg;
      c_status_reg <= b_status;
      c_positions_reg <= b_positions_reg;
      c_base_reg <= b_after_summary ? {COUNTS_W{1'b0}} : b_counts;
      c_added_reg <= b_failed ? {(SMEMS_W + 1) {1'b0}} : b_added;
      c_records_added_reg <= b_failed ? 2'd0 : b_records_added;
    end
  end

  // Stage C: the entry's counts after this item; a summary adds nothing, so
  // the sums are also its counts. A summary clears the entry.
  wire [REC_W-1:0] c_reserved = c_base_reg[SMEMS_W+:REC_W] +
      {{(REC_W - SMEMS_W - 1) {1'b0}}, c_added_reg};
  wire [SMEMS_W-1:0] c_smems = c_base_reg[SMEMS_W-1:0] +
      {{(SMEMS_W - 2) {1'b0}}, c_records_added_reg};
  wire [COUNTS_W-1:0] c_counts_next = {c_reserved, c_smems};
  wire c_table_write = c_valid_reg && c_table_reg;

  assign table_wen   = c_table_write;
  assign table_waddr = c_row_reg;
  assign table_wdata = c_rec_reg ? {c_failed_reg, c_counts_next} : {ENTRY_W{1'b0}};

  always @(posedge clk) last_entry_reg <= table_wdata;

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= {TABLE_DEPTH{1'b0}};
      failed_reg  <= {TABLE_DEPTH{1'b0}};
    end else if (c_table_write) begin
      written_reg[c_row_reg] <= 1'b1;
      failed_reg[c_row_reg]  <= table_wdata[ENTRY_W-1];
    end
  end

  // Rest of the address
  wire [16:0] c_middle = {1'b0, c_start_reg[15:0]} + {1'b0, c_offset_reg} + {16'd0, c_low_reg[16]};
  wire [ADDR_W-1:0] c_addr = {
    c_start_reg[47:16] + {31'd0, c_middle[16]}, c_middle[15:0], c_low_reg[15:0]
  };
  wire [47:0] c_counts_field = {{(32 - REC_W) {1'b0}}, c_reserved, c_smems};

  assign m_sum_valid = c_sum_valid_reg;
  assign m_sum_addr = {c_addr[ADDR_W-1:5], 5'd0};
  assign m_sum_upper = c_low_reg[4];
  assign m_sum_entry = c_data_reg[`KN_SUMMARY_W-1:0] |
      {{(`KN_SUMMARY_W - 48) {1'b0}}, c_counted_reg ? c_counts_field : 48'd0};
  assign m_sum_epoch = c_epoch_reg;
  assign m_rec_valid = c_rec_valid_reg;
  assign m_rec_addr = c_addr;
  assign m_rec_data = c_data_reg;
  assign m_rec_epoch = c_epoch_reg;

  assign event_valid = c_sum_valid_reg || c_rec_valid_reg;
  assign event_summary = c_sum_valid_reg;
  assign event_epoch = c_epoch_reg;
  assign event_status = c_status_reg;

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

  assign m_loc_valid = c_loc_valid_reg;
  assign m_loc_work  = c_work;

  // Busy, one cycle late. Full slots count as busy.
  reg busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else
      busy_reg <= select_fire || a_valid_reg || b_valid_reg || (|rec_full_reg) || (|sum_full_reg);
  end

  assign busy = busy_reg;

  // Record bits the work item does not carry; the epoch port is wider than EW
  wire unused_bits = |{grant_index, select_epoch, c_length, c_data_reg[`KN_SREC_READ]};

endmodule

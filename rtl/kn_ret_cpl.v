// Result writer completions: epoch allocation, ring lists, completion records
//
// Each ring keeps its open epochs in a linked list in allocation order. A
// ring writes one completion record at a time, in list order, once the epoch
// has settled, and CPL_PROD advances at the head when that record's response
// is back; other rings write theirs in between. After a failed completion
// write the ring's remaining epochs are freed without a record once settled.
`include "kn_defs.vh"

module kn_ret_cpl #(
    parameter EPOCHS    = 128,
    parameter EW        = 7,
    parameter CPL_DEPTH = 4
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 live,
    // completion rings
    input  wire [`KN_RINGS*`KN_HOST_ADDR_W-1:0] cpl_base,
    input  wire [`KN_RINGS*`KN_SIZE_LOG2_W-1:0] cpl_size_log2,
    input  wire [     `KN_RINGS*`KN_RIDX_W-1:0] cpl_cons,
    output wire [     `KN_RINGS*`KN_RIDX_W-1:0] cpl_prod,
    // allocation
    output wire [                `KN_RINGS-1:0] ring_credit,
    input  wire                                 s_alloc_valid,
    output wire                                 s_alloc_ready,
    input  wire [               `KN_RING_W-1:0] s_alloc_ring,
    output wire                                 alloc_fire,
    output wire [                       EW-1:0] alloc_epoch,
    // batch fields, written as the epoch is set up
    input  wire                                 setup_valid,
    input  wire [                       EW-1:0] setup_epoch,
    input  wire [               `KN_RIDX_W-1:0] setup_seq,
    input  wire [                `KN_TAG_W-1:0] setup_tag,
    input  wire [           `KN_JOB_BYTE_W-1:0] setup_job,
    input  wire [           `KN_READ_CNT_W-1:0] setup_reads,
    input  wire [             `KN_STATUS_W-1:0] setup_status,
    // release
    output wire                                 retire_fire,
    output wire [               `KN_RING_W-1:0] retire_ring,
    output wire [                       EW-1:0] retire_epoch,
    // epoch state
    input  wire [                   EPOCHS-1:0] settled,
    output wire [                   EPOCHS-1:0] issued,
    output wire [                       EW-1:0] issue_epoch,
    input  wire                                 query_error,
    input  wire [           `KN_READ_CNT_W-1:0] query_ok,
    input  wire [            `KN_REC_IDX_W-1:0] query_records,
    // write responses, registered by the caller
    input  wire                                 ack_valid,
    input  wire [                       EW-1:0] ack_epoch,
    input  wire                                 ack_error,
    input  wire [               `KN_RING_W-1:0] ack_ring,
    output wire                                 ack_completion,
    output wire                                 ack_data,
    // completion records to the write queue
    output wire                                 cpl_fire,
    output wire [               `KN_RING_W-1:0] issue_ring,
    output wire                                 m_cpl_valid,
    output wire [          `KN_HOST_ADDR_W-1:0] m_cpl_addr,
    output wire [                        159:0] m_cpl_data,
    output wire [                       EW-1:0] m_cpl_epoch,
    input  wire [      $clog2(CPL_DEPTH+1)-1:0] cpl_queued,
    // ring state
    input  wire [                `KN_RINGS-1:0] ring_drop,
    input  wire [                `KN_RINGS-1:0] ring_clear,
    output wire [                `KN_RINGS-1:0] ring_open,
    output wire [                `KN_RINGS-1:0] irq_cpl_event,
    output wire                                 busy
);

  localparam RINGS = `KN_RINGS;
  localparam RW = `KN_RING_W;
  localparam OPEN_W = $clog2(EPOCHS + 1);
  localparam REMAIN_W = `KN_READ_CNT_W;
  localparam REC_W = `KN_REC_IDX_W;
  localparam ADDR_W = `KN_HOST_ADDR_W;
  localparam FIELDS_W = `KN_TAG_W + `KN_RIDX_W + `KN_JOB_BYTE_W + REMAIN_W;
  localparam CPL_RAM_W = `KN_STATUS_W + FIELDS_W;
  localparam [OPEN_W-1:0] EPOCH_COUNT = EPOCHS[OPEN_W-1:0];
  localparam [OPEN_W-1:0] OPEN_ONE = {{(OPEN_W - 1) {1'b0}}, 1'b1};
  localparam [RINGS-1:0] RING_ONE = {{(RINGS - 1) {1'b0}}, 1'b1};
  localparam [EPOCHS-1:0] EPOCH_ONE = {{(EPOCHS - 1) {1'b0}}, 1'b1};

  // Per-epoch completion state
  reg  [    EPOCHS-1:0] issued_reg;
  reg  [    EPOCHS-1:0] acked_reg;
  reg  [    EPOCHS-1:0] cpl_error_reg;
  reg  [        EW-1:0] next_reg                        [0:EPOCHS-1];

  // Ring lists and completion state
  reg  [    OPEN_W-1:0] open_count_reg                  [ 0:RINGS-1];
  reg  [    OPEN_W-1:0] unissued_reg                    [ 0:RINGS-1];
  reg  [        EW-1:0] head_reg                        [ 0:RINGS-1];
  reg  [        EW-1:0] tail_reg                        [ 0:RINGS-1];
  reg  [        EW-1:0] issue_ptr_reg                   [ 0:RINGS-1];
  reg  [`KN_RIDX_W-1:0] prod_reg                        [ 0:RINGS-1];
  reg  [`KN_RIDX_W-1:0] slot_reg                        [ 0:RINGS-1];
  reg  [`KN_RIDX_W-1:0] claimed_reg                     [ 0:RINGS-1];
  reg  [     RINGS-1:0] cpl_busy_reg;
  reg  [     RINGS-1:0] cpl_fault_reg;
  reg  [     RINGS-1:0] cpl_stopped_reg;
  reg  [     RINGS-1:0] credit_reg;
  reg  [     RINGS-1:0] unclaim_reg;
  reg                   busy_reg;
  reg  [     RINGS-1:0] irq_reg;

  wire [    EPOCHS-1:0] drained = settled & ~issued_reg;

  assign issued = issued_reg;
  assign ack_completion = ack_valid && issued_reg[ack_epoch];
  assign ack_data = ack_valid && !issued_reg[ack_epoch];

  // Allocation: never-used epochs first, then the free list. The next two
  // epochs to hand out wait in registers, so the port sees no free-list read
  // and the free list is popped on register state alone.
  reg  [OPEN_W-1:0] fresh_reg;
  wire              fresh_available = (fresh_reg != EPOCH_COUNT);
  wire              free_valid;
  wire [    EW-1:0] free_epoch;
  reg  [       1:0] waiting_reg;
  reg  [    EW-1:0] waiting_epoch_reg                                                 [0:1];
  reg  [ RINGS-1:0] alloc_last_reg;
  reg  [ RINGS-1:0] alloc_before_reg;
  wire              waiting_any = (waiting_reg != 2'd0);
  wire              refill = (waiting_reg != 2'd2) && (fresh_available || free_valid);
  wire              take_free = refill && !fresh_available;
  wire [    EW-1:0] refill_epoch = fresh_available ? fresh_reg[EW-1:0] : free_epoch;

  assign alloc_epoch   = waiting_epoch_reg[0];
  // An allocation reaches the claimed count a cycle later, off the
  // allocation path, and the credit a cycle after that, so the ring's credit
  // is held for those two cycles
  assign ring_credit   = credit_reg & ~alloc_last_reg & ~alloc_before_reg;
  assign s_alloc_ready = live && waiting_any && ring_credit[s_alloc_ring];

  // The ring decode of an allocation goes round the credit select, because
  // the ring lists update from it in the same cycle
  reg     [RINGS-1:0] alloc_ring_hot;
  integer             ring;

  always @* begin
    for (ring = 0; ring < RINGS; ring = ring + 1) begin
      alloc_ring_hot[ring] = s_alloc_valid && (s_alloc_ring == ring[RW-1:0]) && live &&
          waiting_any && ring_credit[ring];
    end
  end

  assign alloc_fire = |alloc_ring_hot;

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg            <= {OPEN_W{1'b0}};
      waiting_reg          <= 2'd0;
      waiting_epoch_reg[0] <= {EW{1'b0}};
      waiting_epoch_reg[1] <= {EW{1'b0}};
      alloc_last_reg       <= {RINGS{1'b0}};
      alloc_before_reg     <= {RINGS{1'b0}};
    end else begin
      waiting_reg <= waiting_reg + {1'b0, refill} - {1'b0, alloc_fire};
      if (refill && fresh_available) fresh_reg <= fresh_reg + 1'b1;
      if (alloc_fire) begin
        waiting_epoch_reg[0] <= (waiting_reg == 2'd2) ? waiting_epoch_reg[1] : refill_epoch;
        waiting_epoch_reg[1] <= refill_epoch;
      end else if (waiting_reg == 2'd0) begin
        waiting_epoch_reg[0] <= refill_epoch;
      end else if (waiting_reg == 2'd1) begin
        waiting_epoch_reg[1] <= refill_epoch;
      end
      alloc_last_reg   <= alloc_fire ? (RING_ONE << s_alloc_ring) : {RINGS{1'b0}};
      alloc_before_reg <= alloc_last_reg;
    end
  end

  // The free list holds every epoch at most once, so it never fills. A
  // released epoch joins it a cycle later, off the release path.
  reg          free_push_reg;
  reg [EW-1:0] free_epoch_reg;

  always @(posedge clk) begin
    if (!rst_n) free_push_reg <= 1'b0;
    else free_push_reg <= retire_fire;
  end

  always @(posedge clk) free_epoch_reg <= retire_epoch;

  wire                        free_list_ready;
  wire [$clog2(EPOCHS+1)-1:0] free_list_count;

  kn_fifo #(
      .WIDTH(EW),
      .DEPTH(EPOCHS)
  ) free_list (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(free_push_reg),
      .s_ready(free_list_ready),
      .s_data (free_epoch_reg),
      .m_valid(free_valid),
      .m_ready(take_free),
      .m_data (free_epoch),
      .count  (free_list_count)
  );

  // Batch fields of the completion record
  wire [CPL_RAM_W-1:0] cpl_ram_rdata;

  kn_ram_1r1w #(
      .WIDTH(CPL_RAM_W),
      .DEPTH(EPOCHS)
  ) cpl_ram (
      .clk  (clk),
      .wen  (setup_valid),
      .waddr(setup_epoch),
      .wdata({setup_status, setup_reads, setup_job, setup_seq, setup_tag}),
      .ren  (cpl_fire),
      .raddr(issue_epoch),
      .rdata(cpl_ram_rdata)
  );

  // Completion issue: the next drained epoch of a ring, one ring a cycle.
  // A ring issues its next record only after the response to the previous
  // one, because a failed record must not be followed by another.
  // The requests wait a cycle in registers, as the retire requests do, and
  // the ring that issues is held out of the next cycle's. The queue space
  // counts the record issued now, so it is never optimistic.
  reg cpl1_valid_reg;
  reg cpl2_valid_reg;
  reg cpl3_valid_reg;
  wire cpl_space = ({1'b0, cpl_queued} + cpl1_valid_reg + cpl2_valid_reg + cpl3_valid_reg +
      cpl_fire) < CPL_DEPTH;
  reg [RINGS-1:0] issue_request;
  reg [RINGS-1:0] issue_waiting_reg;
  wire [RINGS-1:0] issue_grant;

  always @* begin
    for (ring = 0; ring < RINGS; ring = ring + 1) begin
      issue_request[ring] = (unissued_reg[ring] != {OPEN_W{1'b0}}) && !cpl_busy_reg[ring] &&
          !cpl_fault_reg[ring] && drained[issue_ptr_reg[ring]];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) issue_waiting_reg <= {RINGS{1'b0}};
    else issue_waiting_reg <= issue_request & ~issue_grant & {RINGS{cpl_space}};
  end

  kn_rr_arb #(
      .N(RINGS)
  ) issue_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (issue_waiting_reg),
      .grant      (issue_grant),
      .grant_index(issue_ring),
      .advance    (|issue_waiting_reg)
  );

  assign cpl_fire = |issue_waiting_reg;
  assign issue_epoch = issue_ptr_reg[issue_ring];

  reg [RW-1:0] cpl1_ring_reg;
  reg [EW-1:0] cpl1_epoch_reg;
  reg [`KN_RIDX_W-1:0] cpl1_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl1_valid_reg <= 1'b0;
      cpl2_valid_reg <= 1'b0;
      cpl3_valid_reg <= 1'b0;
    end else begin
      cpl1_valid_reg <= cpl_fire;
      cpl2_valid_reg <= cpl1_valid_reg;
      cpl3_valid_reg <= cpl2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (cpl_fire) begin
      cpl1_ring_reg  <= issue_ring;
      cpl1_epoch_reg <= issue_epoch;
      cpl1_slot_reg  <= slot_reg[issue_ring];
    end
  end

  // Completion stage 1: gather the batch fields, the epoch's counts and the
  // ring's slot, all looked up as the record was issued. A batch set up OK
  // reports its first write error.
  wire [`KN_STATUS_W-1:0] setup_status_read = cpl_ram_rdata[CPL_RAM_W-1-:`KN_STATUS_W];
  wire [`KN_STATUS_W-1:0] cpl1_status = (setup_status_read != `KN_ST_OK) ? setup_status_read :
      query_error ? `KN_ST_WRITE_ERROR : ring_drop[cpl1_ring_reg] ? `KN_ST_ABORTED : `KN_ST_OK;
  wire [`KN_SIZE_LOG2_W-1:0] cpl1_size = cpl_size_log2[cpl1_ring_reg*`KN_SIZE_LOG2_W+:`KN_SIZE_LOG2_W];
  wire [`KN_RIDX_W-1:0] cpl1_mask = ({{(`KN_RIDX_W - 1) {1'b0}}, 1'b1} << cpl1_size) - 1'b1;

  reg [EW-1:0] cpl2_epoch_reg;
  reg [FIELDS_W-1:0] cpl2_fields_reg;
  reg [`KN_STATUS_W-1:0] cpl2_status_reg;
  reg [REMAIN_W-1:0] cpl2_ok_reg;
  reg [REC_W-1:0] cpl2_records_reg;
  reg [ADDR_W-1:0] cpl2_base_reg;
  reg [`KN_RIDX_W-1:0] cpl2_index_reg;

  always @(posedge clk) begin
    if (cpl1_valid_reg) begin
      cpl2_epoch_reg   <= cpl1_epoch_reg;
      cpl2_fields_reg  <= cpl_ram_rdata[FIELDS_W-1:0];
      cpl2_status_reg  <= cpl1_status;
      cpl2_ok_reg      <= query_ok;
      cpl2_records_reg <= query_records;
      cpl2_base_reg    <= cpl_base[cpl1_ring_reg*ADDR_W+:ADDR_W];
      cpl2_index_reg   <= cpl1_slot_reg & cpl1_mask;
    end
  end

  // Completion stage 2: the record and the lower half of its address
  wire [`KN_TAG_W-1:0] cpl2_tag = cpl2_fields_reg[`KN_TAG_W-1:0];
  wire [`KN_RIDX_W-1:0] cpl2_seq = cpl2_fields_reg[`KN_TAG_W+:`KN_RIDX_W];
  wire [`KN_JOB_BYTE_W-1:0] cpl2_job = cpl2_fields_reg[`KN_TAG_W+`KN_RIDX_W+:`KN_JOB_BYTE_W];
  wire [REMAIN_W-1:0] cpl2_reads = cpl2_fields_reg[FIELDS_W-1-:REMAIN_W];
  wire [REMAIN_W-1:0] cpl2_other = cpl2_reads - cpl2_ok_reg;
  wire [159:0] cpl2_data = {
    {(16 - REMAIN_W) {1'b0}},
    cpl2_other,
    {(16 - REMAIN_W) {1'b0}},
    cpl2_ok_reg,
    {(32 - REC_W) {1'b0}},
    cpl2_records_reg,
    cpl2_job,
    cpl2_status_reg,
    cpl2_seq,
    cpl2_tag
  };
  wire [32:0] cpl2_low = {1'b0, cpl2_base_reg[31:0]} + {12'd0, cpl2_index_reg, 5'd0};

  reg [EW-1:0] cpl3_epoch_reg;
  reg [31:0] cpl3_high_reg;
  reg [32:0] cpl3_low_reg;
  reg [159:0] cpl3_data_reg;

  always @(posedge clk) begin
    if (cpl2_valid_reg) begin
      cpl3_epoch_reg <= cpl2_epoch_reg;
      cpl3_high_reg  <= cpl2_base_reg[63:32];
      cpl3_low_reg   <= cpl2_low;
      cpl3_data_reg  <= cpl2_data;
    end
  end

  // Completion stage 3: the upper half, into the write queue
  assign m_cpl_valid = cpl3_valid_reg;
  assign m_cpl_addr  = {cpl3_high_reg + {31'd0, cpl3_low_reg[32]}, cpl3_low_reg[31:0]};
  assign m_cpl_data  = cpl3_data_reg;
  assign m_cpl_epoch = cpl3_epoch_reg;

  // Retire at the head of each ring. An acknowledged record advances
  // CPL_PROD until one fails; from then on no record is issued and the
  // ring's epochs are freed without one once drained.
  reg [RINGS-1:0] ring_busy;
  reg [RINGS-1:0] retire_record;
  reg [RINGS-1:0] retire_failed;
  reg [RINGS-1:0] retire_quiet;
  reg [RINGS-1:0] retire_request;

  always @* begin
    for (ring = 0; ring < RINGS; ring = ring + 1) begin
      ring_busy[ring] = (open_count_reg[ring] != {OPEN_W{1'b0}});
      retire_record[ring] = ring_busy[ring] && acked_reg[head_reg[ring]] &&
          !cpl_error_reg[head_reg[ring]] && !cpl_stopped_reg[ring];
      retire_failed[ring] = ring_busy[ring] && acked_reg[head_reg[ring]] &&
          cpl_error_reg[head_reg[ring]];
      retire_quiet[ring] = ring_busy[ring] && cpl_stopped_reg[ring] && drained[head_reg[ring]];
      retire_request[ring] = retire_record[ring] || retire_failed[ring] || retire_quiet[ring];
    end
  end

  // The requests wait a cycle in registers, so the head's state reaches no
  // arbiter in the cycle it is read. A ring that retires is held out of the
  // next cycle's requests, which were formed before its head moved.
  wire [RINGS-1:0] retire_grant;
  reg  [RINGS-1:0] retire_waiting_reg;
  reg  [RINGS-1:0] retire_record_reg;
  reg  [RINGS-1:0] retire_failed_reg;
  reg  [RINGS-1:0] retire_quiet_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      retire_waiting_reg <= {RINGS{1'b0}};
      retire_record_reg  <= {RINGS{1'b0}};
      retire_failed_reg  <= {RINGS{1'b0}};
      retire_quiet_reg   <= {RINGS{1'b0}};
    end else begin
      retire_waiting_reg <= retire_request & ~retire_grant & ~ring_clear;
      retire_record_reg  <= retire_record;
      retire_failed_reg  <= retire_failed;
      retire_quiet_reg   <= retire_quiet;
    end
  end

  kn_rr_arb #(
      .N(RINGS)
  ) retire_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (retire_waiting_reg),
      .grant      (retire_grant),
      .grant_index(retire_ring),
      .advance    (|retire_waiting_reg)
  );

  assign retire_fire  = |retire_waiting_reg;
  assign retire_epoch = head_reg[retire_ring];

  // The list link of an allocation is written a cycle later, off the
  // allocation path; a read of it in that cycle takes it from here
  reg          link_valid_reg;
  reg [EW-1:0] link_epoch_reg;
  reg [EW-1:0] link_next_reg;

  always @(posedge clk) begin
    if (!rst_n) link_valid_reg <= 1'b0;
    else link_valid_reg <= alloc_fire && (open_count_reg[s_alloc_ring] != {OPEN_W{1'b0}});
  end

  always @(posedge clk) begin
    link_epoch_reg <= tail_reg[s_alloc_ring];
    link_next_reg  <= alloc_epoch;
  end

  // Only the ring that retires moves its head, so one link read serves all
  wire [EW-1:0] cpl1_next = (link_valid_reg && (link_epoch_reg == cpl1_epoch_reg)) ?
      link_next_reg : next_reg[cpl1_epoch_reg];
  wire [EW-1:0] retire_next = (link_valid_reg && (link_epoch_reg == retire_epoch)) ?
      link_next_reg : next_reg[retire_epoch];

  // One-hot decodes of every table access
  wire [ RINGS-1:0] cpl1_ring_hot = cpl1_valid_reg ? (RING_ONE << cpl1_ring_reg) : {RINGS{1'b0}};
  wire [ RINGS-1:0] cpl_ack_ring_hot = ack_completion ? (RING_ONE << ack_ring) : {RINGS{1'b0}};
  wire [ RINGS-1:0] cpl_fault_hot = ack_error ? cpl_ack_ring_hot : {RINGS{1'b0}};
  wire [EPOCHS-1:0] alloc_hot = alloc_fire ? (EPOCH_ONE << alloc_epoch) : {EPOCHS{1'b0}};
  wire [EPOCHS-1:0] link_hot = link_valid_reg ? (EPOCH_ONE << link_epoch_reg) : {EPOCHS{1'b0}};
  wire [EPOCHS-1:0] cpl_ack_hot = ack_completion ? (EPOCH_ONE << ack_epoch) : {EPOCHS{1'b0}};
  wire [EPOCHS-1:0] issue_hot = cpl_fire ? (EPOCH_ONE << issue_epoch) : {EPOCHS{1'b0}};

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
      unclaim_reg     <= {RINGS{1'b0}};
      irq_reg         <= {RINGS{1'b0}};
      busy_reg        <= 1'b0;
    end else begin
      // An epoch freed without a record gives back its slot a cycle later,
      // which only holds back credit for that cycle
      unclaim_reg <= retire_grant & ~retire_record_reg;
      busy_reg <= cpl_fire || cpl1_valid_reg || cpl2_valid_reg;

      for (ring = 0; ring < RINGS; ring = ring + 1) begin
        // Open epochs and the list; an epoch freed without a record was never issued
        open_count_reg[ring] <= open_count_reg[ring] +
            {{(OPEN_W - 1) {1'b0}}, alloc_ring_hot[ring]} -
            {{(OPEN_W - 1) {1'b0}}, retire_grant[ring]};
        unissued_reg[ring] <= unissued_reg[ring] +
            {{(OPEN_W - 1) {1'b0}}, alloc_ring_hot[ring]} -
            {{(OPEN_W - 1) {1'b0}}, issue_grant[ring]} -
            {{(OPEN_W - 1) {1'b0}}, retire_grant[ring] && retire_quiet_reg[ring]};

        if (alloc_ring_hot[ring]) begin
          tail_reg[ring] <= alloc_epoch;
          if (open_count_reg[ring] == {OPEN_W{1'b0}}) head_reg[ring] <= alloc_epoch;
          if (unissued_reg[ring] == {OPEN_W{1'b0}}) issue_ptr_reg[ring] <= alloc_epoch;
        end

        if (retire_grant[ring]) begin
          if ((open_count_reg[ring] == OPEN_ONE) && alloc_ring_hot[ring])
            head_reg[ring] <= alloc_epoch;
          else head_reg[ring] <= retire_next;
        end

        // Record in flight and issue pointer
        if (issue_grant[ring]) cpl_busy_reg[ring] <= 1'b1;
        else if (cpl_ack_ring_hot[ring]) cpl_busy_reg[ring] <= 1'b0;
        if (cpl1_ring_hot[ring] && (unissued_reg[ring] != {OPEN_W{1'b0}}))
          issue_ptr_reg[ring] <= cpl1_next;
        if (issue_grant[ring]) slot_reg[ring] <= slot_reg[ring] + 1'b1;

        // CPL_PROD and the slots claimed by open epochs
        irq_reg[ring] <= retire_grant[ring] && retire_record_reg[ring];
        if (retire_grant[ring] && retire_record_reg[ring]) prod_reg[ring] <= prod_reg[ring] + 1'b1;
        claimed_reg[ring] <= claimed_reg[ring] +
            {{(`KN_RIDX_W - 1) {1'b0}}, alloc_last_reg[ring]} -
            {{(`KN_RIDX_W - 1) {1'b0}}, unclaim_reg[ring]};

        // Completion write failures
        if (cpl_fault_hot[ring]) cpl_fault_reg[ring] <= 1'b1;
        if (retire_grant[ring] && retire_failed_reg[ring]) cpl_stopped_reg[ring] <= 1'b1;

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

  // Per-epoch completion state
  integer epoch;
  always @(posedge clk) begin
    if (!rst_n) begin
      issued_reg    <= {EPOCHS{1'b0}};
      acked_reg     <= {EPOCHS{1'b0}};
      cpl_error_reg <= {EPOCHS{1'b0}};
      for (epoch = 0; epoch < EPOCHS; epoch = epoch + 1) next_reg[epoch] <= {EW{1'b0}};
    end else begin
      for (epoch = 0; epoch < EPOCHS; epoch = epoch + 1) begin
        if (alloc_hot[epoch]) begin
          issued_reg[epoch]    <= 1'b0;
          acked_reg[epoch]     <= 1'b0;
          cpl_error_reg[epoch] <= 1'b0;
        end
        if (link_hot[epoch]) next_reg[epoch] <= link_next_reg;
        if (issue_hot[epoch]) issued_reg[epoch] <= 1'b1;
        if (cpl_ack_hot[epoch]) begin
          acked_reg[epoch]     <= 1'b1;
          cpl_error_reg[epoch] <= ack_error;
        end
      end
    end
  end

  // Ring outputs
  genvar q;
  generate
    for (q = 0; q < RINGS; q = q + 1) begin : g_prod_out
      assign cpl_prod[q*`KN_RIDX_W+:`KN_RIDX_W] = prod_reg[q];
    end
  endgenerate

  assign ring_open = ring_busy;
  assign irq_cpl_event = irq_reg;
  assign busy = busy_reg;

  wire unused_bits = |{free_list_ready, free_list_count};

endmodule

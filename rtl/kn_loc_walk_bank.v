// One bank of walk slots: the walks of one LF lane, their state and their queues
`include "kn_defs.vh"

// Each cycle the bank takes one event: the LF answer of its lane, which never
// waits, else a finished sample read, else a new walk. The event reads the
// walk's slot, decides whether the walk reads its sample, takes another LF
// step or ends, and writes the slot back three cycles later. A walk has one
// event in flight at most, so the pipeline needs no forwarding. Every queue
// holds at most one entry per slot of the bank, so none can overflow. A walk
// that has taken TEXT_LEN steps and still needs another can only be on a
// corrupt index, so it ends there with FORMAT_ERROR.
module kn_loc_walk_bank #(
    parameter SLOTS  = 256,
    parameter SLOT_W = $clog2(SLOTS)
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [      `KN_ROW_W-1:0] cfg_primary,
    input  wire [   `KN_SSHIFT_W-1:0] cfg_sample_shift,
    input  wire [      `KN_ROW_W-1:0] cfg_text_len,
    input  wire [      `KN_RINGS-1:0] ring_drop,
    // LF answer of this bank's lane, never stalled
    input  wire                       s_ans_valid,
    input  wire [         SLOT_W-1:0] s_ans_walk,
    input  wire [      `KN_ROW_W-1:0] s_ans_row,
    input  wire [   `KN_STATUS_W-1:0] s_ans_status,
    // finished sample reads, never stalled
    input  wire                       s_smp_valid,
    input  wire [         SLOT_W-1:0] s_smp_walk,
    input  wire [   `KN_SAMPLE_W-1:0] s_smp_value,
    input  wire [   `KN_STATUS_W-1:0] s_smp_status,
    // new walks
    input  wire                       s_start_valid,
    output wire                       s_start_ready,
    input  wire [      `KN_ROW_W-1:0] s_start_row,
    input  wire [    `KN_EPOCH_W-1:0] s_start_epoch,
    input  wire [     `KN_RING_W-1:0] s_start_ring,
    input  wire [ `KN_READ_IDX_W-1:0] s_start_read,
    input  wire [  `KN_REC_IDX_W-1:0] s_start_slot,
    input  wire [`KN_LOC_COUNT_W-1:0] s_start_occ,
    input  wire [      `KN_LEN_W-1:0] s_start_len,
    // LF steps to issue
    output wire                       m_lf_valid,
    input  wire                       m_lf_ready,
    output wire [         SLOT_W-1:0] m_lf_walk,
    output wire [      `KN_ROW_W-1:0] m_lf_row,
    // sample reads to issue
    output wire                       m_smp_valid,
    input  wire                       m_smp_ready,
    output wire [         SLOT_W-1:0] m_smp_walk,
    output wire [      `KN_ROW_W-1:0] m_smp_row,
    // finished walks
    output wire                       m_done_valid,
    input  wire                       m_done_ready,
    output wire [    `KN_EPOCH_W-1:0] m_done_epoch,
    output wire [ `KN_READ_IDX_W-1:0] m_done_read,
    output wire [  `KN_REC_IDX_W-1:0] m_done_slot,
    output wire [`KN_LOC_COUNT_W-1:0] m_done_occ,
    output wire [      `KN_LEN_W-1:0] m_done_len,
    output wire [      `KN_ROW_W-1:0] m_done_sa,
    output wire [   `KN_STATUS_W-1:0] m_done_status,
    output wire                       busy
);

  localparam ROW_W = `KN_ROW_W;
  localparam STATUS_W = `KN_STATUS_W;
  localparam LOW_W = ROW_W / 2;
  localparam HIGH_W = ROW_W - LOW_W;
  localparam SHIFT_MASK_W = 7;

  // Walk fields that stay fixed: {epoch, ring, read, slot, occ, len}
  localparam INFO_W = `KN_EPOCH_W + `KN_RING_W + `KN_READ_IDX_W + `KN_REC_IDX_W + `KN_LOC_COUNT_W +
      `KN_LEN_W;
  localparam INFO_LEN = 0;
  localparam INFO_OCC = INFO_LEN + `KN_LEN_W;
  localparam INFO_SLOT = INFO_OCC + `KN_LOC_COUNT_W;
  localparam INFO_READ = INFO_SLOT + `KN_REC_IDX_W;
  localparam INFO_RING = INFO_READ + `KN_READ_IDX_W;
  localparam INFO_EPOCH = INFO_RING + `KN_RING_W;

  // Slot word: {info, steps}
  localparam STATE_W = INFO_W + ROW_W;

  localparam REQ_W = SLOT_W + ROW_W;
  localparam CMP_W = SLOT_W + `KN_SAMPLE_W + STATUS_W;
  localparam DONE_W = SLOT_W + INFO_W - `KN_RING_W + ROW_W + STATUS_W;
  localparam [SLOT_W:0] SLOT_COUNT = SLOTS[SLOT_W:0];

  // Local copies of the index registers, which change only while the engine is idle
  reg [ROW_W-1:0] primary_reg;
  reg [SHIFT_MASK_W-1:0] sample_mask_reg;
  reg [ROW_W-1:0] text_len_reg;
  reg [ROW_W-1:0] last_step_reg;

  always @(posedge clk) begin
    primary_reg     <= cfg_primary;
    sample_mask_reg <= ~({SHIFT_MASK_W{1'b1}} << cfg_sample_shift);
    text_len_reg    <= cfg_text_len;
    last_step_reg   <= text_len_reg - {{(ROW_W - 1) {1'b0}}, 1'b1};
  end

  // Finished samples wait here for a free event cycle
  wire                       cmp_valid;
  wire [          CMP_W-1:0] cmp_data;
  wire                       cmp_push_ready;
  wire [$clog2(SLOTS+1)-1:0] cmp_count;

  // Free slots: never-used slots first, then the free list
  reg  [           SLOT_W:0] fresh_reg;
  wire                       fresh_left = (fresh_reg != SLOT_COUNT);
  wire                       free_valid;
  wire [         SLOT_W-1:0] free_walk;
  wire                       free_push_ready;
  wire [$clog2(SLOTS+1)-1:0] free_count;
  wire                       done_pop;
  reg                        freed_reg;
  reg  [         SLOT_W-1:0] freed_walk_reg;
  wire [         DONE_W-1:0] done_data;

  // LF answers are registered on the way in
  reg                        ans_valid_reg;
  reg  [         SLOT_W-1:0] ans_walk_reg;
  reg  [          ROW_W-1:0] ans_row_reg;
  reg  [       STATUS_W-1:0] ans_status_reg;

  always @(posedge clk) begin
    if (!rst_n) ans_valid_reg <= 1'b0;
    else ans_valid_reg <= s_ans_valid;
  end

  always @(posedge clk) begin
    ans_walk_reg   <= s_ans_walk;
    ans_row_reg    <= s_ans_row;
    ans_status_reg <= s_ans_status;
  end

  // Event select: LF answer, then finished sample, then new walk
  reg               enable_reg;
  wire              take_answer = ans_valid_reg;
  wire              take_sample = !ans_valid_reg && cmp_valid;
  wire              slot_free = fresh_left || free_valid || freed_reg;
  wire              take_start = s_start_valid && s_start_ready;
  wire              take_freed = take_start && !fresh_left && !free_valid;
  wire              free_push = freed_reg && !take_freed;
  wire [SLOT_W-1:0] start_walk = fresh_left ? fresh_reg[SLOT_W-1:0] :
      (free_valid ? free_walk : freed_walk_reg);

  assign s_start_ready = enable_reg && !ans_valid_reg && !cmp_valid && slot_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg <= 1'b0;
      fresh_reg  <= {(SLOT_W + 1) {1'b0}};
    end else begin
      enable_reg <= 1'b1;
      if (take_start && fresh_left) fresh_reg <= fresh_reg + {{SLOT_W{1'b0}}, 1'b1};
    end
  end

  kn_fifo #(
      .WIDTH(CMP_W),
      .DEPTH(SLOTS)
  ) u_finished_samples (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_smp_valid),
      .s_ready(cmp_push_ready),
      .s_data ({s_smp_walk, s_smp_value, s_smp_status}),
      .m_valid(cmp_valid),
      .m_ready(take_sample),
      .m_data (cmp_data),
      .count  (cmp_count)
  );

  kn_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(SLOTS)
  ) u_free (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(free_push),
      .s_ready(free_push_ready),
      .s_data (freed_walk_reg),
      .m_valid(free_valid),
      .m_ready(take_start && !fresh_left && free_valid),
      .m_data (free_walk),
      .count  (free_count)
  );

  wire [SLOT_W-1:0] cmp_walk = cmp_data[CMP_W-1-:SLOT_W];
  wire [ROW_W-1:0] cmp_value = cmp_data[STATUS_W+:`KN_SAMPLE_W];
  wire [STATUS_W-1:0] cmp_status = cmp_data[0+:STATUS_W];

  // E1: the slot is being read
  reg e1_valid_reg;
  reg e1_answer_reg;
  reg e1_sample_reg;
  reg e1_start_reg;
  reg [SLOT_W-1:0] e1_walk_reg;
  reg [ROW_W-1:0] e1_row_reg;
  reg [STATUS_W-1:0] e1_status_reg;
  reg [INFO_W-1:0] e1_info_reg;

  wire e0_valid = take_answer || take_sample || take_start;
  wire [SLOT_W-1:0] e0_walk = take_answer ? ans_walk_reg : (take_sample ? cmp_walk : start_walk);
  wire [STATE_W-1:0] state_rdata;

  always @(posedge clk) begin
    if (!rst_n) e1_valid_reg <= 1'b0;
    else e1_valid_reg <= e0_valid;
  end

  always @(posedge clk) begin
    e1_answer_reg <= take_answer;
    e1_sample_reg <= take_sample;
    e1_start_reg <= !take_answer && !take_sample;
    e1_walk_reg <= e0_walk;
    e1_row_reg <= take_answer ? ans_row_reg : (take_sample ? cmp_value : s_start_row);
    e1_status_reg <= take_answer ? ans_status_reg : (take_sample ? cmp_status : `KN_ST_OK);
    e1_info_reg <= {
      s_start_epoch, s_start_ring, s_start_read, s_start_slot, s_start_occ, s_start_len
    };
  end

  // E2: the slot word is registered, and the row is classified
  reg e2_valid_reg;
  reg e2_answer_reg;
  reg e2_sample_reg;
  reg e2_start_reg;
  reg [SLOT_W-1:0] e2_walk_reg;
  reg [ROW_W-1:0] e2_row_reg;
  reg [STATUS_W-1:0] e2_status_reg;
  reg [INFO_W-1:0] e2_info_reg;
  reg [INFO_W-1:0] e2_state_info_reg;
  reg [ROW_W-1:0] e2_steps_reg;
  reg [ROW_W-1:0] e2_addend_reg;
  reg [ROW_W-1:0] e2_limit_reg;
  reg e2_sampled_reg;
  reg e2_primary_reg;

  always @(posedge clk) begin
    if (!rst_n) e2_valid_reg <= 1'b0;
    else e2_valid_reg <= e1_valid_reg;
  end

  always @(posedge clk) begin
    e2_answer_reg     <= e1_answer_reg;
    e2_sample_reg     <= e1_sample_reg;
    e2_start_reg      <= e1_start_reg;
    e2_walk_reg       <= e1_walk_reg;
    e2_row_reg        <= e1_row_reg;
    e2_status_reg     <= e1_status_reg;
    e2_info_reg       <= e1_info_reg;
    e2_state_info_reg <= state_rdata[ROW_W+:INFO_W];

    // Operands of the sum, selected here to keep the select off the adder
    e2_steps_reg      <= e1_start_reg ? {ROW_W{1'b0}} : state_rdata[ROW_W-1:0];
    e2_addend_reg     <= e1_sample_reg ? e1_row_reg : {ROW_W{1'b0}};
    e2_limit_reg      <= e1_answer_reg ? last_step_reg : text_len_reg;
    e2_sampled_reg    <= ((e1_row_reg[SHIFT_MASK_W-1:0] & sample_mask_reg) == {SHIFT_MASK_W{1'b0}});
    e2_primary_reg    <= (e1_row_reg == primary_reg);
  end

  // Decide
  //
  // A sampled row ends the walk before PRIMARY is looked at. A walk of a
  // dropped ring ends ABORTED here, at the event of its last answered read.
  // The limit is compared with the steps taken after this event: the stored
  // count plus one for an answer, so an answer compares with TEXT_LEN - 1.
  wire [INFO_W-1:0] info = e2_start_reg ? e2_info_reg : e2_state_info_reg;
  wire [`KN_RING_W-1:0] ring = info[INFO_RING+:`KN_RING_W];
  wire dropped = ring_drop[ring];
  wire failed = !e2_start_reg && (e2_status_reg != `KN_ST_OK);
  wire stop = dropped || failed;
  wire step_next = !stop && !e2_sample_reg && !e2_sampled_reg && !e2_primary_reg;
  wire exhausted = (e2_steps_reg == e2_limit_reg);
  wire runaway = step_next && exhausted;
  wire finish = stop || e2_sample_reg || (!e2_sampled_reg && e2_primary_reg) || runaway;
  wire want_sample = !stop && !e2_sample_reg && e2_sampled_reg;
  wire want_lf = step_next && !exhausted;
  wire [STATUS_W-1:0] status = dropped ? `KN_ST_ABORTED :
      (failed ? e2_status_reg : (runaway ? `KN_ST_FORMAT_ERROR : `KN_ST_OK));

  // SA = sample + steps, and an LF answer adds its step; the sum is split at bit 20
  wire [ROW_W-1:0] steps = e2_steps_reg;
  wire [ROW_W-1:0] addend = e2_addend_reg;
  wire [LOW_W:0] sum_low = {1'b0, steps[LOW_W-1:0]} + {1'b0, addend[LOW_W-1:0]} +
      {{LOW_W{1'b0}}, e2_answer_reg};

  // The high half is summed both ways here and picked by the low carry in
  // E3, because a carry chain there ran straight into the done queue.
  wire [HIGH_W-1:0] sum_high_plain = steps[ROW_W-1:LOW_W] + addend[ROW_W-1:LOW_W];

  reg e3_valid_reg;
  reg e3_write_reg;
  reg e3_finish_reg;
  reg e3_sample_reg;
  reg e3_lf_reg;
  reg [SLOT_W-1:0] e3_walk_reg;
  reg [ROW_W-1:0] e3_row_reg;
  reg [INFO_W-1:0] e3_info_reg;
  reg [STATUS_W-1:0] e3_status_reg;
  reg [LOW_W:0] e3_sum_low_reg;
  reg [HIGH_W-1:0] e3_sum_high_reg;
  reg [HIGH_W-1:0] e3_sum_high_carry_reg;

  always @(posedge clk) begin
    if (!rst_n) e3_valid_reg <= 1'b0;
    else e3_valid_reg <= e2_valid_reg;
  end

  always @(posedge clk) begin
    e3_write_reg       <= !e2_sample_reg;
    e3_finish_reg      <= finish;
    e3_sample_reg      <= want_sample;
    e3_lf_reg          <= want_lf;
    e3_walk_reg        <= e2_walk_reg;
    e3_row_reg         <= e2_row_reg;
    e3_info_reg        <= info;
    e3_status_reg      <= status;
    e3_sum_low_reg     <= sum_low;
    e3_sum_high_reg    <= sum_high_plain;
    e3_sum_high_carry_reg <= sum_high_plain + {{(HIGH_W - 1) {1'b0}}, 1'b1};
  end

  // E3: finish the sum, write the slot back and queue what comes next
  wire [HIGH_W-1:0] sum_high = e3_sum_low_reg[LOW_W] ? e3_sum_high_carry_reg : e3_sum_high_reg;
  wire [ROW_W-1:0] sum = {sum_high, e3_sum_low_reg[LOW_W-1:0]};
  wire [ROW_W-1:0] sa = (e3_status_reg == `KN_ST_OK) ? sum : {ROW_W{1'b0}};

  kn_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(SLOTS)
  ) u_state (
      .clk  (clk),
      .wen  (e3_valid_reg && e3_write_reg),
      .waddr(e3_walk_reg),
      .wdata({e3_info_reg, sum}),
      .ren  (e0_valid),
      .raddr(e0_walk),
      .rdata(state_rdata)
  );

  wire lf_push_ready;
  wire smp_push_ready;
  wire done_push_ready;
  wire [$clog2(SLOTS+1)-1:0] lf_count;
  wire [$clog2(SLOTS+1)-1:0] smp_count;
  wire [$clog2(SLOTS+1)-1:0] done_count;
  wire [REQ_W-1:0] lf_data;
  wire [REQ_W-1:0] smp_data;

  kn_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(SLOTS)
  ) u_lf_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(e3_valid_reg && e3_lf_reg),
      .s_ready(lf_push_ready),
      .s_data ({e3_walk_reg, e3_row_reg}),
      .m_valid(m_lf_valid),
      .m_ready(m_lf_ready),
      .m_data (lf_data),
      .count  (lf_count)
  );

  kn_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(SLOTS)
  ) u_sample_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(e3_valid_reg && e3_sample_reg),
      .s_ready(smp_push_ready),
      .s_data ({e3_walk_reg, e3_row_reg}),
      .m_valid(m_smp_valid),
      .m_ready(m_smp_ready),
      .m_data (smp_data),
      .count  (smp_count)
  );

  kn_fifo #(
      .WIDTH(DONE_W),
      .DEPTH(SLOTS)
  ) u_done_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(e3_valid_reg && e3_finish_reg),
      .s_ready(done_push_ready),
      .s_data({
        e3_walk_reg,
        e3_info_reg[INFO_EPOCH+:`KN_EPOCH_W],
        e3_info_reg[INFO_READ+:`KN_READ_IDX_W],
        e3_info_reg[INFO_SLOT+:`KN_REC_IDX_W],
        e3_info_reg[INFO_OCC+:`KN_LOC_COUNT_W],
        e3_info_reg[INFO_LEN+:`KN_LEN_W],
        sa,
        e3_status_reg
      }),
      .m_valid(m_done_valid),
      .m_ready(m_done_ready),
      .m_data(done_data),
      .count(done_count)
  );

  assign done_pop = m_done_valid && m_done_ready;

  // A slot is freed the cycle after its walk leaves, to keep the output
  // handshake off the free list and the slot count. A start in that cycle
  // takes it directly when the free list is empty.

  always @(posedge clk) begin
    if (!rst_n) freed_reg <= 1'b0;
    else freed_reg <= done_pop;
  end

  always @(posedge clk) begin
    freed_walk_reg <= done_data[DONE_W-1-:SLOT_W];
  end
  assign {m_lf_walk, m_lf_row} = lf_data;
  assign {m_smp_walk, m_smp_row} = smp_data;
  assign {m_done_epoch, m_done_read, m_done_slot, m_done_occ, m_done_len, m_done_sa, m_done_status} =
      done_data[DONE_W-SLOT_W-1:0];

  // Every queue holds one entry per slot at most, so their ready and count
  // outputs are only watched by the checker.
  wire unused_queues = &{1'b0, cmp_push_ready, cmp_count, free_push_ready, free_count, lf_push_ready,
                         smp_push_ready, done_push_ready, lf_count, smp_count, done_count};

  // Busy: slots taken and not yet freed
  reg [SLOT_W:0] active_reg;

  always @(posedge clk) begin
    if (!rst_n) active_reg <= {(SLOT_W + 1) {1'b0}};
    else active_reg <= active_reg + {{SLOT_W{1'b0}}, take_start} - {{SLOT_W{1'b0}}, freed_reg};
  end

  // Busy, one cycle late. It takes the walk started now as well, so that a
  // low busy still means no walk is open in that cycle.
  wire busy_next = (active_reg != {(SLOT_W + 1) {1'b0}}) || ans_valid_reg || take_start;
  reg  busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else busy_reg <= busy_next;
  end

  assign busy = busy_reg;

endmodule

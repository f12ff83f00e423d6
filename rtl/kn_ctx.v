// Search contexts: event pipeline, count and SMEM algorithms, interval lists
//
// Each context keeps its state, its read, its last step result and its
// interval list in RAMs. A six-stage pipeline takes one event a cycle (a
// start, a 12-mer return, a step return or a retry), registers its choice,
// reads the context's state, its read window and one list entry, lets
// kn_ctx_prep and kn_ctx_decide pick the next request and writes the state
// back, and kn_ctx_issue queues the request.
// A context has at most one event and one request in flight, so the pipeline
// needs no forwarding. Even and odd contexts take turns from cycle to cycle,
// so each one-port list bank sees its read and its write in different cycles.
// An event of a dropped ring becomes a retry of a parked ABORTED summary
// between stages 2 and 3, so the decision logic never sees the drop.
`include "kn_defs.vh"

module kn_ctx #(
    parameter CONTEXTS     = 512,
    parameter LIST_DEPTH   = 64,
    parameter RESEED_DEPTH = `KN_RESEED_DEPTH,
    parameter CTX_W        = $clog2(CONTEXTS)
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [       4*`KN_ROW_W-1:0] cfg_c_count,
    input  wire [         `KN_ROW_W-1:0] cfg_text_len,
    input  wire [         `KN_RINGS-1:0] ring_drop,
    // read start stream, one word of 32 bases a beat
    input  wire                          s_start_valid,
    output wire                          s_start_ready,
    input  wire [         `KN_JOB_W-1:0] s_start_job,
    input  wire [       `KN_EPOCH_W-1:0] s_start_epoch,
    input  wire [        `KN_RING_W-1:0] s_start_ring,
    input  wire [    `KN_READ_IDX_W-1:0] s_start_read,
    input  wire [         `KN_LEN_W-1:0] s_start_len,
    input  wire [      `KN_MINLEN_W-1:0] s_start_minlen,
    input  wire [         `KN_CAP_W-1:0] s_start_cap,
    input  wire [  `KN_RESEED_LEN_W-1:0] s_start_reseed_len,
    input  wire [`KN_RESEED_WIDTH_W-1:0] s_start_reseed_width,
    input  wire [    `KN_WORD_IDX_W-1:0] s_start_word,
    input  wire                          s_start_last,
    input  wire [        `KN_WORD_W-1:0] s_start_bases,
    input  wire [    `KN_WORD_BASES-1:0] s_start_nmask,
    output wire [               CTX_W:0] free_count,
    // 12-mer lookups
    output wire                          m_kmer_valid,
    input  wire                          m_kmer_ready,
    output wire [             CTX_W-1:0] m_kmer_ctx,
    output wire [        `KN_KMER_W-1:0] m_kmer_value,
    input  wire                          s_kret_valid,
    output wire                          s_kret_ready,
    input  wire [             CTX_W-1:0] s_kret_ctx,
    input  wire [         `KN_IVL_W-1:0] s_kret_ivl,
    input  wire [      `KN_STATUS_W-1:0] s_kret_status,
    // extension steps
    output wire                          m_step_valid,
    input  wire                          m_step_ready,
    output wire [             CTX_W-1:0] m_step_ctx,
    output wire                          m_step_dir,
    output wire [         `KN_SYM_W-1:0] m_step_sym,
    output wire [         `KN_IVL_W-1:0] m_step_ivl,
    // step results, one lane per context parity, never stalled
    input  wire [                   1:0] s_res_valid,
    input  wire [           2*CTX_W-1:0] s_res_ctx,
    input  wire [       2*`KN_IVL_W-1:0] s_res_ivl,
    input  wire [    2*`KN_STATUS_W-1:0] s_res_status,
    // read summaries
    output wire                          m_sum_valid,
    input  wire                          m_sum_ready,
    output wire [       `KN_EPOCH_W-1:0] m_sum_epoch,
    output wire [    `KN_READ_IDX_W-1:0] m_sum_read,
    output wire [      `KN_STATUS_W-1:0] m_sum_status,
    output wire [        `KN_FLAG_W-1:0] m_sum_flags,
    output wire [ `KN_SUM_PAYLOAD_W-1:0] m_sum_payload,
    output wire [  $clog2(CONTEXTS)-1:0] m_sum_ctx,
    // SMEM records
    output wire                          m_rec_valid,
    input  wire                          m_rec_ready,
    output wire [       `KN_EPOCH_W-1:0] m_rec_epoch,
    output wire [      `KN_RECORD_W-1:0] m_rec_data,
    output wire [  $clog2(CONTEXTS)-1:0] m_rec_ctx,
    input  wire                          summary_taken,
    input  wire [             CTX_W-1:0] summary_taken_ctx,
    output wire                          busy
);

  localparam HALF = CONTEXTS / 2;
  localparam HALF_W = CTX_W - 1;
  localparam LIST_W = $clog2(LIST_DEPTH);
  localparam RESULT_W = `KN_STATUS_W + `KN_IVL_W;
  localparam LIST_ENTRY_W = `KN_LEN_W + `KN_IVL_W;
  localparam [CTX_W:0] CONTEXT_COUNT = CONTEXTS[CTX_W:0];

  // Read fields that a context keeps for its whole life
  localparam INFO_W = `KN_JOB_W + `KN_EPOCH_W + `KN_RING_W + `KN_READ_IDX_W + `KN_LEN_W +
      `KN_MINLEN_W + `KN_CAP_W + `KN_RESEED_LEN_W + `KN_RESEED_WIDTH_W;
  localparam START_W = `KN_KMER_W + INFO_W + CTX_W;
  localparam INFO_RING = `KN_JOB_W + `KN_EPOCH_W;
  localparam PREP_W = 3 + 3 * `KN_SYM_W + `KN_KMER_W + 1 + `KN_SYM_W + 1 + `KN_SYM_W + 5 + 3 + 3 + 16 +
      1 + 3 + 1 + LIST_W * 2 + 1 + 3 * `KN_LEN_W + 3 * LIST_W + 1 + `KN_LEN_W + `KN_RESEED_WIDTH_W +
      2 * `KN_MIN_SIZE_W;

  // Context state, laid out by kn_ctx_decide; the re-seed fields and the
  // pending store sit above the first round's fields
  localparam PENDING_COUNT_W = $clog2(RESEED_DEPTH + 1);
  localparam PENDING_ENTRY_W = `KN_LEN_W + `KN_RESEED_WIDTH_W;
  localparam RESEED_STATE_W = 3 + `KN_MIN_SIZE_W + `KN_LEN_W + PENDING_COUNT_W +
      RESEED_DEPTH * PENDING_ENTRY_W;
  localparam STATE_W = INFO_W + 3 + 3 + `KN_LEN_W + 1 + `KN_SYM_W + `KN_KMER_W + `KN_STATUS_W +
      `KN_IVL_W + (LIST_W + 1) + 4 * `KN_LEN_W + 3 * LIST_W + 1 + `KN_ROW_W + 1 + `KN_LEN_W +
      `KN_IVL_W + `KN_LEN_W + `KN_LEN_W + 16 + 3 + RESEED_STATE_W;

  // Event kinds
  localparam [1:0] EVENT_KRET = 2'd0;
  localparam [1:0] EVENT_START = 2'd2;
  localparam [1:0] EVENT_RETRY = 2'd3;

  genvar bank;

  // Dropped rings
  reg [`KN_RINGS-1:0] drop_reg;

  always @(posedge clk) begin
    if (!rst_n) drop_reg <= {`KN_RINGS{1'b0}};
    else drop_reg <= ring_drop;
  end

  // Context allocation
  //
  // Contexts never used since reset come from a counter, freed ones from the
  // free queue, so the queue needs no filling after reset. One freed context
  // waits in a register, so the start handshake never reaches the queue's
  // pop logic.
  //
  // A context is freed when the result writer has taken its summary, not
  // when the summary leaves here. The result writer counts a read's records
  // per context until the summary, so a record of the context's next read
  // must not reach it first, and the summary can wait for a long time behind
  // locate records.
  reg in_read_reg;
  reg [CTX_W-1:0] start_ctx_reg;
  reg [`KN_WORD_W-1:0] previous_bases_reg;
  reg [CTX_W:0] fresh_reg;
  wire free_valid;
  wire [CTX_W-1:0] free_ctx;
  wire [CTX_W:0] free_queue_count;
  wire free_queue_ready;
  wire start_queue_ready;
  wire summary_done;
  wire [CTX_W-1:0] summary_ctx;

  reg spare_valid_reg;
  reg [CTX_W-1:0] spare_ctx_reg;

  wire fresh_left = (fresh_reg != CONTEXT_COUNT);
  wire context_available = fresh_left || spare_valid_reg;
  wire start_beat = s_start_valid && s_start_ready;
  wire allocate = start_beat && !in_read_reg;
  wire spare_take = allocate && !fresh_left;
  wire free_pop = free_valid && !spare_valid_reg;
  wire [        CTX_W-1:0] beat_ctx = in_read_reg ? start_ctx_reg :
      fresh_left ? fresh_reg[CTX_W-1:0] : spare_ctx_reg;

  assign s_start_ready = start_queue_ready && (in_read_reg || context_available);
  assign free_count = (CONTEXT_COUNT - fresh_reg) + free_queue_count +
      {{CTX_W{1'b0}}, spare_valid_reg};

  always @(posedge clk) begin
    if (!rst_n) spare_valid_reg <= 1'b0;
    else if (free_pop) spare_valid_reg <= 1'b1;
    else if (spare_take) spare_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (free_pop) spare_ctx_reg <= free_ctx;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_read_reg <= 1'b0;
      fresh_reg   <= {(CTX_W + 1) {1'b0}};
    end else begin
      if (start_beat) in_read_reg <= !s_start_last;
      if (allocate && fresh_left) fresh_reg <= fresh_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (allocate) start_ctx_reg <= beat_ctx;
    if (start_beat) previous_bases_reg <= s_start_bases;
  end

  kn_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(CONTEXTS)
  ) free_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(summary_taken),
      .s_ready(free_queue_ready),
      .s_data (summary_taken_ctx),
      .m_valid(free_valid),
      .m_ready(free_pop),
      .m_data (free_ctx),
      .count  (free_queue_count)
  );

  // Last twelve bases of a count pattern, from the final beat and the one before it
  wire [`KN_LEN_W-1:0] last_base_index = s_start_len - 1'b1;
  wire [5:0] window_start = {1'b0, last_base_index[4:0]} + 6'd21;
  wire [`KN_WORD_W-1:0] earlier_bases = (s_start_word == {`KN_WORD_IDX_W{1'b0}}) ?
      {`KN_WORD_W{1'b0}} : previous_bases_reg;
  wire [2*`KN_WORD_W-1:0] tail_window = {s_start_bases, earlier_bases} >> {window_start, 1'b0};
  reg [`KN_KMER_W-1:0] start_kmer;
  integer base;

  always @* begin
    for (base = 0; base < `KN_KMER_LEN; base = base + 1) begin
      start_kmer[2*(`KN_KMER_LEN-1-base)+:2] = tail_window[2*base+:2];
    end
  end

  // Started reads waiting for their first event
  wire start_valid;
  wire start_pop;
  wire [START_W-1:0] start_head;
  wire [2:0] start_queue_count;
  wire [INFO_W-1:0] beat_info = {
    s_start_reseed_width,
    s_start_reseed_len,
    s_start_cap,
    s_start_minlen,
    s_start_len,
    s_start_read,
    s_start_ring,
    s_start_epoch,
    s_start_job
  };

  kn_fifo #(
      .WIDTH(START_W),
      .DEPTH(4)
  ) start_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(start_beat && s_start_last),
      .s_ready(start_queue_ready),
      .s_data ({start_kmer, beat_info, beat_ctx}),
      .m_valid(start_valid),
      .m_ready(start_pop),
      .m_data (start_head),
      .count  (start_queue_count)
  );

  // 12-mer returns, in one queue per context parity, so an event's request
  // comes straight from a queue's valid flop
  wire [           1:0] kret_valid;
  wire [           1:0] kret_pop;
  wire [           1:0] kret_ready;
  wire [   2*CTX_W-1:0] kret_ctx;
  wire [2*RESULT_W-1:0] kret_result;

  assign s_kret_ready = kret_ready[s_kret_ctx[0]];

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_kret
      wire [1:0] kret_queue_count;

      // Occupancy is not needed
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_kret = &{1'b0, kret_queue_count};
      /* verilator lint_on UNUSEDSIGNAL */

      kn_fifo #(
          .WIDTH(CTX_W + RESULT_W),
          .DEPTH(2)
      ) kret_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_kret_valid && (s_kret_ctx[0] == bank)),
          .s_ready(kret_ready[bank]),
          .s_data ({s_kret_status, s_kret_ivl, s_kret_ctx}),
          .m_valid(kret_valid[bank]),
          .m_ready(kret_pop[bank]),
          .m_data ({kret_result[bank*RESULT_W+:RESULT_W], kret_ctx[bank*CTX_W+:CTX_W]}),
          .count  (kret_queue_count)
      );
    end
  endgenerate

  // Per-parity results and lists
  wire [               1:0] lane_valid;
  wire [               1:0] retry_valid;
  wire [               1:0] retry_push;
  wire                      retry_pending;
  wire [    2*RESULT_W-1:0] result_word;
  wire [2*LIST_ENTRY_W-1:0] list_word;

  wire                      pick_valid;
  wire [         CTX_W-1:0] pick_ctx;
  reg                       s1_valid_reg;
  reg  [         CTX_W-1:0] s1_ctx_reg;
  reg                       s2_valid_reg;
  reg  [         CTX_W-1:0] s2_ctx_reg;
  reg                       s2_list_read_reg;
  reg  [        LIST_W-1:0] s2_list_index_reg;
  reg                       s3_valid_reg;
  reg  [         CTX_W-1:0] s3_ctx_reg;
  reg                       s4_valid_reg;
  reg  [         CTX_W-1:0] s4_ctx_reg;
  reg                       list_write_reg;
  reg  [         CTX_W-1:0] list_write_ctx_reg;
  reg  [        LIST_W-1:0] list_write_index_reg;
  reg  [  LIST_ENTRY_W-1:0] list_write_entry_reg;
  wire                      list_read;
  wire [        LIST_W-1:0] list_read_index;
  wire                      list_write;
  wire [        LIST_W-1:0] list_write_index;
  wire [  LIST_ENTRY_W-1:0] list_write_entry;
  wire                      parity;
  wire                      self_event;
  wire                      event_valid;
  wire [               1:0] event_kind;
  wire [         CTX_W-1:0] event_ctx;

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire [HALF_W-1:0] response_half = s_res_ctx[bank*CTX_W+1+:HALF_W];
      wire bank_read = s2_valid_reg && s2_list_read_reg && (s2_ctx_reg[0] == bank);
      wire bank_write = list_write_reg && (list_write_ctx_reg[0] == bank);

      kn_ram_1r1w #(
          .WIDTH(RESULT_W),
          .DEPTH(HALF)
      ) result_bank (
          .clk(clk),
          .wen(s_res_valid[bank]),
          .waddr(response_half),
          .wdata({
            s_res_status[bank*`KN_STATUS_W+:`KN_STATUS_W], s_res_ivl[bank*`KN_IVL_W+:`KN_IVL_W]
          }),
          .ren(pick_valid && (pick_ctx[0] == bank)),
          .raddr(pick_ctx[CTX_W-1:1]),
          .rdata(result_word[bank*RESULT_W+:RESULT_W])
      );

      // The read (stage 2) and the registered write (stage 5) are three
      // cycles apart, so they are always on opposite parities
      kn_ram_1rw #(
          .WIDTH(LIST_ENTRY_W),
          .DEPTH(HALF * LIST_DEPTH)
      ) list_bank (
          .clk(clk),
          .en(bank_read || bank_write),
          .we(bank_write),
          .addr (bank_write ? {list_write_ctx_reg[CTX_W-1:1], list_write_index_reg} :
                              {s2_ctx_reg[CTX_W-1:1], s2_list_index_reg}),
          .wdata(list_write_entry_reg),
          .rdata(list_word[bank*LIST_ENTRY_W+:LIST_ENTRY_W])
      );
    end
  endgenerate

  // Stage 0: event queues and the pick
  wire [         1:0] pick_kind;
  wire [RESULT_W-1:0] pick_kret;
  wire [ START_W-1:0] pick_start;

  kn_ctx_event #(
      .CONTEXTS(CONTEXTS),
      .CTX_W   (CTX_W),
      .RESULT_W(RESULT_W),
      .START_W (START_W)
  ) event_pick (
      .clk          (clk),
      .rst_n        (rst_n),
      .kret_valid   (kret_valid),
      .kret_pop     (kret_pop),
      .kret_ctx     (kret_ctx),
      .kret_result  (kret_result),
      .start_valid  (start_valid),
      .start_pop    (start_pop),
      .start_head   (start_head),
      .s_res_valid  (s_res_valid),
      .s_res_ctx    (s_res_ctx),
      .self_event   (self_event),
      .self_ctx     (s4_ctx_reg),
      .retry_push   (retry_push),
      .retry_pending(retry_pending),
      .lane_valid   (lane_valid),
      .retry_valid  (retry_valid),
      .parity       (parity),
      .event_valid  (event_valid),
      .event_kind   (event_kind),
      .event_ctx    (event_ctx),
      .pick_valid   (pick_valid),
      .pick_kind    (pick_kind),
      .pick_ctx     (pick_ctx),
      .pick_kret    (pick_kret),
      .pick_start   (pick_start)
  );

  // Read store
  wire [`KN_WORD_IDX_W-1:0] s1_word_index;
  wire [2*`KN_WORD_W-1:0] s3_window_bases;
  wire [2*`KN_WORD_BASES-1:0] s3_window_nmask;

  kn_ctx_read #(
      .CONTEXTS(CONTEXTS),
      .CTX_W   (CTX_W)
  ) read_store (
      .clk            (clk),
      .write          (start_beat),
      .write_ctx      (beat_ctx),
      .write_word     (s_start_word),
      .write_bases    (s_start_bases),
      .write_nmask    (s_start_nmask),
      .pick_valid     (pick_valid),
      .pick_ctx       (pick_ctx),
      .s1_valid       (s1_valid_reg),
      .s1_word_index  (s1_word_index),
      .s2_valid       (s2_valid_reg),
      .s3_window_bases(s3_window_bases),
      .s3_window_nmask(s3_window_nmask)
  );

  // Context state. The write is registered after stage 3, so the decision
  // ends at flops rather than at the RAM's data pins. A context's next read
  // of its state comes at least two cycles after that write.
  wire               state_write;
  wire [STATE_W-1:0] state_write_word;
  wire [STATE_W-1:0] state_word;
  reg                state_write_reg;
  reg  [  CTX_W-1:0] state_ctx_reg;
  reg  [STATE_W-1:0] state_word_reg;

  always @(posedge clk) begin
    if (!rst_n) state_write_reg <= 1'b0;
    else state_write_reg <= state_write;
  end

  always @(posedge clk) begin
    state_ctx_reg  <= s4_ctx_reg;
    state_word_reg <= state_write_word;
  end

  kn_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(CONTEXTS)
  ) state_store (
      .clk  (clk),
      .wen  (state_write_reg),
      .waddr(state_ctx_reg),
      .wdata(state_word_reg),
      .ren  (pick_valid),
      .raddr(pick_ctx),
      .rdata(state_word)
  );

  // Read stage to stage 1
  reg [         1:0] s1_kind_reg;
  reg [RESULT_W-1:0] s1_kret_reg;
  reg [ START_W-1:0] s1_start_reg;

  always @(posedge clk) begin
    if (!rst_n) s1_valid_reg <= 1'b0;
    else s1_valid_reg <= pick_valid;
  end

  always @(posedge clk) begin
    if (pick_valid) begin
      s1_kind_reg  <= pick_kind;
      s1_ctx_reg   <= pick_ctx;
      s1_kret_reg  <= pick_kret;
      s1_start_reg <= pick_start;
    end
  end

  // Stage 1: the state is out, find the window and the list entry
  // Ring of the event, from the start record or the stored read fields
  wire [`KN_RING_W-1:0] s1_ring = (s1_kind_reg == EVENT_START) ?
      s1_start_reg[CTX_W+INFO_RING+:`KN_RING_W] : state_word[INFO_RING+:`KN_RING_W];

  // Stage 1 to 2
  reg [1:0] s2_kind_reg;
  reg s2_drop_reg;
  reg [STATE_W-1:0] s2_state_reg;
  reg [RESULT_W-1:0] s2_result_reg;
  reg [RESULT_W-1:0] s2_kret_reg;
  reg [START_W-1:0] s2_start_reg;

  always @(posedge clk) begin
    if (!rst_n) s2_valid_reg <= 1'b0;
    else s2_valid_reg <= s1_valid_reg;
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_kind_reg <= s1_kind_reg;
      s2_drop_reg <= drop_reg[s1_ring];
      s2_ctx_reg <= s1_ctx_reg;
      s2_state_reg <= state_word;
      s2_result_reg       <= s1_ctx_reg[0] ? result_word[2*RESULT_W-1:RESULT_W] :
          result_word[RESULT_W-1:0];
      s2_kret_reg <= s1_kret_reg;
      s2_start_reg <= s1_start_reg;
      s2_list_read_reg <= list_read;
      s2_list_index_reg <= list_read_index;
    end
  end

  // Stage 2 to 3; a dropped read goes on as a retry of its parked summary
  wire [INFO_W-1:0] s2_info = (s2_kind_reg == EVENT_START) ? s2_start_reg[CTX_W+:INFO_W] :
      s2_state_reg[INFO_W-1:0];
  wire [STATE_W-1:0] abort_state;
  reg [1:0] s3_kind_reg;
  reg [STATE_W-1:0] s3_state_reg;
  reg [RESULT_W-1:0] s3_result_reg;
  reg [RESULT_W-1:0] s3_kret_reg;
  reg [START_W-1:0] s3_start_reg;

  always @(posedge clk) begin
    if (!rst_n) s3_valid_reg <= 1'b0;
    else s3_valid_reg <= s2_valid_reg;
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_kind_reg   <= s2_drop_reg ? EVENT_RETRY : s2_kind_reg;
      s3_ctx_reg    <= s2_ctx_reg;
      s3_state_reg  <= s2_drop_reg ? abort_state : s2_state_reg;
      s3_result_reg <= s2_result_reg;
      s3_kret_reg   <= s2_kret_reg;
      s3_start_reg  <= s2_start_reg;
    end
  end

  // Stage 3: the window, the list entry and the response are reduced to the
  // few values the decision needs, and registered with the list entry, so
  // the output multiplexers of the RAM tiles stay off the decision
  wire [STATE_W-1:0] s3_state;
  wire [PREP_W-1:0] s3_prep;
  wire [RESULT_W-1:0] s3_response = (s3_kind_reg == EVENT_KRET) ? s3_kret_reg : s3_result_reg;
  wire [LIST_ENTRY_W-1:0] s3_list_entry = s3_ctx_reg[0] ? list_word[2*LIST_ENTRY_W-1:LIST_ENTRY_W] :
      list_word[LIST_ENTRY_W-1:0];
  reg [STATE_W-1:0] s4_state_reg;
  reg [RESULT_W-1:0] s4_response_reg;
  reg [LIST_ENTRY_W-1:0] s4_list_entry_reg;
  reg [PREP_W-1:0] s4_prep_reg;

  always @(posedge clk) begin
    if (!rst_n) s4_valid_reg <= 1'b0;
    else s4_valid_reg <= s3_valid_reg;
  end

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      s4_ctx_reg <= s3_ctx_reg;
      s4_state_reg <= s3_state;
      s4_response_reg <= s3_response;
      s4_list_entry_reg <= s3_list_entry;
      s4_prep_reg <= s3_prep;
    end
  end

  // Stage 4: decide and write back
  wire kmer_ready;
  wire step_ready;
  wire summary_ready;
  wire record_ready;
  wire records_drained;
  wire issue_kmer;
  wire issue_step;
  wire issue_summary;
  wire issue_record;
  wire issue_holding;
  wire [4*`KN_IVL_W-1:0] one_base;

  kn_ctx_prep #(
      .LIST_DEPTH  (LIST_DEPTH),
      .LIST_W      (LIST_W),
      .RESEED_DEPTH(RESEED_DEPTH),
      .INFO_W      (INFO_W),
      .STATE_W     (STATE_W),
      .PREP_W      (PREP_W)
  ) prep (
      .clk(clk),
      .cfg_c_count(cfg_c_count),
      .cfg_text_len(cfg_text_len),
      .one_base(one_base),
      .s1_kind(s1_kind_reg),
      .s1_state(state_word),
      .s1_word_index(s1_word_index),
      .s1_list_read(list_read),
      .s1_list_index(list_read_index),
      .abort_info(s2_info),
      .abort_state(abort_state),
      .s3_kind(s3_kind_reg),
      .s3_response_status(s3_response[RESULT_W-1-:`KN_STATUS_W]),
      .s3_start_info(s3_start_reg[CTX_W+:INFO_W]),
      .s3_start_kmer(s3_start_reg[START_W-1-:`KN_KMER_W]),
      .s3_stored_state(s3_state_reg),
      .s3_state(s3_state),
      .s3_response_ivl(s3_response[`KN_IVL_W-1:0]),
      .s3_window_bases(s3_window_bases),
      .s3_window_nmask(s3_window_nmask),
      .s3_list_entry(s3_list_entry),
      .s3_prep(s3_prep)
  );

  kn_ctx_decide #(
      .LIST_DEPTH  (LIST_DEPTH),
      .LIST_W      (LIST_W),
      .RESEED_DEPTH(RESEED_DEPTH),
      .INFO_W      (INFO_W),
      .STATE_W     (STATE_W),
      .PREP_W      (PREP_W)
  ) decide (
      .valid           (s4_valid_reg),
      .state           (s4_state_reg),
      .response_ivl    (s4_response_reg[`KN_IVL_W-1:0]),
      .response_status (s4_response_reg[RESULT_W-1-:`KN_STATUS_W]),
      .prep            (s4_prep_reg),
      .list_entry      (s4_list_entry_reg),
      .one_base        (one_base),
      .kmer_ready      (kmer_ready),
      .step_ready      (step_ready),
      .summary_ready   (summary_ready),
      .record_ready    (record_ready),
      .records_drained (records_drained),
      .next_state      (state_write_word),
      .issue_kmer      (issue_kmer),
      .issue_step      (issue_step),
      .issue_summary   (issue_summary),
      .issue_record    (issue_record),
      .self_event      (self_event),
      .list_write      (list_write),
      .list_write_index(list_write_index),
      .list_write_entry(list_write_entry)
  );

  assign state_write = s4_valid_reg;
  // List writes are registered like the state write
  always @(posedge clk) begin
    if (!rst_n) list_write_reg <= 1'b0;
    else list_write_reg <= s4_valid_reg && list_write;
  end

  always @(posedge clk) begin
    list_write_ctx_reg   <= s4_ctx_reg;
    list_write_index_reg <= list_write_index;
    list_write_entry_reg <= list_write_entry;
  end

  // Requests out, from the registered new state
  kn_ctx_issue #(
      .CTX_W       (CTX_W),
      .LIST_W      (LIST_W),
      .RESEED_DEPTH(RESEED_DEPTH),
      .INFO_W      (INFO_W),
      .STATE_W     (STATE_W)
  ) issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .issue_kmer     (issue_kmer),
      .issue_step     (issue_step),
      .issue_summary  (issue_summary),
      .issue_record   (issue_record),
      .kmer_ready     (kmer_ready),
      .step_ready     (step_ready),
      .summary_ready  (summary_ready),
      .record_ready   (record_ready),
      .records_drained(records_drained),
      .holding        (issue_holding),
      .ctx            (state_ctx_reg),
      .held_state     (state_word_reg),
      .m_kmer_valid   (m_kmer_valid),
      .m_kmer_ready   (m_kmer_ready),
      .m_kmer_ctx     (m_kmer_ctx),
      .m_kmer_value   (m_kmer_value),
      .m_step_valid   (m_step_valid),
      .m_step_ready   (m_step_ready),
      .m_step_ctx     (m_step_ctx),
      .m_step_dir     (m_step_dir),
      .m_step_sym     (m_step_sym),
      .m_step_ivl     (m_step_ivl),
      .m_sum_valid    (m_sum_valid),
      .m_sum_ready    (m_sum_ready),
      .m_sum_epoch    (m_sum_epoch),
      .m_sum_read     (m_sum_read),
      .m_sum_status   (m_sum_status),
      .m_sum_flags    (m_sum_flags),
      .m_sum_payload  (m_sum_payload),
      .m_sum_ctx      (summary_ctx),
      .m_rec_valid    (m_rec_valid),
      .m_rec_ready    (m_rec_ready),
      .m_rec_epoch    (m_rec_epoch),
      .m_rec_data     (m_rec_data),
      .m_rec_ctx      (m_rec_ctx)
  );

  assign summary_done = m_sum_valid && m_sum_ready;
  assign m_sum_ctx = summary_ctx;

  // Free queue space is implied by the context count; occupancies are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = &{1'b0, free_queue_ready, start_queue_count, s_res_ctx[CTX_W], s_res_ctx[0],
      last_base_index[`KN_LEN_W-1:5], s3_start_reg[CTX_W-1:0]};

  // Seen by the bound checker and the testbench probe only
  wire unused_event = &{1'b0, retry_push, parity, event_valid, event_kind, event_ctx, summary_done};
  /* verilator lint_on UNUSEDSIGNAL */

  // Busy, one cycle late. A start beat counts as busy in its own cycle,
  // because the context it wakes is still free until the next one.
  wire busy_next = (free_count != CONTEXT_COUNT) || start_valid || start_beat || (|kret_valid) ||
      (|lane_valid) || (|retry_valid) || pick_valid || s1_valid_reg || s2_valid_reg ||
      s3_valid_reg || s4_valid_reg || list_write_reg || state_write_reg || retry_pending ||
      issue_holding;
  reg busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else busy_reg <= busy_next;
  end

  assign busy = busy_reg;

endmodule

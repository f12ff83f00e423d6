// Search contexts: event pipeline, count and SMEM algorithms, interval lists
//
// Each context keeps its state, its read, its last step result and its
// interval list in RAMs. A six-stage pipeline takes one event a cycle (a
// start, a 12-mer return, a step return or a retry), registers its choice,
// reads the context's state, its read window and one list entry, lets
// kn_ctx_decide pick the next request and writes the state back.
// A context has at most one event and one request in flight, so the pipeline
// needs no forwarding. Even and odd contexts take turns from cycle to cycle,
// so each one-port list bank sees its read and its write in different cycles.
// An event of a dropped ring becomes a retry of a parked ABORTED summary
// between stages 2 and 3, so the decision logic never sees the drop.
`include "kn_defs.vh"

module kn_ctx #(
    parameter CONTEXTS   = 512,
    parameter LIST_DEPTH = 64,
    parameter CTX_W      = $clog2(CONTEXTS)
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [      4*`KN_ROW_W-1:0] cfg_c_count,
    input  wire [        `KN_ROW_W-1:0] cfg_text_len,
    input  wire [        `KN_RINGS-1:0] ring_drop,
    // read start stream, one word of 32 bases a beat
    input  wire                         s_start_valid,
    output wire                         s_start_ready,
    input  wire [        `KN_JOB_W-1:0] s_start_job,
    input  wire [      `KN_EPOCH_W-1:0] s_start_epoch,
    input  wire [       `KN_RING_W-1:0] s_start_ring,
    input  wire [   `KN_READ_IDX_W-1:0] s_start_read,
    input  wire [        `KN_LEN_W-1:0] s_start_len,
    input  wire [     `KN_MINLEN_W-1:0] s_start_minlen,
    input  wire [        `KN_CAP_W-1:0] s_start_cap,
    input  wire [   `KN_WORD_IDX_W-1:0] s_start_word,
    input  wire                         s_start_last,
    input  wire [       `KN_WORD_W-1:0] s_start_bases,
    input  wire [   `KN_WORD_BASES-1:0] s_start_nmask,
    output wire [              CTX_W:0] free_count,
    // 12-mer lookups
    output wire                         m_kmer_valid,
    input  wire                         m_kmer_ready,
    output wire [            CTX_W-1:0] m_kmer_ctx,
    output wire [       `KN_KMER_W-1:0] m_kmer_value,
    input  wire                         s_kret_valid,
    output wire                         s_kret_ready,
    input  wire [            CTX_W-1:0] s_kret_ctx,
    input  wire [        `KN_IVL_W-1:0] s_kret_ivl,
    input  wire [     `KN_STATUS_W-1:0] s_kret_status,
    // extension steps
    output wire                         m_step_valid,
    input  wire                         m_step_ready,
    output wire [            CTX_W-1:0] m_step_ctx,
    output wire                         m_step_dir,
    output wire [        `KN_SYM_W-1:0] m_step_sym,
    output wire [        `KN_IVL_W-1:0] m_step_ivl,
    // step results, one lane per context parity, never stalled
    input  wire [                  1:0] s_res_valid,
    input  wire [          2*CTX_W-1:0] s_res_ctx,
    input  wire [      2*`KN_IVL_W-1:0] s_res_ivl,
    input  wire [   2*`KN_STATUS_W-1:0] s_res_status,
    // read summaries
    output wire                         m_sum_valid,
    input  wire                         m_sum_ready,
    output wire [      `KN_EPOCH_W-1:0] m_sum_epoch,
    output wire [   `KN_READ_IDX_W-1:0] m_sum_read,
    output wire [     `KN_STATUS_W-1:0] m_sum_status,
    output wire [       `KN_FLAG_W-1:0] m_sum_flags,
    output wire [`KN_SUM_PAYLOAD_W-1:0] m_sum_payload,
    output wire [ $clog2(CONTEXTS)-1:0] m_sum_ctx,
    // SMEM records
    output wire                         m_rec_valid,
    input  wire                         m_rec_ready,
    output wire [      `KN_EPOCH_W-1:0] m_rec_epoch,
    output wire [     `KN_RECORD_W-1:0] m_rec_data,
    output wire [ $clog2(CONTEXTS)-1:0] m_rec_ctx,
    output wire                         busy
);

  localparam HALF = CONTEXTS / 2;
  localparam HALF_W = CTX_W - 1;
  localparam LIST_W = $clog2(LIST_DEPTH);
  localparam READ_BANK_WORDS = `KN_READ_WORDS / 2;
  localparam READ_DEPTH = CONTEXTS * READ_BANK_WORDS;
  localparam READ_PAIRS = 1 << (`KN_WORD_IDX_W - 1);
  localparam READ_ADDR_W = $clog2(READ_DEPTH);
  localparam READ_ENTRY_W = `KN_WORD_BASES + `KN_WORD_W;
  localparam RESULT_W = `KN_STATUS_W + `KN_IVL_W;
  localparam LIST_ENTRY_W = `KN_LEN_W + `KN_IVL_W;
  localparam [CTX_W:0] CONTEXT_COUNT = CONTEXTS[CTX_W:0];
  localparam [`KN_WORD_IDX_W-1:0] LAST_WORD = `KN_READ_WORDS - 1;

  // Read fields that a context keeps for its whole life
  localparam INFO_W = `KN_JOB_W + `KN_EPOCH_W + `KN_RING_W + `KN_READ_IDX_W + `KN_LEN_W +
      `KN_MINLEN_W + `KN_CAP_W;
  localparam START_W = `KN_KMER_W + INFO_W + CTX_W;
  localparam INFO_RING = `KN_JOB_W + `KN_EPOCH_W;
  localparam PREP_W = 3 + 3 * `KN_SYM_W + `KN_KMER_W + 1 + `KN_SYM_W + 1 + `KN_SYM_W + 5 + 3 + 3 + 16 +
      1 + 3 + 1 + LIST_W * 2 + 1 + 3 * `KN_LEN_W + 3 * LIST_W;

  // Context state, laid out by kn_ctx_decide
  localparam STATE_W = INFO_W + 3 + 3 + `KN_LEN_W + 1 + `KN_SYM_W + `KN_KMER_W + `KN_STATUS_W +
      `KN_IVL_W + (LIST_W + 1) + 4 * `KN_LEN_W + 3 * LIST_W + 1 + `KN_ROW_W + 1 + `KN_LEN_W +
      `KN_IVL_W + `KN_LEN_W + `KN_LEN_W + 16 + 3;

  // Event kinds, in the order of the arbiter's inputs
  localparam [1:0] EVENT_KRET = 2'd0;
  localparam [1:0] EVENT_STEP = 2'd1;
  localparam [1:0] EVENT_START = 2'd2;
  localparam [1:0] EVENT_RETRY = 2'd3;

  localparam STEP_REQUEST_W = CTX_W + 1 + `KN_SYM_W + `KN_IVL_W;
  localparam SUMMARY_W = CTX_W + `KN_EPOCH_W + `KN_READ_IDX_W + `KN_STATUS_W + `KN_FLAG_W +
      `KN_SUM_PAYLOAD_W;
  localparam RECORD_W = `KN_EPOCH_W + `KN_RECORD_W + CTX_W;
  localparam QUEUE_DEPTH = 2;
  localparam QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam STEP_QUEUE_DEPTH = 2;
  localparam STEP_COUNT_W = $clog2(STEP_QUEUE_DEPTH + 1) + 1;

  genvar bank;

  // Slot parity, even contexts in even cycles
  reg parity_reg;

  always @(posedge clk) begin
    if (!rst_n) parity_reg <= 1'b0;
    else parity_reg <= !parity_reg;
  end

  // Dropped rings
  reg [`KN_RINGS-1:0] drop_reg;

  always @(posedge clk) begin
    if (!rst_n) drop_reg <= {`KN_RINGS{1'b0}};
    else drop_reg <= ring_drop;
  end

  // One-base intervals from the C registers. The registers change only while
  // the engine is idle, so we take a local copy and form each 40-bit sum over
  // two cycles, the low halves first with their carries kept.
  localparam ROW_W = `KN_ROW_W;
  localparam LO_W = ROW_W / 2;
  localparam HI_W = ROW_W - LO_W;

  reg [4*ROW_W-1:0] c_count_reg;
  reg [ROW_W-1:0] text_len_reg;
  reg [LO_W:0] start_low_reg[0:3];
  reg [LO_W:0] opposite_low_reg[0:3];
  reg [LO_W:0] size_low_reg[0:3];
  reg [HI_W-1:0] start_high_reg[0:3];
  reg [HI_W-1:0] opposite_high_reg[0:3];
  reg [HI_W-1:0] size_minuend_reg[0:3];
  reg [HI_W-1:0] size_subtrahend_reg[0:3];
  reg [`KN_IVL_W-1:0] one_base_reg[0:3];
  reg [3:0] one_base_empty_reg;
  integer symbol;

  always @(posedge clk) begin
    c_count_reg  <= cfg_c_count;
    text_len_reg <= cfg_text_len;
  end

  always @(posedge clk) begin
    for (symbol = 0; symbol < 4; symbol = symbol + 1) begin
      start_low_reg[symbol] <= {1'b0, c_count_reg[symbol*ROW_W+:LO_W]} + 1'b1;
      start_high_reg[symbol] <= c_count_reg[symbol*ROW_W+LO_W+:HI_W];
      opposite_low_reg[symbol] <= {1'b0, c_count_reg[(3-symbol)*ROW_W+:LO_W]} + 1'b1;
      opposite_high_reg[symbol] <= c_count_reg[(3-symbol)*ROW_W+LO_W+:HI_W];
      size_subtrahend_reg[symbol] <= c_count_reg[symbol*ROW_W+LO_W+:HI_W];
      if (symbol == 3) begin
        size_low_reg[symbol] <= {1'b0, text_len_reg[LO_W-1:0]} -
            {1'b0, c_count_reg[symbol*ROW_W+:LO_W]};
        size_minuend_reg[symbol] <= text_len_reg[ROW_W-1:LO_W];
      end else begin
        size_low_reg[symbol] <= {1'b0, c_count_reg[(symbol+1)*ROW_W+:LO_W]} -
            {1'b0, c_count_reg[symbol*ROW_W+:LO_W]};
        size_minuend_reg[symbol] <= c_count_reg[(symbol+1)*ROW_W+LO_W+:HI_W];
      end
    end
  end

  always @(posedge clk) begin
    for (symbol = 0; symbol < 4; symbol = symbol + 1) begin
      one_base_reg[symbol][`KN_IVL_K] <= {
        start_high_reg[symbol] + {{(HI_W - 1) {1'b0}}, start_low_reg[symbol][LO_W]},
        start_low_reg[symbol][LO_W-1:0]
      };
      one_base_reg[symbol][`KN_IVL_L] <= {
        opposite_high_reg[symbol] + {{(HI_W - 1) {1'b0}}, opposite_low_reg[symbol][LO_W]},
        opposite_low_reg[symbol][LO_W-1:0]
      };
      one_base_reg[symbol][`KN_IVL_S] <= {
        size_minuend_reg[symbol] - size_subtrahend_reg[symbol] -
            {{(HI_W - 1) {1'b0}}, size_low_reg[symbol][LO_W]},
        size_low_reg[symbol][LO_W-1:0]
      };
      one_base_empty_reg[symbol] <= (one_base_reg[symbol][`KN_IVL_S] == {ROW_W{1'b0}});
    end
  end

  // Context allocation
  //
  // Contexts never used since reset come from a counter, freed ones from the
  // free queue, so the queue needs no filling after reset. One freed context
  // waits in a register, so the start handshake never reaches the queue's
  // pop logic.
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
      .s_valid(summary_done),
      .s_ready(free_queue_ready),
      .s_data (summary_ctx),
      .m_valid(free_valid),
      .m_ready(free_pop),
      .m_data (free_ctx),
      .count  (free_queue_count)
  );

  // Read store: even and odd words in two banks, so any word and the next
  // one come out together
  function [READ_ADDR_W-1:0] read_address;
    input [CTX_W-1:0] ctx;
    input [`KN_WORD_IDX_W-2:0] pair;
    reg [READ_ADDR_W-1:0] wide;
    begin
      wide = {{(READ_ADDR_W - CTX_W) {1'b0}}, ctx};
      read_address = (wide << 2) + wide + {{(READ_ADDR_W - `KN_WORD_IDX_W + 1) {1'b0}}, pair};
    end
  endfunction

  wire [READ_ADDR_W-1:0] even_read_address;
  wire [READ_ADDR_W-1:0] odd_read_address;
  wire pipe_read_enable;
  wire [READ_ENTRY_W-1:0] even_word;
  wire [READ_ENTRY_W-1:0] odd_word;
  wire [READ_ADDR_W-1:0] beat_read_address = read_address(
      beat_ctx, s_start_word[`KN_WORD_IDX_W-1:1]
  );

  kn_ram_1r1w #(
      .WIDTH(READ_ENTRY_W),
      .DEPTH(READ_DEPTH)
  ) even_read_store (
      .clk  (clk),
      .wen  (start_beat && !s_start_word[0]),
      .waddr(beat_read_address),
      .wdata({s_start_nmask, s_start_bases}),
      .ren  (pipe_read_enable),
      .raddr(even_read_address),
      .rdata(even_word)
  );

  kn_ram_1r1w #(
      .WIDTH(READ_ENTRY_W),
      .DEPTH(READ_DEPTH)
  ) odd_read_store (
      .clk  (clk),
      .wen  (start_beat && s_start_word[0]),
      .waddr(beat_read_address),
      .wdata({s_start_nmask, s_start_bases}),
      .ren  (pipe_read_enable),
      .raddr(odd_read_address),
      .rdata(odd_word)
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
    s_start_cap, s_start_minlen, s_start_len, s_start_read, s_start_ring, s_start_epoch, s_start_job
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

  wire [     CTX_W-1:0] start_head_ctx = start_head[CTX_W-1:0];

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

  // Per-parity step returns, retries, results and lists
  wire [               1:0] lane_valid;
  wire [               1:0] lane_pop;
  wire [      2*HALF_W-1:0] lane_head;
  wire [               1:0] retry_valid;
  wire [               1:0] retry_pop;
  wire [      2*HALF_W-1:0] retry_head;
  wire [               1:0] retry_push;
  wire [    2*RESULT_W-1:0] result_word;
  wire [2*LIST_ENTRY_W-1:0] list_word;

  reg                       pick_valid_reg;
  reg  [         CTX_W-1:0] pick_ctx_reg;
  reg  [               1:0] retry_push_reg;
  reg  [        HALF_W-1:0] retry_half_reg;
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
  wire                      event_valid;
  wire [         CTX_W-1:0] event_ctx;

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire [HALF_W-1:0] response_half = s_res_ctx[bank*CTX_W+1+:HALF_W];
      wire bank_read = s2_valid_reg && s2_list_read_reg && (s2_ctx_reg[0] == bank);
      wire bank_write = list_write_reg && (list_write_ctx_reg[0] == bank);
      wire lane_queue_ready;
      wire retry_queue_ready;
      wire [$clog2(HALF+1)-1:0] lane_queue_count;
      wire [$clog2(HALF+1)-1:0] retry_queue_count;

      // Queues hold one entry per context of the parity, so they never fill
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_bank = &{1'b0, lane_queue_ready, retry_queue_ready, lane_queue_count,
          retry_queue_count};
      /* verilator lint_on UNUSEDSIGNAL */

      kn_fifo #(
          .WIDTH(HALF_W),
          .DEPTH(HALF)
      ) lane_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_res_valid[bank]),
          .s_ready(lane_queue_ready),
          .s_data (response_half),
          .m_valid(lane_valid[bank]),
          .m_ready(lane_pop[bank]),
          .m_data (lane_head[bank*HALF_W+:HALF_W]),
          .count  (lane_queue_count)
      );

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
          .ren(pick_valid_reg && (pick_ctx_reg[0] == bank)),
          .raddr(pick_ctx_reg[CTX_W-1:1]),
          .rdata(result_word[bank*RESULT_W+:RESULT_W])
      );

      kn_fifo #(
          .WIDTH(HALF_W),
          .DEPTH(HALF)
      ) retry_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(retry_push_reg[bank]),
          .s_ready(retry_queue_ready),
          .s_data (retry_half_reg),
          .m_valid(retry_valid[bank]),
          .m_ready(retry_pop[bank]),
          .m_data (retry_head[bank*HALF_W+:HALF_W]),
          .count  (retry_queue_count)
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

  // Stage 0: pick one event of this cycle's parity
  //
  // Each parity has its own arbiter and its own choice of context, and the
  // cycle's parity only picks between the two at the end, so it stays off the
  // arbitration and the queue heads.
  wire [3:0] event_grant;
  wire [1:0] event_kind;
  wire [3:0] parity_grant[0:1];
  wire [1:0] parity_kind[0:1];
  wire [CTX_W-1:0] parity_ctx[0:1];

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_pick
      wire [3:0] request = {
        retry_valid[bank],
        start_valid && (start_head_ctx[0] == bank),
        lane_valid[bank],
        kret_valid[bank]
      };
      wire parity_bit = bank;

      kn_rr_arb #(
          .N(4)
      ) event_arbiter (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (request),
          .grant      (parity_grant[bank]),
          .grant_index(parity_kind[bank]),
          .advance    (parity_reg == parity_bit)
      );

      assign parity_ctx[bank] = parity_grant[bank][EVENT_KRET] ? kret_ctx[bank*CTX_W+:CTX_W] :
          parity_grant[bank][EVENT_STEP] ? {lane_head[bank*HALF_W+:HALF_W], parity_bit} :
          parity_grant[bank][EVENT_START] ? start_head_ctx :
          {retry_head[bank*HALF_W+:HALF_W], parity_bit};
    end
  endgenerate

  assign event_grant = parity_reg ? parity_grant[1] : parity_grant[0];
  assign event_kind = parity_reg ? parity_kind[1] : parity_kind[0];
  assign event_ctx = parity_reg ? parity_ctx[1] : parity_ctx[0];
  assign event_valid = |event_grant;
  assign kret_pop = {2{event_grant[EVENT_KRET]}} & {parity_reg, !parity_reg};
  assign start_pop = event_grant[EVENT_START];
  assign lane_pop = {2{event_grant[EVENT_STEP]}} & {parity_reg, !parity_reg};
  assign retry_pop = {2{event_grant[EVENT_RETRY]}} & {parity_reg, !parity_reg};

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
      .ren  (pick_valid_reg),
      .raddr(pick_ctx_reg),
      .rdata(state_word)
  );

  // Stage 0 to the read stage. The picked event is registered before it
  // addresses the state and result RAMs, because the parity choice and the
  // arbiter would otherwise drive every RAM tile's address pins directly.
  reg [         1:0] pick_kind_reg;
  reg [RESULT_W-1:0] pick_kret_reg;
  reg [ START_W-1:0] pick_start_reg;

  always @(posedge clk) begin
    if (!rst_n) pick_valid_reg <= 1'b0;
    else pick_valid_reg <= event_valid;
  end

  // These load every cycle, to keep the grant off a wide enable
  always @(posedge clk) begin
    pick_kind_reg  <= event_kind;
    pick_ctx_reg   <= event_ctx;
    pick_kret_reg  <= parity_reg ? kret_result[2*RESULT_W-1:RESULT_W] : kret_result[RESULT_W-1:0];
    pick_start_reg <= start_head;
  end

  // Read stage to stage 1
  reg     [            1:0] s1_kind_reg;
  reg     [   RESULT_W-1:0] s1_kret_reg;
  reg     [    START_W-1:0] s1_start_reg;
  reg     [READ_ADDR_W-1:0] s1_read_address_reg[0:READ_PAIRS-1];
  integer                   word_pair;

  always @(posedge clk) begin
    if (!rst_n) s1_valid_reg <= 1'b0;
    else s1_valid_reg <= pick_valid_reg;
  end

  always @(posedge clk) begin
    if (pick_valid_reg) begin
      s1_kind_reg  <= pick_kind_reg;
      s1_ctx_reg   <= pick_ctx_reg;
      s1_kret_reg  <= pick_kret_reg;
      s1_start_reg <= pick_start_reg;
    end
  end

  // The read store address of each word pair of the context, ready before
  // the state tells which pair the event needs
  always @(posedge clk) begin
    if (pick_valid_reg) begin
      for (word_pair = 0; word_pair < READ_PAIRS; word_pair = word_pair + 1) begin
        s1_read_address_reg[word_pair] <= read_address(pick_ctx_reg, word_pair[`KN_WORD_IDX_W-2:0]);
      end
    end
  end

  // Stage 1: the state is out, find the window and the list entry
  wire [`KN_WORD_IDX_W-1:0] s1_word_index;
  wire [`KN_WORD_IDX_W-1:0] s1_word_clamped = (s1_word_index > LAST_WORD) ?
      {`KN_WORD_IDX_W{1'b0}} : s1_word_index;
  wire [`KN_WORD_IDX_W-1:0] s1_next_word = (s1_word_clamped == LAST_WORD) ?
      s1_word_clamped : s1_word_clamped + 1'b1;

  // Ring of the event, from the start record or the stored read fields
  wire [`KN_RING_W-1:0] s1_ring = (s1_kind_reg == EVENT_START) ?
      s1_start_reg[CTX_W+INFO_RING+:`KN_RING_W] : state_word[INFO_RING+:`KN_RING_W];

  // Stage 1 to 2; the read addresses are registered because they fan out to every read tile
  reg [1:0] s2_kind_reg;
  reg s2_drop_reg;
  reg [STATE_W-1:0] s2_state_reg;
  reg [RESULT_W-1:0] s2_result_reg;
  reg [RESULT_W-1:0] s2_kret_reg;
  reg [START_W-1:0] s2_start_reg;
  reg s2_odd_reg;
  reg [READ_ADDR_W-1:0] s2_even_address_reg;
  reg [READ_ADDR_W-1:0] s2_odd_address_reg;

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
      s2_odd_reg <= s1_word_clamped[0];
      s2_even_address_reg <= s1_read_address_reg[s1_next_word[`KN_WORD_IDX_W-1:1]];
      s2_odd_address_reg <= s1_read_address_reg[s1_word_clamped[`KN_WORD_IDX_W-1:1]];
      s2_list_read_reg <= list_read;
      s2_list_index_reg <= list_read_index;
    end
  end

  // Stage 2: read the window and the list entry
  assign pipe_read_enable  = s2_valid_reg;
  assign even_read_address = s2_even_address_reg;
  assign odd_read_address  = s2_odd_address_reg;

  // Stage 2 to 3; a dropped read goes on as a retry of its parked summary
  wire [INFO_W-1:0] s2_info = (s2_kind_reg == EVENT_START) ? s2_start_reg[CTX_W+:INFO_W] :
      s2_state_reg[INFO_W-1:0];
  wire [STATE_W-1:0] abort_state;
  reg [1:0] s3_kind_reg;
  reg [STATE_W-1:0] s3_state_reg;
  reg [RESULT_W-1:0] s3_result_reg;
  reg [RESULT_W-1:0] s3_kret_reg;
  reg [START_W-1:0] s3_start_reg;
  reg s3_odd_reg;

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
      s3_odd_reg    <= s2_odd_reg;
    end
  end

  // Stage 3: the window, the list entry and the response are reduced to the
  // few values the decision needs, and registered with the list entry, so
  // the output multiplexers of the RAM tiles stay off the decision
  wire [STATE_W-1:0] s3_state;
  wire [PREP_W-1:0] s3_prep;
  wire [RESULT_W-1:0] s3_response = (s3_kind_reg == EVENT_KRET) ? s3_kret_reg : s3_result_reg;
  wire [READ_ENTRY_W-1:0] s3_low_word = s3_odd_reg ? odd_word : even_word;
  wire [READ_ENTRY_W-1:0] s3_high_word = s3_odd_reg ? even_word : odd_word;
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
  wire kmer_queue_ready;
  wire step_queue_ready;
  wire summary_queue_ready;
  wire record_queue_ready;
  wire issue_kmer;
  wire issue_step;
  wire issue_summary;
  wire issue_record;
  wire self_event;
  wire [`KN_EPOCH_W-1:0] epoch;
  wire [`KN_READ_IDX_W-1:0] read_index;
  wire [`KN_KMER_W-1:0] kmer_value;
  wire step_dir;
  wire [`KN_SYM_W-1:0] step_sym;
  wire [`KN_IVL_W-1:0] step_ivl;
  wire [`KN_STATUS_W-1:0] summary_status;
  wire [`KN_FLAG_W-1:0] summary_flags;
  wire [`KN_SUM_PAYLOAD_W-1:0] summary_payload;
  wire [`KN_RECORD_W-1:0] record_data;
  wire [QUEUE_COUNT_W-1:0] kmer_queue_count;
  wire [STEP_COUNT_W-2:0] step_queue_count;
  wire [QUEUE_COUNT_W-1:0] summary_queue_count;
  wire [QUEUE_COUNT_W-1:0] record_queue_count;
  wire kmer_push_ready;
  reg kmer_hold_reg;
  reg step_hold_reg;
  reg step_out_valid_reg;
  reg summary_hold_reg;
  reg record_hold_reg;
  wire step_push_ready;
  wire summary_push_ready;
  wire record_push_ready;

  kn_ctx_decide #(
      .LIST_DEPTH(LIST_DEPTH),
      .LIST_W    (LIST_W),
      .INFO_W    (INFO_W),
      .STATE_W   (STATE_W),
      .PREP_W    (PREP_W)
  ) decide (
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
      .s3_window_bases({s3_high_word[`KN_WORD_W-1:0], s3_low_word[`KN_WORD_W-1:0]}),
      .s3_window_nmask({
        s3_high_word[READ_ENTRY_W-1:`KN_WORD_W], s3_low_word[READ_ENTRY_W-1:`KN_WORD_W]
      }),
      .s3_list_entry(s3_list_entry),
      .s3_prep(s3_prep),
      .one_base_empty(one_base_empty_reg),
      .valid(s4_valid_reg),
      .state(s4_state_reg),
      .response_ivl(s4_response_reg[`KN_IVL_W-1:0]),
      .response_status(s4_response_reg[RESULT_W-1-:`KN_STATUS_W]),
      .prep(s4_prep_reg),
      .list_entry(s4_list_entry_reg),
      .one_base({one_base_reg[3], one_base_reg[2], one_base_reg[1], one_base_reg[0]}),
      .kmer_ready(kmer_queue_ready),
      .step_ready(step_queue_ready),
      .summary_ready(summary_queue_ready),
      .record_ready(record_queue_ready),
      .records_drained((record_queue_count == {QUEUE_COUNT_W{1'b0}}) && !record_hold_reg),
      .next_state(state_write_word),
      .held_state(state_word_reg),
      .issue_kmer(issue_kmer),
      .issue_step(issue_step),
      .issue_summary(issue_summary),
      .issue_record(issue_record),
      .self_event(self_event),
      .epoch(epoch),
      .read_index(read_index),
      .kmer_value(kmer_value),
      .step_dir(step_dir),
      .step_sym(step_sym),
      .step_ivl(step_ivl),
      .summary_status(summary_status),
      .summary_flags(summary_flags),
      .summary_payload(summary_payload),
      .record_data(record_data),
      .list_write(list_write),
      .list_write_index(list_write_index),
      .list_write_entry(list_write_entry)
  );

  assign state_write = s4_valid_reg;
  assign retry_push  = {2{self_event}} & {s4_ctx_reg[0], !s4_ctx_reg[0]};

  // Retries enter their queue a cycle after the decision, to keep the queue's
  // count and ready off the decision path
  always @(posedge clk) begin
    if (!rst_n) retry_push_reg <= 2'b00;
    else retry_push_reg <= retry_push;
  end

  always @(posedge clk) begin
    retry_half_reg <= s4_ctx_reg[CTX_W-1:1];
  end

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

  // Requests out
  //
  // A request enters its queue one cycle after the decision, with its
  // payload taken from the registered new state, so the decision drives a few
  // flops and not the enables and data of every queue entry. A queue counts
  // as ready only while it has room for the request on its way as well.
  // Steps have a third place, their output register, so that they can still
  // leave one a cycle while the port stalls now and then.
  localparam KMER_REQUEST_W = CTX_W + `KN_KMER_W;
  localparam [QUEUE_COUNT_W-1:0] QUEUE_LIMIT = QUEUE_DEPTH;
  localparam [STEP_COUNT_W-1:0] STEP_QUEUE_LIMIT = 3;

  always @(posedge clk) begin
    if (!rst_n) begin
      kmer_hold_reg    <= 1'b0;
      step_hold_reg    <= 1'b0;
      summary_hold_reg <= 1'b0;
      record_hold_reg  <= 1'b0;
    end else begin
      kmer_hold_reg    <= issue_kmer;
      step_hold_reg    <= issue_step;
      summary_hold_reg <= issue_summary;
      record_hold_reg  <= issue_record;
    end
  end

  assign kmer_queue_ready = (kmer_queue_count + {{(QUEUE_COUNT_W - 1) {1'b0}}, kmer_hold_reg}) < QUEUE_LIMIT;
  assign step_queue_ready = ({1'b0, step_queue_count} +
      {{(STEP_COUNT_W - 1) {1'b0}}, step_out_valid_reg} +
      {{(STEP_COUNT_W - 1) {1'b0}}, step_hold_reg}) < STEP_QUEUE_LIMIT;
  assign summary_queue_ready = (summary_queue_count +
      {{(QUEUE_COUNT_W - 1) {1'b0}}, summary_hold_reg}) < QUEUE_LIMIT;
  assign record_queue_ready = (record_queue_count +
      {{(QUEUE_COUNT_W - 1) {1'b0}}, record_hold_reg}) < QUEUE_LIMIT;

  kn_fifo #(
      .WIDTH(KMER_REQUEST_W),
      .DEPTH(QUEUE_DEPTH)
  ) kmer_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(kmer_hold_reg),
      .s_ready(kmer_push_ready),
      .s_data ({kmer_value, state_ctx_reg}),
      .m_valid(m_kmer_valid),
      .m_ready(m_kmer_ready),
      .m_data ({m_kmer_value, m_kmer_ctx}),
      .count  (kmer_queue_count)
  );

  // A step goes to the port straight from the registered new state when
  // nothing older waits, so it loses no cycle. Otherwise it waits in the
  // output register or behind it in the queue, and the queue's head moves
  // into the register as the port takes each step.
  wire step_queue_valid;
  wire [STEP_REQUEST_W-1:0] step_queue_head;
  wire [STEP_REQUEST_W-1:0] step_request = {step_ivl, step_sym, step_dir, state_ctx_reg};
  reg [STEP_REQUEST_W-1:0] step_out_reg;
  wire step_out_taken = step_out_valid_reg && m_step_ready;
  wire step_from_queue = step_out_taken && step_queue_valid;
  wire step_from_hold = step_hold_reg && ((step_out_taken && !step_queue_valid) ||
      (!step_out_valid_reg && !m_step_ready));
  wire step_direct = step_hold_reg && !step_out_valid_reg && m_step_ready;
  wire step_push = step_hold_reg && !step_from_hold && !step_direct;

  always @(posedge clk) begin
    if (!rst_n) step_out_valid_reg <= 1'b0;
    else
      step_out_valid_reg <= step_from_queue || step_from_hold ||
        (step_out_valid_reg && !m_step_ready);
  end

  always @(posedge clk) begin
    if (step_from_queue) step_out_reg <= step_queue_head;
    else if (step_from_hold) step_out_reg <= step_request;
  end

  assign m_step_valid = step_out_valid_reg || step_hold_reg;
  assign {m_step_ivl, m_step_sym, m_step_dir, m_step_ctx} = step_out_valid_reg ? step_out_reg :
      step_request;

  kn_fifo #(
      .WIDTH(STEP_REQUEST_W),
      .DEPTH(STEP_QUEUE_DEPTH)
  ) step_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(step_push),
      .s_ready(step_push_ready),
      .s_data (step_request),
      .m_valid(step_queue_valid),
      .m_ready(step_from_queue),
      .m_data (step_queue_head),
      .count  (step_queue_count)
  );

  kn_fifo #(
      .WIDTH(SUMMARY_W),
      .DEPTH(QUEUE_DEPTH)
  ) summary_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(summary_hold_reg),
      .s_ready(summary_push_ready),
      .s_data ({summary_payload, summary_flags, summary_status, read_index, epoch, state_ctx_reg}),
      .m_valid(m_sum_valid),
      .m_ready(m_sum_ready),
      .m_data ({m_sum_payload, m_sum_flags, m_sum_status, m_sum_read, m_sum_epoch, summary_ctx}),
      .count  (summary_queue_count)
  );

  kn_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(QUEUE_DEPTH)
  ) record_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(record_hold_reg),
      .s_ready(record_push_ready),
      .s_data ({record_data, epoch, state_ctx_reg}),
      .m_valid(m_rec_valid),
      .m_ready(m_rec_ready),
      .m_data ({m_rec_data, m_rec_epoch, m_rec_ctx}),
      .count  (record_queue_count)
  );

  assign summary_done = m_sum_valid && m_sum_ready;
  assign m_sum_ctx = summary_ctx;

  // Free queue space is implied by the context count; occupancies are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = &{1'b0, free_queue_ready, start_queue_count, kmer_push_ready,
      step_push_ready, summary_push_ready, record_push_ready, s_res_ctx[CTX_W], s_res_ctx[0],
      last_base_index[`KN_LEN_W-1:5], s3_start_reg[CTX_W-1:0], s1_next_word[0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Busy is registered to keep its wide OR off the output. Only a start beat
  // can wake an idle unit, so a flop of that beat raises busy in the same
  // cycle as before, and busy falls one cycle late.
  wire busy_next = (free_count != CONTEXT_COUNT) || start_valid || (|kret_valid) || (|lane_valid) ||
      (|retry_valid) || pick_valid_reg || s1_valid_reg || s2_valid_reg || s3_valid_reg ||
      s4_valid_reg || list_write_reg ||
      state_write_reg || (|retry_push_reg) || kmer_hold_reg || step_hold_reg || summary_hold_reg ||
      record_hold_reg;
  reg busy_reg;
  reg start_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg       <= 1'b0;
      start_seen_reg <= 1'b0;
    end else begin
      busy_reg       <= busy_next;
      start_seen_reg <= start_beat;
    end
  end

  assign busy = busy_reg || start_seen_reg;

endmodule

// Search contexts: event pipeline, count and SMEM algorithms, interval lists
//
// Each context keeps its state, its read, its last step result and its
// interval list in RAMs. A four-stage pipeline takes one event a cycle (a
// start, a 12-mer return, a step return or a retry), reads the context's
// state, lets kn_ctx_decide pick the next request and writes the state back.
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
    output wire [  $clog2(CONTEXTS)-1:0] m_sum_ctx,
    // SMEM records
    output wire                         m_rec_valid,
    input  wire                         m_rec_ready,
    output wire [      `KN_EPOCH_W-1:0] m_rec_epoch,
    output wire [     `KN_RECORD_W-1:0] m_rec_data,
    output wire [  $clog2(CONTEXTS)-1:0] m_rec_ctx,
    output wire                         busy
);

  localparam HALF = CONTEXTS / 2;
  localparam HALF_W = CTX_W - 1;
  localparam LIST_W = $clog2(LIST_DEPTH);
  localparam READ_BANK_WORDS = `KN_READ_WORDS / 2;
  localparam READ_DEPTH = CONTEXTS * READ_BANK_WORDS;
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

  // One-base intervals from the C registers
  reg [`KN_IVL_W-1:0] one_base_reg[0:3];
  integer symbol;

  always @(posedge clk) begin
    for (symbol = 0; symbol < 4; symbol = symbol + 1) begin
      one_base_reg[symbol][`KN_IVL_K] <= cfg_c_count[symbol*`KN_ROW_W+:`KN_ROW_W] + 1'b1;
      one_base_reg[symbol][`KN_IVL_L] <= cfg_c_count[(3-symbol)*`KN_ROW_W+:`KN_ROW_W] + 1'b1;
      if (symbol == 3) begin
        one_base_reg[symbol][`KN_IVL_S] <= cfg_text_len - cfg_c_count[symbol*`KN_ROW_W+:`KN_ROW_W];
      end else begin
        one_base_reg[symbol][`KN_IVL_S] <= cfg_c_count[(symbol+1)*`KN_ROW_W+:`KN_ROW_W] -
            cfg_c_count[symbol*`KN_ROW_W+:`KN_ROW_W];
      end
    end
  end

  // Context allocation
  //
  // Contexts never used since reset come from a counter, freed ones from the
  // free queue, so the queue needs no filling after reset.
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

  wire fresh_left = (fresh_reg != CONTEXT_COUNT);
  wire context_available = fresh_left || free_valid;
  wire start_beat = s_start_valid && s_start_ready;
  wire allocate = start_beat && !in_read_reg;
  wire free_pop = allocate && !fresh_left;
  wire [        CTX_W-1:0] beat_ctx = in_read_reg ? start_ctx_reg :
      fresh_left ? fresh_reg[CTX_W-1:0] : free_ctx;

  assign s_start_ready = start_queue_ready && (in_read_reg || context_available);
  assign free_count = (CONTEXT_COUNT - fresh_reg) + free_queue_count;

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

  wire [   CTX_W-1:0] start_head_ctx = start_head[CTX_W-1:0];

  // 12-mer returns
  wire                kret_valid;
  wire                kret_pop;
  wire [   CTX_W-1:0] kret_ctx;
  wire [RESULT_W-1:0] kret_result;
  wire [         1:0] kret_queue_count;

  kn_fifo #(
      .WIDTH(CTX_W + RESULT_W),
      .DEPTH(2)
  ) kret_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_kret_valid),
      .s_ready(s_kret_ready),
      .s_data ({s_kret_status, s_kret_ivl, s_kret_ctx}),
      .m_valid(kret_valid),
      .m_ready(kret_pop),
      .m_data ({kret_result, kret_ctx}),
      .count  (kret_queue_count)
  );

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

  reg                       s1_valid_reg;
  reg  [         CTX_W-1:0] s1_ctx_reg;
  reg                       s2_valid_reg;
  reg  [         CTX_W-1:0] s2_ctx_reg;
  reg                       s2_list_read_reg;
  reg  [        LIST_W-1:0] s2_list_index_reg;
  reg                       s3_valid_reg;
  reg  [         CTX_W-1:0] s3_ctx_reg;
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
      wire bank_write = s3_valid_reg && list_write && (s3_ctx_reg[0] == bank);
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
          .ren(event_valid && (event_ctx[0] == bank)),
          .raddr(event_ctx[CTX_W-1:1]),
          .rdata(result_word[bank*RESULT_W+:RESULT_W])
      );

      kn_fifo #(
          .WIDTH(HALF_W),
          .DEPTH(HALF)
      ) retry_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(retry_push[bank]),
          .s_ready(retry_queue_ready),
          .s_data (s3_ctx_reg[CTX_W-1:1]),
          .m_valid(retry_valid[bank]),
          .m_ready(retry_pop[bank]),
          .m_data (retry_head[bank*HALF_W+:HALF_W]),
          .count  (retry_queue_count)
      );

      // The read (stage 2) and the write (stage 3) are on opposite parities
      kn_ram_1rw #(
          .WIDTH(LIST_ENTRY_W),
          .DEPTH(HALF * LIST_DEPTH)
      ) list_bank (
          .clk(clk),
          .en(bank_read || bank_write),
          .we(bank_write),
          .addr (bank_write ? {s3_ctx_reg[CTX_W-1:1], list_write_index} :
                              {s2_ctx_reg[CTX_W-1:1], s2_list_index_reg}),
          .wdata(list_write_entry),
          .rdata(list_word[bank*LIST_ENTRY_W+:LIST_ENTRY_W])
      );
    end
  endgenerate

  // Stage 0: pick one event of this cycle's parity
  wire [3:0] event_request;
  wire [3:0] event_grant;
  wire [1:0] event_kind;

  assign event_request = {
    retry_valid[parity_reg],
    start_valid && (start_head_ctx[0] == parity_reg),
    lane_valid[parity_reg],
    kret_valid && (kret_ctx[0] == parity_reg)
  };

  kn_rr_arb #(
      .N(4)
  ) event_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (event_request),
      .grant      (event_grant),
      .grant_index(event_kind),
      .advance    (1'b1)
  );

  assign event_valid = |event_grant;
  assign kret_pop = event_grant[EVENT_KRET];
  assign start_pop = event_grant[EVENT_START];
  assign lane_pop = {2{event_grant[EVENT_STEP]}} & {parity_reg, !parity_reg};
  assign retry_pop = {2{event_grant[EVENT_RETRY]}} & {parity_reg, !parity_reg};

  wire [HALF_W-1:0] lane_half = parity_reg ? lane_head[2*HALF_W-1:HALF_W] : lane_head[HALF_W-1:0];
  wire [HALF_W-1:0] retry_half = parity_reg ? retry_head[2*HALF_W-1:HALF_W] :
      retry_head[HALF_W-1:0];

  assign event_ctx = event_grant[EVENT_KRET] ? kret_ctx :
      event_grant[EVENT_STEP] ? {lane_half, parity_reg} :
      event_grant[EVENT_START] ? start_head_ctx : {retry_half, parity_reg};

  // Context state
  wire               state_write;
  wire [STATE_W-1:0] state_write_word;
  wire [STATE_W-1:0] state_word;

  kn_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(CONTEXTS)
  ) state_store (
      .clk  (clk),
      .wen  (state_write),
      .waddr(s3_ctx_reg),
      .wdata(state_write_word),
      .ren  (event_valid),
      .raddr(event_ctx),
      .rdata(state_word)
  );

  // Stage 0 to 1
  reg [   1:0] s1_kind_reg;
  reg [RESULT_W-1:0] s1_kret_reg;
  reg [ START_W-1:0] s1_start_reg;

  always @(posedge clk) begin
    if (!rst_n) s1_valid_reg <= 1'b0;
    else s1_valid_reg <= event_valid;
  end

  always @(posedge clk) begin
    if (event_valid) begin
      s1_kind_reg  <= event_kind;
      s1_ctx_reg   <= event_ctx;
      s1_kret_reg  <= kret_result;
      s1_start_reg <= start_head;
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
      s2_even_address_reg <= read_address(s1_ctx_reg, s1_next_word[`KN_WORD_IDX_W-1:1]);
      s2_odd_address_reg <= read_address(s1_ctx_reg, s1_word_clamped[`KN_WORD_IDX_W-1:1]);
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

  // Stage 3: decide and write back
  wire [   RESULT_W-1:0] response = (s3_kind_reg == EVENT_KRET) ? s3_kret_reg : s3_result_reg;
  wire [READ_ENTRY_W-1:0] low_word = s3_odd_reg ? odd_word : even_word;
  wire [READ_ENTRY_W-1:0] high_word = s3_odd_reg ? even_word : odd_word;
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
  wire [1:0] kmer_queue_count;
  wire [1:0] step_queue_count;
  wire [1:0] summary_queue_count;
  wire [1:0] record_queue_count;

  kn_ctx_decide #(
      .LIST_DEPTH(LIST_DEPTH),
      .LIST_W    (LIST_W),
      .INFO_W    (INFO_W),
      .STATE_W   (STATE_W)
  ) decide (
      .s1_kind(s1_kind_reg),
      .s1_state(state_word),
      .s1_word_index(s1_word_index),
      .s1_list_read(list_read),
      .s1_list_index(list_read_index),
      .abort_info(s2_info),
      .abort_state(abort_state),
      .valid(s3_valid_reg),
      .kind(s3_kind_reg),
      .state(s3_state_reg),
      .start_info(s3_start_reg[CTX_W+:INFO_W]),
      .start_kmer(s3_start_reg[START_W-1-:`KN_KMER_W]),
      .response_ivl(response[`KN_IVL_W-1:0]),
      .response_status(response[RESULT_W-1-:`KN_STATUS_W]),
      .window_bases({high_word[`KN_WORD_W-1:0], low_word[`KN_WORD_W-1:0]}),
      .window_nmask({high_word[READ_ENTRY_W-1:`KN_WORD_W], low_word[READ_ENTRY_W-1:`KN_WORD_W]}),
      .list_entry     (s3_ctx_reg[0] ? list_word[2*LIST_ENTRY_W-1:LIST_ENTRY_W] :
                                     list_word[LIST_ENTRY_W-1:0]),
      .one_base({one_base_reg[3], one_base_reg[2], one_base_reg[1], one_base_reg[0]}),
      .kmer_ready(kmer_queue_ready),
      .step_ready(step_queue_ready),
      .summary_ready(summary_queue_ready),
      .record_ready(record_queue_ready),
      .records_drained(record_queue_count == 2'd0),
      .next_state(state_write_word),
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

  assign state_write = s3_valid_reg;
  assign retry_push  = {2{self_event}} & {s3_ctx_reg[0], !s3_ctx_reg[0]};

  // Requests out


  kn_fifo #(
      .WIDTH(CTX_W + `KN_KMER_W),
      .DEPTH(2)
  ) kmer_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue_kmer),
      .s_ready(kmer_queue_ready),
      .s_data ({kmer_value, s3_ctx_reg}),
      .m_valid(m_kmer_valid),
      .m_ready(m_kmer_ready),
      .m_data ({m_kmer_value, m_kmer_ctx}),
      .count  (kmer_queue_count)
  );

  kn_fifo #(
      .WIDTH(STEP_REQUEST_W),
      .DEPTH(2)
  ) step_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue_step),
      .s_ready(step_queue_ready),
      .s_data ({step_ivl, step_sym, step_dir, s3_ctx_reg}),
      .m_valid(m_step_valid),
      .m_ready(m_step_ready),
      .m_data ({m_step_ivl, m_step_sym, m_step_dir, m_step_ctx}),
      .count  (step_queue_count)
  );

  kn_fifo #(
      .WIDTH(SUMMARY_W),
      .DEPTH(2)
  ) summary_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue_summary),
      .s_ready(summary_queue_ready),
      .s_data ({summary_payload, summary_flags, summary_status, read_index, epoch, s3_ctx_reg}),
      .m_valid(m_sum_valid),
      .m_ready(m_sum_ready),
      .m_data ({m_sum_payload, m_sum_flags, m_sum_status, m_sum_read, m_sum_epoch, summary_ctx}),
      .count  (summary_queue_count)
  );

  kn_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(2)
  ) record_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue_record),
      .s_ready(record_queue_ready),
      .s_data ({record_data, epoch, s3_ctx_reg}),
      .m_valid(m_rec_valid),
      .m_ready(m_rec_ready),
      .m_data ({m_rec_data, m_rec_epoch, m_rec_ctx}),
      .count  (record_queue_count)
  );

  assign summary_done = m_sum_valid && m_sum_ready;
  assign m_sum_ctx = summary_ctx;

  // Free queue space is implied by the context count; occupancies are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = &{1'b0, free_queue_ready, start_queue_count, kret_queue_count, kmer_queue_count,
      step_queue_count, summary_queue_count, record_queue_count, s_res_ctx[CTX_W], s_res_ctx[0],
      last_base_index[`KN_LEN_W-1:5], s3_start_reg[CTX_W-1:0], s1_next_word[0]};
  /* verilator lint_on UNUSEDSIGNAL */

  assign busy = (free_count != CONTEXT_COUNT) || start_valid || kret_valid || (|lane_valid) ||
      (|retry_valid) || s1_valid_reg || s2_valid_reg || s3_valid_reg;

endmodule

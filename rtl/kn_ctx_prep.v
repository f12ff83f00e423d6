// Decision inputs of the context pipeline, formed ahead of the decision
//
// Stage 1 of the context pipeline asks us which read word and list entry an
// event needs. At stage 3 we fold a start event's read fields into the state
// and reduce the 64-base window, the list entry and the response to the few
// flags, bases and sums that kn_ctx_decide takes a cycle later, among them
// the size test against the search's minimum interval size and the re-seed
// test of an SMEM the backward pass may emit. We also keep the one-base
// intervals of the C registers and build the parked ABORTED summary that
// replaces the state of a read on a dropped ring.
`include "kn_defs.vh"

module kn_ctx_prep #(
    parameter LIST_DEPTH   = 64,
    parameter LIST_W       = $clog2(LIST_DEPTH),
    parameter RESEED_DEPTH = `KN_RESEED_DEPTH,
    parameter INFO_W       = 78,
    parameter STATE_W      = 649,
    parameter PREP_W       = 189
) (
    input  wire                           clk,
    input  wire [        4*`KN_ROW_W-1:0] cfg_c_count,
    input  wire [          `KN_ROW_W-1:0] cfg_text_len,
    output wire [        4*`KN_IVL_W-1:0] one_base,
    // stage 1
    input  wire [                    1:0] s1_kind,
    input  wire [            STATE_W-1:0] s1_state,
    output wire [     `KN_WORD_IDX_W-1:0] s1_word_index,
    output wire                           s1_list_read,
    output wire [             LIST_W-1:0] s1_list_index,
    // aborted read
    input  wire [             INFO_W-1:0] abort_info,
    output wire [            STATE_W-1:0] abort_state,
    // stage 3
    input  wire [                    1:0] s3_kind,
    input  wire [       `KN_STATUS_W-1:0] s3_response_status,
    input  wire [             INFO_W-1:0] s3_start_info,
    input  wire [         `KN_KMER_W-1:0] s3_start_kmer,
    input  wire [            STATE_W-1:0] s3_stored_state,
    output wire [            STATE_W-1:0] s3_state,
    input  wire [          `KN_IVL_W-1:0] s3_response_ivl,
    input  wire [       2*`KN_WORD_W-1:0] s3_window_bases,
    input  wire [   2*`KN_WORD_BASES-1:0] s3_window_nmask,
    input  wire [`KN_LEN_W+`KN_IVL_W-1:0] s3_list_entry,
    output wire [             PREP_W-1:0] s3_prep
);

  localparam POS_W = `KN_LEN_W;
  localparam ROW_W = `KN_ROW_W;
  localparam IVL_W = `KN_IVL_W;
  localparam SIZE_W = `KN_RESEED_WIDTH_W;
  localparam MIN_W = `KN_MIN_SIZE_W;
  localparam STORE_W = $clog2(RESEED_DEPTH + 1);
  localparam PENDING_W = RESEED_DEPTH * (POS_W + SIZE_W);

  // Event kinds
  localparam [1:0] EVENT_STEP = 2'd1;
  localparam [1:0] EVENT_START = 2'd2;
  localparam [1:0] EVENT_RETRY = 2'd3;

  // Parked requests
  localparam [2:0] ACTION_NONE = 3'd0;
  localparam [2:0] ACTION_SUM = 3'd3;

  // Phases
  localparam [2:0] PHASE_COUNT = 3'd0;
  localparam [2:0] PHASE_ANCHOR = 3'd1;
  localparam [2:0] PHASE_BACK_NEXT = 3'd5;
  localparam [2:0] PHASE_BACK = 3'd6;

  localparam [LIST_W:0] LIST_FULL = LIST_DEPTH[LIST_W:0];
  localparam [POS_W-1:0] KMER_LENGTH = `KN_KMER_LEN;

  // Read fields
  localparam INFO_READ = `KN_JOB_W + `KN_EPOCH_W + `KN_RING_W;
  localparam INFO_LEN = INFO_READ + `KN_READ_IDX_W;
  localparam INFO_MINLEN = INFO_LEN + POS_W;
  localparam INFO_CAP = INFO_MINLEN + `KN_MINLEN_W;
  localparam INFO_RESEED_LEN = INFO_CAP + `KN_CAP_W;
  localparam INFO_RESEED_WIDTH = INFO_RESEED_LEN + `KN_RESEED_LEN_W;

  // State fields, at the offsets kn_ctx_decide packs them
  localparam STATE_PHASE = INFO_W + 3;
  localparam STATE_POSITION = STATE_PHASE + 3;
  localparam STATE_STATUS = STATE_POSITION + POS_W + 1 + `KN_SYM_W + `KN_KMER_W;
  localparam STATE_KMER = STATE_POSITION + POS_W + 1 + `KN_SYM_W;
  localparam STATE_IVL = STATE_STATUS + `KN_STATUS_W;
  localparam STATE_COUNT = STATE_IVL + IVL_W;
  localparam STATE_ANCHOR = STATE_IVL + IVL_W + (LIST_W + 1);
  localparam STATE_FRAGMENT = STATE_ANCHOR + POS_W;
  localparam STATE_BACK = STATE_FRAGMENT + POS_W;
  localparam STATE_READ_INDEX = STATE_STATUS + `KN_STATUS_W + IVL_W + (LIST_W + 1) + 4 * POS_W;
  localparam STATE_SURVIVOR_SIZE = STATE_READ_INDEX + 3 * LIST_W + 1;
  localparam STATE_LAST_START = STATE_SURVIVOR_SIZE + ROW_W + 1;
  localparam STATE_CAND = STATE_LAST_START + POS_W;
  localparam STATE_CAND_END = STATE_CAND + IVL_W;
  localparam STATE_RECORDS = STATE_CAND_END + 2 * POS_W;
  localparam STATE_NO_SEED = STATE_RECORDS + 16;
  localparam STATE_RESEED = STATE_NO_SEED + 5;
  localparam STATE_MINIMUM_SIZE = STATE_RESEED + 1;
  localparam STATE_PENDING = STATE_MINIMUM_SIZE + MIN_W + POS_W + STORE_W;

  // One-base intervals from the C registers. The registers change only while
  // the engine is idle, so we take a local copy and form each 40-bit sum over
  // two cycles, the low halves first with their carries kept.
  localparam LO_W = ROW_W / 2;
  localparam HI_W = ROW_W - LO_W;

  reg     [4*ROW_W-1:0] c_count_reg;
  reg     [  ROW_W-1:0] text_len_reg;
  reg     [     LO_W:0] start_low_reg      [0:3];
  reg     [     LO_W:0] opposite_low_reg   [0:3];
  reg     [     LO_W:0] size_low_reg       [0:3];
  reg     [   HI_W-1:0] start_high_reg     [0:3];
  reg     [   HI_W-1:0] opposite_high_reg  [0:3];
  reg     [   HI_W-1:0] size_minuend_reg   [0:3];
  reg     [   HI_W-1:0] size_subtrahend_reg[0:3];
  reg     [  IVL_W-1:0] one_base_reg       [0:3];
  reg     [        3:0] one_base_empty_reg;
  integer               symbol;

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

  assign one_base = {one_base_reg[3], one_base_reg[2], one_base_reg[1], one_base_reg[0]};

  // Stage 1: the word of the position and the list entry the phase reads
  wire [    POS_W-1:0] s1_position = s1_state[STATE_POSITION+:POS_W];
  wire [          2:0] s1_phase = s1_state[STATE_PHASE+:3];
  wire [`KN_JOB_W-1:0] s1_job = s1_state[`KN_JOB_W-1:0];
  wire [   LIST_W-1:0] s1_read_index = s1_state[STATE_READ_INDEX+:LIST_W];

  assign s1_word_index = (s1_kind == EVENT_START) ? {`KN_WORD_IDX_W{1'b0}} :
      s1_position[POS_W-1:POS_W-`KN_WORD_IDX_W];
  assign s1_list_read = (s1_kind != EVENT_START) && (s1_job != `KN_JOB_COUNT) &&
      (s1_phase == PHASE_BACK_NEXT || (s1_phase == PHASE_BACK && s1_kind == EVENT_STEP));
  assign s1_list_index = (s1_phase == PHASE_BACK && s1_kind == EVENT_STEP) ?
      s1_read_index - 1'b1 : s1_read_index;

  // Aborted read: a parked ABORTED summary with zero payload and flags
  assign abort_state = {
    {(STATE_W - STATE_STATUS - `KN_STATUS_W) {1'b0}},
    `KN_ST_ABORTED,
    {(STATE_STATUS - INFO_W - 3) {1'b0}},
    ACTION_SUM,
    abort_info
  };

  // Read window: the word of the stored position and the word after it
  function [`KN_SYM_W-1:0] base_of;
    input [2*`KN_WORD_W-1:0] bases;
    input [5:0] offset;
    begin
      base_of = bases[{offset, 1'b0}+:`KN_SYM_W];
    end
  endfunction

  // Stage 3. A start event takes its read fields, its first phase and the
  // cleared fields of a new read into the state here, so the decision never
  // chooses between the start values and the stored state.
  wire s3_start = (s3_kind == EVENT_START);

  wire [2:0] start_phase = (s3_start_info[`KN_JOB_W-1:0] == `KN_JOB_COUNT) ? PHASE_COUNT :
      PHASE_ANCHOR;

  assign s3_state = s3_start ? {
    {(PENDING_W + STORE_W + POS_W) {1'b0}},
    {{(MIN_W - 1) {1'b0}}, 1'b1},
    3'b000,
    3'b000,
    16'd0,
    s3_stored_state[STATE_RECORDS-1:STATE_BACK],
    {(2 * POS_W + LIST_W + 1 + IVL_W) {1'b0}},
    `KN_ST_OK,
    s3_start_kmer,
    s3_stored_state[STATE_KMER-1:STATE_POSITION+POS_W],
    {POS_W{1'b0}},
    start_phase,
    ACTION_NONE,
    s3_start_info
  } : s3_stored_state;

  wire    [           POS_W-1:0] q_position = s3_state[STATE_POSITION+:POS_W];
  wire    [           ROW_W-1:0] q_ivl_size = s3_state[STATE_IVL+2*ROW_W+:ROW_W];
  wire    [           POS_W-1:0] q_anchor = s3_state[STATE_ANCHOR+:POS_W];
  wire    [           POS_W-1:0] q_fragment = s3_state[STATE_FRAGMENT+:POS_W];
  wire    [           POS_W-1:0] q_back = s3_state[STATE_BACK+:POS_W];
  wire    [            LIST_W:0] q_count = s3_state[STATE_COUNT+:LIST_W+1];
  wire    [          LIST_W-1:0] q_read_index = s3_state[STATE_READ_INDEX+:LIST_W];
  wire    [          LIST_W-1:0] q_write_index = s3_state[STATE_READ_INDEX+LIST_W+:LIST_W];
  wire    [           POS_W-1:0] q_back_less = q_back - 1'b1;
  wire    [           ROW_W-1:0] q_survivor_size = s3_state[STATE_SURVIVOR_SIZE+:ROW_W];
  wire    [           POS_W-1:0] q_last_start = s3_state[STATE_LAST_START+:POS_W];
  wire    [           ROW_W-1:0] q_cand_size = s3_state[STATE_CAND+2*ROW_W+:ROW_W];
  wire    [           POS_W-1:0] q_cand_end = s3_state[STATE_CAND_END+:POS_W];
  wire    [                15:0] q_records = s3_state[STATE_RECORDS+:16];
  wire                           q_no_seed = s3_state[STATE_NO_SEED];
  wire    [           POS_W-1:0] q_length = s3_state[INFO_LEN+:POS_W];
  wire    [           POS_W-1:0] q_minimum = s3_state[INFO_MINLEN+:POS_W];
  wire    [       `KN_CAP_W-1:0] q_cap = s3_state[INFO_CAP+:`KN_CAP_W];
  wire    [           ROW_W-1:0] q_limit = {{(ROW_W - `KN_CAP_W) {1'b0}}, q_cap};
  wire    [           ROW_W-1:0] q_size = s3_response_ivl[`KN_IVL_S];
  wire    [           POS_W-1:0] q_list_end = s3_list_entry[POS_W+IVL_W-1:IVL_W];
  wire    [           POS_W-1:0] q_last_position = q_length - 1'b1;
  wire    [           POS_W-1:0] q_step_position = q_length - 9'd2;
  wire                           q_reseed = s3_state[STATE_RESEED];
  wire    [           MIN_W-1:0] q_minimum_size = s3_state[STATE_MINIMUM_SIZE+:MIN_W];
  wire    [          SIZE_W-1:0] q_head_size = s3_state[STATE_PENDING+POS_W+:SIZE_W];
  wire    [`KN_RESEED_LEN_W-1:0] q_reseed_len = s3_state[INFO_RESEED_LEN+:`KN_RESEED_LEN_W];
  wire    [          SIZE_W-1:0] q_reseed_width = s3_state[INFO_RESEED_WIDTH+:SIZE_W];
  wire    [                 2:0] q_phase = s3_state[STATE_PHASE+:3];
  wire    [                 5:0] q_here = {1'b0, q_position[4:0]};

  // Twelve bases from the position, first base most significant
  wire    [    2*`KN_WORD_W-1:0] seed_window = s3_window_bases >> {q_here, 1'b0};
  wire    [2*`KN_WORD_BASES-1:0] seed_nmask = s3_window_nmask >> q_here;
  reg     [      `KN_KMER_W-1:0] window_kmer;
  integer                        base;

  always @* begin
    for (base = 0; base < `KN_KMER_LEN; base = base + 1) begin
      window_kmer[2*(`KN_KMER_LEN-1-base)+:2] = seed_window[2*base+:2];
    end
  end

  wire [`KN_SYM_W-1:0] q_last_base = base_of(s3_window_bases, {1'b0, q_last_position[4:0]});
  wire [`KN_SYM_W-1:0] q_here_base = base_of(s3_window_bases, q_here);

  // A search stops or a candidate dies below the minimum interval size, which
  // is 1 in the first round and in count jobs. The size has 40 bits and the
  // minimum 17, so the upper bits only need to be zero.
  wire size_below = (q_size[ROW_W-1:MIN_W] != {(ROW_W - MIN_W) {1'b0}}) ? 1'b0 :
      (q_size[MIN_W-1:0] < q_minimum_size);

  // Re-seed test of the SMEM the backward pass may emit: the list entry at
  // the read start or an N, the candidate otherwise. The minimum length is
  // tested in the decision, since only a reported SMEM qualifies.
  wire [POS_W-1:0] pending_end = (q_phase == PHASE_BACK_NEXT) ? q_list_end : q_cand_end;
  wire [ROW_W-1:0] pending_row_size = (q_phase == PHASE_BACK_NEXT) ? s3_list_entry[`KN_IVL_S] :
      q_cand_size;
  wire [POS_W:0] pending_sum = {1'b0, q_back} + {1'b0, pending_end};
  wire pending_qualifies = !q_reseed && (q_reseed_len != {`KN_RESEED_LEN_W{1'b0}}) &&
      ({1'b0, pending_end} >= {1'b0, q_back} + {1'b0, q_reseed_len}) &&
      (pending_row_size[ROW_W-1:SIZE_W] == {(ROW_W - SIZE_W) {1'b0}}) &&
      (pending_row_size[SIZE_W-1:0] <= q_reseed_width);

  // The order here is the order kn_ctx_decide unpacks
  assign s3_prep = {
    s3_start,
    (s3_kind == EVENT_RETRY) && (s3_state[INFO_W+:3] != ACTION_NONE),
    (s3_kind != EVENT_START) && (s3_kind != EVENT_RETRY) && (s3_response_status != `KN_ST_OK),
    seed_nmask[0],
    seed_nmask[1],
    seed_nmask[`KN_KMER_LEN],
    q_here_base,
    base_of(s3_window_bases, q_here + 1'b1),
    base_of(s3_window_bases, q_here + 6'd12),
    window_kmer,
    seed_nmask[`KN_KMER_LEN-1:0] == {`KN_KMER_LEN{1'b0}},
    q_last_base,
    one_base_empty_reg[q_last_base],
    s3_start ? base_of(s3_window_bases, {1'b0, q_step_position[4:0]}) : q_here_base,
    q_anchor >= q_length,
    !q_no_seed && (q_anchor + KMER_LENGTH <= q_length) &&
        (q_anchor + KMER_LENGTH - 1'b1 - q_fragment < q_minimum),
    q_anchor + 1'b1 == q_length,
    q_anchor + KMER_LENGTH == q_length,
    q_position + 1'b1 == q_length,
    size_below,
    q_size != q_ivl_size,
    q_size != q_survivor_size,
    {1'b0, q_list_end} >= {1'b0, q_back} + {1'b0, q_minimum},
    q_cand_end - q_back >= q_minimum,
    q_back < q_last_start,
    q_records + 1'b1,
    q_count == LIST_FULL,
    q_count[LIST_W-1:0] - 1'b1,
    q_count + 1'b1,
    (q_anchor == {POS_W{1'b0}}) ? {POS_W{1'b0}} : q_anchor - 1'b1,
    q_back_less,
    (q_back_less == {POS_W{1'b0}}) ? {POS_W{1'b0}} : q_back_less - 1'b1,
    q_read_index - 1'b1,
    q_write_index - 1'b1,
    q_write_index + 1'b1,
    q_cand_size > q_limit,
    pending_qualifies,
    pending_sum[POS_W:1],
    pending_row_size[SIZE_W-1:0],
    {1'b0, pending_row_size[SIZE_W-1:0]} + 1'b1,
    {1'b0, q_head_size} + 1'b1
  };

  // Stage 1 reads a few state fields only; windows are wider than the fields taken
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = &{1'b0, s1_state, s1_position[4:0],
      seed_nmask[2*`KN_WORD_BASES-1:`KN_KMER_LEN+1], seed_window[2*`KN_WORD_W-1:2*`KN_KMER_LEN],
      q_last_position[POS_W-1:5], q_step_position[POS_W-1:5], s3_response_ivl[2*ROW_W-1:0],
      s3_list_entry[2*ROW_W-1:0], pending_sum[0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

// Request payloads of the context pipeline, from the registered new state
//
// kn_ctx_decide chooses a request and writes the new state into a register.
// A cycle later we unpack that register into the payload of the chosen
// request: the 12-mer value, the step, the read summary or the SMEM record,
// so the decision itself drives no payload bits.
`include "kn_defs.vh"

module kn_ctx_payload #(
    parameter LIST_W       = 6,
    parameter RESEED_DEPTH = `KN_RESEED_DEPTH,
    parameter INFO_W       = 78,
    parameter STATE_W      = 649
) (
    input  wire [          STATE_W-1:0] held_state,
    output wire [      `KN_EPOCH_W-1:0] epoch,
    output wire [   `KN_READ_IDX_W-1:0] read_index,
    output wire [       `KN_KMER_W-1:0] kmer_value,
    output wire                         step_dir,
    output wire [        `KN_SYM_W-1:0] step_sym,
    output wire [        `KN_IVL_W-1:0] step_ivl,
    output wire [     `KN_STATUS_W-1:0] summary_status,
    output wire [       `KN_FLAG_W-1:0] summary_flags,
    output wire [`KN_SUM_PAYLOAD_W-1:0] summary_payload,
    output wire [     `KN_RECORD_W-1:0] record_data
);

  localparam POS_W = `KN_LEN_W;
  localparam ROW_W = `KN_ROW_W;
  localparam IVL_W = `KN_IVL_W;
  localparam MIN_W = `KN_MIN_SIZE_W;
  localparam STORE_W = $clog2(RESEED_DEPTH + 1);
  localparam PENDING_W = RESEED_DEPTH * (POS_W + `KN_RESEED_WIDTH_W);

  // Phases that steer a step
  localparam [2:0] PHASE_FORWARD = 3'd3;
  localparam [2:0] PHASE_BACK = 3'd6;

  // Read fields
  localparam INFO_EPOCH = `KN_JOB_W;
  localparam INFO_READ = INFO_EPOCH + `KN_EPOCH_W + `KN_RING_W;
  localparam INFO_CAP = INFO_READ + `KN_READ_IDX_W + POS_W + `KN_MINLEN_W;

  // State layout of kn_ctx_decide
  wire [   PENDING_W-1:0] h_pending;
  wire [     STORE_W-1:0] h_pending_count;
  wire [       POS_W-1:0] h_resume;
  wire [       MIN_W-1:0] h_minimum_size;
  wire                    h_reseed;
  wire                    h_record_reseed;
  wire                    h_reseed_overflow;
  wire                    h_capped;
  wire                    h_overflow;
  wire                    h_no_seed;
  wire [            15:0] h_records;
  wire [       POS_W-1:0] h_record_start;
  wire [       POS_W-1:0] h_cand_end;
  wire [       IVL_W-1:0] h_cand;
  wire [       POS_W-1:0] h_last_start;
  wire                    h_emitted;
  wire [       ROW_W-1:0] h_survivor_size;
  wire                    h_survivors;
  wire [      LIST_W-1:0] h_low;
  wire [      LIST_W-1:0] h_write_index;
  wire [      LIST_W-1:0] h_read_index;
  wire [       POS_W-1:0] h_next_anchor;
  wire [       POS_W-1:0] h_back;
  wire [       POS_W-1:0] h_fragment;
  wire [       POS_W-1:0] h_anchor;
  wire [        LIST_W:0] h_count;
  wire [       IVL_W-1:0] h_ivl;
  wire [`KN_STATUS_W-1:0] h_status;
  wire [  `KN_KMER_W-1:0] h_kmer;
  wire [   `KN_SYM_W-1:0] h_symbol;
  wire                    h_more;
  wire [       POS_W-1:0] h_position;
  wire [             2:0] h_phase;
  wire [             2:0] h_action;
  wire [      INFO_W-1:0] h_info;

  assign {h_pending, h_pending_count, h_resume, h_minimum_size, h_reseed, h_record_reseed,
          h_reseed_overflow, h_capped, h_overflow, h_no_seed, h_records, h_record_start,
          h_cand_end, h_cand, h_last_start, h_emitted, h_survivor_size, h_survivors, h_low,
          h_write_index, h_read_index, h_next_anchor, h_back, h_fragment, h_anchor, h_count,
          h_ivl, h_status, h_kmer, h_symbol, h_more, h_position, h_phase, h_action,
          h_info} = held_state;

  wire [`KN_JOB_W-1:0] h_job = h_info[`KN_JOB_W-1:0];
  wire [`KN_CAP_W-1:0] h_cap = h_info[INFO_CAP+:`KN_CAP_W];

  assign epoch = h_info[INFO_EPOCH+:`KN_EPOCH_W];
  assign read_index = h_info[INFO_READ+:`KN_READ_IDX_W];
  assign kmer_value = h_kmer;
  assign step_dir = (h_phase == PHASE_FORWARD);
  assign step_sym = h_symbol;
  assign step_ivl = (h_phase == PHASE_BACK) ? h_cand : h_ivl;

  // Summary
  assign summary_status = h_status;
  assign summary_flags = (h_job == `KN_JOB_COUNT) ? {`KN_FLAG_W{1'b0}} :
      {{(`KN_FLAG_W - 4) {1'b0}}, h_reseed_overflow, h_capped, 1'b0, h_overflow};
  assign summary_payload = (h_job == `KN_JOB_COUNT) ? h_ivl :
      {{(`KN_SUM_PAYLOAD_W - 16) {1'b0}}, h_records};

  // SMEM record; locate jobs add the position count and CAPPED
  wire record_capped = (h_job == `KN_JOB_LOCATE) &&
      (h_cand[`KN_IVL_S] > {{(ROW_W - `KN_CAP_W) {1'b0}}, h_cap});
  wire [15:0] record_positions = (h_job != `KN_JOB_LOCATE) ? 16'd0 :
      {{(16 - `KN_CAP_W) {1'b0}}, record_capped ? h_cap : h_cand[2*ROW_W+:`KN_CAP_W]};

  assign record_data = {
    56'd0,
    4'd0,
    h_record_reseed,
    record_capped,
    2'd0,
    record_positions,
    {(16 - POS_W) {1'b0}},
    h_cand_end,
    {(16 - POS_W) {1'b0}},
    h_record_start,
    {(16 - `KN_READ_IDX_W) {1'b0}},
    read_index,
    `KN_REC_TYPE_SMEM,
    h_cand
  };

  // The payloads take a few fields of the state; the bound checker reads the
  // pending store here
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = &{1'b0, h_info, h_pending, h_pending_count, h_resume, h_minimum_size, h_reseed,
      h_no_seed, h_last_start, h_emitted, h_survivor_size, h_survivors, h_low, h_write_index,
      h_read_index, h_next_anchor, h_back, h_fragment, h_anchor, h_count, h_more, h_position,
      h_action};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

// Next action of one context event: count search and the SMEM passes
//
// We take the state of an event's context, its response, the list entry it
// read and the values kn_ctx_prep formed a cycle earlier, and return the new
// state, at most one request, and whether the context must schedule its own
// next event. kn_ctx_payload forms the request's payload a cycle later from
// the registered new state. A request whose queue is full is kept in the
// state and retried later. Qualifying first-round SMEMs wait in a small
// pending store, and each gets a re-seed search once its anchor is done.
`include "kn_defs.vh"

module kn_ctx_decide #(
    parameter LIST_DEPTH   = 64,
    parameter LIST_W       = $clog2(LIST_DEPTH),
    parameter RESEED_DEPTH = `KN_RESEED_DEPTH,
    parameter INFO_W       = 78,
    parameter STATE_W      = 649,
    parameter PREP_W       = 189
) (
    input  wire                           valid,
    input  wire [            STATE_W-1:0] state,
    input  wire [          `KN_IVL_W-1:0] response_ivl,
    input  wire [       `KN_STATUS_W-1:0] response_status,
    input  wire [             PREP_W-1:0] prep,
    input  wire [`KN_LEN_W+`KN_IVL_W-1:0] list_entry,
    input  wire [        4*`KN_IVL_W-1:0] one_base,
    input  wire                           kmer_ready,
    input  wire                           step_ready,
    input  wire                           summary_ready,
    input  wire                           record_ready,
    input  wire                           records_drained,
    output wire [            STATE_W-1:0] next_state,
    output wire                           issue_kmer,
    output wire                           issue_step,
    output wire                           issue_summary,
    output wire                           issue_record,
    output wire                           self_event,
    output reg                            list_write,
    output reg  [             LIST_W-1:0] list_write_index,
    output reg  [`KN_LEN_W+`KN_IVL_W-1:0] list_write_entry
);

  localparam POS_W = `KN_LEN_W;
  localparam ROW_W = `KN_ROW_W;
  localparam IVL_W = `KN_IVL_W;

  // Pending store: the count's width, and entries of a middle and a size
  localparam SIZE_W = `KN_RESEED_WIDTH_W;
  localparam MIN_W = `KN_MIN_SIZE_W;
  localparam STORE_W = $clog2(RESEED_DEPTH + 1);
  localparam ENTRY_W = POS_W + SIZE_W;
  localparam PENDING_W = RESEED_DEPTH * ENTRY_W;
  localparam [STORE_W-1:0] STORE_FULL = RESEED_DEPTH;
  localparam [MIN_W-1:0] FIRST_MINIMUM = 1;

  // Requests a context can hold while parked
  localparam [2:0] ACTION_NONE = 3'd0;
  localparam [2:0] ACTION_KMER = 3'd1;
  localparam [2:0] ACTION_STEP = 3'd2;
  localparam [2:0] ACTION_SUM = 3'd3;
  localparam [2:0] ACTION_REC = 3'd4;

  // Phases
  localparam [2:0] PHASE_COUNT = 3'd0;
  localparam [2:0] PHASE_ANCHOR = 3'd1;
  localparam [2:0] PHASE_KMER = 3'd2;
  localparam [2:0] PHASE_FORWARD = 3'd3;
  localparam [2:0] PHASE_FORWARD_LAST = 3'd4;
  localparam [2:0] PHASE_BACK_NEXT = 3'd5;
  localparam [2:0] PHASE_BACK = 3'd6;

  localparam [POS_W-1:0] KMER_LENGTH = `KN_KMER_LEN;

  // Read fields
  localparam INFO_EPOCH = `KN_JOB_W;
  localparam INFO_READ = INFO_EPOCH + `KN_EPOCH_W + `KN_RING_W;
  localparam INFO_LEN = INFO_READ + `KN_READ_IDX_W;
  localparam INFO_MINLEN = INFO_LEN + POS_W;
  localparam INFO_CAP = INFO_MINLEN + `KN_MINLEN_W;

  // State layout, most significant field first
  wire [   PENDING_W-1:0] o_pending;
  wire [     STORE_W-1:0] o_pending_count;
  wire [       POS_W-1:0] o_resume;
  wire [       MIN_W-1:0] o_minimum_size;
  wire                    o_reseed;
  wire                    o_record_reseed;
  wire                    o_reseed_overflow;
  wire                    o_capped;
  wire                    o_overflow;
  wire                    o_no_seed;
  wire [            15:0] o_records;
  wire [       POS_W-1:0] o_record_start;
  wire [       POS_W-1:0] o_cand_end;
  wire [       IVL_W-1:0] o_cand;
  wire [       POS_W-1:0] o_last_start;
  wire                    o_emitted;
  wire [       ROW_W-1:0] o_survivor_size;
  wire                    o_survivors;
  wire [      LIST_W-1:0] o_low;
  wire [      LIST_W-1:0] o_write_index;
  wire [      LIST_W-1:0] o_read_index;
  wire [       POS_W-1:0] o_next_anchor;
  wire [       POS_W-1:0] o_back;
  wire [       POS_W-1:0] o_fragment;
  wire [       POS_W-1:0] o_anchor;
  wire [        LIST_W:0] o_count;
  wire [       IVL_W-1:0] o_ivl;
  wire [`KN_STATUS_W-1:0] o_status;
  wire [  `KN_KMER_W-1:0] o_kmer;
  wire [   `KN_SYM_W-1:0] o_symbol;
  wire                    o_more;
  wire [       POS_W-1:0] o_position;
  wire [             2:0] o_phase;
  wire [             2:0] o_action;
  wire [      INFO_W-1:0] o_info;

  assign {o_pending, o_pending_count, o_resume, o_minimum_size, o_reseed, o_record_reseed,
          o_reseed_overflow, o_capped, o_overflow, o_no_seed, o_records, o_record_start, o_cand_end, o_cand,
          o_last_start, o_emitted, o_survivor_size, o_survivors, o_low, o_write_index,
          o_read_index, o_next_anchor, o_back, o_fragment, o_anchor, o_count, o_ivl, o_status,
          o_kmer, o_symbol, o_more, o_position, o_phase, o_action, o_info} = state;

  // Read fields of this event
  wire [   INFO_W-1:0] info = o_info;
  wire [`KN_JOB_W-1:0] job = info[`KN_JOB_W-1:0];
  wire [    POS_W-1:0] length = info[INFO_LEN+:POS_W];
  wire [`KN_CAP_W-1:0] cap = info[INFO_CAP+:`KN_CAP_W];
  wire                 is_locate = (job == `KN_JOB_LOCATE);

  // One-base intervals by symbol
  wire [    IVL_W-1:0] one_base_of                         [0:3];

  assign one_base_of[0] = one_base[IVL_W-1:0];
  assign one_base_of[1] = one_base[2*IVL_W-1:IVL_W];
  assign one_base_of[2] = one_base[3*IVL_W-1:2*IVL_W];
  assign one_base_of[3] = one_base[4*IVL_W-1:3*IVL_W];

  // Values prepared a cycle early
  wire                  is_start;
  wire                  parked_retry;
  wire                  failed;
  wire                  here_n;
  wire                  next_n;
  wire                  kmer_next_n;
  wire [ `KN_SYM_W-1:0] here_base;
  wire [ `KN_SYM_W-1:0] next_base;
  wire [ `KN_SYM_W-1:0] kmer_next_base;
  wire [`KN_KMER_W-1:0] prep_kmer;
  wire                  kmer_clean;
  wire [ `KN_SYM_W-1:0] last_base;
  wire                  last_base_empty;
  wire [ `KN_SYM_W-1:0] count_base;
  wire                  anchor_end;
  wire                  kmer_fits;
  wire                  anchor_next_end;
  wire                  kmer_end;
  wire                  position_next_end;
  wire                  size_below;
  wire                  size_changed;
  wire                  survivor_changed;
  wire                  list_long;
  wire                  cand_long;
  wire                  back_before_last;
  wire [          15:0] records_next;
  wire                  count_full;
  wire [    LIST_W-1:0] count_last;
  wire [      LIST_W:0] count_plus;
  wire [     POS_W-1:0] anchor_low;
  wire [     POS_W-1:0] back_less;
  wire [     POS_W-1:0] back_low;
  wire [    LIST_W-1:0] read_less;
  wire [    LIST_W-1:0] write_less;
  wire [    LIST_W-1:0] write_plus;
  wire                  cand_capped;
  wire                  pending_qualifies;
  wire [     POS_W-1:0] pending_middle;
  wire [    SIZE_W-1:0] pending_size;
  wire [     MIN_W-1:0] pending_minimum;
  wire [     MIN_W-1:0] head_minimum;

  assign {is_start, parked_retry, failed, here_n, next_n, kmer_next_n, here_base, next_base, kmer_next_base, prep_kmer, kmer_clean,
          last_base, last_base_empty, count_base, anchor_end, kmer_fits, anchor_next_end,
          kmer_end, position_next_end, size_below, size_changed, survivor_changed, list_long,
          cand_long, back_before_last, records_next, count_full, count_last, count_plus, anchor_low,
          back_less, back_low, read_less, write_less, write_plus, cand_capped, pending_qualifies,
          pending_middle, pending_size, pending_minimum, head_minimum} = prep;

  // Decision
  reg  [             2:0] action;
  reg  [             2:0] n_phase;
  reg  [       POS_W-1:0] n_position;
  reg                     n_more;
  reg  [   `KN_SYM_W-1:0] n_symbol;
  reg  [  `KN_KMER_W-1:0] n_kmer;
  reg  [`KN_STATUS_W-1:0] n_status;
  reg  [       IVL_W-1:0] n_ivl;
  reg  [        LIST_W:0] n_count;
  reg  [       POS_W-1:0] n_anchor;
  reg  [       POS_W-1:0] n_fragment;
  reg  [       POS_W-1:0] n_back;
  reg  [       POS_W-1:0] n_next_anchor;
  reg  [      LIST_W-1:0] n_read_index;
  reg  [      LIST_W-1:0] n_write_index;
  reg  [      LIST_W-1:0] n_low;
  reg                     n_survivors;
  reg  [       ROW_W-1:0] n_survivor_size;
  reg                     n_emitted;
  reg  [       POS_W-1:0] n_last_start;
  reg  [       IVL_W-1:0] n_cand;
  reg  [       POS_W-1:0] n_cand_end;
  reg  [       POS_W-1:0] n_record_start;
  reg  [            15:0] n_records;
  reg                     n_no_seed;
  reg                     n_overflow;
  reg                     n_capped;
  reg                     n_reseed_overflow;
  reg                     n_record_reseed;
  reg                     n_reseed;
  reg  [       MIN_W-1:0] n_minimum_size;
  reg  [       POS_W-1:0] n_resume;
  reg  [     STORE_W-1:0] n_pending_count;
  reg  [   PENDING_W-1:0] n_pending;
  reg  [     ENTRY_W-1:0] n_pending_entry;
  reg  [       MIN_W-1:0] n_reseed_minimum;
  reg                     n_count_full;
  reg  [       POS_W-1:0] n_anchor_low;
  reg  [      LIST_W-1:0] n_count_index;
  reg  [      LIST_W-1:0] n_count_last;
  reg  [        LIST_W:0] n_count_plus;

  wire [       ROW_W-1:0] response_size = response_ivl[`KN_IVL_S];
  wire                    response_ok = (response_status == `KN_ST_OK);
  wire [       POS_W-1:0] count_step_position = is_start ? length - 9'd2 : o_position;

  // Forward pass: push an interval, with its end, onto the list
  task push_forward;
    input [POS_W-1:0] match_end;
    input [IVL_W-1:0] interval;
    begin
      if (n_count_full) begin
        n_overflow = 1'b1;
      end else begin
        list_write       = 1'b1;
        list_write_index = n_count_index;
        list_write_entry = {match_end, interval};
        n_count          = n_count_plus;
        n_count_last     = n_count_index;
        n_count_index    = n_count_plus[LIST_W-1:0];
        n_count_full     = n_count_plus[LIST_W];
        n_next_anchor    = match_end;
      end
    end
  endtask

  // Forward pass over: the backward pass starts at the anchor, longest first
  task start_backward;
    begin
      n_phase       = PHASE_BACK_NEXT;
      n_back        = n_anchor;
      n_position    = n_anchor_low;
      n_read_index  = n_count_last;
      n_write_index = n_count_last;
      n_low         = {LIST_W{1'b0}};
      n_survivors   = 1'b0;
    end
  endtask

  // Backward pass over. Pending SMEMs are searched again first, oldest first,
  // and the first round then goes on at the end of its longest forward match.
  // A re-seed anchor lies inside its SMEM, so it is never an N and keeps the
  // fragment.
  task next_anchor;
    begin
      n_phase   = PHASE_ANCHOR;
      n_no_seed = 1'b0;
      if (n_pending_count != {STORE_W{1'b0}}) begin
        if (!n_reseed) n_resume = n_next_anchor;
        n_anchor        = n_pending[POS_W-1:0];
        n_position      = n_pending[POS_W-1:0];
        n_minimum_size  = n_reseed_minimum;
        n_reseed        = 1'b1;
        n_pending       = n_pending >> ENTRY_W;
        n_pending_count = n_pending_count - 1'b1;
      end else if (n_reseed) begin
        n_anchor       = n_resume;
        n_position     = n_resume;
        n_minimum_size = FIRST_MINIMUM;
        n_reseed       = 1'b0;
      end else begin
        n_anchor   = n_next_anchor;
        n_position = n_next_anchor;
      end
    end
  endtask

  // A qualifying first-round SMEM joins the pending store, or overflows it
  task record_pending;
    integer slot;
    begin
      if (n_pending_count == STORE_FULL) begin
        n_reseed_overflow = 1'b1;
      end else begin
        for (slot = 0; slot < RESEED_DEPTH; slot = slot + 1) begin
          if (n_pending_count == slot[STORE_W-1:0])
            n_pending[slot*ENTRY_W+:ENTRY_W] = n_pending_entry;
        end
        n_pending_count = n_pending_count + 1'b1;
      end
    end
  endtask

  // A candidate that cannot grow is a match unless a longer one already covers it
  task match;
    input emitted;
    input covered;
    input [POS_W-1:0] start;
    input long_enough;
    input capped;
    input [15:0] records;
    input qualifies;
    begin
      if (!emitted || covered) begin
        n_emitted      = 1'b1;
        n_last_start   = start;
        n_record_start = start;
        if (long_enough) begin
          action          = ACTION_REC;
          n_records       = records;
          n_record_reseed = n_reseed;
          if (capped) n_capped = 1'b1;
          if (qualifies) record_pending;
        end
      end
    end
  endtask

  task finish;
    input [`KN_STATUS_W-1:0] final_status;
    begin
      action   = ACTION_SUM;
      n_status = final_status;
    end
  endtask

  always @* begin
    action            = ACTION_NONE;
    list_write        = 1'b0;
    list_write_index  = {LIST_W{1'b0}};
    list_write_entry  = {(POS_W + IVL_W) {1'b0}};
    n_phase           = o_phase;
    n_position        = o_position;
    n_more            = o_more;
    n_symbol          = o_symbol;
    n_kmer            = o_kmer;
    n_status          = o_status;
    n_ivl             = o_ivl;
    n_count           = o_count;
    n_anchor          = o_anchor;
    n_fragment        = o_fragment;
    n_back            = o_back;
    n_next_anchor     = o_next_anchor;
    n_read_index      = o_read_index;
    n_write_index     = o_write_index;
    n_low             = o_low;
    n_survivors       = o_survivors;
    n_survivor_size   = o_survivor_size;
    n_emitted         = o_emitted;
    n_last_start      = o_last_start;
    n_cand            = o_cand;
    n_cand_end        = o_cand_end;
    n_record_start    = o_record_start;
    n_records         = o_records;
    n_no_seed         = o_no_seed;
    n_overflow        = o_overflow;
    n_capped          = o_capped;
    n_reseed_overflow = o_reseed_overflow;
    n_record_reseed   = o_record_reseed;
    n_reseed          = o_reseed;
    n_minimum_size    = o_minimum_size;
    n_resume          = o_resume;
    n_pending_count   = o_pending_count;
    n_pending         = o_pending;
    // An entry appended to an empty store is taken in the same event, so its
    // minimum size comes from the event's SMEM and not the stored head
    n_pending_entry   = {pending_size, pending_middle};
    n_reseed_minimum  = (o_pending_count == {STORE_W{1'b0}}) ? pending_minimum : head_minimum;
    n_count_full      = count_full;
    n_anchor_low      = anchor_low;
    n_count_index     = o_count[LIST_W-1:0];
    n_count_last      = count_last;
    n_count_plus      = count_plus;

    if (parked_retry) begin
      // A parked request goes out again as it was
      action = o_action;

    end else if (n_phase == PHASE_COUNT) begin
      if (is_start) begin
        if (length >= KMER_LENGTH) begin
          action     = ACTION_KMER;
          n_more     = (length != KMER_LENGTH);
          n_position = length - KMER_LENGTH - 1'b1;
        end else begin
          n_ivl = one_base_of[last_base];
          if (last_base_empty) begin
            n_ivl  = {IVL_W{1'b0}};
            action = ACTION_SUM;
          end else if (length == 1) begin
            action = ACTION_SUM;
          end else begin
            action     = ACTION_STEP;
            n_symbol   = count_base;
            n_more     = (count_step_position != {POS_W{1'b0}});
            n_position = count_step_position - 1'b1;
          end
        end
      end else begin
        n_status = response_status;
        n_ivl    = response_ivl;
        if (!response_ok || size_below) begin
          n_ivl  = {IVL_W{1'b0}};
          action = ACTION_SUM;
        end else if (!o_more) begin
          action = ACTION_SUM;
        end else begin
          action     = ACTION_STEP;
          n_symbol   = count_base;
          n_more     = (o_position != {POS_W{1'b0}});
          n_position = o_position - 1'b1;
        end
      end

    end else if (failed) begin
      // A failed 12-mer or step ends the read with what it has written
      finish(response_status);

    end else begin
      case (n_phase)
        PHASE_ANCHOR: begin
          if (anchor_end) begin
            finish(`KN_ST_OK);
          end else if (here_n) begin
            n_anchor   = n_anchor + 1'b1;
            n_fragment = n_anchor;
            n_position = n_anchor;
          end else begin
            n_count       = {(LIST_W + 1) {1'b0}};
            n_count_full  = 1'b0;
            n_count_index = {LIST_W{1'b0}};
            n_count_last  = {LIST_W{1'b1}};
            n_count_plus  = {{LIST_W{1'b0}}, 1'b1};
            n_emitted     = 1'b0;
            if (kmer_fits && kmer_clean) begin
              action  = ACTION_KMER;
              n_kmer  = prep_kmer;
              n_phase = PHASE_KMER;
            end else begin
              n_ivl      = one_base_of[here_base];
              n_position = n_anchor + 1'b1;
              if (anchor_next_end || next_n) begin
                push_forward(n_position, n_ivl);
                start_backward;
              end else begin
                action   = ACTION_STEP;
                n_symbol = next_base;
                n_phase  = PHASE_FORWARD;
              end
            end
          end
        end

        PHASE_KMER: begin
          if (size_below) begin
            n_phase   = PHASE_ANCHOR;
            n_no_seed = 1'b1;
          end else begin
            n_ivl      = response_ivl;
            n_position = n_anchor + KMER_LENGTH;
            if (kmer_end || kmer_next_n) begin
              push_forward(n_position, n_ivl);
              start_backward;
            end else begin
              action   = ACTION_STEP;
              n_symbol = kmer_next_base;
              n_phase  = PHASE_FORWARD;
            end
          end
        end

        PHASE_FORWARD: begin
          // The pass ends at a size change that finds the list full or falls
          // below the minimum size. A start already below the minimum goes on
          // while the size holds, as bwt_smem1a does, so the backward pass
          // never starts on an empty list. The test takes the prep flops
          // alone, which synthesis found a few picoseconds faster.
          if (size_changed) push_forward(o_position, o_ivl);
          if (size_changed && (count_full || size_below)) begin
            start_backward;
          end else begin
            n_ivl      = response_ivl;
            n_position = o_position + 1'b1;
            if (position_next_end || next_n) begin
              if (list_write) begin
                n_phase = PHASE_FORWARD_LAST;
              end else begin
                push_forward(n_position, n_ivl);
                start_backward;
              end
            end else begin
              action   = ACTION_STEP;
              n_symbol = next_base;
            end
          end
        end

        PHASE_FORWARD_LAST: begin
          push_forward(o_position, o_ivl);
          start_backward;
        end

        PHASE_BACK_NEXT: begin
          n_cand     = list_entry[IVL_W-1:0];
          n_cand_end = list_entry[POS_W+IVL_W-1:IVL_W];
          if (o_back == {POS_W{1'b0}} || here_n) begin
            // Read start or an N: the longest survivor is the only candidate
            match(o_emitted, back_before_last, o_back, list_long,
                  is_locate && (list_entry[`KN_IVL_S] > {{(ROW_W - `KN_CAP_W) {1'b0}}, cap}),
                  records_next, pending_qualifies);
            next_anchor;
          end else begin
            action   = ACTION_STEP;
            n_symbol = here_base;
            n_phase  = PHASE_BACK;
          end
        end

        PHASE_BACK: begin
          if (size_below) begin
            if (!o_survivors) begin
              match(o_emitted, back_before_last, o_back, cand_long, is_locate && cand_capped,
                    records_next, pending_qualifies);
            end
          end else if (!o_survivors || survivor_changed) begin
            list_write       = 1'b1;
            list_write_index = o_write_index;
            list_write_entry = {o_cand_end, response_ivl};
            n_write_index    = write_less;
            n_survivors      = 1'b1;
            n_survivor_size  = response_size;
          end

          if (o_read_index != o_low) begin
            n_read_index = read_less;
            if (action == ACTION_REC) begin
              n_phase = PHASE_BACK_NEXT;
            end else begin
              n_cand     = list_entry[IVL_W-1:0];
              n_cand_end = list_entry[POS_W+IVL_W-1:IVL_W];
              action     = ACTION_STEP;
            end
          end else if (!n_survivors) begin
            next_anchor;
          end else begin
            // Next round one base to the left, over the survivors
            n_phase       = PHASE_BACK_NEXT;
            n_back        = back_less;
            n_position    = back_low;
            n_low         = list_write ? o_write_index : write_plus;
            n_read_index  = count_last;
            n_write_index = count_last;
            n_survivors   = 1'b0;
          end
        end

        default: finish(`KN_ST_OK);
      endcase
    end
  end

  // Issue, park or continue
  wire issued_kmer = (action == ACTION_KMER) && kmer_ready;
  wire issued_step = (action == ACTION_STEP) && step_ready;
  // An SMEM summary waits until the read's records have left, so that the
  // result writer sees every record of a read before its summary
  wire issued_summary = (action == ACTION_SUM) && summary_ready &&
      (job == `KN_JOB_COUNT || records_drained);
  wire issued_record = (action == ACTION_REC) && record_ready;
  wire issued = issued_kmer || issued_step || issued_summary || issued_record;
  wire [2:0] kept_action = issued ? ACTION_NONE : action;

  assign issue_kmer = valid && issued_kmer;
  assign issue_step = valid && issued_step;
  assign issue_summary = valid && issued_summary;
  assign issue_record = valid && issued_record;
  assign self_event = valid && !(issued_kmer || issued_step || issued_summary);

  assign next_state = {
    n_pending,
    n_pending_count,
    n_resume,
    n_minimum_size,
    n_reseed,
    n_record_reseed,
    n_reseed_overflow,
    n_capped,
    n_overflow,
    n_no_seed,
    n_records,
    n_record_start,
    n_cand_end,
    n_cand,
    n_last_start,
    n_emitted,
    n_survivor_size,
    n_survivors,
    n_low,
    n_write_index,
    n_read_index,
    n_next_anchor,
    n_back,
    n_fragment,
    n_anchor,
    n_count,
    n_ivl,
    n_status,
    n_kmer,
    n_symbol,
    n_more,
    n_position,
    n_phase,
    kept_action,
    info
  };

endmodule

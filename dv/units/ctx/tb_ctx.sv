// Contexts and 12-mer unit under count traffic, against a naive scan of the text
`include "kn_defs.vh"

module tb_ctx;

`ifdef CTX_FULL_SIZE
  parameter CONTEXTS = 512;
  parameter CREDITS = 32;
`elsif CTX_MID_SIZE
  parameter CONTEXTS = 16;
  parameter CREDITS = 16;
`else
  parameter CONTEXTS = 4;
  parameter CREDITS = 4;
`endif
  localparam CTX_W = $clog2(CONTEXTS);

  // Abort runs: even reads on the kept ring, odd ones on the dropped ring, and
  // rings that differ from them in one bit dropped throughout
  localparam KEPT_RING = 6;
  localparam DROP_RING = 13;
  localparam logic [`KN_RINGS-1:0] IDLE_DROPS = 16'h5080;

  import "DPI-C" function void ctx_model_set_a_run(int length);
  import "DPI-C" function int ctx_model_init(int seed, int forward_len, int step_rate, int line_rate);
  import "DPI-C" function longint ctx_model_count(int c);
  import "DPI-C" function longint ctx_model_last(int field);
  import "DPI-C" function void ctx_model_make_read(int id, int len, int kind);
  import "DPI-C" function int ctx_model_read_base(int id, int index);
  import "DPI-C" function int ctx_model_expect(int id);
  import "DPI-C" function int ctx_model_step(longint k, longint l, longint s, int dir, int sym);
  import "DPI-C" function int ctx_model_bad_steps();
  import "DPI-C" function int ctx_model_kmer(int value);
  import "DPI-C" function int ctx_model_line_error(int line);
  import "DPI-C" function void ctx_model_make_smem_read(int id, int len, int kind);
  import "DPI-C" function int ctx_model_read_n(int id, int index);
  import "DPI-C" function int ctx_model_expect_smem(int id, int minimum, int job, int cap, int errors,
                                                    int reseed_len, int reseed_width);
  import "DPI-C" function int ctx_model_seed_mismatches();
  import "DPI-C" function int ctx_model_seeded_anchors();
  import "DPI-C" function int ctx_model_record_count();
  import "DPI-C" function int ctx_model_record_flags();
  import "DPI-C" function longint ctx_model_record(int index, int field);
  import "DPI-C" function void ctx_model_set_reseed_text(int on);
  import "DPI-C" function int ctx_model_planted();
  import "DPI-C" function int ctx_model_plain_checked();
  import "DPI-C" function int ctx_model_plain_mismatches();
  import "DPI-C" function int ctx_model_plain_first_mismatch();
  import "DPI-C" function longint ctx_model_reseed_stat(int field);
  import "DPI-C" function longint ctx_model_reseed_range(int index, int last);
  import "DPI-C" function void ctx_model_set_text(int kind, int run);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // Index registers
  logic [4*`KN_ROW_W-1:0] cfg_c_count;
  logic [`KN_ROW_W-1:0] cfg_text_len;
  logic [`KN_MEM_ADDR_W-1:0] cfg_kmer_base = 40'h3f_ffff_c000;

  // Start stream
  logic s_start_valid = 1'b0;
  logic s_start_ready;
  logic [`KN_JOB_W-1:0] s_start_job;
  logic [`KN_EPOCH_W-1:0] s_start_epoch;
  logic [`KN_RING_W-1:0] s_start_ring;
  logic [`KN_READ_IDX_W-1:0] s_start_read;
  logic [`KN_LEN_W-1:0] s_start_len;
  logic [`KN_MINLEN_W-1:0] s_start_minlen;
  logic [`KN_CAP_W-1:0] s_start_cap;
  logic [`KN_RESEED_LEN_W-1:0] start_reseed_len = '0;
  logic [`KN_RESEED_WIDTH_W-1:0] start_reseed_width = '0;
  logic [`KN_WORD_IDX_W-1:0] s_start_word;
  logic s_start_last;
  logic [`KN_WORD_W-1:0] s_start_bases;
  logic [`KN_WORD_BASES-1:0] s_start_nmask;
  logic [CTX_W:0] free_count;
  logic [`KN_RINGS-1:0] ring_drop = '0;

  // Between the two units
  logic kmer_valid;
  logic kmer_ready;
  logic [CTX_W-1:0] kmer_ctx;
  logic [`KN_KMER_W-1:0] kmer_value;
  logic kret_valid;
  logic kret_ready;
  logic [CTX_W-1:0] kret_ctx;
  logic [`KN_IVL_W-1:0] kret_ivl;
  logic [`KN_STATUS_W-1:0] kret_status;

  // Steps and results
  logic m_step_valid;
  logic m_step_ready = 1'b0;
  logic [CTX_W-1:0] m_step_ctx;
  logic m_step_dir;
  logic [`KN_SYM_W-1:0] m_step_sym;
  logic [`KN_IVL_W-1:0] m_step_ivl;
  logic [1:0] s_res_valid = 2'b00;
  logic [2*CTX_W-1:0] s_res_ctx;
  logic [2*`KN_IVL_W-1:0] s_res_ivl;
  logic [2*`KN_STATUS_W-1:0] s_res_status;

  // Summaries and records
  logic m_sum_valid;
  logic m_sum_ready = 1'b0;
  logic [`KN_EPOCH_W-1:0] m_sum_epoch;
  logic [`KN_READ_IDX_W-1:0] m_sum_read;
  logic [`KN_STATUS_W-1:0] m_sum_status;
  logic [`KN_FLAG_W-1:0] m_sum_flags;
  logic [`KN_SUM_PAYLOAD_W-1:0] m_sum_payload;
  logic [CTX_W-1:0] m_sum_ctx;
  logic m_rec_valid;
  logic m_rec_ready = 1'b0;
  logic [`KN_EPOCH_W-1:0] m_rec_epoch;
  logic [`KN_RECORD_W-1:0] m_rec_data;
  logic [CTX_W-1:0] m_rec_ctx;
  logic summary_taken;
  logic [CTX_W-1:0] summary_taken_ctx;
  logic late_taken = 1'b0;
  logic [CTX_W-1:0] late_taken_ctx = '0;
  logic ctx_busy;

  // Line reads, one stream per port, seen by the bench as one stream in
  // which the lowest port with a read goes first
  logic m_mem_valid;
  logic m_mem_ready = 1'b0;
  logic [`KN_LINE_W-1:0] m_mem_line;
  logic [`KN_MTAG_W-1:0] m_mem_tag;
  logic [`KN_PORTS-1:0] kmem_valid;
  logic [`KN_PORTS-1:0] kmem_ready;
  logic [`KN_PORTS*`KN_LINE_W-1:0] kmem_line;
  logic [`KN_PORTS*`KN_MTAG_W-1:0] kmem_tag;
  int mem_port;

  always_comb begin
    mem_port = 0;
    for (int port = `KN_PORTS - 1; port >= 0; port--) if (kmem_valid[port]) mem_port = port;
  end

  assign m_mem_valid = |kmem_valid;
  assign kmem_ready  = m_mem_ready ? (`KN_PORTS'(1) << mem_port) : '0;
  assign m_mem_line  = kmem_line[mem_port*`KN_LINE_W+:`KN_LINE_W];
  assign m_mem_tag   = kmem_tag[mem_port*`KN_MTAG_W+:`KN_MTAG_W];
  logic s_fill_valid = 1'b0;
  logic s_fill_ready;
  logic [`KN_MTAG_W-1:0] s_fill_tag;
  logic [`KN_MEM_DATA_W-1:0] s_fill_data;
  logic [`KN_MERR_W-1:0] s_fill_err;
  logic kmer_busy;

  kn_ctx #(
      .CONTEXTS  (CONTEXTS),
      .LIST_DEPTH(64)
  ) ctx (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_c_count   (cfg_c_count),
      .cfg_text_len  (cfg_text_len),
      .ring_drop     (ring_drop),
      .s_start_valid (s_start_valid),
      .s_start_ready (s_start_ready),
      .s_start_job   (s_start_job),
      .s_start_epoch (s_start_epoch),
      .s_start_ring  (s_start_ring),
      .s_start_read  (s_start_read),
      .s_start_len   (s_start_len),
      .s_start_minlen(s_start_minlen),
      .s_start_cap   (s_start_cap),
      .s_start_reseed_len(start_reseed_len),
      .s_start_reseed_width(start_reseed_width),
      .s_start_word  (s_start_word),
      .s_start_last  (s_start_last),
      .s_start_bases (s_start_bases),
      .s_start_nmask (s_start_nmask),
      .free_count    (free_count),
      .m_kmer_valid  (kmer_valid),
      .m_kmer_ready  (kmer_ready),
      .m_kmer_ctx    (kmer_ctx),
      .m_kmer_value  (kmer_value),
      .s_kret_valid  (kret_valid),
      .s_kret_ready  (kret_ready),
      .s_kret_ctx    (kret_ctx),
      .s_kret_ivl    (kret_ivl),
      .s_kret_status (kret_status),
      .m_step_valid  (m_step_valid),
      .m_step_ready  (m_step_ready),
      .m_step_ctx    (m_step_ctx),
      .m_step_dir    (m_step_dir),
      .m_step_sym    (m_step_sym),
      .m_step_ivl    (m_step_ivl),
      .s_res_valid   (s_res_valid),
      .s_res_ctx     (s_res_ctx),
      .s_res_ivl     (s_res_ivl),
      .s_res_status  (s_res_status),
      .m_sum_valid   (m_sum_valid),
      .m_sum_ready   (m_sum_ready),
      .m_sum_epoch   (m_sum_epoch),
      .m_sum_read    (m_sum_read),
      .m_sum_status  (m_sum_status),
      .m_sum_flags   (m_sum_flags),
      .m_sum_payload (m_sum_payload),
      .m_sum_ctx     (m_sum_ctx),
      .m_rec_valid   (m_rec_valid),
      .m_rec_ready   (m_rec_ready),
      .m_rec_epoch   (m_rec_epoch),
      .m_rec_data    (m_rec_data),
      .m_rec_ctx     (m_rec_ctx),
      .summary_taken (summary_taken),
      .summary_taken_ctx(summary_taken_ctx),
      .busy          (ctx_busy)
  );

  kn_kmer #(
      .CONTEXTS(CONTEXTS),
      .CREDITS (CREDITS)
  ) kmer (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_kmer_base(cfg_kmer_base),
      .s_req_valid  (kmer_valid),
      .s_req_ready  (kmer_ready),
      .s_req_ctx    (kmer_ctx),
      .s_req_value  (kmer_value),
      .m_mem_valid  (kmem_valid),
      .m_mem_ready  (kmem_ready),
      .m_mem_line   (kmem_line),
      .m_mem_tag    (kmem_tag),
      .s_fill_valid (s_fill_valid),
      .s_fill_ready (s_fill_ready),
      .s_fill_tag   (s_fill_tag),
      .s_fill_data  (s_fill_data),
      .s_fill_err   (s_fill_err),
      .m_ret_valid  (kret_valid),
      .m_ret_ready  (kret_ready),
      .m_ret_ctx    (kret_ctx),
      .m_ret_ivl    (kret_ivl),
      .m_ret_status (kret_status),
      .busy         (kmer_busy)
  );

  // Summaries the result writer has yet to take
  typedef struct {
    int ctx;
    longint due;
  } taken_t;
  taken_t taken_queue[$];
  bit summary_waiting[CONTEXTS];
  int takes_delayed = 0;

  // Settings
  int seed = 1;
  int reads = 200;
  int forward_len = 1500;
  int step_error_rate = 0;
  int line_error_rate = 0;
  int step_ready_percent = 70;
  int mem_ready_percent = 70;
  int sum_ready_percent = 70;
  int taken_delay = 0;

  int start_gap_percent = 30;
  int max_delay = 30;
  int reset_at = 0;
  int idle_after_reset = 0;
  bit [3:0] expect_park = 0;
  int expect_full = 0;
  int watchdog = 2000000;
  int bursts = 0;
  int short_percent = 0;
  int smem_percent = 0;
  int locate_percent = 0;
  int rec_ready_percent = 70;
  int a_run = 100;
  int homopolymer_reads = 0;
  int abort_at = 0;
  int reseed_len_arg = 0;
  int reseed_width_arg = 0;
  int reseed_mix = 0;
  int minlen_arg = 0;
  int plant_percent = 0;
  bit [7:0] expect_reseed = 0;
  int exact_steps = 0;
  int text_kind = 0;
  int text_run = 0;
  int forced_kind = 0;

  // Stall bursts: one output at a time held not ready for a while
  int stalled = 0;

  always @(posedge clk) begin
    if (bursts && cycle % 1000 == 0) stalled <= $urandom_range(0, 3);
  end

  // Scoreboard
  typedef enum {
    NOT_SENT,
    SENT,
    DONE,
    DROPPED
  } read_state_t;
  read_state_t read_state[`KN_MAX_READS];
  int read_len[`KN_MAX_READS];
  int expected_status[`KN_MAX_READS];
  int read_job[`KN_MAX_READS];
  int read_minlen[`KN_MAX_READS];
  int read_cap[`KN_MAX_READS];
  int expected_flags[`KN_MAX_READS];
  int read_kind[`KN_MAX_READS];
  int read_reseed_len[`KN_MAX_READS];
  int read_reseed_width[`KN_MAX_READS];
  typedef struct {
    logic [`KN_IVL_W-1:0] ivl;
    int start;
    int match_end;
    bit reseed;
  } smem_t;
  smem_t expected_records[`KN_MAX_READS][$];
  int records_seen = 0;
  logic [`KN_IVL_W-1:0] expected_ivl[`KN_MAX_READS];
  logic [`KN_EPOCH_W-1:0] read_epoch[`KN_MAX_READS];
  longint read_sent_at[`KN_MAX_READS];
  longint longest_read = 0;
  int errors = 0;
  int finished = 0;
  int dropped = 0;
  bit must_abort[`KN_MAX_READS];
  int read_of_ctx[CONTEXTS];
  int aborted_reads = 0;
  int aborted_in_flight = 0;
  int aborted_at_start = 0;
  int drop_ring_normal = 0;
  longint cycle = 0;

  // Coverage counters
  int start_stalls = 0;
  int parks = 0;
  int parks_of[8];
  int retries = 0;
  int status_seen[16];
  int special_lengths_done = 0;
  int both_lanes = 0;
  int steps_issued = 0;
  int events = 0;
  int step_list_reads = 0;
  int other_list_reads = 0;

  // Re-seed counters. A read is in a re-seed search while its count of
  // issued steps lies in one of the model's step ranges for its re-seeds.
  longint steps_of_read[`KN_MAX_READS];
  longint model_steps[`KN_MAX_READS];
  longint reseed_first_step[`KN_MAX_READS][$];
  longint reseed_last_step[`KN_MAX_READS][$];
  int reseed_error_of[`KN_MAX_READS];
  bit reseed_overflowed[`KN_MAX_READS];
  int reseed_reads = 0;
  int reseed_searches = 0;
  int reseed_records_expected = 0;
  int reseed_records_seen = 0;
  int reseed_overflow_seen = 0;
  int list_overflow_in_reseed = 0;
  int step_errors_in_reseed = 0;
  int line_errors_in_reseed = 0;
  int aborts_in_reseed = 0;
  int resets_in_reseed = 0;
  int reseed_table_starts = 0;
  int reseed_table_refused = 0;
  int expected_store_full = 0;
  int expected_list_overflow = 0;
  int expected_step_errors = 0;
  int expected_line_errors = 0;
  int step_counts_differ = 0;

  function automatic int ring_of(int id);
    if (abort_at > 0) return (id % 2 == 1) ? DROP_RING : KEPT_RING;
    return id % 16;
  endfunction

  // A run stops at its 100th error. The checkers' assertions keep firing every
  // cycle on a broken unit, so a run left to its watchdog writes a log of
  // many gigabytes.
  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("tb_ctx: cycle %0d: %s", cycle, message);
    if (errors == 100) begin
      $display("TEST FAILED: %0d errors by cycle %0d, run stopped", errors, cycle);
      $error("tb_ctx failed");
      $finish;
    end
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Step responder, a behavioural occurrence unit on two lanes
  typedef struct {
    int ctx;
    logic [`KN_IVL_W-1:0] ivl;
    logic [`KN_STATUS_W-1:0] status;
    longint due;
  } response_t;
  response_t step_pending[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      step_pending.delete();
      s_res_valid <= 2'b00;
      m_step_ready <= 1'b0;
    end else begin
      if (m_step_valid && m_step_ready) begin
        response_t response;
        int status;
        status = ctx_model_step(m_step_ivl[`KN_IVL_K], m_step_ivl[`KN_IVL_L], m_step_ivl[`KN_IVL_S],
                                m_step_dir, m_step_sym);
        response.ctx = m_step_ctx;
        response.ivl = {ctx_model_last(2)[39:0], ctx_model_last(1)[39:0], ctx_model_last(0)[39:0]};
        response.status = status;
        response.due = cycle + $urandom_range(1, max_delay);
        step_pending.push_back(response);
      end
      for (int lane = 0; lane < 2; lane++) begin
        int found;
        found = -1;
        foreach (step_pending[i]) begin
          if (found < 0 && step_pending[i].ctx % 2 == lane && step_pending[i].due <= cycle) found = i;
        end
        if (found >= 0) begin
          s_res_valid[lane] <= 1'b1;
          s_res_ctx[lane*CTX_W+:CTX_W] <= step_pending[found].ctx;
          s_res_ivl[lane*`KN_IVL_W+:`KN_IVL_W] <= step_pending[found].ivl;
          s_res_status[lane*`KN_STATUS_W+:`KN_STATUS_W] <= step_pending[found].status;
          step_pending.delete(found);
        end else begin
          s_res_valid[lane] <= 1'b0;
        end
      end
      m_step_ready <= ($urandom_range(0, 99) < step_ready_percent) && !(cycle % 1000 < 400 && stalled == 1);
    end
  end

  always @(posedge clk) if (rst_n && s_res_valid == 2'b11) both_lanes++;

  // 12-mer table memory, returns out of order
  typedef struct {
    logic [`KN_MTAG_W-1:0] tag;
    logic [`KN_MEM_DATA_W-1:0] data;
    logic [`KN_MERR_W-1:0] err;
    longint due;
  } fill_t;
  fill_t fill_pending[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_pending.delete();
      s_fill_valid <= 1'b0;
      m_mem_ready  <= 1'b0;
    end else begin
      if (s_fill_valid && !s_fill_ready) fail("line return not accepted");
      if (m_mem_valid && m_mem_ready) begin
        fill_t fill;
        int line;
        line = int'(m_mem_line - cfg_kmer_base[`KN_MEM_ADDR_W-1:6]);
        if (m_mem_tag[`KN_MTAG_KIND] != `KN_MTAG_KMER) fail("line read with a tag kind other than KMER");
        for (int slot = 0; slot < 4; slot++) begin
          int reserved;
          reserved = ctx_model_kmer(line * 4 + slot);
          fill.data[slot*128+:128] = {reserved[7:0], ctx_model_last(2)[39:0], ctx_model_last(1)[39:0],
                                      ctx_model_last(0)[39:0]};
        end
        fill.tag = m_mem_tag;
        fill.err = (ctx_model_line_error(line) == 1) ? `KN_MERR_SLVERR : `KN_MERR_OK;
        fill.due = cycle + $urandom_range(1, max_delay);
        fill_pending.push_back(fill);
      end
      begin
        int found;
        found = -1;
        if (!(s_fill_valid && !s_fill_ready)) begin
          foreach (fill_pending[i]) if (found < 0 && fill_pending[i].due <= cycle) found = i;
          if (found >= 0) begin
            s_fill_valid <= 1'b1;
            s_fill_tag   <= fill_pending[found].tag;
            s_fill_data  <= fill_pending[found].data;
            s_fill_err   <= fill_pending[found].err;
            fill_pending.delete(found);
          end else begin
            s_fill_valid <= 1'b0;
          end
        end
      end
      m_mem_ready <= ($urandom_range(0, 99) < mem_ready_percent) && !(cycle % 1000 < 400 && stalled == 2);
    end
  end

  // Summary sink
  always @(posedge clk) begin
    if (!rst_n) begin
      m_sum_ready <= 1'b0;
    end else begin
      if (m_sum_valid && m_sum_ready) begin
        int id;
        id = m_sum_read;
        if (read_state[id] != SENT) begin
          fail($sformatf("summary for read %0d in state %s", id, read_state[id].name()));
        end else begin
          read_state[id] = DONE;
          finished++;
          if (cycle - read_sent_at[id] > longest_read) longest_read = cycle - read_sent_at[id];
          status_seen[m_sum_status[3:0]]++;
          if (m_sum_epoch != read_epoch[id]) fail($sformatf("read %0d epoch %0d, expected %0d", id, m_sum_epoch, read_epoch[id]));
          if (must_abort[id] && m_sum_status != `KN_ST_ABORTED)
            fail($sformatf("read %0d: status %0d after its ring was dropped", id, m_sum_status));
          if (m_sum_status == `KN_ST_ABORTED) begin
            // Only the status byte of an ABORTED summary is defined
            aborted_reads++;
            if (abort_at == 0 || ring_of(id) != DROP_RING)
              fail($sformatf("read %0d on ring %0d ABORTED", id, ring_of(id)));
          end else if (read_job[id] != `KN_JOB_COUNT && expected_records[id].size() != 0) begin
            fail($sformatf("read %0d: summary before %0d of its records", id, expected_records[id].size()));
          end
          if (abort_at > 0 && ring_of(id) == DROP_RING && m_sum_status != `KN_ST_ABORTED)
            drop_ring_normal++;
          if (m_sum_status != `KN_ST_ABORTED && (m_sum_status != expected_status[id] ||
              m_sum_payload != expected_ivl[id] || m_sum_flags != expected_flags[id])) begin
            fail($sformatf("read %0d job %0d length %0d: status %0d flags %0d k %0d l %0d s %0d, expected status %0d flags %0d k %0d l %0d s %0d (re-seed length %0d width %0d, minimum %0d)",
                           id, read_job[id], read_len[id], m_sum_status, m_sum_flags, m_sum_payload[`KN_IVL_K],
                           m_sum_payload[`KN_IVL_L], m_sum_payload[`KN_IVL_S], expected_status[id],
                           expected_flags[id], expected_ivl[id][`KN_IVL_K], expected_ivl[id][`KN_IVL_L],
                           expected_ivl[id][`KN_IVL_S], read_reseed_len[id], read_reseed_width[id],
                           read_minlen[id]));
          end else if (m_sum_status != `KN_ST_ABORTED) begin
            if (read_job[id] != `KN_JOB_COUNT && steps_of_read[id] != model_steps[id]) begin
              step_counts_differ++;
              if (exact_steps)
                fail($sformatf("read %0d: %0d steps issued, %0d in the model (re-seed length %0d width %0d, minimum %0d)",
                               id, steps_of_read[id], model_steps[id], read_reseed_len[id], read_reseed_width[id],
                               read_minlen[id]));
            end
            if (m_sum_flags[`KN_FLAG_RESEED_OVERFLOW]) reseed_overflow_seen++;
            if (reseed_overflowed[id] && m_sum_flags[`KN_FLAG_LIST_OVERFLOW]) list_overflow_in_reseed++;
            if (reseed_error_of[id] == 1 && m_sum_status == `KN_ST_MEM_ERROR) step_errors_in_reseed++;
            if (reseed_error_of[id] == 2 && m_sum_status != `KN_ST_OK) line_errors_in_reseed++;
          end
        end
      end
      m_sum_ready <= ($urandom_range(0, 99) < sum_ready_percent) && !(cycle % 1000 < 400 && stalled == 3);
    end
  end

  // Record sink
  always @(posedge clk) begin
    if (!rst_n) begin
      m_rec_ready <= 1'b0;
    end else begin
      if (m_rec_valid && m_rec_ready) begin
        int id;
        smem_t want;
        logic [15:0] positions;
        logic capped;
        id = m_rec_data[143:128];
        records_seen++;
        if (read_state[id] != SENT || read_job[id] == `KN_JOB_COUNT) begin
          fail($sformatf("record for read %0d, which expects none", id));
        end else if (expected_records[id].size() == 0) begin
          fail($sformatf("read %0d: record beyond the expected ones (start %0d end %0d)", id,
                         m_rec_data[159:144], m_rec_data[175:160]));
        end else begin
          want = expected_records[id].pop_front();
          capped = (read_job[id] == `KN_JOB_LOCATE) && (want.ivl[`KN_IVL_S] > read_cap[id]);
          positions = (read_job[id] != `KN_JOB_LOCATE) ? 16'd0 :
              capped ? read_cap[id] : want.ivl[`KN_IVL_S];
          if (m_rec_data[119:0] != want.ivl || m_rec_data[127:120] != `KN_REC_TYPE_SMEM ||
              m_rec_data[159:144] != want.start || m_rec_data[175:160] != want.match_end ||
              m_rec_data[191:176] != positions || m_rec_data[199:192] != {4'd0, want.reseed, capped, 2'd0} ||
              m_rec_data[255:200] != '0 || m_rec_epoch != read_epoch[id]) begin
            fail($sformatf("read %0d record: start %0d end %0d s %0d flags %0h, expected start %0d end %0d s %0d k %0d l %0d re-seed %0d (re-seed length %0d width %0d, minimum %0d)",
                           id, m_rec_data[159:144], m_rec_data[175:160], m_rec_data[119:80], m_rec_data[199:192],
                           want.start, want.match_end, want.ivl[`KN_IVL_S], want.ivl[`KN_IVL_K],
                           want.ivl[`KN_IVL_L], want.reseed, read_reseed_len[id], read_reseed_width[id],
                           read_minlen[id]));
          end else if (want.reseed) begin
            reseed_records_seen++;
          end
        end
      end
      m_rec_ready <= ($urandom_range(0, 99) < rec_ready_percent) && !(cycle % 1000 < 400 && stalled == 0 && bursts != 0);
    end
  end

  // Abort checks. A start or a response taken while the read's ring is seen
  // dropped reaches stage 1 after the context's registered copy of the drop,
  // so the read must end ABORTED and its context may issue nothing more.
  always @(posedge clk) begin
    if (rst_n && abort_at > 0) begin
      if (cycle == abort_at) ring_drop[DROP_RING] <= 1'b1;

      if (kmer_valid && kmer_ready && must_abort[read_of_ctx[kmer_ctx]])
        fail($sformatf("12-mer request from context %0d of aborted read %0d", kmer_ctx, read_of_ctx[kmer_ctx]));
      if (m_step_valid && m_step_ready && must_abort[read_of_ctx[m_step_ctx]])
        fail($sformatf("step request from context %0d of aborted read %0d", m_step_ctx, read_of_ctx[m_step_ctx]));
      if (ctx.issue_record && must_abort[read_of_ctx[ctx.s4_ctx_reg]])
        fail($sformatf("record from context %0d of aborted read %0d", ctx.s4_ctx_reg, read_of_ctx[ctx.s4_ctx_reg]));

      if (s_start_valid && s_start_ready && s_start_last) begin
        if (ring_drop[ring_of(s_start_read)]) begin
          must_abort[s_start_read] = 1'b1;
          aborted_at_start++;
        end
      end
      if (kret_valid && kret_ready && ring_drop[ring_of(read_of_ctx[kret_ctx])] &&
          !must_abort[read_of_ctx[kret_ctx]]) begin
        must_abort[read_of_ctx[kret_ctx]] = 1'b1;
        aborted_in_flight++;
        if (in_reseed(read_of_ctx[kret_ctx])) aborts_in_reseed++;
      end
      for (int lane = 0; lane < 2; lane++) begin
        int id;
        id = read_of_ctx[s_res_ctx[lane*CTX_W+:CTX_W]];
        if (s_res_valid[lane] && ring_drop[ring_of(id)] && !must_abort[id]) begin
          must_abort[id] = 1'b1;
          aborted_in_flight++;
          if (in_reseed(id)) aborts_in_reseed++;
        end
      end
    end
  end

  function automatic bit in_reseed(int id);
    for (int r = 0; r < reseed_first_step[id].size(); r++) begin
      if (steps_of_read[id] > reseed_first_step[id][r] && steps_of_read[id] <= reseed_last_step[id][r]) return 1;
    end
    return 0;
  endfunction

  // Observed corners
  always @(posedge clk) begin
    if (rst_n) begin
      if (s_start_valid && !s_start_ready && free_count == 0) start_stalls++;
      if (ctx.s4_valid_reg && ctx.self_event && ctx.decide.action != 0 && ctx.decide.kept_action != 0) begin
        parks++;
        parks_of[ctx.decide.action]++;
      end
      if (ctx.s3_valid_reg && ctx.s3_kind_reg == 2'd3) retries++;
      if (ctx.s4_valid_reg) events++;
      if (m_step_valid && m_step_ready) steps_issued++;
    end
  end

  // Start stream driver
  task automatic send_read(int id);
    int words;
    words = (read_len[id] + 31) / 32;
    read_state[id] = SENT;
    read_sent_at[id] = cycle;
    for (int word = 0; word < words; word++) begin
      logic [`KN_WORD_W-1:0] bases;
      logic [`KN_WORD_BASES-1:0] nmask;
      bases = '0;
      nmask = '0;
      for (int j = 0; j < 32; j++) begin
        if (32 * word + j < read_len[id]) begin
          bases[2*j+:2] = ctx_model_read_base(id, 32 * word + j);
          nmask[j] = ctx_model_read_n(id, 32 * word + j);
        end
      end
      s_start_valid  = 1'b1;
      s_start_job    = read_job[id];
      s_start_epoch  = read_epoch[id];
      s_start_ring   = ring_of(id);
      s_start_read   = id;
      s_start_len    = read_len[id];
      s_start_minlen = read_minlen[id];
      s_start_cap    = read_cap[id];
      start_reseed_len = read_reseed_len[id];
      start_reseed_width = read_reseed_width[id];
      s_start_word   = word;
      s_start_last   = (word == words - 1);
      s_start_bases  = bases;
      s_start_nmask  = nmask;
      // The stream changes and ready is sampled at falling edges only, away
      // from the rising edge, so every simulator sees the same handshake
      while (!s_start_ready) @(negedge clk);
      @(negedge clk);
      if (word == words - 1 || $urandom_range(0, 99) < start_gap_percent / 3) begin
        s_start_valid = 1'b0;
        s_start_bases = 'x;
      end
      if (word != words - 1 && !s_start_valid) @(negedge clk);
    end
  endtask

  // Re-seed fields of a read: fixed by plusargs, or drawn from a mix of off,
  // the defaults, the extremes and random values
  function automatic void pick_reseed(int id);
    int draw;
    read_reseed_len[id] = 0;
    read_reseed_width[id] = 0;
    if (minlen_arg > 0) read_minlen[id] = minlen_arg;
    if (read_kind[id] == 9) begin
      read_minlen[id] = 40;
      read_reseed_len[id] = $urandom_range(1, 40);
      read_reseed_width[id] = $urandom_range(1, 20);
    end else if (reseed_mix) begin
      draw = $urandom_range(0, 99);
      if (draw < 15) begin
        return;
      end else if (draw < 45) begin
        read_minlen[id] = 19;
        read_reseed_len[id] = 28;
        read_reseed_width[id] = 10;
      end else if (draw < 60) begin
        read_reseed_len[id] = 1;
        read_reseed_width[id] = 65535;
      end else if (draw < 70) begin
        // Below the minimum length, so only reported SMEMs may qualify
        read_reseed_len[id] = $urandom_range(1, read_minlen[id] > 1 ? read_minlen[id] - 1 : 1);
        read_reseed_width[id] = $urandom_range(1, 20);
      end else if (draw < 75) begin
        read_reseed_len[id] = 320;
        read_reseed_width[id] = $urandom_range(1, 65535);
      end else if (draw < 85) begin
        // A long minimum length puts re-seed anchors near the fragment start,
        // where the 12-mer table start is allowed
        read_minlen[id] = $urandom_range(30, 40);
        read_reseed_len[id] = $urandom_range(1, read_minlen[id]);
        read_reseed_width[id] = $urandom_range(1, 20);
      end else begin
        read_reseed_len[id] = $urandom_range(1, 60);
        read_reseed_width[id] = (draw < 93) ? $urandom_range(1, 20) : $urandom_range(1, 65535);
      end
    end else if (reseed_len_arg > 0) begin
      read_reseed_len[id] = reseed_len_arg;
      read_reseed_width[id] = reseed_width_arg;
    end
  endfunction

  // Expected summary and records of an SMEM or locate read from the model
  function automatic void expect_smem(int id);
    pick_reseed(id);
    expected_status[id] = ctx_model_expect_smem(id, read_minlen[id], read_job[id], read_cap[id],
                                                step_error_rate != 0 || line_error_rate != 0,
                                                read_reseed_len[id], read_reseed_width[id]);
    if (ctx_model_record_count() > 8192) fail($sformatf("read %0d: more records than the model keeps", id));
    for (int r = 0; r < ctx_model_record_count() && r < 8192; r++) begin
      smem_t record;
      record.ivl = {ctx_model_record(r, 2)[39:0], ctx_model_record(r, 1)[39:0], ctx_model_record(r, 0)[39:0]};
      record.start = ctx_model_record(r, 3);
      record.match_end = ctx_model_record(r, 4);
      record.reseed = ctx_model_record(r, 5)[`KN_SREC_FLAG_RESEED];
      expected_records[id].push_back(record);
    end
    reseed_first_step[id].delete();
    reseed_last_step[id].delete();
    for (int r = 0; r < ctx_model_reseed_stat(9); r++) begin
      reseed_first_step[id].push_back(ctx_model_reseed_range(r, 0));
      reseed_last_step[id].push_back(ctx_model_reseed_range(r, 1));
    end
    model_steps[id] = ctx_model_reseed_stat(5);
    reseed_error_of[id] = ctx_model_reseed_stat(3);
    reseed_overflowed[id] = ctx_model_reseed_stat(2) != 0;
    if (ctx_model_record_flags() & (1 << `KN_FLAG_RESEED_OVERFLOW)) expected_store_full++;
    if (reseed_overflowed[id]) expected_list_overflow++;
    if (reseed_error_of[id] == 1) expected_step_errors++;
    if (reseed_error_of[id] == 2) expected_line_errors++;
    if (read_reseed_len[id] != 0) reseed_reads++;
    reseed_searches += ctx_model_reseed_stat(0);
    reseed_records_expected += ctx_model_reseed_stat(1);
    expected_flags[id] = ctx_model_record_flags();
    expected_ivl[id] = ctx_model_record_count();
    smem_reads++;
    if (ctx_model_record_flags() & 1) overflow_reads++;
  endfunction

  // Read set: the lengths that matter first, then a random mix
  function automatic void make_reads();
    static int specials[] = '{1, 11, 12, 13, 320, 2, 31, 32, 33, 44, 64, 65, 319, 12, 13, 320, 1, 11};
    static int run_lengths[] = '{200, 64, 65, 66, 120, 140, 170, 100, 256, 75, 320, 200};
    static int run_minimums[] = '{10, 10, 1, 20, 10, 1, 10, 20, 10, 13, 40, 20};
    for (int id = 0; id < reads; id++) begin
      int len;
      int kind;
      int draw;
      int run;
      run = id - (reads - homopolymer_reads);
      if (run >= 0) begin
        // Long runs of A that fill the list, against a text with a longer run
        len = run_lengths[run % run_lengths.size()];
        read_len[id] = len;
        read_epoch[id] = id % 128;
        read_state[id] = NOT_SENT;
        read_job[id] = (run % 3 == 2) ? `KN_JOB_LOCATE : `KN_JOB_SMEM;
        read_minlen[id] = run_minimums[run % run_minimums.size()];
        read_cap[id] = (read_job[id] == `KN_JOB_LOCATE) ? $urandom_range(1, 6) : 0;
        ctx_model_make_smem_read(id, len, (run % 2 == 0) ? 5 : 6);
        expected_records[id].delete();
        expect_smem(id);
        continue;
      end
      if (id < specials.size()) len = specials[id];
      else if ($urandom_range(0, 99) < short_percent) len = $urandom_range(12, 14);
      else if ($urandom_range(0, 1)) len = $urandom_range(1, 40);
      else len = $urandom_range(1, 320);
      draw = $urandom_range(0, 99);
      read_len[id] = len;
      read_epoch[id] = id % 128;
      read_state[id] = NOT_SENT;
      read_minlen[id] = 0;
      read_cap[id] = 0;
      expected_flags[id] = 0;
      expected_records[id].delete();
      if (draw < smem_percent + locate_percent) begin
        read_job[id] = (draw < smem_percent) ? `KN_JOB_SMEM : `KN_JOB_LOCATE;
        draw = $urandom_range(0, 99);
        kind = (draw < 40) ? 0 : (draw < 55) ? 4 : (draw < 75) ? 2 : (draw < 85) ? 3 : 1;
        if (kind == 3 && len < 80) len = $urandom_range(80, 200);
        if (plant_percent > 0 && $urandom_range(0, 99) < plant_percent) begin
          kind = $urandom_range(7, 8);
          len = (kind == 7) ? $urandom_range(110, 160) : $urandom_range(150, 200);
        end
        if (plant_percent > 0 && reseed_mix && $urandom_range(0, 99) < 10) begin
          kind = 9;
          len = $urandom_range(60, 200);
        end
        if (forced_kind > 0) begin
          kind = forced_read_kind(id);
          len = forced_read_length(id, len);
        end
        read_kind[id] = kind;
        read_len[id] = len;
        draw = $urandom_range(0, 99);
        read_minlen[id] = (draw < 20) ? 1 : (draw < 40) ? $urandom_range(12, 20) : $urandom_range(1, 40);
        if (read_job[id] == `KN_JOB_LOCATE) read_cap[id] = $urandom_range(1, 6);
        ctx_model_make_smem_read(id, len, kind);
        expect_smem(id);
      end else begin
        read_job[id] = `KN_JOB_COUNT;
        read_reseed_len[id] = 0;
        read_reseed_width[id] = 0;
        kind = (draw < 60) ? 0 : (draw < 85) ? 2 : 1;
        if (id < specials.size()) kind = id % 3 == 2 ? 2 : 0;
        ctx_model_make_read(id, len, kind);
        expected_status[id] = ctx_model_expect(id);
        expected_ivl[id] = {ctx_model_last(2)[39:0], ctx_model_last(1)[39:0], ctx_model_last(0)[39:0]};
      end
    end
  endfunction

  task automatic drive(int first, int last);
    @(negedge clk);
    for (int id = first; id < last; id++) begin
      while ($urandom_range(0, 99) < start_gap_percent && start_gap_percent < 100) @(negedge clk);
      send_read(id);
    end
  endtask

  int next_id = 0;
  int smem_reads = 0;
  int overflow_reads = 0;

  initial begin
    int mismatches;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("reads=%d", reads));
    void'($value$plusargs("forward_len=%d", forward_len));
    void'($value$plusargs("step_error_rate=%d", step_error_rate));
    void'($value$plusargs("line_error_rate=%d", line_error_rate));
    void'($value$plusargs("step_ready=%d", step_ready_percent));
    void'($value$plusargs("mem_ready=%d", mem_ready_percent));
    void'($value$plusargs("sum_ready=%d", sum_ready_percent));
    void'($value$plusargs("taken_delay=%d", taken_delay));
    void'($value$plusargs("start_gap=%d", start_gap_percent));
    void'($value$plusargs("max_delay=%d", max_delay));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("idle_after_reset=%d", idle_after_reset));
    void'($value$plusargs("expect_park=%d", expect_park));
    void'($value$plusargs("expect_full=%d", expect_full));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("bursts=%d", bursts));
    void'($value$plusargs("short=%d", short_percent));
    void'($value$plusargs("smem=%d", smem_percent));
    void'($value$plusargs("locate=%d", locate_percent));
    void'($value$plusargs("rec_ready=%d", rec_ready_percent));
    void'($value$plusargs("a_run=%d", a_run));
    void'($value$plusargs("homopolymer=%d", homopolymer_reads));
    void'($value$plusargs("abort_at=%d", abort_at));
    void'($value$plusargs("reseed_len=%d", reseed_len_arg));
    void'($value$plusargs("reseed_width=%d", reseed_width_arg));
    void'($value$plusargs("reseed_mix=%d", reseed_mix));
    void'($value$plusargs("minlen=%d", minlen_arg));
    void'($value$plusargs("plant=%d", plant_percent));
    void'($value$plusargs("expect_reseed=%d", expect_reseed));
    void'($value$plusargs("exact_steps=%d", exact_steps));
    void'($value$plusargs("text=%d", text_kind));
    void'($value$plusargs("text_run=%d", text_run));
    void'($value$plusargs("read_kind=%d", forced_kind));
    if (reseed_len_arg < 0 || reseed_len_arg > 320 || reseed_width_arg < 0 || reseed_width_arg > 65535 ||
        (reseed_len_arg == 0) != (reseed_width_arg == 0))
      fail($sformatf("re-seed length %0d and width %0d are not a valid pair", reseed_len_arg, reseed_width_arg));
    if (abort_at > 0) ring_drop = IDLE_DROPS;
    if (reads > `KN_MAX_READS) reads = `KN_MAX_READS;
    if (homopolymer_reads > reads) homopolymer_reads = reads;

    ctx_model_set_a_run(a_run);
    ctx_model_set_reseed_text(plant_percent > 0);
    ctx_model_set_text(text_kind, text_run);
    mismatches = ctx_model_init(seed, forward_len, step_error_rate, line_error_rate);
    if (mismatches != 0) fail($sformatf("model self-check: %0d mismatches", mismatches));
    for (int c = 0; c < 4; c++) cfg_c_count[c*`KN_ROW_W+:`KN_ROW_W] = ctx_model_count(c);
    cfg_text_len = ctx_model_count(4);
    make_reads();
    $display("tb_ctx: %0d contexts, %0d reads (%0d SMEM or locate, %0d with list overflow), text of %0d symbols",
             CONTEXTS, reads, smem_reads, overflow_reads, cfg_text_len);
    $display("tb_ctx: %0d anchors seeded from the 12-mer table in the model", ctx_model_seeded_anchors());
    if (ctx_model_seed_mismatches() != 0)
      fail($sformatf("12-mer seeding changed the records of %0d reads", ctx_model_seed_mismatches()));
    if (plant_percent > 0 && !ctx_model_planted()) fail("re-seed tiles not planted; the text needs 3,000 bases");
    if (reseed_reads > 0) begin
      reseed_table_starts = ctx_model_reseed_stat(7);
      reseed_table_refused = ctx_model_reseed_stat(8);
      $display("tb_ctx: %0d reads with re-seeding, %0d re-seed searches and %0d re-seed records in the model",
               reseed_reads, reseed_searches, reseed_records_expected);
      $display("tb_ctx: re-seeds from the 12-mer table %0d, table starts refused for size %0d",
               reseed_table_starts, reseed_table_refused);
      $display("tb_ctx: reads expected with RESEED_OVERFLOW %0d, a list overflow in a re-seed %0d, a step error in a re-seed %0d, a 12-mer line error in a re-seed %0d",
               expected_store_full, expected_list_overflow, expected_step_errors, expected_line_errors);
      $display("tb_ctx: records of %0d reads compared with plain two-round seeding as multisets, %0d differ",
               ctx_model_plain_checked(), ctx_model_plain_mismatches());
      if (ctx_model_plain_mismatches() != 0)
        fail($sformatf("model records differ from plain two-round seeding on %0d reads, first read %0d",
                       ctx_model_plain_mismatches(), ctx_model_plain_first_mismatch()));
      if (ctx_model_reseed_stat(6) != 0)
        fail($sformatf("%0d re-seed records break the re-seed rules by the naive count", ctx_model_reseed_stat(6)));
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Quiet cycles after reset. Neither unit holds work, so neither may
    // report busy, or the engine would not read idle.
    repeat (idle_after_reset) begin
      @(negedge clk);
      if (ctx_busy || kmer_busy) fail("busy after reset with nothing offered");
    end

    // Optional reset in mid-traffic; unfinished reads are dropped
    if (reset_at > 0) begin
      fork
        drive(0, reads / 2);
      join_none
      repeat (reset_at) @(posedge clk);
      disable fork;
      rst_n <= 1'b0;
      s_start_valid <= 1'b0;
      repeat (4) @(posedge clk);
      if (s_start_ready || m_step_valid || m_sum_valid || m_mem_valid || kret_valid)
        fail("valid or ready high in reset");
      for (int id = 0; id < reads / 2; id++) begin
        if (read_state[id] == SENT && in_reseed(id)) resets_in_reseed++;
        if (read_state[id] != DONE) begin
          read_state[id] = DROPPED;
          dropped++;
        end
      end
      rst_n <= 1'b1;
      next_id = reads / 2;
    end

    // Traffic starts in the first cycle after reset
    drive(next_id, reads);
    wait (finished + dropped == reads);
    wait (taken_queue.size() == 0);
    repeat (20) @(posedge clk);

    if (ctx_busy || kmer_busy) fail("busy after the last summary");
    if (free_count != CONTEXTS) fail($sformatf("free count %0d after the last summary", free_count));
    if (step_pending.size() != 0 || fill_pending.size() != 0) fail("responses left over");
    // expect_park is a mask of the request kinds that must have been parked
    if ((expect_park[0] && parks_of[1] == 0) || (expect_park[1] && parks_of[2] == 0) ||
        (expect_park[2] && parks_of[3] == 0) || (expect_park[3] && parks_of[4] == 0))
      fail($sformatf("parks by kind: 12-mer %0d, step %0d, summary %0d", parks_of[1], parks_of[2], parks_of[3]));
    if (expect_full && start_stalls == 0) fail("start stream never saw every context busy");
    if (taken_delay > 0 && takes_delayed == 0) fail("no summary was taken late");
    if (reset_at > 0 && dropped == 0) fail("reset dropped no read");
    if (homopolymer_reads > 0 && overflow_reads == 0) fail("no read overflowed the list");
    if (abort_at > 0) begin
      $display("tb_ctx: %0d reads ABORTED, %0d of them in flight and %0d at their start; %0d reads of the dropped ring finished normally",
               aborted_reads, aborted_in_flight, aborted_at_start, drop_ring_normal);
      if (aborted_in_flight == 0 || aborted_at_start == 0 || drop_ring_normal == 0)
        fail("the drop did not meet reads in flight, reads at their start and reads already done");
    end
    if (ctx_model_bad_steps() != 0) fail($sformatf("%0d steps on an interval outside the text", ctx_model_bad_steps()));
    if (reseed_reads > 0) begin
      $display("tb_ctx: re-seed records %0d seen of %0d expected, RESEED_OVERFLOW summaries %0d, list overflows in a re-seed %0d",
               reseed_records_seen, reseed_records_expected, reseed_overflow_seen, list_overflow_in_reseed);
      $display("tb_ctx: errors in a re-seed: step %0d, 12-mer line %0d; re-seeds met by the drop %0d, by the reset %0d",
               step_errors_in_reseed, line_errors_in_reseed, aborts_in_reseed, resets_in_reseed);
      // The engine may skip fragments shorter than the minimum length, so a
      // difference here fails only under +exact_steps
      $display("tb_ctx: %0d finished SMEM or locate reads issued a step count other than the model's",
               step_counts_differ);
    end
    // expect_reseed is a mask of the re-seed cases that must have happened
    if (expect_reseed[0] && reseed_records_seen == 0) fail("no re-seed record seen");
    if (expect_reseed[1] && reseed_overflow_seen == 0) fail("no RESEED_OVERFLOW summary seen");
    if (expect_reseed[2] && list_overflow_in_reseed == 0) fail("no list overflow in a re-seed search");
    if (expect_reseed[3] && step_errors_in_reseed == 0) fail("no step error in a re-seed search");
    if (expect_reseed[4] && line_errors_in_reseed == 0) fail("no 12-mer line error in a re-seed search");
    if (expect_reseed[5] && aborts_in_reseed == 0) fail("the drop met no re-seed search");
    if (expect_reseed[6] && resets_in_reseed == 0) fail("the reset met no re-seed search");
    if (expect_reseed[7] && reseed_table_starts == 0) fail("no re-seed started from the 12-mer table");
    check_record_sizes();

    $display("tb_ctx: parks by kind: 12-mer %0d, step %0d, summary %0d, record %0d", parks_of[1], parks_of[2],
             parks_of[3], parks_of[4]);
    $display("tb_ctx: %0d finished, %0d dropped, %0d parks, %0d retries, %0d full stalls, %0d cycles with both lanes",
             finished, dropped, parks, retries, start_stalls, both_lanes);
    $display("tb_ctx: %0d records, %0d steps, %0d pipeline events in %0d cycles", records_seen, steps_issued,
             events, cycle);
    $display("tb_ctx: list reads at stage 1: %0d by step returns, %0d by other events", step_list_reads,
             other_list_reads);
    $display("tb_ctx: longest read %0d cycles from its first beat to its summary", longest_read);
    $display("tb_ctx: status OK %0d, MEM_ERROR %0d, FORMAT_ERROR %0d, cycles %0d", status_seen[0],
             status_seen[3], status_seen[4], cycle);
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("tb_ctx failed");
    end
    $finish;
  end

  initial begin
    void'($value$plusargs("watchdog=%d", watchdog));
    forever begin
      @(posedge clk);
      if (cycle > watchdog) begin
        $display("TEST FAILED: watchdog at cycle %0d, %0d of %0d reads finished", cycle, finished, reads);
        for (int id = 0, shown = 0; id < reads && shown < 10; id++) begin
          if (read_state[id] == SENT) begin
            $display("tb_ctx: read %0d unfinished: job %0d kind %0d length %0d, %0d steps issued of %0d in the model, re-seed length %0d width %0d, minimum %0d",
                     id, read_job[id], read_kind[id], read_len[id], steps_of_read[id], model_steps[id],
                     read_reseed_len[id], read_reseed_width[id], read_minlen[id]);
            shown++;
          end
        end
        $error("watchdog");
        $finish;
      end
    end
  end

  // Forced read kinds of the special texts (see the model). Runs of 30 A,
  // 29 A and 30 C take turns, first alone and then after a base that never
  // precedes them, and a 320-base read alternates between the planted repeat
  // and any start.
  function automatic int forced_read_kind(int id);
    if (forced_kind == 11) return (id % 6 < 3) ? ((id % 3 == 2) ? 12 : 11) : ((id % 3 == 2) ? 16 : 15);
    if (forced_kind == 13) return (id % 2 == 0) ? 13 : 14;
    return forced_kind;
  endfunction

  function automatic int forced_read_length(int id, int drawn);
    if (forced_kind == 11) return ((id % 3 == 1) ? 29 : 30) + ((id % 6 < 3) ? 0 : 1);
    if (forced_kind == 13) return 320;
    return drawn;
  endfunction

  // Records seen at the port by size. A passing run compared each of them
  // with the model, so these counts show which sizes were reached.
  bit [1:0] expect_below = 0;
  int expect_wide = 0;
  int reseed_size_one = 0;
  int size_zero = 0;
  int wide_first_round[3];
  int wide_reseed[2];

  initial begin
    void'($value$plusargs("expect_below=%d", expect_below));
    void'($value$plusargs("expect_wide=%d", expect_wide));
  end

  always @(posedge clk) begin
    if (rst_n && m_rec_valid && m_rec_ready) begin
      logic [39:0] size;
      logic reseed;
      size = m_rec_data[119:80];
      reseed = m_rec_data[192+`KN_SREC_FLAG_RESEED];
      // Every search has a minimum size of 1 or more, so a record of size 0
      // lies below it. On the rare-base text every re-seed source has size 1,
      // so a re-seed record of size 1 lies below its minimum of 2.
      if (reseed && size == 40'd1) reseed_size_one++;
      if (size == 40'd0) size_zero++;
      if (!reseed && size == 40'd32768) wide_first_round[0]++;
      if (!reseed && size == 40'd65535) wide_first_round[1]++;
      if (!reseed && size == 40'd65536) wide_first_round[2]++;
      if (reseed && size == 40'd32769) wide_reseed[0]++;
      if (reseed && size == 40'd65536) wide_reseed[1]++;
    end
  end

  function automatic void check_record_sizes();
    // expect_below is a mask: re-seed records of size 1, records of size 0
    if (expect_below != 0)
      $display("tb_ctx: re-seed records of size 1 %0d, records of size 0 %0d", reseed_size_one, size_zero);
    if (expect_below[0] && reseed_size_one == 0) fail("no re-seed record of size 1");
    if (expect_below[1] && size_zero == 0) fail("no record of size 0");
    if (expect_wide) begin
      $display("tb_ctx: first-round records of size 32,768 %0d, 65,535 %0d, 65,536 %0d; re-seed records of size 32,769 %0d, 65,536 %0d",
               wide_first_round[0], wide_first_round[1], wide_first_round[2], wide_reseed[0], wide_reseed[1]);
      if (wide_first_round[0] == 0 || wide_first_round[1] == 0 || wide_first_round[2] == 0 ||
          wide_reseed[0] == 0 || wide_reseed[1] == 0)
        fail("a size of the widest compare was not reached");
    end
  endfunction

  // Owner of each context and steps issued per read. This process stays
  // below the others, so that their random streams are as they were.
  always @(posedge clk) begin
    if (rst_n) begin
      if (s_start_valid && s_start_ready && s_start_last) begin
        read_of_ctx[ctx.beat_ctx] = s_start_read;
        steps_of_read[s_start_read] = 0;
      end
      if (m_step_valid && m_step_ready) steps_of_read[read_of_ctx[m_step_ctx]]++;
    end
  end

  // Stage 1 reads a list entry for a step return in PHASE_BACK or for another
  // event in PHASE_BACK_NEXT. A context enters PHASE_BACK_NEXT only with a
  // retry of its own in flight, so a step return must never find it there,
  // and the entry index that stage 1 picks for other step returns is never
  // used. Mutant M065 relies on this.
  always @(posedge clk) begin
    if (rst_n && ctx.s1_valid_reg && ctx.list_read) begin
      if (ctx.s1_kind_reg == 2'd1) begin
        step_list_reads++;
        if (ctx.prep.s1_phase != 3'd6)
          fail($sformatf("context %0d read its list for a step return in phase %0d", ctx.s1_ctx_reg,
                         ctx.prep.s1_phase));
      end else begin
        other_list_reads++;
      end
    end
  end

  // Result writer's take of each summary, in summary order and up to
  // +taken_delay cycles late. Its context must stay quiet until then,
  // because a record of the context's next read would reach the result
  // writer ahead of the summary. Without a delay the summary is taken in the
  // cycle it leaves, and no random draw is made, so that the other tests
  // keep their cycle patterns. This is the last process of the bench, so
  // the others keep their random seeds.
  assign summary_taken = (taken_delay == 0) ? (m_sum_valid && m_sum_ready) : late_taken;
  assign summary_taken_ctx = (taken_delay == 0) ? m_sum_ctx : late_taken_ctx;

  always @(posedge clk) begin
    if (!rst_n || taken_delay == 0) begin
      late_taken <= 1'b0;
      taken_queue.delete();
      foreach (summary_waiting[c]) summary_waiting[c] = 1'b0;
    end else begin
      if (m_sum_valid && m_sum_ready) begin
        taken_t take;
        take.ctx = m_sum_ctx;
        take.due = cycle + $urandom_range(0, taken_delay);
        if (taken_queue.size() != 0 && taken_queue[$].due > take.due) take.due = taken_queue[$].due;
        if (take.due > cycle) takes_delayed++;
        taken_queue.push_back(take);
        summary_waiting[m_sum_ctx] = 1'b1;
      end
      late_taken <= 1'b0;
      if (taken_queue.size() != 0 && taken_queue[0].due <= cycle) begin
        late_taken <= 1'b1;
        late_taken_ctx <= CTX_W'(taken_queue[0].ctx);
        summary_waiting[taken_queue[0].ctx] = 1'b0;
        void'(taken_queue.pop_front());
      end
      if (kmer_valid && kmer_ready && summary_waiting[kmer_ctx])
        fail($sformatf("context %0d sent a 12-mer lookup before the result writer took its summary", kmer_ctx));
      if (m_step_valid && m_step_ready && summary_waiting[m_step_ctx])
        fail($sformatf("context %0d sent a step before the result writer took its summary", m_step_ctx));
      if (m_rec_valid && m_rec_ready && summary_waiting[m_rec_ctx])
        fail($sformatf("context %0d sent a record before the result writer took its summary", m_rec_ctx));
    end
  end

endmodule

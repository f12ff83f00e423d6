// One search cluster: contexts, 12-mer unit, occ, bucket cache, walk engine and response routing
//
// Line returns from the four ports land in one fill queue per port and are
// steered by tag kind to the cache, the 12-mer unit or the walk engine, each
// served round-robin across the queues. Cache misses, 12-mer reads and sample
// reads share the cluster's single request stream to the ports through a
// round-robin arbiter and a skid buffer.
`include "kn_defs.vh"

module kn_cluster #(
    parameter CONTEXTS   = 512,
    parameter LIST_DEPTH = 64,
    parameter LINES      = 1024,
    parameter MSHRS      = 64,
    parameter FILL_DEPTH = 4,
    parameter WALKS      = CONTEXTS,
    parameter CTX_W      = $clog2(CONTEXTS)
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [          `KN_MEM_ADDR_W-1:0] cfg_bucket_base,
    input  wire [          `KN_MEM_ADDR_W-1:0] cfg_kmer_base,
    input  wire [          `KN_MEM_ADDR_W-1:0] cfg_sample_base,
    input  wire [            `KN_SSHIFT_W-1:0] cfg_sample_shift,
    input  wire [               `KN_ROW_W-1:0] cfg_primary,
    input  wire [             4*`KN_ROW_W-1:0] cfg_c_count,
    input  wire [               `KN_ROW_W-1:0] cfg_text_len,
    input  wire                                cfg_invalidate,
    input  wire [               `KN_RINGS-1:0] ring_drop,
    // read start stream
    input  wire                                s_start_valid,
    output wire                                s_start_ready,
    input  wire [               `KN_JOB_W-1:0] s_start_job,
    input  wire [             `KN_EPOCH_W-1:0] s_start_epoch,
    input  wire [              `KN_RING_W-1:0] s_start_ring,
    input  wire [          `KN_READ_IDX_W-1:0] s_start_read,
    input  wire [               `KN_LEN_W-1:0] s_start_len,
    input  wire [            `KN_MINLEN_W-1:0] s_start_minlen,
    input  wire [               `KN_CAP_W-1:0] s_start_cap,
    input  wire [          `KN_WORD_IDX_W-1:0] s_start_word,
    input  wire                                s_start_last,
    input  wire [              `KN_WORD_W-1:0] s_start_bases,
    input  wire [          `KN_WORD_BASES-1:0] s_start_nmask,
    output wire [                     CTX_W:0] free_count,
    // read summaries and records
    output wire                                m_sum_valid,
    input  wire                                m_sum_ready,
    output wire [             `KN_EPOCH_W-1:0] m_sum_epoch,
    output wire [          `KN_READ_IDX_W-1:0] m_sum_read,
    output wire [            `KN_STATUS_W-1:0] m_sum_status,
    output wire [              `KN_FLAG_W-1:0] m_sum_flags,
    output wire [       `KN_SUM_PAYLOAD_W-1:0] m_sum_payload,
    output wire [                   CTX_W-1:0] m_sum_ctx,
    output wire                                m_rec_valid,
    input  wire                                m_rec_ready,
    output wire [             `KN_EPOCH_W-1:0] m_rec_epoch,
    output wire [            `KN_RECORD_W-1:0] m_rec_data,
    output wire [                   CTX_W-1:0] m_rec_ctx,
    // locate work and finished walks
    input  wire                                s_loc_valid,
    output wire                                s_loc_ready,
    input  wire [             `KN_EPOCH_W-1:0] s_loc_epoch,
    input  wire [              `KN_RING_W-1:0] s_loc_ring,
    input  wire [          `KN_READ_IDX_W-1:0] s_loc_read,
    input  wire [               `KN_ROW_W-1:0] s_loc_k,
    input  wire [               `KN_ROW_W-1:0] s_loc_s,
    input  wire [         `KN_LOC_COUNT_W-1:0] s_loc_count,
    input  wire                                s_loc_capped,
    input  wire [               `KN_LEN_W-1:0] s_loc_len,
    input  wire [           `KN_REC_IDX_W-1:0] s_loc_slot,
    output wire                                m_walk_valid,
    input  wire                                m_walk_ready,
    output wire [             `KN_EPOCH_W-1:0] m_walk_epoch,
    output wire [          `KN_READ_IDX_W-1:0] m_walk_read,
    output wire [           `KN_REC_IDX_W-1:0] m_walk_slot,
    output wire [         `KN_LOC_COUNT_W-1:0] m_walk_occ,
    output wire [               `KN_LEN_W-1:0] m_walk_len,
    output wire [               `KN_ROW_W-1:0] m_walk_sa,
    output wire [            `KN_STATUS_W-1:0] m_walk_status,
    // DRAM line reads, port chosen at the top
    output wire                                m_mem_valid,
    input  wire                                m_mem_ready,
    output wire [              `KN_LINE_W-1:0] m_mem_line,
    output wire [              `KN_MTAG_W-1:0] m_mem_tag,
    // line returns, one input per port
    input  wire [               `KN_PORTS-1:0] s_mrsp_valid,
    output wire [               `KN_PORTS-1:0] s_mrsp_ready,
    input  wire [    `KN_PORTS*`KN_MTAG_W-1:0] s_mrsp_tag,
    input  wire [`KN_PORTS*`KN_MEM_DATA_W-1:0] s_mrsp_data,
    input  wire [    `KN_PORTS*`KN_MERR_W-1:0] s_mrsp_err,
    // counter events
    output wire [                         1:0] event_step,
    output wire [                         1:0] event_lookup,
    output wire [                         1:0] event_hit,
    output wire                                event_direct,
    output wire                                busy
);

  localparam SLOT_W = CTX_W + 2;
  localparam FILL_W = `KN_MTAG_W + `KN_MERR_W + `KN_MEM_DATA_W;
  localparam REQ_W = `KN_LINE_W + `KN_MTAG_W;
  localparam SOURCES = 3;
  localparam SRC_CACHE = 0;
  localparam SRC_KMER = 1;
  localparam SRC_SAMPLE = 2;

  // contexts to 12-mer unit
  wire kmer_req_valid;
  wire kmer_req_ready;
  wire [CTX_W-1:0] kmer_req_ctx;
  wire [`KN_KMER_W-1:0] kmer_req_value;
  wire kret_valid;
  wire kret_ready;
  wire [CTX_W-1:0] kret_ctx;
  wire [`KN_IVL_W-1:0] kret_ivl;
  wire [`KN_STATUS_W-1:0] kret_status;

  // contexts to occ
  wire step_valid;
  wire step_ready;
  wire [CTX_W-1:0] step_ctx;
  wire step_dir;
  wire [`KN_SYM_W-1:0] step_sym;
  wire [`KN_IVL_W-1:0] step_ivl;
  wire [1:0] res_valid;
  wire [2*CTX_W-1:0] res_ctx;
  wire [2*`KN_IVL_W-1:0] res_ivl;
  wire [2*`KN_STATUS_W-1:0] res_status;

  // occ to cache
  wire [1:0] lk_valid;
  wire [1:0] lk_ready;
  wire [2*`KN_LINE_W-1:0] lk_line;
  wire [2*SLOT_W-1:0] lk_slot;
  wire [1:0] crsp_valid;
  wire [2*SLOT_W-1:0] crsp_slot;
  wire [2*`KN_MEM_DATA_W-1:0] crsp_data;
  wire [2*`KN_MERR_W-1:0] crsp_err;

  // walk engine to occ, one lane per walk bank
  wire [1:0] lf_valid;
  wire [1:0] lf_ready;
  wire [2*CTX_W-1:0] lf_walk;
  wire [2*`KN_ROW_W-1:0] lf_row;
  wire [1:0] lfret_valid;
  wire [2*CTX_W-1:0] lfret_walk;
  wire [2*`KN_ROW_W-1:0] lfret_row;
  wire [2*`KN_STATUS_W-1:0] lfret_status;

  // line reads from the cache and the 12-mer unit
  wire [SOURCES-1:0] src_valid;
  wire [SOURCES-1:0] src_ready;
  wire [SOURCES*REQ_W-1:0] src_data;

  // line returns to the cache and the 12-mer unit
  wire cfill_valid;
  wire cfill_ready;
  wire [`KN_MTAG_W-1:0] cfill_tag;
  wire [`KN_MEM_DATA_W-1:0] cfill_data;
  wire [`KN_MERR_W-1:0] cfill_err;
  wire kfill_valid;
  wire kfill_ready;
  wire [`KN_MTAG_W-1:0] kfill_tag;
  wire [`KN_MEM_DATA_W-1:0] kfill_data;
  wire [`KN_MERR_W-1:0] kfill_err;
  wire kmer_fill_valid;
  wire kmer_fill_ready;
  wire [FILL_W-1:0] kmer_fill_data;
  wire wfill_valid;
  wire [`KN_MTAG_W-1:0] wfill_tag;
  wire [`KN_MEM_DATA_W-1:0] wfill_data;
  wire [`KN_MERR_W-1:0] wfill_err;

  wire ctx_busy;
  wire kmer_busy;
  wire occ_busy;
  wire cache_busy;
  wire walk_busy;
  wire [1:0] cache_hit;

  kn_ctx #(
      .CONTEXTS  (CONTEXTS),
      .LIST_DEPTH(LIST_DEPTH)
  ) u_ctx (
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
      .s_start_word  (s_start_word),
      .s_start_last  (s_start_last),
      .s_start_bases (s_start_bases),
      .s_start_nmask (s_start_nmask),
      .free_count    (free_count),
      .m_kmer_valid  (kmer_req_valid),
      .m_kmer_ready  (kmer_req_ready),
      .m_kmer_ctx    (kmer_req_ctx),
      .m_kmer_value  (kmer_req_value),
      .s_kret_valid  (kret_valid),
      .s_kret_ready  (kret_ready),
      .s_kret_ctx    (kret_ctx),
      .s_kret_ivl    (kret_ivl),
      .s_kret_status (kret_status),
      .m_step_valid  (step_valid),
      .m_step_ready  (step_ready),
      .m_step_ctx    (step_ctx),
      .m_step_dir    (step_dir),
      .m_step_sym    (step_sym),
      .m_step_ivl    (step_ivl),
      .s_res_valid   (res_valid),
      .s_res_ctx     (res_ctx),
      .s_res_ivl     (res_ivl),
      .s_res_status  (res_status),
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
      .busy          (ctx_busy)
  );

  kn_kmer #(
      .CONTEXTS(CONTEXTS)
  ) u_kmer (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_kmer_base(cfg_kmer_base),
      .s_req_valid  (kmer_req_valid),
      .s_req_ready  (kmer_req_ready),
      .s_req_ctx    (kmer_req_ctx),
      .s_req_value  (kmer_req_value),
      .m_mem_valid  (src_valid[SRC_KMER]),
      .m_mem_ready  (src_ready[SRC_KMER]),
      .m_mem_line   (src_data[SRC_KMER*REQ_W+`KN_MTAG_W+:`KN_LINE_W]),
      .m_mem_tag    (src_data[SRC_KMER*REQ_W+:`KN_MTAG_W]),
      .s_fill_valid (kmer_fill_valid),
      .s_fill_ready (kmer_fill_ready),
      .s_fill_tag   (kmer_fill_data[0+:`KN_MTAG_W]),
      .s_fill_data  (kmer_fill_data[`KN_MTAG_W+`KN_MERR_W+:`KN_MEM_DATA_W]),
      .s_fill_err   (kmer_fill_data[`KN_MTAG_W+:`KN_MERR_W]),
      .m_ret_valid  (kret_valid),
      .m_ret_ready  (kret_ready),
      .m_ret_ctx    (kret_ctx),
      .m_ret_ivl    (kret_ivl),
      .m_ret_status (kret_status),
      .busy         (kmer_busy)
  );

  kn_occ #(
      .CONTEXTS(CONTEXTS)
  ) u_occ (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_bucket_base(cfg_bucket_base),
      .cfg_primary    (cfg_primary),
      .cfg_c_count    (cfg_c_count),
      .cfg_text_len   (cfg_text_len),
      .s_step_valid   (step_valid),
      .s_step_ready   (step_ready),
      .s_step_ctx     (step_ctx),
      .s_step_dir     (step_dir),
      .s_step_sym     (step_sym),
      .s_step_ivl     (step_ivl),
      .s_lf_valid     (lf_valid),
      .s_lf_ready     (lf_ready),
      .s_lf_walk      (lf_walk),
      .s_lf_row       (lf_row),
      .m_lk_valid     (lk_valid),
      .m_lk_ready     (lk_ready),
      .m_lk_line      (lk_line),
      .m_lk_slot      (lk_slot),
      .s_rsp_valid    (crsp_valid),
      .s_rsp_slot     (crsp_slot),
      .s_rsp_data     (crsp_data),
      .s_rsp_err      (crsp_err),
      .m_res_valid    (res_valid),
      .m_res_ctx      (res_ctx),
      .m_res_ivl      (res_ivl),
      .m_res_status   (res_status),
      .m_lf_valid     (lfret_valid),
      .m_lf_walk      (lfret_walk),
      .m_lf_row       (lfret_row),
      .m_lf_status    (lfret_status),
      .busy           (occ_busy)
  );

  kn_ocache #(
      .CONTEXTS(CONTEXTS),
      .LINES   (LINES),
      .MSHRS   (MSHRS)
  ) u_ocache (
      .clk         (clk),
      .rst_n       (rst_n),
      .invalidate  (cfg_invalidate),
      .s_lk_valid  (lk_valid),
      .s_lk_ready  (lk_ready),
      .s_lk_line   (lk_line),
      .s_lk_slot   (lk_slot),
      .m_rsp_valid (crsp_valid),
      .m_rsp_slot  (crsp_slot),
      .m_rsp_data  (crsp_data),
      .m_rsp_err   (crsp_err),
      .m_mem_valid (src_valid[SRC_CACHE]),
      .m_mem_ready (src_ready[SRC_CACHE]),
      .m_mem_line  (src_data[SRC_CACHE*REQ_W+`KN_MTAG_W+:`KN_LINE_W]),
      .m_mem_tag   (src_data[SRC_CACHE*REQ_W+:`KN_MTAG_W]),
      .s_fill_valid(cfill_valid),
      .s_fill_ready(cfill_ready),
      .s_fill_tag  (cfill_tag),
      .s_fill_data (cfill_data),
      .s_fill_err  (cfill_err),
      .event_hit   (cache_hit),
      .busy        (cache_busy)
  );

  kn_loc_walk #(
      .CONTEXTS(CONTEXTS),
      .WALKS   (WALKS)
  ) u_walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_sample_base (cfg_sample_base),
      .cfg_sample_shift(cfg_sample_shift),
      .cfg_primary     (cfg_primary),
      .cfg_text_len    (cfg_text_len),
      .ring_drop       (ring_drop),
      .s_loc_valid     (s_loc_valid),
      .s_loc_ready     (s_loc_ready),
      .s_loc_epoch     (s_loc_epoch),
      .s_loc_ring      (s_loc_ring),
      .s_loc_read      (s_loc_read),
      .s_loc_k         (s_loc_k),
      .s_loc_s         (s_loc_s),
      .s_loc_count     (s_loc_count),
      .s_loc_capped    (s_loc_capped),
      .s_loc_len       (s_loc_len),
      .s_loc_slot      (s_loc_slot),
      .m_lf_valid      (lf_valid),
      .m_lf_ready      (lf_ready),
      .m_lf_walk       (lf_walk),
      .m_lf_row        (lf_row),
      .s_lfret_valid   (lfret_valid),
      .s_lfret_walk    (lfret_walk),
      .s_lfret_row     (lfret_row),
      .s_lfret_status  (lfret_status),
      .m_mem_valid     (src_valid[SRC_SAMPLE]),
      .m_mem_ready     (src_ready[SRC_SAMPLE]),
      .m_mem_line      (src_data[SRC_SAMPLE*REQ_W+`KN_MTAG_W+:`KN_LINE_W]),
      .m_mem_tag       (src_data[SRC_SAMPLE*REQ_W+:`KN_MTAG_W]),
      .s_fill_valid    (wfill_valid),
      .s_fill_tag      (wfill_tag),
      .s_fill_data     (wfill_data),
      .s_fill_err      (wfill_err),
      .m_walk_valid    (m_walk_valid),
      .m_walk_ready    (m_walk_ready),
      .m_walk_epoch    (m_walk_epoch),
      .m_walk_read     (m_walk_read),
      .m_walk_slot     (m_walk_slot),
      .m_walk_occ      (m_walk_occ),
      .m_walk_len      (m_walk_len),
      .m_walk_sa       (m_walk_sa),
      .m_walk_status   (m_walk_status),
      .busy            (walk_busy)
  );

  // Request stream to the ports
  localparam SRC_INDEX_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;

  wire [SOURCES-1:0] src_grant;
  wire [SRC_INDEX_W-1:0] src_grant_index;
  wire [SRC_INDEX_W-1:0] pick_index;
  wire req_valid;
  wire req_ready;
  wire [REQ_W-1:0] req_data;
  wire [REQ_W-1:0] out_data;
  wire out_valid;

  kn_rr_arb #(
      .N(SOURCES)
  ) u_req_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (src_valid),
      .grant      (src_grant),
      .grant_index(src_grant_index),
      .advance    (req_valid & req_ready & (pick_index == src_grant_index))
  );

  // A request offered to the skid buffer stays offered until it is taken, so
  // the choice is held while the buffer is not ready.
  reg hold_reg;
  reg [SRC_INDEX_W-1:0] held_index_reg;

  always @(posedge clk) begin
    if (!rst_n) hold_reg <= 1'b0;
    else hold_reg <= req_valid & ~req_ready;
  end

  always @(posedge clk) begin
    held_index_reg <= pick_index;
  end

  assign pick_index = hold_reg ? held_index_reg : src_grant_index;
  assign req_valid  = |src_valid;
  // Padded to a power of two, so no index passes the end
  wire [(1<<SRC_INDEX_W)*REQ_W-1:0] src_table = {
    {((1 << SRC_INDEX_W) - SOURCES) * REQ_W{1'b0}}, src_data
  };

  assign req_data = src_table[pick_index*REQ_W+:REQ_W];

  genvar s;
  generate
    for (s = 0; s < SOURCES; s = s + 1) begin : g_src_ready
      assign src_ready[s] = req_ready & (pick_index == s);
    end
  endgenerate

  kn_skid #(
      .WIDTH(REQ_W)
  ) u_req_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(req_valid),
      .s_ready(req_ready),
      .s_data (req_data),
      .m_valid(out_valid),
      .m_ready(m_mem_ready),
      .m_data (out_data)
  );

  assign m_mem_valid = out_valid;
  assign m_mem_line  = out_data[`KN_MTAG_W+:`KN_LINE_W];
  assign m_mem_tag   = out_data[0+:`KN_MTAG_W];

  // Fill queues, one per port
  wire [`KN_PORTS-1:0] fq_valid;
  wire [`KN_PORTS-1:0] fq_ready;
  wire [`KN_PORTS*FILL_W-1:0] fq_data;
  wire [`KN_PORTS-1:0] fq_to_cache;
  wire [`KN_PORTS-1:0] fq_to_kmer;
  wire [`KN_PORTS-1:0] fq_to_walk;

  genvar p;
  generate
    for (p = 0; p < `KN_PORTS; p = p + 1) begin : g_fill
      wire [1:0] head_kind = fq_data[p*FILL_W+`KN_MTAG_KIND_LO+:2];
      wire [$clog2(FILL_DEPTH+1)-1:0] fq_count;

      kn_fifo #(
          .WIDTH(FILL_W),
          .DEPTH(FILL_DEPTH)
      ) u_fill_queue (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(s_mrsp_valid[p]),
          .s_ready(s_mrsp_ready[p]),
          .s_data({
            s_mrsp_data[p*`KN_MEM_DATA_W+:`KN_MEM_DATA_W],
            s_mrsp_err[p*`KN_MERR_W+:`KN_MERR_W],
            s_mrsp_tag[p*`KN_MTAG_W+:`KN_MTAG_W]
          }),
          .m_valid(fq_valid[p]),
          .m_ready(fq_ready[p]),
          .m_data(fq_data[p*FILL_W+:FILL_W]),
          .count(fq_count)
      );

      assign fq_to_cache[p] = fq_valid[p] &
          ((head_kind == `KN_MTAG_MSHR) | (head_kind == `KN_MTAG_DIRECT));
      assign fq_to_kmer[p] = fq_valid[p] & (head_kind == `KN_MTAG_KMER);
      assign fq_to_walk[p] = fq_valid[p] & (head_kind == `KN_MTAG_SAMPLE);
    end
  endgenerate

  // Steer queue heads to the cache, the 12-mer unit and the walk engine
  wire [`KN_PORTS-1:0] cache_grant;
  wire [1:0] cache_grant_index;
  wire [`KN_PORTS-1:0] kmer_grant;
  wire [1:0] kmer_grant_index;
  wire [1:0] cache_pick;
  wire [1:0] kmer_pick;
  wire [FILL_W-1:0] cache_entry = fq_data[cache_pick*FILL_W+:FILL_W];
  wire [FILL_W-1:0] kmer_entry = fq_data[kmer_pick*FILL_W+:FILL_W];

  // An offered return stays offered until taken, so each choice is held
  // while its receiver is not ready
  reg cache_hold_reg;
  reg kmer_hold_reg;
  reg [1:0] cache_held_reg;
  reg [1:0] kmer_held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cache_hold_reg <= 1'b0;
      kmer_hold_reg  <= 1'b0;
    end else begin
      cache_hold_reg <= cfill_valid & ~cfill_ready;
      kmer_hold_reg  <= kfill_valid & ~kfill_ready;
    end
  end

  always @(posedge clk) begin
    cache_held_reg <= cache_pick;
    kmer_held_reg  <= kmer_pick;
  end

  assign cache_pick = cache_hold_reg ? cache_held_reg : cache_grant_index;
  assign kmer_pick  = kmer_hold_reg ? kmer_held_reg : kmer_grant_index;

  kn_rr_arb #(
      .N(`KN_PORTS)
  ) u_cache_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (fq_to_cache),
      .grant      (cache_grant),
      .grant_index(cache_grant_index),
      .advance    (cfill_valid & cfill_ready & (cache_pick == cache_grant_index))
  );

  kn_rr_arb #(
      .N(`KN_PORTS)
  ) u_kmer_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (fq_to_kmer),
      .grant      (kmer_grant),
      .grant_index(kmer_grant_index),
      .advance    (kfill_valid & kfill_ready & (kmer_pick == kmer_grant_index))
  );

  assign cfill_valid = |fq_to_cache;
  assign cfill_tag   = cache_entry[0+:`KN_MTAG_W];
  assign cfill_err   = cache_entry[`KN_MTAG_W+:`KN_MERR_W];
  assign cfill_data  = cache_entry[`KN_MTAG_W+`KN_MERR_W+:`KN_MEM_DATA_W];
  assign kfill_valid = |fq_to_kmer;
  assign kfill_tag   = kmer_entry[0+:`KN_MTAG_W];
  assign kfill_err   = kmer_entry[`KN_MTAG_W+:`KN_MERR_W];
  assign kfill_data  = kmer_entry[`KN_MTAG_W+`KN_MERR_W+:`KN_MEM_DATA_W];

  // 12-mer returns pass a register slice on their way to the 12-mer unit, to
  // cut the path from the fill queues through the steering into its entry
  // select
  kn_skid #(
      .WIDTH(FILL_W)
  ) u_kmer_fill (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(kfill_valid),
      .s_ready(kfill_ready),
      .s_data ({kfill_data, kfill_err, kfill_tag}),
      .m_valid(kmer_fill_valid),
      .m_ready(kmer_fill_ready),
      .m_data (kmer_fill_data)
  );

  // The walk engine never stalls a sample return, so its choice needs no hold
  wire [`KN_PORTS-1:0] walk_grant;
  wire [1:0] walk_pick;
  wire [FILL_W-1:0] walk_entry = fq_data[walk_pick*FILL_W+:FILL_W];

  kn_rr_arb #(
      .N(`KN_PORTS)
  ) u_walk_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (fq_to_walk),
      .grant      (walk_grant),
      .grant_index(walk_pick),
      .advance    (wfill_valid)
  );

  assign wfill_valid = |fq_to_walk;
  assign wfill_tag   = walk_entry[0+:`KN_MTAG_W];
  assign wfill_err   = walk_entry[`KN_MTAG_W+:`KN_MERR_W];
  assign wfill_data  = walk_entry[`KN_MTAG_W+`KN_MERR_W+:`KN_MEM_DATA_W];

  generate
    for (p = 0; p < `KN_PORTS; p = p + 1) begin : g_fill_ready
      assign fq_ready[p] = (cfill_valid & cfill_ready & (cache_pick == p)) |
          (kfill_valid & kfill_ready & (kmer_pick == p)) | (wfill_valid & (walk_pick == p));
    end
  endgenerate

  // Counter events, registered
  reg [1:0] event_step_reg;
  reg [1:0] event_lookup_reg;
  reg event_direct_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_step_reg   <= 2'b00;
      event_lookup_reg <= 2'b00;
      event_direct_reg <= 1'b0;
    end else begin
      event_step_reg <= res_valid;
      event_lookup_reg <= lk_valid & lk_ready;
      event_direct_reg <= m_mem_valid & m_mem_ready & (m_mem_tag[`KN_MTAG_KIND] == `KN_MTAG_DIRECT);
    end
  end

  assign event_step   = event_step_reg;
  assign event_lookup = event_lookup_reg;
  assign event_direct = event_direct_reg;

  // The cache registers its hit events itself
  assign event_hit    = cache_hit;

  // Grants go by index, and the fill queues' occupancy is not needed
  wire unused = &{1'b0, src_grant, cache_grant, kmer_grant, walk_grant, g_fill[0].fq_count,
                  g_fill[1].fq_count, g_fill[2].fq_count, g_fill[3].fq_count};

  assign busy = ctx_busy | kmer_busy | occ_busy | cache_busy | walk_busy | (|fq_valid) | out_valid |
      kmer_fill_valid;

endmodule

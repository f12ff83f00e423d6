// One search cluster: contexts, 12-mer unit, occ, bucket cache, walk engine and the memory paths
//
// Line reads leave through kn_cluster_req, one queue per DRAM port, up to two
// a cycle: the cache banks' reads, which hold a place that kn_occ reserved as
// it picked their lookups while the port was open, and the 12-mer and sample
// reads, one stream per port from each source, which take the place that
// picks leave free.
// Line returns come back through kn_cluster_fill, one fill queue per port,
// steered by tag kind to the cache, the 12-mer unit or the walk engine.
`include "kn_defs.vh"

module kn_cluster #(
    parameter CONTEXTS         = 512,
    parameter LIST_DEPTH       = 64,
    parameter RESEED_DEPTH     = `KN_RESEED_DEPTH,
    parameter LINES            = 1024,
    parameter MSHRS            = 64,
    parameter FILL_DEPTH       = 4,
    parameter PORT_QUEUE_DEPTH = 20,
    parameter WALKS            = CONTEXTS,
    parameter CTX_W            = $clog2(CONTEXTS)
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
    input  wire [        `KN_RESEED_LEN_W-1:0] s_start_reseed_len,
    input  wire [      `KN_RESEED_WIDTH_W-1:0] s_start_reseed_width,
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
    input  wire                                summary_taken,
    input  wire [                   CTX_W-1:0] summary_taken_ctx,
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
    // DRAM line reads, one stream per port
    output wire [               `KN_PORTS-1:0] m_port_valid,
    input  wire [               `KN_PORTS-1:0] m_port_ready,
    output wire [    `KN_PORTS*`KN_LINE_W-1:0] m_port_line,
    output wire [    `KN_PORTS*`KN_MTAG_W-1:0] m_port_tag,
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

  // line reads, and the places of the port queues
  wire [`KN_PORTS-1:0] port_open;
  wire [`KN_PICK_PLACES_W*`KN_PORTS-1:0] rsv_count;
  wire [`KN_PORTS-1:0] picks_waiting;
  wire [1:0] rel_valid;
  wire [3:0] rel_port;
  wire [1:0] cmem_valid;
  wire [1:0] cmem_ready;
  wire [2*`KN_LINE_W-1:0] cmem_line;
  wire [2*`KN_MTAG_W-1:0] cmem_tag;
  wire [`KN_PORTS-1:0] kmem_valid;
  wire [`KN_PORTS-1:0] kmem_ready;
  wire [`KN_PORTS*`KN_LINE_W-1:0] kmem_line;
  wire [`KN_PORTS*`KN_MTAG_W-1:0] kmem_tag;
  wire [`KN_PORTS-1:0] smem_valid;
  wire [`KN_PORTS-1:0] smem_ready;
  wire [`KN_PORTS*`KN_LINE_W-1:0] smem_line;
  wire [`KN_PORTS*`KN_MTAG_W-1:0] smem_tag;

  // line returns
  wire [1:0] cfill_valid;
  wire [1:0] cfill_ready;
  wire [2*`KN_MTAG_W-1:0] cfill_tag;
  wire [2*`KN_MEM_DATA_W-1:0] cfill_data;
  wire [2*`KN_MERR_W-1:0] cfill_err;
  wire kfill_valid;
  wire kfill_ready;
  wire [`KN_MTAG_W-1:0] kfill_tag;
  wire [`KN_MEM_DATA_W-1:0] kfill_data;
  wire [`KN_MERR_W-1:0] kfill_err;
  wire wfill_valid;
  wire [`KN_MTAG_W-1:0] wfill_tag;
  wire [`KN_MEM_DATA_W-1:0] wfill_data;
  wire [`KN_MERR_W-1:0] wfill_err;

  wire ctx_busy;
  wire kmer_busy;
  wire occ_busy;
  wire cache_busy;
  wire walk_busy;
  wire request_busy;
  wire fill_busy;
  wire [1:0] cache_hit;

  kn_ctx #(
      .CONTEXTS(CONTEXTS),
      .LIST_DEPTH(LIST_DEPTH),
      .RESEED_DEPTH(RESEED_DEPTH)
  ) u_ctx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_c_count         (cfg_c_count),
      .cfg_text_len        (cfg_text_len),
      .ring_drop           (ring_drop),
      .s_start_valid       (s_start_valid),
      .s_start_ready       (s_start_ready),
      .s_start_job         (s_start_job),
      .s_start_epoch       (s_start_epoch),
      .s_start_ring        (s_start_ring),
      .s_start_read        (s_start_read),
      .s_start_len         (s_start_len),
      .s_start_minlen      (s_start_minlen),
      .s_start_cap         (s_start_cap),
      .s_start_reseed_len  (s_start_reseed_len),
      .s_start_reseed_width(s_start_reseed_width),
      .s_start_word        (s_start_word),
      .s_start_last        (s_start_last),
      .s_start_bases       (s_start_bases),
      .s_start_nmask       (s_start_nmask),
      .free_count          (free_count),
      .m_kmer_valid        (kmer_req_valid),
      .m_kmer_ready        (kmer_req_ready),
      .m_kmer_ctx          (kmer_req_ctx),
      .m_kmer_value        (kmer_req_value),
      .s_kret_valid        (kret_valid),
      .s_kret_ready        (kret_ready),
      .s_kret_ctx          (kret_ctx),
      .s_kret_ivl          (kret_ivl),
      .s_kret_status       (kret_status),
      .m_step_valid        (step_valid),
      .m_step_ready        (step_ready),
      .m_step_ctx          (step_ctx),
      .m_step_dir          (step_dir),
      .m_step_sym          (step_sym),
      .m_step_ivl          (step_ivl),
      .s_res_valid         (res_valid),
      .s_res_ctx           (res_ctx),
      .s_res_ivl           (res_ivl),
      .s_res_status        (res_status),
      .m_sum_valid         (m_sum_valid),
      .m_sum_ready         (m_sum_ready),
      .m_sum_epoch         (m_sum_epoch),
      .m_sum_read          (m_sum_read),
      .m_sum_status        (m_sum_status),
      .m_sum_flags         (m_sum_flags),
      .m_sum_payload       (m_sum_payload),
      .m_sum_ctx           (m_sum_ctx),
      .m_rec_valid         (m_rec_valid),
      .m_rec_ready         (m_rec_ready),
      .m_rec_epoch         (m_rec_epoch),
      .m_rec_data          (m_rec_data),
      .m_rec_ctx           (m_rec_ctx),
      .summary_taken       (summary_taken),
      .summary_taken_ctx   (summary_taken_ctx),
      .busy                (ctx_busy)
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
      .m_mem_valid  (kmem_valid),
      .m_mem_ready  (kmem_ready),
      .m_mem_line   (kmem_line),
      .m_mem_tag    (kmem_tag),
      .s_fill_valid (kfill_valid),
      .s_fill_ready (kfill_ready),
      .s_fill_tag   (kfill_tag),
      .s_fill_data  (kfill_data),
      .s_fill_err   (kfill_err),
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
      .port_open      (port_open),
      .rsv_count      (rsv_count),
      .picks_waiting  (picks_waiting),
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
      .rel_valid   (rel_valid),
      .rel_port    (rel_port),
      .m_mem_valid (cmem_valid),
      .m_mem_ready (cmem_ready),
      .m_mem_line  (cmem_line),
      .m_mem_tag   (cmem_tag),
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
      .m_mem_valid     (smem_valid),
      .m_mem_ready     (smem_ready),
      .m_mem_line      (smem_line),
      .m_mem_tag       (smem_tag),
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

  kn_cluster_req #(
      .DEPTH(PORT_QUEUE_DEPTH)
  ) u_req (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_open     (port_open),
      .rsv_count     (rsv_count),
      .picks_waiting (picks_waiting),
      .rel_valid     (rel_valid),
      .rel_port      (rel_port),
      .s_cache_valid (cmem_valid),
      .s_cache_ready (cmem_ready),
      .s_cache_line  (cmem_line),
      .s_cache_tag   (cmem_tag),
      .s_kmer_valid  (kmem_valid),
      .s_kmer_ready  (kmem_ready),
      .s_kmer_line   (kmem_line),
      .s_kmer_tag    (kmem_tag),
      .s_sample_valid(smem_valid),
      .s_sample_ready(smem_ready),
      .s_sample_line (smem_line),
      .s_sample_tag  (smem_tag),
      .m_port_valid  (m_port_valid),
      .m_port_ready  (m_port_ready),
      .m_port_line   (m_port_line),
      .m_port_tag    (m_port_tag),
      .busy          (request_busy)
  );

  kn_cluster_fill #(
      .DEPTH(FILL_DEPTH)
  ) u_fill (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_mrsp_valid (s_mrsp_valid),
      .s_mrsp_ready (s_mrsp_ready),
      .s_mrsp_tag   (s_mrsp_tag),
      .s_mrsp_data  (s_mrsp_data),
      .s_mrsp_err   (s_mrsp_err),
      .m_cache_valid(cfill_valid),
      .m_cache_ready(cfill_ready),
      .m_cache_tag  (cfill_tag),
      .m_cache_data (cfill_data),
      .m_cache_err  (cfill_err),
      .m_kmer_valid (kfill_valid),
      .m_kmer_ready (kfill_ready),
      .m_kmer_tag   (kfill_tag),
      .m_kmer_data  (kfill_data),
      .m_kmer_err   (kfill_err),
      .m_walk_valid (wfill_valid),
      .m_walk_tag   (wfill_tag),
      .m_walk_data  (wfill_data),
      .m_walk_err   (wfill_err),
      .busy         (fill_busy)
  );

  // Counter events, registered. Two direct reads can leave in one cycle,
  // and the counter takes one event a cycle from a cluster, so a second one
  // waits in a backlog count that drains a pulse a cycle.
  localparam BACKLOG_W = SLOT_W + 1;

  reg [1:0] event_step_reg;
  reg [1:0] event_lookup_reg;
  reg event_direct_reg;
  reg [BACKLOG_W-1:0] direct_backlog_reg;

  wire [1:0] direct_sent;
  assign direct_sent[0] = cmem_valid[0] && cmem_ready[0] &&
      (cmem_tag[`KN_MTAG_KIND_LO+:2] == `KN_MTAG_DIRECT);
  assign direct_sent[1] = cmem_valid[1] && cmem_ready[1] &&
      (cmem_tag[`KN_MTAG_W+`KN_MTAG_KIND_LO+:2] == `KN_MTAG_DIRECT);

  wire direct_waiting = direct_backlog_reg != {BACKLOG_W{1'b0}};
  wire [BACKLOG_W-1:0] direct_backlog_next = direct_backlog_reg +
      {{(BACKLOG_W - 1) {1'b0}}, direct_sent[0]} + {{(BACKLOG_W - 1) {1'b0}}, direct_sent[1]} -
      {{(BACKLOG_W - 1) {1'b0}}, direct_waiting};

  always @(posedge clk) begin
    if (!rst_n) begin
      event_step_reg     <= 2'b00;
      event_lookup_reg   <= 2'b00;
      event_direct_reg   <= 1'b0;
      direct_backlog_reg <= {BACKLOG_W{1'b0}};
    end else begin
      event_step_reg     <= res_valid;
      event_lookup_reg   <= lk_valid & lk_ready;
      event_direct_reg   <= direct_waiting;
      direct_backlog_reg <= direct_backlog_next;
    end
  end

  assign event_step   = event_step_reg;
  assign event_lookup = event_lookup_reg;
  assign event_direct = event_direct_reg;

  // The cache registers its hit events itself
  assign event_hit    = cache_hit;

  // Busy: the units' registered busies and our own, registered here
  reg glue_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) glue_busy_reg <= 1'b0;
    else glue_busy_reg <= direct_waiting | event_direct_reg;
  end

  assign busy = ctx_busy | kmer_busy | occ_busy | cache_busy | walk_busy | request_busy |
      fill_busy | glue_busy_reg;

endmodule

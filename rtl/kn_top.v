// Kennet-FMI engine top level
`include "kn_defs.vh"

module kn_top #(
    parameter CLUSTERS     = 4,
    parameter CONTEXTS     = 512,
    parameter LIST_DEPTH   = 64,
    parameter RESEED_DEPTH = `KN_RESEED_DEPTH,
    parameter LINES        = 1024,
    parameter MSHRS        = 64,
    parameter PORT_IDS     = 256,
    parameter WALKS        = 512,
    parameter EPOCHS       = 128,
    parameter CONTIGS      = 16384
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire [`KN_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                2:0] s_axil_awprot,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    input  wire [`KN_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                3:0] s_axil_wstrb,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    output wire [                1:0] s_axil_bresp,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    input  wire [`KN_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                2:0] s_axil_arprot,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,
    output wire [`KN_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                1:0] s_axil_rresp,
    output wire                       m_axi_host_awvalid,
    input  wire                       m_axi_host_awready,
    output wire [`KN_HOST_ADDR_W-1:0] m_axi_host_awaddr,
    output wire [  `KN_HOST_ID_W-1:0] m_axi_host_awid,
    output wire [                7:0] m_axi_host_awlen,
    output wire [                2:0] m_axi_host_awsize,
    output wire [                1:0] m_axi_host_awburst,
    output wire [                3:0] m_axi_host_awcache,
    output wire [                2:0] m_axi_host_awprot,
    output wire                       m_axi_host_wvalid,
    input  wire                       m_axi_host_wready,
    output wire [`KN_HOST_DATA_W-1:0] m_axi_host_wdata,
    output wire [`KN_HOST_STRB_W-1:0] m_axi_host_wstrb,
    output wire                       m_axi_host_wlast,
    input  wire                       m_axi_host_bvalid,
    output wire                       m_axi_host_bready,
    input  wire [  `KN_HOST_ID_W-1:0] m_axi_host_bid,
    input  wire [                1:0] m_axi_host_bresp,
    output wire                       m_axi_host_arvalid,
    input  wire                       m_axi_host_arready,
    output wire [`KN_HOST_ADDR_W-1:0] m_axi_host_araddr,
    output wire [  `KN_HOST_ID_W-1:0] m_axi_host_arid,
    output wire [                7:0] m_axi_host_arlen,
    output wire [                2:0] m_axi_host_arsize,
    output wire [                1:0] m_axi_host_arburst,
    output wire [                3:0] m_axi_host_arcache,
    output wire [                2:0] m_axi_host_arprot,
    input  wire                       m_axi_host_rvalid,
    output wire                       m_axi_host_rready,
    input  wire [`KN_HOST_DATA_W-1:0] m_axi_host_rdata,
    input  wire [  `KN_HOST_ID_W-1:0] m_axi_host_rid,
    input  wire [                1:0] m_axi_host_rresp,
    input  wire                       m_axi_host_rlast,
    output wire                       m_axi_mem0_arvalid,
    input  wire                       m_axi_mem0_arready,
    output wire [ `KN_MEM_ADDR_W-1:0] m_axi_mem0_araddr,
    output wire [   `KN_MEM_ID_W-1:0] m_axi_mem0_arid,
    output wire [                7:0] m_axi_mem0_arlen,
    output wire [                2:0] m_axi_mem0_arsize,
    output wire [                1:0] m_axi_mem0_arburst,
    input  wire                       m_axi_mem0_rvalid,
    output wire                       m_axi_mem0_rready,
    input  wire [ `KN_MEM_DATA_W-1:0] m_axi_mem0_rdata,
    input  wire [   `KN_MEM_ID_W-1:0] m_axi_mem0_rid,
    input  wire [                1:0] m_axi_mem0_rresp,
    input  wire                       m_axi_mem0_rlast,
    output wire                       m_axi_mem1_arvalid,
    input  wire                       m_axi_mem1_arready,
    output wire [ `KN_MEM_ADDR_W-1:0] m_axi_mem1_araddr,
    output wire [   `KN_MEM_ID_W-1:0] m_axi_mem1_arid,
    output wire [                7:0] m_axi_mem1_arlen,
    output wire [                2:0] m_axi_mem1_arsize,
    output wire [                1:0] m_axi_mem1_arburst,
    input  wire                       m_axi_mem1_rvalid,
    output wire                       m_axi_mem1_rready,
    input  wire [ `KN_MEM_DATA_W-1:0] m_axi_mem1_rdata,
    input  wire [   `KN_MEM_ID_W-1:0] m_axi_mem1_rid,
    input  wire [                1:0] m_axi_mem1_rresp,
    input  wire                       m_axi_mem1_rlast,
    output wire                       m_axi_mem2_arvalid,
    input  wire                       m_axi_mem2_arready,
    output wire [ `KN_MEM_ADDR_W-1:0] m_axi_mem2_araddr,
    output wire [   `KN_MEM_ID_W-1:0] m_axi_mem2_arid,
    output wire [                7:0] m_axi_mem2_arlen,
    output wire [                2:0] m_axi_mem2_arsize,
    output wire [                1:0] m_axi_mem2_arburst,
    input  wire                       m_axi_mem2_rvalid,
    output wire                       m_axi_mem2_rready,
    input  wire [ `KN_MEM_DATA_W-1:0] m_axi_mem2_rdata,
    input  wire [   `KN_MEM_ID_W-1:0] m_axi_mem2_rid,
    input  wire [                1:0] m_axi_mem2_rresp,
    input  wire                       m_axi_mem2_rlast,
    output wire                       m_axi_mem3_arvalid,
    input  wire                       m_axi_mem3_arready,
    output wire [ `KN_MEM_ADDR_W-1:0] m_axi_mem3_araddr,
    output wire [   `KN_MEM_ID_W-1:0] m_axi_mem3_arid,
    output wire [                7:0] m_axi_mem3_arlen,
    output wire [                2:0] m_axi_mem3_arsize,
    output wire [                1:0] m_axi_mem3_arburst,
    input  wire                       m_axi_mem3_rvalid,
    output wire                       m_axi_mem3_rready,
    input  wire [ `KN_MEM_DATA_W-1:0] m_axi_mem3_rdata,
    input  wire [   `KN_MEM_ID_W-1:0] m_axi_mem3_rid,
    input  wire [                1:0] m_axi_mem3_rresp,
    input  wire                       m_axi_mem3_rlast,
    output wire                       irq
);

  localparam CTX_W = $clog2(CONTEXTS);
  localparam SOURCES = CLUSTERS + 1;
  localparam ERR_SOURCES = 4;

  // index registers
  wire [`KN_MEM_ADDR_W-1:0] cfg_bucket_base;
  wire [`KN_MEM_ADDR_W-1:0] cfg_kmer_base;
  wire [`KN_ROW_W-1:0] cfg_primary;
  wire [4*`KN_ROW_W-1:0] cfg_c_count;
  wire [`KN_ROW_W-1:0] cfg_text_len;
  wire cfg_invalidate;

  // sample, strand and contig settings
  wire [`KN_MEM_ADDR_W-1:0] cfg_sample_base;
  wire [`KN_ROW_W-1:0] cfg_fwd_len;
  wire [`KN_SSHIFT_W-1:0] cfg_sample_shift;
  wire [$clog2(CONTIGS+1)-1:0] cfg_contig_count;
  wire contig_wr_valid;
  wire [$clog2(CONTIGS)-1:0] contig_wr_index;
  wire [`KN_ROW_W-1:0] contig_wr_start;

  // counter events and increments
  wire counter_clear;
  wire [`KN_COUNTERS*`KN_CNT_INC_W-1:0] count_inc;
  wire event_desc;
  wire [SOURCES-1:0] event_summary;
  wire [`KN_PORTS-1:0] event_dram;
  wire [2*CLUSTERS-1:0] event_step;
  wire [2*CLUSTERS-1:0] event_lookup;
  wire [2*CLUSTERS-1:0] event_hit;
  wire [CLUSTERS-1:0] event_direct;
  wire event_position;
  wire count_busy;

  // ring registers and state
  wire [`KN_RINGS-1:0] ring_enable;
  wire [`KN_RINGS*`KN_HOST_ADDR_W-1:0] ring_base;
  wire [`KN_RINGS*`KN_SIZE_LOG2_W-1:0] ring_size_log2;
  wire [`KN_RINGS*`KN_RIDX_W-1:0] ring_prod;
  wire [`KN_RINGS-1:0] ring_doorbell;
  wire [`KN_RINGS*`KN_HOST_ADDR_W-1:0] cpl_base;
  wire [`KN_RINGS*`KN_SIZE_LOG2_W-1:0] cpl_size_log2;
  wire [`KN_RINGS*`KN_RIDX_W-1:0] cpl_cons;
  wire [`KN_RINGS*`KN_HOST_ADDR_W-1:0] win_base;
  wire [`KN_RINGS*`KN_HOST_ADDR_W-1:0] win_limit;
  wire [`KN_RINGS-1:0] ring_abort_req;
  wire [`KN_RINGS-1:0] ring_clear;
  wire [`KN_RINGS*`KN_RIDX_W-1:0] ring_cons;
  wire [`KN_RINGS*`KN_RIDX_W-1:0] cpl_prod;
  wire [`KN_RINGS-1:0] ring_fetching;
  wire [`KN_RINGS-1:0] ring_open;
  wire [`KN_RINGS-1:0] ring_stop;
  wire [`KN_RINGS-1:0] ring_drop;
  wire [`KN_RINGS-1:0] ring_abort_active;
  wire [`KN_RINGS-1:0] ring_abort_done;
  wire [`KN_RINGS-1:0] ring_fault;
  wire [`KN_RINGS*`KN_STATUS_W-1:0] ring_error;
  wire [`KN_RINGS-1:0] ring_credit;
  wire [`KN_RINGS-1:0] irq_cpl_event;
  wire [`KN_RINGS-1:0] irq_err_event;

  // epoch allocation and descriptors
  wire alloc_valid;
  wire alloc_ready;
  wire [`KN_RING_W-1:0] alloc_ring;
  wire [`KN_EPOCH_W-1:0] alloc_epoch;
  wire desc_valid;
  wire desc_ready;
  wire [`KN_RING_W-1:0] desc_ring;
  wire [`KN_RIDX_W-1:0] desc_seq;
  wire [`KN_EPOCH_W-1:0] desc_epoch;
  wire [`KN_DESC_W-1:0] desc_data;
  wire desc_error;

  // epoch setup
  wire ep_valid;
  wire ep_ready;
  wire [`KN_EPOCH_W-1:0] ep_epoch;
  wire [`KN_RING_W-1:0] ep_ring;
  wire [`KN_RIDX_W-1:0] ep_seq;
  wire [`KN_TAG_W-1:0] ep_tag;
  wire [`KN_JOB_BYTE_W-1:0] ep_job;
  wire [`KN_READ_CNT_W-1:0] ep_count;
  wire [`KN_HOST_ADDR_W-1:0] ep_res_addr;
  wire [31:0] ep_res_size;
  wire [`KN_STATUS_W-1:0] ep_status;

  // host reads for the read decoder
  wire rd_valid;
  wire rd_ready;
  wire [`KN_HOST_ADDR_W-1:0] rd_addr;
  wire [4:0] rd_beats;
  wire rdata_valid;
  wire rdata_ready;
  wire [`KN_HOST_DATA_W-1:0] rdata_data;
  wire rdata_last;
  wire rdata_error;

  // host writes for the result writer
  wire wr_valid;
  wire wr_ready;
  wire [`KN_HOST_ADDR_W-1:0] wr_addr;
  wire [`KN_HOST_DATA_W-1:0] wr_data;
  wire [`KN_HOST_STRB_W-1:0] wr_strb;
  wire [`KN_EPOCH_W-1:0] wr_epoch;
  wire ack_valid;
  wire [`KN_EPOCH_W-1:0] ack_epoch;
  wire ack_error;

  // read start stream
  wire [CLUSTERS*(CTX_W+1)-1:0] cluster_free;
  wire [CLUSTERS-1:0] start_valid;
  wire [CLUSTERS-1:0] start_ready;
  wire [`KN_JOB_W-1:0] start_job;
  wire [`KN_EPOCH_W-1:0] start_epoch;
  wire [`KN_RING_W-1:0] start_ring;
  wire [`KN_READ_IDX_W-1:0] start_read;
  wire [`KN_LEN_W-1:0] start_len;
  wire [`KN_MINLEN_W-1:0] start_minlen;
  wire [`KN_CAP_W-1:0] start_cap;
  wire [`KN_RESEED_LEN_W-1:0] start_reseed_len;
  wire [`KN_RESEED_WIDTH_W-1:0] start_reseed_width;
  wire [`KN_WORD_IDX_W-1:0] start_word;
  wire start_last;
  wire [`KN_WORD_W-1:0] start_bases;
  wire [`KN_WORD_BASES-1:0] start_nmask;

  // summaries (clusters, then the read decoder) and records
  wire [SOURCES-1:0] src_sum_valid;
  wire [SOURCES-1:0] src_sum_ready;
  wire [SOURCES*`KN_EPOCH_W-1:0] src_sum_epoch;
  wire [SOURCES*`KN_READ_IDX_W-1:0] src_sum_read;
  wire [SOURCES*`KN_STATUS_W-1:0] src_sum_status;
  wire [SOURCES*`KN_FLAG_W-1:0] src_sum_flags;
  wire [SOURCES*`KN_SUM_PAYLOAD_W-1:0] src_sum_payload;
  wire [CLUSTERS*CTX_W-1:0] src_sum_ctx;
  wire [SOURCES-1:0] sum_valid;
  wire [SOURCES-1:0] sum_pending;
  wire [SOURCES-1:0] sum_ready;
  wire [SOURCES*`KN_EPOCH_W-1:0] sum_epoch;
  wire [SOURCES*`KN_READ_IDX_W-1:0] sum_read;
  wire [SOURCES*`KN_STATUS_W-1:0] sum_status;
  wire [SOURCES*`KN_FLAG_W-1:0] sum_flags;
  wire [SOURCES*`KN_SUM_PAYLOAD_W-1:0] sum_payload;
  wire [CLUSTERS-1:0] src_rec_valid;
  wire [CLUSTERS-1:0] src_rec_ready;
  wire [CLUSTERS*`KN_EPOCH_W-1:0] src_rec_epoch;
  wire [CLUSTERS*`KN_RECORD_W-1:0] src_rec_data;
  wire [CLUSTERS*CTX_W-1:0] src_rec_ctx;
  wire [CLUSTERS-1:0] rec_valid;
  wire [CLUSTERS-1:0] rec_ready;
  wire [CLUSTERS*`KN_EPOCH_W-1:0] rec_epoch;
  wire [CLUSTERS*`KN_RECORD_W-1:0] rec_data;
  wire [CLUSTERS*CTX_W-1:0] sum_ctx;
  wire [CLUSTERS*CTX_W-1:0] rec_ctx;
  wire [CLUSTERS-1:0] sum_taken;
  wire [CLUSTERS*CTX_W-1:0] sum_taken_ctx;

  // locate work, finished walks and position records
  wire [CLUSTERS-1:0] loc_valid;
  wire [CLUSTERS-1:0] loc_ready;
  wire [CLUSTERS*`KN_EPOCH_W-1:0] loc_epoch;
  wire [CLUSTERS*`KN_RING_W-1:0] loc_ring;
  wire [CLUSTERS*`KN_READ_IDX_W-1:0] loc_read;
  wire [CLUSTERS*`KN_ROW_W-1:0] loc_k;
  wire [CLUSTERS*`KN_ROW_W-1:0] loc_s;
  wire [CLUSTERS*`KN_LOC_COUNT_W-1:0] loc_count;
  wire [CLUSTERS-1:0] loc_capped;
  wire [CLUSTERS*`KN_LEN_W-1:0] loc_len;
  wire [CLUSTERS*`KN_REC_IDX_W-1:0] loc_slot;
  wire [CLUSTERS-1:0] src_walk_valid;
  wire [CLUSTERS-1:0] src_walk_ready;
  wire [CLUSTERS*`KN_EPOCH_W-1:0] src_walk_epoch;
  wire [CLUSTERS*`KN_READ_IDX_W-1:0] src_walk_read;
  wire [CLUSTERS*`KN_REC_IDX_W-1:0] src_walk_slot;
  wire [CLUSTERS*`KN_LOC_COUNT_W-1:0] src_walk_occ;
  wire [CLUSTERS*`KN_LEN_W-1:0] src_walk_len;
  wire [CLUSTERS*`KN_ROW_W-1:0] src_walk_sa;
  wire [CLUSTERS*`KN_STATUS_W-1:0] src_walk_status;
  wire [CLUSTERS-1:0] walk_valid;
  wire [CLUSTERS-1:0] walk_ready;
  wire [CLUSTERS*`KN_EPOCH_W-1:0] walk_epoch;
  wire [CLUSTERS*`KN_READ_IDX_W-1:0] walk_read;
  wire [CLUSTERS*`KN_REC_IDX_W-1:0] walk_slot;
  wire [CLUSTERS*`KN_LOC_COUNT_W-1:0] walk_occ;
  wire [CLUSTERS*`KN_LEN_W-1:0] walk_len;
  wire [CLUSTERS*`KN_ROW_W-1:0] walk_sa;
  wire [CLUSTERS*`KN_STATUS_W-1:0] walk_status;
  wire pos_valid;
  wire pos_ready;
  wire [`KN_EPOCH_W-1:0] pos_epoch;
  wire [`KN_REC_IDX_W-1:0] pos_slot;
  wire [`KN_RECORD_W-1:0] pos_data;

  // error events: DMA, read decoder, result writer (writes, then reads)
  wire [ERR_SOURCES-1:0] err_valid;
  wire [ERR_SOURCES*`KN_RING_W-1:0] err_ring;
  wire [ERR_SOURCES*`KN_STATUS_W-1:0] err_code;

  // cluster line reads and returns
  wire [CLUSTERS*`KN_PORTS-1:0] cl_mem_valid;
  wire [CLUSTERS*`KN_PORTS-1:0] cl_mem_ready;
  wire [CLUSTERS*`KN_PORTS*`KN_LINE_W-1:0] cl_mem_line;
  wire [CLUSTERS*`KN_PORTS*`KN_MTAG_W-1:0] cl_mem_tag;
  wire [`KN_PORTS*CLUSTERS-1:0] mp_req_valid;
  wire [`KN_PORTS*CLUSTERS-1:0] mp_req_ready;
  wire [`KN_PORTS*CLUSTERS*`KN_LINE_W-1:0] mp_req_line;
  wire [`KN_PORTS*CLUSTERS*`KN_MTAG_W-1:0] mp_req_tag;
  wire [`KN_PORTS*CLUSTERS-1:0] mp_rsp_valid;
  wire [`KN_PORTS*CLUSTERS-1:0] mp_rsp_ready;
  wire [`KN_PORTS*CLUSTERS*`KN_MTAG_W-1:0] mp_rsp_tag;
  wire [`KN_PORTS*`KN_MEM_DATA_W-1:0] mp_rsp_data;
  wire [`KN_PORTS*`KN_MERR_W-1:0] mp_rsp_err;
  wire [CLUSTERS*`KN_PORTS-1:0] cl_rsp_valid;
  wire [CLUSTERS*`KN_PORTS-1:0] cl_rsp_ready;
  wire [CLUSTERS*`KN_PORTS*`KN_MTAG_W-1:0] cl_rsp_tag;
  wire [CLUSTERS-1:0] cluster_busy;
  wire [`KN_PORTS-1:0] port_busy;
  wire dma_busy;
  wire rdec_busy;
  wire ret_busy;
  wire contig_busy;
  wire engine_idle;

  // DRAM port signals
  wire [`KN_PORTS-1:0] mem_arvalid;
  wire [`KN_PORTS-1:0] mem_arready;
  wire [`KN_PORTS*`KN_MEM_ADDR_W-1:0] mem_araddr;
  wire [`KN_PORTS*`KN_MEM_ID_W-1:0] mem_arid;
  wire [`KN_PORTS*8-1:0] mem_arlen;
  wire [`KN_PORTS*3-1:0] mem_arsize;
  wire [`KN_PORTS*2-1:0] mem_arburst;
  wire [`KN_PORTS-1:0] mem_rvalid;
  wire [`KN_PORTS-1:0] mem_rready;
  wire [`KN_PORTS*`KN_MEM_DATA_W-1:0] mem_rdata;
  wire [`KN_PORTS*`KN_MEM_ID_W-1:0] mem_rid;
  wire [`KN_PORTS*2-1:0] mem_rresp;
  wire [`KN_PORTS-1:0] mem_rlast;
  assign m_axi_mem0_arvalid = mem_arvalid[0];
  assign m_axi_mem1_arvalid = mem_arvalid[1];
  assign m_axi_mem2_arvalid = mem_arvalid[2];
  assign m_axi_mem3_arvalid = mem_arvalid[3];
  assign mem_arready[0] = m_axi_mem0_arready;
  assign mem_arready[1] = m_axi_mem1_arready;
  assign mem_arready[2] = m_axi_mem2_arready;
  assign mem_arready[3] = m_axi_mem3_arready;
  assign m_axi_mem0_araddr = mem_araddr[0*`KN_MEM_ADDR_W+:`KN_MEM_ADDR_W];
  assign m_axi_mem1_araddr = mem_araddr[1*`KN_MEM_ADDR_W+:`KN_MEM_ADDR_W];
  assign m_axi_mem2_araddr = mem_araddr[2*`KN_MEM_ADDR_W+:`KN_MEM_ADDR_W];
  assign m_axi_mem3_araddr = mem_araddr[3*`KN_MEM_ADDR_W+:`KN_MEM_ADDR_W];
  assign m_axi_mem0_arid = mem_arid[0*`KN_MEM_ID_W+:`KN_MEM_ID_W];
  assign m_axi_mem1_arid = mem_arid[1*`KN_MEM_ID_W+:`KN_MEM_ID_W];
  assign m_axi_mem2_arid = mem_arid[2*`KN_MEM_ID_W+:`KN_MEM_ID_W];
  assign m_axi_mem3_arid = mem_arid[3*`KN_MEM_ID_W+:`KN_MEM_ID_W];
  assign m_axi_mem0_arlen = mem_arlen[0*8+:8];
  assign m_axi_mem1_arlen = mem_arlen[1*8+:8];
  assign m_axi_mem2_arlen = mem_arlen[2*8+:8];
  assign m_axi_mem3_arlen = mem_arlen[3*8+:8];
  assign m_axi_mem0_arsize = mem_arsize[0*3+:3];
  assign m_axi_mem1_arsize = mem_arsize[1*3+:3];
  assign m_axi_mem2_arsize = mem_arsize[2*3+:3];
  assign m_axi_mem3_arsize = mem_arsize[3*3+:3];
  assign m_axi_mem0_arburst = mem_arburst[0*2+:2];
  assign m_axi_mem1_arburst = mem_arburst[1*2+:2];
  assign m_axi_mem2_arburst = mem_arburst[2*2+:2];
  assign m_axi_mem3_arburst = mem_arburst[3*2+:2];
  assign mem_rvalid[0] = m_axi_mem0_rvalid;
  assign mem_rvalid[1] = m_axi_mem1_rvalid;
  assign mem_rvalid[2] = m_axi_mem2_rvalid;
  assign mem_rvalid[3] = m_axi_mem3_rvalid;
  assign m_axi_mem0_rready = mem_rready[0];
  assign m_axi_mem1_rready = mem_rready[1];
  assign m_axi_mem2_rready = mem_rready[2];
  assign m_axi_mem3_rready = mem_rready[3];
  assign mem_rdata[0*`KN_MEM_DATA_W+:`KN_MEM_DATA_W] = m_axi_mem0_rdata;
  assign mem_rdata[1*`KN_MEM_DATA_W+:`KN_MEM_DATA_W] = m_axi_mem1_rdata;
  assign mem_rdata[2*`KN_MEM_DATA_W+:`KN_MEM_DATA_W] = m_axi_mem2_rdata;
  assign mem_rdata[3*`KN_MEM_DATA_W+:`KN_MEM_DATA_W] = m_axi_mem3_rdata;
  assign mem_rid[0*`KN_MEM_ID_W+:`KN_MEM_ID_W] = m_axi_mem0_rid;
  assign mem_rid[1*`KN_MEM_ID_W+:`KN_MEM_ID_W] = m_axi_mem1_rid;
  assign mem_rid[2*`KN_MEM_ID_W+:`KN_MEM_ID_W] = m_axi_mem2_rid;
  assign mem_rid[3*`KN_MEM_ID_W+:`KN_MEM_ID_W] = m_axi_mem3_rid;
  assign mem_rresp[0*2+:2] = m_axi_mem0_rresp;
  assign mem_rresp[1*2+:2] = m_axi_mem1_rresp;
  assign mem_rresp[2*2+:2] = m_axi_mem2_rresp;
  assign mem_rresp[3*2+:2] = m_axi_mem3_rresp;
  assign mem_rlast[0] = m_axi_mem0_rlast;
  assign mem_rlast[1] = m_axi_mem1_rlast;
  assign mem_rlast[2] = m_axi_mem2_rlast;
  assign mem_rlast[3] = m_axi_mem3_rlast;

  // Idle gathering. Every unit's busy comes from a register and is one cycle
  // late, so the transfers between units are delayed by one register here
  // as well. All terms then show the same cycle, and work in a hand-off is
  // always seen on one side of it. The flag is registered once more, because
  // it gathers from the whole die.
  reg link_busy_reg;
  reg engine_idle_reg;

  always @(posedge clk) begin
    if (!rst_n) link_busy_reg <= 1'b0;
    else link_busy_reg <= (|mp_req_valid) | (|sum_pending) | (|rec_valid) | (|walk_valid);
  end

  always @(posedge clk) begin
    if (!rst_n) engine_idle_reg <= 1'b1;
    else
      engine_idle_reg <= ~(|cluster_busy) & ~(|port_busy) & ~dma_busy & ~rdec_busy & ~ret_busy &
          ~contig_busy & ~count_busy & ~link_busy_reg;
  end

  assign engine_idle = engine_idle_reg;

  // Counters
  assign event_desc = desc_valid & desc_ready & ~desc_error;
  assign event_summary = sum_valid & sum_ready;
  assign event_dram = mem_arvalid & mem_arready;
  assign event_position = pos_valid & pos_ready & (pos_data[`KN_POS_STATUS] == `KN_ST_OK);

  kn_count_sum #(
      .CLUSTERS(CLUSTERS),
      .SOURCES (SOURCES)
  ) u_count_sum (
      .clk           (clk),
      .rst_n         (rst_n),
      .counter_clear (counter_clear),
      .event_desc    (event_desc),
      .event_summary (event_summary),
      .event_step    (event_step),
      .event_lookup  (event_lookup),
      .event_hit     (event_hit),
      .event_dram    (event_dram),
      .event_direct  (event_direct),
      .event_position(event_position),
      .count_inc     (count_inc),
      .busy          (count_busy)
  );

  kn_host #(
      .CLUSTERS  (CLUSTERS),
      .CONTEXTS  (CONTEXTS),
      .LIST_DEPTH(LIST_DEPTH),
      .LINES     (LINES),
      .MSHRS     (MSHRS),
      .PORT_IDS  (PORT_IDS),
      .WALKS     (WALKS),
      .EPOCHS    (EPOCHS),
      .CONTIGS   (CONTIGS),
      .COUNTERS  (`KN_COUNTERS)
  ) u_host (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .cfg_bucket_base  (cfg_bucket_base),
      .cfg_sample_base  (cfg_sample_base),
      .cfg_kmer_base    (cfg_kmer_base),
      .cfg_primary      (cfg_primary),
      .cfg_c_count      (cfg_c_count),
      .cfg_text_len     (cfg_text_len),
      .cfg_fwd_len      (cfg_fwd_len),
      .cfg_sample_shift (cfg_sample_shift),
      .cfg_contig_count (cfg_contig_count),
      .cfg_invalidate   (cfg_invalidate),
      .contig_wr_valid  (contig_wr_valid),
      .contig_wr_index  (contig_wr_index),
      .contig_wr_start  (contig_wr_start),
      .ring_enable      (ring_enable),
      .ring_base        (ring_base),
      .ring_size_log2   (ring_size_log2),
      .ring_prod        (ring_prod),
      .ring_doorbell    (ring_doorbell),
      .cpl_base         (cpl_base),
      .cpl_size_log2    (cpl_size_log2),
      .cpl_cons         (cpl_cons),
      .win_base         (win_base),
      .win_limit        (win_limit),
      .ring_abort_req   (ring_abort_req),
      .ring_clear       (ring_clear),
      .ring_cons        (ring_cons),
      .cpl_prod         (cpl_prod),
      .ring_busy        (ring_open | ring_fetching),
      .ring_abort_active(ring_abort_active),
      .ring_abort_done  (ring_abort_done),
      .ring_fault       (ring_fault),
      .ring_error       (ring_error),
      .irq_cpl_event    (irq_cpl_event),
      .irq_err_event    (irq_err_event),
      .irq              (irq),
      .engine_idle      (engine_idle),
      .count_inc        (count_inc),
      .counter_clear    (counter_clear)
  );

  kn_dma #(
      .EPOCHS(EPOCHS)
  ) u_dma (
      .clk               (clk),
      .rst_n             (rst_n),
      .m_axi_host_awvalid(m_axi_host_awvalid),
      .m_axi_host_awready(m_axi_host_awready),
      .m_axi_host_awaddr (m_axi_host_awaddr),
      .m_axi_host_awid   (m_axi_host_awid),
      .m_axi_host_awlen  (m_axi_host_awlen),
      .m_axi_host_awsize (m_axi_host_awsize),
      .m_axi_host_awburst(m_axi_host_awburst),
      .m_axi_host_awcache(m_axi_host_awcache),
      .m_axi_host_awprot (m_axi_host_awprot),
      .m_axi_host_wvalid (m_axi_host_wvalid),
      .m_axi_host_wready (m_axi_host_wready),
      .m_axi_host_wdata  (m_axi_host_wdata),
      .m_axi_host_wstrb  (m_axi_host_wstrb),
      .m_axi_host_wlast  (m_axi_host_wlast),
      .m_axi_host_bvalid (m_axi_host_bvalid),
      .m_axi_host_bready (m_axi_host_bready),
      .m_axi_host_bid    (m_axi_host_bid),
      .m_axi_host_bresp  (m_axi_host_bresp),
      .m_axi_host_arvalid(m_axi_host_arvalid),
      .m_axi_host_arready(m_axi_host_arready),
      .m_axi_host_araddr (m_axi_host_araddr),
      .m_axi_host_arid   (m_axi_host_arid),
      .m_axi_host_arlen  (m_axi_host_arlen),
      .m_axi_host_arsize (m_axi_host_arsize),
      .m_axi_host_arburst(m_axi_host_arburst),
      .m_axi_host_arcache(m_axi_host_arcache),
      .m_axi_host_arprot (m_axi_host_arprot),
      .m_axi_host_rvalid (m_axi_host_rvalid),
      .m_axi_host_rready (m_axi_host_rready),
      .m_axi_host_rdata  (m_axi_host_rdata),
      .m_axi_host_rid    (m_axi_host_rid),
      .m_axi_host_rresp  (m_axi_host_rresp),
      .m_axi_host_rlast  (m_axi_host_rlast),
      .ring_enable       (ring_enable),
      .ring_base         (ring_base),
      .ring_size_log2    (ring_size_log2),
      .ring_prod         (ring_prod),
      .ring_doorbell     (ring_doorbell),
      .ring_stop         (ring_stop),
      .ring_clear        (ring_clear),
      .ring_cons         (ring_cons),
      .ring_fetching     (ring_fetching),
      .ring_credit       (ring_credit),
      .m_alloc_valid     (alloc_valid),
      .m_alloc_ready     (alloc_ready),
      .m_alloc_ring      (alloc_ring),
      .m_alloc_epoch     (alloc_epoch),
      .m_desc_valid      (desc_valid),
      .m_desc_ready      (desc_ready),
      .m_desc_ring       (desc_ring),
      .m_desc_seq        (desc_seq),
      .m_desc_epoch      (desc_epoch),
      .m_desc_data       (desc_data),
      .m_desc_error      (desc_error),
      .s_rd_valid        (rd_valid),
      .s_rd_ready        (rd_ready),
      .s_rd_addr         (rd_addr),
      .s_rd_beats        (rd_beats),
      .m_rdata_valid     (rdata_valid),
      .m_rdata_ready     (rdata_ready),
      .m_rdata_data      (rdata_data),
      .m_rdata_last      (rdata_last),
      .m_rdata_error     (rdata_error),
      .s_wr_valid        (wr_valid),
      .s_wr_ready        (wr_ready),
      .s_wr_addr         (wr_addr),
      .s_wr_data         (wr_data),
      .s_wr_strb         (wr_strb),
      .s_wr_epoch        (wr_epoch),
      .m_ack_valid       (ack_valid),
      .m_ack_epoch       (ack_epoch),
      .m_ack_error       (ack_error),
      .m_err_valid       (err_valid[0]),
      .m_err_ring        (err_ring[0*`KN_RING_W+:`KN_RING_W]),
      .m_err_code        (err_code[0*`KN_STATUS_W+:`KN_STATUS_W]),
      .busy              (dma_busy)
  );

  kn_rdec #(
      .CLUSTERS(CLUSTERS),
      .CONTEXTS(CONTEXTS)
  ) u_rdec (
      .clk                 (clk),
      .rst_n               (rst_n),
      .win_base            (win_base),
      .win_limit           (win_limit),
      .ring_drop           (ring_drop),
      .s_desc_valid        (desc_valid),
      .s_desc_ready        (desc_ready),
      .s_desc_ring         (desc_ring),
      .s_desc_seq          (desc_seq),
      .s_desc_epoch        (desc_epoch),
      .s_desc_data         (desc_data),
      .s_desc_error        (desc_error),
      .m_ep_valid          (ep_valid),
      .m_ep_ready          (ep_ready),
      .m_ep_epoch          (ep_epoch),
      .m_ep_ring           (ep_ring),
      .m_ep_seq            (ep_seq),
      .m_ep_tag            (ep_tag),
      .m_ep_job            (ep_job),
      .m_ep_count          (ep_count),
      .m_ep_res_addr       (ep_res_addr),
      .m_ep_res_size       (ep_res_size),
      .m_ep_status         (ep_status),
      .m_rd_valid          (rd_valid),
      .m_rd_ready          (rd_ready),
      .m_rd_addr           (rd_addr),
      .m_rd_beats          (rd_beats),
      .s_rdata_valid       (rdata_valid),
      .s_rdata_ready       (rdata_ready),
      .s_rdata_data        (rdata_data),
      .s_rdata_last        (rdata_last),
      .s_rdata_error       (rdata_error),
      .cluster_free        (cluster_free),
      .m_start_valid       (start_valid),
      .m_start_ready       (start_ready),
      .m_start_job         (start_job),
      .m_start_epoch       (start_epoch),
      .m_start_ring        (start_ring),
      .m_start_read        (start_read),
      .m_start_len         (start_len),
      .m_start_minlen      (start_minlen),
      .m_start_cap         (start_cap),
      .m_start_reseed_len  (start_reseed_len),
      .m_start_reseed_width(start_reseed_width),
      .m_start_word        (start_word),
      .m_start_last        (start_last),
      .m_start_bases       (start_bases),
      .m_start_nmask       (start_nmask),
      .m_sum_valid         (src_sum_valid[CLUSTERS]),
      .m_sum_ready         (src_sum_ready[CLUSTERS]),
      .m_sum_epoch         (src_sum_epoch[CLUSTERS*`KN_EPOCH_W+:`KN_EPOCH_W]),
      .m_sum_read          (src_sum_read[CLUSTERS*`KN_READ_IDX_W+:`KN_READ_IDX_W]),
      .m_sum_status        (src_sum_status[CLUSTERS*`KN_STATUS_W+:`KN_STATUS_W]),
      .m_sum_flags         (src_sum_flags[CLUSTERS*`KN_FLAG_W+:`KN_FLAG_W]),
      .m_sum_payload       (src_sum_payload[CLUSTERS*`KN_SUM_PAYLOAD_W+:`KN_SUM_PAYLOAD_W]),
      .m_err_valid         (err_valid[1]),
      .m_err_ring          (err_ring[1*`KN_RING_W+:`KN_RING_W]),
      .m_err_code          (err_code[1*`KN_STATUS_W+:`KN_STATUS_W]),
      .busy                (rdec_busy)
  );

  kn_ret #(
      .CLUSTERS(CLUSTERS),
      .CONTEXTS(CONTEXTS),
      .EPOCHS  (EPOCHS)
  ) u_ret (
      .clk          (clk),
      .rst_n        (rst_n),
      .cpl_base     (cpl_base),
      .cpl_size_log2(cpl_size_log2),
      .cpl_cons     (cpl_cons),
      .cpl_prod     (cpl_prod),
      .ring_credit  (ring_credit),
      .s_alloc_valid(alloc_valid),
      .s_alloc_ready(alloc_ready),
      .s_alloc_ring (alloc_ring),
      .s_alloc_epoch(alloc_epoch),
      .s_ep_valid   (ep_valid),
      .s_ep_ready   (ep_ready),
      .s_ep_epoch   (ep_epoch),
      .s_ep_ring    (ep_ring),
      .s_ep_seq     (ep_seq),
      .s_ep_tag     (ep_tag),
      .s_ep_job     (ep_job),
      .s_ep_count   (ep_count),
      .s_ep_res_addr(ep_res_addr),
      .s_ep_res_size(ep_res_size),
      .s_ep_status  (ep_status),
      .s_sum_valid  (sum_valid),
      .s_sum_ready  (sum_ready),
      .s_sum_epoch  (sum_epoch),
      .s_sum_read   (sum_read),
      .s_sum_status (sum_status),
      .s_sum_flags  (sum_flags),
      .s_sum_payload(sum_payload),
      .s_sum_ctx    (sum_ctx),
      .s_rec_valid  (rec_valid),
      .s_rec_ready  (rec_ready),
      .s_rec_epoch  (rec_epoch),
      .s_rec_data   (rec_data),
      .s_rec_ctx    (rec_ctx),
      .m_loc_valid  (loc_valid),
      .m_loc_ready  (loc_ready),
      .m_loc_epoch  (loc_epoch),
      .m_loc_ring   (loc_ring),
      .m_loc_read   (loc_read),
      .m_loc_k      (loc_k),
      .m_loc_s      (loc_s),
      .m_loc_count  (loc_count),
      .m_loc_capped (loc_capped),
      .m_loc_len    (loc_len),
      .m_loc_slot   (loc_slot),
      .walk_done    (src_walk_valid & src_walk_ready),
      .s_pos_valid  (pos_valid),
      .s_pos_ready  (pos_ready),
      .s_pos_epoch  (pos_epoch),
      .s_pos_slot   (pos_slot),
      .s_pos_data   (pos_data),
      .m_wr_valid   (wr_valid),
      .m_wr_ready   (wr_ready),
      .m_wr_addr    (wr_addr),
      .m_wr_data    (wr_data),
      .m_wr_strb    (wr_strb),
      .m_wr_epoch   (wr_epoch),
      .s_ack_valid  (ack_valid),
      .s_ack_epoch  (ack_epoch),
      .s_ack_error  (ack_error),
      .ring_drop    (ring_drop),
      .ring_clear   (ring_clear),
      .ring_open    (ring_open),
      .irq_cpl_event(irq_cpl_event),
      .m_rerr_valid (err_valid[3]),
      .m_rerr_ring  (err_ring[3*`KN_RING_W+:`KN_RING_W]),
      .m_rerr_code  (err_code[3*`KN_STATUS_W+:`KN_STATUS_W]),
      .m_err_valid  (err_valid[2]),
      .m_err_ring   (err_ring[2*`KN_RING_W+:`KN_RING_W]),
      .m_err_code   (err_code[2*`KN_STATUS_W+:`KN_STATUS_W]),
      .busy         (ret_busy)
  );

  // Summaries and records reach the result writer through register slices,
  // which take its wide accept logic off the clusters' output queues. A
  // context sends its summary once its last record is in the record slice,
  // so a summary is held back while a record of its context, or any record
  // behind a full slice, is still there. Once offered it stays offered.
  //
  // The cluster frees a context a cycle after the result writer has taken
  // its summary. Until then no record of the context's next read can enter
  // the record slice, where it would pass for one of the summary's own.
  genvar source;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_slice
      localparam FIELDS_W = `KN_EPOCH_W + `KN_READ_IDX_W + `KN_STATUS_W + `KN_FLAG_W +
          `KN_SUM_PAYLOAD_W;
      wire [FIELDS_W-1:0] fields_in = {
        src_sum_epoch[source*`KN_EPOCH_W+:`KN_EPOCH_W],
        src_sum_read[source*`KN_READ_IDX_W+:`KN_READ_IDX_W],
        src_sum_status[source*`KN_STATUS_W+:`KN_STATUS_W],
        src_sum_flags[source*`KN_FLAG_W+:`KN_FLAG_W],
        src_sum_payload[source*`KN_SUM_PAYLOAD_W+:`KN_SUM_PAYLOAD_W]
      };
      wire [FIELDS_W-1:0] fields_out;

      assign {sum_epoch[source*`KN_EPOCH_W+:`KN_EPOCH_W],
              sum_read[source*`KN_READ_IDX_W+:`KN_READ_IDX_W],
              sum_status[source*`KN_STATUS_W+:`KN_STATUS_W],
              sum_flags[source*`KN_FLAG_W+:`KN_FLAG_W],
              sum_payload[source*`KN_SUM_PAYLOAD_W+:`KN_SUM_PAYLOAD_W]} = fields_out;

      if (source < CLUSTERS) begin : g_context
        wire slice_valid;
        wire [CTX_W-1:0] slice_ctx;
        wire record_slice_full;
        wire record_behind;
        reg offered_reg;

        kn_skid #(
            .WIDTH(`KN_EPOCH_W + `KN_RECORD_W + CTX_W)
        ) u_record_slice (
            .clk(clk),
            .rst_n(rst_n),
            .s_valid(src_rec_valid[source]),
            .s_ready(src_rec_ready[source]),
            .s_data({
              src_rec_epoch[source*`KN_EPOCH_W+:`KN_EPOCH_W],
              src_rec_data[source*`KN_RECORD_W+:`KN_RECORD_W],
              src_rec_ctx[source*CTX_W+:CTX_W]
            }),
            .m_valid(rec_valid[source]),
            .m_ready(rec_ready[source]),
            .m_data({
              rec_epoch[source*`KN_EPOCH_W+:`KN_EPOCH_W],
              rec_data[source*`KN_RECORD_W+:`KN_RECORD_W],
              rec_ctx[source*CTX_W+:CTX_W]
            })
        );

        kn_skid #(
            .WIDTH(FIELDS_W + CTX_W)
        ) u_slice (
            .clk    (clk),
            .rst_n  (rst_n),
            .s_valid(src_sum_valid[source]),
            .s_ready(src_sum_ready[source]),
            .s_data ({fields_in, src_sum_ctx[source*CTX_W+:CTX_W]}),
            .m_valid(slice_valid),
            .m_ready(sum_ready[source] & sum_valid[source]),
            .m_data ({fields_out, slice_ctx})
        );

        // The record slice's second entry is full exactly while it refuses input
        assign record_slice_full = ~src_rec_ready[source];
        assign record_behind = rec_valid[source] &
            (record_slice_full | (rec_ctx[source*CTX_W+:CTX_W] == slice_ctx));

        always @(posedge clk) begin
          if (!rst_n) offered_reg <= 1'b0;
          else offered_reg <= sum_valid[source] & ~sum_ready[source];
        end

        assign sum_valid[source] = slice_valid & (offered_reg | ~record_behind);
        assign sum_ctx[source*CTX_W+:CTX_W] = slice_ctx;

        reg taken_reg;
        reg [CTX_W-1:0] taken_ctx_reg;

        always @(posedge clk) begin
          if (!rst_n) taken_reg <= 1'b0;
          else taken_reg <= sum_valid[source] & sum_ready[source];
        end

        always @(posedge clk) taken_ctx_reg <= slice_ctx;

        assign sum_taken[source] = taken_reg;
        assign sum_taken_ctx[source*CTX_W+:CTX_W] = taken_ctx_reg;

        assign sum_pending[source] = slice_valid;
      end else begin : g_plain
        kn_skid #(
            .WIDTH(FIELDS_W)
        ) u_slice (
            .clk    (clk),
            .rst_n  (rst_n),
            .s_valid(src_sum_valid[source]),
            .s_ready(src_sum_ready[source]),
            .s_data (fields_in),
            .m_valid(sum_valid[source]),
            .m_ready(sum_ready[source]),
            .m_data (fields_out)
        );

        assign sum_pending[source] = sum_valid[source];
      end
    end
  endgenerate

  kn_loc_contig #(
      .CLUSTERS(CLUSTERS),
      .CONTIGS (CONTIGS)
  ) u_contig (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_walk_valid    (walk_valid),
      .s_walk_ready    (walk_ready),
      .s_walk_epoch    (walk_epoch),
      .s_walk_read     (walk_read),
      .s_walk_slot     (walk_slot),
      .s_walk_occ      (walk_occ),
      .s_walk_len      (walk_len),
      .s_walk_sa       (walk_sa),
      .s_walk_status   (walk_status),
      .m_pos_valid     (pos_valid),
      .m_pos_ready     (pos_ready),
      .m_pos_epoch     (pos_epoch),
      .m_pos_slot      (pos_slot),
      .m_pos_data      (pos_data),
      .cfg_fwd_len     (cfg_fwd_len),
      .cfg_contig_count(cfg_contig_count),
      .contig_wr_valid (contig_wr_valid),
      .contig_wr_index (contig_wr_index),
      .contig_wr_start (contig_wr_start),
      .busy            (contig_busy)
  );

  kn_err #(
      .SOURCES(ERR_SOURCES)
  ) u_err (
      .clk              (clk),
      .rst_n            (rst_n),
      .ring_enable      (ring_enable),
      .ring_abort_req   (ring_abort_req),
      .ring_clear       (ring_clear),
      .ring_open        (ring_open),
      .ring_fetching    (ring_fetching),
      .s_err_valid      (err_valid),
      .s_err_ring       (err_ring),
      .s_err_code       (err_code),
      .ring_stop        (ring_stop),
      .ring_drop        (ring_drop),
      .ring_abort_active(ring_abort_active),
      .ring_abort_done  (ring_abort_done),
      .ring_fault       (ring_fault),
      .ring_error       (ring_error),
      .irq_err_event    (irq_err_event)
  );

  genvar c;
  genvar p;
  generate
    for (c = 0; c < CLUSTERS; c = c + 1) begin : g_cluster
      // Each cluster takes the index fields from a copy of its own. They
      // change only while the engine is idle, so the cycle this adds is
      // never seen, and the long wire from the host ends at a register
      // instead of running into the cluster's address adders. The copies
      // are kept, because synthesis would otherwise join the four into one.
      (* keep *) reg [`KN_MEM_ADDR_W-1:0] bucket_base_reg;
      (* keep *) reg [`KN_MEM_ADDR_W-1:0] kmer_base_reg;
      (* keep *) reg [`KN_MEM_ADDR_W-1:0] sample_base_reg;
      (* keep *) reg [`KN_SSHIFT_W-1:0] sample_shift_reg;
      (* keep *) reg [`KN_ROW_W-1:0] primary_reg;
      (* keep *) reg [4*`KN_ROW_W-1:0] c_count_reg;
      (* keep *) reg [`KN_ROW_W-1:0] text_len_reg;

      always @(posedge clk) begin
        bucket_base_reg  <= cfg_bucket_base;
        kmer_base_reg    <= cfg_kmer_base;
        sample_base_reg  <= cfg_sample_base;
        sample_shift_reg <= cfg_sample_shift;
        primary_reg      <= cfg_primary;
        c_count_reg      <= cfg_c_count;
        text_len_reg     <= cfg_text_len;
      end

      kn_cluster #(
          .CONTEXTS    (CONTEXTS),
          .LIST_DEPTH  (LIST_DEPTH),
          .RESEED_DEPTH(RESEED_DEPTH),
          .LINES       (LINES),
          .MSHRS       (MSHRS),
          .WALKS       (WALKS)
      ) u_cluster (
          .clk                 (clk),
          .rst_n               (rst_n),
          .cfg_bucket_base     (bucket_base_reg),
          .cfg_kmer_base       (kmer_base_reg),
          .cfg_sample_base     (sample_base_reg),
          .cfg_sample_shift    (sample_shift_reg),
          .cfg_primary         (primary_reg),
          .cfg_c_count         (c_count_reg),
          .cfg_text_len        (text_len_reg),
          .cfg_invalidate      (cfg_invalidate),
          .ring_drop           (ring_drop),
          .s_start_valid       (start_valid[c]),
          .s_start_ready       (start_ready[c]),
          .s_start_job         (start_job),
          .s_start_epoch       (start_epoch),
          .s_start_ring        (start_ring),
          .s_start_read        (start_read),
          .s_start_len         (start_len),
          .s_start_minlen      (start_minlen),
          .s_start_cap         (start_cap),
          .s_start_reseed_len  (start_reseed_len),
          .s_start_reseed_width(start_reseed_width),
          .s_start_word        (start_word),
          .s_start_last        (start_last),
          .s_start_bases       (start_bases),
          .s_start_nmask       (start_nmask),
          .free_count          (cluster_free[c*(CTX_W+1)+:CTX_W+1]),
          .m_sum_valid         (src_sum_valid[c]),
          .m_sum_ready         (src_sum_ready[c]),
          .m_sum_epoch         (src_sum_epoch[c*`KN_EPOCH_W+:`KN_EPOCH_W]),
          .m_sum_read          (src_sum_read[c*`KN_READ_IDX_W+:`KN_READ_IDX_W]),
          .m_sum_status        (src_sum_status[c*`KN_STATUS_W+:`KN_STATUS_W]),
          .m_sum_flags         (src_sum_flags[c*`KN_FLAG_W+:`KN_FLAG_W]),
          .m_sum_payload       (src_sum_payload[c*`KN_SUM_PAYLOAD_W+:`KN_SUM_PAYLOAD_W]),
          .m_sum_ctx           (src_sum_ctx[c*CTX_W+:CTX_W]),
          .m_rec_valid         (src_rec_valid[c]),
          .m_rec_ready         (src_rec_ready[c]),
          .m_rec_epoch         (src_rec_epoch[c*`KN_EPOCH_W+:`KN_EPOCH_W]),
          .m_rec_data          (src_rec_data[c*`KN_RECORD_W+:`KN_RECORD_W]),
          .m_rec_ctx           (src_rec_ctx[c*CTX_W+:CTX_W]),
          .summary_taken       (sum_taken[c]),
          .summary_taken_ctx   (sum_taken_ctx[c*CTX_W+:CTX_W]),
          .s_loc_valid         (loc_valid[c]),
          .s_loc_ready         (loc_ready[c]),
          .s_loc_epoch         (loc_epoch[c*`KN_EPOCH_W+:`KN_EPOCH_W]),
          .s_loc_ring          (loc_ring[c*`KN_RING_W+:`KN_RING_W]),
          .s_loc_read          (loc_read[c*`KN_READ_IDX_W+:`KN_READ_IDX_W]),
          .s_loc_k             (loc_k[c*`KN_ROW_W+:`KN_ROW_W]),
          .s_loc_s             (loc_s[c*`KN_ROW_W+:`KN_ROW_W]),
          .s_loc_count         (loc_count[c*`KN_LOC_COUNT_W+:`KN_LOC_COUNT_W]),
          .s_loc_capped        (loc_capped[c]),
          .s_loc_len           (loc_len[c*`KN_LEN_W+:`KN_LEN_W]),
          .s_loc_slot          (loc_slot[c*`KN_REC_IDX_W+:`KN_REC_IDX_W]),
          .m_walk_valid        (src_walk_valid[c]),
          .m_walk_ready        (src_walk_ready[c]),
          .m_walk_epoch        (src_walk_epoch[c*`KN_EPOCH_W+:`KN_EPOCH_W]),
          .m_walk_read         (src_walk_read[c*`KN_READ_IDX_W+:`KN_READ_IDX_W]),
          .m_walk_slot         (src_walk_slot[c*`KN_REC_IDX_W+:`KN_REC_IDX_W]),
          .m_walk_occ          (src_walk_occ[c*`KN_LOC_COUNT_W+:`KN_LOC_COUNT_W]),
          .m_walk_len          (src_walk_len[c*`KN_LEN_W+:`KN_LEN_W]),
          .m_walk_sa           (src_walk_sa[c*`KN_ROW_W+:`KN_ROW_W]),
          .m_walk_status       (src_walk_status[c*`KN_STATUS_W+:`KN_STATUS_W]),
          .m_port_valid        (cl_mem_valid[c*`KN_PORTS+:`KN_PORTS]),
          .m_port_ready        (cl_mem_ready[c*`KN_PORTS+:`KN_PORTS]),
          .m_port_line         (cl_mem_line[c*`KN_PORTS*`KN_LINE_W+:`KN_PORTS*`KN_LINE_W]),
          .m_port_tag          (cl_mem_tag[c*`KN_PORTS*`KN_MTAG_W+:`KN_PORTS*`KN_MTAG_W]),
          .s_mrsp_valid        (cl_rsp_valid[c*`KN_PORTS+:`KN_PORTS]),
          .s_mrsp_ready        (cl_rsp_ready[c*`KN_PORTS+:`KN_PORTS]),
          .s_mrsp_tag          (cl_rsp_tag[c*`KN_PORTS*`KN_MTAG_W+:`KN_PORTS*`KN_MTAG_W]),
          .s_mrsp_data         (mp_rsp_data),
          .s_mrsp_err          (mp_rsp_err),
          .event_step          (event_step[c*2+:2]),
          .event_lookup        (event_lookup[c*2+:2]),
          .event_hit           (event_hit[c*2+:2]),
          .event_direct        (event_direct[c]),
          .busy                (cluster_busy[c])
      );

      // Finished walks cross to the shared contig stage through a register
      // slice, so the stage's round-robin choice starts from registers.
      kn_skid #(
          .WIDTH(`KN_EPOCH_W + `KN_READ_IDX_W + `KN_REC_IDX_W + `KN_LOC_COUNT_W + `KN_LEN_W +
                 `KN_ROW_W + `KN_STATUS_W)
      ) u_walk_slice (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(src_walk_valid[c]),
          .s_ready(src_walk_ready[c]),
          .s_data({
            src_walk_epoch[c*`KN_EPOCH_W+:`KN_EPOCH_W],
            src_walk_read[c*`KN_READ_IDX_W+:`KN_READ_IDX_W],
            src_walk_slot[c*`KN_REC_IDX_W+:`KN_REC_IDX_W],
            src_walk_occ[c*`KN_LOC_COUNT_W+:`KN_LOC_COUNT_W],
            src_walk_len[c*`KN_LEN_W+:`KN_LEN_W],
            src_walk_sa[c*`KN_ROW_W+:`KN_ROW_W],
            src_walk_status[c*`KN_STATUS_W+:`KN_STATUS_W]
          }),
          .m_valid(walk_valid[c]),
          .m_ready(walk_ready[c]),
          .m_data({
            walk_epoch[c*`KN_EPOCH_W+:`KN_EPOCH_W],
            walk_read[c*`KN_READ_IDX_W+:`KN_READ_IDX_W],
            walk_slot[c*`KN_REC_IDX_W+:`KN_REC_IDX_W],
            walk_occ[c*`KN_LOC_COUNT_W+:`KN_LOC_COUNT_W],
            walk_len[c*`KN_LEN_W+:`KN_LEN_W],
            walk_sa[c*`KN_ROW_W+:`KN_ROW_W],
            walk_status[c*`KN_STATUS_W+:`KN_STATUS_W]
          })
      );

      // The cluster queues its reads by port, so each stream goes straight to its port
      for (p = 0; p < `KN_PORTS; p = p + 1) begin : g_route
        assign mp_req_valid[p*CLUSTERS+c] = cl_mem_valid[c*`KN_PORTS+p];
        assign cl_mem_ready[c*`KN_PORTS+p] = mp_req_ready[p*CLUSTERS+c];
        assign mp_req_line[(p*CLUSTERS+c)*`KN_LINE_W+:`KN_LINE_W] =
            cl_mem_line[(c*`KN_PORTS+p)*`KN_LINE_W+:`KN_LINE_W];
        assign mp_req_tag[(p*CLUSTERS+c)*`KN_MTAG_W+:`KN_MTAG_W] =
            cl_mem_tag[(c*`KN_PORTS+p)*`KN_MTAG_W+:`KN_MTAG_W];
        assign cl_rsp_valid[c*`KN_PORTS+p] = mp_rsp_valid[p*CLUSTERS+c];
        assign mp_rsp_ready[p*CLUSTERS+c] = cl_rsp_ready[c*`KN_PORTS+p];
        assign cl_rsp_tag[(c*`KN_PORTS+p)*`KN_MTAG_W+:`KN_MTAG_W] =
            mp_rsp_tag[(p*CLUSTERS+c)*`KN_MTAG_W+:`KN_MTAG_W];
      end
    end

    for (p = 0; p < `KN_PORTS; p = p + 1) begin : g_port
      kn_mport #(
          .CLUSTERS(CLUSTERS),
          .PORT_IDS(PORT_IDS)
      ) u_mport (
          .clk          (clk),
          .rst_n        (rst_n),
          .s_req_valid  (mp_req_valid[p*CLUSTERS+:CLUSTERS]),
          .s_req_ready  (mp_req_ready[p*CLUSTERS+:CLUSTERS]),
          .s_req_line   (mp_req_line[p*CLUSTERS*`KN_LINE_W+:CLUSTERS*`KN_LINE_W]),
          .s_req_tag    (mp_req_tag[p*CLUSTERS*`KN_MTAG_W+:CLUSTERS*`KN_MTAG_W]),
          .m_axi_arvalid(mem_arvalid[p]),
          .m_axi_arready(mem_arready[p]),
          .m_axi_araddr (mem_araddr[p*`KN_MEM_ADDR_W+:`KN_MEM_ADDR_W]),
          .m_axi_arid   (mem_arid[p*`KN_MEM_ID_W+:`KN_MEM_ID_W]),
          .m_axi_arlen  (mem_arlen[p*8+:8]),
          .m_axi_arsize (mem_arsize[p*3+:3]),
          .m_axi_arburst(mem_arburst[p*2+:2]),
          .m_axi_rvalid (mem_rvalid[p]),
          .m_axi_rready (mem_rready[p]),
          .m_axi_rdata  (mem_rdata[p*`KN_MEM_DATA_W+:`KN_MEM_DATA_W]),
          .m_axi_rid    (mem_rid[p*`KN_MEM_ID_W+:`KN_MEM_ID_W]),
          .m_axi_rresp  (mem_rresp[p*2+:2]),
          .m_axi_rlast  (mem_rlast[p]),
          .m_rsp_valid  (mp_rsp_valid[p*CLUSTERS+:CLUSTERS]),
          .m_rsp_ready  (mp_rsp_ready[p*CLUSTERS+:CLUSTERS]),
          .m_rsp_tag    (mp_rsp_tag[p*CLUSTERS*`KN_MTAG_W+:CLUSTERS*`KN_MTAG_W]),
          .m_rsp_data   (mp_rsp_data[p*`KN_MEM_DATA_W+:`KN_MEM_DATA_W]),
          .m_rsp_err    (mp_rsp_err[p*`KN_MERR_W+:`KN_MERR_W]),
          .busy         (port_busy[p])
      );
    end
  endgenerate

endmodule

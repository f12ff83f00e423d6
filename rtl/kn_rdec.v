// Read decoder: descriptor checks, length and base fetch, context dispatch
//
// A checked descriptor sets up its epoch and queues its batch. The fetch stage
// reads the batch's length table and each good read's bases over one in-order
// host read stream, and the send stage decodes each read and starts it on a
// cluster once it has arrived whole. Reads that end without a context leave
// from the fetch or send stage as summaries, which take turns into one queue.
`include "kn_defs.vh"

module kn_rdec #(
    parameter CLUSTERS = 4,
    parameter CONTEXTS = 512,
    parameter CTX_W    = $clog2(CONTEXTS)
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [`KN_RINGS*`KN_HOST_ADDR_W-1:0] win_base,
    input  wire [`KN_RINGS*`KN_HOST_ADDR_W-1:0] win_limit,
    input  wire [                `KN_RINGS-1:0] ring_drop,
    // descriptors
    input  wire                                 s_desc_valid,
    output wire                                 s_desc_ready,
    input  wire [               `KN_RING_W-1:0] s_desc_ring,
    input  wire [               `KN_RIDX_W-1:0] s_desc_seq,
    input  wire [              `KN_EPOCH_W-1:0] s_desc_epoch,
    input  wire [               `KN_DESC_W-1:0] s_desc_data,
    input  wire                                 s_desc_error,
    // epoch setup
    output wire                                 m_ep_valid,
    input  wire                                 m_ep_ready,
    output wire [              `KN_EPOCH_W-1:0] m_ep_epoch,
    output wire [               `KN_RING_W-1:0] m_ep_ring,
    output wire [               `KN_RIDX_W-1:0] m_ep_seq,
    output wire [                `KN_TAG_W-1:0] m_ep_tag,
    output wire [           `KN_JOB_BYTE_W-1:0] m_ep_job,
    output wire [           `KN_READ_CNT_W-1:0] m_ep_count,
    output wire [          `KN_HOST_ADDR_W-1:0] m_ep_res_addr,
    output wire [                         31:0] m_ep_res_size,
    output wire [             `KN_STATUS_W-1:0] m_ep_status,
    // host reads
    output wire                                 m_rd_valid,
    input  wire                                 m_rd_ready,
    output wire [          `KN_HOST_ADDR_W-1:0] m_rd_addr,
    output wire [                          4:0] m_rd_beats,
    input  wire                                 s_rdata_valid,
    output wire                                 s_rdata_ready,
    input  wire [          `KN_HOST_DATA_W-1:0] s_rdata_data,
    input  wire                                 s_rdata_last,
    input  wire                                 s_rdata_error,
    // read start stream; payload shared, valid per cluster
    input  wire [       CLUSTERS*(CTX_W+1)-1:0] cluster_free,
    output wire [                 CLUSTERS-1:0] m_start_valid,
    input  wire [                 CLUSTERS-1:0] m_start_ready,
    output wire [                `KN_JOB_W-1:0] m_start_job,
    output wire [              `KN_EPOCH_W-1:0] m_start_epoch,
    output wire [               `KN_RING_W-1:0] m_start_ring,
    output wire [           `KN_READ_IDX_W-1:0] m_start_read,
    output wire [                `KN_LEN_W-1:0] m_start_len,
    output wire [             `KN_MINLEN_W-1:0] m_start_minlen,
    output wire [                `KN_CAP_W-1:0] m_start_cap,
    output wire [         `KN_RESEED_LEN_W-1:0] m_start_reseed_len,
    output wire [       `KN_RESEED_WIDTH_W-1:0] m_start_reseed_width,
    output wire [           `KN_WORD_IDX_W-1:0] m_start_word,
    output wire                                 m_start_last,
    output wire [               `KN_WORD_W-1:0] m_start_bases,
    output wire [           `KN_WORD_BASES-1:0] m_start_nmask,
    // summaries of reads finished without a context
    output wire                                 m_sum_valid,
    input  wire                                 m_sum_ready,
    output wire [              `KN_EPOCH_W-1:0] m_sum_epoch,
    output wire [           `KN_READ_IDX_W-1:0] m_sum_read,
    output wire [             `KN_STATUS_W-1:0] m_sum_status,
    output wire [               `KN_FLAG_W-1:0] m_sum_flags,
    output wire [        `KN_SUM_PAYLOAD_W-1:0] m_sum_payload,
    // error events
    output wire                                 m_err_valid,
    output wire [               `KN_RING_W-1:0] m_err_ring,
    output wire [             `KN_STATUS_W-1:0] m_err_code,
    output wire                                 busy
);

  localparam RING_W = `KN_RING_W;
  localparam EPOCH_W = `KN_EPOCH_W;
  localparam READ_W = `KN_READ_IDX_W;
  localparam STATUS_W = `KN_STATUS_W;
  localparam INFO_W = `KN_EPOCH_W + `KN_RING_W + `KN_JOB_W + `KN_MINLEN_W + `KN_CAP_W +
      `KN_RESEED_LEN_W + `KN_RESEED_WIDTH_W;
  localparam BATCH_W = INFO_W + `KN_READ_CNT_W + 2 * `KN_HOST_ADDR_W;
  localparam READ_INFO_W = INFO_W + READ_W + `KN_LEN_W;
  localparam SUM_W = EPOCH_W + RING_W + READ_W + STATUS_W;

  // Descriptor checks and epoch setup
  wire batch_valid;
  wire batch_ready;
  wire [BATCH_W-1:0] batch_data;
  wire fault_valid;
  wire [RING_W-1:0] fault_ring;
  wire [STATUS_W-1:0] fault_code;
  wire check_busy;

  kn_rdec_check #(
      .INFO_W (INFO_W),
      .BATCH_W(BATCH_W)
  ) check (
      .clk          (clk),
      .rst_n        (rst_n),
      .win_base     (win_base),
      .win_limit    (win_limit),
      .s_desc_valid (s_desc_valid),
      .s_desc_ready (s_desc_ready),
      .s_desc_ring  (s_desc_ring),
      .s_desc_seq   (s_desc_seq),
      .s_desc_epoch (s_desc_epoch),
      .s_desc_data  (s_desc_data),
      .s_desc_error (s_desc_error),
      .m_ep_valid   (m_ep_valid),
      .m_ep_ready   (m_ep_ready),
      .m_ep_epoch   (m_ep_epoch),
      .m_ep_ring    (m_ep_ring),
      .m_ep_seq     (m_ep_seq),
      .m_ep_tag     (m_ep_tag),
      .m_ep_job     (m_ep_job),
      .m_ep_count   (m_ep_count),
      .m_ep_res_addr(m_ep_res_addr),
      .m_ep_res_size(m_ep_res_size),
      .m_ep_status  (m_ep_status),
      .m_batch_valid(batch_valid),
      .m_batch_ready(batch_ready),
      .m_batch_data (batch_data),
      .fault_valid  (fault_valid),
      .fault_ring   (fault_ring),
      .fault_code   (fault_code),
      .busy         (check_busy)
  );

  // Length table and base fetch
  localparam BEAT_W = `KN_HOST_DATA_W + 2 + READ_INFO_W;

  wire beat_valid;
  wire beat_ready;
  wire [`KN_HOST_DATA_W-1:0] beat_data;
  wire beat_error;
  wire beat_last;
  wire [READ_INFO_W-1:0] beat_read;
  wire walk_sum_valid;
  wire walk_sum_ready;
  wire [SUM_W-1:0] walk_sum;
  wire fetch_busy;

  kn_rdec_fetch #(
      .INFO_W     (INFO_W),
      .BATCH_W    (BATCH_W),
      .READ_INFO_W(READ_INFO_W),
      .SUM_W      (SUM_W)
  ) fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .ring_drop    (ring_drop),
      .s_batch_valid(batch_valid),
      .s_batch_ready(batch_ready),
      .s_batch_data (batch_data),
      .m_rd_valid   (m_rd_valid),
      .m_rd_ready   (m_rd_ready),
      .m_rd_addr    (m_rd_addr),
      .m_rd_beats   (m_rd_beats),
      .s_rdata_valid(s_rdata_valid),
      .s_rdata_ready(s_rdata_ready),
      .s_rdata_data (s_rdata_data),
      .s_rdata_last (s_rdata_last),
      .s_rdata_error(s_rdata_error),
      .m_beat_valid (beat_valid),
      .m_beat_ready (beat_ready),
      .m_beat_data  (beat_data),
      .m_beat_error (beat_error),
      .m_beat_last  (beat_last),
      .m_beat_read  (beat_read),
      .m_sum_valid  (walk_sum_valid),
      .m_sum_ready  (walk_sum_ready),
      .m_sum_data   (walk_sum),
      .busy         (fetch_busy)
  );

  // Base beats are registered before decoding. The read fields come out of
  // the fetch stage's burst queue, and that queue's read mux followed by the
  // decode did not fit in one cycle.
  wire decode_valid;
  wire decode_ready;
  wire [`KN_HOST_DATA_W-1:0] decode_data;
  wire decode_error;
  wire decode_last;
  wire [READ_INFO_W-1:0] decode_read;

  kn_skid #(
      .WIDTH(BEAT_W)
  ) beat_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(beat_valid),
      .s_ready(beat_ready),
      .s_data ({beat_data, beat_error, beat_last, beat_read}),
      .m_valid(decode_valid),
      .m_ready(decode_ready),
      .m_data ({decode_data, decode_error, decode_last, decode_read})
  );

  // Decode and dispatch
  wire send_sum_valid;
  wire send_sum_ready;
  wire [SUM_W-1:0] send_sum;
  wire send_busy;

  kn_rdec_send #(
      .CLUSTERS   (CLUSTERS),
      .CTX_W      (CTX_W),
      .INFO_W     (INFO_W),
      .READ_INFO_W(READ_INFO_W),
      .SUM_W      (SUM_W)
  ) send (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ring_drop           (ring_drop),
      .s_beat_valid        (decode_valid),
      .s_beat_ready        (decode_ready),
      .s_beat_data         (decode_data),
      .s_beat_error        (decode_error),
      .s_beat_last         (decode_last),
      .s_beat_read         (decode_read),
      .cluster_free        (cluster_free),
      .m_start_valid       (m_start_valid),
      .m_start_ready       (m_start_ready),
      .m_start_job         (m_start_job),
      .m_start_epoch       (m_start_epoch),
      .m_start_ring        (m_start_ring),
      .m_start_read        (m_start_read),
      .m_start_len         (m_start_len),
      .m_start_minlen      (m_start_minlen),
      .m_start_cap         (m_start_cap),
      .m_start_reseed_len  (m_start_reseed_len),
      .m_start_reseed_width(m_start_reseed_width),
      .m_start_word        (m_start_word),
      .m_start_last        (m_start_last),
      .m_start_bases       (m_start_bases),
      .m_start_nmask       (m_start_nmask),
      .m_sum_valid         (send_sum_valid),
      .m_sum_ready         (send_sum_ready),
      .m_sum_data          (send_sum),
      .busy                (send_busy)
  );

  // Summaries from the two stages take turns into one queue. A summary waits
  // while a faulty batch is reported, so that the two error events never
  // share a cycle.
  reg prefer_send_reg;
  wire sum_in_ready;
  wire sum_out_valid;
  wire [SUM_W-1:0] sum_out;
  wire [$clog2(2+1)-1:0] sum_count;
  wire sum_open = sum_in_ready && !fault_valid;
  wire send_sum_grant = sum_open && send_sum_valid && (prefer_send_reg || !walk_sum_valid);
  wire walk_sum_grant = sum_open && walk_sum_valid && !send_sum_grant;
  wire [SUM_W-1:0] sum_in = send_sum_grant ? send_sum : walk_sum;
  wire sum_push = send_sum_grant || walk_sum_grant;
  wire [STATUS_W-1:0] sum_in_status = sum_in[STATUS_W-1:0];

  assign send_sum_ready = send_sum_grant;
  assign walk_sum_ready = walk_sum_grant;

  always @(posedge clk) begin
    if (!rst_n) prefer_send_reg <= 1'b0;
    else if (send_sum_grant) prefer_send_reg <= 1'b0;
    else if (walk_sum_grant) prefer_send_reg <= 1'b1;
  end

  kn_fifo #(
      .WIDTH(SUM_W),
      .DEPTH(2)
  ) sum_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(sum_push),
      .s_ready(sum_in_ready),
      .s_data (sum_in),
      .m_valid(sum_out_valid),
      .m_ready(m_sum_ready),
      .m_data (sum_out),
      .count  (sum_count)
  );

  assign m_sum_valid = sum_out_valid;
  assign m_sum_epoch = sum_out[SUM_W-1:SUM_W-EPOCH_W];
  assign m_sum_read = sum_out[READ_W+STATUS_W-1:STATUS_W];
  assign m_sum_status = sum_out[STATUS_W-1:0];
  assign m_sum_flags = {`KN_FLAG_W{1'b0}};
  assign m_sum_payload = {`KN_SUM_PAYLOAD_W{1'b0}};

  // Error events
  reg err_valid_reg;
  reg [RING_W-1:0] err_ring_reg;
  reg [STATUS_W-1:0] err_code_reg;
  wire sum_error_event = sum_push &&
      ((sum_in_status == `KN_ST_HOST_ERROR) || (sum_in_status == `KN_ST_LENGTH_ERROR));

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_ring_reg  <= {RING_W{1'b0}};
      err_code_reg  <= `KN_ST_OK;
    end else begin
      err_valid_reg <= fault_valid || sum_error_event;
      if (fault_valid) begin
        err_ring_reg <= fault_ring;
        err_code_reg <= fault_code;
      end else if (sum_error_event) begin
        err_ring_reg <= sum_in[READ_W+STATUS_W+:RING_W];
        err_code_reg <= sum_in_status;
      end
    end
  end

  assign m_err_valid = err_valid_reg;
  assign m_err_ring  = err_ring_reg;
  assign m_err_code  = err_code_reg;

  // Busy. The parts register their own busy, so only the glue terms get a
  // register here and every term reaches the output one cycle late.
  wire glue_busy_next = decode_valid || (sum_count != 0) || err_valid_reg;
  reg  glue_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) glue_busy_reg <= 1'b0;
    else glue_busy_reg <= glue_busy_next;
  end

  assign busy = check_busy || fetch_busy || send_busy || glue_busy_reg;

  // The ring of a queued summary is only needed for its error event
  wire unused_bits = &{1'b0, sum_out[READ_W+STATUS_W+:RING_W]};

endmodule

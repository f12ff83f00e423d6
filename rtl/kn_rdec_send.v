// Read decoder, dispatch: base decode, whole-read buffering, start streams
//
// Each base beat is decoded as it arrives into a word queue, and the read's
// status goes into a second queue with its last word. Only then is the read
// sent, whole, to the cluster that had the most free contexts, or dropped
// with a summary, because a late host error or an N in a count pattern must
// stop it before the cluster sees its first word.
`include "kn_defs.vh"

module kn_rdec_send #(
    parameter CLUSTERS = 4,
    parameter CTX_W = 9,
    parameter INFO_W      = `KN_EPOCH_W + `KN_RING_W + `KN_JOB_W + `KN_MINLEN_W + `KN_CAP_W +
        `KN_RESEED_LEN_W + `KN_RESEED_WIDTH_W,
    parameter READ_INFO_W = INFO_W + `KN_READ_IDX_W + `KN_LEN_W,
    parameter SUM_W = `KN_EPOCH_W + `KN_RING_W + `KN_READ_IDX_W + `KN_STATUS_W
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [         `KN_RINGS-1:0] ring_drop,
    // base beats with the read they belong to; last closes the read
    input  wire                          s_beat_valid,
    output wire                          s_beat_ready,
    input  wire [   `KN_HOST_DATA_W-1:0] s_beat_data,
    input  wire                          s_beat_error,
    input  wire                          s_beat_last,
    input  wire [       READ_INFO_W-1:0] s_beat_read,
    // read start stream; payload shared, valid per cluster
    input  wire [CLUSTERS*(CTX_W+1)-1:0] cluster_free,
    output wire [          CLUSTERS-1:0] m_start_valid,
    input  wire [          CLUSTERS-1:0] m_start_ready,
    output wire [         `KN_JOB_W-1:0] m_start_job,
    output wire [       `KN_EPOCH_W-1:0] m_start_epoch,
    output wire [        `KN_RING_W-1:0] m_start_ring,
    output wire [    `KN_READ_IDX_W-1:0] m_start_read,
    output wire [         `KN_LEN_W-1:0] m_start_len,
    output wire [      `KN_MINLEN_W-1:0] m_start_minlen,
    output wire [         `KN_CAP_W-1:0] m_start_cap,
    output wire [  `KN_RESEED_LEN_W-1:0] m_start_reseed_len,
    output wire [`KN_RESEED_WIDTH_W-1:0] m_start_reseed_width,
    output wire [    `KN_WORD_IDX_W-1:0] m_start_word,
    output wire                          m_start_last,
    output wire [        `KN_WORD_W-1:0] m_start_bases,
    output wire [    `KN_WORD_BASES-1:0] m_start_nmask,
    // reads dropped here: {epoch, ring, read, status}
    output wire                          m_sum_valid,
    input  wire                          m_sum_ready,
    output wire [             SUM_W-1:0] m_sum_data,
    output wire                          busy
);

  localparam RING_W = `KN_RING_W;
  localparam EPOCH_W = `KN_EPOCH_W;
  localparam JOB_W = `KN_JOB_W;
  localparam READ_W = `KN_READ_IDX_W;
  localparam LEN_W = `KN_LEN_W;
  localparam STATUS_W = `KN_STATUS_W;
  localparam WORD_W = `KN_WORD_W;
  localparam BASES = `KN_WORD_BASES;
  localparam WORD_IDX_W = `KN_WORD_IDX_W;
  localparam FREE_W = CTX_W + 1;
  localparam CLUSTER_W = (CLUSTERS > 1) ? $clog2(CLUSTERS) : 1;

  localparam WORD_DEPTH = 32;
  localparam META_DEPTH = 8;
  localparam META_W = READ_INFO_W + 2;
  localparam WORD_ENTRY_W = WORD_W + BASES + 1;

  integer i;
  genvar c;

  wire beat_take = s_beat_valid && s_beat_ready;
  wire [LEN_W-1:0] beat_len = s_beat_read[LEN_W-1:0];

  // Decoded words and the read they close
  wire word_in_ready;
  wire word_valid;
  wire word_pop;
  wire [WORD_ENTRY_W-1:0] word_entry;
  wire [$clog2(WORD_DEPTH+1)-1:0] word_count;
  wire meta_in_ready;
  wire meta_valid;
  wire meta_pop;
  wire [META_W-1:0] meta_entry;
  wire [$clog2(META_DEPTH+1)-1:0] meta_count;
  reg [WORD_IDX_W-1:0] collect_word_reg;
  reg collect_error_reg;
  reg collect_n_reg;

  assign s_beat_ready = word_in_ready && (!s_beat_last || meta_in_ready);

  // Base decode: A, C, G, T in either case, anything else is N
  reg [WORD_W-1:0] decode_bases;
  reg [BASES-1:0] decode_nmask;
  wire [LEN_W:0] word_first = {1'b0, collect_word_reg, 5'd0};
  wire [LEN_W:0] word_room = {1'b0, beat_len} - word_first;

  always @* begin
    for (i = 0; i < BASES; i = i + 1) begin
      decode_bases[2*i+:2] = 2'd0;
      decode_nmask[i] = 1'b0;
      if (i < word_room) begin
        case (s_beat_data[8*i+:8])
          8'h41, 8'h61: decode_bases[2*i+:2] = `KN_SYM_A;
          8'h43, 8'h63: decode_bases[2*i+:2] = `KN_SYM_C;
          8'h47, 8'h67: decode_bases[2*i+:2] = `KN_SYM_G;
          8'h54, 8'h74: decode_bases[2*i+:2] = `KN_SYM_T;
          default: decode_nmask[i] = 1'b1;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      collect_word_reg  <= {WORD_IDX_W{1'b0}};
      collect_error_reg <= 1'b0;
      collect_n_reg     <= 1'b0;
    end else if (beat_take) begin
      if (s_beat_last) begin
        collect_word_reg  <= {WORD_IDX_W{1'b0}};
        collect_error_reg <= 1'b0;
        collect_n_reg     <= 1'b0;
      end else begin
        collect_word_reg  <= collect_word_reg + 1'b1;
        collect_error_reg <= collect_error_reg || s_beat_error;
        collect_n_reg     <= collect_n_reg || (decode_nmask != {BASES{1'b0}});
      end
    end
  end

  kn_fifo #(
      .WIDTH(WORD_ENTRY_W),
      .DEPTH(WORD_DEPTH)
  ) word_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(beat_take),
      .s_ready(word_in_ready),
      .s_data ({s_beat_last, decode_nmask, decode_bases}),
      .m_valid(word_valid),
      .m_ready(word_pop),
      .m_data (word_entry),
      .count  (word_count)
  );

  kn_fifo #(
      .WIDTH(META_W),
      .DEPTH(META_DEPTH)
  ) meta_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(beat_take && s_beat_last),
      .s_ready(meta_in_ready),
      .s_data({
        s_beat_read,
        collect_error_reg || s_beat_error,
        collect_n_reg || (decode_nmask != {BASES{1'b0}})
      }),
      .m_valid(meta_valid),
      .m_ready(meta_pop),
      .m_data(meta_entry),
      .count(meta_count)
  );

  // Cluster with the most free contexts, registered
  reg [CLUSTER_W-1:0] best_index;
  reg [FREE_W-1:0] best_free;
  reg [CLUSTER_W-1:0] best_reg;

  always @* begin
    best_index = {CLUSTER_W{1'b0}};
    best_free  = cluster_free[FREE_W-1:0];
    for (i = 1; i < CLUSTERS; i = i + 1) begin
      if (cluster_free[i*FREE_W+:FREE_W] > best_free) begin
        best_index = i[CLUSTER_W-1:0];
        best_free  = cluster_free[i*FREE_W+:FREE_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) best_reg <= {CLUSTER_W{1'b0}};
    else best_reg <= best_index;
  end

  // Dispatch: send a whole read to one cluster, or drop its words
  localparam [1:0] SEND_IDLE = 2'd0;
  localparam [1:0] SEND_WORDS = 2'd1;
  localparam [1:0] SEND_DROP = 2'd2;

  reg [1:0] send_state_reg;
  reg [READ_INFO_W-1:0] send_read_reg;
  reg [CLUSTER_W-1:0] send_cluster_reg;
  reg [WORD_IDX_W-1:0] send_word_reg;
  reg send_sum_valid_reg;
  reg [SUM_W-1:0] send_sum_reg;
  wire send_sum_taken = send_sum_valid_reg && m_sum_ready;

  wire [READ_INFO_W-1:0] meta_read = meta_entry[META_W-1:2];
  wire meta_error = meta_entry[1];
  wire meta_has_n = meta_entry[0];
  wire [INFO_W-1:0] meta_info = meta_read[READ_INFO_W-1:READ_W+LEN_W];
  wire [RING_W-1:0] meta_ring = meta_info[INFO_W-EPOCH_W-1-:RING_W];
  wire [JOB_W-1:0] meta_job = meta_info[INFO_W-EPOCH_W-RING_W-1-:JOB_W];
  wire [EPOCH_W-1:0] meta_epoch = meta_info[INFO_W-1:INFO_W-EPOCH_W];
  wire [READ_W-1:0] meta_read_index = meta_read[READ_W+LEN_W-1:LEN_W];
  reg [STATUS_W-1:0] meta_status;

  always @* begin
    if (meta_error) meta_status = `KN_ST_HOST_ERROR;
    else if (ring_drop[meta_ring]) meta_status = `KN_ST_ABORTED;
    else if ((meta_job == `KN_JOB_COUNT) && meta_has_n) meta_status = `KN_ST_N_IN_PATTERN;
    else meta_status = `KN_ST_OK;
  end

  assign meta_pop = (send_state_reg == SEND_IDLE) && meta_valid && !send_sum_valid_reg;

  wire word_last = word_entry[WORD_ENTRY_W-1];
  wire send_active = (send_state_reg == SEND_WORDS) && word_valid;
  wire send_take = send_active && m_start_ready[send_cluster_reg];
  assign word_pop = send_take || ((send_state_reg == SEND_DROP) && word_valid);

  always @(posedge clk) begin
    if (!rst_n) begin
      send_state_reg     <= SEND_IDLE;
      send_cluster_reg   <= {CLUSTER_W{1'b0}};
      send_word_reg      <= {WORD_IDX_W{1'b0}};
      send_sum_valid_reg <= 1'b0;
    end else begin
      case (send_state_reg)
        SEND_IDLE: begin
          if (meta_pop) begin
            send_word_reg <= {WORD_IDX_W{1'b0}};
            if (meta_status == `KN_ST_OK) begin
              send_state_reg   <= SEND_WORDS;
              send_cluster_reg <= best_reg;
            end else begin
              send_state_reg     <= SEND_DROP;
              send_sum_valid_reg <= 1'b1;
            end
          end
        end
        default: begin
          if (word_pop) begin
            send_word_reg <= send_word_reg + 1'b1;
            if (word_last) send_state_reg <= SEND_IDLE;
          end
        end
      endcase
      if (send_sum_taken) send_sum_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (meta_pop) begin
      send_read_reg <= meta_read;
      send_sum_reg  <= {meta_epoch, meta_ring, meta_read_index, meta_status};
    end
  end

  generate
    for (c = 0; c < CLUSTERS; c = c + 1) begin : g_start
      assign m_start_valid[c] = send_active && (send_cluster_reg == c);
    end
  endgenerate

  wire [INFO_W-1:0] send_info = send_read_reg[READ_INFO_W-1:READ_W+LEN_W];
  assign {
    m_start_epoch,
    m_start_ring,
    m_start_job,
    m_start_minlen,
    m_start_cap,
    m_start_reseed_len,
    m_start_reseed_width
  } = send_info;
  assign m_start_read = send_read_reg[READ_W+LEN_W-1:LEN_W];
  assign m_start_len = send_read_reg[LEN_W-1:0];
  assign m_start_word = send_word_reg;
  assign m_start_last = word_last;
  assign m_start_nmask = word_entry[WORD_W+BASES-1:WORD_W];
  assign m_start_bases = word_entry[WORD_W-1:0];

  assign m_sum_valid = send_sum_valid_reg;
  assign m_sum_data = send_sum_reg;

  // Busy, one cycle late
  wire busy_next = (word_count != 0) || (meta_count != 0) || (send_state_reg != SEND_IDLE) ||
      send_sum_valid_reg;
  reg busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else busy_reg <= busy_next;
  end

  assign busy = busy_reg;

  // Fields a summary does not carry
  wire unused_bits = &{1'b0, meta_info[INFO_W-EPOCH_W-RING_W-JOB_W-1:0]};

endmodule

// Contig stage: finished walks to position records
//
// We take a finished walk from the clusters every other cycle, round-robin,
// turn its suffix-array value into a forward coordinate and strand, and look
// up the seed's first and last base back to back in a binary search of the
// contig starts, pipelined one level per two or three stages. The walk's
// other fields wait in a FIFO beside the search, and a walk enters only with
// a place reserved in the output FIFO, so the search never stalls.
`include "kn_defs.vh"

module kn_loc_contig #(
    parameter CLUSTERS = 4,
    parameter CONTIGS  = 16384,
    parameter DEPTH    = 32
) (
    input  wire                                clk,
    input  wire                                rst_n,
    // finished walks, one stream per cluster
    input  wire [                CLUSTERS-1:0] s_walk_valid,
    output wire [                CLUSTERS-1:0] s_walk_ready,
    input  wire [    CLUSTERS*`KN_EPOCH_W-1:0] s_walk_epoch,
    input  wire [ CLUSTERS*`KN_READ_IDX_W-1:0] s_walk_read,
    input  wire [  CLUSTERS*`KN_REC_IDX_W-1:0] s_walk_slot,
    input  wire [CLUSTERS*`KN_LOC_COUNT_W-1:0] s_walk_occ,
    input  wire [      CLUSTERS*`KN_LEN_W-1:0] s_walk_len,
    input  wire [      CLUSTERS*`KN_ROW_W-1:0] s_walk_sa,
    input  wire [   CLUSTERS*`KN_STATUS_W-1:0] s_walk_status,
    // position records to the result writer
    output wire                                m_pos_valid,
    input  wire                                m_pos_ready,
    output wire [             `KN_EPOCH_W-1:0] m_pos_epoch,
    output wire [           `KN_REC_IDX_W-1:0] m_pos_slot,
    output wire [            `KN_RECORD_W-1:0] m_pos_data,
    // index settings and the table write port
    input  wire [               `KN_ROW_W-1:0] cfg_fwd_len,
    input  wire [       $clog2(CONTIGS+1)-1:0] cfg_contig_count,
    input  wire                                contig_wr_valid,
    input  wire [         $clog2(CONTIGS)-1:0] contig_wr_index,
    input  wire [               `KN_ROW_W-1:0] contig_wr_start,
    output wire                                busy
);

  localparam LEVELS = $clog2(CONTIGS);

  // CONTIGS must be a power of two from 2 to 2^KN_CONTIG_IDX_W. Verilog-2005
  // has no elaboration-time error, so a bad value instantiates a module that
  // does not exist, and lint and elaboration stop on it.
  generate
    if ((CONTIGS < 2) || (CONTIGS > (1 << `KN_CONTIG_IDX_W)) ||
        ((CONTIGS & (CONTIGS - 1)) != 0)) begin : g_bad_contigs
      kn_loc_contig_needs_contigs_a_power_of_two_from_2_to_16384 bad_contigs ();
    end
  endgenerate
  localparam COUNT_W = $clog2(CONTIGS + 1);
  localparam CLUSTER_W = (CLUSTERS > 1) ? $clog2(CLUSTERS) : 1;
  localparam CREDIT_W = $clog2(DEPTH + 1);
  localparam ROW_W = `KN_ROW_W;
  localparam HALF = ROW_W / 2;
  localparam TAG_W = 3;
  localparam [CREDIT_W-1:0] CREDIT_LIMIT = DEPTH[CREDIT_W-1:0];

  // Walk fields: {epoch, read, slot, occ, len, sa, status}
  localparam WALK_W = `KN_EPOCH_W + `KN_READ_IDX_W + `KN_REC_IDX_W + `KN_LOC_COUNT_W + `KN_LEN_W +
      ROW_W + `KN_STATUS_W;

  // Fields that wait beside the search: {epoch, read, slot, occ, sa, status}
  localparam META_W = `KN_EPOCH_W + `KN_READ_IDX_W + `KN_REC_IDX_W + `KN_LOC_COUNT_W + ROW_W +
      `KN_STATUS_W;

  // Finished record: {epoch, slot, read, occ, sa, status, strand, boundary, contig, offset}
  localparam RESULT_W = `KN_EPOCH_W + `KN_REC_IDX_W + `KN_READ_IDX_W + `KN_LOC_COUNT_W + ROW_W +
      `KN_STATUS_W + 2 + LEVELS + ROW_W;

  // Table writes and settings, registered once for every level
  reg               write_valid_reg;
  reg [ LEVELS-1:0] write_index_reg;
  reg [  ROW_W-1:0] write_start_reg;
  reg [  ROW_W-1:0] fwd_len_reg;
  reg [    ROW_W:0] text_len_reg;
  reg [COUNT_W-1:0] count_reg;

  always @(posedge clk) begin
    if (!rst_n) write_valid_reg <= 1'b0;
    else write_valid_reg <= contig_wr_valid;
  end

  always @(posedge clk) begin
    write_index_reg <= contig_wr_index;
    write_start_reg <= contig_wr_start;
    fwd_len_reg     <= cfg_fwd_len;
    text_len_reg    <= {cfg_fwd_len, 1'b0};
    count_reg       <= cfg_contig_count;
  end

  // Input buffers, one per cluster
  wire [CLUSTERS-1:0] held_valid;
  wire [CLUSTERS-1:0] held_ready;
  wire [CLUSTERS*WALK_W-1:0] held_walk;

  genvar cluster;
  generate
    for (cluster = 0; cluster < CLUSTERS; cluster = cluster + 1) begin : g_input
      wire [WALK_W-1:0] walk = {
        s_walk_epoch[cluster*`KN_EPOCH_W+:`KN_EPOCH_W],
        s_walk_read[cluster*`KN_READ_IDX_W+:`KN_READ_IDX_W],
        s_walk_slot[cluster*`KN_REC_IDX_W+:`KN_REC_IDX_W],
        s_walk_occ[cluster*`KN_LOC_COUNT_W+:`KN_LOC_COUNT_W],
        s_walk_len[cluster*`KN_LEN_W+:`KN_LEN_W],
        s_walk_sa[cluster*ROW_W+:ROW_W],
        s_walk_status[cluster*`KN_STATUS_W+:`KN_STATUS_W]
      };

      wire buffer_ready;

      kn_skid #(
          .WIDTH(WALK_W)
      ) buffer (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_walk_valid[cluster]),
          .s_ready(buffer_ready),
          .s_data (walk),
          .m_valid(held_valid[cluster]),
          .m_ready(held_ready[cluster]),
          .m_data (held_walk[cluster*WALK_W+:WALK_W])
      );

      // Gated by reset itself, since the buffer's registers hold anything
      // until the first clock edge of reset
      assign s_walk_ready[cluster] = buffer_ready && rst_n;
    end
  endgenerate

  // Admission: every other cycle at most, and only with an output slot free
  reg  [ CREDIT_W-1:0] in_flight_reg;
  reg                  admitted_reg;
  wire                 output_pop;
  wire                 credit_ok = (in_flight_reg != CREDIT_LIMIT);
  wire                 admit_ok = credit_ok && !admitted_reg;
  wire                 admit = admit_ok && (held_valid != {CLUSTERS{1'b0}});
  wire [ CLUSTERS-1:0] grant;
  wire [CLUSTER_W-1:0] grant_index;

  kn_rr_arb #(
      .N(CLUSTERS)
  ) arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (held_valid),
      .grant      (grant),
      .grant_index(grant_index),
      .advance    (admit)
  );

  assign held_ready = grant & {CLUSTERS{admit_ok}};

  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg <= {CREDIT_W{1'b0}};
      admitted_reg  <= 1'b0;
    end else begin
      admitted_reg <= admit;
      if (admit && !output_pop) in_flight_reg <= in_flight_reg + 1'b1;
      else if (output_pop && !admit) in_flight_reg <= in_flight_reg - 1'b1;
    end
  end

  // Granted walk, an AND-OR select on the one-hot grant
  reg     [WALK_W-1:0] granted_walk;
  integer              requester;

  always @* begin
    granted_walk = {WALK_W{1'b0}};
    for (requester = 0; requester < CLUSTERS; requester = requester + 1) begin
      if (grant[requester]) granted_walk = granted_walk | held_walk[requester*WALK_W+:WALK_W];
    end
  end

  // Stage A: the admitted walk, and its length less one for the last base
  reg                        a_valid_reg;
  reg  [    `KN_EPOCH_W-1:0] a_epoch_reg;
  reg  [ `KN_READ_IDX_W-1:0] a_read_reg;
  reg  [  `KN_REC_IDX_W-1:0] a_slot_reg;
  reg  [`KN_LOC_COUNT_W-1:0] a_occ_reg;
  reg  [      `KN_LEN_W-1:0] a_span_reg;
  reg  [          ROW_W-1:0] a_sa_reg;
  reg  [   `KN_STATUS_W-1:0] a_status_reg;

  wire [      `KN_LEN_W-1:0] granted_len = granted_walk[ROW_W+`KN_STATUS_W+:`KN_LEN_W];

  always @(posedge clk) begin
    if (!rst_n) a_valid_reg <= 1'b0;
    else a_valid_reg <= admit;
  end

  always @(posedge clk) begin
    if (admit) begin
      {a_epoch_reg, a_read_reg, a_slot_reg, a_occ_reg} <=
          granted_walk[WALK_W-1:`KN_LEN_W+ROW_W+`KN_STATUS_W];
      a_span_reg <= granted_len - 1'b1;
      {a_sa_reg, a_status_reg} <= granted_walk[ROW_W+`KN_STATUS_W-1:0];
    end
  end

  // The strand and the seed's bases, with p the suffix-array value, m the
  // length and L the forward length: a forward seed (p < L) covers p to
  // p + m - 1 and crosses when that last base is at or past L; a reverse seed
  // covers 2L - p - m to 2L - 1 - p. Every add is split into 20-bit halves
  // with a registered carry. 2L - 1 - p is taken as 2L + ~p.
  wire [       HALF:0] p_low = {1'b0, a_sa_reg[HALF-1:0]};
  wire [       HALF:0] p_low_inverted = {1'b0, ~a_sa_reg[HALF-1:0]};
  wire [       HALF:0] span_low = {{(HALF + 1 - `KN_LEN_W) {1'b0}}, a_span_reg};
  wire [       HALF:0] text_low = {1'b0, text_len_reg[HALF-1:0]};
  wire                 below_high = (a_sa_reg[ROW_W-1:HALF] < fwd_len_reg[ROW_W-1:HALF]);
  wire                 equal_high = (a_sa_reg[ROW_W-1:HALF] == fwd_len_reg[ROW_W-1:HALF]);
  wire                 below_low = (a_sa_reg[HALF-1:0] < fwd_len_reg[HALF-1:0]);

  // Stage B: low halves of p + m - 1 and 2L - 1 - p, and the strand
  reg                  b_valid_reg;
  reg  [    ROW_W-1:0] b_sa_reg;
  reg  [`KN_LEN_W-1:0] b_span_reg;
  reg  [       HALF:0] b_forward_last_low_reg;
  reg  [       HALF:0] b_reverse_last_low_reg;
  reg                  b_forward_reg;

  always @(posedge clk) begin
    if (!rst_n) b_valid_reg <= 1'b0;
    else b_valid_reg <= a_valid_reg;
  end

  always @(posedge clk) begin
    b_sa_reg               <= a_sa_reg;
    b_span_reg             <= a_span_reg;
    b_forward_last_low_reg <= p_low + span_low;
    b_reverse_last_low_reg <= text_low + p_low_inverted;
    b_forward_reg          <= below_high || (equal_high && below_low);
  end

  // Stage C: high halves
  wire [HALF:0] p_high = {1'b0, b_sa_reg[ROW_W-1:HALF]};
  wire [HALF:0] p_high_inverted = ~p_high;
  wire [HALF:0] forward_last_high = p_high + {{HALF{1'b0}}, b_forward_last_low_reg[HALF]};
  wire [HALF:0] reverse_last_high = text_len_reg[ROW_W:HALF] + p_high_inverted +
      {{HALF{1'b0}}, b_reverse_last_low_reg[HALF]};

  reg c_valid_reg;
  reg [ROW_W-1:0] c_sa_reg;
  reg [`KN_LEN_W-1:0] c_span_reg;
  reg [ROW_W:0] c_forward_last_reg;
  reg [ROW_W:0] c_reverse_last_reg;
  reg c_forward_reg;

  always @(posedge clk) begin
    if (!rst_n) c_valid_reg <= 1'b0;
    else c_valid_reg <= b_valid_reg;
  end

  always @(posedge clk) begin
    c_sa_reg           <= b_sa_reg;
    c_span_reg         <= b_span_reg;
    c_forward_last_reg <= {forward_last_high, b_forward_last_low_reg[HALF-1:0]};
    c_reverse_last_reg <= {reverse_last_high, b_reverse_last_low_reg[HALF-1:0]};
    c_forward_reg      <= b_forward_reg;
  end

  // Stage D: forward crossing, and the low half of the reverse first base
  wire [HALF:0] forward_high = c_forward_last_reg[ROW_W:HALF];
  wire [HALF:0] length_high = {1'b0, fwd_len_reg[ROW_W-1:HALF]};
  wire past_high = (forward_high > length_high);
  wire at_high = (forward_high == length_high);
  wire at_or_past_low = (c_forward_last_reg[HALF-1:0] >= fwd_len_reg[HALF-1:0]);
  wire [HALF:0] reverse_first_low = {1'b0, c_reverse_last_reg[HALF-1:0]} -
      {{(HALF + 1 - `KN_LEN_W) {1'b0}}, c_span_reg};

  reg d_valid_reg;
  reg [ROW_W-1:0] d_sa_reg;
  reg [ROW_W-1:0] d_forward_last_reg;
  reg [ROW_W:0] d_reverse_last_reg;
  reg [HALF:0] d_reverse_first_low_reg;
  reg d_forward_cross_reg;
  reg d_forward_reg;

  always @(posedge clk) begin
    if (!rst_n) d_valid_reg <= 1'b0;
    else d_valid_reg <= c_valid_reg;
  end

  always @(posedge clk) begin
    d_sa_reg                <= c_sa_reg;
    d_forward_last_reg      <= c_forward_last_reg[ROW_W-1:0];
    d_reverse_last_reg      <= c_reverse_last_reg;
    d_reverse_first_low_reg <= reverse_first_low;
    d_forward_cross_reg     <= past_high || (at_high && at_or_past_low);
    d_forward_reg           <= c_forward_reg;
  end

  // Stage E: the two keys. A reverse seed that would start below zero comes
  // only from a corrupt value, and is flagged like a crossing.
  wire [HALF:0] reverse_first_high = d_reverse_last_reg[ROW_W:HALF] -
      {{HALF{1'b0}}, d_reverse_first_low_reg[HALF]};

  reg e_valid_reg;
  reg e_strand_reg;
  reg e_cross_reg;
  reg [ROW_W-1:0] e_first_reg;
  reg [ROW_W-1:0] e_last_reg;

  always @(posedge clk) begin
    if (!rst_n) e_valid_reg <= 1'b0;
    else e_valid_reg <= d_valid_reg;
  end

  always @(posedge clk) begin
    e_strand_reg <= !d_forward_reg;
    if (d_forward_reg) begin
      e_cross_reg <= d_forward_cross_reg;
      e_first_reg <= d_sa_reg;
      e_last_reg  <= d_forward_last_reg;
    end else begin
      e_cross_reg <= d_reverse_last_reg[ROW_W] || reverse_first_high[HALF];
      e_first_reg <= {reverse_first_high[HALF-1:0], d_reverse_first_low_reg[HALF-1:0]};
      e_last_reg  <= d_reverse_last_reg[ROW_W-1:0];
    end
  end

  // Issue: the first base when the walk leaves stage E, its last base in the
  // next cycle, which admission keeps free. The tag is {last, strand, cross}.
  reg             issue_valid_reg;
  reg [TAG_W-1:0] issue_tag_reg;
  reg [ROW_W-1:0] issue_key_reg;
  reg             last_pending_reg;
  reg [TAG_W-1:0] last_tag_reg;
  reg [ROW_W-1:0] last_key_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg  <= 1'b0;
      last_pending_reg <= 1'b0;
    end else begin
      issue_valid_reg  <= e_valid_reg || last_pending_reg;
      last_pending_reg <= e_valid_reg;
    end
  end

  always @(posedge clk) begin
    issue_tag_reg <= e_valid_reg ? {1'b0, e_strand_reg, e_cross_reg} : last_tag_reg;
    issue_key_reg <= e_valid_reg ? e_first_reg : last_key_reg;
    if (e_valid_reg) begin
      last_tag_reg <= {1'b1, e_strand_reg, e_cross_reg};
      last_key_reg <= e_last_reg;
    end
  end

  // Walk fields wait here from stage A until the record is built
  wire                meta_push_ready;
  wire                meta_valid;
  wire [  META_W-1:0] meta_data;
  reg                 result_valid_reg;
  wire [CREDIT_W-1:0] meta_count;

  kn_fifo #(
      .WIDTH(META_W),
      .DEPTH(DEPTH)
  ) meta_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(a_valid_reg),
      .s_ready(meta_push_ready),
      .s_data ({a_epoch_reg, a_read_reg, a_slot_reg, a_occ_reg, a_sa_reg, a_status_reg}),
      .m_valid(meta_valid),
      .m_ready(result_valid_reg),
      .m_data (meta_data),
      .count  (meta_count)
  );

  // Search levels; entry 0 starts at zero and is not stored
  wire [LEVELS:0] level_valid;
  wire [(LEVELS+1)*TAG_W-1:0] level_tag;
  wire [(LEVELS+1)*ROW_W-1:0] level_key;
  wire [(LEVELS+1)*ROW_W-1:0] level_best;
  wire [(LEVELS+1)*LEVELS-1:0] level_index;

  assign level_valid[0]         = issue_valid_reg;
  assign level_tag[0+:TAG_W]    = issue_tag_reg;
  assign level_key[0+:ROW_W]    = issue_key_reg;
  assign level_best[0+:ROW_W]   = {ROW_W{1'b0}};
  assign level_index[0+:LEVELS] = {LEVELS{1'b0}};

  genvar level;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      kn_loc_contig_level #(
          .LEVEL  (level),
          .LEVELS (LEVELS),
          .COUNT_W(COUNT_W),
          .TAG_W  (TAG_W)
      ) search (
          .clk     (clk),
          .rst_n   (rst_n),
          .count   (count_reg),
          .wr_valid(write_valid_reg),
          .wr_index(write_index_reg),
          .wr_start(write_start_reg),
          .s_valid (level_valid[level]),
          .s_tag   (level_tag[level*TAG_W+:TAG_W]),
          .s_key   (level_key[level*ROW_W+:ROW_W]),
          .s_best  (level_best[level*ROW_W+:ROW_W]),
          .s_index (level_index[level*LEVELS+:LEVELS]),
          .m_valid (level_valid[level+1]),
          .m_tag   (level_tag[(level+1)*TAG_W+:TAG_W]),
          .m_key   (level_key[(level+1)*ROW_W+:ROW_W]),
          .m_best  (level_best[(level+1)*ROW_W+:ROW_W]),
          .m_index (level_index[(level+1)*LEVELS+:LEVELS])
      );
    end
  endgenerate

  wire                  done_valid = level_valid[LEVELS];
  wire [     TAG_W-1:0] done_tag = level_tag[LEVELS*TAG_W+:TAG_W];
  wire [     ROW_W-1:0] done_key = level_key[LEVELS*ROW_W+:ROW_W];
  wire [     ROW_W-1:0] done_best = level_best[LEVELS*ROW_W+:ROW_W];
  wire [    LEVELS-1:0] done_index = level_index[LEVELS*LEVELS+:LEVELS];
  wire                  done_last = done_tag[2];

  // First-base result: the low half of its offset, kept for one cycle
  reg  [        HALF:0] first_offset_low_reg;
  reg  [ROW_W-HALF-1:0] first_key_high_reg;
  reg  [ROW_W-HALF-1:0] first_best_high_reg;
  reg  [    LEVELS-1:0] first_index_reg;

  always @(posedge clk) begin
    if (done_valid && !done_last) begin
      first_offset_low_reg <= {1'b0, done_key[HALF-1:0]} - {1'b0, done_best[HALF-1:0]};
      first_key_high_reg   <= done_key[ROW_W-1:HALF];
      first_best_high_reg  <= done_best[ROW_W-1:HALF];
      first_index_reg      <= done_index;
    end
  end

  // Last-base result: the high half of the offset, and whether the seed
  // crosses a contig start, the end of the forward text or the strands
  wire [ROW_W-HALF-1:0] offset_high = first_key_high_reg - first_best_high_reg -
      {{(ROW_W - HALF - 1) {1'b0}}, first_offset_low_reg[HALF]};

  reg result_strand_reg;
  reg result_boundary_reg;
  reg [LEVELS-1:0] result_index_reg;
  reg [ROW_W-1:0] result_offset_reg;

  always @(posedge clk) begin
    if (!rst_n) result_valid_reg <= 1'b0;
    else result_valid_reg <= done_valid && done_last;
  end

  always @(posedge clk) begin
    result_strand_reg   <= done_tag[1];
    result_boundary_reg <= done_tag[0] || (first_index_reg != done_index);
    result_index_reg    <= first_index_reg;
    result_offset_reg   <= {offset_high, first_offset_low_reg[HALF-1:0]};
  end

  // Record fields
  wire [    `KN_EPOCH_W-1:0] meta_epoch;
  wire [ `KN_READ_IDX_W-1:0] meta_read;
  wire [  `KN_REC_IDX_W-1:0] meta_slot;
  wire [`KN_LOC_COUNT_W-1:0] meta_occ;
  wire [          ROW_W-1:0] meta_sa;
  wire [   `KN_STATUS_W-1:0] meta_status;

  assign {meta_epoch, meta_read, meta_slot, meta_occ, meta_sa, meta_status} = meta_data;

  wire walk_ok = (meta_status == `KN_ST_OK);
  wire mapped = walk_ok && !result_boundary_reg;

  wire [RESULT_W-1:0] result = {
    meta_epoch,
    meta_slot,
    meta_read,
    meta_occ,
    walk_ok ? meta_sa : {ROW_W{1'b0}},
    meta_status,
    walk_ok && result_strand_reg,
    walk_ok && result_boundary_reg,
    mapped ? result_index_reg : {LEVELS{1'b0}},
    mapped ? result_offset_reg : {ROW_W{1'b0}}
  };

  // Output FIFO, with a place reserved for every admitted walk
  wire result_push_ready;
  wire result_valid;
  wire [RESULT_W-1:0] result_data;
  wire [CREDIT_W-1:0] result_count;

  kn_fifo #(
      .WIDTH(RESULT_W),
      .DEPTH(DEPTH)
  ) result_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(result_valid_reg),
      .s_ready(result_push_ready),
      .s_data (result),
      .m_valid(result_valid),
      .m_ready(m_pos_ready),
      .m_data (result_data),
      .count  (result_count)
  );

  assign output_pop = result_valid && m_pos_ready;

  // Position record
  wire [    `KN_EPOCH_W-1:0] out_epoch;
  wire [  `KN_REC_IDX_W-1:0] out_slot;
  wire [ `KN_READ_IDX_W-1:0] out_read;
  wire [`KN_LOC_COUNT_W-1:0] out_occ;
  wire [          ROW_W-1:0] out_sa;
  wire [   `KN_STATUS_W-1:0] out_status;
  wire                       out_strand;
  wire                       out_boundary;
  wire [         LEVELS-1:0] out_contig;
  wire [          ROW_W-1:0] out_offset;

  assign {out_epoch, out_slot, out_read, out_occ, out_sa, out_status, out_strand, out_boundary,
          out_contig, out_offset} = result_data;

  reg [`KN_RECORD_W-1:0] record;

  always @* begin
    record = {`KN_RECORD_W{1'b0}};
    record[`KN_POS_OFFSET] = out_offset;
    record[`KN_POS_CONTIG] = {{(16 - LEVELS) {1'b0}}, out_contig};
    record[`KN_POS_STRAND] = {7'd0, out_strand};
    record[`KN_POS_FLAGS] = {7'd0, out_boundary};
    record[`KN_POS_STATUS] = out_status;
    record[`KN_POS_OCC] = {{(16 - `KN_LOC_COUNT_W) {1'b0}}, out_occ};
    record[`KN_POS_TYPE] = `KN_REC_TYPE_POS;
    record[`KN_POS_READ] = {{(16 - `KN_READ_IDX_W) {1'b0}}, out_read};
    record[`KN_POS_SA] = out_sa;
  end

  assign m_pos_valid = result_valid && rst_n;
  assign m_pos_epoch = out_epoch;
  assign m_pos_slot  = out_slot;
  assign m_pos_data  = record;

  // Busy, one cycle late
  wire busy_next = (held_valid != {CLUSTERS{1'b0}}) || (in_flight_reg != {CREDIT_W{1'b0}});
  reg  busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else busy_reg <= busy_next;
  end

  assign busy = busy_reg;

  wire unused_bits = |{
    grant_index,
    meta_push_ready,
    meta_valid,
    meta_count,
    result_push_ready,
    result_count
  };

endmodule

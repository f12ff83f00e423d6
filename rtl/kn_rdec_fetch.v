// Read decoder, host reads: length table fetch, length walk and base fetch
//
// Length bursts reserve their space in the length buffer when issued, so
// length beats never wait. The walk then takes one read a cycle and either
// finishes it with a summary or queues its base fetch. Every request enters
// a tracking queue in issue order, which tells the returning beats apart.
`include "kn_defs.vh"

module kn_rdec_fetch #(
    parameter INFO_W      = `KN_EPOCH_W + `KN_RING_W + `KN_JOB_W + `KN_MINLEN_W + `KN_CAP_W +
        `KN_RESEED_LEN_W + `KN_RESEED_WIDTH_W,
    parameter BATCH_W = INFO_W + `KN_READ_CNT_W + 2 * `KN_HOST_ADDR_W,
    parameter READ_INFO_W = INFO_W + `KN_READ_IDX_W + `KN_LEN_W,
    parameter SUM_W = `KN_EPOCH_W + `KN_RING_W + `KN_READ_IDX_W + `KN_STATUS_W
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [      `KN_RINGS-1:0] ring_drop,
    // checked batches
    input  wire                       s_batch_valid,
    output wire                       s_batch_ready,
    input  wire [        BATCH_W-1:0] s_batch_data,
    // host reads
    output wire                       m_rd_valid,
    input  wire                       m_rd_ready,
    output wire [`KN_HOST_ADDR_W-1:0] m_rd_addr,
    output wire [                4:0] m_rd_beats,
    input  wire                       s_rdata_valid,
    output wire                       s_rdata_ready,
    input  wire [`KN_HOST_DATA_W-1:0] s_rdata_data,
    input  wire                       s_rdata_last,
    input  wire                       s_rdata_error,
    // base beats with the read they belong to; last closes the read
    output wire                       m_beat_valid,
    input  wire                       m_beat_ready,
    output wire [`KN_HOST_DATA_W-1:0] m_beat_data,
    output wire                       m_beat_error,
    output wire                       m_beat_last,
    output wire [    READ_INFO_W-1:0] m_beat_read,
    // reads that end at the walk: {epoch, ring, read, status}
    output wire                       m_sum_valid,
    input  wire                       m_sum_ready,
    output wire [          SUM_W-1:0] m_sum_data,
    output wire                       busy
);

  localparam RING_W = `KN_RING_W;
  localparam ADDR_W = `KN_HOST_ADDR_W;
  localparam DATA_W = `KN_HOST_DATA_W;
  localparam EPOCH_W = `KN_EPOCH_W;
  localparam COUNT_W = `KN_READ_CNT_W;
  localparam READ_W = `KN_READ_IDX_W;
  localparam LEN_W = `KN_LEN_W;
  localparam STATUS_W = `KN_STATUS_W;

  // Addresses are kept as a 4 KB page and a byte offset within it. A page
  // steps by one in its low part, and the high part takes a precomputed
  // successor on the rare wrap, so that no wide incrementer sits in one cycle.
  localparam PAGE_W = ADDR_W - 12;
  localparam PAGE_LOW_W = 24;
  localparam PAGE_HIGH_W = PAGE_W - PAGE_LOW_W;

  // Queue sizes
  localparam WALK_DEPTH = 16;
  localparam LEN_BEATS = 32;
  localparam LEN_CREDIT_W = 6;
  localparam TRACK_DEPTH = 64;

  // Batch waiting for its length walk: {info, count, read address}
  localparam WALK_W = INFO_W + COUNT_W + ADDR_W;
  // Tracking entry of one burst: {base burst, final part of the read, read}
  localparam TRACK_W = 2 + READ_INFO_W;

  localparam [15:0] MAX_LEN = `KN_MAX_LEN;
  localparam [12:0] READ_STRIDE = `KN_READ_STRIDE;

  wire batch_valid = s_batch_valid;
  wire batch_pop;
  wire walk_push;
  wire [BATCH_W-1:0] batch_entry = s_batch_data;

  assign s_batch_ready = batch_pop;

  wire [ WALK_W-1:0] batch_walk = batch_entry[BATCH_W-1:ADDR_W];
  wire [ ADDR_W-1:0] batch_len_addr = batch_entry[ADDR_W-1:0];
  wire [COUNT_W-1:0] batch_reads = batch_walk[ADDR_W+COUNT_W-1:ADDR_W];

  // Length fetch: bursts of up to 16 beats, never past a 4 KB page. A batch
  // takes one cycle to load and one to form its page's successor.
  localparam [1:0] STAGE_IDLE = 2'd0;
  localparam [1:0] STAGE_LOAD = 2'd1;
  localparam [1:0] STAGE_RUN = 2'd2;

  reg [1:0] len_state_reg;
  reg [PAGE_W-1:0] len_page_reg;
  reg [PAGE_HIGH_W-1:0] len_high_next_reg;
  reg [6:0] len_beat_reg;
  reg [8:0] len_left_reg;
  reg [LEN_CREDIT_W-1:0] len_credit_reg;
  reg len_first_reg;
  wire walk_in_ready;
  wire len_grant;
  wire request_ready;

  wire [COUNT_W-1:0] batch_rounded = batch_reads + 13'd15;
  wire [7:0] len_room = 8'd128 - {1'b0, len_beat_reg};
  reg [4:0] len_burst;

  always @* begin
    len_burst = 5'd16;
    if (len_room < 8'd16) len_burst = len_room[4:0];
    if ({4'd0, len_burst} > len_left_reg) len_burst = len_left_reg[4:0];
  end

  wire len_final = ({4'd0, len_burst} == len_left_reg);
  wire len_want = (len_state_reg == STAGE_RUN) && (walk_in_ready || !len_first_reg) &&
      ({{(LEN_CREDIT_W - 5) {1'b0}}, len_burst} <= len_credit_reg);
  wire [7:0] len_beat_next = {1'b0, len_beat_reg} + {3'd0, len_burst};
  wire len_issue = len_want && len_grant;

  // The batch joins the walk with its first length burst, not its last. The
  // buffer holds 512 lengths and a table can hold 4,096, so the walk must
  // drain it while the rest of the table is still being requested.
  assign walk_push = len_issue && len_first_reg;
  assign batch_pop = len_issue && len_final;

  always @(posedge clk) begin
    if (!rst_n) begin
      len_state_reg <= STAGE_IDLE;
    end else begin
      case (len_state_reg)
        STAGE_IDLE: if (batch_valid) len_state_reg <= STAGE_LOAD;
        STAGE_LOAD: len_state_reg <= STAGE_RUN;
        default: if (len_issue && len_final) len_state_reg <= STAGE_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    case (len_state_reg)
      STAGE_IDLE: begin
        len_page_reg  <= batch_len_addr[ADDR_W-1:12];
        len_beat_reg  <= batch_len_addr[11:5];
        len_left_reg  <= batch_rounded[COUNT_W-1:4];
        len_first_reg <= 1'b1;
      end
      STAGE_LOAD: len_high_next_reg <= len_page_reg[PAGE_W-1:PAGE_LOW_W] + 1'b1;
      default: begin
        if (len_issue) begin
          len_first_reg <= 1'b0;
          len_left_reg  <= len_left_reg - {4'd0, len_burst};
          len_beat_reg  <= len_beat_next[6:0];
          if (len_beat_next[7]) begin
            if (&len_page_reg[PAGE_LOW_W-1:0]) begin
              len_page_reg      <= {len_high_next_reg, {PAGE_LOW_W{1'b0}}};
              len_high_next_reg <= len_high_next_reg + 1'b1;
            end else begin
              len_page_reg[PAGE_LOW_W-1:0] <= len_page_reg[PAGE_LOW_W-1:0] + 1'b1;
            end
          end
        end
      end
    endcase
  end

  // Batches waiting for their length walk
  wire walk_valid;
  wire walk_pop;
  wire [WALK_W-1:0] walk_entry;
  wire [$clog2(WALK_DEPTH+1)-1:0] walk_count;

  kn_fifo #(
      .WIDTH(WALK_W),
      .DEPTH(WALK_DEPTH)
  ) walk_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(walk_push),
      .s_ready(walk_in_ready),
      .s_data (batch_walk),
      .m_valid(walk_valid),
      .m_ready(walk_pop),
      .m_data (walk_entry),
      .count  (walk_count)
  );

  wire [INFO_W-1:0] walk_head_info = walk_entry[WALK_W-1:COUNT_W+ADDR_W];
  wire [COUNT_W-1:0] walk_reads = walk_entry[COUNT_W+ADDR_W-1:ADDR_W];
  wire [COUNT_W-1:0] walk_last_index = walk_reads - 1'b1;
  wire [ADDR_W-1:0] walk_read_addr = walk_entry[ADDR_W-1:0];

  // Base fetch stage: one read, issued as one burst or two at a 4 KB page end
  reg base_valid_reg;
  reg base_second_reg;
  reg [PAGE_W-1:0] base_page_reg;
  reg [PAGE_HIGH_W-1:0] base_high_next_reg;
  reg [6:0] base_beat_reg;
  reg [3:0] base_beats_reg;
  reg [READ_INFO_W-1:0] base_info_reg;
  wire base_grant;

  wire [7:0] base_room = 8'd128 - {1'b0, base_beat_reg};
  wire base_split = ({4'd0, base_beats_reg} > base_room);
  wire base_final = base_second_reg || !base_split;
  wire [4:0] base_burst = base_second_reg ? ({1'b0, base_beats_reg} - base_room[4:0]) :
      (base_split ? base_room[4:0] : {1'b0, base_beats_reg});
  wire [PAGE_W-1:0] base_page_next = (&base_page_reg[PAGE_LOW_W-1:0]) ?
      {base_high_next_reg, {PAGE_LOW_W{1'b0}}} :
      {base_page_reg[PAGE_W-1:PAGE_LOW_W], base_page_reg[PAGE_LOW_W-1:0] + 1'b1};
  wire [ADDR_W-1:0] base_addr = base_second_reg ? {base_page_next, 12'd0} :
      {base_page_reg, base_beat_reg, 5'd0};
  wire base_issue = base_valid_reg && base_grant;
  wire base_free = !base_valid_reg;

  // Length and base requests take turns
  reg prefer_base_reg;
  assign base_grant = request_ready && base_valid_reg && (prefer_base_reg || !len_want);
  assign len_grant  = request_ready && len_want && !base_grant;

  always @(posedge clk) begin
    if (!rst_n) prefer_base_reg <= 1'b0;
    else if (base_grant) prefer_base_reg <= 1'b0;
    else if (len_grant) prefer_base_reg <= 1'b1;
  end

  wire request_push = base_grant || len_grant;
  wire request_in_ready;
  wire track_in_ready;
  wire [ADDR_W-1:0] request_addr = base_grant ? base_addr : {len_page_reg, len_beat_reg, 5'd0};
  wire [4:0] request_beats = base_grant ? base_burst : len_burst;
  wire [TRACK_W-1:0] request_track = base_grant ? {1'b1, base_final, base_info_reg} :
      {1'b0, 1'b0, {READ_INFO_W{1'b0}}};
  wire [ADDR_W+4:0] request_out;
  wire [$clog2(2+1)-1:0] request_count;

  assign request_ready = request_in_ready && track_in_ready;

  kn_fifo #(
      .WIDTH(ADDR_W + 5),
      .DEPTH(2)
  ) request_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(request_push),
      .s_ready(request_in_ready),
      .s_data ({request_addr, request_beats}),
      .m_valid(m_rd_valid),
      .m_ready(m_rd_ready),
      .m_data (request_out),
      .count  (request_count)
  );

  assign m_rd_addr  = request_out[ADDR_W+4:5];
  assign m_rd_beats = request_out[4:0];

  // Bursts in flight, in request order
  wire track_valid;
  wire track_pop;
  wire [TRACK_W-1:0] track_entry;
  wire [$clog2(TRACK_DEPTH+1)-1:0] track_count;

  kn_fifo #(
      .WIDTH(TRACK_W),
      .DEPTH(TRACK_DEPTH)
  ) track_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(request_push),
      .s_ready(track_in_ready),
      .s_data (request_track),
      .m_valid(track_valid),
      .m_ready(track_pop),
      .m_data (track_entry),
      .count  (track_count)
  );

  wire track_is_base = track_entry[TRACK_W-1];
  wire track_final = track_entry[TRACK_W-2];
  wire [READ_INFO_W-1:0] track_read = track_entry[READ_INFO_W-1:0];

  // Length beats and the error state of each finished burst
  wire length_in_ready;
  wire length_valid;
  wire length_pop;
  wire [DATA_W:0] length_entry;
  wire [$clog2(LEN_BEATS+1)-1:0] length_count;
  wire burst_in_ready;
  wire burst_valid;
  wire burst_pop;
  wire burst_error;
  wire [$clog2(LEN_BEATS+1)-1:0] burst_count;
  reg len_error_reg;

  // Return path
  wire beat_is_len = track_valid && !track_is_base;
  wire beat_is_base = track_valid && track_is_base;
  wire beat_closes_read = s_rdata_last && track_final;
  assign s_rdata_ready = beat_is_len ? (length_in_ready && (!s_rdata_last || burst_in_ready)) :
      beat_is_base ? m_beat_ready : 1'b0;
  wire beat_take = s_rdata_valid && s_rdata_ready;
  assign track_pop = beat_take && s_rdata_last;

  // Base beats go on to the decoder as they come
  assign m_beat_valid = s_rdata_valid && beat_is_base;
  assign m_beat_data = s_rdata_data;
  assign m_beat_error = s_rdata_error;
  assign m_beat_last = beat_closes_read;
  assign m_beat_read = track_read;

  kn_fifo #(
      .WIDTH(DATA_W + 1),
      .DEPTH(LEN_BEATS)
  ) length_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(beat_take && beat_is_len),
      .s_ready(length_in_ready),
      .s_data ({s_rdata_last, s_rdata_data}),
      .m_valid(length_valid),
      .m_ready(length_pop),
      .m_data (length_entry),
      .count  (length_count)
  );

  kn_fifo #(
      .WIDTH(1),
      .DEPTH(LEN_BEATS)
  ) burst_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(beat_take && beat_is_len && s_rdata_last),
      .s_ready(burst_in_ready),
      .s_data (len_error_reg || s_rdata_error),
      .m_valid(burst_valid),
      .m_ready(burst_pop),
      .m_data (burst_error),
      .count  (burst_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      len_error_reg <= 1'b0;
    end else if (beat_take && beat_is_len) begin
      len_error_reg <= s_rdata_last ? 1'b0 : (len_error_reg || s_rdata_error);
    end
  end

  // Length credit is taken at issue and given back as each beat leaves the buffer
  always @(posedge clk) begin
    if (!rst_n) begin
      len_credit_reg <= LEN_BEATS[LEN_CREDIT_W-1:0];
    end else begin
      len_credit_reg <= len_credit_reg -
          (len_grant ? {{(LEN_CREDIT_W - 5) {1'b0}}, len_burst} : {LEN_CREDIT_W{1'b0}}) +
          {{(LEN_CREDIT_W - 1) {1'b0}}, length_pop};
    end
  end

  // Length walk: one read a cycle, in read order
  reg [READ_W-1:0] walk_read_reg;
  reg [1:0] walk_state_reg;
  reg [PAGE_W-1:0] walk_page_reg;
  reg [PAGE_HIGH_W-1:0] walk_high_next_reg;
  reg [READ_W-1:0] walk_last_reg;
  reg [INFO_W-1:0] walk_info_reg;
  reg [11:0] walk_offset_reg;
  reg walk_sum_valid_reg;
  reg [SUM_W-1:0] walk_sum_reg;
  reg len_cur_valid_reg;
  reg [DATA_W-1:0] len_cur_data_reg;
  reg len_cur_error_reg;
  wire walk_sum_taken = walk_sum_valid_reg && m_sum_ready;

  wire [INFO_W-1:0] walk_info = walk_info_reg;
  wire [RING_W-1:0] walk_ring = walk_info_reg[INFO_W-EPOCH_W-1-:RING_W];
  wire [EPOCH_W-1:0] walk_epoch = walk_info_reg[INFO_W-1:INFO_W-EPOCH_W];
  wire [12:0] walk_offset_next = {1'b0, walk_offset_reg} + READ_STRIDE;
  wire [15:0] walk_len = len_cur_data_reg[16*walk_read_reg[3:0]+:16];
  wire walk_len_good = (walk_len != 16'd0) && (walk_len <= MAX_LEN);
  wire walk_last_read = (walk_read_reg == walk_last_reg);
  wire walk_ready = (walk_state_reg == STAGE_RUN) && len_cur_valid_reg;
  reg [STATUS_W-1:0] walk_status;

  always @* begin
    if (ring_drop[walk_ring]) walk_status = `KN_ST_ABORTED;
    else if (len_cur_error_reg) walk_status = `KN_ST_HOST_ERROR;
    else if (!walk_len_good) walk_status = `KN_ST_LENGTH_ERROR;
    else walk_status = `KN_ST_OK;
  end

  wire walk_to_base = (walk_status == `KN_ST_OK);
  wire walk_sum_free = !walk_sum_valid_reg || walk_sum_taken;
  wire walk_step = walk_ready && (walk_to_base ? base_free : walk_sum_free);
  wire walk_beat_end = (walk_read_reg[3:0] == 4'd15) || walk_last_read;

  // The walk reads lengths from a beat register, loaded only when empty, so
  // that the step decision never reaches into the length buffer's pointers
  wire len_cur_load = !len_cur_valid_reg && length_valid && burst_valid;

  assign length_pop = len_cur_load;
  assign burst_pop  = len_cur_load && length_entry[DATA_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      len_cur_valid_reg <= 1'b0;
    end else if (len_cur_load) begin
      len_cur_valid_reg <= 1'b1;
    end else if (walk_step && walk_beat_end) begin
      len_cur_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (len_cur_load) begin
      len_cur_data_reg  <= length_entry[DATA_W-1:0];
      len_cur_error_reg <= burst_error;
    end
  end
  assign walk_pop = walk_step && walk_last_read;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_read_reg      <= {READ_W{1'b0}};
      walk_state_reg     <= STAGE_IDLE;
      walk_sum_valid_reg <= 1'b0;
    end else begin
      case (walk_state_reg)
        STAGE_IDLE: if (walk_valid) walk_state_reg <= STAGE_LOAD;
        STAGE_LOAD: walk_state_reg <= STAGE_RUN;
        default: if (walk_step && walk_last_read) walk_state_reg <= STAGE_IDLE;
      endcase
      if (walk_step) walk_read_reg <= walk_last_read ? {READ_W{1'b0}} : walk_read_reg + 1'b1;
      if (walk_step && !walk_to_base) walk_sum_valid_reg <= 1'b1;
      else if (walk_sum_taken) walk_sum_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    case (walk_state_reg)
      STAGE_IDLE: begin
        walk_page_reg   <= walk_read_addr[ADDR_W-1:12];
        walk_offset_reg <= walk_read_addr[11:0];
        walk_last_reg   <= walk_last_index[READ_W-1:0];
        walk_info_reg   <= walk_head_info;
      end
      STAGE_LOAD: walk_high_next_reg <= walk_page_reg[PAGE_W-1:PAGE_LOW_W] + 1'b1;
      default: begin
        if (walk_step) begin
          walk_offset_reg <= walk_offset_next[11:0];
          if (walk_offset_next[12]) begin
            if (&walk_page_reg[PAGE_LOW_W-1:0]) begin
              walk_page_reg      <= {walk_high_next_reg, {PAGE_LOW_W{1'b0}}};
              walk_high_next_reg <= walk_high_next_reg + 1'b1;
            end else begin
              walk_page_reg[PAGE_LOW_W-1:0] <= walk_page_reg[PAGE_LOW_W-1:0] + 1'b1;
            end
          end
        end
      end
    endcase
    if (walk_step && !walk_to_base)
      walk_sum_reg <= {walk_epoch, walk_ring, walk_read_reg, walk_status};
  end

  // Base fetch stage load
  wire [8:0] walk_len_field = walk_len[LEN_W-1:0];
  wire [9:0] walk_beats = ({1'b0, walk_len_field} + 10'd31) >> 5;

  always @(posedge clk) begin
    if (!rst_n) begin
      base_valid_reg  <= 1'b0;
      base_second_reg <= 1'b0;
    end else begin
      if (walk_step && walk_to_base) begin
        base_valid_reg  <= 1'b1;
        base_second_reg <= 1'b0;
      end else if (base_issue) begin
        if (base_final) base_valid_reg <= 1'b0;
        else base_second_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (walk_step && walk_to_base) begin
      base_page_reg      <= walk_page_reg;
      base_high_next_reg <= walk_high_next_reg;
      base_beat_reg      <= walk_offset_reg[11:5];
      base_beats_reg     <= walk_beats[3:0];
      base_info_reg      <= {walk_info, walk_read_reg, walk_len_field};
    end
  end

  assign m_sum_valid = walk_sum_valid_reg;
  assign m_sum_data  = walk_sum_reg;

  // Busy, one cycle late
  wire busy_next = (len_state_reg != STAGE_IDLE) || (walk_state_reg != STAGE_IDLE) ||
      (walk_count != 0) || (request_count != 0) || (track_count != 0) || (length_count != 0) ||
      (burst_count != 0) || len_cur_valid_reg || base_valid_reg || walk_sum_valid_reg;
  reg busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else busy_reg <= busy_next;
  end

  assign busy = busy_reg;

  // Low bits of aligned addresses and rounded sums
  wire unused_bits = &{
    1'b0, batch_len_addr[4:0], batch_rounded[3:0], walk_beats[9:4], walk_last_index[COUNT_W-1]
  };

endmodule

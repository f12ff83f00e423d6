`include "kn_defs.vh"

// Proof harness of kn_loc_walk_bank: one request out per walk, every walk ends once
//
// The harness answers each LF step and sample read of a walk once, after any
// delay, with free data. One walk, the only one started with record slot
// watched_slot, is followed from its start to its finished record.
module kn_loc_walk_bank_formal #(
    parameter SLOTS = 4
) (
    input                             clk,
    input                             rst_n,
    input                             s_ans_valid,
    input  [      $clog2(SLOTS)-1:0]  s_ans_walk,
    input  [          `KN_ROW_W-1:0]  s_ans_row,
    input  [       `KN_STATUS_W-1:0]  s_ans_status,
    input                             s_smp_valid,
    input  [      $clog2(SLOTS)-1:0]  s_smp_walk,
    input  [       `KN_SAMPLE_W-1:0]  s_smp_value,
    input  [       `KN_STATUS_W-1:0]  s_smp_status,
    input                             s_start_valid,
    input  [          `KN_ROW_W-1:0]  s_start_row,
    input  [        `KN_EPOCH_W-1:0]  s_start_epoch,
    input  [     `KN_READ_IDX_W-1:0]  s_start_read,
    input  [      `KN_REC_IDX_W-1:0]  s_start_slot,
    input  [    `KN_LOC_COUNT_W-1:0]  s_start_occ,
    input  [          `KN_LEN_W-1:0]  s_start_len,
    input                             m_lf_ready,
    input                             m_smp_ready,
    input                             m_done_ready,
    input  [          `KN_ROW_W-1:0]  cfg_primary_choice,
    input  [       `KN_SSHIFT_W-1:0]  cfg_sample_shift_choice,
    input  [          `KN_ROW_W-1:0]  cfg_text_len_choice,
    input  [      `KN_REC_IDX_W-1:0]  watched_slot_choice
);

  localparam SLOT_W = $clog2(SLOTS);
  localparam COUNT_W = SLOT_W + 2;

  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  // Index registers and the watched walk's record slot, free in the first
  // cycle and constant after it
  reg [      `KN_ROW_W-1:0] cfg_primary;
  reg [   `KN_SSHIFT_W-1:0] cfg_sample_shift;
  reg [      `KN_ROW_W-1:0] cfg_text_len;
  reg [  `KN_REC_IDX_W-1:0] watched_slot;

  always @(posedge clk) begin
    if (!started_reg) begin
      cfg_primary      <= cfg_primary_choice;
      cfg_sample_shift <= cfg_sample_shift_choice;
      cfg_text_len     <= cfg_text_len_choice;
      watched_slot     <= watched_slot_choice;
    end
  end

  wire                       s_start_ready;
  wire                       m_lf_valid;
  wire [         SLOT_W-1:0] m_lf_walk;
  wire [      `KN_ROW_W-1:0] m_lf_row;
  wire                       m_smp_valid;
  wire [         SLOT_W-1:0] m_smp_walk;
  wire [      `KN_ROW_W-1:0] m_smp_row;
  wire                       m_done_valid;
  wire [    `KN_EPOCH_W-1:0] m_done_epoch;
  wire [ `KN_READ_IDX_W-1:0] m_done_read;
  wire [  `KN_REC_IDX_W-1:0] m_done_slot;
  wire [`KN_LOC_COUNT_W-1:0] m_done_occ;
  wire [      `KN_LEN_W-1:0] m_done_len;
  wire [      `KN_ROW_W-1:0] m_done_sa;
  wire [   `KN_STATUS_W-1:0] m_done_status;
  wire                       busy;

  kn_loc_walk_bank #(
      .SLOTS(SLOTS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_primary     (cfg_primary),
      .cfg_sample_shift(cfg_sample_shift),
      .cfg_text_len    (cfg_text_len),
      .ring_drop       ({`KN_RINGS{1'b0}}),
      .s_ans_valid     (s_ans_valid),
      .s_ans_walk      (s_ans_walk),
      .s_ans_row       (s_ans_row),
      .s_ans_status    (s_ans_status),
      .s_smp_valid     (s_smp_valid),
      .s_smp_walk      (s_smp_walk),
      .s_smp_value     (s_smp_value),
      .s_smp_status    (s_smp_status),
      .s_start_valid   (s_start_valid),
      .s_start_ready   (s_start_ready),
      .s_start_row     (s_start_row),
      .s_start_epoch   (s_start_epoch),
      .s_start_ring    ({`KN_RING_W{1'b0}}),
      .s_start_read    (s_start_read),
      .s_start_slot    (s_start_slot),
      .s_start_occ     (s_start_occ),
      .s_start_len     (s_start_len),
      .m_lf_valid      (m_lf_valid),
      .m_lf_ready      (m_lf_ready),
      .m_lf_walk       (m_lf_walk),
      .m_lf_row        (m_lf_row),
      .m_smp_valid     (m_smp_valid),
      .m_smp_ready     (m_smp_ready),
      .m_smp_walk      (m_smp_walk),
      .m_smp_row       (m_smp_row),
      .m_done_valid    (m_done_valid),
      .m_done_ready    (m_done_ready),
      .m_done_epoch    (m_done_epoch),
      .m_done_read     (m_done_read),
      .m_done_slot     (m_done_slot),
      .m_done_occ      (m_done_occ),
      .m_done_len      (m_done_len),
      .m_done_sa       (m_done_sa),
      .m_done_status   (m_done_status),
      .busy            (busy)
  );

  // Requests out per walk
  reg  [SLOTS-1:0] lf_out_reg;
  reg  [SLOTS-1:0] smp_out_reg;
  wire             lf_fire = m_lf_valid && m_lf_ready;
  wire             smp_fire = m_smp_valid && m_smp_ready;
  wire             start_fire = s_start_valid && s_start_ready;
  wire             done_fire = m_done_valid && m_done_ready;
  integer w;

  always @(posedge clk) begin
    if (!rst_n) begin
      lf_out_reg  <= {SLOTS{1'b0}};
      smp_out_reg <= {SLOTS{1'b0}};
    end else begin
      for (w = 0; w < SLOTS; w = w + 1) begin
        if (lf_fire && m_lf_walk == w) lf_out_reg[w] <= 1'b1;
        else if (s_ans_valid && s_ans_walk == w) lf_out_reg[w] <= 1'b0;
        if (smp_fire && m_smp_walk == w) smp_out_reg[w] <= 1'b1;
        else if (s_smp_valid && s_smp_walk == w) smp_out_reg[w] <= 1'b0;
      end
    end
  end

  // Contract: starts hold until taken; answers only for requests out
  reg start_held_reg;
  reg [`KN_ROW_W+`KN_EPOCH_W+`KN_READ_IDX_W+`KN_REC_IDX_W+`KN_LOC_COUNT_W+`KN_LEN_W-1:0] start_reg;
  wire [`KN_ROW_W+`KN_EPOCH_W+`KN_READ_IDX_W+`KN_REC_IDX_W+`KN_LOC_COUNT_W+`KN_LEN_W-1:0] start_now =
      {s_start_row, s_start_epoch, s_start_read, s_start_slot, s_start_occ, s_start_len};

  always @(posedge clk) begin
    start_held_reg <= rst_n && s_start_valid && !s_start_ready;
    start_reg      <= start_now;
  end

  always @* begin
    if (start_held_reg) assume (s_start_valid && start_now == start_reg);
    if (s_ans_valid) assume (lf_out_reg[s_ans_walk]);
    if (s_smp_valid) assume (smp_out_reg[s_smp_walk]);
    // the bank carries these fields without looking at them
    assume (s_start_slot < 4 && s_start_read < 4 && s_start_epoch < 4);
  end

  // The watched walk is the only one started with its record slot
  localparam IDLE = 2'd0;
  localparam RUNNING = 2'd1;
  localparam ENDED = 2'd2;

  reg [                1:0] state_reg;
  reg [     `KN_EPOCH_W-1:0] watched_epoch_reg;
  reg [  `KN_READ_IDX_W-1:0] watched_read_reg;
  reg [       COUNT_W-1:0] starts_reg;
  reg [       COUNT_W-1:0] dones_reg;
  wire                      watched_start = start_fire && s_start_slot == watched_slot;
  wire                      watched_done = done_fire && m_done_slot == watched_slot;
  wire [       COUNT_W-1:0] open_walks = starts_reg - dones_reg;

  always @* if (state_reg != IDLE && s_start_valid && !start_held_reg) assume (s_start_slot != watched_slot);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= IDLE;
      starts_reg <= {COUNT_W{1'b0}};
      dones_reg  <= {COUNT_W{1'b0}};
    end else begin
      if (start_fire) starts_reg <= starts_reg + 1'b1;
      if (done_fire) dones_reg <= dones_reg + 1'b1;
      if (state_reg == IDLE && watched_start) begin
        state_reg         <= RUNNING;
        watched_epoch_reg <= s_start_epoch;
        watched_read_reg  <= s_start_read;
      end
      if (state_reg == RUNNING && watched_done) state_reg <= ENDED;
    end
  end

  always @* begin
    if (rst_n) begin
      // one request out per walk
      if (lf_fire) assert (!lf_out_reg[m_lf_walk] && !smp_out_reg[m_lf_walk]);
      if (smp_fire) assert (!lf_out_reg[m_smp_walk] && !smp_out_reg[m_smp_walk]);
      if (lf_fire && smp_fire) assert (m_lf_walk != m_smp_walk);

      // walks never outnumber the slots, and each ends once with its own fields
      assert (open_walks <= SLOTS);
      if (watched_done) begin
        assert (state_reg == RUNNING);
        assert (m_done_epoch == watched_epoch_reg && m_done_read == watched_read_reg);
      end
      if (!busy) begin
        assert (open_walks == {COUNT_W{1'b0}});
        assert (lf_out_reg == {SLOTS{1'b0}} && smp_out_reg == {SLOTS{1'b0}});
      end
    end
  end

  // Key events
  always @* begin
    if (rst_n) begin
      cover_lf_step: cover (lf_fire);
      cover_sample_read: cover (smp_fire);
      cover_walk_record: cover (done_fire);
      cover_watched_record: cover (watched_done);
      cover_slots_full: cover (open_walks == SLOTS);
      cover_slot_reused: cover (start_fire && dones_reg != {COUNT_W{1'b0}});
    end
  end

endmodule

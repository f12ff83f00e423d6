`include "kn_defs.vh"

// Proof harness of kn_occ_lane: every step and LF request that the request
// side wrote into the lane's tables gets exactly one result, after all its
// lines came back and within the lane's latency
//
// The harness is the request side and the cache. It writes a table entry
// only while the entry is free, and the cache returns each line that the
// entry owes once, in any order, from the cycle after the write. A one-bucket
// step owes half 1, a two-bucket step both halves, and an LF step half 1 of
// its walk slot. The lane serves the contexts and walks with bit 0 clear.
module kn_occ_lane_formal #(
    parameter CONTEXTS   = 4,
    parameter CHECK_DATA = 0
) (
    input                              clk,
    input                              rst_n,
    input                              table_wen,
    input  [  $clog2(CONTEXTS)-2:0]    table_waddr,
    input                              table_two,
    input                              table_dir,
    input  [         `KN_SYM_W-1:0]    table_sym,
    input                              table_has0,
    input                              table_primary0,
    input  [  `KN_BUCKET_OFS_W-1:0]    table_offset0,
    input                              table_has1,
    input                              table_primary1,
    input  [  `KN_BUCKET_OFS_W-1:0]    table_offset1,
    input                              table_sent,
    input  [         `KN_ROW_W-1:0]    table_other,
    input                              lf_table_wen,
    input  [  $clog2(CONTEXTS)-2:0]    lf_table_waddr,
    input                              lf_table_primary,
    input  [  `KN_BUCKET_OFS_W-1:0]    lf_table_offset,
    input                              lf_table_pair,
    input  [  $clog2(CONTEXTS)-2:0]    lf_table_partner,
    input  [  `KN_BUCKET_OFS_W-1:0]    lf_table_partner_offset,
    input                              s_rsp_valid,
    input  [$clog2(CONTEXTS)+2-1:0]    s_rsp_slot,
    input  [    `KN_MEM_DATA_W-1:0]    s_rsp_data,
    input  [        `KN_MERR_W-1:0]    s_rsp_err,
    input  [  `KN_BUCKET_OFS_W-1:0]    primary_offset_choice,
    input  [       4*`KN_ROW_W-1:0]    c_count_choice
);

  localparam ID_W = $clog2(CONTEXTS);
  localparam SLOT_W = ID_W + 2;
  localparam ENTRIES = CONTEXTS / 2;
  localparam EW = ID_W - 1;
  localparam ROW_W = `KN_ROW_W;
  localparam OFS_W = `KN_BUCKET_OFS_W;
  localparam LF_LATENCY = 5;
  localparam STEP_LATENCY = 8;

  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  // PRIMARY and C, free in the first cycle and constant after it
  reg [     OFS_W-1:0] primary_offset;
  reg [4*ROW_W-1:0] c_count;

  always @(posedge clk) begin
    if (!started_reg) begin
      primary_offset <= primary_offset_choice;
      c_count        <= c_count_choice;
    end
  end

  wire                m_res_valid;
  wire [    ID_W-1:0] m_res_ctx;
  wire [`KN_IVL_W-1:0] m_res_ivl;
  wire [`KN_STATUS_W-1:0] m_res_status;
  wire                m_lf_valid;
  wire [    ID_W-1:0] m_lf_walk;
  wire [   ROW_W-1:0] m_lf_row;
  wire [`KN_STATUS_W-1:0] m_lf_status;
  wire                m_cross_valid;
  wire [    ID_W-1:0] m_cross_walk;
  wire [   ROW_W-1:0] m_cross_row;
  wire [`KN_STATUS_W-1:0] m_cross_status;

  kn_occ_lane #(
      .CONTEXTS(CONTEXTS),
      .SLOT_W  (SLOT_W)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_primary_offset     (primary_offset),
      .cfg_c_count            (c_count),
      .table_wen              (table_wen),
      .table_waddr            (table_waddr),
      .table_two              (table_two),
      .table_dir              (table_dir),
      .table_sym              (table_sym),
      .table_has0             (table_has0),
      .table_primary0         (table_primary0),
      .table_offset0          (table_offset0),
      .table_has1             (table_has1),
      .table_primary1         (table_primary1),
      .table_offset1          (table_offset1),
      .table_sent             (table_sent),
      .table_other            (table_other),
      .lf_table_wen           (lf_table_wen),
      .lf_table_waddr         (lf_table_waddr),
      .lf_table_primary       (lf_table_primary),
      .lf_table_offset        (lf_table_offset),
      .lf_table_pair          (lf_table_pair),
      .lf_table_partner       (lf_table_partner),
      .lf_table_partner_offset(lf_table_partner_offset),
      .s_rsp_valid            (s_rsp_valid),
      .s_rsp_slot             (s_rsp_slot),
      .s_rsp_data             (s_rsp_data),
      .s_rsp_err              (s_rsp_err),
      .m_res_valid            (m_res_valid),
      .m_res_ctx              (m_res_ctx),
      .m_res_ivl              (m_res_ivl),
      .m_res_status           (m_res_status),
      .m_lf_valid             (m_lf_valid),
      .m_lf_walk              (m_lf_walk),
      .m_lf_row               (m_lf_row),
      .m_lf_status            (m_lf_status),
      .m_cross_valid          (m_cross_valid),
      .m_cross_walk           (m_cross_walk),
      .m_cross_row            (m_cross_row),
      .m_cross_status         (m_cross_status)
  );

  // Requests open, per table entry
  reg [ENTRIES-1:0] step_open_reg;
  reg [ENTRIES-1:0] step_two_reg;
  reg [        1:0] step_answered_reg[0:ENTRIES-1];
  reg [        1:0] step_err_reg     [0:ENTRIES-1];
  reg [        3:0] step_age_reg     [0:ENTRIES-1];
  reg [ENTRIES-1:0] lf_open_reg;
  reg [ENTRIES-1:0] lf_answered_reg;
  reg [ENTRIES-1:0] lf_pair_reg;
  reg [     EW-1:0] lf_partner_reg   [0:ENTRIES-1];
  reg [     OFS_W-1:0] lf_offset_reg [0:ENTRIES-1];
  reg [     OFS_W-1:0] lf_partner_offset_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] lf_primary_reg;
  reg [        3:0] lf_age_reg       [0:ENTRIES-1];
  reg [ENTRIES-1:0] cross_open_reg;
  reg [ENTRIES-1:0] cross_answered_reg;

  // Response fields
  wire          rsp_walk = s_rsp_slot[SLOT_W-1];
  wire [EW-1:0] rsp_entry = s_rsp_slot[SLOT_W-2:2];
  wire          rsp_half = s_rsp_slot[0];
  wire          rsp_slverr = s_rsp_err == `KN_MERR_SLVERR;
  wire          rsp_format = (s_rsp_err != `KN_MERR_OK && !rsp_slverr) ||
      (s_rsp_data[`KN_BKT_RSVD] != {(`KN_MEM_DATA_W - `KN_BKT_SYM_LO - 2 * `KN_BUCKET_ROWS) {1'b0}});
  wire [     1:0] rsp_err = {rsp_format, rsp_slverr};
  wire [     1:0] step_owed = step_two_reg[rsp_entry] ? 2'b11 : 2'b10;

  wire [EW-1:0] res_entry = m_res_ctx[ID_W-1:1];
  wire [EW-1:0] lf_entry = m_lf_walk[ID_W-1:1];
  wire [EW-1:0] cross_entry = m_cross_walk[ID_W-1:1];

  // Input contract
  always @* begin
    if (rst_n) begin
      if (table_wen) assume (!step_open_reg[table_waddr]);
      if (lf_table_wen) begin
        assume (!lf_open_reg[lf_table_waddr]);
        if (lf_table_pair) assume (!cross_open_reg[lf_table_partner]);
      end
      if (s_rsp_valid) begin
        assume (s_rsp_slot[1] == 1'b0);
        if (rsp_walk) begin
          assume (lf_open_reg[rsp_entry] && !lf_answered_reg[rsp_entry] && rsp_half);
          // The PRIMARY row of its bucket holds the placeholder, code 0
          if (lf_primary_reg[rsp_entry])
            assume (s_rsp_data[`KN_BKT_SYM_LO+2*primary_offset+:2] == 2'd0);
        end else begin
          assume (step_open_reg[rsp_entry] && step_owed[rsp_half]);
          assume (!step_answered_reg[rsp_entry][rsp_half]);
        end
      end
    end
  end

  integer entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_open_reg      <= {ENTRIES{1'b0}};
      lf_open_reg        <= {ENTRIES{1'b0}};
      cross_open_reg     <= {ENTRIES{1'b0}};
      cross_answered_reg <= {ENTRIES{1'b0}};
    end else begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        // steps
        if (step_answered_reg[entry] == (step_two_reg[entry] ? 2'b11 : 2'b10) &&
            step_age_reg[entry] != 4'd15)
          step_age_reg[entry] <= step_age_reg[entry] + 1'b1;
        if (s_rsp_valid && !rsp_walk && rsp_entry == entry) begin
          step_answered_reg[entry][rsp_half] <= 1'b1;
          step_err_reg[entry] <= step_err_reg[entry] | rsp_err;
          step_age_reg[entry] <= 4'd0;
        end
        if (m_res_valid && res_entry == entry) step_open_reg[entry] <= 1'b0;
        if (table_wen && table_waddr == entry) begin
          step_open_reg[entry]     <= 1'b1;
          step_two_reg[entry]      <= table_two;
          step_answered_reg[entry] <= 2'b00;
          step_err_reg[entry]      <= 2'b00;
          step_age_reg[entry]      <= 4'd0;
        end

        // LF steps and their partners
        if (lf_answered_reg[entry] && lf_age_reg[entry] != 4'd15)
          lf_age_reg[entry] <= lf_age_reg[entry] + 1'b1;
        if (s_rsp_valid && rsp_walk && rsp_entry == entry) begin
          lf_answered_reg[entry] <= 1'b1;
          lf_age_reg[entry]      <= 4'd0;
          if (lf_pair_reg[entry]) cross_answered_reg[lf_partner_reg[entry]] <= 1'b1;
        end
        if (m_lf_valid && lf_entry == entry) lf_open_reg[entry] <= 1'b0;
        if (m_cross_valid && cross_entry == entry) begin
          cross_open_reg[entry]     <= 1'b0;
          cross_answered_reg[entry] <= 1'b0;
        end
        if (lf_table_wen && lf_table_waddr == entry) begin
          lf_open_reg[entry]           <= 1'b1;
          lf_answered_reg[entry]       <= 1'b0;
          lf_pair_reg[entry]           <= lf_table_pair;
          lf_partner_reg[entry]        <= lf_table_partner;
          lf_offset_reg[entry]         <= lf_table_offset;
          lf_partner_offset_reg[entry] <= lf_table_partner_offset;
          lf_primary_reg[entry]        <= lf_table_primary;
        end
        if (lf_table_wen && lf_table_pair && lf_table_partner == entry) cross_open_reg[entry] <= 1'b1;
      end
    end
  end

  function [`KN_STATUS_W-1:0] status_of;
    input [1:0] err;
    begin
      if (err[0]) status_of = `KN_ST_MEM_ERROR;
      else if (err[1]) status_of = `KN_ST_FORMAT_ERROR;
      else status_of = `KN_ST_OK;
    end
  endfunction

  // Properties
  always @* begin
    if (rst_n) begin
      // a step result: once, for an open step of this lane, after all its halves
      if (m_res_valid) begin
        assert (m_res_ctx[0] == 1'b0);
        assert (step_open_reg[res_entry]);
        assert (step_answered_reg[res_entry] == (step_two_reg[res_entry] ? 2'b11 : 2'b10));
        assert (m_res_status == status_of(step_err_reg[res_entry]));
      end

      // an LF result: once, after its line
      if (m_lf_valid) begin
        assert (m_lf_walk[0] == 1'b0);
        assert (lf_open_reg[lf_entry] && lf_answered_reg[lf_entry]);
      end

      // a partner result: once, for the other lane's walk, beside its pair's own
      if (m_cross_valid) begin
        assert (m_cross_walk[0] == 1'b1);
        assert (cross_open_reg[cross_entry] && cross_answered_reg[cross_entry]);
        assert (m_lf_valid && lf_pair_reg[lf_entry] && lf_partner_reg[lf_entry] == cross_entry);
        assert (m_cross_status == m_lf_status);
      end
      if (m_lf_valid && lf_pair_reg[lf_entry]) assert (m_cross_valid);

      // no result is lost: each leaves within the lane's latency
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (step_open_reg[entry] &&
            step_answered_reg[entry] == (step_two_reg[entry] ? 2'b11 : 2'b10))
          assert (step_age_reg[entry] < STEP_LATENCY);
        if (lf_open_reg[entry] && lf_answered_reg[entry]) assert (lf_age_reg[entry] < LF_LATENCY);
      end
    end
  end

  // LF rows against a plain count: C(c) plus the bucket count of c plus the
  // rows 0 to the offset that hold c, leaving out the PRIMARY row
  function [ROW_W-1:0] lf_reference;
    input [`KN_MEM_DATA_W-1:0] line;
    input [OFS_W-1:0] offset;
    input primary_here;
    input [OFS_W-1:0] primary;
    input [4*ROW_W-1:0] c;
    reg [1:0] symbol;
    reg [OFS_W:0] rows;
    integer r;
    begin
      symbol = line[`KN_BKT_SYM_LO+2*offset+:2];
      rows = 0;
      for (r = 0; r < `KN_BUCKET_ROWS; r = r + 1) begin
        if (r <= offset && line[`KN_BKT_SYM_LO+2*r+:2] == symbol && !(primary_here && r == primary))
          rows = rows + 1'b1;
      end
      lf_reference = c[symbol*ROW_W+:ROW_W] + line[symbol*ROW_W+:ROW_W] + rows;
    end
  endfunction

  generate
    if (CHECK_DATA) begin : g_data
      reg [ROW_W-1:0] lf_expect_reg     [0:ENTRIES-1];
      reg [ROW_W-1:0] partner_expect_reg[0:ENTRIES-1];
      reg [      1:0] lf_err_reg        [0:ENTRIES-1];

      always @(posedge clk) begin
        if (s_rsp_valid && rsp_walk) begin
          lf_err_reg[rsp_entry] <= rsp_err;
          lf_expect_reg[rsp_entry] <= (rsp_err != 2'b00) ? {ROW_W{1'b0}} :
              lf_reference(s_rsp_data, lf_offset_reg[rsp_entry], lf_primary_reg[rsp_entry],
                           primary_offset, c_count);
          partner_expect_reg[rsp_entry] <= (rsp_err != 2'b00) ? {ROW_W{1'b0}} :
              lf_reference(s_rsp_data, lf_partner_offset_reg[rsp_entry], lf_primary_reg[rsp_entry],
                           primary_offset, c_count);
        end
      end

      always @* begin
        if (rst_n && m_lf_valid) begin
          assert (m_lf_row == lf_expect_reg[lf_entry]);
          assert (m_lf_status == status_of(lf_err_reg[lf_entry]));
          if (m_cross_valid) assert (m_cross_row == partner_expect_reg[lf_entry]);
        end
      end
    end
  endgenerate

  // Key events
  always @* begin
    if (rst_n) begin
      cover_step_result: cover (m_res_valid && !step_two_reg[res_entry]);
      cover_two_bucket_result: cover (m_res_valid && step_two_reg[res_entry]);
      cover_error_result: cover (m_res_valid && m_res_status != `KN_ST_OK);
      cover_lf_result: cover (m_lf_valid && !lf_pair_reg[lf_entry]);
      cover_partner_result: cover (m_cross_valid);
      cover_step_and_lf: cover (m_res_valid && m_lf_valid);
      cover_halves_back_to_back: cover (s_rsp_valid && !rsp_walk && step_two_reg[rsp_entry] &&
                                        dut.take_valid_reg && !dut.take_slot_reg[SLOT_W-1] &&
                                        dut.take_slot_reg[SLOT_W-2:2] == rsp_entry);
    end
  end

endmodule

// Result writer error reports: failed writes, and reads and positions that
// ended on a DRAM or format error
`include "kn_defs.vh"

module kn_ret_report (
    input  wire                    clk,
    input  wire                    rst_n,
    // write responses
    input  wire                    ack_completion,
    input  wire                    ack_error,
    input  wire                    ack_first_error,
    input  wire [  `KN_RING_W-1:0] ack_ring,
    // placed summaries and counted positions
    input  wire                    place_valid,
    input  wire                    place_summary,
    input  wire [`KN_STATUS_W-1:0] place_status,
    input  wire [  `KN_RING_W-1:0] place_ring,
    input  wire                    pos_valid,
    input  wire [`KN_STATUS_W-1:0] pos_status,
    input  wire [  `KN_RING_W-1:0] pos_ring,
    input  wire [   `KN_RINGS-1:0] ring_clear,
    // to the error unit
    output wire                    m_rerr_valid,
    output wire [  `KN_RING_W-1:0] m_rerr_ring,
    output wire [`KN_STATUS_W-1:0] m_rerr_code,
    output wire                    m_err_valid,
    output wire [  `KN_RING_W-1:0] m_err_ring,
    output wire [`KN_STATUS_W-1:0] m_err_code,
    output wire                    busy
);

  localparam RINGS = `KN_RINGS;
  localparam RW = `KN_RING_W;
  localparam [RINGS-1:0] RING_ONE = {{(RINGS - 1) {1'b0}}, 1'b1};

  // Write failures: a completion record faults its ring, a result write
  // reports WRITE_ERROR once per batch
  reg err_valid_reg;
  reg [RW-1:0] err_ring_reg;
  reg [`KN_STATUS_W-1:0] err_code_reg;

  always @(posedge clk) begin
    if (!rst_n) err_valid_reg <= 1'b0;
    else err_valid_reg <= (ack_completion && ack_error) || ack_first_error;
  end

  always @(posedge clk) begin
    err_ring_reg <= ack_ring;
    err_code_reg <= ack_completion ? `KN_ST_RING_FAULT : `KN_ST_WRITE_ERROR;
  end

  assign m_err_valid = err_valid_reg;
  assign m_err_ring  = err_ring_reg;
  assign m_err_code  = err_code_reg;

  // Reads and positions that ended on a DRAM or format error. Both can come
  // in one cycle, so each ring holds one waiting report. A report that finds
  // one waiting is dropped: the error unit keeps only a ring's first code, and
  // the waiting report raises the ring's error interrupt after both errors.
  wire read_error = place_valid && place_summary &&
      ((place_status == `KN_ST_MEM_ERROR) || (place_status == `KN_ST_FORMAT_ERROR));
  wire position_error = pos_valid &&
      ((pos_status == `KN_ST_MEM_ERROR) || (pos_status == `KN_ST_FORMAT_ERROR));
  wire [RINGS-1:0] read_error_hot = read_error ? (RING_ONE << place_ring) : {RINGS{1'b0}};
  wire [RINGS-1:0] position_error_hot = position_error ? (RING_ONE << pos_ring) : {RINGS{1'b0}};

  reg [RINGS-1:0] report_waiting_reg;
  reg [`KN_STATUS_W-1:0] report_code_reg[0:RINGS-1];
  wire [RINGS-1:0] report_grant;
  wire [RW-1:0] report_ring;

  kn_rr_arb #(
      .N(RINGS)
  ) report_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (report_waiting_reg),
      .grant      (report_grant),
      .grant_index(report_ring),
      .advance    (|report_waiting_reg)
  );

  integer ring;
  always @(posedge clk) begin
    if (!rst_n) begin
      report_waiting_reg <= {RINGS{1'b0}};
      for (ring = 0; ring < RINGS; ring = ring + 1) report_code_reg[ring] <= `KN_ST_OK;
    end else begin
      for (ring = 0; ring < RINGS; ring = ring + 1) begin
        if (ring_clear[ring]) begin
          report_waiting_reg[ring] <= 1'b0;
        end else if (!report_waiting_reg[ring] || report_grant[ring]) begin
          report_waiting_reg[ring] <= read_error_hot[ring] || position_error_hot[ring];
          report_code_reg[ring] <= read_error_hot[ring] ? place_status : pos_status;
        end
      end
    end
  end

  reg rerr_valid_reg;
  reg [RW-1:0] rerr_ring_reg;
  reg [`KN_STATUS_W-1:0] rerr_code_reg;

  always @(posedge clk) begin
    if (!rst_n) rerr_valid_reg <= 1'b0;
    else rerr_valid_reg <= |report_waiting_reg;
  end

  always @(posedge clk) begin
    rerr_ring_reg <= report_ring;
    rerr_code_reg <= report_code_reg[report_ring];
  end

  assign m_rerr_valid = rerr_valid_reg;
  assign m_rerr_ring  = rerr_ring_reg;
  assign m_rerr_code  = rerr_code_reg;

  // Busy, one cycle late
  wire busy_next = (|report_waiting_reg) || rerr_valid_reg;
  reg  busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else busy_reg <= busy_next;
  end

  assign busy = busy_reg;

endmodule

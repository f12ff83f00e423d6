// Result writer output: summary, record, position and completion queues onto one write port
`include "kn_defs.vh"

module kn_ret_out #(
    parameter EPOCH_W   = 7,
    parameter SUM_DEPTH = 8,
    parameter REC_DEPTH = 8,
    parameter POS_DEPTH = 8,
    parameter CPL_DEPTH = 4
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           hold,
    // summaries: a 16-byte entry in the lower or upper half of a beat
    input  wire                           sum_valid,
    input  wire [    `KN_HOST_ADDR_W-1:0] sum_addr,
    input  wire                           sum_upper,
    input  wire [      `KN_SUMMARY_W-1:0] sum_entry,
    input  wire [            EPOCH_W-1:0] sum_epoch,
    output wire [$clog2(SUM_DEPTH+1)-1:0] sum_count,
    // records: a full beat
    input  wire                           rec_valid,
    input  wire [    `KN_HOST_ADDR_W-1:0] rec_addr,
    input  wire [       `KN_RECORD_W-1:0] rec_data,
    input  wire [            EPOCH_W-1:0] rec_epoch,
    output wire [$clog2(REC_DEPTH+1)-1:0] rec_count,
    // position records: a full beat
    input  wire                           pos_valid,
    input  wire [    `KN_HOST_ADDR_W-1:0] pos_addr,
    input  wire [       `KN_RECORD_W-1:0] pos_data,
    input  wire [            EPOCH_W-1:0] pos_epoch,
    output wire [$clog2(POS_DEPTH+1)-1:0] pos_count,
    // completion records: bytes 0x00 to 0x13, the rest zero
    input  wire                           cpl_valid,
    input  wire [    `KN_HOST_ADDR_W-1:0] cpl_addr,
    input  wire [                  159:0] cpl_data,
    input  wire [            EPOCH_W-1:0] cpl_epoch,
    output wire [$clog2(CPL_DEPTH+1)-1:0] cpl_count,
    // host writes
    output wire                           m_wr_valid,
    input  wire                           m_wr_ready,
    output wire [    `KN_HOST_ADDR_W-1:0] m_wr_addr,
    output wire [    `KN_HOST_DATA_W-1:0] m_wr_data,
    output wire [    `KN_HOST_STRB_W-1:0] m_wr_strb,
    output wire [            EPOCH_W-1:0] m_wr_epoch,
    output wire                           busy
);

  localparam SUM_W = `KN_HOST_ADDR_W + 1 + `KN_SUMMARY_W + EPOCH_W;
  localparam REC_W = `KN_HOST_ADDR_W + `KN_RECORD_W + EPOCH_W;
  localparam CPL_W = `KN_HOST_ADDR_W + 160 + EPOCH_W;
  localparam BEAT_W = `KN_HOST_ADDR_W + `KN_HOST_DATA_W + `KN_HOST_STRB_W + EPOCH_W;

  // Queues; the producers reserve space, so a push is never refused
  wire             sum_out_valid;
  wire             sum_out_ready;
  wire [SUM_W-1:0] sum_out;
  wire             rec_out_valid;
  wire             rec_out_ready;
  wire [REC_W-1:0] rec_out;
  wire             pos_out_valid;
  wire             pos_out_ready;
  wire [REC_W-1:0] pos_out;
  wire             cpl_out_valid;
  wire             cpl_out_ready;
  wire [CPL_W-1:0] cpl_out;

  // Pushes are gated by the space counts below, so the ready outputs are spare
  wire             sum_queue_ready;
  wire             rec_queue_ready;
  wire             pos_queue_ready;
  wire             cpl_queue_ready;

  kn_fifo #(
      .WIDTH(SUM_W),
      .DEPTH(SUM_DEPTH)
  ) sum_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(sum_valid),
      .s_ready(sum_queue_ready),
      .s_data ({sum_epoch, sum_upper, sum_entry, sum_addr}),
      .m_valid(sum_out_valid),
      .m_ready(sum_out_ready),
      .m_data (sum_out),
      .count  (sum_count)
  );

  kn_fifo #(
      .WIDTH(REC_W),
      .DEPTH(REC_DEPTH)
  ) rec_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rec_valid),
      .s_ready(rec_queue_ready),
      .s_data ({rec_epoch, rec_data, rec_addr}),
      .m_valid(rec_out_valid),
      .m_ready(rec_out_ready),
      .m_data (rec_out),
      .count  (rec_count)
  );

  kn_fifo #(
      .WIDTH(REC_W),
      .DEPTH(POS_DEPTH)
  ) pos_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(pos_valid),
      .s_ready(pos_queue_ready),
      .s_data ({pos_epoch, pos_data, pos_addr}),
      .m_valid(pos_out_valid),
      .m_ready(pos_out_ready),
      .m_data (pos_out),
      .count  (pos_count)
  );

  kn_fifo #(
      .WIDTH(CPL_W),
      .DEPTH(CPL_DEPTH)
  ) cpl_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(cpl_valid),
      .s_ready(cpl_queue_ready),
      .s_data ({cpl_epoch, cpl_data, cpl_addr}),
      .m_valid(cpl_out_valid),
      .m_ready(cpl_out_ready),
      .m_data (cpl_out),
      .count  (cpl_count)
  );

  // Beat formats
  wire [`KN_HOST_ADDR_W-1:0] sum_beat_addr = sum_out[`KN_HOST_ADDR_W-1:0];
  wire [`KN_SUMMARY_W-1:0] sum_beat_entry = sum_out[`KN_HOST_ADDR_W+:`KN_SUMMARY_W];
  wire sum_beat_upper = sum_out[`KN_HOST_ADDR_W+`KN_SUMMARY_W];
  wire [EPOCH_W-1:0] sum_beat_epoch = sum_out[SUM_W-1-:EPOCH_W];
  wire [`KN_HOST_DATA_W-1:0] sum_beat_data = sum_beat_upper ?
      {sum_beat_entry, {`KN_SUMMARY_W{1'b0}}} : {{`KN_SUMMARY_W{1'b0}}, sum_beat_entry};
  wire [`KN_HOST_STRB_W-1:0] sum_beat_strb = sum_beat_upper ? 32'hffff_0000 : 32'h0000_ffff;
  wire [BEAT_W-1:0] sum_beat = {sum_beat_epoch, sum_beat_strb, sum_beat_data, sum_beat_addr};

  wire [BEAT_W-1:0] rec_beat = {
    rec_out[REC_W-1-:EPOCH_W],
    32'hffff_ffff,
    rec_out[`KN_HOST_ADDR_W+:`KN_RECORD_W],
    rec_out[`KN_HOST_ADDR_W-1:0]
  };

  wire [BEAT_W-1:0] pos_beat = {
    pos_out[REC_W-1-:EPOCH_W],
    32'hffff_ffff,
    pos_out[`KN_HOST_ADDR_W+:`KN_RECORD_W],
    pos_out[`KN_HOST_ADDR_W-1:0]
  };

  wire [BEAT_W-1:0] cpl_beat = {
    cpl_out[CPL_W-1-:EPOCH_W],
    32'hffff_ffff,
    96'd0,
    cpl_out[`KN_HOST_ADDR_W+:160],
    cpl_out[`KN_HOST_ADDR_W-1:0]
  };

  // Round-robin onto the output skid buffer. Nothing new is sent while
  // hold is asserted, so that the write responses pause and the epoch table
  // can count a dropped position.
  wire skid_ready;
  wire [3:0] request = {cpl_out_valid, pos_out_valid, rec_out_valid, sum_out_valid} &
      {4{skid_ready && !hold}};
  wire [3:0] grant;
  wire [1:0] grant_index;

  kn_rr_arb #(
      .N(4)
  ) source_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (request),
      .grant      (grant),
      .grant_index(grant_index),
      .advance    (|request)
  );

  assign sum_out_ready = grant[0];
  assign rec_out_ready = grant[1];
  assign pos_out_ready = grant[2];
  assign cpl_out_ready = grant[3];

  wire [BEAT_W-1:0] chosen_beat = grant[3] ? cpl_beat : grant[2] ? pos_beat :
      grant[1] ? rec_beat : sum_beat;
  wire skid_valid;
  wire [BEAT_W-1:0] skid_beat;

  kn_skid #(
      .WIDTH(BEAT_W)
  ) output_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(|request),
      .s_ready(skid_ready),
      .s_data (chosen_beat),
      .m_valid(skid_valid),
      .m_ready(m_wr_ready),
      .m_data (skid_beat)
  );

  assign m_wr_valid = skid_valid;
  assign m_wr_addr  = skid_beat[`KN_HOST_ADDR_W-1:0];
  assign m_wr_data  = skid_beat[`KN_HOST_ADDR_W+:`KN_HOST_DATA_W];
  assign m_wr_strb  = skid_beat[`KN_HOST_ADDR_W+`KN_HOST_DATA_W+:`KN_HOST_STRB_W];
  assign m_wr_epoch = skid_beat[BEAT_W-1-:EPOCH_W];
  // Busy, one cycle late
  wire busy_next = sum_out_valid || rec_out_valid || pos_out_valid || cpl_out_valid || skid_valid;
  reg  busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else busy_reg <= busy_next;
  end

  assign busy = busy_reg;

  wire unused_index = |{grant_index, sum_queue_ready, rec_queue_ready, pos_queue_ready,
      cpl_queue_ready};

endmodule

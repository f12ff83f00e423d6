// Checker bound to kn_rdec: host read shape, start stream and summary rules
`include "kn_defs.vh"

module kn_rdec_chk #(
    parameter CLUSTERS = 4
) (
    input                          clk,
    input                          rst_n,
    input                          desc_ready,
    input                          ep_valid,
    input                          ep_ready,
    input [       `KN_EPOCH_W-1:0] ep_epoch,
    input [    `KN_READ_CNT_W-1:0] ep_count,
    input [      `KN_STATUS_W-1:0] ep_status,
    input                          rd_valid,
    input                          rd_ready,
    input [   `KN_HOST_ADDR_W-1:0] rd_addr,
    input [                   4:0] rd_beats,
    input                          rdata_ready,
    input [          CLUSTERS-1:0] start_valid,
    input [          CLUSTERS-1:0] start_ready,
    input [         `KN_JOB_W-1:0] start_job,
    input [       `KN_EPOCH_W-1:0] start_epoch,
    input [    `KN_READ_IDX_W-1:0] start_read,
    input [         `KN_LEN_W-1:0] start_len,
    input [  `KN_RESEED_LEN_W-1:0] start_reseed_len,
    input [`KN_RESEED_WIDTH_W-1:0] start_reseed_width,
    input [    `KN_WORD_IDX_W-1:0] start_word,
    input                          start_last,
    input [        `KN_WORD_W-1:0] start_bases,
    input [    `KN_WORD_BASES-1:0] start_nmask,
    input                          sum_valid,
    input                          sum_ready,
    input [       `KN_EPOCH_W-1:0] sum_epoch,
    input [    `KN_READ_IDX_W-1:0] sum_read,
    input [      `KN_STATUS_W-1:0] sum_status,
    input                          err_valid,
    input [      `KN_STATUS_W-1:0] err_code,
    input [                   5:0] length_credit,
    input [                   5:0] length_stored
);

  localparam HEADER_W = `KN_JOB_W + `KN_EPOCH_W + `KN_READ_IDX_W + `KN_LEN_W + `KN_RESEED_LEN_W +
      `KN_RESEED_WIDTH_W;
  localparam START_W = HEADER_W + `KN_WORD_IDX_W + 1 + `KN_WORD_W + `KN_WORD_BASES;

  wire start_any = |start_valid;
  wire start_take = |(start_valid & start_ready);
  wire [HEADER_W-1:0] start_header = {
    start_job, start_epoch, start_read, start_len, start_reseed_len, start_reseed_width
  };
  wire [START_W-1:0] start_payload = {
    start_header, start_word, start_last, start_bases, start_nmask
  };

  // Handshakes
  kn_hs_chk #(
      .WIDTH(`KN_EPOCH_W + `KN_READ_CNT_W + `KN_STATUS_W)
  ) ep_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ep_valid),
      .ready(ep_ready),
      .data ({ep_epoch, ep_count, ep_status})
  );

  kn_hs_chk #(
      .WIDTH(`KN_HOST_ADDR_W + 5)
  ) rd_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rd_valid),
      .ready(rd_ready),
      .data ({rd_addr, rd_beats})
  );

  kn_hs_chk #(
      .WIDTH(CLUSTERS + START_W)
  ) start_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(start_any),
      .ready(start_take),
      .data ({start_valid, start_payload})
  );

  kn_hs_chk #(
      .WIDTH(`KN_EPOCH_W + `KN_READ_IDX_W + `KN_STATUS_W)
  ) sum_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sum_valid),
      .ready(sum_ready),
      .data ({sum_epoch, sum_read, sum_status})
  );

  // Host reads: aligned, 1 to 16 beats, inside one 4 KB page
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> rd_addr[4:0] == 5'd0 && rd_beats >= 5'd1 && rd_beats <= 5'd16 &&
      ({1'b0, rd_addr[11:0]} + {3'd0, rd_beats, 5'd0}) <= 13'd4096)
  else $error("kn_rdec_chk: read of %0d beats at %h crosses 4 KB", rd_beats, rd_addr);

  // Start stream: one cluster at a time, legal length, words in order
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(start_valid))
  else $error("kn_rdec_chk: start offered to two clusters");

  assert property (@(posedge clk) disable iff (!rst_n)
      start_any |-> start_len >= 9'd1 && start_len <= 9'd320)
  else $error("kn_rdec_chk: start of length %0d", start_len);

  assert property (@(posedge clk) disable iff (!rst_n)
      start_any |-> start_last == (start_word == 4'((start_len - 9'd1) >> 5)))
  else $error("kn_rdec_chk: last flag on word %0d of a %0d-base read", start_word, start_len);

  assert property (@(posedge clk) disable iff (!rst_n)
      start_take && !start_last |=> start_any ##0 start_word == $past(
      start_word
  ) + 4'd1)
  else $error("kn_rdec_chk: start words not consecutive");

  assert property (@(posedge clk) disable iff (!rst_n)
      start_take && start_last |=> !start_any || start_word == 4'd0)
  else $error("kn_rdec_chk: read does not start at word 0");

  assert property (@(posedge clk) disable iff (!rst_n)
      start_take && !start_last |=> start_header == $past(
      start_header
  ))
  else $error("kn_rdec_chk: read header changed between words");

  // Re-seed fields passed the descriptor checks: off, or both in range
  assert property (@(posedge clk) disable iff (!rst_n)
      start_any |-> start_reseed_len <= 9'd320 &&
      ((start_reseed_len == 9'd0) == (start_reseed_width == 16'd0)) &&
      (start_job != `KN_JOB_COUNT || start_reseed_len == 9'd0))
  else
    $error(
        "kn_rdec_chk: start with re-seed length %0d and width %0d",
        start_reseed_len,
        start_reseed_width
    );

  // Bases past the length are zero and never N
  logic [9:0] word_room;
  assign word_room = {1'b0, start_len} - {1'b0, start_word, 5'd0};
  always @(posedge clk) begin
    if (rst_n && start_any) begin
      for (int base = 0; base < `KN_WORD_BASES; base++) begin
        if (base >= word_room)
          assert (start_nmask[base] == 1'b0 && start_bases[2*base+:2] == 2'd0)
          else $error("kn_rdec_chk: base %0d past the length is not zero", base);
        else
          assert (!start_nmask[base] || start_bases[2*base+:2] == 2'd0)
          else $error("kn_rdec_chk: N base %0d has a nonzero code", base);
      end
    end
  end

  // Summaries carry the statuses of reads without a context
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_valid |-> sum_status inside {`KN_ST_N_IN_PATTERN, `KN_ST_LENGTH_ERROR,
                                       `KN_ST_HOST_ERROR, `KN_ST_ABORTED})
  else $error("kn_rdec_chk: summary status %h", sum_status);

  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid |-> err_code inside {`KN_ST_LENGTH_ERROR, `KN_ST_HOST_ERROR, `KN_ST_DESC_FAULT,
                                     `KN_ST_RING_FAULT})
  else $error("kn_rdec_chk: error event code %h", err_code);

  // A faulty batch has no reads
  assert property (@(posedge clk) disable iff (!rst_n)
      ep_valid && ep_status != `KN_ST_OK |-> ep_count == 0)
  else $error("kn_rdec_chk: faulty epoch set up with reads");

  assert property (@(posedge clk) disable iff (!rst_n)
      ep_valid && ep_status == `KN_ST_OK |-> ep_count >= 1 && ep_count <= `KN_MAX_READS)
  else $error("kn_rdec_chk: epoch with %0d reads", ep_count);

  // Length buffer: reserved beats plus stored beats never exceed its size
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, length_credit} + {1'b0, length_stored} <= 7'd32)
  else $error("kn_rdec_chk: length buffer overcommitted");

  // Nothing is offered or taken in reset, from the second reset cycle on
  bit clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  assert property (@(posedge clk) clocked && !rst_n && $past(
      !rst_n
  ) |-> !desc_ready && !ep_valid && !rd_valid && !rdata_ready && !start_any && !sum_valid &&
      !err_valid)
  else $error("kn_rdec_chk: valid or ready high in reset");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {desc_ready, ep_valid, rd_valid, rdata_ready, start_valid, sum_valid, err_valid}
  ))
  else $error("kn_rdec_chk: control output unknown");

  cover property (@(posedge clk) disable iff (!rst_n) start_any && !start_take);
  cover property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_beats == 5'd16);
  cover property (@(posedge clk) disable iff (!rst_n) sum_valid && sum_status == `KN_ST_LENGTH_ERROR);
  cover property (@(posedge clk) disable iff (!rst_n) start_any && start_reseed_len != 9'd0);

endmodule

bind kn_rdec kn_rdec_chk #(
    .CLUSTERS(CLUSTERS)
) rdec_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .desc_ready        (s_desc_ready),
    .ep_valid          (m_ep_valid),
    .ep_ready          (m_ep_ready),
    .ep_epoch          (m_ep_epoch),
    .ep_count          (m_ep_count),
    .ep_status         (m_ep_status),
    .rd_valid          (m_rd_valid),
    .rd_ready          (m_rd_ready),
    .rd_addr           (m_rd_addr),
    .rd_beats          (m_rd_beats),
    .rdata_ready       (s_rdata_ready),
    .start_valid       (m_start_valid),
    .start_ready       (m_start_ready),
    .start_job         (m_start_job),
    .start_epoch       (m_start_epoch),
    .start_read        (m_start_read),
    .start_len         (m_start_len),
    .start_reseed_len  (m_start_reseed_len),
    .start_reseed_width(m_start_reseed_width),
    .start_word        (m_start_word),
    .start_last        (m_start_last),
    .start_bases       (m_start_bases),
    .start_nmask       (m_start_nmask),
    .sum_valid         (m_sum_valid),
    .sum_ready         (m_sum_ready),
    .sum_epoch         (m_sum_epoch),
    .sum_read          (m_sum_read),
    .sum_status        (m_sum_status),
    .err_valid         (m_err_valid),
    .err_code          (m_err_code),
    .length_credit     (fetch.len_credit_reg),
    .length_stored     (fetch.length_count)
);

// Checker bound to every kn_kmer
module kn_kmer_chk #(
    parameter CONTEXTS = 512,
    parameter CREDITS  = 32
) (
    input                          clk,
    input                          rst_n,
    input                          s_req_valid,
    input                          s_req_ready,
    input                          m_mem_valid,
    input                          m_mem_ready,
    input [                  46:0] m_mem_data,
    input                          s_fill_valid,
    input                          s_fill_ready,
    input [                  12:0] s_fill_tag,
    input                          m_ret_valid,
    input                          m_ret_ready,
    input [$clog2(CONTEXTS)+127:0] m_ret_data
);

  kn_hs_chk #(
      .WIDTH(47)
  ) memory_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_mem_valid),
      .ready(m_mem_ready),
      .data (m_mem_data)
  );

  kn_hs_chk #(
      .WIDTH($clog2(CONTEXTS) + 128)
  ) return_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_ret_valid),
      .ready(m_ret_ready),
      .data (m_ret_data)
  );

  logic reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) && reset_seen |-> !s_req_ready && !s_fill_ready && !m_mem_valid && !m_ret_valid)
  else $error("kn_kmer_chk: valid or ready high in reset");

  // Returns never wait
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && s_fill_valid |-> s_fill_ready)
  else $error("kn_kmer_chk: line return stalled");

  assert property (@(posedge clk) disable iff (!rst_n) s_fill_valid |-> s_fill_tag[12:11] == 2'd2)
  else $error("kn_kmer_chk: line return with a tag kind other than KMER");

  // Credits bound the lookups in flight
  int inflight;

  always @(posedge clk) begin
    if (!rst_n) begin
      inflight <= 0;
    end else begin
      inflight <= inflight + int'(s_req_valid && s_req_ready) - int'(m_ret_valid && m_ret_ready);
      assert (inflight <= CREDITS)
      else $error("kn_kmer_chk: %0d lookups in flight, %0d credits", inflight, CREDITS);
    end
  end

endmodule

bind kn_kmer kn_kmer_chk #(
    .CONTEXTS(CONTEXTS),
    .CREDITS (CREDITS)
) kmer_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_req_valid (s_req_valid),
    .s_req_ready (s_req_ready),
    .m_mem_valid (m_mem_valid),
    .m_mem_ready (m_mem_ready),
    .m_mem_data  ({m_mem_line, m_mem_tag}),
    .s_fill_valid(s_fill_valid),
    .s_fill_ready(s_fill_ready),
    .s_fill_tag  (s_fill_tag),
    .m_ret_valid (m_ret_valid),
    .m_ret_ready (m_ret_ready),
    .m_ret_data  ({m_ret_ctx, m_ret_status, m_ret_ivl})
);

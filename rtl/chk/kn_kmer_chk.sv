// Checker bound to every kn_kmer
`include "kn_defs.vh"

module kn_kmer_chk #(
    parameter CONTEXTS = 512,
    parameter CREDITS  = 32
) (
    input                                  clk,
    input                                  rst_n,
    input                                  s_req_valid,
    input                                  s_req_ready,
    input [          $clog2(CONTEXTS)-1:0] s_req_ctx,
    input [                 `KN_PORTS-1:0] m_mem_valid,
    input [                 `KN_PORTS-1:0] m_mem_ready,
    input [      `KN_PORTS*`KN_LINE_W-1:0] m_mem_line,
    input [      `KN_PORTS*`KN_MTAG_W-1:0] m_mem_tag,
    input                                  s_fill_valid,
    input                                  s_fill_ready,
    input [                `KN_MTAG_W-1:0] s_fill_tag,
    input                                  m_ret_valid,
    input                                  m_ret_ready,
    input [          $clog2(CONTEXTS)-1:0] m_ret_ctx,
    input [        $clog2(CONTEXTS)+127:0] m_ret_data,
    input                                  push_valid,
    input [          $clog2(CONTEXTS)-1:0] push_id,
    input [                 `KN_PORTS-1:0] head_take,
    input [`KN_PORTS*$clog2(CONTEXTS)-1:0] head_id,
    input                                  busy
);

  localparam CTX_W = $clog2(CONTEXTS);
  localparam PORTS = `KN_PORTS;
  localparam LINE_W = `KN_LINE_W;
  localparam TAG_W = `KN_MTAG_W;
  localparam PORT_CREDITS = CREDITS / PORTS;

  // Per-port streams
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    wire [LINE_W-1:0] line = m_mem_line[port*LINE_W+:LINE_W];
    wire [ TAG_W-1:0] tag = m_mem_tag[port*TAG_W+:TAG_W];

    kn_hs_chk #(
        .WIDTH(LINE_W + TAG_W)
    ) memory_handshake (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(m_mem_valid[port]),
        .ready(m_mem_ready[port]),
        .data ({line, tag})
    );

    assert property (@(posedge clk) disable iff (!rst_n) m_mem_valid[port] |->
    `KN_PORT_FOLD(line)
    == port)
    else $error("kn_kmer_chk: line %h on the stream of port %0d", line, port);

    assert property (@(posedge clk) disable iff (!rst_n) m_mem_valid[port] |->
        tag[`KN_MTAG_KIND] == `KN_MTAG_KMER)
    else $error("kn_kmer_chk: line read on port %0d with a tag kind other than KMER", port);
  end

  kn_hs_chk #(
      .WIDTH(CTX_W + 128)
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

  // Returns never wait, and the request ready needs no port
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && s_fill_valid |-> s_fill_ready)
  else $error("kn_kmer_chk: line return stalled");

  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> s_req_ready)
  else $error("kn_kmer_chk: request refused");

  assert property (@(posedge clk) disable iff (!rst_n) s_fill_valid |->
      s_fill_tag[`KN_MTAG_KIND] == `KN_MTAG_KMER)
  else $error("kn_kmer_chk: line return with a tag kind other than KMER");

  // Each lookup from its request to its interval: asked, read, filled.
  // A context asks once at a time, its one read leaves once on one port, its
  // line comes back once and its interval goes back once.
  typedef enum logic [1:0] {
    IDLE,
    ASKED,
    READ,
    FILLED
  } lookup_t;

  lookup_t state[CONTEXTS];
  int unsigned port_of[CONTEXTS];
  bit stored[CONTEXTS];
  int unsigned open_count;
  int unsigned in_flight[PORTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (state[ctx]) begin
        state[ctx]  <= IDLE;
        stored[ctx] <= 1'b0;
      end
      foreach (in_flight[port]) in_flight[port] <= 0;
      open_count <= 0;
    end else begin
      automatic int unsigned opened = 0;
      automatic int unsigned closed = 0;
      automatic int unsigned flight[PORTS] = in_flight;

      if (s_req_valid && s_req_ready) begin
        assert (state[s_req_ctx] == IDLE)
        else $error("kn_kmer_chk: context %0d asks a second 12-mer lookup", s_req_ctx);
        state[s_req_ctx] <= ASKED;
        opened++;
      end

      if (push_valid) begin
        assert (!stored[push_id])
        else $error("kn_kmer_chk: context %0d pushed while held in the store", push_id);
        stored[push_id] <= 1'b1;
      end
      for (int port = 0; port < PORTS; port++) begin
        if (head_take[port]) stored[head_id[port*CTX_W+:CTX_W]] <= 1'b0;
      end

      for (int port = 0; port < PORTS; port++) begin
        if (m_mem_valid[port] && m_mem_ready[port]) begin
          automatic int unsigned ctx = 32'(m_mem_tag[port*TAG_W+2+:CTX_W]);
          assert (state[ctx] == ASKED)
          else $error("kn_kmer_chk: line read for context %0d, which has no lookup waiting", ctx);
          state[ctx]   <= READ;
          port_of[ctx] <= unsigned'(port);
          flight[port]++;
        end
      end

      if (s_fill_valid && s_fill_ready) begin
        automatic int unsigned ctx = 32'(s_fill_tag[2+:CTX_W]);
        assert (state[ctx] == READ)
        else $error("kn_kmer_chk: line return for context %0d, which has no read out", ctx);
        state[ctx] <= FILLED;
      end

      if (m_ret_valid && m_ret_ready) begin
        assert (state[m_ret_ctx] == FILLED)
        else $error("kn_kmer_chk: interval for context %0d, which has no line back", m_ret_ctx);
        state[m_ret_ctx] <= IDLE;
        flight[port_of[m_ret_ctx]]--;
        closed++;
      end

      foreach (flight[port]) begin
        assert (flight[port] <= PORT_CREDITS)
        else
          $error(
              "kn_kmer_chk: %0d lookups in flight on port %0d, %0d credits",
              flight[port],
              port,
              PORT_CREDITS
          );
      end
      in_flight  <= flight;
      open_count <= open_count + opened - closed;
    end
  end

  // Busy follows the unit one cycle late
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !busy |-> $past(
      open_count
  ) == 0)
  else $error("kn_kmer_chk: not busy with lookups open");

endmodule

bind kn_kmer kn_kmer_chk #(
    .CONTEXTS(CONTEXTS),
    .CREDITS (CREDITS)
) kmer_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_req_valid (s_req_valid),
    .s_req_ready (s_req_ready),
    .s_req_ctx   (s_req_ctx),
    .m_mem_valid (m_mem_valid),
    .m_mem_ready (m_mem_ready),
    .m_mem_line  (m_mem_line),
    .m_mem_tag   (m_mem_tag),
    .s_fill_valid(s_fill_valid),
    .s_fill_ready(s_fill_ready),
    .s_fill_tag  (s_fill_tag),
    .m_ret_valid (m_ret_valid),
    .m_ret_ready (m_ret_ready),
    .m_ret_ctx   (m_ret_ctx),
    .m_ret_data  ({m_ret_ctx, m_ret_status, m_ret_ivl}),
    .push_valid  (c_valid_reg),
    .push_id     (c_ctx_reg),
    .head_take   (head_take),
    .head_id     (head_ctx),
    .busy        (busy)
);

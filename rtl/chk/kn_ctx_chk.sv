// Checker bound to every kn_ctx
`include "kn_defs.vh"

module kn_ctx_chk #(
    parameter CONTEXTS     = 512,
    parameter RESEED_DEPTH = 4,
    parameter CTX_W        = $clog2(CONTEXTS),
    parameter STORE_W      = $clog2(RESEED_DEPTH + 1),
    parameter ENTRY_W      = 25
) (
    input                     clk,
    input                     rst_n,
    input                     s_start_valid,
    input                     s_start_ready,
    input [             63:0] s_start_bases,
    input                     s_start_last,
    input [          CTX_W:0] free_count,
    input                     m_kmer_valid,
    input                     m_kmer_ready,
    input [        CTX_W-1:0] m_kmer_ctx,
    input [             23:0] m_kmer_value,
    input                     s_kret_valid,
    input                     s_kret_ready,
    input [        CTX_W-1:0] s_kret_ctx,
    input                     m_step_valid,
    input                     m_step_ready,
    input [CTX_W+1+2+120-1:0] m_step_data,
    input [        CTX_W-1:0] m_step_ctx,
    input [              1:0] s_res_valid,
    input [      2*CTX_W-1:0] s_res_ctx,
    input                     m_sum_valid,
    input                     m_sum_ready,
    input [            154:0] m_sum_data,
    input                     m_rec_valid,
    input                     m_rec_ready,
    input [            262:0] m_rec_data,
    // pipeline
    input                     allocate,
    input [        CTX_W-1:0] allocate_ctx,
    input                     release_ctx,
    input [        CTX_W-1:0] released_ctx,
    input                     start_push,
    input [        CTX_W-1:0] start_push_ctx,
    input                     kret_push,
    input [              1:0] retry_push,
    input                     retire,
    input [        CTX_W-1:0] retire_ctx,
    input                     list_read,
    input                     list_read_parity,
    input                     list_write,
    input                     list_write_parity,
    input                     event_valid,
    input                     event_parity,
    input                     parity,
    // state writes, for the pending store
    input                     state_write,
    input [        CTX_W-1:0] state_ctx,
    input [              2:0] state_phase,
    input [              7:0] state_status,
    input [              8:0] state_anchor,
    input                     state_reseed,
    input [             16:0] state_minimum_size,
    input [      STORE_W-1:0] state_pending_count,
    input [      ENTRY_W-1:0] state_pending_head,
    input                     state_list_empty,
    input [              7:0] released_status
);

  // Handshakes, the start stream included
  kn_hs_chk #(
      .WIDTH(65)
  ) start_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_start_valid),
      .ready(s_start_ready),
      .data ({s_start_last, s_start_bases})
  );

  kn_hs_chk #(
      .WIDTH(CTX_W + 24)
  ) kmer_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_kmer_valid),
      .ready(m_kmer_ready),
      .data ({m_kmer_ctx, m_kmer_value})
  );

  kn_hs_chk #(
      .WIDTH(CTX_W + 1 + 2 + 120)
  ) step_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_step_valid),
      .ready(m_step_ready),
      .data (m_step_data)
  );

  kn_hs_chk #(
      .WIDTH(155)
  ) summary_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_sum_valid),
      .ready(m_sum_ready),
      .data (m_sum_data)
  );

  kn_hs_chk #(
      .WIDTH(263)
  ) record_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_rec_valid),
      .ready(m_rec_ready),
      .data (m_rec_data)
  );

  // Outputs are quiet in reset, from the first reset edge on
  logic reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) && reset_seen |-> !s_start_ready && !s_kret_ready && !m_kmer_valid && !m_step_valid &&
      !m_sum_valid && !m_rec_valid)
  else $error("kn_ctx_chk: valid or ready high in reset");

  assert property (@(posedge clk) disable iff (!rst_n) int'(free_count) <= CONTEXTS)
  else $error("kn_ctx_chk: free count %0d above %0d", free_count, CONTEXTS);

  // Each lane carries its own parity
  assert property (@(posedge clk) disable iff (!rst_n) s_res_valid[0] |-> s_res_ctx[0] == 1'b0)
  else $error("kn_ctx_chk: odd context on lane 0");

  assert property (@(posedge clk) disable iff (!rst_n) s_res_valid[1] |-> s_res_ctx[CTX_W] == 1'b1)
  else $error("kn_ctx_chk: even context on lane 1");

  // Events follow the slot parity, and list banks never see two accesses
  assert property (@(posedge clk) disable iff (!rst_n) event_valid |-> event_parity == parity)
  else $error("kn_ctx_chk: event parity differs from the slot");

  assert property (@(posedge clk) disable iff (!rst_n)
                   list_read && list_write |-> list_read_parity != list_write_parity)
  else $error("kn_ctx_chk: list bank read and written in one cycle");

  // One request outstanding per context
  logic [CONTEXTS-1:0] outstanding;
  logic [CONTEXTS-1:0] pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (s_res_valid[lane]) begin
          assert (outstanding[s_res_ctx[lane*CTX_W+:CTX_W]])
          else
            $error(
                "kn_ctx_chk: step result for context %0d with no request",
                s_res_ctx[lane*CTX_W+:CTX_W]
            );
          outstanding[s_res_ctx[lane*CTX_W+:CTX_W]] <= 1'b0;
        end
      end
      if (s_kret_valid && s_kret_ready) begin
        assert (outstanding[s_kret_ctx])
        else $error("kn_ctx_chk: 12-mer return for context %0d with no request", s_kret_ctx);
        outstanding[s_kret_ctx] <= 1'b0;
      end
      if (m_kmer_valid && m_kmer_ready) begin
        assert (!outstanding[m_kmer_ctx])
        else $error("kn_ctx_chk: second request from context %0d", m_kmer_ctx);
        outstanding[m_kmer_ctx] <= 1'b1;
      end
      if (m_step_valid && m_step_ready) begin
        assert (!outstanding[m_step_ctx] && !(m_kmer_valid && m_kmer_ready && m_kmer_ctx == m_step_ctx))
        else $error("kn_ctx_chk: second request from context %0d", m_step_ctx);
        outstanding[m_step_ctx] <= 1'b1;
      end
    end
  end

  // Responses only for contexts in use, and no context freed with a request out
  logic [CONTEXTS-1:0] in_use;

  always @(posedge clk) begin
    logic [CONTEXTS-1:0] next;
    if (!rst_n) begin
      in_use <= '0;
    end else begin
      next = in_use;
      for (int lane = 0; lane < 2; lane++) begin
        if (s_res_valid[lane]) begin
          assert (in_use[s_res_ctx[lane*CTX_W+:CTX_W]])
          else $error("kn_ctx_chk: step result for free context %0d", s_res_ctx[lane*CTX_W+:CTX_W]);
        end
      end
      if (s_kret_valid && s_kret_ready) begin
        assert (in_use[s_kret_ctx])
        else $error("kn_ctx_chk: 12-mer return for free context %0d", s_kret_ctx);
      end
      if (release_ctx) begin
        assert (in_use[released_ctx] && !outstanding[released_ctx])
        else
          $error(
              "kn_ctx_chk: context %0d freed while not in use or with a request out", released_ctx
          );
        next[released_ctx] = 1'b0;
      end
      if (allocate) begin
        assert (!next[allocate_ctx])
        else $error("kn_ctx_chk: context %0d allocated twice", allocate_ctx);
        next[allocate_ctx] = 1'b1;
      end
      in_use <= next;
    end
  end

  // One event per context, from its queue entry until it leaves stage 4
  always @(posedge clk) begin
    logic [CONTEXTS-1:0] next;
    if (!rst_n) begin
      pending <= '0;
    end else begin
      next = pending;
      if (retire) begin
        assert (pending[retire_ctx])
        else $error("kn_ctx_chk: event for context %0d came from nowhere", retire_ctx);
        next[retire_ctx] = 1'b0;
      end
      if (start_push) begin
        assert (!next[start_push_ctx])
        else $error("kn_ctx_chk: second event for context %0d", start_push_ctx);
        next[start_push_ctx] = 1'b1;
      end
      if (kret_push) begin
        assert (!next[s_kret_ctx])
        else $error("kn_ctx_chk: second event for context %0d", s_kret_ctx);
        next[s_kret_ctx] = 1'b1;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (s_res_valid[lane]) begin
          assert (!next[s_res_ctx[lane*CTX_W+:CTX_W]])
          else $error("kn_ctx_chk: second event for context %0d", s_res_ctx[lane*CTX_W+:CTX_W]);
          next[s_res_ctx[lane*CTX_W+:CTX_W]] = 1'b1;
        end
      end
      if (|retry_push) begin
        assert (retire && !next[retire_ctx])
        else $error("kn_ctx_chk: retry of context %0d that is not leaving", retire_ctx);
        next[retire_ctx] = 1'b1;
      end
      pending <= next;
    end
  end

  // Pending store. Every entry leaves it by starting a re-seed search from its
  // middle with a minimum size one above its own, or with its read when that
  // read ends with a status other than OK.
  localparam [2:0] PHASE_ANCHOR = 3'd1;
  localparam [2:0] PHASE_BACK_NEXT = 3'd5;
  localparam [2:0] PHASE_BACK = 3'd6;
  localparam [STORE_W-1:0] STORE_FULL = RESEED_DEPTH;

  logic [STORE_W-1:0] stored_count [CONTEXTS];
  logic [ENTRY_W-1:0] stored_head  [CONTEXTS];
  logic               stored_reseed[CONTEXTS];
  logic [        2:0] stored_phase [CONTEXTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int context_index = 0; context_index < CONTEXTS; context_index++) begin
        stored_count[context_index]  <= '0;
        stored_reseed[context_index] <= 1'b0;
        stored_phase[context_index]  <= 3'd0;
      end
    end else begin
      if (state_write) begin
        logic [STORE_W-1:0] old_count;
        logic [ENTRY_W-1:0] old_head;
        logic search_start;
        old_count = stored_count[state_ctx];
        old_head = stored_head[state_ctx];
        // A refused 12-mer start also returns a re-seed to the anchor phase,
        // so only the end of a backward pass counts as a new search
        search_start = state_phase == PHASE_ANCHOR && state_reseed &&
            (stored_phase[state_ctx] == PHASE_BACK_NEXT || stored_phase[state_ctx] == PHASE_BACK);

        assert (state_pending_count <= STORE_FULL)
        else
          $error("kn_ctx_chk: context %0d holds %0d pending SMEMs", state_ctx, state_pending_count);

        if (state_pending_count > old_count) begin
          assert (state_pending_count == old_count + 1'b1 && !state_reseed && !stored_reseed[state_ctx])
          else
            $error(
                "kn_ctx_chk: context %0d pending SMEMs from %0d to %0d, re-seed search %0b",
                state_ctx,
                old_count,
                state_pending_count,
                state_reseed
            );
        end

        if (search_start && old_count != '0) begin
          assert (state_anchor == old_head[8:0] &&
                  state_minimum_size == {1'b0, old_head[ENTRY_W-1:9]} + 1'b1 &&
                  (state_pending_count == old_count || state_pending_count == old_count - 1'b1))
          else
            $error(
                "kn_ctx_chk: context %0d re-seed at %0d with minimum size %0d, pending head %0d size %0d",
                state_ctx,
                state_anchor,
                state_minimum_size,
                old_head[8:0],
                old_head[ENTRY_W-1:9]
            );
        end

        if (state_pending_count < old_count && !search_start) begin
          assert (state_status != `KN_ST_OK)
          else
            $error(
                "kn_ctx_chk: context %0d dropped %0d pending SMEMs without a re-seed search",
                state_ctx,
                old_count - state_pending_count
            );
        end

        stored_count[state_ctx]  <= state_pending_count;
        stored_head[state_ctx]   <= state_pending_head;
        stored_reseed[state_ctx] <= state_reseed;
        stored_phase[state_ctx]  <= state_phase;
      end

      // An OK summary leaves nothing to search. The summary is the context's
      // last state write, so the stored copy is the final one.
      if (release_ctx) begin
        assert (released_status != `KN_ST_OK || (stored_count[released_ctx] == '0 && !stored_reseed[released_ctx]))
        else
          $error(
              "kn_ctx_chk: context %0d ends OK with %0d pending SMEMs, re-seed search %0b",
              released_ctx,
              stored_count[released_ctx],
              stored_reseed[released_ctx]
          );
        stored_count[released_ctx]  <= '0;
        stored_reseed[released_ctx] <= 1'b0;
        stored_phase[released_ctx]  <= 3'd0;
      end
    end
  end

  // Backward pass on a listed interval. The list count holds from the
  // forward pass to the end of the backward pass, so every state write of
  // the backward phases is checked.
  always @(posedge clk) begin
    if (rst_n && state_write && (state_phase == PHASE_BACK_NEXT || state_phase == PHASE_BACK)) begin
      assert (!state_list_empty)
      else $error("kn_ctx_chk: context %0d in a backward pass with an empty list", state_ctx);
    end
  end

endmodule

bind kn_ctx kn_ctx_chk #(
    .CONTEXTS    (CONTEXTS),
    .RESEED_DEPTH(RESEED_DEPTH),
    .CTX_W       (CTX_W),
    .STORE_W     (PENDING_COUNT_W),
    .ENTRY_W     (PENDING_ENTRY_W)
) ctx_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_start_valid      (s_start_valid),
    .s_start_ready      (s_start_ready),
    .s_start_bases      (s_start_bases),
    .s_start_last       (s_start_last),
    .free_count         (free_count),
    .m_kmer_valid       (m_kmer_valid),
    .m_kmer_ready       (m_kmer_ready),
    .m_kmer_ctx         (m_kmer_ctx),
    .m_kmer_value       (m_kmer_value),
    .s_kret_valid       (s_kret_valid),
    .s_kret_ready       (s_kret_ready),
    .s_kret_ctx         (s_kret_ctx),
    .m_step_valid       (m_step_valid),
    .m_step_ready       (m_step_ready),
    .m_step_data        ({m_step_ctx, m_step_dir, m_step_sym, m_step_ivl}),
    .m_step_ctx         (m_step_ctx),
    .s_res_valid        (s_res_valid),
    .s_res_ctx          (s_res_ctx),
    .m_sum_valid        (m_sum_valid),
    .m_sum_ready        (m_sum_ready),
    .m_sum_data         ({m_sum_epoch, m_sum_read, m_sum_status, m_sum_flags, m_sum_payload}),
    .m_rec_valid        (m_rec_valid),
    .m_rec_ready        (m_rec_ready),
    .m_rec_data         ({m_rec_epoch, m_rec_data}),
    .allocate           (allocate),
    .allocate_ctx       (beat_ctx),
    .release_ctx        (summary_done),
    .released_ctx       (summary_ctx),
    .start_push         (start_beat && s_start_last),
    .start_push_ctx     (beat_ctx),
    .kret_push          (s_kret_valid && s_kret_ready),
    .retry_push         (retry_push),
    .retire             (s4_valid_reg),
    .retire_ctx         (s4_ctx_reg),
    .list_read          (s2_valid_reg && s2_list_read_reg),
    .list_read_parity   (s2_ctx_reg[0]),
    .list_write         (list_write_reg),
    .list_write_parity  (list_write_ctx_reg[0]),
    .event_valid        (event_valid),
    .event_parity       (event_ctx[0]),
    .parity             (parity),
    .state_write        (state_write_reg),
    .state_ctx          (state_ctx_reg),
    .state_phase        (issue.payload.h_phase),
    .state_status       (issue.payload.h_status),
    .state_anchor       (issue.payload.h_anchor),
    .state_reseed       (issue.payload.h_reseed),
    .state_minimum_size (issue.payload.h_minimum_size),
    .state_pending_count(issue.payload.h_pending_count),
    .state_pending_head (issue.payload.h_pending[PENDING_ENTRY_W-1:0]),
    .state_list_empty   (issue.payload.h_count == {(LIST_W + 1) {1'b0}}),
    .released_status    (m_sum_status)
);

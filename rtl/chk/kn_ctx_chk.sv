// Checker bound to every kn_ctx
`include "kn_defs.vh"

module kn_ctx_chk #(
    parameter CONTEXTS     = 512,
    parameter RESEED_DEPTH = 4,
    parameter CTX_W        = $clog2(CONTEXTS),
    parameter STORE_W      = $clog2(RESEED_DEPTH + 1)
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
    // decision and state writes, for the pending store
    input                     decide_valid,
    input [              2:0] decide_action,
    input                     decide_parked,
    input                     state_write,
    input [        CTX_W-1:0] state_ctx,
    input [              2:0] state_phase,
    input [              7:0] state_status,
    input [              8:0] state_anchor,
    input                     state_reseed,
    input [             16:0] state_minimum_size,
    input [      STORE_W-1:0] state_pending_count,
    input                     state_reseed_overflow,
    input [              8:0] state_reseed_len,
    input [             15:0] state_reseed_width,
    input [              8:0] state_record_start,
    input [              8:0] state_record_end,
    input [             39:0] state_record_size,
    input                     state_record_reseed,
    input                     state_list_empty,
    input [              7:0] released_status,
    input [              7:0] released_flags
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

  // Pending store
  //
  // We keep our own copy of every context's store, fed by the SMEMs that the
  // decision reports and drained by the re-seed searches that start, so an
  // entry appended to an empty store and taken in the same event is checked
  // like any other. The state written a cycle after the decision holds the
  // reported SMEM and the new search's anchor and minimum size.
  localparam [2:0] ACTION_REC = 3'd4;
  localparam [2:0] PHASE_COUNT = 3'd0;
  localparam [2:0] PHASE_ANCHOR = 3'd1;
  localparam [2:0] PHASE_BACK_NEXT = 3'd5;
  localparam [2:0] PHASE_BACK = 3'd6;

  logic                record_decided;
  logic [         8:0] shadow_middle   [CONTEXTS] [RESEED_DEPTH];
  logic [        15:0] shadow_size     [CONTEXTS] [RESEED_DEPTH];
  logic [ STORE_W-1:0] shadow_count    [CONTEXTS];
  logic [         2:0] shadow_phase    [CONTEXTS];
  logic [CONTEXTS-1:0] shadow_round;
  logic [CONTEXTS-1:0] shadow_overflow;
  logic [CONTEXTS-1:0] shadow_waiting;

  always @(posedge clk) begin
    if (!rst_n) record_decided <= 1'b0;
    else record_decided <= decide_valid && decide_action == ACTION_REC && !decide_parked;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_round    <= '0;
      shadow_overflow <= '0;
      shadow_waiting  <= '0;
      for (int context_index = 0; context_index < CONTEXTS; context_index++) begin
        shadow_count[context_index] <= '0;
        shadow_phase[context_index] <= PHASE_COUNT;
      end
    end else begin
      if (state_write) begin
        logic [        8:0] middles      [RESEED_DEPTH];
        logic [       15:0] sizes        [RESEED_DEPTH];
        logic [STORE_W-1:0] count;
        logic               round;
        logic               qualifies;
        logic               pass_end;
        logic               search_start;
        logic [        9:0] record_sum;
        middles = shadow_middle[state_ctx];
        sizes = shadow_size[state_ctx];
        count = shadow_count[state_ctx];
        round = shadow_round[state_ctx];

        // A reported SMEM of the first round that is long and rare joins the
        // store, or overflows it
        record_sum = {1'b0, state_record_start} + {1'b0, state_record_end};
        qualifies = record_decided && !round && state_reseed_len != 9'd0 &&
            {1'b0, state_record_end} >= {1'b0, state_record_start} + {1'b0, state_reseed_len} &&
            state_record_size <= {24'd0, state_reseed_width};

        if (record_decided) begin
          assert (state_record_reseed == round)
          else
            $error(
                "kn_ctx_chk: context %0d record [%0d,%0d) has RESEED %0b in a search with round bit %0b",
                state_ctx,
                state_record_start,
                state_record_end,
                state_record_reseed,
                round
            );
        end

        if (qualifies && count == STORE_W'(RESEED_DEPTH)) begin
          assert (state_reseed_overflow)
          else
            $error(
                "kn_ctx_chk: context %0d lost qualifying SMEM [%0d,%0d) to a full store without RESEED_OVERFLOW",
                state_ctx,
                state_record_start,
                state_record_end
            );
          shadow_overflow[state_ctx] <= 1'b1;
        end else if (qualifies) begin
          middles[count] = record_sum[9:1];
          sizes[count]   = state_record_size[15:0];
          count          = count + 1'b1;
        end

        // The end of a backward pass starts the next search. A refused 12-mer
        // start also returns a search to the anchor phase, so it is not one.
        pass_end = state_phase == PHASE_ANCHOR &&
            (shadow_phase[state_ctx] == PHASE_BACK_NEXT || shadow_phase[state_ctx] == PHASE_BACK);
        search_start = pass_end && state_reseed;

        if (search_start) begin
          assert (count != '0)
          else
            $error(
                "kn_ctx_chk: context %0d starts a re-seed search at %0d with no qualifying SMEM waiting",
                state_ctx,
                state_anchor
            );
          if (count != '0) begin
            assert (state_anchor == middles[0] && state_minimum_size == {1'b0, sizes[0]} + 1'b1)
            else
              $error(
                  "kn_ctx_chk: context %0d re-seed at %0d with minimum size %0d, qualifying SMEM has middle %0d and size %0d",
                  state_ctx,
                  state_anchor,
                  state_minimum_size,
                  middles[0],
                  sizes[0]
              );
            for (int slot = 0; slot < RESEED_DEPTH - 1; slot++) begin
              middles[slot] = middles[slot+1];
              sizes[slot]   = sizes[slot+1];
            end
            count = count - 1'b1;
          end
          round = 1'b1;
        end else if (pass_end) begin
          assert (count == '0)
          else
            $error(
                "kn_ctx_chk: context %0d goes on with the first round at %0d with %0d qualifying SMEMs not re-seeded",
                state_ctx,
                state_anchor,
                count
            );
          round = 1'b0;
        end

        // The design's own count must follow ours while the read runs; an
        // aborted read's state clears the store
        if (state_status == `KN_ST_OK) begin
          assert (state_pending_count == count)
          else
            $error(
                "kn_ctx_chk: context %0d holds %0d pending SMEMs, %0d qualifying SMEMs wait",
                state_ctx,
                state_pending_count,
                count
            );
        end

        shadow_middle[state_ctx]  <= middles;
        shadow_size[state_ctx]    <= sizes;
        shadow_count[state_ctx]   <= count;
        shadow_round[state_ctx]   <= round;
        shadow_waiting[state_ctx] <= count != '0;
        shadow_phase[state_ctx]   <= state_phase;
      end

      // A read that ends OK has searched every qualifying SMEM or flagged the
      // one the full store refused. The summary follows the context's last
      // state write, so our copy is final here.
      if (release_ctx) begin
        assert (!(state_write && state_ctx == released_ctx))
        else $error("kn_ctx_chk: context %0d freed in the cycle of its state write", released_ctx);

        if (released_status == `KN_ST_OK) begin
          assert (shadow_count[released_ctx] == '0 && !shadow_round[released_ctx])
          else
            $error(
                "kn_ctx_chk: context %0d ends OK with %0d qualifying SMEMs not re-seeded, re-seed search %0b",
                released_ctx,
                shadow_count[released_ctx],
                shadow_round[released_ctx]
            );
          assert (released_flags[`KN_FLAG_RESEED_OVERFLOW] == shadow_overflow[released_ctx])
          else
            $error(
                "kn_ctx_chk: context %0d ends OK with RESEED_OVERFLOW %0b, store overflowed %0b",
                released_ctx,
                released_flags[`KN_FLAG_RESEED_OVERFLOW],
                shadow_overflow[released_ctx]
            );
        end

        shadow_count[released_ctx]    <= '0;
        shadow_round[released_ctx]    <= 1'b0;
        shadow_overflow[released_ctx] <= 1'b0;
        shadow_waiting[released_ctx]  <= 1'b0;
        shadow_phase[released_ctx]    <= PHASE_COUNT;
      end
    end
  end

  // Reads that end early while a re-seed search runs, or while qualifying
  // SMEMs wait for theirs. A DRAM error is a failed line read (MEM_ERROR or
  // FORMAT_ERROR). A reset is seen at its first edge, where our copy still
  // holds the state from before it.
  logic released_round;
  logic released_waiting;
  logic released_dram_error;

  assign released_round = shadow_round[released_ctx];
  assign released_waiting = shadow_waiting[released_ctx];
  assign released_dram_error = released_status == `KN_ST_MEM_ERROR ||
      released_status == `KN_ST_FORMAT_ERROR;

  reseed_abort_running :
  cover property (@(posedge clk) disable iff (!rst_n)
    release_ctx && released_status == `KN_ST_ABORTED && released_round);
  reseed_abort_waiting :
  cover property (@(posedge clk) disable iff (!rst_n)
    release_ctx && released_status == `KN_ST_ABORTED && released_waiting);
  reseed_dram_error_running :
  cover property (@(posedge clk) disable iff (!rst_n)
    release_ctx && released_dram_error && released_round);
  reseed_dram_error_waiting :
  cover property (@(posedge clk) disable iff (!rst_n)
    release_ctx && released_dram_error && released_waiting);
  reseed_reset_running :
  cover property (@(posedge clk) !rst_n && reset_seen && |shadow_round);
  reseed_reset_waiting :
  cover property (@(posedge clk) !rst_n && reset_seen && |shadow_waiting);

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
    .STORE_W     (PENDING_COUNT_W)
) ctx_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_start_valid        (s_start_valid),
    .s_start_ready        (s_start_ready),
    .s_start_bases        (s_start_bases),
    .s_start_last         (s_start_last),
    .free_count           (free_count),
    .m_kmer_valid         (m_kmer_valid),
    .m_kmer_ready         (m_kmer_ready),
    .m_kmer_ctx           (m_kmer_ctx),
    .m_kmer_value         (m_kmer_value),
    .s_kret_valid         (s_kret_valid),
    .s_kret_ready         (s_kret_ready),
    .s_kret_ctx           (s_kret_ctx),
    .m_step_valid         (m_step_valid),
    .m_step_ready         (m_step_ready),
    .m_step_data          ({m_step_ctx, m_step_dir, m_step_sym, m_step_ivl}),
    .m_step_ctx           (m_step_ctx),
    .s_res_valid          (s_res_valid),
    .s_res_ctx            (s_res_ctx),
    .m_sum_valid          (m_sum_valid),
    .m_sum_ready          (m_sum_ready),
    .m_sum_data           ({m_sum_epoch, m_sum_read, m_sum_status, m_sum_flags, m_sum_payload}),
    .m_rec_valid          (m_rec_valid),
    .m_rec_ready          (m_rec_ready),
    .m_rec_data           ({m_rec_epoch, m_rec_data}),
    .allocate             (allocate),
    .allocate_ctx         (beat_ctx),
    .release_ctx          (summary_done),
    .released_ctx         (summary_ctx),
    .start_push           (start_beat && s_start_last),
    .start_push_ctx       (beat_ctx),
    .kret_push            (s_kret_valid && s_kret_ready),
    .retry_push           (retry_push),
    .retire               (s4_valid_reg),
    .retire_ctx           (s4_ctx_reg),
    .list_read            (s2_valid_reg && s2_list_read_reg),
    .list_read_parity     (s2_ctx_reg[0]),
    .list_write           (list_write_reg),
    .list_write_parity    (list_write_ctx_reg[0]),
    .event_valid          (event_valid),
    .event_parity         (event_ctx[0]),
    .parity               (parity),
    .decide_valid         (s4_valid_reg),
    .decide_action        (decide.action),
    .decide_parked        (decide.parked_retry),
    .state_write          (state_write_reg),
    .state_ctx            (state_ctx_reg),
    .state_phase          (issue.payload.h_phase),
    .state_status         (issue.payload.h_status),
    .state_anchor         (issue.payload.h_anchor),
    .state_reseed         (issue.payload.h_reseed),
    .state_minimum_size   (issue.payload.h_minimum_size),
    .state_pending_count  (issue.payload.h_pending_count),
    .state_reseed_overflow(issue.payload.h_reseed_overflow),
    .state_reseed_len     (issue.payload.h_info[INFO_W-`KN_RESEED_WIDTH_W-1-:`KN_RESEED_LEN_W]),
    .state_reseed_width   (issue.payload.h_info[INFO_W-1-:`KN_RESEED_WIDTH_W]),
    .state_record_start   (issue.payload.h_record_start),
    .state_record_end     (issue.payload.h_cand_end),
    .state_record_size    (issue.payload.h_cand[`KN_IVL_S]),
    .state_record_reseed  (issue.payload.h_record_reseed),
    .state_list_empty     (issue.payload.h_count == {(LIST_W + 1) {1'b0}}),
    .released_status      (m_sum_status),
    .released_flags       (m_sum_flags)
);

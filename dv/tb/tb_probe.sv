// Throughput probes of the SMEM and locate paths, bound into tb with +define+KN_PROBE
//
// Both sample the engine every cycle of a window (+probe_from to +probe_to, in
// tb cycles) and print their figures at its end. The SMEM probe averages the
// queues between the contexts, occ, the cache and the ports. The locate probe
// follows every LF step of every walk through its stages and prints the mean
// cycles a step spends in each, with the full fraction of the queues on the way.
`ifdef KN_PROBE
`include "kn_defs.vh"

module tb_probe;

  localparam CLUSTERS = 4;
  localparam PORTS = 4;

  longint from_cycle = 40000;
  longint to_cycle = 70000;
  bit done = 0;
  longint cycles;

  // Per-cluster sums over the window
  longint held_sum[CLUSTERS];
  longint steps_out_sum[CLUSTERS];
  longint events[CLUSTERS][4];
  longint idle_slots[CLUSTERS];
  longint idle_other_parity[CLUSTERS];
  longint parked_retries[CLUSTERS];
  longint parks[CLUSTERS];
  longint continuations[CLUSTERS];
  longint steps_issued[CLUSTERS];
  longint steps_answered[CLUSTERS];
  longint step_queue_full[CLUSTERS];
  longint step_stalled[CLUSTERS];
  longint lookup_stalled[CLUSTERS];
  longint request_fifo_full[CLUSTERS];
  longint cluster_stalled[CLUSTERS];
  longint cluster_reads[CLUSTERS];
  longint mshr_sum[CLUSTERS];
  longint direct_sum[CLUSTERS];
  longint lane_queue_sum[CLUSTERS];
  longint retry_queue_sum[CLUSTERS];
  longint start_beats[CLUSTERS];
  longint start_reads[CLUSTERS];
  longint start_blocked[CLUSTERS];
  longint kmer_requests[CLUSTERS];

  // Per-port sums
  longint port_outstanding_sum[PORTS];
  longint port_no_token[PORTS];
  longint port_ar[PORTS];
  longint port_requests_waiting[PORTS];

  initial begin
    void'($value$plusargs("probe_from=%d", from_cycle));
    void'($value$plusargs("probe_to=%d", to_cycle));
  end

  wire in_window = (tb_pkg::cycle >= from_cycle) && (tb_pkg::cycle < to_cycle);

  genvar c;
  generate
    for (c = 0; c < CLUSTERS; c = c + 1) begin : g_cluster
      always @(posedge tb.clk) begin
        if (in_window) begin
          held_sum[c] += 512 - tb.dut.g_cluster[c].u_cluster.u_ctx.free_count;
          steps_out_sum[c] += tb.dut.g_cluster[c].u_cluster.u_occ.inflight_reg;
          if (tb.dut.g_cluster[c].u_cluster.u_ctx.event_valid)
            events[c][tb.dut.g_cluster[c].u_cluster.u_ctx.event_kind]++;
          else begin
            idle_slots[c]++;
            if (tb.dut.g_cluster[c].u_cluster.u_ctx.lane_valid[!tb.dut.g_cluster[c].u_cluster.u_ctx.parity] ||
                tb.dut.g_cluster[c].u_cluster.u_ctx.retry_valid[!tb.dut.g_cluster[c].u_cluster.u_ctx.parity])
              idle_other_parity[c]++;
          end
          if (tb.dut.g_cluster[c].u_cluster.u_ctx.s4_valid_reg &&
              tb.dut.g_cluster[c].u_cluster.u_ctx.decide.parked_retry)
            parked_retries[c]++;
          if (tb.dut.g_cluster[c].u_cluster.u_ctx.self_event) begin
            if (tb.dut.g_cluster[c].u_cluster.u_ctx.decide.kept_action != 3'd0) parks[c]++;
            else continuations[c]++;
          end
          steps_issued[c] += tb.dut.g_cluster[c].u_cluster.u_ctx.issue_step;
          steps_answered[c] += tb.dut.g_cluster[c].u_cluster.u_ctx.s_res_valid[0] +
              tb.dut.g_cluster[c].u_cluster.u_ctx.s_res_valid[1];
          step_queue_full[c] += (tb.dut.g_cluster[c].u_cluster.u_ctx.issue.step_queue_count == 2);
          step_stalled[c] += tb.dut.g_cluster[c].u_cluster.step_valid &&
              !tb.dut.g_cluster[c].u_cluster.step_ready;
          lookup_stalled[c] += |(tb.dut.g_cluster[c].u_cluster.lk_valid &
              ~tb.dut.g_cluster[c].u_cluster.lk_ready);
          request_fifo_full[c] +=
              (tb.dut.g_cluster[c].u_cluster.u_ocache.g_bank[0].bank.req_count == 4) ||
              (tb.dut.g_cluster[c].u_cluster.u_ocache.g_bank[1].bank.req_count == 4);
          cluster_stalled[c] += |(tb.dut.g_cluster[c].u_cluster.m_port_valid &
              ~tb.dut.g_cluster[c].u_cluster.m_port_ready);
          cluster_reads[c] += $countones(
              tb.dut.g_cluster[c].u_cluster.m_port_valid & tb.dut.g_cluster[c].u_cluster.m_port_ready
          );
          mshr_sum[c] += $countones(
              tb.dut.g_cluster[c].u_cluster.u_ocache.g_bank[0].bank.mshr_valid
          ) + $countones(
              tb.dut.g_cluster[c].u_cluster.u_ocache.g_bank[1].bank.mshr_valid
          );
          direct_sum[c] += tb.dut.g_cluster[c].u_cluster.u_ocache.direct_outstanding_reg;
          lane_queue_sum[c] += tb.dut.g_cluster[c].u_cluster.u_ctx.event_pick.g_queue[0].lane_queue_count +
              tb.dut.g_cluster[c].u_cluster.u_ctx.event_pick.g_queue[1].lane_queue_count;
          retry_queue_sum[c] += tb.dut.g_cluster[c].u_cluster.u_ctx.event_pick.g_queue[0].retry_queue_count +
              tb.dut.g_cluster[c].u_cluster.u_ctx.event_pick.g_queue[1].retry_queue_count;
          start_beats[c] += tb.dut.g_cluster[c].u_cluster.s_start_valid &&
              tb.dut.g_cluster[c].u_cluster.s_start_ready;
          start_reads[c] += tb.dut.g_cluster[c].u_cluster.s_start_valid &&
              tb.dut.g_cluster[c].u_cluster.s_start_ready && tb.dut.g_cluster[c].u_cluster.s_start_last;
          start_blocked[c] += tb.dut.g_cluster[c].u_cluster.s_start_valid &&
              !tb.dut.g_cluster[c].u_cluster.s_start_ready;
          kmer_requests[c] += tb.dut.g_cluster[c].u_cluster.kmer_req_valid &&
              tb.dut.g_cluster[c].u_cluster.kmer_req_ready;
        end
      end
    end
  endgenerate

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      always @(posedge tb.clk) begin
        if (in_window) begin
          port_outstanding_sum[p] += tb.dut.g_port[p].u_mport.outstanding_reg;
          port_no_token[p] += !tb.dut.g_port[p].u_mport.token_valid;
          port_ar[p] += tb.dut.g_port[p].u_mport.m_axi_arvalid && tb.dut.g_port[p].u_mport.m_axi_arready;
          port_requests_waiting[p] += $countones(tb.dut.g_port[p].u_mport.s_req_valid);
        end
      end
    end
  endgenerate

  function automatic real per_cycle(longint value);
    return real'(value) / real'(cycles);
  endfunction

  always @(posedge tb.clk) begin
    if (!done && tb_pkg::cycle >= to_cycle) begin
      done   = 1;
      cycles = to_cycle - from_cycle;
      $display("probe: window %0d to %0d (%0d cycles)", from_cycle, to_cycle, cycles);
      $display(
          "probe: cl held steps_out ev_kret ev_step ev_start ev_retry idle idle_oth parked_rt parks contin steps_iss steps_ans stepq_full step_stall lk_stall reqfifo_full cl_stall cl_reads mshr direct laneq retryq beats reads start_blk kmer");
      for (int i = 0; i < CLUSTERS; i++)
      $display(
          "probe: %0d %.1f %.1f %.3f %.3f %.3f %.3f %.3f %.3f %.3f %.3f %.3f %.3f %.3f %.3f %.3f %.3f %.3f %.3f %.3f %.1f %.1f %.1f %.1f %.4f %.4f %.3f %.4f",
          i,
          per_cycle(
              held_sum[i]
          ),
          per_cycle(
              steps_out_sum[i]
          ),
          per_cycle(
              events[i][0]
          ),
          per_cycle(
              events[i][1]
          ),
          per_cycle(
              events[i][2]
          ),
          per_cycle(
              events[i][3]
          ),
          per_cycle(
              idle_slots[i]
          ),
          per_cycle(
              idle_other_parity[i]
          ),
          per_cycle(
              parked_retries[i]
          ),
          per_cycle(
              parks[i]
          ),
          per_cycle(
              continuations[i]
          ),
          per_cycle(
              steps_issued[i]
          ),
          per_cycle(
              steps_answered[i]
          ),
          per_cycle(
              step_queue_full[i]
          ),
          per_cycle(
              step_stalled[i]
          ),
          per_cycle(
              lookup_stalled[i]
          ),
          per_cycle(
              request_fifo_full[i]
          ),
          per_cycle(
              cluster_stalled[i]
          ),
          per_cycle(
              cluster_reads[i]
          ),
          per_cycle(
              mshr_sum[i]
          ),
          per_cycle(
              direct_sum[i]
          ),
          per_cycle(
              lane_queue_sum[i]
          ),
          per_cycle(
              retry_queue_sum[i]
          ),
          per_cycle(
              start_beats[i]
          ),
          per_cycle(
              start_reads[i]
          ),
          per_cycle(
              start_blocked[i]
          ),
          per_cycle(
              kmer_requests[i]
          )
      );
      $display("probe: port outstanding no_token ar requests_waiting");
      for (int i = 0; i < PORTS; i++)
      $display(
          "probe: %0d %.1f %.3f %.3f %.3f",
          i,
          per_cycle(
              port_outstanding_sum[i]
          ),
          per_cycle(
              port_no_token[i]
          ),
          per_cycle(
              port_ar[i]
          ),
          per_cycle(
              port_requests_waiting[i]
          )
      );
    end
  end

endmodule

bind tb tb_probe probe ();

// Locate probe. Every LF step is stamped as it enters each stage, by walk
// number until its lookup leaves the cache, and by read tag on the miss path.
`define KN_PROBE_CLUSTER(c) tb.dut.g_cluster[c].u_cluster

module tb_probe_locate;

  localparam CLUSTERS = 4;
  localparam PORTS = 4;
  localparam WALKS = 512;
  localparam TAGS = 1 << `KN_MTAG_W;
  localparam SLOT_W = 11;
  localparam FILL_DEPTH = 4;
  localparam PORT_QUEUE_DEPTH = 20;
  localparam REQ_DEPTH = 4;

  // Stages of an LF step
  localparam S_LF_QUEUE = 0;
  localparam S_OCC = 1;
  localparam S_LOOKUP = 2;
  localparam S_WAIT_LIST = 3;
  localparam S_HIT = 4;
  localparam S_MSHR = 5;
  localparam S_CACHE_REQ = 6;
  localparam S_CLUSTER_REQ = 7;
  localparam S_PORT_AR = 8;
  localparam S_DRAM = 9;
  localparam S_FILL_QUEUE = 10;
  localparam S_FILL_RETURN = 11;
  localparam S_EVENT = 12;
  localparam STAGES = 13;

  string stage_name[STAGES] = '{
      "LF queue and skid", "kn_occ accept to offer", "cache lookup refused",
      "walk miss wait list", "hit to answer", "MSHR wait (merge)", "cache request queue",
      "cluster port queue", "port token and AR", "DRAM and R", "fill queue", "fill return",
      "event slot"
  };

  // Miss-path stamps of a read tag
  localparam T_PUSH = 0;
  localparam T_CACHE_OUT = 1;
  localparam T_CLUSTER_OUT = 2;
  localparam T_AR = 3;
  localparam T_BEAT = 4;
  localparam T_FILL = 5;
  localparam STAMPS = 6;

  longint from_cycle = 40000;
  longint to_cycle = 70000;
  bit done = 0;
  longint cycles;

  // Per walk
  longint t_push[CLUSTERS][WALKS];
  longint t_occ[CLUSTERS][WALKS];
  longint t_offer[CLUSTERS][WALKS];
  longint t_lookup[CLUSTERS][WALKS];
  longint t_answer[CLUSTERS][WALKS];
  longint t_wait[CLUSTERS][WALKS];
  longint waited[CLUSTERS][WALKS];
  int outcome[CLUSTERS][WALKS];
  bit miss_stamped[CLUSTERS][WALKS];
  longint miss_stamp[CLUSTERS][WALKS][STAMPS];

  // Per read tag
  longint tag_stamp[CLUSTERS][TAGS][STAMPS];
  int tag_owner[CLUSTERS][TAGS];

  // Sums over the window
  longint stage_sum[CLUSTERS][STAGES];
  longint steps[CLUSTERS];
  longint event_steps[CLUSTERS];
  longint outcomes[CLUSTERS][4];
  longint unstamped[CLUSTERS];
  longint lf_taken[CLUSTERS];
  longint walks_busy_sum[CLUSTERS];
  longint bank_lf_queue_sum[CLUSTERS];
  longint lf_skid_full[CLUSTERS];
  longint occ_refused[CLUSTERS];
  longint occ_queued_sum[CLUSTERS];
  longint lookup_refused[CLUSTERS][2];
  longint request_queue_full[CLUSTERS][2];
  longint cache_read_held[CLUSTERS][2];
  longint walk_waits[CLUSTERS];
  longint no_room[CLUSTERS][PORTS];
  longint cluster_stalled[CLUSTERS][PORTS];
  longint cluster_reads[CLUSTERS][4];
  longint port_queue_full[CLUSTERS][PORTS];
  longint port_queue_sum[CLUSTERS][PORTS];
  longint fill_queue_full[CLUSTERS][PORTS];
  longint fill_buffer_full[CLUSTERS][2];
  longint mshrs_full[CLUSTERS][2];
  longint mshr_busy_sum[CLUSTERS];
  longint direct_sum[CLUSTERS];
  longint walk_merges[CLUSTERS];
  longint walk_allocates[CLUSTERS];
  longint walk_directs[CLUSTERS];
  longint walk_hits[CLUSTERS];
  longint search_directs[CLUSTERS];
  longint search_lookups[CLUSTERS];
  longint fills_taken[CLUSTERS];
  longint fill_refused[CLUSTERS];
  longint direct_buffer_full[CLUSTERS];
  longint kmer_fill_refused[CLUSTERS];

  // Per port
  longint port_ar[PORTS];
  longint port_outstanding_sum[PORTS];
  longint port_no_token[PORTS];
  longint port_waiting_sum[PORTS];
  longint port_r_stalled[PORTS];
  longint port_response_blocked[PORTS];

  initial begin
    void'($value$plusargs("probe_from=%d", from_cycle));
    void'($value$plusargs("probe_to=%d", to_cycle));
    foreach (t_push[c, w]) begin
      t_push[c][w] = -1;
      t_answer[c][w] = -1;
      outcome[c][w] = -1;
    end
  end

  wire in_window = (tb_pkg::cycle >= from_cycle) && (tb_pkg::cycle < to_cycle);
  wire [63:0] now = tb_pkg::cycle;

  genvar c, p, b;
  generate
    for (c = 0; c < CLUSTERS; c = c + 1) begin : g_cluster

      // Walk banks: LF pushes and slot use
      for (b = 0; b < 2; b = b + 1) begin : g_walk_bank
        always @(posedge tb.clk) begin
          int w;
          if (`KN_PROBE_CLUSTER(c).u_walk.g_bank[b].u_bank.e3_valid_reg &&
              `KN_PROBE_CLUSTER(c).u_walk.g_bank[b].u_bank.e3_lf_reg) begin
            w = {`KN_PROBE_CLUSTER(c).u_walk.g_bank[b].u_bank.e3_walk_reg, b[0]};
            if (in_window && t_answer[c][w] >= 0) begin
              stage_sum[c][S_EVENT] += now - t_answer[c][w];
              event_steps[c]++;
            end
            t_answer[c][w] = -1;
            t_push[c][w] = now;
            t_occ[c][w] = -1;
            t_offer[c][w] = -1;
            t_lookup[c][w] = -1;
            t_wait[c][w] = -1;
            waited[c][w] = 0;
            outcome[c][w] = -1;
            miss_stamped[c][w] = 0;
          end
          if (in_window) begin
            walks_busy_sum[c] += `KN_PROBE_CLUSTER(c).u_walk.g_bank[b].u_bank.fresh_reg -
                `KN_PROBE_CLUSTER(c).u_walk.g_bank[b].u_bank.free_count -
                `KN_PROBE_CLUSTER(c).u_walk.g_bank[b].u_bank.freed_reg;
            bank_lf_queue_sum[c] += `KN_PROBE_CLUSTER(c).u_walk.g_bank[b].u_bank.lf_count;
          end
        end
      end

      // Cache banks: lookups, outcomes and miss reads
      for (b = 0; b < 2; b = b + 1) begin : g_cache_bank
        always @(posedge tb.clk) begin
          logic [SLOT_W-1:0] slot;
          logic [`KN_MTAG_W-1:0] tag;
          int w;
          slot = `KN_PROBE_CLUSTER(c).lk_slot[b*SLOT_W+:SLOT_W];
          if (`KN_PROBE_CLUSTER(c).lk_valid[b] && slot[SLOT_W-1]) begin
            w = slot[SLOT_W-2:1];
            if (t_offer[c][w] < 0) t_offer[c][w] = now;
            if (`KN_PROBE_CLUSTER(c).lk_ready[b]) t_lookup[c][w] = now;
          end
          if (in_window) begin
            lookup_refused[c][b] += `KN_PROBE_CLUSTER(c).lk_valid[b] &&
                !`KN_PROBE_CLUSTER(c).lk_ready[b];
            request_queue_full[c][b] +=
                (`KN_PROBE_CLUSTER(c).u_ocache.g_bank[b].bank.req_count == REQ_DEPTH);
            cache_read_held[c][b] += `KN_PROBE_CLUSTER(c).cmem_valid[b] &&
                !`KN_PROBE_CLUSTER(c).cmem_ready[b];
            fill_buffer_full[c][b] += &`KN_PROBE_CLUSTER(c).u_ocache.g_bank[b].bank.fill_used_reg;
            mshrs_full[c][b] += &`KN_PROBE_CLUSTER(c).u_ocache.g_bank[b].bank.mshr_valid;
            mshr_busy_sum[c] += $countones(
                `KN_PROBE_CLUSTER(c).u_ocache.g_bank[b].bank.mshr_valid
            );
          end

          slot = `KN_PROBE_CLUSTER(c).u_ocache.g_bank[b].bank.p2_slot_reg;
          tag = `KN_PROBE_CLUSTER(c).u_ocache.g_bank[b].bank.request_tag;
          if (`KN_PROBE_CLUSTER(c).cmem_valid[b] && `KN_PROBE_CLUSTER(c).cmem_ready[b])
            tag_stamp[c][`KN_PROBE_CLUSTER(c).cmem_tag[b*`KN_MTAG_W+:`KN_MTAG_W]][T_CACHE_OUT] = now;
          if (`KN_PROBE_CLUSTER(c).u_ocache.g_bank[b].bank.p2_lookup) begin
            w = slot[SLOT_W-2:1];
            if (slot[SLOT_W-1] && t_wait[c][w] >= 0) begin
              waited[c][w] += now - t_wait[c][w];
              t_wait[c][w] = -1;
            end
            if (1'b0) begin
              t_wait[c][w] = now;
              if (in_window) walk_waits[c]++;
            end else if (slot[SLOT_W-1]) begin
              if (`KN_PROBE_CLUSTER(c).u_ocache.g_bank[b].bank.p2_merge) outcome[c][w] = 1;
              else if (`KN_PROBE_CLUSTER(c).u_ocache.g_bank[b].bank.p2_allocate) outcome[c][w] = 2;
              else if (`KN_PROBE_CLUSTER(c).u_ocache.g_bank[b].bank.p2_direct) outcome[c][w] = 3;
              else outcome[c][w] = 0;
              if (in_window) begin
                walk_merges[c] += `KN_PROBE_CLUSTER(c).u_ocache.g_bank[b].bank.p2_merge;
                walk_allocates[c] += `KN_PROBE_CLUSTER(c).u_ocache.g_bank[b].bank.p2_allocate;
                walk_directs[c] += `KN_PROBE_CLUSTER(c).u_ocache.g_bank[b].bank.p2_direct;
                walk_hits[c] += (outcome[c][w] == 0);
              end
            end else if (in_window) begin
              search_lookups[c]++;
              search_directs[c] += `KN_PROBE_CLUSTER(c).u_ocache.g_bank[b].bank.p2_direct;
            end
            if (`KN_PROBE_CLUSTER(c).u_ocache.g_bank[b].bank.p2_allocate ||
                `KN_PROBE_CLUSTER(c).u_ocache.g_bank[b].bank.p2_direct) begin
              tag_owner[c][tag] = slot[SLOT_W-1] ? w + 1 : 0;
              tag_stamp[c][tag][T_PUSH] = now;
            end
          end
        end
      end

      // Cluster: kn_occ accept, the request path, fills and answers
      always @(posedge tb.clk) begin
        logic [`KN_MTAG_W-1:0] tag;
        int w;
        int owner;
        for (int lane = 0; lane < 2; lane++) begin
          if (`KN_PROBE_CLUSTER(c).lf_valid[lane] && `KN_PROBE_CLUSTER(c).lf_ready[lane]) begin
            t_occ[c][`KN_PROBE_CLUSTER(c).lf_walk[lane*9+:9]] = now;
            if (in_window) lf_taken[c]++;
          end
        end

        for (int i = 0; i < 2; i++) begin
          if (`KN_PROBE_CLUSTER(c).cfill_valid[i] && `KN_PROBE_CLUSTER(c).cfill_ready[i]) begin
            tag = `KN_PROBE_CLUSTER(c).cfill_tag[i*`KN_MTAG_W+:`KN_MTAG_W];
            tag_stamp[c][tag][T_FILL] = now;
            owner = tag_owner[c][tag];
            if (owner != 0) begin
              for (int s = 0; s < STAMPS; s++) miss_stamp[c][owner-1][s] = tag_stamp[c][tag][s];
              miss_stamped[c][owner-1] = 1;
              tag_owner[c][tag] = 0;
            end
          end
        end

        for (int lane = 0; lane < 2; lane++) begin
          if (`KN_PROBE_CLUSTER(c).lfret_valid[lane]) begin
            w = `KN_PROBE_CLUSTER(c).lfret_walk[lane*9+:9];
            if (in_window) begin
              if (t_push[c][w] < 0 || t_occ[c][w] < 0 || t_offer[c][w] < 0 ||
                  t_lookup[c][w] < 0 || outcome[c][w] < 0 ||
                  (outcome[c][w] >= 2 && !miss_stamped[c][w])) begin
                unstamped[c]++;
              end else begin
                steps[c]++;
                outcomes[c][outcome[c][w]]++;
                stage_sum[c][S_LF_QUEUE] += t_occ[c][w] - t_push[c][w];
                stage_sum[c][S_OCC] += t_offer[c][w] - t_occ[c][w];
                stage_sum[c][S_LOOKUP] += t_lookup[c][w] - t_offer[c][w];
                stage_sum[c][S_WAIT_LIST] += waited[c][w];
                case (outcome[c][w])
                  0: stage_sum[c][S_HIT] += now - t_lookup[c][w] - waited[c][w];
                  1: stage_sum[c][S_MSHR] += now - t_lookup[c][w] - waited[c][w];
                  default: begin
                    stage_sum[c][S_CACHE_REQ] +=
                        miss_stamp[c][w][T_CACHE_OUT] - t_lookup[c][w] - waited[c][w];
                    stage_sum[c][S_CLUSTER_REQ] +=
                        miss_stamp[c][w][T_CLUSTER_OUT] - miss_stamp[c][w][T_CACHE_OUT];
                    stage_sum[c][S_PORT_AR] += miss_stamp[c][w][T_AR] - miss_stamp[c][w][T_CLUSTER_OUT];
                    stage_sum[c][S_DRAM] += miss_stamp[c][w][T_BEAT] - miss_stamp[c][w][T_AR];
                    stage_sum[c][S_FILL_QUEUE] += miss_stamp[c][w][T_FILL] - miss_stamp[c][w][T_BEAT];
                    stage_sum[c][S_FILL_RETURN] += now - miss_stamp[c][w][T_FILL];
                  end
                endcase
              end
            end
            t_answer[c][w] = now;
            t_push[c][w] = -1;
          end
        end

        if (in_window) begin
          lf_skid_full[c] += |(`KN_PROBE_CLUSTER(c).lf_valid & ~`KN_PROBE_CLUSTER(c).lf_ready);
          occ_refused[c] += !(&`KN_PROBE_CLUSTER(c).lf_ready);
          occ_queued_sum[c] += `KN_PROBE_CLUSTER(c).u_occ.u_lf.g_lists[0].list_count +
              `KN_PROBE_CLUSTER(c).u_occ.u_lf.g_lists[1].list_count;
          direct_sum[c] += `KN_PROBE_CLUSTER(c).u_ocache.direct_outstanding_reg;
          fills_taken[c] += $countones(`KN_PROBE_CLUSTER(c).cfill_valid & `KN_PROBE_CLUSTER(c).cfill_ready);
          fill_refused[c] += $countones(`KN_PROBE_CLUSTER(c).cfill_valid & ~`KN_PROBE_CLUSTER(c).cfill_ready);
          direct_buffer_full[c] += !`KN_PROBE_CLUSTER(c).u_ocache.g_direct[0].direct_buffer.s_ready +
              !`KN_PROBE_CLUSTER(c).u_ocache.g_direct[1].direct_buffer.s_ready;
          kmer_fill_refused[c] += `KN_PROBE_CLUSTER(c).kfill_valid && !`KN_PROBE_CLUSTER(c).kfill_ready;
        end
      end

      // Port queues, AR and returned beats of this cluster
      for (p = 0; p < PORTS; p = p + 1) begin : g_port
        always @(posedge tb.clk) begin
          logic [`KN_MTAG_W-1:0] tag;
          tag = `KN_PROBE_CLUSTER(c).m_port_tag[p*`KN_MTAG_W+:`KN_MTAG_W];
          if (`KN_PROBE_CLUSTER(c).m_port_valid[p] && `KN_PROBE_CLUSTER(c).m_port_ready[p]) begin
            tag_stamp[c][tag][T_CLUSTER_OUT] = now;
            if (in_window) cluster_reads[c][tag[`KN_MTAG_KIND]]++;
          end
          if (tb.dut.g_port[p].u_mport.issue_advance && tb.dut.g_port[p].u_mport.issue_cluster_reg == c)
            tag_stamp[c][tb.dut.g_port[p].u_mport.issue_tag_reg][T_AR] = now;
          if (`KN_PROBE_CLUSTER(c).s_mrsp_valid[p] && `KN_PROBE_CLUSTER(c).s_mrsp_ready[p])
            tag_stamp[c][`KN_PROBE_CLUSTER(c).s_mrsp_tag[p*`KN_MTAG_W+:`KN_MTAG_W]][T_BEAT] = now;
          if (in_window) begin
            port_queue_full[c][p] += (`KN_PROBE_CLUSTER(c).u_req.g_port[p].used_reg == PORT_QUEUE_DEPTH);
            port_queue_sum[c][p] += `KN_PROBE_CLUSTER(c).u_req.g_port[p].used_reg;
            no_room[c][p] += !`KN_PROBE_CLUSTER(c).u_req.port_open[p];
            cluster_stalled[c][p] += `KN_PROBE_CLUSTER(c).m_port_valid[p] &&
                !`KN_PROBE_CLUSTER(c).m_port_ready[p];
            fill_queue_full[c][p] += (`KN_PROBE_CLUSTER(c).u_fill.g_queue[p].count == FILL_DEPTH);
          end
        end
      end
    end

    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      always @(posedge tb.clk) begin
        if (in_window) begin
          port_ar[p] += tb.dut.g_port[p].u_mport.m_axi_arvalid && tb.dut.g_port[p].u_mport.m_axi_arready;
          port_outstanding_sum[p] += tb.dut.g_port[p].u_mport.outstanding_reg;
          port_no_token[p] += !tb.dut.g_port[p].u_mport.token_valid;
          port_waiting_sum[p] += $countones(tb.dut.g_port[p].u_mport.s_req_valid);
          port_r_stalled[p] += tb.dut.g_port[p].u_mport.m_axi_rvalid && !tb.dut.g_port[p].u_mport.m_axi_rready;
          port_response_blocked[p] += tb.dut.g_port[p].u_mport.response_valid &&
              !tb.dut.g_port[p].u_mport.response_pop;
        end
      end
    end
  endgenerate

  function automatic real ratio(longint value, longint total);
    return (total == 0) ? 0.0 : real'(value) / real'(total);
  endfunction

  function automatic string row4(real v0, real v1, real v2, real v3, string form);
    return $sformatf({form, " ", form, " ", form, " ", form}, v0, v1, v2, v3);
  endfunction

  always @(posedge tb.clk) begin
    if (!done && tb_pkg::cycle >= to_cycle) begin
      real total[CLUSTERS];
      done   = 1;
      cycles = to_cycle - from_cycle;
      $display("probe-locate: window %0d to %0d (%0d cycles), clusters 0 1 2 3", from_cycle,
               to_cycle, cycles);
      $display("probe-locate: LF steps answered   %s", row4(
               ratio(steps[0], cycles), ratio(steps[1], cycles), ratio(steps[2], cycles),
               ratio(steps[3], cycles), "%7.3f"));
      $display("probe-locate: LF steps taken      %s", row4(
               ratio(lf_taken[0], cycles), ratio(lf_taken[1], cycles), ratio(lf_taken[2], cycles),
               ratio(lf_taken[3], cycles), "%7.3f"));
      $display("probe-locate: steps not followed  %0d %0d %0d %0d", unstamped[0], unstamped[1],
               unstamped[2], unstamped[3]);
      $display("probe-locate: walk slots busy     %s", row4(
               ratio(walks_busy_sum[0], cycles), ratio(walks_busy_sum[1], cycles),
               ratio(walks_busy_sum[2], cycles), ratio(walks_busy_sum[3], cycles), "%7.1f"));
      $display("probe-locate: mean cycles of an LF step by stage (over all steps)");
      for (int c = 0; c < CLUSTERS; c++) total[c] = 0.0;
      for (int s = 0; s < STAGES; s++) begin
        real v[CLUSTERS];
        for (int c = 0; c < CLUSTERS; c++) begin
          v[c] = (s == S_EVENT) ? ratio(stage_sum[c][s], event_steps[c]) :
              ratio(stage_sum[c][s], steps[c]);
          total[c] += v[c];
        end
        $display("probe-locate:   %-24s %s", stage_name[s], row4(v[0], v[1], v[2], v[3], "%7.1f"));
      end
      $display("probe-locate:   %-24s %s", "total", row4(total[0], total[1], total[2], total[3],
                                                        "%7.1f"));
      $display("probe-locate: outcome of a walk lookup: hit, merge, allocate, direct");
      for (int c = 0; c < CLUSTERS; c++)
      $display("probe-locate:   cluster %0d %s", c, row4(
               ratio(outcomes[c][0], steps[c]), ratio(outcomes[c][1], steps[c]),
               ratio(outcomes[c][2], steps[c]), ratio(outcomes[c][3], steps[c]), "%6.3f"));
      $display("probe-locate: per cycle: walk merges, walk allocations, walk direct, walk waits, search direct, search lookups");
      for (int c = 0; c < CLUSTERS; c++)
      $display("probe-locate:   cluster %0d %7.3f %7.3f %7.3f %7.3f %7.3f %7.3f", c,
               ratio(walk_merges[c], cycles), ratio(walk_allocates[c], cycles),
               ratio(walk_directs[c], cycles), ratio(walk_waits[c], cycles),
               ratio(search_directs[c], cycles), ratio(search_lookups[c], cycles));
      $display("probe-locate: cluster reads per cycle by kind: MSHR, direct, 12-mer, sample");
      for (int c = 0; c < CLUSTERS; c++)
      $display("probe-locate:   cluster %0d %s", c, row4(
               ratio(cluster_reads[c][0], cycles), ratio(cluster_reads[c][1], cycles),
               ratio(cluster_reads[c][2], cycles), ratio(cluster_reads[c][3], cycles), "%7.3f"));
      $display("probe-locate: mean MSHRs busy (of 64), direct reads in flight, walk bank LF queue, kn_occ LF queue");
      for (int c = 0; c < CLUSTERS; c++)
      $display("probe-locate:   cluster %0d %s", c, row4(
               ratio(mshr_busy_sum[c], cycles), ratio(direct_sum[c], cycles),
               ratio(bank_lf_queue_sum[c], cycles), ratio(occ_queued_sum[c], cycles), "%7.1f"));
      $display("probe-locate: full fraction of the queues on the route, per cluster");
      for (int c = 0; c < CLUSTERS; c++) begin
        $display("probe-locate:   cluster %0d LF skid %.3f, kn_occ refusing %.3f, lookup refused %.3f %.3f, request queue full %.3f %.3f, MSHRs full %.3f %.3f",
                 c, ratio(lf_skid_full[c], cycles), ratio(occ_refused[c], cycles),
                 ratio(lookup_refused[c][0], cycles), ratio(lookup_refused[c][1], cycles),
                 ratio(request_queue_full[c][0], cycles), ratio(request_queue_full[c][1], cycles),
                 ratio(mshrs_full[c][0], cycles), ratio(mshrs_full[c][1], cycles));
        $display("probe-locate:   cluster %0d bank read held for a side read %.3f %.3f, fill buffer full %.3f %.3f",
                 c, ratio(cache_read_held[c][0], cycles), ratio(cache_read_held[c][1], cycles),
                 ratio(fill_buffer_full[c][0], cycles), ratio(fill_buffer_full[c][1], cycles));
        $display("probe-locate:   cluster %0d port streams stalled %s, port closed to picks %s", c, row4(
                 ratio(cluster_stalled[c][0], cycles), ratio(cluster_stalled[c][1], cycles),
                 ratio(cluster_stalled[c][2], cycles), ratio(cluster_stalled[c][3], cycles),
                 "%.3f"), row4(
                 ratio(no_room[c][0], cycles), ratio(no_room[c][1], cycles),
                 ratio(no_room[c][2], cycles), ratio(no_room[c][3], cycles), "%.3f"));
        $display("probe-locate:   cluster %0d port queue places all taken %s, mean taken %s", c, row4(
                 ratio(port_queue_full[c][0], cycles), ratio(port_queue_full[c][1], cycles),
                 ratio(port_queue_full[c][2], cycles), ratio(port_queue_full[c][3], cycles),
                 "%.3f"), row4(
                 ratio(port_queue_sum[c][0], cycles), ratio(port_queue_sum[c][1], cycles),
                 ratio(port_queue_sum[c][2], cycles), ratio(port_queue_sum[c][3], cycles),
                 "%.2f"));
        $display("probe-locate:   cluster %0d fill queues full %s", c, row4(
                 ratio(fill_queue_full[c][0], cycles), ratio(fill_queue_full[c][1], cycles),
                 ratio(fill_queue_full[c][2], cycles), ratio(fill_queue_full[c][3], cycles),
                 "%.3f"));
        $display("probe-locate:   cluster %0d cache fills %.3f a cycle, refused %.3f, direct buffer full %.3f, 12-mer fill refused %.3f",
                 c, ratio(fills_taken[c], cycles), ratio(fill_refused[c], cycles),
                 ratio(direct_buffer_full[c], cycles), ratio(kmer_fill_refused[c], cycles));
      end
      $display("probe-locate: ports: AR per cycle, mean reads outstanding, no token, mean inputs waiting, R stalled, response head blocked");
      for (int q = 0; q < PORTS; q++)
      $display("probe-locate:   port %0d %.3f %.1f %.3f %.2f %.3f %.3f", q, ratio(port_ar[q], cycles),
               ratio(port_outstanding_sum[q], cycles), ratio(port_no_token[q], cycles),
               ratio(port_waiting_sum[q], cycles), ratio(port_r_stalled[q], cycles),
               ratio(port_response_blocked[q], cycles));
    end
  end

endmodule

bind tb tb_probe_locate probe_locate ();

`undef KN_PROBE_CLUSTER

`endif

// Throughput probe of the SMEM path, bound into tb with +define+KN_PROBE
//
// We sample the queues between the contexts, occ, the cache, the cluster's
// request stream and the DRAM ports every cycle of a window and print the
// averages at its end. The window is +probe_from to +probe_to in tb cycles.
`ifdef KN_PROBE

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
          cluster_stalled[c] += tb.dut.g_cluster[c].u_cluster.m_mem_valid &&
              !tb.dut.g_cluster[c].u_cluster.m_mem_ready;
          cluster_reads[c] += tb.dut.g_cluster[c].u_cluster.m_mem_valid &&
              tb.dut.g_cluster[c].u_cluster.m_mem_ready;
          mshr_sum[c] += $countones(
              tb.dut.g_cluster[c].u_cluster.u_ocache.g_bank[0].bank.mshr_valid_reg
          ) + $countones(
              tb.dut.g_cluster[c].u_cluster.u_ocache.g_bank[1].bank.mshr_valid_reg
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

`endif

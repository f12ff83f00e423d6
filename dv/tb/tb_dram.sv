// Board DRAM port: AXI4 read slave serving the model's index image
module tb_dram #(
    parameter int PORT = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         arvalid,
    output logic         arready,
    input  logic [39:0]  araddr,
    input  logic [7:0]   arid,
    input  logic [7:0]   arlen,
    input  logic [2:0]   arsize,
    input  logic [1:0]   arburst,
    output logic         rvalid,
    input  logic         rready,
    output logic [511:0] rdata,
    output logic [7:0]   rid,
    output logic [1:0]   rresp,
    output logic         rlast
);
  import tb_pkg::*;

  // Test hooks, off by default: the response of a failing line, and bits set in the data of
  // chosen lines (a reserved byte, say)
  logic [1:0] error_resp = 2'b10;
  bit [511:0] line_set_bits[longint];

  // Reads waiting per ARID, oldest first
  longint due_q[256][$];
  longint addr_q[256][$];

  initial begin
    arready = 0;
    rvalid = 0;
    rdata = 0;
    rid = 0;
    rresp = 0;
    rlast = 0;
  end

  // The scan below is skipped until the earliest head is due
  int pending_count;
  longint next_due;

  // A random ID whose oldest read is due; the earliest one at fixed latency
  function automatic int pick();
    int candidates[$];
    int earliest;
    if (pending_count == 0 || cycle < next_due) return -1;
    earliest = -1;
    next_due = 64'h7fff_ffff_ffff_ffff;
    for (int id = 0; id < 256; id++) begin
      if (due_q[id].size() > 0 && due_q[id][0] <= cycle) begin
        candidates.push_back(id);
        if (earliest < 0 || due_q[id][0] < due_q[earliest][0]) earliest = id;
      end
      for (int i = 0; i < due_q[id].size(); i++) if (due_q[id][i] < next_due) next_due = due_q[id][i];
    end
    if (candidates.size() == 0) return -1;
    if (dram_fixed_latency) return earliest;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < 256; id++) begin
        due_q[id].delete();
        addr_q[id].delete();
      end
      pending_count = 0;
      next_due = 0;
      arready <= 0;
      rvalid <= 0;
      rlast <= 0;
    end else begin
      if (arvalid && arready) begin
        longint due;
        due = cycle + (dram_fixed_latency ? 300 :
                       $urandom_range(dram_latency_max, dram_latency_min));
        due_q[arid].push_back(due);
        if (pending_count == 0 || due < next_due) next_due = due;
        pending_count++;
        addr_q[arid].push_back(longint'(araddr));
        dram_reads[PORT]++;
        if (longint'(araddr) >= dram_watch_low && longint'(araddr) < dram_watch_high)
          dram_watch_reads++;
        note_progress();
      end
      if (PORT == dram_ar_hold_port && $urandom_range(99) < dram_ar_hold_pct) begin
        arready <= 0;
        dram_ar_held[PORT]++;
      end else begin
        arready <= dram_fixed_latency || ($urandom_range(99) < dram_arready_pct);
      end

      if (rvalid && !rready) dram_rready_low[PORT]++;
      if (rvalid && rready) note_progress();
      if (!rvalid || rready) begin
        int id_pick;
        bit gate_open;
        gate_open = dram_r_gate_period == 0 || (cycle % dram_r_gate_period) < dram_r_gate_open;
        id_pick = (gate_open && (dram_fixed_latency || $urandom_range(99) < dram_rvalid_pct)) ?
            pick() : -1;
        if (id_pick >= 0) begin
          bit [511:0] line;
          longint address;
          address = addr_q[id_pick][0] & ~longint'(63);
          kn_model_dram_line(index, address, line);
          if (line_set_bits.exists(address)) line |= line_set_bits[address];
          rvalid <= 1;
          rid <= 8'(id_pick);
          rlast <= 1;
          if (dram_error_line.exists(address)) begin
            rresp <= error_resp;
            rdata <= line;
            dram_error_reads++;
          end else begin
            rresp <= 2'b00;
            rdata <= line;
          end
          void'(due_q[id_pick].pop_front());
          pending_count--;
          void'(addr_q[id_pick].pop_front());
        end else begin
          rvalid <= 0;
          rlast <= 0;
        end
      end
    end
  end

endmodule

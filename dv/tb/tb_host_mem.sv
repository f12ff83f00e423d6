// Host memory: AXI4 slave, 256-bit, sparse, with random timing and injected errors
module tb_host_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         awvalid,
    output logic         awready,
    input  logic [63:0]  awaddr,
    input  logic [7:0]   awid,
    input  logic [7:0]   awlen,
    input  logic         wvalid,
    output logic         wready,
    input  logic [255:0] wdata,
    input  logic [31:0]  wstrb,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [7:0]   bid,
    output logic [1:0]   bresp,
    input  logic         arvalid,
    output logic         arready,
    input  logic [63:0]  araddr,
    input  logic [7:0]   arid,
    input  logic [7:0]   arlen,
    output logic         rvalid,
    input  logic         rready,
    output logic [255:0] rdata,
    output logic [7:0]   rid,
    output logic [1:0]   rresp,
    output logic         rlast
);
  import tb_pkg::*;

  // Contents by 32-byte beat, with the bytes written through the port
  bit [255:0] mem[longint];
  bit [31:0] written[longint];

  // Timing knobs, in percent and cycles
  int awready_pct = 80;
  int wready_pct = 80;
  int arready_pct = 80;
  int rvalid_pct = 85;
  int bvalid_pct = 85;
  int response_delay_max = 20;
  int error_response_delay = 0;

  // Write responses in the cycle after the last W beat, whatever bvalid_pct and the
  // response delay say. A response still waits while BVALID is held for an earlier one.
  bit b_next_cycle;
  longint b_next_cycle_responses;

  // Error injection: byte ranges [base, limit)
  longint read_error_base[$];
  longint read_error_limit[$];
  longint write_error_base[$];
  longint write_error_limit[$];

  // Read bursts that touch one of these byte ranges wait, with any later burst of their
  // ID, until the test releases the range. Empty by default.
  longint read_hold_base[$];
  longint read_hold_limit[$];

  // Bursts that were answered SLVERR, and every read burst seen
  longint failed_read_addr[$];
  int failed_read_beats[$];
  longint failed_write_addr[$];
  longint read_log_addr[$];
  int read_log_beats[$];

  // Legal write targets: [base, limit)
  longint region_base[$];
  longint region_limit[$];

  longint write_beats;
  longint position_writes;
  longint read_beats;

  // Pending writes
  longint aw_addr_q[$];
  int aw_id_q[$];
  int aw_len_q[$];
  bit [255:0] w_data_q[$];
  bit [31:0] w_strb_q[$];
  int w_beat;
  bit w_error;

  // Responses by ID, each with the cycle it may leave
  typedef struct {
    longint due;
    int id;
    bit [1:0] resp;
  } b_entry_t;
  b_entry_t b_pending[$];

  typedef struct {
    longint due;
    int id;
    longint addr;
    int beats;
  } r_entry_t;
  r_entry_t r_pending[$];

  bit r_active;
  r_entry_t r_current;
  int r_beat;
  bit r_error;

  initial begin
    awready = 0;
    wready = 0;
    bvalid = 0;
    bid = 0;
    bresp = 0;
    arready = 0;
    rvalid = 0;
    rdata = 0;
    rid = 0;
    rresp = 0;
    rlast = 0;
  end

  function automatic bit in_ranges(longint address, int bytes, ref longint base[$],
                                   ref longint limit[$]);
    foreach (base[i]) if (address < limit[i] && address + bytes > base[i]) return 1;
    return 0;
  endfunction

  function automatic bit in_region(longint address);
    foreach (region_base[i])
      if (address >= region_base[i] && address < region_limit[i]) return 1;
    return 0;
  endfunction

  // Testbench access to the contents
  function automatic void poke(longint address, bit [255:0] data);
    mem[address >>> 5] = data;
  endfunction

  function automatic bit [255:0] peek(longint address);
    if (mem.exists(address >>> 5)) return mem[address >>> 5];
    return '0;
  endfunction

  function automatic bit [31:0] peek_written(longint address);
    if (written.exists(address >>> 5)) return written[address >>> 5];
    return '0;
  endfunction

  function automatic void forget_written(longint address);
    written.delete(address >>> 5);
  endfunction

  function automatic bit [7:0] peek_byte(longint address);
    bit [255:0] beat = peek(address);
    return beat[8*(address & 31)+:8];
  endfunction

  function automatic void release_reads(longint base);
    for (int i = read_hold_base.size() - 1; i >= 0; i--)
      if (read_hold_base[i] == base) begin
        read_hold_base.delete(i);
        read_hold_limit.delete(i);
      end
  endfunction

  function automatic void clear_errors();
    read_error_base.delete();
    read_error_limit.delete();
    write_error_base.delete();
    write_error_limit.delete();
  endfunction

  function automatic void reset_state();
    aw_addr_q.delete();
    aw_id_q.delete();
    aw_len_q.delete();
    w_data_q.delete();
    w_strb_q.delete();
    b_pending.delete();
    r_pending.delete();
    w_beat = 0;
    w_error = 0;
    r_active = 0;
  endfunction

  // Apply one W beat to the oldest burst
  task automatic take_write_beat();
    longint address;
    bit [255:0] beat;
    bit [255:0] data;
    bit [31:0] strobe;
    b_entry_t entry;
    address = aw_addr_q[0] + 32 * w_beat;
    data = w_data_q.pop_front();
    strobe = w_strb_q.pop_front();
    write_beats++;
    if (in_ranges(address, 32, write_error_base, write_error_limit)) w_error = 1;
    if (!w_error) begin
      if (!in_region(address) && strobe != 0)
        fail($sformatf("host write outside every result area and completion ring: 0x%016h",
                       address));
      if ((peek_written(address) & strobe) != 0)
        fail($sformatf("host bytes written twice at 0x%016h, strobe %08h", address, strobe));
      if (strobe == 32'hffff_ffff && data[8*'h0F+:8] == 8'h02) position_writes++;
      beat = peek(address);
      for (int b = 0; b < 32; b++) if (strobe[b]) beat[8*b+:8] = data[8*b+:8];
      mem[address >>> 5] = beat;
      written[address >>> 5] = peek_written(address) | strobe;
    end else begin
      failed_write_addr.push_back(address);
    end
    w_beat++;
    if (w_beat > aw_len_q[0]) begin
      if (b_next_cycle) entry.due = cycle;
      else entry.due = cycle + $urandom_range(response_delay_max) +
          (w_error ? error_response_delay : 0);
      entry.id = aw_id_q[0];
      entry.resp = w_error ? 2'b10 : 2'b00;
      b_pending.push_back(entry);
      void'(aw_addr_q.pop_front());
      void'(aw_id_q.pop_front());
      void'(aw_len_q.pop_front());
      w_beat = 0;
      w_error = 0;
    end
  endtask

  // Oldest due entry of a randomly chosen ID; later entries of that ID wait
  function automatic int pick_b();
    int candidates[$];
    bit seen[int];
    foreach (b_pending[i]) begin
      if (!seen.exists(b_pending[i].id)) begin
        seen[b_pending[i].id] = 1;
        if (b_pending[i].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  function automatic int pick_r();
    int candidates[$];
    bit seen[int];
    foreach (r_pending[i]) begin
      if (!seen.exists(r_pending[i].id)) begin
        seen[r_pending[i].id] = 1;
        if (r_pending[i].due <= cycle &&
            !in_ranges(r_pending[i].addr, 32 * r_pending[i].beats, read_hold_base,
                       read_hold_limit))
          candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_state();
      awready <= 0;
      wready <= 0;
      bvalid <= 0;
      arready <= 0;
      rvalid <= 0;
      rlast <= 0;
    end else begin
      // Address and data intake
      if (awvalid && awready) begin
        aw_addr_q.push_back(awaddr);
        aw_id_q.push_back(awid);
        aw_len_q.push_back(awlen);
        note_progress();
      end
      if (wvalid && wready) begin
        w_data_q.push_back(wdata);
        w_strb_q.push_back(wstrb);
        note_progress();
      end
      while (aw_addr_q.size() > 0 && w_data_q.size() > 0) take_write_beat();
      if (arvalid && arready) begin
        r_entry_t entry;
        entry.due = cycle + $urandom_range(response_delay_max);
        entry.id = arid;
        entry.addr = araddr;
        entry.beats = arlen + 1;
        r_pending.push_back(entry);
        read_log_addr.push_back(araddr);
        read_log_beats.push_back(arlen + 1);
        note_progress();
      end
      awready <= ($urandom_range(99) < awready_pct);
      wready <= ($urandom_range(99) < wready_pct);
      arready <= ($urandom_range(99) < arready_pct);

      // Write responses
      if (bvalid && bready) begin
        bvalid <= 0;
        note_progress();
      end
      if (!bvalid || bready) begin
        int pick;
        pick = (b_next_cycle || $urandom_range(99) < bvalid_pct) ? pick_b() : -1;
        if (pick >= 0) begin
          if (b_next_cycle && b_pending[pick].due == cycle) b_next_cycle_responses++;
          bvalid <= 1;
          bid <= 8'(b_pending[pick].id);
          bresp <= b_pending[pick].resp;
          b_pending.delete(pick);
        end else begin
          bvalid <= 0;
        end
      end

      // Read data, one burst at a time, bursts of different IDs reordered
      if (rvalid && rready) begin
        note_progress();
        read_beats++;
        r_beat++;
        if (r_beat == r_current.beats) r_active = 0;
      end
      if (!rvalid || rready) begin
        if (!r_active) begin
          int pick;
          pick = pick_r();
          if (pick >= 0) begin
            r_current = r_pending[pick];
            r_pending.delete(pick);
            r_active = 1;
            r_beat = 0;
            r_error = in_ranges(r_current.addr, 32 * r_current.beats, read_error_base,
                                read_error_limit);
            if (r_error) begin
              failed_read_addr.push_back(r_current.addr);
              failed_read_beats.push_back(r_current.beats);
            end
          end
        end
        if (r_active && $urandom_range(99) < rvalid_pct) begin
          rvalid <= 1;
          rid <= 8'(r_current.id);
          rdata <= r_error ? '0 : peek(r_current.addr + 32 * r_beat);
          rresp <= r_error ? 2'b10 : 2'b00;
          rlast <= (r_beat == r_current.beats - 1);
        end else begin
          rvalid <= 0;
          rlast <= 0;
        end
      end
    end
  end

endmodule

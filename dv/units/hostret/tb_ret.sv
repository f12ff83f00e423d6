// kn_ret and kn_err test: epochs, placement, locate work, positions, completions
`include "kn_defs.vh"

`ifndef TB_EPOCHS
`define TB_EPOCHS 8
`endif

`ifndef TB_CONTEXTS
`define TB_CONTEXTS 4
`endif

`ifndef TB_CLUSTERS
`define TB_CLUSTERS 2
`endif

module tb_ret;

  localparam EPOCHS = `TB_EPOCHS;
  localparam CONTEXTS = `TB_CONTEXTS;
  localparam CTX_W = $clog2(CONTEXTS);
  localparam CLUSTERS = `TB_CLUSTERS;
  localparam SOURCES = CLUSTERS + 1;
  localparam BATCHES = (EPOCHS < 12) ? EPOCHS : 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle++;

  // Ring configuration, as the register file would drive it
  logic [63:0] cfg_cpl_base[16];
  logic [3:0] cfg_cpl_size[16];
  logic [15:0] cfg_cpl_cons[16];
  logic [16*64-1:0] cpl_base;
  logic [16*4-1:0] cpl_size_log2;
  logic [16*16-1:0] cpl_cons;
  wire [16*16-1:0] cpl_prod;
  logic [15:0] ring_clear = '0;
  logic [15:0] ring_abort_req = '0;

  always @* begin
    for (int q = 0; q < 16; q++) begin
      cpl_base[q*64+:64] = cfg_cpl_base[q];
      cpl_size_log2[q*4+:4] = cfg_cpl_size[q];
      cpl_cons[q*16+:16] = cfg_cpl_cons[q];
    end
  end

  // Allocation and setup
  wire [15:0] ring_credit;
  logic alloc_valid = 0;
  wire alloc_ready;
  logic [3:0] alloc_ring = 0;
  wire [6:0] alloc_epoch;
  logic ep_valid = 0;
  wire ep_ready;
  logic [6:0] ep_epoch;
  logic [3:0] ep_ring;
  logic [15:0] ep_seq;
  logic [63:0] ep_tag;
  logic [`KN_JOB_BYTE_W-1:0] ep_job;
  logic [12:0] ep_count;
  logic [63:0] ep_res_addr;
  logic [31:0] ep_res_size;
  logic [7:0] ep_status;

  // Summaries and records
  logic [SOURCES-1:0] sum_valid = '0;
  wire [SOURCES-1:0] sum_ready;
  logic [SOURCES*7-1:0] sum_epoch;
  logic [SOURCES*12-1:0] sum_read;
  logic [SOURCES*8-1:0] sum_status;
  logic [SOURCES*8-1:0] sum_flags;
  logic [SOURCES*120-1:0] sum_payload;
  logic [CLUSTERS*CTX_W-1:0] sum_ctx;
  logic [CLUSTERS-1:0] rec_valid = '0;
  wire [CLUSTERS-1:0] rec_ready;
  logic [CLUSTERS*7-1:0] rec_epoch;
  logic [CLUSTERS*256-1:0] rec_data;
  logic [CLUSTERS*CTX_W-1:0] rec_ctx;

  // Locate work and positions
  wire [CLUSTERS-1:0] loc_valid;
  logic [CLUSTERS-1:0] loc_ready = '0;
  wire [CLUSTERS*7-1:0] loc_epoch;
  wire [CLUSTERS*4-1:0] loc_ring;
  wire [CLUSTERS*12-1:0] loc_read;
  wire [CLUSTERS*40-1:0] loc_k;
  wire [CLUSTERS*40-1:0] loc_s;
  wire [CLUSTERS*10-1:0] loc_count;
  wire [CLUSTERS-1:0] loc_capped;
  wire [CLUSTERS*9-1:0] loc_len;
  wire [CLUSTERS*27-1:0] loc_slot;
  logic [CLUSTERS-1:0] walk_done = '0;
  logic pos_valid = 0;
  wire pos_ready;
  logic [6:0] pos_epoch;
  logic [26:0] pos_slot;
  logic [255:0] pos_data;

  // Host writes
  wire wr_valid;
  logic wr_ready = 0;
  wire [63:0] wr_addr;
  wire [255:0] wr_data;
  wire [31:0] wr_strb;
  wire [6:0] wr_epoch;
  logic ack_valid = 0;
  logic [6:0] ack_epoch;
  logic ack_error;

  // Ring state
  wire [15:0] ring_drop, ring_open, irq_cpl_event, ring_stop, ring_abort_active, ring_abort_done;
  wire [15:0] ring_fault, irq_err_event;
  wire [16*8-1:0] ring_error;
  wire ret_err_valid;
  wire [3:0] ret_err_ring;
  wire [7:0] ret_err_code;
  wire ret_rerr_valid;
  wire [3:0] ret_rerr_ring;
  wire [7:0] ret_rerr_code;
  wire busy;

  kn_ret #(
      .CLUSTERS(CLUSTERS),
      .CONTEXTS(CONTEXTS),
      .EPOCHS  (EPOCHS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cpl_base     (cpl_base),
      .cpl_size_log2(cpl_size_log2),
      .cpl_cons     (cpl_cons),
      .cpl_prod     (cpl_prod),
      .ring_credit  (ring_credit),
      .s_alloc_valid(alloc_valid),
      .s_alloc_ready(alloc_ready),
      .s_alloc_ring (alloc_ring),
      .s_alloc_epoch(alloc_epoch),
      .s_ep_valid   (ep_valid),
      .s_ep_ready   (ep_ready),
      .s_ep_epoch   (ep_epoch),
      .s_ep_ring    (ep_ring),
      .s_ep_seq     (ep_seq),
      .s_ep_tag     (ep_tag),
      .s_ep_job     (ep_job),
      .s_ep_count   (ep_count),
      .s_ep_res_addr(ep_res_addr),
      .s_ep_res_size(ep_res_size),
      .s_ep_status  (ep_status),
      .s_sum_valid  (sum_valid),
      .s_sum_ready  (sum_ready),
      .s_sum_epoch  (sum_epoch),
      .s_sum_read   (sum_read),
      .s_sum_status (sum_status),
      .s_sum_flags  (sum_flags),
      .s_sum_payload(sum_payload),
      .s_sum_ctx    (sum_ctx),
      .s_rec_valid  (rec_valid),
      .s_rec_ready  (rec_ready),
      .s_rec_epoch  (rec_epoch),
      .s_rec_data   (rec_data),
      .s_rec_ctx    (rec_ctx),
      .m_loc_valid  (loc_valid),
      .m_loc_ready  (loc_ready),
      .m_loc_epoch  (loc_epoch),
      .m_loc_ring   (loc_ring),
      .m_loc_read   (loc_read),
      .m_loc_k      (loc_k),
      .m_loc_s      (loc_s),
      .m_loc_count  (loc_count),
      .m_loc_capped (loc_capped),
      .m_loc_len    (loc_len),
      .m_loc_slot   (loc_slot),
      .walk_done    (walk_done),
      .s_pos_valid  (pos_valid),
      .s_pos_ready  (pos_ready),
      .s_pos_epoch  (pos_epoch),
      .s_pos_slot   (pos_slot),
      .s_pos_data   (pos_data),
      .m_wr_valid   (wr_valid),
      .m_wr_ready   (wr_ready),
      .m_wr_addr    (wr_addr),
      .m_wr_data    (wr_data),
      .m_wr_strb    (wr_strb),
      .m_wr_epoch   (wr_epoch),
      .s_ack_valid  (ack_valid),
      .s_ack_epoch  (ack_epoch),
      .s_ack_error  (ack_error),
      .ring_drop    (ring_drop),
      .ring_clear   (ring_clear),
      .ring_open    (ring_open),
      .irq_cpl_event(irq_cpl_event),
      .m_rerr_valid (ret_rerr_valid),
      .m_rerr_ring  (ret_rerr_ring),
      .m_rerr_code  (ret_rerr_code),
      .m_err_valid  (ret_err_valid),
      .m_err_ring   (ret_err_ring),
      .m_err_code   (ret_err_code),
      .busy         (busy)
  );

  kn_err #(
      .SOURCES(3)
  ) err (
      .clk              (clk),
      .rst_n            (rst_n),
      .ring_enable      (16'hffff),
      .ring_abort_req   (ring_abort_req),
      .ring_clear       (ring_clear),
      .ring_open        (ring_open),
      .ring_fetching    (16'h0),
      .s_err_valid      ({ret_err_valid, ret_rerr_valid, 1'b0}),
      .s_err_ring       ({ret_err_ring, ret_rerr_ring, 4'h0}),
      .s_err_code       ({ret_err_code, ret_rerr_code, 8'h00}),
      .ring_stop        (ring_stop),
      .ring_drop        (ring_drop),
      .ring_abort_active(ring_abort_active),
      .ring_abort_done  (ring_abort_done),
      .ring_fault       (ring_fault),
      .ring_error       (ring_error),
      .irq_err_event    (irq_err_event)
  );

  // Context table forwarding in the placement pipeline, counted where stage B
  // takes an entry from the item in stage C or from the last write
  int forwarded_from_c = 0;
  int forwarded_from_last = 0;
  int failed_from_last = 0;

  always @(posedge clk) begin
    if (rst_n && dut.place.b_valid_reg && dut.place.b_table_reg) begin
      if (dut.place.b_ahead_c_reg) forwarded_from_c++;
      if (dut.place.b_ahead_last_reg) forwarded_from_last++;
      if (dut.place.b_ahead_last_reg && !dut.place.b_ahead_c_reg && dut.place.b_failed)
        failed_from_last++;
    end
  end

  // Summaries that reach stage B right behind an item of their own context
  int summary_behind_record = 0;
  int summary_behind_failed = 0;
  int summary_behind_summary = 0;

  always @(posedge clk) begin
    if (rst_n && dut.place.b_valid_reg && !dut.place.b_rec_reg && dut.place.b_table_reg &&
        dut.place.b_ahead_c_reg) begin
      if (dut.place.c_rec_reg) summary_behind_record++;
      if (dut.place.c_rec_reg && dut.place.c_failed_reg) summary_behind_failed++;
      if (!dut.place.c_rec_reg) summary_behind_summary++;
    end
  end

  // A record leaving stage C and a position counted in the same cycle, of
  // one epoch
  int record_with_position = 0;

  always @(posedge clk) begin
    if (rst_n && dut.place.c_rec_valid_reg && dut.positions.p2_valid_reg &&
        dut.place.c_epoch_reg == dut.positions.p2_epoch_reg)
      record_with_position++;
  end

  // Count updates beside reservations: a count read in the cycle stage C
  // writes the same epoch's room row, and an update that settles its epoch
  // with its count read beside another epoch's row write. Also the shortest
  // time from an epoch's last count update to its next setup, the cycles
  // with the drop queue full, and the longest wait of a dropped position.
  int read_beside_own_row = 0;
  int settle_beside_other_row = 0;
  logic [1:0] row_write_history = '0;
  logic [6:0] row_epoch_history[2];
  longint last_update_cycle[128];
  longint setup_gap_least = 1000000;
  int drops_full_cycles = 0;
  int drop_wait_longest = 0;
  int drop_wait = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      row_write_history = '0;
      foreach (last_update_cycle[e]) last_update_cycle[e] = -1000000;
      drop_wait = 0;
    end else begin
      if (dut.count_valid && dut.place.c_rec_valid_reg &&
          dut.count_epoch == dut.place.c_room_epoch_reg)
        read_beside_own_row++;
      if (dut.epochs.c2_valid_reg && dut.epochs.c2_done_reg == dut.epochs.c2_owed_reg &&
          row_write_history[1] && row_epoch_history[1] != 7'(dut.epochs.c2_epoch_reg))
        settle_beside_other_row++;
      row_write_history = {row_write_history[0], dut.place.c_rec_valid_reg};
      row_epoch_history[1] = row_epoch_history[0];
      row_epoch_history[0] = 7'(dut.place.c_room_epoch_reg);
      if (dut.ep_fire && cycle - last_update_cycle[dut.ep_epoch] < setup_gap_least)
        setup_gap_least = cycle - last_update_cycle[dut.ep_epoch];
      if (dut.epochs.c2_valid_reg) last_update_cycle[dut.epochs.c2_epoch_reg] = cycle;
      if (dut.drops_queued == 8) drops_full_cycles++;
      if (dut.epochs.drop_valid && !dut.epochs.take_drop) begin
        drop_wait++;
        if (drop_wait > drop_wait_longest) drop_wait_longest = drop_wait;
      end else drop_wait = 0;
    end
  end

  task automatic check(input string what, input logic [63:0] got, input logic [63:0] expected);
    if (got !== expected) begin
      errors++;
      $display("ERROR %s: got %h, expected %h (cycle %0d)", what, got, expected, cycle);
    end
  endtask

  // Host memory: strobed writes, responses after a random delay, in order
  // per AWID, failing for the beats listed in bad_beat
  logic [7:0] memory[logic [63:0]];
  bit bad_beat[logic [63:0]];
  int write_ready_percent = 70;
  int writes_seen[logic [63:0]];

  typedef struct {
    logic [6:0] epoch;
    logic error;
    longint due;
  } ack_t;
  ack_t acks[$];

  // A completion record is written only after every data write of its
  // batch has been answered, and no data write of the batch follows it
  int ack_delay_max = 40;
  bit ack_at_once = 0;
  bit epoch_closed[128];

  // An epoch's slots taken and pending sum, read from the design's row and
  // count RAMs: reads plus slots taken, less the responses and dropped
  // positions counted since setup
  function automatic logic [26:0] design_records(input logic [6:0] epoch);
    return dut.place.rooms.count_ram.g_array.memory[epoch][26:0];
  endfunction

  function automatic logic [27:0] design_pending(input logic [6:0] epoch);
    logic [66:0] row = dut.place.rooms.count_ram.g_array.memory[epoch];
    logic [27:0] done = dut.epochs.counted_reg[epoch] ?
        dut.epochs.done_ram.g_array.memory[epoch] : 28'd0;
    return 28'(row[66:54]) + 28'(row[26:0]) - done;
  endfunction

  function automatic bit completion_slot(input logic [63:0] addr);
    for (int q = 0; q < 16; q++)
    if (addr >= cfg_cpl_base[q] && addr < cfg_cpl_base[q] + (64'd32 << cfg_cpl_size[q])) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && wr_valid && wr_ready) begin
      automatic logic [63:0] beat = {wr_addr[63:5], 5'd0};
      automatic bit fail = bad_beat.exists(beat);
      automatic ack_t entry;
      if (completion_slot(beat)) begin
        if (ack_valid && ack_epoch == wr_epoch) begin
          errors++;
          $display("ERROR completion of epoch %0d written as its last data response arrives (cycle %0d)",
                   wr_epoch, cycle);
        end
        foreach (acks[i]) begin
          if (acks[i].epoch == wr_epoch) begin
            errors++;
            $display(
                "ERROR completion of epoch %0d written before its data was answered (cycle %0d)",
                wr_epoch, cycle);
            break;
          end
        end
        epoch_closed[wr_epoch] = 1;
      end else if (epoch_closed[wr_epoch]) begin
        errors++;
        $display("ERROR data write %h of epoch %0d after its completion (cycle %0d)", wr_addr,
                 wr_epoch, cycle);
      end
      if (wr_addr[4:0] != 5'd0) begin
        errors++;
        $display("ERROR write address %h not 32-byte aligned", wr_addr);
      end
      if (!fail) begin
        for (int b = 0; b < 32; b++) if (wr_strb[b]) memory[beat+b] = wr_data[8*b+:8];
      end
      if ($test$plusargs("trace"))
        $display("cycle %0d write %h epoch %0d strb %h", cycle, wr_addr, wr_epoch, wr_strb);
      if (writes_seen.exists(beat)) writes_seen[beat]++;
      else writes_seen[beat] = 1;
      entry.epoch = wr_epoch;
      entry.error = fail;
      entry.due   = cycle + $urandom_range(3, ack_delay_max);
      if (!ack_at_once) acks.push_back(entry);
    end
  end

  // With ack_at_once every write is answered in the cycle after its
  // handshake, the earliest AXI allows; responses queued before wait for a
  // cycle without a write
  int quick_acks = 0;

  always @(posedge clk) begin
    wr_ready  <= rst_n && ($urandom_range(99) < write_ready_percent);
    ack_valid <= 1'b0;
    if (rst_n && ack_at_once && wr_valid && wr_ready) begin
      ack_valid <= 1'b1;
      ack_epoch <= wr_epoch;
      ack_error <= bad_beat.exists({wr_addr[63:5], 5'd0});
      quick_acks++;
    end else if (rst_n) begin
      for (int i = 0; i < acks.size(); i++) begin
        automatic bit older = 0;
        for (int j = 0; j < i; j++) if (acks[j].epoch == acks[i].epoch) older = 1;
        if (!older && acks[i].due <= cycle) begin
          ack_valid <= 1'b1;
          ack_epoch <= acks[i].epoch;
          ack_error <= acks[i].error;
          acks.delete(i);
          break;
        end
      end
    end
  end

  // Unwritten bytes read as X, which a two-state simulator cannot show, so
  // tests of a beat left unwritten ask the memory itself
  function automatic bit beat_written(input logic [63:0] addr);
    for (int b = 0; b < 32; b++) if (!memory.exists(addr + b)) return 0;
    return 1;
  endfunction

  function automatic logic [255:0] read_beat(input logic [63:0] addr);
    logic [255:0] value;
    for (int b = 0; b < 32; b++) value[8*b+:8] = memory.exists(addr + b) ? memory[addr+b] : 8'hxx;
    return value;
  endfunction

  // Batches, their expected completion records and the reference of the
  // record stream: room in slots, the next free slot, and per read the SMEM
  // records written, positions reserved and whether a reservation failed
  typedef struct {
    int ring;
    logic [6:0] epoch;
    logic [15:0] seq;
    logic [63:0] tag;
    logic [`KN_JOB_BYTE_W-1:0] job;
    int count;
    logic [63:0] res_addr;
    int res_size;
    logic [7:0] status;
    int ok;
    int other;
    int records;
    int room;
    bit drop_positions;
  } batch_t;

  typedef struct {
    int slot;
    logic [255:0] data;
    bit written;
  } placed_t;

  batch_t batches[$];
  int read_smems[int];
  int read_positions[int];
  bit read_failed[int];
  placed_t placed[int][$];
  int expected_order[16][$];
  int seq_next[16];
  int completions[16];
  int irq_cpl_count[16];
  int irq_err_count[16];
  logic [15:0] last_prod[16];
  bit auto_consume[16];
  logic [63:0] next_area = 64'h0000_0020_0000_0000;

  function automatic int read_key(input int index, input int read);
    return index * 4096 + read;
  endfunction

  function automatic logic [63:0] record_base(input int index);
    return batches[index].res_addr + ((16 * batches[index].count + 31) / 32) * 32;
  endfunction

  // Completion monitor: each CPL_PROD step is checked against the oldest batch
  always @(posedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < 16; q++) begin
        automatic logic [15:0] prod = cpl_prod[q*16+:16];
        if (irq_cpl_event[q]) irq_cpl_count[q]++;
        if (irq_err_event[q]) irq_err_count[q]++;
        if (ring_clear[q]) last_prod[q] = 16'd0;
        else if (prod != last_prod[q]) begin
          automatic logic [ 15:0] mask = (16'd1 << cfg_cpl_size[q]) - 1;
          automatic logic [ 63:0] slot = cfg_cpl_base[q] + 32 * (last_prod[q] & mask);
          automatic logic [255:0] record = read_beat(slot);
          if (prod != last_prod[q] + 1) begin
            errors++;
            $display("ERROR ring %0d CPL_PROD jumped from %0d to %0d", q, last_prod[q], prod);
          end
          if (expected_order[q].size() == 0) begin
            errors++;
            $display("ERROR ring %0d completion with no batch open", q);
          end else begin
            automatic batch_t b = batches[expected_order[q].pop_front()];
            check($sformatf("ring %0d completion tag", q), record[63:0], b.tag);
            check($sformatf("ring %0d completion seq", q), record[79:64], b.seq);
            check($sformatf("ring %0d completion status", q), record[87:80], b.status);
            check($sformatf("ring %0d completion job", q), record[95:88], b.job);
            check($sformatf("ring %0d completion records", q), record[127:96], b.records);
            check($sformatf("ring %0d completion ok", q), record[143:128], b.ok);
            check($sformatf("ring %0d completion other", q), record[159:144], b.other);
            check($sformatf("ring %0d completion reserved", q), record[255:160], 96'd0);
          end
          completions[q]++;
          last_prod[q] = prod;
          if (auto_consume[q]) cfg_cpl_cons[q] <= prod;
        end
      end
    end
  end

  // Settled bits against the bench's own count of each epoch's work: the
  // batch's reads and the slots its records reserved, less its data
  // responses and dropped positions. Slots are counted as the bench places a
  // record, responses and drops at their handshakes, so the count never lags
  // the design's, and an epoch must never show settled with work left.
  bit model_open[128];
  int model_batch[128];
  int model_reads[128];
  int model_done[128];
  int settled_seen = 0;

  function automatic int model_pending(input int epoch);
    return model_reads[epoch] + batches[model_batch[epoch]].records - model_done[epoch];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (model_open[e]) model_open[e] = 0;
    end else begin
      if (ack_valid && model_open[ack_epoch] && !epoch_closed[ack_epoch]) model_done[ack_epoch]++;
      for (int e = 0; e < EPOCHS; e++) begin
        if (model_open[e] && dut.settled[e]) begin
          settled_seen++;
          if (model_pending(e) != 0) begin
            errors++;
            $display("ERROR epoch %0d settled with %0d left of batch %0d (cycle %0d)", e,
                     model_pending(e), model_batch[e], cycle);
            model_open[e] = 0;
          end
        end
      end
    end
  end

  // Epoch allocation and setup, as the DMA and the read decoder drive them

  // A valid is dropped half a cycle after its handshake, unless the next call
  // has raised it again. Under Verilator the nonblocking writes of one process
  // take effect in the order they are written, not run, so a drop in the task
  // would win over the raise by a call right after it in a loop.
  bit alloc_taken = 1'b0;

  always @(negedge clk) begin
    if (alloc_taken) begin
      alloc_valid <= 1'b0;
      alloc_taken = 1'b0;
    end
  end

  task automatic allocate(input int ring, output int index, input int count,
                          input logic [`KN_JOB_BYTE_W-1:0] job, input int record_space = 0);
    batch_t b;
    alloc_valid <= 1'b1;
    alloc_taken = 1'b0;
    alloc_ring  <= ring;
    do @(posedge clk); while (!alloc_ready);
    alloc_taken = 1'b1;
    b.ring = ring;
    b.epoch = alloc_epoch;
    epoch_closed[alloc_epoch] = 0;
    model_open[alloc_epoch] = 0;
    b.seq = seq_next[ring]++;
    b.tag = {$urandom(), $urandom()};
    b.job = job;
    b.count = count;
    b.res_addr = next_area;
    b.res_size = ((16 * count + 31) / 32) * 32 + 32 * record_space;
    next_area += 64'h1_0000;
    b.status = `KN_ST_OK;
    b.ok = 0;
    b.other = 0;
    b.records = 0;
    b.room = record_space;
    b.drop_positions = 0;
    index = batches.size();
    batches.push_back(b);
    expected_order[ring].push_back(index);
  endtask

  // ep_valid drops the same way as alloc_valid
  bit ep_taken = 1'b0;

  always @(negedge clk) begin
    if (ep_taken) begin
      ep_valid <= 1'b0;
      ep_taken = 1'b0;
    end
  end

  task automatic setup(input int index, input logic [7:0] status = `KN_ST_OK);
    batch_t b = batches[index];
    ep_valid    <= 1'b1;
    ep_taken = 1'b0;
    ep_epoch    <= b.epoch;
    ep_ring     <= b.ring;
    ep_seq      <= b.seq;
    ep_tag      <= b.tag;
    ep_job      <= b.job;
    ep_count    <= b.count;
    ep_res_addr <= b.res_addr;
    ep_res_size <= b.res_size;
    ep_status   <= status;
    do @(posedge clk); while (!ep_ready);
    ep_taken = 1'b1;
    model_open[b.epoch]  = 1;
    model_batch[b.epoch] = index;
    model_reads[b.epoch] = (status == `KN_ST_OK) ? b.count : 0;
    model_done[b.epoch]  = 0;
    if (status != `KN_ST_OK) begin
      batches[index].status = status;
      batches[index].room   = 0;
    end
  endtask

  // Contexts: a read holds one context of one cluster from its first record
  // until its summary is taken, as in a cluster
  int read_cluster[int];
  int read_ctx[int];
  int read_pending[int];
  int ctx_owner[CLUSTERS][CONTEXTS];
  int ctx_successor[CLUSTERS][CONTEXTS];

  // A follower takes the context in the cycle its owner's summary is taken
  task automatic bind_read(input int index, input int read, input int cluster, input int ctx = -1,
                           input bit follow = 0);
    int key = read_key(index, read);
    if (read_cluster.exists(key)) return;
    if (follow && ctx >= 0 && ctx_owner[cluster][ctx] >= 0 && ctx_successor[cluster][ctx] < 0) begin
      ctx_successor[cluster][ctx] = key;
      read_cluster[key] = cluster;
      read_ctx[key] = ctx;
      read_pending[key] = 0;
      return;
    end
    forever begin
      int free[$];
      for (int x = 0; x < CONTEXTS; x++)
      if (ctx_owner[cluster][x] < 0 && ctx_successor[cluster][x] < 0 && (ctx < 0 || ctx == x))
        free.push_back(x);
      if (free.size() != 0) begin
        free.shuffle();
        ctx_owner[cluster][free[0]] = key;
        read_cluster[key] = cluster;
        read_ctx[key] = free[0];
        read_pending[key] = 0;
        return;
      end
      @(posedge clk);
    end
  endtask

  task automatic forget_contexts;
    read_cluster.delete();
    read_ctx.delete();
    read_pending.delete();
    for (int c = 0; c < CLUSTERS; c++) begin
      for (int x = 0; x < CONTEXTS; x++) begin
        ctx_owner[c][x] = -1;
        ctx_successor[c][x] = -1;
      end
    end
  endtask

  // Summary and record sources with random gaps; gap_percent 0 offers the
  // next item in the cycle after a handshake
  typedef struct {
    int batch;
    int read;
    int ctx;
    logic [7:0] status;
    logic [7:0] flags;
    logic [119:0] payload;
  } summary_t;
  summary_t sum_queue[SOURCES][$];
  summary_t sums_sent[$];
  int gap_percent = 40;

  typedef struct {
    int batch;
    int read;
    int ctx;
    bit expect_drop;
    logic [255:0] data;
  } record_t;
  record_t rec_queue[CLUSTERS][$];

  // Locate work expected per cluster, and walks waiting to come back
  typedef struct {
    int batch;
    logic [6:0] epoch;
    logic [3:0] ring;
    logic [11:0] read;
    logic [39:0] k;
    logic [39:0] s;
    logic [9:0] count;
    logic capped;
    logic [8:0] len;
    logic [26:0] slot;
  } work_t;
  work_t work_pending[$];
  work_t work_expected[CLUSTERS][$];

  typedef struct {
    int batch;
    int cluster;
    logic [6:0] epoch;
    logic [26:0] slot;
    logic [255:0] data;
    bit held;
    longint due;
  } walk_t;
  walk_t walks[$];
  bit hold_walks = 0;
  int walk_delay = 60;
  int loc_ready_percent = 70;
  bit [CLUSTERS-1:0] loc_hold = '0;
  int positions_taken = 0;
  logic [7:0] position_status_next = `KN_ST_OK;

  // Cover counts of the forwarding cases
  int back_to_back_records = 0;
  int summary_after_record = 0;
  int clear_then_record = 0;
  longint last_record_cycle[CLUSTERS][CONTEXTS];
  longint last_summary_cycle[CLUSTERS][CONTEXTS];

  // Locate work balance against a model of the walks outstanding per
  // cluster. Each item handed out must go to a cluster with the fewest in
  // the cycle before, the first such at or after the cluster past the last
  // one chosen, two cycles without a handoff must follow each one, and the
  // counts must match in every cycle. A finished walk and a handoff each
  // reach the count a cycle after their own.
  localparam WORK_COUNT_LO = 37;
  int model_outstanding[CLUSTERS];
  int model_before[CLUSTERS];
  int model_now[CLUSTERS];
  bit model_handed_last = 0;
  bit model_handed_before = 0;
  int model_add[CLUSTERS];
  int model_add_next[CLUSTERS];
  logic [CLUSTERS-1:0] model_done_last = '0;
  int model_next = 0;
  int handed_fewest = 0;
  int handed_tied = 0;
  int handed_while_full = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (model_outstanding[c]) model_outstanding[c] = 0;
      foreach (model_before[c]) model_before[c] = 0;
      model_handed_last = 0;
      model_handed_before = 0;
      foreach (model_add[c]) model_add[c] = 0;
      model_done_last = '0;
      model_next = 0;
    end else begin
      automatic int least = model_before[0];
      automatic int tied = 0;
      for (int c = 0; c < CLUSTERS; c++) begin
        if (dut.locate.outstanding[c*20+:20] != 20'(model_outstanding[c]))
          check($sformatf("cluster %0d walks outstanding", c), dut.locate.outstanding[c*20+:20],
                model_outstanding[c]);
        if (model_before[c] < least) least = model_before[c];
      end
      foreach (model_before[c]) if (model_before[c] == least) tied++;
      if (dut.locate.head_take && (model_handed_last || model_handed_before)) begin
        errors++;
        $display("ERROR locate work handed out within two cycles of the last (cycle %0d)", cycle);
      end
      model_handed_before = model_handed_last;
      model_handed_last = dut.locate.head_take;
      model_now = model_outstanding;
      foreach (model_add_next[c]) model_add_next[c] = 0;
      if (dut.locate.head_take) begin
        automatic int chosen = -1;
        automatic int expected = -1;
        automatic int found = -1;
        automatic logic [149:0] head = dut.locate.head_work;
        for (int c = 0; c < CLUSTERS; c++) if (dut.locate.hand[c]) chosen = c;
        for (int k = 0; k < CLUSTERS; k++)
          if (expected < 0 && model_before[(model_next + k) % CLUSTERS] == least)
            expected = (model_next + k) % CLUSTERS;
        check("locate work handed to the cluster with the fewest walks", chosen, expected);
        if (tied > 1) handed_tied++;
        else handed_fewest++;
        for (int c = 0; c < CLUSTERS; c++)
          if (c != chosen && !dut.locate.room[c]) begin
            handed_while_full++;
            break;
          end
        foreach (work_pending[i])
          if (found < 0 && work_pending[i].epoch == head[149:143] && work_pending[i].slot == head[26:0])
            found = i;
        if (found < 0) begin
          errors++;
          $display("ERROR locate work for epoch %0d slot %0d not expected (cycle %0d)",
                   head[149:143], head[26:0], cycle);
        end else if (chosen >= 0) begin
          work_expected[chosen].push_back(work_pending[found]);
          work_pending.delete(found);
        end
        if (chosen >= 0) begin
          model_next = (chosen + 1) % CLUSTERS;
          model_add_next[chosen] = int'(head[WORK_COUNT_LO+:10]);
        end
      end
      model_before = model_now;
      foreach (model_outstanding[c])
        model_outstanding[c] += model_add[c] - int'(model_done_last[c]);
      model_add = model_add_next;
      model_done_last = walk_done;
    end
  end

  // Reference placement of one record as it is taken
  task automatic place_record(input int cluster, input record_t item);
    int key = read_key(item.batch, item.read);
    int positions = (batches[item.batch].job == `KN_JOB_LOCATE) ? int'(item.data[191:176]) : 0;
    int need = 1 + positions;
    placed_t entry;
    if (item.expect_drop || (read_failed.exists(key) && read_failed[key])) return;
    if (batches[item.batch].room < need) begin
      read_failed[key] = 1;
      return;
    end
    entry.slot = batches[item.batch].records;
    entry.data = item.data;
    entry.written = 1;
    placed[item.batch].push_back(entry);
    batches[item.batch].records += need;
    batches[item.batch].room -= need;
    read_smems[key] = (read_smems.exists(key) ? read_smems[key] : 0) + 1;
    read_positions[key] = (read_positions.exists(key) ? read_positions[key] : 0) + positions;
    if (positions != 0) begin
      work_t work;
      work.batch = item.batch;
      work.epoch = batches[item.batch].epoch;
      work.ring = 4'(batches[item.batch].ring);
      work.read = item.data[139:128];
      work.k = item.data[39:0];
      work.s = item.data[119:80];
      work.count = item.data[185:176];
      work.capped = item.data[194];
      work.len = 9'(item.data[175:160] - item.data[159:144]);
      work.slot = 27'(entry.slot + 1);
      work_pending.push_back(work);
    end
  endtask

  // Records are placed in the order the pipeline selects them, which among
  // clusters need not be the order they were taken in
  record_t in_slot[CLUSTERS][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (in_slot[c]) in_slot[c].delete();
    end else if (dut.place.select_fire) begin
      for (int c = 0; c < CLUSTERS; c++)
        if (dut.place.grant[c]) begin
          if (in_slot[c].size() == 0) begin
            errors++;
            $display("ERROR cluster %0d record selected from an empty slot (cycle %0d)", c, cycle);
          end else place_record(c, in_slot[c].pop_front());
        end
    end
  end

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_cluster
    initial begin
      forever begin
        @(posedge clk);
        // Records first, so that a summary can follow its last record at once
        if (rec_valid[c] && rec_ready[c]) begin
          automatic record_t item = rec_queue[c].pop_front();
          automatic int key = read_key(item.batch, item.read);
          read_pending[key]--;
          if (last_record_cycle[c][item.ctx] == cycle - 1) back_to_back_records++;
          if (last_summary_cycle[c][item.ctx] == cycle - 1) clear_then_record++;
          last_record_cycle[c][item.ctx] = cycle;
          in_slot[c].push_back(item);
          rec_valid[c] <= 1'b0;
        end
        if (sum_valid[c] && sum_ready[c]) begin
          automatic summary_t item = sum_queue[c].pop_front();
          if (last_record_cycle[c][item.ctx] == cycle - 1) summary_after_record++;
          last_summary_cycle[c][item.ctx] = cycle;
          ctx_owner[c][item.ctx] = ctx_successor[c][item.ctx];
          ctx_successor[c][item.ctx] = -1;
          read_cluster.delete(read_key(item.batch, item.read));
          sums_sent.push_back(item);
          sum_valid[c] <= 1'b0;
        end
        if ((!rec_valid[c] || rec_ready[c]) && rec_queue[c].size() != 0 &&
            ctx_owner[c][rec_queue[c][0].ctx] == read_key(
                rec_queue[c][0].batch, rec_queue[c][0].read
            ) && $urandom_range(
                99
            ) >= gap_percent) begin
          rec_valid[c] <= 1'b1;
          rec_epoch[c*7+:7] <= batches[rec_queue[c][0].batch].epoch;
          rec_data[c*256+:256] <= rec_queue[c][0].data;
          rec_ctx[c*CTX_W+:CTX_W] <= CTX_W'(rec_queue[c][0].ctx);
        end
        if ((!sum_valid[c] || sum_ready[c]) && sum_queue[c].size() != 0 && read_pending[read_key(
                sum_queue[c][0].batch, sum_queue[c][0].read
            )] == 0 && $urandom_range(
                99
            ) >= gap_percent) begin
          sum_valid[c] <= 1'b1;
          sum_epoch[c*7+:7] <= batches[sum_queue[c][0].batch].epoch;
          sum_read[c*12+:12] <= sum_queue[c][0].read;
          sum_status[c*8+:8] <= sum_queue[c][0].status;
          sum_flags[c*8+:8] <= sum_queue[c][0].flags;
          sum_payload[c*120+:120] <= sum_queue[c][0].payload;
          sum_ctx[c*CTX_W+:CTX_W] <= CTX_W'(sum_queue[c][0].ctx);
        end
      end
    end

    // Walk engine: take work, check it, and start its walks
    initial begin
      forever begin
        @(posedge clk);
        if (loc_valid[c] && loc_ready[c]) begin
          if (work_expected[c].size() == 0) begin
            errors++;
            $display("ERROR cluster %0d locate work with none expected (cycle %0d)", c, cycle);
          end else begin
            automatic work_t w = work_expected[c].pop_front();
            check($sformatf("cluster %0d work epoch", c), loc_epoch[c*7+:7], w.epoch);
            check($sformatf("cluster %0d work ring", c), loc_ring[c*4+:4], w.ring);
            check($sformatf("cluster %0d work read", c), loc_read[c*12+:12], w.read);
            check($sformatf("cluster %0d work k", c), loc_k[c*40+:40], w.k);
            check($sformatf("cluster %0d work s", c), loc_s[c*40+:40], w.s);
            check($sformatf("cluster %0d work count", c), loc_count[c*10+:10], w.count);
            check($sformatf("cluster %0d work capped", c), loc_capped[c], w.capped);
            check($sformatf("cluster %0d work len", c), loc_len[c*9+:9], w.len);
            check($sformatf("cluster %0d work slot", c), loc_slot[c*27+:27], w.slot);
            for (int j = 0; j < int'(w.count); j++) begin
              automatic walk_t walk;
              walk.batch = w.batch;
              walk.cluster = c;
              walk.epoch = w.epoch;
              walk.slot = 27'(w.slot + j);
              walk.data = {
                $urandom(),
                $urandom(),
                $urandom(),
                $urandom(),
                $urandom(),
                $urandom(),
                $urandom(),
                $urandom()
              };
              walk.data[127:120] = `KN_REC_TYPE_POS;
              walk.data[103:96] = position_status_next;
              walk.data[143:128] = 16'(w.read);
              walk.held = hold_walks;
              walk.due = cycle + $urandom_range(0, walk_delay);
              walks.push_back(walk);
            end
          end
        end
        loc_ready[c] <= rst_n && !loc_hold[c] && ($urandom_range(99) < loc_ready_percent);
      end
    end
  end

  // The read decoder's summaries carry no context
  initial begin
    forever begin
      @(posedge clk);
      if (sum_valid[CLUSTERS] && sum_ready[CLUSTERS]) begin
        sums_sent.push_back(sum_queue[CLUSTERS].pop_front());
        sum_valid[CLUSTERS] <= 1'b0;
      end
      if ((!sum_valid[CLUSTERS] || sum_ready[CLUSTERS]) && sum_queue[CLUSTERS].size() != 0 &&
          $urandom_range(
              99
          ) >= gap_percent) begin
        sum_valid[CLUSTERS] <= 1'b1;
        sum_epoch[CLUSTERS*7+:7] <= batches[sum_queue[CLUSTERS][0].batch].epoch;
        sum_read[CLUSTERS*12+:12] <= sum_queue[CLUSTERS][0].read;
        sum_status[CLUSTERS*8+:8] <= sum_queue[CLUSTERS][0].status;
        sum_flags[CLUSTERS*8+:8] <= sum_queue[CLUSTERS][0].flags;
        sum_payload[CLUSTERS*120+:120] <= sum_queue[CLUSTERS][0].payload;
      end
    end
  end

  // Finished walks come back in any order, each into its own slot
  typedef struct {
    int batch;
    logic [26:0] slot;
    logic [255:0] data;
    bit written;
  } position_t;
  position_t positions_sent[$];

  initial begin
    forever begin
      @(posedge clk);
      walk_done <= '0;
      if (rst_n && pos_valid && pos_ready) begin
        automatic position_t p;
        walk_done[walks[0].cluster] <= 1'b1;
        p.batch = walks[0].batch;
        p.slot = walks[0].slot;
        p.data = walks[0].data;
        p.written = !batches[walks[0].batch].drop_positions;
        if (!p.written && model_open[walks[0].epoch] && model_batch[walks[0].epoch] == p.batch)
          model_done[walks[0].epoch]++;
        positions_sent.push_back(p);
        void'(walks.pop_front());
        positions_taken++;
        pos_valid <= 1'b0;
      end else if (!pos_valid && rst_n && $urandom_range(99) >= gap_percent) begin
        automatic int ready[$];
        foreach (walks[i]) if (!walks[i].held && walks[i].due <= cycle) ready.push_back(i);
        if (ready.size() != 0) begin
          automatic int pick = ready[$urandom_range(ready.size()-1)];
          automatic walk_t walk = walks[pick];
          walks.delete(pick);
          walks.push_front(walk);
          pos_valid <= 1'b1;
          pos_epoch <= walk.epoch;
          pos_slot  <= walk.slot;
          pos_data  <= walk.data;
        end
      end
    end
  end

  task automatic release_walks;
    foreach (walks[i]) begin
      walks[i].held = 0;
      walks[i].due  = cycle + $urandom_range(0, walk_delay);
    end
  endtask

  function automatic logic [119:0] random_payload(input logic [`KN_JOB_BYTE_W-1:0] job);
    logic [119:0] value = {$urandom(), $urandom(), $urandom(), $urandom()};
    if (job != `KN_JOB_COUNT) value[119:48] = '0;
    return value;
  endfunction

  // Queue one summary; the expected counts follow its status. A read that
  // holds a context sends it from that context.
  task automatic post_summary(input int index, input int read, input logic [7:0] status,
                              input int source = -1);
    summary_t item;
    int key = read_key(index, read);
    item.batch = index;
    item.read = read;
    item.status = status;
    item.flags = (batches[index].job == `KN_JOB_COUNT) ? 8'h00 : 8'($urandom_range(7) & 3'b101);
    item.payload = random_payload(batches[index].job);
    item.ctx = -1;
    if (read_cluster.exists(key)) source = read_cluster[key];
    else if (source < 0) begin
      // A random source is a cluster with a free context, or the read decoder
      int open[$];
      for (int c = 0; c < CLUSTERS; c++)
      for (int x = 0; x < CONTEXTS; x++)
      if (ctx_owner[c][x] < 0 && ctx_successor[c][x] < 0) open.push_back(c);
      open.push_back(CLUSTERS);
      open.push_back(CLUSTERS);
      source = open[$urandom_range(open.size()-1)];
    end
    if (source < CLUSTERS) begin
      bind_read(index, read, source);
      item.ctx = read_ctx[key];
    end
    if (status == `KN_ST_OK) batches[index].ok++;
    else batches[index].other++;
    sum_queue[source].push_back(item);
  endtask

  // Queue one SMEM record of a read; locate records name their positions
  task automatic post_record(input int index, input int cluster, input bit expect_drop = 0,
                             input int read = 0, input int positions = 0, input int ctx = -1,
                             input bit follow = 0);
    record_t item;
    int key = read_key(index, read);
    int start = $urandom_range(0, 200);
    if (read_cluster.exists(key)) cluster = read_cluster[key];
    bind_read(index, read, cluster, ctx, follow);
    item.batch = index;
    item.read = read;
    item.ctx = read_ctx[key];
    item.expect_drop = expect_drop;
    item.data = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    if (batches[index].job == `KN_JOB_LOCATE) begin
      item.data[127:120] = `KN_REC_TYPE_SMEM;
      item.data[143:128] = 16'(read);
      item.data[159:144] = 16'(start);
      item.data[175:160] = 16'(start + $urandom_range(1, 120));
      item.data[191:176] = 16'(positions);
      item.data[199:192] = {5'd0, $urandom_range(1) == 1, 2'd0};
      item.data[255:200] = '0;
    end
    read_pending[key]++;
    rec_queue[cluster].push_back(item);
  endtask

  // Quiet: nothing queued, no write or response for 60 cycles, and no epoch
  // open unless open ones are expected
  task automatic wait_until_quiet(input int limit = 20000, input bit allow_open = 0);
    int waited = 0;
    int calm = 0;
    while (waited < limit && calm < 60) begin
      bit queued = 0;
      @(posedge clk);
      waited++;
      foreach (sum_queue[s]) if (sum_queue[s].size() != 0) queued = 1;
      foreach (rec_queue[c]) if (rec_queue[c].size() != 0) queued = 1;
      foreach (walks[i]) if (!walks[i].held) queued = 1;
      if (!queued && acks.size() == 0 && sum_valid == 0 && rec_valid == 0 && !pos_valid &&
          !wr_valid && !ack_valid && (allow_open || !busy))
        calm++;
      else calm = 0;
    end
    if (waited >= limit) begin
      errors++;
      $display("ERROR: engine not quiet after %0d cycles", limit);
    end
  endtask

  // Records are taken before the summary of their read, as a cluster sends them
  task automatic wait_records;
    bit queued = 1;
    while (queued) begin
      queued = (rec_valid != 0);
      foreach (rec_queue[c]) if (rec_queue[c].size() != 0) queued = 1;
      if (queued) @(posedge clk);
    end
  endtask

  task automatic wait_summaries;
    bit queued = 1;
    while (queued) begin
      @(posedge clk);
      queued = (sum_valid != 0);
      foreach (sum_queue[s]) if (sum_queue[s].size() != 0) queued = 1;
    end
  endtask

  // Summary table, record stream and positions of a finished batch
  task automatic check_area(input int index);
    batch_t b = batches[index];
    logic [63:0] base = record_base(index);
    foreach (sums_sent[i]) begin
      if (sums_sent[i].batch == index) begin
        automatic summary_t s = sums_sent[i];
        automatic int key = read_key(index, s.read);
        automatic logic [127:0] expected;
        automatic logic [255:0] beat = read_beat({b.res_addr[63:5] + (s.read >> 1), 5'd0});
        automatic logic [127:0] entry = s.read[0] ? beat[255:128] : beat[127:0];
        if (b.job == `KN_JOB_COUNT) expected = {s.status, s.payload};
        else if (s.ctx < 0) expected = {s.status, s.flags, s.payload[111:0]};
        else
          expected = {
            s.status,
            s.flags | (read_failed.exists(key) && read_failed[key] ? 8'h02 : 8'h00),
            s.payload[111:48],
            32'(read_positions.exists(key) ? read_positions[key] : 0),
            16'(read_smems.exists(key) ? read_smems[key] : 0)
          };
        check($sformatf("batch %0d summary %0d", index, s.read), entry, expected);
      end
    end
    if (placed.exists(index)) begin
      placed_t list[$] = placed[index];
      foreach (list[k])
      check($sformatf("batch %0d record at slot %0d", index, list[k].slot), read_beat(
            base + 32 * list[k].slot), list[k].data);
    end
    foreach (positions_sent[i]) begin
      if (positions_sent[i].batch == index) begin
        automatic logic [63:0] address = base + 32 * positions_sent[i].slot;
        if (positions_sent[i].written)
          check($sformatf("batch %0d position at slot %0d", index, positions_sent[i].slot),
                read_beat(address), positions_sent[i].data);
        else
          check($sformatf(
                "batch %0d dropped position at slot %0d written", index, positions_sent[i].slot),
                writes_seen.exists(address), 1'b0);
      end
    end
  endtask

  task automatic pulse_clear(input int ring);
    @(negedge clk);
    ring_clear[ring]   = 1'b1;
    cfg_cpl_cons[ring] = 16'd0;
    @(negedge clk);
    ring_clear[ring] = 1'b0;
  endtask

  // Phases
  int index;
  int held[$];
  logic [63:0] bad;

  task automatic phase_order;
    int order[$];
    $display("phase: out-of-order summaries, completion order per ring");
    for (int q = 0; q < 2; q++) begin
      cfg_cpl_size[q] = 3;
      auto_consume[q] = 1;
    end
    for (int i = 0; i < BATCHES; i++) begin
      automatic int ring = i % 2;
      automatic int count = $urandom_range(1, 6);
      automatic logic [1:0] job = (i % 3 == 1) ? `KN_JOB_SMEM : `KN_JOB_COUNT;
      allocate(ring, index, count, job, 4);
      setup(index);
      order.push_back(index);
    end
    // Every read of every batch, shuffled across batches
    begin
      int pairs[$];
      foreach (order[i])
      for (int r = 0; r < batches[order[i]].count; r++) pairs.push_back(order[i] * 4096 + r);
      pairs.shuffle();
      foreach (pairs[i]) begin
        automatic int b = pairs[i] / 4096;
        automatic int r = pairs[i] % 4096;
        if (batches[b].job != `KN_JOB_COUNT && r == 0) begin
          post_record(b, b % CLUSTERS);
          post_record(b, b % CLUSTERS);
        end
      end
      wait_records();
      foreach (pairs[i]) begin
        automatic int b = pairs[i] / 4096;
        automatic int r = pairs[i] % 4096;
        post_summary(b, r, ($urandom_range(9) == 0) ? `KN_ST_MEM_ERROR : `KN_ST_OK);
      end
    end
    wait_until_quiet();
    foreach (order[i]) check_area(order[i]);
    check("ring 0 completions", completions[0], BATCHES / 2);
    check("ring 1 completions", completions[1], BATCHES / 2);
    check("ring 0 completion interrupts", irq_cpl_count[0], BATCHES / 2);
    check("ring 1 open", ring_open[1:0], 2'b00);
  endtask

  // Ring 2 has two completion slots and a host that does not read them;
  // ring 3 must keep completing meanwhile
  task automatic phase_credit;
    int first, second, flowing;
    bit took;
    $display("phase: completion credit");
    cfg_cpl_size[2] = 1;
    cfg_cpl_size[3] = 1;
    auto_consume[2] = 0;
    auto_consume[3] = 1;
    allocate(2, first, 1, `KN_JOB_COUNT);
    allocate(2, second, 1, `KN_JOB_COUNT);
    setup(first);
    setup(second);
    post_summary(first, 0, `KN_ST_OK);
    post_summary(second, 0, `KN_ST_OK);

    // A third epoch for ring 2 is refused
    repeat (4) @(posedge clk);
    check("ring 2 credit with two open", ring_credit[2], 1'b0);
    for (int i = 0; i < 10; i++) begin
      allocate(3, flowing, 2, `KN_JOB_COUNT);
      setup(flowing);
      post_summary(flowing, 1, `KN_ST_OK);
      post_summary(flowing, 0, `KN_ST_OK);
    end
    wait_until_quiet();
    check("ring 2 completions", completions[2], 2);
    check("ring 3 completions", completions[3], 10);
    check("ring 2 credit with two unread", ring_credit[2], 1'b0);
    alloc_valid <= 1'b1;
    alloc_ring  <= 2;
    took = 0;
    repeat (50) begin
      @(posedge clk);
      if (alloc_ready) took = 1;
    end
    alloc_valid <= 1'b0;
    check("ring 2 allocation without credit", took, 1'b0);

    // One completion read frees one slot
    cfg_cpl_cons[2] = 16'd1;
    allocate(2, first, 1, `KN_JOB_COUNT);
    setup(first);
    post_summary(first, 0, `KN_ST_OK);
    wait_until_quiet();
    check("ring 2 completions after read", completions[2], 3);
    check("ring 2 credit full again", ring_credit[2], 1'b0);
    cfg_cpl_cons[2] = 16'd3;
  endtask

  // A failed completion write on ring 4 faults the ring; ring 5 goes on
  task automatic phase_completion_error;
    int first, failing, later[2], other;
    logic [7:0] area_before[logic [63:0]];
    $display("phase: completion write error");
    cfg_cpl_size[4] = 2;
    cfg_cpl_size[5] = 2;
    auto_consume[4] = 1;
    auto_consume[5] = 1;
    allocate(4, first, 2, `KN_JOB_COUNT);
    allocate(4, failing, 1, `KN_JOB_COUNT);
    allocate(4, later[0], 2, `KN_JOB_COUNT);
    allocate(4, later[1], 1, `KN_JOB_COUNT);
    for (int i = 0; i < 4; i++) setup(first + i);
    bad = cfg_cpl_base[4] + 32 * 1;
    bad_beat[bad] = 1;
    post_summary(first, 0, `KN_ST_OK);
    post_summary(first, 1, `KN_ST_OK);
    post_summary(failing, 0, `KN_ST_OK);
    allocate(5, other, 1, `KN_JOB_COUNT);
    setup(other);
    post_summary(other, 0, `KN_ST_OK);
    wait_until_quiet(20000, 1);
    check("ring 4 CPL_PROD after the failure", cpl_prod[4*16+:16], 16'd1);
    check("ring 4 fault", ring_fault[4], 1'b1);
    check("ring 4 first error", ring_error[4*8+:8], `KN_ST_RING_FAULT);
    // The failed record is an error and a new fault in one cycle, which make
    // one pulse. The ABORTED summaries below report nothing.
    check("ring 4 error interrupts", irq_err_count[4], 1);
    check("ring 4 stopped", ring_stop[4], 1'b1);
    check("ring 5 completions", completions[5], 1);
    check("ring 4 still open", ring_open[4], 1'b1);

    // The remaining epochs drain and are freed without records
    foreach (writes_seen[a])
      if (a >= cfg_cpl_base[4] && a < cfg_cpl_base[4] + 128) area_before[a] = 8'(writes_seen[a]);
    post_summary(later[0], 1, `KN_ST_ABORTED);
    post_summary(later[0], 0, `KN_ST_ABORTED);
    post_summary(later[1], 0, `KN_ST_ABORTED);
    wait_until_quiet();
    check("ring 4 open after drain", ring_open[4], 1'b0);
    check("ring 4 CPL_PROD after drain", cpl_prod[4*16+:16], 16'd1);
    foreach (writes_seen[a])
      if (a >= cfg_cpl_base[4] && a < cfg_cpl_base[4] + 128)
        check($sformatf("completion writes at %h", a), writes_seen[a], area_before.exists(a
              ) ? area_before[a] : 0);
    check("ring 4 completion interrupts", irq_cpl_count[4], 1);
    void'(expected_order[4].pop_front());
    void'(expected_order[4].pop_front());
    void'(expected_order[4].pop_front());
    bad_beat.delete(bad);

    // The ring runs again after a clear
    pulse_clear(4);
    repeat (3) @(posedge clk);
    check("ring 4 fault after clear", ring_fault[4], 1'b0);
    check("ring 4 error after clear", ring_error[4*8+:8], 8'h00);
    check("ring 4 CPL_PROD after clear", cpl_prod[4*16+:16], 16'd0);
    cfg_cpl_cons[4] = 16'd0;
    seq_next[4] = 0;
    allocate(4, first, 1, `KN_JOB_COUNT);
    setup(first);
    post_summary(first, 0, `KN_ST_OK);
    wait_until_quiet();
    check("ring 4 CPL_PROD after the clear", cpl_prod[4*16+:16], 16'd1);
  endtask

  // A failed summary write: WRITE_ERROR, later records dropped, summaries counted
  task automatic phase_write_error;
    int batch;
    $display("phase: result write error");
    cfg_cpl_size[6] = 2;
    auto_consume[6] = 1;
    allocate(6, batch, 4, `KN_JOB_SMEM, 8);
    setup(batch);
    post_record(batch, 1);
    post_record(batch, 1);
    wait_until_quiet(2000, 1);
    bad = batches[batch].res_addr;
    bad_beat[bad] = 1;
    post_summary(batch, 1, `KN_ST_OK, 2);
    while (ring_error[6*8+:8] == 8'h00) @(posedge clk);
    check("ring 6 first error", ring_error[6*8+:8], `KN_ST_WRITE_ERROR);
    check("ring 6 not faulted", ring_fault[6], 1'b0);
    post_record(batch, 0, 1);
    post_record(batch, 1, 1);
    wait_records();
    post_summary(batch, 0, `KN_ST_OK);
    post_summary(batch, 2, `KN_ST_OK);
    post_summary(batch, 3, `KN_ST_MEM_ERROR);
    batches[batch].status = `KN_ST_WRITE_ERROR;
    wait_until_quiet();
    bad_beat.delete(bad);
    check("ring 6 completions", completions[6], 1);
    // One for the WRITE_ERROR and one for the MEM_ERROR read, which comes
    // after the code is recorded and does not replace it
    check("ring 6 error interrupts", irq_err_count[6], 2);
    check("ring 6 error after the MEM_ERROR read", ring_error[6*8+:8], `KN_ST_WRITE_ERROR);
    for (int k = 0; k < 2; k++)
      check($sformatf("record %0d before the error", k), read_beat(
            batches[batch].res_addr + 64 + 32 * k), placed[batch][k].data);
    check("record after the error", beat_written(batches[batch].res_addr + 64 + 64), 1'b0);
  endtask

  // Abort: open epochs complete in order with ABORTED, then done. With
  // +abort_many three more batches keep more than half of the epochs open at
  // the abort, with summaries of N_IN_PATTERN and HOST_ERROR before it and of
  // FORMAT_ERROR after it.
  task automatic phase_abort;
    int first, second;
    int extra[3];
    bit many = $test$plusargs("abort_many");
    $display("phase: abort");
    cfg_cpl_size[7] = 3;
    auto_consume[7] = 1;
    allocate(7, first, 3, `KN_JOB_COUNT);
    allocate(7, second, 2, `KN_JOB_SMEM, 2);
    if (many) for (int k = 0; k < 3; k++) allocate(7, extra[k], 1, `KN_JOB_COUNT);
    setup(first);
    setup(second);
    if (many) begin
      for (int k = 0; k < 3; k++) setup(extra[k]);
      post_summary(extra[0], 0, `KN_ST_N_IN_PATTERN);
      post_summary(extra[1], 0, `KN_ST_HOST_ERROR);
    end
    post_summary(second, 0, `KN_ST_OK);
    post_summary(first, 0, `KN_ST_OK);
    repeat (40) @(posedge clk);
    @(negedge clk);
    ring_abort_req[7] = 1'b1;
    @(negedge clk);
    ring_abort_req[7] = 1'b0;
    repeat (4) @(posedge clk);
    check("ring 7 drop", ring_drop[7], 1'b1);
    check("ring 7 abort active", ring_abort_active[7], 1'b1);
    post_record(second, 0, 1, 1);
    wait_records();
    post_summary(second, 1, `KN_ST_ABORTED);
    post_summary(first, 2, `KN_ST_ABORTED);
    post_summary(first, 1, `KN_ST_ABORTED);
    batches[first].status  = `KN_ST_ABORTED;
    batches[second].status = `KN_ST_ABORTED;
    if (many) begin
      post_summary(extra[2], 0, `KN_ST_FORMAT_ERROR);
      for (int k = 0; k < 3; k++) batches[extra[k]].status = `KN_ST_ABORTED;
    end
    wait_until_quiet();
    check("ring 7 completions", completions[7], many ? 5 : 2);
    check("ring 7 abort done", ring_abort_done[7], 1'b1);
    check("ring 7 abort active after", ring_abort_active[7], 1'b0);
    // The abort's done raises one error interrupt. With +abort_many the
    // FORMAT_ERROR read raises another, long before the last epoch closes,
    // and becomes the ring's code. Only the result writer reports here, and
    // it passes on no N_IN_PATTERN, HOST_ERROR or ABORTED summary.
    check("ring 7 error interrupts", irq_err_count[7], many ? 2 : 1);
    if (many) check("ring 7 first error", ring_error[7*8+:8], `KN_ST_FORMAT_ERROR);
    pulse_clear(7);
    repeat (2) @(posedge clk);
    check("ring 7 abort done after clear", ring_abort_done[7], 1'b0);
    check("ring 7 drop after clear", ring_drop[7], 1'b0);
  endtask

  // A faulty descriptor completes with zero reads and its whole job byte; a
  // full area drops records
  task automatic phase_fault_and_overflow;
    int faulty, tight;
    $display("phase: descriptor fault and record overflow");
    cfg_cpl_size[8] = 2;
    auto_consume[8] = 1;
    allocate(8, faulty, 5, 8'h8C);
    setup(faulty, `KN_ST_DESC_FAULT);
    allocate(8, tight, 2, `KN_JOB_SMEM, 2);
    setup(tight);
    for (int k = 0; k < 4; k++) post_record(tight, 1);
    wait_records();
    post_summary(tight, 0, `KN_ST_OK);
    post_summary(tight, 1, `KN_ST_OK);
    wait_until_quiet();
    check("ring 8 completions", completions[8], 2);
    check_area(tight);
  endtask

  // Reset in mid-traffic with every input offering a transfer. No port may
  // take one while reset is held. The host side resets with the engine, so
  // responses in flight are lost and the completion indices restart at 0.
  task automatic phase_reset;
    int interrupted, resumed;
    $display("phase: reset in mid-traffic");
    cfg_cpl_size[9] = 3;
    auto_consume[9] = 1;
    allocate(9, interrupted, 6, `KN_JOB_SMEM, 4);
    setup(interrupted);
    post_record(interrupted, 0);
    post_record(interrupted, 1);
    wait_records();
    for (int r = 0; r < 6; r++) post_summary(interrupted, r, `KN_ST_OK, r % SOURCES);
    while (!wr_valid) @(posedge clk);
    repeat (3) @(posedge clk);

    @(negedge clk);
    rst_n = 1'b0;
    acks.delete();
    forget_contexts();
    alloc_valid = 1'b1;
    alloc_ring  = 9;
    ep_valid    = 1'b1;
    ep_epoch    = batches[interrupted].epoch;
    ep_ring     = 9;
    ep_status   = `KN_ST_OK;
    for (int s = 0; s < SOURCES; s++) post_summary(interrupted, s, `KN_ST_OK, s);
    for (int c = 0; c < CLUSTERS; c++) post_record(interrupted, c, 1, 4 + c);
    pos_valid = 1'b1;

    // The first edge resets the state, then every cycle is checked
    @(negedge clk);
    repeat (12) begin
      @(negedge clk);
      check("alloc ready in reset", alloc_ready, 1'b0);
      check("setup ready in reset", ep_ready, 1'b0);
      check("summary ready in reset", sum_ready, '0);
      check("record ready in reset", rec_ready, '0);
      check("position ready in reset", pos_ready, 1'b0);
      check("locate work valid in reset", loc_valid, '0);
      check("write valid in reset", wr_valid, 1'b0);
      check("error valid in reset", ret_err_valid, 1'b0);
    end
    check("summaries offered in reset", (sum_valid != 0) && (rec_valid != 0), 1'b1);

    // Release with an allocation offered in the first cycle after reset
    foreach (sum_queue[s]) sum_queue[s].delete();
    foreach (rec_queue[c]) rec_queue[c].delete();
    foreach (work_expected[c]) work_expected[c].delete();
    work_pending.delete();
    walks.delete();
    forget_contexts();
    sum_valid = '0;
    rec_valid = '0;
    pos_valid = 1'b0;
    ep_valid = 1'b0;
    alloc_valid = 1'b0;
    acks.delete();
    for (int q = 0; q < 16; q++) begin
      expected_order[q].delete();
      last_prod[q] = 16'd0;
      cfg_cpl_cons[q] = 16'd0;
      seq_next[q] = 0;
    end
    completions[9] = 0;
    rst_n = 1'b1;
    allocate(9, resumed, 2, `KN_JOB_COUNT);
    setup(resumed);
    post_summary(resumed, 1, `KN_ST_OK);
    post_summary(resumed, 0, `KN_ST_OK);
    wait_until_quiet();
    check("ring 9 completions after reset", completions[9], 1);
    check("ring 9 CPL_PROD after reset", cpl_prod[9*16+:16], 16'd1);
    check_area(resumed);
  endtask

  // Ring 10 holds back the response to each completion record. The ring's
  // next record must wait for it while ring 11 keeps completing. The second
  // record fails, so the two batches drained behind it are freed unwritten.
  // The MEM_ERROR read reaches the error unit first and stays the first error.
  task automatic phase_completion_in_flight;
    int first, failing, behind[2], flowing;
    int hold[2] = '{400, 3000};
    logic [63:0] area = cfg_cpl_base[10];
    bit watching = 1;
    bit in_flight = 0;
    bit stretch = 0;
    logic [6:0] flight_epoch;
    int written = 0;
    int answered = 0;
    int flowing_before_answer = -1;
    $display("phase: one completion record in flight per ring");
    cfg_cpl_size[10] = 6;
    cfg_cpl_size[11] = 2;
    auto_consume[10] = 1;
    auto_consume[11] = 1;
    bad = area + 32 * 1;
    bad_beat[bad] = 1;

    // Writes to ring 10's completion ring and their responses
    fork
      while (watching) begin
        @(posedge clk);
        if (stretch) begin
          foreach (acks[i])
          if (acks[i].epoch == flight_epoch) acks[i].due = cycle + hold[written-1];
          stretch = 0;
        end
        if (ack_valid && in_flight && ack_epoch == flight_epoch) begin
          in_flight = 0;
          answered++;
          if (answered == 2) flowing_before_answer = completions[11];
        end
        if (wr_valid && wr_ready && wr_addr >= area && wr_addr < area + 32 * 64) begin
          if (in_flight) begin
            errors++;
            $display("ERROR ring 10 record at %h written before the previous response (cycle %0d)",
                     wr_addr, cycle);
          end
          in_flight = 1;
          flight_epoch = wr_epoch;
          stretch = (written < 2);
          written++;
        end
      end
    join_none

    allocate(10, first, 2, `KN_JOB_COUNT);
    allocate(10, failing, 1, `KN_JOB_COUNT);
    allocate(10, behind[0], 2, `KN_JOB_COUNT);
    allocate(10, behind[1], 1, `KN_JOB_COUNT);
    for (int i = 0; i < 4; i++) setup(first + i);
    post_summary(first, 1, `KN_ST_OK);
    post_summary(first, 0, `KN_ST_OK);
    post_summary(failing, 0, `KN_ST_OK);
    post_summary(behind[0], 0, `KN_ST_OK);
    post_summary(behind[0], 1, `KN_ST_MEM_ERROR);
    post_summary(behind[1], 0, `KN_ST_OK);

    // Ring 11 runs one batch after another while ring 10 waits
    for (int i = 0; i < 5; i++) begin
      automatic int waited = 0;
      automatic int done_before = completions[11];
      allocate(11, flowing, 1 + i, `KN_JOB_COUNT);
      setup(flowing);
      for (int r = 0; r <= i; r++) post_summary(flowing, r, `KN_ST_OK);
      while (completions[11] == done_before && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
    end
    wait_until_quiet();
    watching = 0;

    check("ring 10 records written", written, 2);
    check("ring 10 responses", answered, 2);
    check("ring 11 completions before the failed response", flowing_before_answer, 5);
    check("ring 10 CPL_PROD", cpl_prod[10*16+:16], 16'd1);
    check("ring 10 completions", completions[10], 1);
    check("ring 10 completion interrupts", irq_cpl_count[10], 1);
    check("ring 10 fault", ring_fault[10], 1'b1);
    check("ring 10 first error", ring_error[10*8+:8], `KN_ST_MEM_ERROR);
    check("ring 10 open after drain", ring_open[10], 1'b0);
    for (int k = 0; k < 64; k++)
      check($sformatf("ring 10 completion slot %0d writes", k), writes_seen.exists(area + 32 * k
            ) ? writes_seen[area+32*k] : 0, (k < 2) ? 1 : 0);
    check("ring 11 completions", completions[11], 5);
    check("ring 11 fault", ring_fault[11], 1'b0);
    for (int i = 0; i < 3; i++) void'(expected_order[10].pop_front());
    bad_beat.delete(bad);
    pulse_clear(10);
  endtask


  // Summary entry and completion record as written to host memory
  function automatic logic [127:0] summary_entry(input int index, input int read);
    logic [255:0] beat = read_beat({batches[index].res_addr[63:5] + (read >> 1), 5'd0});
    return read[0] ? beat[255:128] : beat[127:0];
  endfunction

  function automatic logic [255:0] completion_record(input int ring, input int number);
    logic [15:0] mask = (16'd1 << cfg_cpl_size[ring]) - 1;
    return read_beat(cfg_cpl_base[ring] + 32 * (number & mask));
  endfunction

  // Summary fields an SMEM or locate read must show
  task automatic check_counts(input int index, input int read, input int smems, input int positions,
                              input bit overflow);
    logic [127:0] entry = summary_entry(index, read);
    check($sformatf("batch %0d read %0d SMEM records", index, read), entry[15:0], smems);
    check($sformatf("batch %0d read %0d positions", index, read), entry[47:16], positions);
    check($sformatf("batch %0d read %0d RESULT_OVERFLOW", index, read), entry[113], overflow);
  endtask

  task automatic wait_work;
    int waited = 0;
    bit open = 1;
    while (open && waited < 5000) begin
      open = (work_pending.size() != 0);
      foreach (work_expected[c]) if (work_expected[c].size() != 0) open = 1;
      foreach (in_slot[c]) if (in_slot[c].size() != 0) open = 1;
      if (open) begin
        @(posedge clk);
        waited++;
      end
    end
    check("locate work taken", waited < 5000, 1'b1);
  endtask

  task automatic wait_walks;
    int waited = 0;
    bit open = 1;
    while (open && waited < 10000) begin
      @(posedge clk);
      waited++;
      open = pos_valid;
      foreach (walks[i]) if (!walks[i].held) open = 1;
    end
    check("walks returned", open, 1'b0);
  endtask

  task automatic pulse_abort(input int ring);
    @(negedge clk);
    ring_abort_req[ring] = 1'b1;
    @(negedge clk);
    ring_abort_req[ring] = 1'b0;
    repeat (4) @(posedge clk);
    check($sformatf("ring %0d drop", ring), ring_drop[ring], 1'b1);
  endtask

  // Reservation at the edge of the room. The expected counts are worked out
  // by hand from the locate rule: a record needs one slot plus one per
  // position, and a read whose record did not fit gets no more.
  task automatic phase_reservation;
    int batch, smem;
    $display("phase: reservation of records and positions");
    cfg_cpl_size[12] = 3;
    auto_consume[12] = 1;
    allocate(12, batch, 4, `KN_JOB_LOCATE, 12);
    setup(batch);
    post_record(batch, 0, 0, 0, 3);  // 4 slots, 8 left
    wait_records();
    post_record(batch, 1, 0, 1, 8);  // 9 slots do not fit
    wait_records();
    post_record(batch, 1, 0, 1, 1);  // would fit, but its read failed
    wait_records();
    post_record(batch, 0, 0, 2, 7);  // exactly the 8 left
    wait_records();
    post_record(batch, 0, 0, 0, 1);  // nothing left
    wait_records();
    for (int r = 0; r < 3; r++) post_summary(batch, r, `KN_ST_OK);
    post_summary(batch, 3, `KN_ST_LENGTH_ERROR, CLUSTERS);

    // SMEM jobs take one slot a record
    allocate(12, smem, 3, `KN_JOB_SMEM, 3);
    setup(smem);
    post_record(smem, 0, 0, 0);
    post_record(smem, 0, 0, 0);
    wait_records();
    post_record(smem, 1, 0, 1);
    post_record(smem, 1, 0, 1);
    wait_records();
    post_record(smem, 0, 0, 2);
    wait_records();
    for (int r = 0; r < 3; r++) post_summary(smem, r, `KN_ST_OK);
    wait_until_quiet();

    check("ring 12 completions", completions[12], 2);
    check_counts(batch, 0, 1, 3, 1);
    check_counts(batch, 1, 0, 0, 1);
    check_counts(batch, 2, 1, 7, 0);
    check("locate batch records", completion_record(12, 0) [127:96], 12);
    check_counts(smem, 0, 2, 0, 0);
    check_counts(smem, 1, 1, 0, 1);
    check_counts(smem, 2, 0, 0, 1);
    check("SMEM batch records", completion_record(12, 1) [127:96], 3);
    check_area(batch);
    check_area(smem);
  endtask

  // Records of one context on consecutive cycles, its summary in the cycle
  // after the last of them, and the next read of that context right behind
  task automatic phase_forwarding;
    int batch;
    int before_records = back_to_back_records;
    int before_summary = summary_after_record;
    int before_clear = clear_then_record;
    int before_from_c = forwarded_from_c;
    int before_from_last = forwarded_from_last;
    $display("phase: back-to-back records and summaries of one context");
    cfg_cpl_size[13] = 3;
    auto_consume[13] = 1;
    allocate(13, batch, 4, `KN_JOB_LOCATE, 64);
    setup(batch);
    gap_percent = 0;
    loc_ready_percent = 100;
    for (int k = 0; k < 4; k++) post_record(batch, 0, 0, 0, 1 + k, 1);
    post_summary(batch, 0, `KN_ST_OK);
    for (int k = 0; k < 2; k++) post_record(batch, 0, 0, 1, 2, 1, 1);
    post_summary(batch, 1, `KN_ST_OK);
    wait_summaries();
    gap_percent = 40;
    loc_ready_percent = 70;
    post_summary(batch, 2, `KN_ST_OK);
    post_summary(batch, 3, `KN_ST_OK);
    wait_until_quiet();
    check("ring 13 completions", completions[13], 1);
    check_counts(batch, 0, 4, 10, 0);
    check_counts(batch, 1, 2, 4, 0);
    check("records on consecutive cycles", (back_to_back_records - before_records) >= 3, 1'b1);
    check("summary the cycle after its record", (summary_after_record - before_summary) >= 1, 1'b1);
    check("record the cycle after a summary", (clear_then_record - before_clear) >= 1, 1'b1);
    check("entries forwarded from stage C", (forwarded_from_c - before_from_c) >= 3, 1'b1);
    check("entries forwarded from the last write", (forwarded_from_last - before_from_last) >= 1,
          1'b1);
    check_area(batch);
  endtask

  // Records of two reads from two clusters pass in turns, so the records of
  // each read are two items apart. The first record of read 0 does not fit,
  // and its next record must find the failed bit from the last table write.
  task automatic phase_failed_forwarding;
    int batch;
    int before_failed = failed_from_last;
    int before_completions = completions[12];
    $display("phase: a failed reservation seen two items behind");
    cfg_cpl_size[12] = 3;
    auto_consume[12] = 1;
    allocate(12, batch, 2, `KN_JOB_LOCATE, 6);
    setup(batch);
    gap_percent = 0;
    loc_ready_percent = 100;
    post_record(batch, 0, 0, 0, 7);  // 8 slots do not fit
    post_record(batch, 1, 0, 1, 0);
    post_record(batch, 0, 0, 0, 1);  // would fit, but its read failed
    post_record(batch, 1, 0, 1, 0);
    wait_records();
    gap_percent = 40;
    loc_ready_percent = 70;
    post_summary(batch, 0, `KN_ST_OK);
    post_summary(batch, 1, `KN_ST_OK);
    wait_until_quiet();
    check("ring 12 completions", completions[12], before_completions + 1);
    check_counts(batch, 0, 0, 0, 1);
    check_counts(batch, 1, 2, 0, 0);
    check("failed bits forwarded from the last write", (failed_from_last - before_failed) >= 1,
          1'b1);
    check_area(batch);
  endtask

  // A result write fails while positions are still out: they are counted
  // and not written, and the batch completes once they are all back
  task automatic phase_write_error_walks;
    int batch;
    $display("phase: write error with positions in flight");
    allocate(13, batch, 2, `KN_JOB_LOCATE, 30);
    setup(batch);
    hold_walks = 1;
    post_record(batch, 0, 0, 0, 4);
    post_record(batch, 1, 0, 1, 3);
    wait_records();
    wait_work();
    bad = batches[batch].res_addr;
    bad_beat[bad] = 1;
    post_summary(batch, 0, `KN_ST_OK);
    begin
      int waited = 0;
      while (ring_error[13*8+:8] == 8'h00 && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
    end
    check("ring 13 first error", ring_error[13*8+:8], `KN_ST_WRITE_ERROR);
    batches[batch].drop_positions = 1;
    batches[batch].status = `KN_ST_WRITE_ERROR;
    post_summary(batch, 1, `KN_ST_OK);
    repeat (200) @(posedge clk);
    check("ring 13 completions with walks out", completions[13], 1);
    hold_walks = 0;
    release_walks();
    wait_until_quiet();
    bad_beat.delete(bad);
    check("ring 13 completions", completions[13], 2);
    begin
      placed_t list[$] = placed[batch];
      foreach (list[k])
      check($sformatf("record at slot %0d", list[k].slot), read_beat(
            record_base(batch) + 32 * list[k].slot), list[k].data);
    end
    foreach (positions_sent[i])
      if (positions_sent[i].batch == batch)
        check($sformatf("position at slot %0d after the write error", positions_sent[i].slot),
              writes_seen.exists(record_base(batch) + 32 * positions_sent[i].slot), 1'b0);
  endtask

  // Positions before and after the summary; the epoch waits for its walks,
  // and a position with MEM_ERROR reports to the ring
  task automatic phase_walks;
    int batch;
    $display("phase: epochs wait for their walks");
    cfg_cpl_size[14] = 3;
    auto_consume[14] = 1;
    allocate(14, batch, 3, `KN_JOB_LOCATE, 40);
    setup(batch);
    post_record(batch, 0, 0, 0, 5);
    post_record(batch, 0, 0, 0, 2);
    wait_records();
    wait_work();
    wait_walks();
    post_summary(batch, 0, `KN_ST_OK);

    hold_walks = 1;
    post_record(batch, 1, 0, 1, 6);
    wait_records();
    wait_work();
    position_status_next = `KN_ST_MEM_ERROR;
    post_record(batch, 1, 0, 1, 1);
    wait_records();
    wait_work();
    position_status_next = `KN_ST_OK;
    post_summary(batch, 1, `KN_ST_OK);
    post_summary(batch, 2, `KN_ST_OK, CLUSTERS);
    wait_summaries();
    repeat (300) @(posedge clk);
    check("ring 14 completions with walks out", completions[14], 0);
    check("ring 14 open with walks out", ring_open[14], 1'b1);
    check("ring 14 error before the positions", ring_error[14*8+:8], 8'h00);
    hold_walks = 0;
    release_walks();
    wait_until_quiet();
    check("ring 14 completions", completions[14], 1);
    check("ring 14 first error", ring_error[14*8+:8], `KN_ST_MEM_ERROR);
    check("ring 14 error interrupts", irq_err_count[14], 1);
    check_counts(batch, 0, 2, 7, 0);
    check_counts(batch, 1, 2, 7, 0);
    check_area(batch);
  endtask

  // Walks of an aborted ring still come back, ABORTED or not, and are
  // counted without being written before the epoch completes
  task automatic phase_abort_walks;
    int batch;
    $display("phase: positions of an aborted ring");
    cfg_cpl_size[15] = 3;
    auto_consume[15] = 1;
    allocate(15, batch, 2, `KN_JOB_LOCATE, 30);
    setup(batch);
    hold_walks = 1;
    post_record(batch, 0, 0, 0, 4);
    post_record(batch, 1, 0, 1, 3);
    wait_records();
    wait_work();
    post_summary(batch, 0, `KN_ST_OK);
    post_summary(batch, 1, `KN_ST_OK);
    wait_summaries();
    pulse_abort(15);
    repeat (200) @(posedge clk);
    check("ring 15 completions with walks out", completions[15], 0);
    check("ring 15 abort done with walks out", ring_abort_done[15], 1'b0);
    batches[batch].drop_positions = 1;
    batches[batch].status = `KN_ST_ABORTED;
    foreach (walks[i]) if (i % 2 == 1) walks[i].data[103:96] = `KN_ST_ABORTED;
    hold_walks = 0;
    release_walks();
    wait_until_quiet();
    check("ring 15 completions", completions[15], 1);
    check("ring 15 abort done", ring_abort_done[15], 1'b1);
    check_area(batch);
    pulse_clear(15);
  endtask

  // Walks of a finished phase are all back, so every count is zero again
  task automatic wait_counts_zero;
    int waited = 0;
    bit open = 1;
    while (open && waited < 2000) begin
      @(posedge clk);
      waited++;
      open = (walk_done != 0) || pos_valid || (walks.size() != 0);
      for (int c = 0; c < CLUSTERS; c++) if (dut.locate.outstanding[c*20+:20] != 0) open = 1;
    end
    check("walks outstanding back to zero", open, 1'b0);
  endtask

  // Bursts of locate records of 1 to 6 positions from every cluster, with
  // walks finishing at random. The model above checks every handoff. Each
  // burst starts with every count at zero, so its first handoffs are ties.
  task automatic phase_balance;
    int batch;
    int fewest_before = handed_fewest;
    int tied_before = handed_tied;
    int completions_before = completions[14];
    $display("phase: locate work to the cluster with the fewest walks");
    cfg_cpl_size[14] = 3;
    auto_consume[14] = 1;
    allocate(14, batch, 4, `KN_JOB_LOCATE, 1000);
    setup(batch);
    walk_delay = 200;
    for (int burst = 0; burst < 10; burst++) begin
      wait_counts_zero();
      for (int k = 0; k < 12; k++) begin
        automatic int read = $urandom_range(0, 3);
        post_record(batch, read % CLUSTERS, 0, read, $urandom_range(1, 6));
      end
      wait_records();
      wait_work();
      wait_walks();
    end
    for (int r = 0; r < 4; r++) post_summary(batch, r, `KN_ST_OK);
    wait_until_quiet();
    walk_delay = 60;
    check("ring 14 completions", completions[14], completions_before + 1);
    check_area(batch);
    $display("handoffs in this phase: %0d by the fewest walks, %0d among ties",
             handed_fewest - fewest_before, handed_tied - tied_before);
    check("handoffs by the fewest walks", (handed_fewest - fewest_before) >= 20, 1'b1);
    check("handoffs among ties", (handed_tied - tied_before) >= 10, 1'b1);
    wait_counts_zero();
  endtask

  // Cluster 0's walk engine takes no work and no walk finishes. Work goes to
  // the clusters in turn until cluster 0's queue is full and it is still
  // chosen, so the shared queue fills and the next locate records wait. The
  // turn starts where the last phase left it, hence CLUSTERS spare records. For 10,000 cycles the other sources must still get one
  // item placed every cycle. Then the other clusters' walks finish, their
  // counts fall below cluster 0's, and the waiting work goes to them while
  // cluster 0's queue stays full.
  localparam WORK_CAPACITY = 8 + 3 * CLUSTERS;

  task automatic phase_locate_hold;
    int held_batch, smem_batch, count_batch[3];
    int window = 10000;
    int records = WORK_CAPACITY + CLUSTERS + 2;
    int ring0_before = completions[0];
    int ring1_before = completions[1];
    int ring12_before = completions[12];
    int placed_items = 0;
    int held_grants = 0;
    int waited = 0;
    int full_before;
    int positions_before;
    bit fed = 0;
    $display("phase: one cluster's locate work queue full");
    for (int q = 0; q < 2; q++) begin
      cfg_cpl_size[q] = 3;
      auto_consume[q] = 1;
    end
    cfg_cpl_size[12] = 3;
    auto_consume[12] = 1;
    allocate(12, held_batch, 1, `KN_JOB_LOCATE, 3 * records);
    setup(held_batch);
    allocate(1, smem_batch, 4000, `KN_JOB_SMEM, 4000);
    next_area += 64'h10_0000;
    setup(smem_batch);
    for (int i = 0; i < 3; i++) begin
      allocate(0, count_batch[i], 4000, `KN_JOB_COUNT);
      setup(count_batch[i]);
    end
    wait_counts_zero();
    gap_percent = 0;
    write_ready_percent = 100;
    loc_ready_percent = 100;
    walk_delay = 10;
    loc_hold[0] = 1'b1;
    hold_walks = 1;

    for (int k = 0; k < records; k++) post_record(held_batch, 0, 0, 0, 2);
    while (!(dut.place.rec_full_reg[0] && !dut.place.loc_space_reg && !dut.locate.room[0] &&
             dut.locate.head_valid && dut.locate.choice[0] && !dut.locate.pause_reg &&
             !dut.locate.pause_more_reg) &&
           waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    check("locate record held in its slot", waited < 1000, 1'b1);
    check("cluster 0 queue full", dut.locate.room[0], 1'b0);
    check("cluster 0 chosen while full", dut.locate.head_valid && dut.locate.choice[0] &&
          !dut.locate.head_take, 1'b1);

    // Cluster 1 and the read decoder send without gaps
    for (int i = 0; i < 3; i++)
      for (int r = 0; r < 4000; r++) post_summary(count_batch[i], r, `KN_ST_OK, CLUSTERS);
    fork
      begin
        for (int r = 0; r < 4000; r++) begin
          post_record(smem_batch, 1, 0, r);
          post_summary(smem_batch, r, `KN_ST_OK);
          while (rec_queue[1].size() > 2) @(posedge clk);
        end
        fed = 1;
      end
    join_none
    repeat (20) @(posedge clk);
    for (int t = 0; t < window; t++) begin
      @(posedge clk);
      if (dut.place.select_fire) placed_items++;
      if (dut.place.grant[0]) held_grants++;
    end
    $display("placed %0d items in %0d cycles with cluster 0's locate work queue full",
             placed_items, window);
    check("items placed while cluster 0 is full", placed_items, window);
    check("locate records placed while the shared queue is full", held_grants, 0);
    check("cluster 0 locate work still offered", loc_valid[0], 1'b1);

    // The other clusters' walks finish and their counts fall
    full_before = handed_while_full;
    positions_before = positions_taken;
    foreach (walks[i]) if (walks[i].cluster != 0) walks[i].held = 0;
    foreach (walks[i]) walks[i].due = cycle;
    waited = 0;
    while (handed_while_full == full_before && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check("work handed out while cluster 0's queue is full", handed_while_full > full_before,
          1'b1);
    check("positions taken while cluster 0's queue is full", positions_taken > positions_before,
          1'b1);
    check("cluster 0 queue still full", dut.locate.room[0], 1'b0);

    loc_hold[0] = 1'b0;
    hold_walks = 0;
    release_walks();
    post_summary(held_batch, 0, `KN_ST_OK);
    wait (fed);
    wait_until_quiet(60000);
    gap_percent = 40;
    write_ready_percent = 70;
    loc_ready_percent = 70;
    walk_delay = 60;
    check("ring 12 completions", completions[12], ring12_before + 1);
    check("ring 1 completions", completions[1], ring1_before + 1);
    check("ring 0 completions", completions[0], ring0_before + 3);
    check_counts(held_batch, 0, records, 2 * records, 0);
    check_area(held_batch);
    check_area(smem_batch);
    for (int i = 0; i < 3; i++) check_area(count_batch[i]);
    wait_counts_zero();
  endtask

  // Hold every cluster's locate work: one-position records of the filler
  // read fill the cluster queues and the shared queue, and the next locate
  // record waits in its input slot
  task automatic hold_locate_work(input int batch, input int read);
    wait_work();
    wait_counts_zero();
    loc_hold = '1;
    for (int k = 0; k < WORK_CAPACITY; k++) post_record(batch, 0, 0, read, 1);
    wait_records();
  endtask

  task automatic wait_both_held(input string what, input bit summary_offered = 0);
    int waited = 0;
    while (!(dut.place.rec_full_reg[0] && dut.place.sum_full_reg[0] &&
             (!summary_offered || sum_valid[0])) && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    check({what, " held in the input slots"},
          dut.place.rec_full_reg[0] && dut.place.sum_full_reg[0], 1'b1);
  endtask

  task automatic release_locate_work;
    loc_hold = '0;
    repeat (100) @(posedge clk);
    wait_work();
  endtask

  // A record and its summary, and two summaries of one context, wait until
  // they pass the pipeline on consecutive cycles. Each hold takes
  // 2 * WORK_CAPACITY slots, and the records that must not fit are sized from
  // it; the counts below follow the locate rule.
  task automatic phase_stalled_pairs;
    int batch;
    int filler = 4;
    int oversized = 2 * WORK_CAPACITY + 20;
    int before_record = summary_behind_record;
    int before_failed = summary_behind_failed;
    int before_summary = summary_behind_summary;
    $display("phase: summaries right behind a record or summary of their context");
    cfg_cpl_size[13] = 3;
    auto_consume[13] = 1;
    allocate(13, batch, 5, `KN_JOB_LOCATE, 6 * WORK_CAPACITY + 18);
    setup(batch);
    gap_percent = 0;
    loc_ready_percent = 100;

    // Read 0: a record that fits, then its summary
    hold_locate_work(batch, filler);
    post_record(batch, 0, 0, 0, 2);
    wait_records();
    post_summary(batch, 0, `KN_ST_OK);
    wait_both_held("record and summary of read 0");
    release_locate_work();

    // Read 1: one record written, then one that does not fit
    post_record(batch, 0, 0, 1, 1);
    wait_records();
    wait_work();
    hold_locate_work(batch, filler);
    post_record(batch, 0, 0, 1, oversized);
    wait_records();
    post_summary(batch, 1, `KN_ST_OK);
    wait_both_held("failed record and summary of read 1");
    release_locate_work();

    // Read 2 writes one record and fails one; read 3 takes its context and
    // has no records. Both summaries wait behind one more filler record.
    post_record(batch, 0, 0, 2, 1);
    post_record(batch, 0, 0, 2, oversized);
    wait_records();
    wait_work();
    hold_locate_work(batch, filler);
    post_record(batch, 0, 0, filler, 1);
    wait_records();
    post_summary(batch, 2, `KN_ST_OK);
    bind_read(batch, 3, 0, read_ctx[read_key(batch, 2)], 1);
    post_summary(batch, 3, `KN_ST_OK);
    wait_both_held("summaries of reads 2 and 3", 1);
    release_locate_work();

    post_summary(batch, filler, `KN_ST_OK);
    gap_percent = 40;
    loc_ready_percent = 70;
    wait_until_quiet();
    check("ring 13 completions", completions[13], 3);
    check_counts(batch, 0, 1, 2, 0);
    check_counts(batch, 1, 1, 1, 1);
    check_counts(batch, 2, 1, 1, 1);
    check_counts(batch, 3, 0, 0, 0);
    check_counts(batch, filler, 3 * WORK_CAPACITY + 1, 3 * WORK_CAPACITY + 1, 0);
    check("summaries right behind their record", (summary_behind_record - before_record) >= 2,
          1'b1);
    check("summaries right behind a failed record", (summary_behind_failed - before_failed) >= 1,
          1'b1);
    check("summaries right behind a summary", (summary_behind_summary - before_summary) >= 1, 1'b1);
    check_area(batch);
  endtask

  // Every write of a batch but its last position's is answered, then that
  // position is taken while the host takes no write. The batch must stay open
  // with the write counted, and complete only after it is answered (the write
  // monitor checks the order).
  task automatic phase_held_writes;
    int batch;
    int waited = 0;
    bit settled_early = 0;
    logic [6:0] epoch;
    $display("phase: last position taken while host writes are held off");
    cfg_cpl_size[14] = 3;
    auto_consume[14] = 1;
    allocate(14, batch, 2, `KN_JOB_LOCATE, 20);
    setup(batch);
    epoch = batches[batch].epoch;
    hold_walks = 1;
    post_record(batch, 0, 0, 0, 3);
    post_record(batch, 1, 0, 1, 2);
    wait_records();
    wait_work();
    post_summary(batch, 0, `KN_ST_OK);
    post_summary(batch, 1, `KN_ST_OK);
    wait_summaries();
    for (int i = 0; i + 1 < walks.size(); i++) begin
      walks[i].held = 0;
      walks[i].due  = cycle;
    end
    repeat (30) @(posedge clk);
    while ((walks.size() > 1 || pos_valid || acks.size() != 0 || wr_valid || ack_valid) &&
           waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    repeat (5) @(posedge clk);
    check("only the last position pending", design_pending(epoch), 1);
    check("one position left", walks.size(), 1);

    write_ready_percent = 0;
    repeat (3) @(posedge clk);
    hold_walks = 0;
    walks[0].held = 0;
    walks[0].due = cycle;
    waited = 0;
    while (waited < 300) begin
      @(posedge clk);
      if (dut.settled[epoch]) settled_early = 1;
      if (walks.size() == 0 && !pos_valid) waited++;
    end
    check("epoch settled with its last position unanswered", settled_early, 1'b0);
    check("slots reserved", design_records(epoch), 17'(batches[batch].records));
    check("only the position write pending", design_pending(epoch), 1);
    check("ring 14 completions with writes held off", completions[14], 1);

    write_ready_percent = 20;
    ack_delay_max = 200;
    wait_until_quiet();
    write_ready_percent = 70;
    ack_delay_max = 40;
    check("ring 14 completions", completions[14], 2);
    check_area(batch);
  endtask

  // Records of a locate batch and the positions of earlier ones arrive
  // together, so a record leaves stage C in the cycle a position of the
  // same epoch is counted. Every slot must be counted filled.
  task automatic phase_record_with_position;
    int batch;
    int before_count = record_with_position;
    int waited = 0;
    logic [6:0] epoch;
    $display("phase: a record and a position of one epoch in one cycle");
    allocate(12, batch, 2, `KN_JOB_LOCATE, 200);
    setup(batch);
    epoch = batches[batch].epoch;
    gap_percent = 0;
    loc_ready_percent = 100;
    walk_delay = 4;
    write_ready_percent = 20;
    ack_delay_max = 200;
    for (int k = 0; k < 40; k++) begin
      post_record(batch, 0, 0, 0, 1);
      post_record(batch, 1, 0, 1, 1);
    end
    wait_records();
    wait_work();
    while ((walks.size() != 0 || pos_valid) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    waited = 0;
    while ((acks.size() != 0 || wr_valid || ack_valid) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    repeat (5) @(posedge clk);
    check("only the two summaries pending", design_pending(epoch), 2);
    check("slots reserved by the records", design_records(epoch), 17'd160);
    check("records and positions in one cycle", (record_with_position - before_count) >= 1, 1'b1);
    $display("records and positions of one epoch counted in one cycle: %0d",
             record_with_position - before_count);
    write_ready_percent = 20;
    post_summary(batch, 0, `KN_ST_OK);
    post_summary(batch, 1, `KN_ST_OK);
    wait_until_quiet();
    gap_percent = 40;
    loc_ready_percent = 70;
    walk_delay = 60;
    write_ready_percent = 70;
    ack_delay_max = 40;
    check_counts(batch, 0, 40, 40, 0);
    check_counts(batch, 1, 40, 40, 0);
    check_area(batch);
  endtask

  // Four epochs set up in consecutive cycles with 1, 0, 0 and 2 reads, the
  // empty ones as faulted descriptors. Only the last batch gets its
  // summaries at first, so ring 0 completes both of its batches and ring 1
  // must wait for the summary of its first one.
  task automatic phase_setup_run;
    int first, empty[2], last;
    int done[2];
    logic [6:0] epoch;
    $display("phase: epochs set up in consecutive cycles");
    for (int q = 0; q < 2; q++) done[q] = completions[q];
    allocate(1, first, 1, `KN_JOB_COUNT);
    allocate(0, empty[0], 0, 8'hFF);
    allocate(1, last, 2, `KN_JOB_COUNT);
    allocate(0, empty[1], 0, 8'hB9);
    setup(first);
    setup(empty[0], `KN_ST_DESC_FAULT);
    setup(empty[1], `KN_ST_DESC_FAULT);
    setup(last);
    epoch = batches[first].epoch;

    post_summary(last, 1, `KN_ST_OK);
    post_summary(last, 0, `KN_ST_OK);
    wait_until_quiet(20000, 1);
    check("ring 0 completions of the empty batches", completions[0] - done[0], 2);
    check("ring 1 completions before the first summary", completions[1] - done[1], 0);
    check("ring 1 open before the first summary", ring_open[1], 1'b1);
    check("first batch settled before its summary", dut.epochs.settled[epoch], 1'b0);

    post_summary(first, 0, `KN_ST_OK);
    wait_until_quiet();
    check("ring 1 completions", completions[1] - done[1], 2);
    check_area(first);
    check_area(last);
  endtask

  // Fast traffic: no gaps, every write taken at once, short walks
  task automatic set_fast_traffic(input bit fast);
    gap_percent = fast ? 0 : 40;
    write_ready_percent = fast ? 100 : 70;
    loc_ready_percent = fast ? 100 : 70;
    walk_delay = fast ? 2 : 60;
  endtask

  // Every write, the last summary, record and position of each batch among
  // them, is answered in the cycle after its handshake
  task automatic phase_quick_responses;
    int located, counted;
    int quick_before = quick_acks;
    int done[2];
    $display("phase: write responses in the cycle after the write");
    wait_until_quiet();
    for (int q = 0; q < 2; q++) begin
      cfg_cpl_size[q] = 3;
      auto_consume[q] = 1;
      done[q] = completions[q];
    end
    ack_at_once = 1;
    set_fast_traffic(1);
    allocate(0, located, 4, `KN_JOB_LOCATE, 40);
    setup(located);
    allocate(1, counted, 24, `KN_JOB_COUNT);
    setup(counted);
    for (int r = 0; r < 4; r++) begin
      post_record(located, r % CLUSTERS, 0, r, 1 + r);
      post_record(located, r % CLUSTERS, 0, r, 2);
    end
    for (int r = 0; r < 4; r++) post_summary(located, r, `KN_ST_OK);
    for (int r = 0; r < 24; r++) post_summary(counted, r, `KN_ST_OK);
    wait_until_quiet();
    ack_at_once = 0;
    set_fast_traffic(0);
    check("ring 0 completions", completions[0] - done[0], 1);
    check("ring 1 completions", completions[1] - done[1], 1);
    check("responses in the cycle after the write", (quick_acks - quick_before) >= 40, 1'b1);
    check_area(located);
    check_area(counted);
  endtask

  // A batch's records stream in while another batch's summaries are
  // answered at once, so a count read meets a row write of its own epoch and
  // a batch settles beside another batch's reservation
  task automatic phase_reservation_beside_response;
    int streaming, closing[3];
    int own_before = read_beside_own_row;
    int other_before = settle_beside_other_row;
    int done[2];
    $display("phase: reservations beside the last summary's response");
    wait_until_quiet();
    for (int q = 0; q < 2; q++) done[q] = completions[q];
    ack_at_once = 1;
    set_fast_traffic(1);
    allocate(0, streaming, 2, `KN_JOB_SMEM, 200);
    setup(streaming);
    for (int k = 0; k < 3; k++) begin
      allocate(1, closing[k], 2 + k, `KN_JOB_COUNT);
      setup(closing[k]);
    end
    for (int k = 0; k < 60; k++) post_record(streaming, k % CLUSTERS, 0, k % 2);
    repeat (10) @(posedge clk);
    for (int k = 0; k < 3; k++)
      for (int r = 0; r < 2 + k; r++) post_summary(closing[k], r, `KN_ST_OK, CLUSTERS);
    wait_records();
    for (int r = 0; r < 2; r++) post_summary(streaming, r, `KN_ST_OK);
    wait_until_quiet();
    ack_at_once = 0;
    set_fast_traffic(0);
    check("ring 0 completions", completions[0] - done[0], 1);
    check("ring 1 completions", completions[1] - done[1], 3);
    check("count reads beside their own row write", (read_beside_own_row - own_before) >= 1, 1'b1);
    check("epochs settled beside another epoch's row write",
          (settle_beside_other_row - other_before) >= 1, 1'b1);
    check_area(streaming);
    for (int k = 0; k < 3; k++) check_area(closing[k]);
  endtask

  // Count batches of one read each on rings 8 to 15 until every epoch but
  // the ones left is allocated; their summaries come later
  task automatic hold_epochs(input int left, inout int held[$]);
    int open = 0;
    for (int e = 0; e < EPOCHS; e++) if (dut.allocated[e]) open++;
    for (int q = 8; q < 16; q++) begin
      cfg_cpl_size[q] = 4;
      auto_consume[q] = 1;
    end
    for (int k = 0; open + k < EPOCHS - left; k++) begin
      automatic int index;
      automatic int ring = -1;
      repeat (2) @(posedge clk);
      for (int q = 0; q < 8; q++) if (ring < 0 && ring_credit[8+(k+q)%8]) ring = 8 + (k + q) % 8;
      check("ring with completion credit", ring >= 0, 1'b1);
      allocate(ring, index, 1, `KN_JOB_COUNT);
      setup(index);
      held.push_back(index);
    end
  endtask

  task automatic release_epochs(inout int held[$]);
    foreach (held[i]) post_summary(held[i], 0, `KN_ST_OK, CLUSTERS);
    held.delete();
  endtask

  // Ring 4's completion write fails, so its later epochs are freed without a
  // record as soon as they settle. Every other epoch is held, so the epoch
  // freed next is at once allocated and set up again for ring 5. Its last
  // update before that is a dropped position: the batch had a write error.
  task automatic phase_quick_reuse;
    int failing, reused, next;
    int held[$];
    logic [6:0] epoch;
    logic [63:0] slot_addr;
    longint gap_before = setup_gap_least;
    $display("phase: an epoch set up again right after its release");
    wait_until_quiet();
    pulse_clear(4);
    seq_next[4] = 0;
    cfg_cpl_size[4] = 2;
    cfg_cpl_size[5] = 3;
    auto_consume[4] = 1;
    auto_consume[5] = 1;
    slot_addr = cfg_cpl_base[4];
    bad_beat[slot_addr] = 1;
    allocate(4, failing, 1, `KN_JOB_COUNT);
    setup(failing);
    allocate(4, reused, 1, `KN_JOB_LOCATE, 8);
    setup(reused);
    epoch = batches[reused].epoch;
    hold_epochs(0, held);
    check("every epoch allocated", dut.allocated, {EPOCHS{1'b1}});

    hold_walks = 1;
    post_record(reused, 0, 0, 0, 3);
    wait_records();
    wait_work();
    post_summary(failing, 0, `KN_ST_OK, CLUSTERS);
    while (!ring_fault[4]) @(posedge clk);
    while (dut.allocated[batches[failing].epoch]) @(posedge clk);
    hold_epochs(0, held);
    bad = batches[reused].res_addr;
    bad_beat[bad] = 1;
    post_summary(reused, 0, `KN_ST_OK);
    while (!dut.epochs.write_error_reg[epoch]) @(posedge clk);
    batches[reused].drop_positions = 1;
    batches[reused].status = `KN_ST_WRITE_ERROR;

    // The next allocation waits for the reused epoch
    set_fast_traffic(1);
    ack_at_once = 1;
    hold_walks = 0;
    release_walks();
    allocate(5, next, 1, `KN_JOB_COUNT);
    setup(next);
    post_summary(next, 0, `KN_ST_OK, CLUSTERS);
    check("epoch reused", batches[next].epoch, epoch);
    release_epochs(held);
    wait_until_quiet();
    ack_at_once = 0;
    set_fast_traffic(0);
    bad_beat.delete(bad);
    bad_beat.delete(slot_addr);
    $display("least cycles from an epoch's last count update to its next setup: %0d",
             setup_gap_least);
    check("reuse within 12 cycles of the last update", setup_gap_least < gap_before &&
          setup_gap_least <= 12, 1'b1);
    check("ring 4 CPL_PROD", cpl_prod[4*16+:16], 16'd0);
    check("ring 4 open", ring_open[4], 1'b0);
    void'(expected_order[4].pop_front());
    void'(expected_order[4].pop_front());
    foreach (positions_sent[i])
      if (positions_sent[i].batch == reused)
        check($sformatf("position at slot %0d after the write error", positions_sent[i].slot),
              writes_seen.exists(record_base(reused) + 32 * positions_sent[i].slot), 1'b0);
    check_area(next);
    pulse_clear(4);
  endtask

  // Positions of an aborted ring come back while ring 0's summaries are
  // answered in every cycle. A dropped position is counted only in a cycle
  // without a response of another epoch, so the drop queue fills, the
  // position port closes, and the drops go in once the responses pause.
  task automatic phase_drops_full;
    int aborted, streaming;
    int full_before = drops_full_cycles;
    int done[2];
    bit ready_while_full = 0;
    $display("phase: drop queue full behind responses of another epoch");
    drop_wait_longest = 0;
    wait_until_quiet();
    done[0] = completions[0];
    done[1] = completions[15];
    cfg_cpl_size[0] = 3;
    auto_consume[0] = 1;
    cfg_cpl_size[15] = 3;
    auto_consume[15] = 1;
    allocate(15, aborted, 2, `KN_JOB_LOCATE, 40);
    setup(aborted);
    allocate(0, streaming, 1500, `KN_JOB_COUNT);
    setup(streaming);
    hold_walks = 1;
    post_record(aborted, 0, 0, 0, 12);
    post_record(aborted, 1, 0, 1, 12);
    wait_records();
    wait_work();
    post_summary(aborted, 0, `KN_ST_OK);
    post_summary(aborted, 1, `KN_ST_OK);
    wait_summaries();
    pulse_abort(15);
    batches[aborted].drop_positions = 1;
    batches[aborted].status = `KN_ST_ABORTED;

    ack_at_once = 1;
    set_fast_traffic(1);
    walk_delay = 0;
    for (int r = 0; r < 1500; r++) post_summary(streaming, r, `KN_ST_OK, CLUSTERS);
    while (!wr_valid) @(posedge clk);
    repeat (20) @(posedge clk);
    hold_walks = 0;
    release_walks();
    fork
      begin
        while (walks.size() != 0 || pos_valid) begin
          @(posedge clk);
          if (dut.drops_queued == 8 && pos_ready) ready_while_full = 1;
        end
      end
    join
    wait_until_quiet();
    ack_at_once = 0;
    set_fast_traffic(0);
    $display("cycles with the drop queue full: %0d, longest wait of a dropped position: %0d",
             drops_full_cycles - full_before, drop_wait_longest);
    check("drop queue full", (drops_full_cycles - full_before) >= 1, 1'b1);
    check("dropped positions wait less than 100 cycles", drop_wait_longest < 100, 1'b1);
    check("position port open with the drop queue full", ready_while_full, 1'b0);
    check("ring 0 completions", completions[0] - done[0], 1);
    check("ring 15 completions", completions[15] - done[1], 1);
    check("ring 15 abort done", ring_abort_done[15], 1'b1);
    check_area(aborted);
    check_area(streaming);
    pulse_clear(15);
  endtask

  // Every epoch open: two locate batches with walks out, the rest count
  // batches, spread over rings 8 to 15. Some reads and positions end with
  // MEM_ERROR, then ring 8 is aborted with all its batches open. Every batch
  // completes in ring order, ring 8's with ABORTED.
  task automatic phase_every_epoch_open;
    int located[2];
    int held[$];
    int done_before[16];
    int expected[16];
    bit refused = 1;
    $display("phase: abort and MEM_ERROR with every epoch open");
    wait_until_quiet();
    for (int q = 0; q < 16; q++) begin
      done_before[q] = completions[q];
      expected[q] = 0;
    end
    for (int q = 8; q < 16; q++) begin
      cfg_cpl_size[q] = 4;
      auto_consume[q] = 1;
    end
    hold_walks = 1;
    for (int k = 0; k < 2; k++) begin
      allocate(8 + k, located[k], 2, `KN_JOB_LOCATE, 20);
      setup(located[k]);
      expected[8+k]++;
      position_status_next = (k == 1) ? `KN_ST_MEM_ERROR : `KN_ST_OK;
      post_record(located[k], k % CLUSTERS, 0, 0, 3);
      post_record(located[k], k % CLUSTERS, 0, 1, 2);
      wait_records();
      wait_work();
    end
    position_status_next = `KN_ST_OK;
    hold_epochs(0, held);
    foreach (held[i]) expected[batches[held[i]].ring]++;
    check("every epoch allocated", dut.allocated, {EPOCHS{1'b1}});
    alloc_valid <= 1'b1;
    alloc_ring  <= 9;
    repeat (20) begin
      @(posedge clk);
      if (alloc_ready) refused = 0;
    end
    alloc_valid <= 1'b0;
    check("allocation refused with every epoch open", refused, 1'b1);

    // MEM_ERROR reads on every ring but the aborted one, then the abort
    foreach (held[i])
      if (batches[held[i]].ring != 8 && i % 3 == 0)
        post_summary(held[i], 0, `KN_ST_MEM_ERROR, CLUSTERS);
    post_summary(located[1], 0, `KN_ST_MEM_ERROR);
    wait_summaries();
    pulse_abort(8);
    batches[located[0]].status = `KN_ST_ABORTED;
    batches[located[0]].drop_positions = 1;
    foreach (held[i]) if (batches[held[i]].ring == 8) batches[held[i]].status = `KN_ST_ABORTED;
    foreach (held[i])
      if (batches[held[i]].ring == 8 || i % 3 != 0)
        post_summary(held[i], 0, (batches[held[i]].ring == 8) ? `KN_ST_ABORTED : `KN_ST_OK,
                     CLUSTERS);
    post_summary(located[0], 0, `KN_ST_OK);
    post_summary(located[0], 1, `KN_ST_OK);
    post_summary(located[1], 1, `KN_ST_OK);
    hold_walks = 0;
    release_walks();
    wait_until_quiet(60000);
    for (int q = 8; q < 16; q++)
      check($sformatf("ring %0d completions", q), completions[q] - done_before[q], expected[q]);
    check("ring 8 abort done", ring_abort_done[8], 1'b1);
    check("ring 9 first error", ring_error[9*8+:8], `KN_ST_MEM_ERROR);
    check_area(located[0]);
    check_area(located[1]);
    foreach (held[i]) check_area(held[i]);
    pulse_clear(8);
  endtask

  // Reset while dropped positions wait in the drop queue and responses are
  // being counted, then every epoch number is used again. A count, drop or
  // settled bit left from before the reset would end a batch early or never.
  task automatic phase_reset_counts;
    int aborted, streaming;
    int resumed[$];
    int waited = 0;
    $display("phase: reset with count updates and dropped positions in flight");
    wait_until_quiet();
    cfg_cpl_size[0] = 3;
    auto_consume[0] = 1;
    cfg_cpl_size[15] = 3;
    auto_consume[15] = 1;
    allocate(15, aborted, 2, `KN_JOB_LOCATE, 40);
    setup(aborted);
    allocate(0, streaming, 400, `KN_JOB_COUNT);
    setup(streaming);
    hold_walks = 1;
    post_record(aborted, 0, 0, 0, 10);
    post_record(aborted, 1, 0, 1, 10);
    wait_records();
    wait_work();
    post_summary(aborted, 0, `KN_ST_OK);
    wait_summaries();
    pulse_abort(15);
    batches[aborted].drop_positions = 1;
    ack_at_once = 1;
    set_fast_traffic(1);
    walk_delay = 0;
    for (int r = 0; r < 400; r++) post_summary(streaming, r, `KN_ST_OK, CLUSTERS);
    while (!wr_valid) @(posedge clk);
    hold_walks = 0;
    release_walks();
    while (!(dut.drops_queued >= 2 && dut.epochs.c1_valid_reg && dut.epochs.c2_valid_reg) &&
           waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check("drops queued and updates in flight at the reset", waited < 2000, 1'b1);

    @(negedge clk);
    rst_n = 1'b0;
    ack_at_once = 0;
    set_fast_traffic(0);
    acks.delete();
    foreach (sum_queue[src]) sum_queue[src].delete();
    foreach (rec_queue[c]) rec_queue[c].delete();
    foreach (work_expected[c]) work_expected[c].delete();
    work_pending.delete();
    walks.delete();
    forget_contexts();
    sum_valid = '0;
    rec_valid = '0;
    pos_valid = 1'b0;
    ep_valid = 1'b0;
    alloc_valid = 1'b0;
    ring_abort_req = '0;
    for (int q = 0; q < 16; q++) begin
      expected_order[q].delete();
      last_prod[q] = 16'd0;
      cfg_cpl_cons[q] = 16'd0;
      seq_next[q] = 0;
      completions[q] = 0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Every epoch number again, each batch with one to three reads
    for (int k = 0; k < EPOCHS; k++) begin
      automatic int index;
      automatic int ring = k % 8;
      cfg_cpl_size[ring] = 4;
      auto_consume[ring] = 1;
      allocate(ring, index, 1 + k % 3, `KN_JOB_COUNT);
      setup(index);
      resumed.push_back(index);
    end
    foreach (resumed[i])
      for (int r = 0; r < batches[resumed[i]].count; r++)
        post_summary(resumed[i], r, `KN_ST_OK);
    wait_until_quiet();
    for (int q = 0; q < 8; q++)
      check($sformatf("ring %0d completions after the reset", q), completions[q],
            (EPOCHS + 7 - q) / 8);
    foreach (resumed[i]) check_area(resumed[i]);
  endtask

  // Completions of six rings drain while host writes are held off, so they
  // queue for the write port up to the queue's depth of four
  task automatic phase_completion_queue;
    int index[6];
    int earlier[6];
    int waited = 0;
    $display("phase: completions of six rings queued behind held writes");
    wait_until_quiet();
    ack_delay_max = 300;
    for (int q = 0; q < 6; q++) begin
      cfg_cpl_size[q] = 3;
      auto_consume[q] = 1;
      earlier[q] = completions[q];
      allocate(q, index[q], 1, `KN_JOB_COUNT);
      setup(index[q]);
    end
    for (int q = 0; q < 6; q++) post_summary(index[q], 0, `KN_ST_OK);
    wait_summaries();
    while (acks.size() < 6 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    write_ready_percent = 0;
    repeat (800) @(posedge clk);
    check("completions queued with writes held off", dut.out.cpl_count, 4);
    write_ready_percent = 70;
    ack_delay_max = 40;
    wait_until_quiet();
    for (int q = 0; q < 6; q++) begin
      check($sformatf("ring %0d completions after the held writes", q), completions[q],
            earlier[q] + 1);
      check_area(index[q]);
    end
  endtask

  // Later errors of a ring that already holds a code: each error pulses the
  // error interrupt once, an ABORTED summary does not, and the code stays the
  // first one
  task automatic check_later_error(input int ring, input int base, input int pulses,
                                   input string after);
    wait_until_quiet(20000, 1);
    check($sformatf("ring %0d error interrupts up to %s", ring, after), irq_err_count[ring] - base,
          pulses);
    check($sformatf("ring %0d error after %s", ring, after), ring_error[ring*8+:8],
          `KN_ST_WRITE_ERROR);
  endtask

  task automatic phase_later_errors;
    int first, second;
    int base, done;
    $display("phase: error interrupts after the first error");
    wait_until_quiet();
    pulse_clear(6);
    seq_next[6] = 0;
    base = irq_err_count[6];
    done = completions[6];
    allocate(6, first, 6, `KN_JOB_COUNT);
    setup(first);
    allocate(6, second, 2, `KN_JOB_COUNT);
    setup(second);
    batches[first].status  = `KN_ST_WRITE_ERROR;
    batches[second].status = `KN_ST_WRITE_ERROR;
    bad_beat[batches[first].res_addr] = 1;
    bad_beat[batches[second].res_addr] = 1;

    post_summary(first, 0, `KN_ST_OK);
    check_later_error(6, base, 1, "the first write error");
    post_summary(first, 2, `KN_ST_MEM_ERROR);
    check_later_error(6, base, 2, "a MEM_ERROR read");
    post_summary(first, 3, `KN_ST_FORMAT_ERROR);
    check_later_error(6, base, 3, "a FORMAT_ERROR read");
    post_summary(first, 4, `KN_ST_ABORTED);
    post_summary(first, 5, `KN_ST_ABORTED);
    check_later_error(6, base, 3, "two ABORTED reads");

    // Read 1 shares the failed beat. A batch reports WRITE_ERROR once, so
    // only the next batch's failed write counts.
    post_summary(first, 1, `KN_ST_OK);
    check_later_error(6, base, 3, "a second failed write of the batch");
    post_summary(second, 0, `KN_ST_OK);
    check_later_error(6, base, 4, "the next batch's write error");
    post_summary(second, 1, `KN_ST_OK);
    wait_until_quiet();
    check("ring 6 completions after the later errors", completions[6] - done, 2);
    check("ring 6 writes to the failed beat", writes_seen[batches[first].res_addr], 2);
    bad_beat.delete(batches[first].res_addr);
    bad_beat.delete(batches[second].res_addr);
    pulse_clear(6);
    repeat (2) @(posedge clk);
    check("ring 6 error after the clear", ring_error[6*8+:8], 8'h00);
  endtask

  initial begin
    for (int q = 0; q < 16; q++) begin
      cfg_cpl_base[q] = 64'h0000_0010_0000_0000 + 64'h1_0000 * q + 64'h20;
      cfg_cpl_size[q] = 4;
      cfg_cpl_cons[q] = 0;
      seq_next[q] = 0;
      completions[q] = 0;
      irq_cpl_count[q] = 0;
      irq_err_count[q] = 0;
      last_prod[q] = 0;
      auto_consume[q] = 0;
    end
    forget_contexts();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    phase_order();
    phase_credit();
    phase_completion_error();
    phase_write_error();
    phase_abort();
    phase_fault_and_overflow();
    phase_reset();
    phase_completion_in_flight();
    phase_reservation();
    phase_forwarding();
    phase_failed_forwarding();
    phase_write_error_walks();
    phase_walks();
    phase_abort_walks();
    phase_stalled_pairs();
    phase_held_writes();
    phase_record_with_position();
    phase_balance();
    phase_locate_hold();
    phase_setup_run();
    phase_quick_responses();
    phase_reservation_beside_response();
    phase_quick_reuse();
    phase_drops_full();
    phase_every_epoch_open();
    phase_reset_counts();
    phase_completion_queue();
    // Last, so that the phases above keep their random draws
    phase_later_errors();

    check("settled bits compared with the bench's count", settled_seen > 0, 1'b1);
    $display("count reads beside their own row write: %0d, settles beside another row write: %0d",
             read_beside_own_row, settle_beside_other_row);
    check("busy at the end", busy, 1'b0);
    check("open rings at the end", ring_open, 16'h0);
    check("walks left at the end", walks.size(), 0);
    foreach (work_expected[c])
    check($sformatf("cluster %0d locate work missing at the end", c), work_expected[c].size(), 0);
    check("locate work never handed out", work_pending.size(), 0);
    for (int c = 0; c < CLUSTERS; c++)
      check($sformatf("cluster %0d walks outstanding at the end", c),
            dut.locate.outstanding[c*20+:20], 0);
    $display("locate work handed out: %0d by the fewest walks, %0d by round-robin among ties",
             handed_fewest, handed_tied);
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("tb_ret failed");
    end
    $finish;
  end

  initial begin
    #1000000;
    $display("TEST FAILED: watchdog");
    $error("watchdog");
    $finish;
  end

endmodule

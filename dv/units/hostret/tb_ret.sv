// kn_ret and kn_err test: epochs, completion order, credit, write errors, abort
`include "kn_defs.vh"

`ifndef TB_EPOCHS
`define TB_EPOCHS 8
`endif

module tb_ret;

  localparam EPOCHS = `TB_EPOCHS;
  localparam CLUSTERS = 2;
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
  logic [1:0] ep_job;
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
  logic [CLUSTERS-1:0] rec_valid = '0;
  wire [CLUSTERS-1:0] rec_ready;
  logic [CLUSTERS*7-1:0] rec_epoch;
  logic [CLUSTERS*256-1:0] rec_data;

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
  wire busy;

  kn_ret #(
      .CLUSTERS(CLUSTERS),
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
      .s_rec_valid  (rec_valid),
      .s_rec_ready  (rec_ready),
      .s_rec_epoch  (rec_epoch),
      .s_rec_data   (rec_data),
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
      .s_err_valid      ({ret_err_valid, 2'b00}),
      .s_err_ring       ({ret_err_ring, 8'h00}),
      .s_err_code       ({ret_err_code, 16'h0000}),
      .ring_stop        (ring_stop),
      .ring_drop        (ring_drop),
      .ring_abort_active(ring_abort_active),
      .ring_abort_done  (ring_abort_done),
      .ring_fault       (ring_fault),
      .ring_error       (ring_error),
      .irq_err_event    (irq_err_event)
  );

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

  always @(posedge clk) begin
    if (rst_n && wr_valid && wr_ready) begin
      automatic logic [63:0] beat = {wr_addr[63:5], 5'd0};
      automatic bit fail = bad_beat.exists(beat);
      automatic ack_t entry;
      if (wr_addr[4:0] != 5'd0) begin
        errors++;
        $display("ERROR write address %h not 32-byte aligned", wr_addr);
      end
      if (!fail) begin
        for (int b = 0; b < 32; b++) if (wr_strb[b]) memory[beat+b] = wr_data[8*b+:8];
      end
      if (writes_seen.exists(beat)) writes_seen[beat]++;
      else writes_seen[beat] = 1;
      entry.epoch = wr_epoch;
      entry.error = fail;
      entry.due = cycle + $urandom_range(3, 40);
      acks.push_back(entry);
    end
  end

  always @(posedge clk) begin
    wr_ready <= rst_n && ($urandom_range(99) < write_ready_percent);
    ack_valid <= 1'b0;
    if (rst_n) begin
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

  function automatic logic [255:0] read_beat(input logic [63:0] addr);
    logic [255:0] value;
    for (int b = 0; b < 32; b++)
      value[8*b+:8] = memory.exists(addr + b) ? memory[addr+b] : 8'hxx;
    return value;
  endfunction

  // Batches and their expected completion records
  typedef struct {
    int ring;
    logic [6:0] epoch;
    logic [15:0] seq;
    logic [63:0] tag;
    logic [1:0] job;
    int count;
    logic [63:0] res_addr;
    int res_size;
    logic [7:0] status;
    int ok;
    int other;
    int records;
  } batch_t;

  batch_t batches[$];
  int expected_order[16][$];
  int seq_next[16];
  int completions[16];
  int irq_cpl_count[16];
  int irq_err_count[16];
  logic [15:0] last_prod[16];
  bit auto_consume[16];
  logic [63:0] next_area = 64'h0000_0020_0000_0000;

  // Completion monitor: each CPL_PROD step is checked against the oldest batch
  always @(posedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < 16; q++) begin
        automatic logic [15:0] prod = cpl_prod[q*16+:16];
        if (irq_cpl_event[q]) irq_cpl_count[q]++;
        if (irq_err_event[q]) irq_err_count[q]++;
        if (ring_clear[q]) last_prod[q] = 16'd0;
        else if (prod != last_prod[q]) begin
          automatic logic [15:0] mask = (16'd1 << cfg_cpl_size[q]) - 1;
          automatic logic [63:0] slot = cfg_cpl_base[q] + 32 * (last_prod[q] & mask);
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

  // Epoch allocation and setup, as the DMA and the read decoder drive them
  task automatic allocate(input int ring, output int index, input int count, input logic [1:0] job,
                          input int record_space = 0);
    batch_t b;
    alloc_valid <= 1'b1;
    alloc_ring  <= ring;
    do @(posedge clk); while (!alloc_ready);
    alloc_valid <= 1'b0;
    b.ring = ring;
    b.epoch = alloc_epoch;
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
    index = batches.size();
    batches.push_back(b);
    expected_order[ring].push_back(index);
  endtask

  task automatic setup(input int index, input logic [7:0] status = `KN_ST_OK);
    batch_t b = batches[index];
    ep_valid    <= 1'b1;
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
    ep_valid <= 1'b0;
    if (status != `KN_ST_OK) batches[index].status = status;
  endtask

  // Summary and record sources with random gaps
  typedef struct {
    int batch;
    int read;
    logic [7:0] status;
    logic [7:0] flags;
    logic [119:0] payload;
  } summary_t;
  summary_t sum_queue[SOURCES][$];
  summary_t sums_sent[$];

  typedef struct {
    int batch;
    logic [255:0] data;
  } record_t;
  record_t rec_queue[CLUSTERS][$];
  logic [255:0] records_sent[int][$];

  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    initial begin
      forever begin
        @(posedge clk);
        if (sum_valid[s] && sum_ready[s]) begin
          sums_sent.push_back(sum_queue[s].pop_front());
          sum_valid[s] <= 1'b0;
        end else if (!sum_valid[s] && sum_queue[s].size() != 0 && $urandom_range(99) < 60) begin
          sum_valid[s] <= 1'b1;
          sum_epoch[s*7+:7] <= batches[sum_queue[s][0].batch].epoch;
          sum_read[s*12+:12] <= sum_queue[s][0].read;
          sum_status[s*8+:8] <= sum_queue[s][0].status;
          sum_flags[s*8+:8] <= sum_queue[s][0].flags;
          sum_payload[s*120+:120] <= sum_queue[s][0].payload;
        end
      end
    end
  end

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_cluster
    initial begin
      forever begin
        @(posedge clk);
        if (rec_valid[c] && rec_ready[c]) begin
          automatic record_t item = rec_queue[c].pop_front();
          records_sent[item.batch].push_back(item.data);
          rec_valid[c] <= 1'b0;
        end else if (!rec_valid[c] && rec_queue[c].size() != 0 && $urandom_range(99) < 60) begin
          rec_valid[c] <= 1'b1;
          rec_epoch[c*7+:7] <= batches[rec_queue[c][0].batch].epoch;
          rec_data[c*256+:256] <= rec_queue[c][0].data;
        end
      end
    end
  end

  function automatic logic [119:0] random_payload(input logic [1:0] job);
    logic [119:0] value = {$urandom(), $urandom(), $urandom(), $urandom()};
    if (job != `KN_JOB_COUNT) value[119:48] = '0;
    return value;
  endfunction

  // Queue one summary; the expected counts follow its status
  task automatic post_summary(input int index, input int read, input logic [7:0] status,
                              input int source = -1);
    summary_t item;
    item.batch = index;
    item.read = read;
    item.status = status;
    item.flags = (batches[index].job == `KN_JOB_COUNT) ? 8'h00 : 8'($urandom_range(7));
    item.payload = random_payload(batches[index].job);
    if (status == `KN_ST_OK) batches[index].ok++;
    else batches[index].other++;
    sum_queue[(source < 0) ? $urandom_range(SOURCES - 1) : source].push_back(item);
  endtask

  task automatic post_record(input int index, input int cluster, input bit counted = 1);
    record_t item;
    item.batch = index;
    item.data = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                 $urandom(), $urandom()};
    if (counted) batches[index].records++;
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
      if (!queued && acks.size() == 0 && sum_valid == 0 && rec_valid == 0 && !wr_valid &&
          !ack_valid && (allow_open || !busy))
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
    while (rec_queue[0].size() != 0 || rec_queue[1].size() != 0 || rec_valid != 0)
      @(posedge clk);
  endtask

  // Summary table and record stream of a finished batch
  task automatic check_area(input int index);
    batch_t b = batches[index];
    foreach (sums_sent[i]) begin
      if (sums_sent[i].batch == index) begin
        automatic summary_t s = sums_sent[i];
        automatic logic [127:0] expected = (b.job == `KN_JOB_COUNT) ? {s.status, s.payload} :
            {s.status, s.flags, s.payload[111:0]};
        automatic logic [255:0] beat = read_beat({b.res_addr[63:5] + (s.read >> 1), 5'd0});
        automatic logic [127:0] entry = s.read[0] ? beat[255:128] : beat[127:0];
        check($sformatf("batch %0d summary %0d", index, s.read), entry, expected);
      end
    end
    if (records_sent.exists(index)) begin
      automatic logic [63:0] base = b.res_addr + ((16 * b.count + 31) / 32) * 32;
      for (int k = 0; k < b.records; k++)
        check($sformatf("batch %0d record %0d", index, k), read_beat(base + 32 * k),
              records_sent[index][k]);
    end
  endtask

  task automatic pulse_clear(input int ring);
    @(negedge clk);
    ring_clear[ring] = 1'b1;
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
      foreach (order[i]) for (int r = 0; r < batches[order[i]].count; r++)
        pairs.push_back(order[i] * 4096 + r);
      pairs.shuffle();
      foreach (pairs[i]) begin
        automatic int b = pairs[i] / 4096;
        automatic int r = pairs[i] % 4096;
        if (batches[b].job != `KN_JOB_COUNT && r == 0) begin
          post_record(b, 0);
          post_record(b, 0);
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
    check("ring 4 error interrupts", irq_err_count[4], 1);
    check("ring 4 stopped", ring_stop[4], 1'b1);
    check("ring 5 completions", completions[5], 1);
    check("ring 4 still open", ring_open[4], 1'b1);

    // The remaining epochs drain and are freed without records
    foreach (writes_seen[a]) if (a >= cfg_cpl_base[4] && a < cfg_cpl_base[4] + 128)
      area_before[a] = 8'(writes_seen[a]);
    post_summary(later[0], 1, `KN_ST_ABORTED);
    post_summary(later[0], 0, `KN_ST_ABORTED);
    post_summary(later[1], 0, `KN_ST_ABORTED);
    wait_until_quiet();
    check("ring 4 open after drain", ring_open[4], 1'b0);
    check("ring 4 CPL_PROD after drain", cpl_prod[4*16+:16], 16'd1);
    foreach (writes_seen[a]) if (a >= cfg_cpl_base[4] && a < cfg_cpl_base[4] + 128)
      check($sformatf("completion writes at %h", a), writes_seen[a],
            area_before.exists(a) ? area_before[a] : 0);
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
    post_record(batch, 0, 0);
    post_record(batch, 1, 0);
    wait_records();
    post_summary(batch, 0, `KN_ST_OK);
    post_summary(batch, 2, `KN_ST_OK);
    post_summary(batch, 3, `KN_ST_MEM_ERROR);
    batches[batch].status = `KN_ST_WRITE_ERROR;
    wait_until_quiet();
    bad_beat.delete(bad);
    check("ring 6 completions", completions[6], 1);
    check("ring 6 error interrupts", irq_err_count[6], 1);
    for (int k = 0; k < 2; k++)
      check($sformatf("record %0d before the error", k),
            read_beat(batches[batch].res_addr + 64 + 32 * k), records_sent[batch][k]);
    check("record after the error", ^read_beat(batches[batch].res_addr + 64 + 64), 1'bx);
  endtask

  // Abort: open epochs complete in order with ABORTED, then done
  task automatic phase_abort;
    int first, second;
    $display("phase: abort");
    cfg_cpl_size[7] = 3;
    auto_consume[7] = 1;
    allocate(7, first, 3, `KN_JOB_COUNT);
    allocate(7, second, 2, `KN_JOB_SMEM, 2);
    setup(first);
    setup(second);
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
    post_record(second, 0, 0);
    wait_records();
    post_summary(second, 1, `KN_ST_ABORTED);
    post_summary(first, 2, `KN_ST_ABORTED);
    post_summary(first, 1, `KN_ST_ABORTED);
    batches[first].status = `KN_ST_ABORTED;
    batches[second].status = `KN_ST_ABORTED;
    wait_until_quiet();
    check("ring 7 completions", completions[7], 2);
    check("ring 7 abort done", ring_abort_done[7], 1'b1);
    check("ring 7 abort active after", ring_abort_active[7], 1'b0);
    check("ring 7 error interrupts", irq_err_count[7], 1);
    pulse_clear(7);
    repeat (2) @(posedge clk);
    check("ring 7 abort done after clear", ring_abort_done[7], 1'b0);
    check("ring 7 drop after clear", ring_drop[7], 1'b0);
  endtask

  // A faulty descriptor completes with zero reads; a full area drops records
  task automatic phase_fault_and_overflow;
    int faulty, tight;
    $display("phase: descriptor fault and record overflow");
    cfg_cpl_size[8] = 2;
    auto_consume[8] = 1;
    allocate(8, faulty, 5, `KN_JOB_SMEM);
    setup(faulty, `KN_ST_DESC_FAULT);
    allocate(8, tight, 2, `KN_JOB_SMEM, 2);
    setup(tight);
    for (int k = 0; k < 4; k++) post_record(tight, 1, k < 2);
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
    alloc_valid = 1'b1;
    alloc_ring  = 9;
    ep_valid    = 1'b1;
    ep_epoch    = batches[interrupted].epoch;
    ep_ring     = 9;
    ep_status   = `KN_ST_OK;
    for (int s = 0; s < SOURCES; s++) post_summary(interrupted, s, `KN_ST_OK, s);
    for (int c = 0; c < CLUSTERS; c++) post_record(interrupted, c, 0);

    // The first edge resets the state, then every cycle is checked
    @(negedge clk);
    repeat (12) begin
      @(negedge clk);
      check("alloc ready in reset", alloc_ready, 1'b0);
      check("setup ready in reset", ep_ready, 1'b0);
      check("summary ready in reset", sum_ready, '0);
      check("record ready in reset", rec_ready, '0);
      check("write valid in reset", wr_valid, 1'b0);
      check("error valid in reset", ret_err_valid, 1'b0);
    end
    check("summaries offered in reset", (sum_valid != 0) && (rec_valid != 0), 1'b1);

    // Release with an allocation offered in the first cycle after reset
    foreach (sum_queue[s]) sum_queue[s].delete();
    foreach (rec_queue[c]) rec_queue[c].delete();
    sum_valid = '0;
    rec_valid = '0;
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
    check("ring 10 first error", ring_error[10*8+:8], `KN_ST_RING_FAULT);
    check("ring 10 open after drain", ring_open[10], 1'b0);
    for (int k = 0; k < 64; k++)
      check($sformatf("ring 10 completion slot %0d writes", k),
            writes_seen.exists(area + 32 * k) ? writes_seen[area+32*k] : 0, (k < 2) ? 1 : 0);
    check("ring 11 completions", completions[11], 5);
    check("ring 11 fault", ring_fault[11], 1'b0);
    for (int i = 0; i < 3; i++) void'(expected_order[10].pop_front());
    bad_beat.delete(bad);
    pulse_clear(10);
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

    check("busy at the end", busy, 1'b0);
    check("open rings at the end", ring_open, 16'h0);
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("tb_ret failed");
    end
    $finish;
  end

  initial begin
    #400000;
    $display("TEST FAILED: watchdog");
    $error("watchdog");
    $finish;
  end

endmodule

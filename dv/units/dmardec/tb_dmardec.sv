// kn_dma and kn_rdec against a host memory model and stubs of their neighbours
`include "kn_defs.vh"

module tb_dmardec;

  localparam CLUSTERS = 4;
  localparam CONTEXTS = 16;
  localparam CTX_W = 4;
  localparam FREE_W = CTX_W + 1;
  localparam RINGS = `KN_RINGS;
  localparam EPOCHS = 128;
  localparam longint unsigned WRITE_AREA = 64'h0000_0070_0000_0000;
  localparam longint unsigned WINDOW_BASE = 64'h0000_4000_0000_0000;
  localparam longint unsigned WINDOW_SPAN = 64'h0000_0001_0000_0000;
  localparam MAX_CYCLES = 600000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  longint cycle;
  int errors;

  // Host AXI4
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [63:0] awaddr, araddr;
  logic [7:0] awid, bid, arid, rid, awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache;
  logic [255:0] wdata, rdata;
  logic [31:0] wstrb;

  // Ring state
  logic [RINGS-1:0] ring_enable;
  logic [RINGS*64-1:0] ring_base;
  logic [RINGS*4-1:0] ring_size_log2;
  logic [RINGS*16-1:0] ring_prod;
  logic [RINGS-1:0] ring_doorbell;
  logic [RINGS-1:0] ring_stop;
  logic [RINGS-1:0] ring_clear;
  logic [RINGS*16-1:0] ring_cons;
  logic [RINGS-1:0] ring_fetching;
  logic [RINGS-1:0] ring_credit;
  logic [RINGS*64-1:0] win_base;
  logic [RINGS*64-1:0] win_limit;
  logic [RINGS-1:0] ring_drop;

  // Between the two units and their neighbours
  logic alloc_valid, alloc_ready;
  logic [3:0] alloc_ring;
  logic [6:0] alloc_epoch;
  logic desc_valid, desc_ready, desc_error;
  logic [  3:0] desc_ring;
  logic [ 15:0] desc_seq;
  logic [  6:0] desc_epoch;
  logic [511:0] desc_data;
  logic rd_valid, rd_ready;
  logic [63:0] rd_addr;
  logic [ 4:0] rd_beats;
  logic rdata_valid, rdata_ready, rdata_last, rdata_error;
  logic [255:0] rdata_data;
  logic wr_valid, wr_ready;
  logic [ 63:0] wr_addr;
  logic [255:0] wr_data;
  logic [ 31:0] wr_strb;
  logic [  6:0] wr_epoch;
  logic ack_valid, ack_error;
  logic [6:0] ack_epoch;
  logic dma_err_valid, rdec_err_valid;
  logic [3:0] dma_err_ring, rdec_err_ring;
  logic [7:0] dma_err_code, rdec_err_code;
  logic dma_busy, rdec_busy;
  logic ep_valid, ep_ready;
  logic [6:0] ep_epoch;
  logic [3:0] ep_ring;
  logic [15:0] ep_seq;
  logic [63:0] ep_tag;
  logic [`KN_JOB_BYTE_W-1:0] ep_job;
  logic [12:0] ep_count;
  logic [63:0] ep_res_addr;
  logic [31:0] ep_res_size;
  logic [7:0] ep_status;
  logic [CLUSTERS*FREE_W-1:0] cluster_free;
  logic [CLUSTERS-1:0] start_valid, start_ready;
  logic [ 1:0] start_job;
  logic [ 6:0] start_epoch;
  logic [ 3:0] start_ring;
  logic [11:0] start_read;
  logic [8:0] start_len, start_minlen;
  logic [9:0] start_cap;
  logic [8:0] start_reseed_len;
  logic [15:0] start_reseed_width;
  logic [3:0] start_word;
  logic start_last;
  logic [63:0] start_bases;
  logic [31:0] start_nmask;
  logic sum_valid, sum_ready;
  logic [ 6:0] sum_epoch;
  logic [11:0] sum_read;
  logic [7:0] sum_status, sum_flags;
  logic [119:0] sum_payload;

  kn_dma #(
      .EPOCHS(EPOCHS)
  ) dma (
      .clk               (clk),
      .rst_n             (rst_n),
      .m_axi_host_awvalid(awvalid),
      .m_axi_host_awready(awready),
      .m_axi_host_awaddr (awaddr),
      .m_axi_host_awid   (awid),
      .m_axi_host_awlen  (awlen),
      .m_axi_host_awsize (awsize),
      .m_axi_host_awburst(awburst),
      .m_axi_host_awcache(awcache),
      .m_axi_host_awprot (awprot),
      .m_axi_host_wvalid (wvalid),
      .m_axi_host_wready (wready),
      .m_axi_host_wdata  (wdata),
      .m_axi_host_wstrb  (wstrb),
      .m_axi_host_wlast  (wlast),
      .m_axi_host_bvalid (bvalid),
      .m_axi_host_bready (bready),
      .m_axi_host_bid    (bid),
      .m_axi_host_bresp  (bresp),
      .m_axi_host_arvalid(arvalid),
      .m_axi_host_arready(arready),
      .m_axi_host_araddr (araddr),
      .m_axi_host_arid   (arid),
      .m_axi_host_arlen  (arlen),
      .m_axi_host_arsize (arsize),
      .m_axi_host_arburst(arburst),
      .m_axi_host_arcache(arcache),
      .m_axi_host_arprot (arprot),
      .m_axi_host_rvalid (rvalid),
      .m_axi_host_rready (rready),
      .m_axi_host_rdata  (rdata),
      .m_axi_host_rid    (rid),
      .m_axi_host_rresp  (rresp),
      .m_axi_host_rlast  (rlast),
      .ring_enable       (ring_enable),
      .ring_base         (ring_base),
      .ring_size_log2    (ring_size_log2),
      .ring_prod         (ring_prod),
      .ring_doorbell     (ring_doorbell),
      .ring_stop         (ring_stop),
      .ring_clear        (ring_clear),
      .ring_cons         (ring_cons),
      .ring_fetching     (ring_fetching),
      .ring_credit       (ring_credit),
      .m_alloc_valid     (alloc_valid),
      .m_alloc_ready     (alloc_ready),
      .m_alloc_ring      (alloc_ring),
      .m_alloc_epoch     (alloc_epoch),
      .m_desc_valid      (desc_valid),
      .m_desc_ready      (desc_ready),
      .m_desc_ring       (desc_ring),
      .m_desc_seq        (desc_seq),
      .m_desc_epoch      (desc_epoch),
      .m_desc_data       (desc_data),
      .m_desc_error      (desc_error),
      .s_rd_valid        (rd_valid),
      .s_rd_ready        (rd_ready),
      .s_rd_addr         (rd_addr),
      .s_rd_beats        (rd_beats),
      .m_rdata_valid     (rdata_valid),
      .m_rdata_ready     (rdata_ready),
      .m_rdata_data      (rdata_data),
      .m_rdata_last      (rdata_last),
      .m_rdata_error     (rdata_error),
      .s_wr_valid        (wr_valid),
      .s_wr_ready        (wr_ready),
      .s_wr_addr         (wr_addr),
      .s_wr_data         (wr_data),
      .s_wr_strb         (wr_strb),
      .s_wr_epoch        (wr_epoch),
      .m_ack_valid       (ack_valid),
      .m_ack_epoch       (ack_epoch),
      .m_ack_error       (ack_error),
      .m_err_valid       (dma_err_valid),
      .m_err_ring        (dma_err_ring),
      .m_err_code        (dma_err_code),
      .busy              (dma_busy)
  );

  kn_rdec #(
      .CLUSTERS(CLUSTERS),
      .CONTEXTS(CONTEXTS)
  ) rdec (
      .clk                 (clk),
      .rst_n               (rst_n),
      .win_base            (win_base),
      .win_limit           (win_limit),
      .ring_drop           (ring_drop),
      .s_desc_valid        (desc_valid),
      .s_desc_ready        (desc_ready),
      .s_desc_ring         (desc_ring),
      .s_desc_seq          (desc_seq),
      .s_desc_epoch        (desc_epoch),
      .s_desc_data         (desc_data),
      .s_desc_error        (desc_error),
      .m_ep_valid          (ep_valid),
      .m_ep_ready          (ep_ready),
      .m_ep_epoch          (ep_epoch),
      .m_ep_ring           (ep_ring),
      .m_ep_seq            (ep_seq),
      .m_ep_tag            (ep_tag),
      .m_ep_job            (ep_job),
      .m_ep_count          (ep_count),
      .m_ep_res_addr       (ep_res_addr),
      .m_ep_res_size       (ep_res_size),
      .m_ep_status         (ep_status),
      .m_rd_valid          (rd_valid),
      .m_rd_ready          (rd_ready),
      .m_rd_addr           (rd_addr),
      .m_rd_beats          (rd_beats),
      .s_rdata_valid       (rdata_valid),
      .s_rdata_ready       (rdata_ready),
      .s_rdata_data        (rdata_data),
      .s_rdata_last        (rdata_last),
      .s_rdata_error       (rdata_error),
      .cluster_free        (cluster_free),
      .m_start_valid       (start_valid),
      .m_start_ready       (start_ready),
      .m_start_job         (start_job),
      .m_start_epoch       (start_epoch),
      .m_start_ring        (start_ring),
      .m_start_read        (start_read),
      .m_start_len         (start_len),
      .m_start_minlen      (start_minlen),
      .m_start_cap         (start_cap),
      .m_start_reseed_len  (start_reseed_len),
      .m_start_reseed_width(start_reseed_width),
      .m_start_word        (start_word),
      .m_start_last        (start_last),
      .m_start_bases       (start_bases),
      .m_start_nmask       (start_nmask),
      .m_sum_valid         (sum_valid),
      .m_sum_ready         (sum_ready),
      .m_sum_epoch         (sum_epoch),
      .m_sum_read          (sum_read),
      .m_sum_status        (sum_status),
      .m_sum_flags         (sum_flags),
      .m_sum_payload       (sum_payload),
      .m_err_valid         (rdec_err_valid),
      .m_err_ring          (rdec_err_ring),
      .m_err_code          (rdec_err_code),
      .busy                (rdec_busy)
  );

  // Traffic knobs, in percent or cycles
  int ar_ready_pct = 80;
  int r_offer_pct = 80;
  int latency_min = 20;
  int latency_max = 80;
  int aw_ready_pct = 70;
  int w_ready_pct = 70;
  int alloc_ready_pct = 80;
  int ep_ready_pct = 80;
  int sum_ready_pct = 80;
  int start_ready_pct = 80;
  int reseed_fault_pct = 6;
  // Random re-seed fields only in the re-seed tests, so that the other tests
  // keep the stimulus their mutant rows were drawn against
  bit reseed_draws = 0;
  bit interleave = 1'b1;

  task automatic fail(input string message);
    errors++;
    if (errors <= 40) $display("ERROR @%0d: %s", cycle, message);
  endtask

  always @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  // ---------------------------------------------------------------------
  // Host memory
  byte unsigned memory[longint unsigned];
  bit read_fault[longint unsigned];
  bit write_fault[longint unsigned];

  function automatic byte unsigned peek(input longint unsigned address);
    return memory.exists(address) ? memory[address] : 8'h00;
  endfunction

  function automatic void poke16(input longint unsigned address, input int value);
    memory[address]   = value[7:0];
    memory[address+1] = value[15:8];
  endfunction

  function automatic logic [255:0] beat_data(input longint unsigned address);
    logic [255:0] data;
    for (int i = 0; i < 32; i++) data[8*i+:8] = peek(address + i);
    return data;
  endfunction

  longint unsigned heap_next;

  function automatic longint unsigned heap_take(input int bytes, input int align);
    longint unsigned address = (heap_next + align - 1) & ~(longint'(align) - 1);
    heap_next = address + bytes;
    return address;
  endfunction

  // ---------------------------------------------------------------------
  // Read slave: per-ID burst queues, random latency, beats of different IDs interleave
  typedef struct {
    longint unsigned address;
    int beats;
    int beat;
    longint due;
  } burst_t;

  burst_t read_queue[256][$];
  int r_current;
  int allowed_beats[longint unsigned];
  int optional_beats[longint unsigned];
  int fetched_beats[longint unsigned];
  // Bursts at these beats are not answered until the entry is deleted
  bit read_hold[longint unsigned];

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      r_current = -1;
      for (int i = 0; i < 256; i++) read_queue[i].delete();
    end else begin
      if (arvalid && arready) begin
        burst_t burst;
        burst.address = araddr;
        burst.beats = arlen + 1;
        burst.beat = 0;
        burst.due = cycle + $urandom_range(latency_max, latency_min);
        read_queue[arid].push_back(burst);
        if (arid == 0) begin
          for (int i = 0; i < burst.beats; i++) begin
            longint unsigned beat;
            beat = (araddr >> 5) + i;
            if (allowed_beats.exists(beat) && allowed_beats[beat] != 0) allowed_beats[beat]--;
            else if (optional_beats.exists(beat) && optional_beats[beat] != 0)
              optional_beats[beat]--;
            else fail($sformatf("read of beat %h that no read needs", beat << 5));
            fetched_beats[beat] = fetched_beats.exists(beat) ? fetched_beats[beat] + 1 : 1;
          end
        end
      end
      arready <= ($urandom_range(99) < ar_ready_pct);

      if (rvalid && rready) begin
        burst_t head;
        head = read_queue[r_current][0];
        head.beat++;
        if (head.beat == head.beats) void'(read_queue[r_current].pop_front());
        else read_queue[r_current][0] = head;
        rvalid <= 1'b0;
      end
      if (!rvalid || rready) begin
        int ids  [$];
        int keep;
        ids.delete();
        keep = -1;
        for (int i = 0; i < 256; i++) begin
          if (read_queue[i].size() != 0 && read_queue[i][0].due <= cycle && !read_hold.exists(
                  read_queue[i][0].address >> 5
              )) begin
            ids.push_back(i);
            // Without interleaving a started burst finishes first
            if (read_queue[i][0].beat != 0) keep = i;
          end
        end
        if (ids.size() != 0 && $urandom_range(99) < r_offer_pct) begin
          int pick;
          burst_t burst;
          longint unsigned address;
          pick = (!interleave && keep >= 0) ? keep : ids[$urandom_range(ids.size()-1)];
          burst = read_queue[pick][0];
          address = burst.address + 32 * burst.beat;
          r_current = pick;
          rvalid <= 1'b1;
          rid <= pick[7:0];
          rdata <= beat_data(address);
          rresp <= read_fault.exists(address >> 5) ? `KN_RESP_SLVERR : `KN_RESP_OKAY;
          rlast <= (burst.beat == burst.beats - 1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Write slave: AW and W matched in order, B in order after a delay
  typedef struct {
    longint unsigned address;
    int id;
  } aw_t;
  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
  } w_t;
  typedef struct {
    int id;
    logic [1:0] resp;
    longint due;
  } b_t;
  aw_t aw_queue[$];
  w_t  w_queue [$];
  b_t  b_queue [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
    end else begin
      if (awvalid && awready) aw_queue.push_back('{awaddr, awid});
      if (wvalid && wready) w_queue.push_back('{wdata, wstrb});
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        aw_t aw;
        w_t  w;
        b_t  b;
        aw = aw_queue.pop_front();
        w = w_queue.pop_front();
        b.id = aw.id;
        b.due = cycle + $urandom_range(latency_max, latency_min);
        if (write_fault.exists(aw.address >> 5)) begin
          b.resp = `KN_RESP_SLVERR;
        end else begin
          b.resp = `KN_RESP_OKAY;
          for (int i = 0; i < 32; i++) if (w.strb[i]) memory[aw.address+i] = w.data[8*i+:8];
        end
        b_queue.push_back(b);
      end
      awready <= ($urandom_range(99) < aw_ready_pct);
      wready  <= ($urandom_range(99) < w_ready_pct);
      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && b_queue.size() != 0 && b_queue[0].due <= cycle) begin
        b_t b;
        b = b_queue.pop_front();
        bvalid <= 1'b1;
        bid <= b.id[7:0];
        bresp <= b.resp;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Result writer stub: writes with random epochs and their acknowledgements
  int writes_wanted;
  int writes_sent;
  int acks_expected[EPOCHS];
  int ack_errors_expected[EPOCHS];
  int acks_seen[EPOCHS];
  int ack_errors_seen[EPOCHS];
  logic [7:0] write_shadow[longint unsigned];

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
    end else begin
      if (wr_valid && wr_ready) begin
        int epoch;
        epoch = wr_epoch;
        acks_expected[epoch]++;
        if (write_fault.exists(wr_addr >> 5)) ack_errors_expected[epoch]++;
        else for (int i = 0; i < 32; i++) if (wr_strb[i]) write_shadow[wr_addr+i] = wr_data[8*i+:8];
        writes_sent++;
      end
      if (!wr_valid || wr_ready) begin
        if (writes_sent + (wr_valid && wr_ready) < writes_wanted && $urandom_range(99) < 30) begin
          wr_valid <= 1'b1;
          wr_addr <= WRITE_AREA + 32 * $urandom_range(255);
          wr_data <= {
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom()
          };
          wr_strb <= $urandom();
          wr_epoch <= $urandom_range(EPOCHS - 1);
        end else begin
          wr_valid <= 1'b0;
        end
      end
      if (ack_valid) begin
        acks_seen[ack_epoch]++;
        if (ack_error) ack_errors_seen[ack_epoch]++;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Descriptors posted by the host, and what each must produce
  // declared: the outcome a directed case was written for (0 good, 1 DESC_FAULT, -1 none)
  typedef struct {
    logic [511:0] data;
    bit fetch_fault;
    int declared;
  } posted_t;
  posted_t posted[RINGS][int];
  int posted_count[RINGS];
  int setup_count[RINGS];
  int ring_entries[RINGS];
  longint unsigned ring_address[RINGS];
  logic [15:0] prod[RINGS];

  typedef struct {
    int status;
    int ring;
    int job;
    int len;
    int minlen;
    int cap;
    int reseed_len;
    int reseed_width;
    logic [63:0] bases[10];
    logic [31:0] nmask[10];
  } expect_t;
  expect_t expected[longint];
  int epoch_open[EPOCHS];
  int epoch_pool[$];
  bit abort_tolerant[RINGS];
  int alloc_log[$];
  int desc_faults_expected[RINGS];
  int desc_faults_seen[RINGS];
  bit ring_fault_expected[RINGS];
  int ring_faults_seen[RINGS];
  bit ring_faulted[RINGS];
  int ring_fault_batches[RINGS];
  int ring_fault_batch_events[RINGS];
  int desc_fetches[RINGS];
  int fetch_faults[RINGS];
  int overflows[RINGS];
  int doorbells_made[RINGS];
  int doorbells_seen[RINGS];
  bit dma_event_owed[RINGS];
  int length_errors[RINGS];
  int host_errors[RINGS];
  int length_events[RINGS];
  int host_events[RINGS];
  int starts_per_cluster[CLUSTERS];
  int status_count[16];
  int fixed_cluster = -1;
  int reseed_starts[int];

  function automatic longint key(input int epoch, input int read);
    return longint'(epoch) * 8192 + read;
  endfunction

  function automatic logic [511:0] make_descriptor(
      input int job, input int count, input int minlen, input int cap,
      input longint unsigned read_address, input longint unsigned len_address,
      input longint unsigned res_address, input int res_size, input longint unsigned tag);
    logic [511:0] d = '0;
    d[`KN_DESC_TYPE] = job;
    d[`KN_DESC_MINLEN] = minlen;
    d[`KN_DESC_COUNT] = count;
    d[`KN_DESC_CAP] = cap;
    d[`KN_DESC_READ_ADDR] = read_address;
    d[`KN_DESC_LEN_ADDR] = len_address;
    d[`KN_DESC_RES_ADDR] = res_address;
    d[`KN_DESC_RES_SIZE] = res_size;
    d[`KN_DESC_TAG] = tag;
    return d;
  endfunction

  // Batch contents: lengths from the caller, bases random over an alphabet
  // that holds both cases and a few N bytes when asked
  function automatic logic [511:0] make_batch(input int ring, input int job, input int lengths[$],
                                              input int n_percent, input bit len_near_page_end,
                                              input longint unsigned len_at = 0);
    int count;
    longint unsigned read_address;
    longint unsigned len_address;
    longint unsigned res_address;
    int res_size;
    int minlen;
    int cap;
    logic [511:0] d;
    string letters = "ACGTacgt";
    string others = "NnRX.-0*";
    count = lengths.size();
    read_address = heap_take(320 * count, 32);
    if (len_at != 0) begin
      len_address = len_at;
    end else if (len_near_page_end) begin
      len_address = heap_take(4096 + 2 * count, 4096) + 4096 - 32 * $urandom_range(3, 1);
    end else begin
      len_address = heap_take(2 * count + 32, 32);
    end
    for (int i = 0; i < count; i++) begin
      poke16(len_address + 2 * i, lengths[i]);
      for (int b = 0; b < 320; b++) begin
        byte unsigned value;
        if ($urandom_range(99) < n_percent) value = others[$urandom_range(7)];
        else value = letters[$urandom_range(7)];
        memory[read_address+320*i+b] = value;
      end
    end
    // Random filler in the unused tail of the length table's last beat
    for (int i = count; i < ((count + 15) / 16) * 16; i++) poke16(len_address + 2 * i, $urandom());
    res_size = ((16 * count + 31) / 32) * 32 + 32 * $urandom_range(8);
    res_address = WINDOW_BASE + WINDOW_SPAN * ring + 32 * $urandom_range(1000);
    minlen = (job == 0) ? 0 : $urandom_range(320, 1);
    cap = (job == 2) ? $urandom_range(1023, 1) : 0;
    d = make_descriptor(
        job,
        count,
        minlen,
        cap,
        read_address,
        len_address,
        res_address,
        res_size,
        {
          $urandom(), $urandom()
        }
    );
    // Re-seeding on for about half of the SMEM and locate batches
    if (reseed_draws && job != 0 && $urandom_range(1)) begin
      d[`KN_DESC_RESEED_LEN]   = (pick_edge()) ? 320 : $urandom_range(320, 1);
      d[`KN_DESC_RESEED_WIDTH] = (pick_edge()) ? 16'hffff : $urandom_range(65535, 1);
    end
    return d;
  endfunction

  function automatic bit pick_edge();
    return $urandom_range(9) == 0;
  endfunction

  // A bad pair of re-seed fields, for any job
  function automatic logic [511:0] break_reseed(input logic [511:0] d);
    case ($urandom_range(
        4
    ))
      0: begin
        d[`KN_DESC_RESEED_LEN]   = $urandom_range(65535, 321);
        d[`KN_DESC_RESEED_WIDTH] = $urandom_range(65535, 1);
      end
      1: begin
        d[`KN_DESC_RESEED_LEN]   = $urandom_range(320, 1);
        d[`KN_DESC_RESEED_WIDTH] = 0;
      end
      2: begin
        d[`KN_DESC_RESEED_LEN]   = 0;
        d[`KN_DESC_RESEED_WIDTH] = $urandom_range(65535, 1);
      end
      3: begin
        // A length whose low nine bits are zero or in range
        d[`KN_DESC_RESEED_LEN]   = 16'h0200 * $urandom_range(127, 1) + $urandom_range(320);
        d[`KN_DESC_RESEED_WIDTH] = $urandom_range(65535, 1);
      end
      default: begin
        d[`KN_DESC_TYPE]         = 0;
        d[`KN_DESC_MINLEN]       = 0;
        d[`KN_DESC_CAP]          = 0;
        d[`KN_DESC_RESEED_LEN]   = $urandom_range(320, 1);
        d[`KN_DESC_RESEED_WIDTH] = $urandom_range(65535, 1);
      end
    endcase
    return d;
  endfunction

  task automatic post(input int ring, input logic [511:0] d, input bit fetch_fault,
                      input int declared = -1);
    int seq = posted_count[ring];
    longint unsigned slot = ring_address[ring] + 64 * (seq % ring_entries[ring]);
    posted[ring][seq].data = d;
    posted[ring][seq].fetch_fault = fetch_fault;
    posted[ring][seq].declared = declared;
    for (int i = 0; i < 64; i++) memory[slot+i] = d[8*i+:8];
    read_fault.delete(slot >> 5);
    read_fault.delete((slot >> 5) + 1);
    if (fetch_fault) read_fault[(slot>>5)+$urandom_range(1)] = 1'b1;
    posted_count[ring]++;
  endtask

  // PROD write and its doorbell pulse
  // A second write to one ring at the same edge waits for the next edge,
  // because the register file takes one write a cycle and each write is owed
  // its own pulse.
  task automatic write_prod(input int ring, input logic [15:0] value);
    if (ring_doorbell[ring]) @(posedge clk);
    prod[ring] = value;
    if (rst_n) begin
      ring_doorbell[ring] = 1'b1;
      doorbells_made[ring]++;
    end
  endtask

  // Doorbell: the producer index catches up with what was posted
  task automatic doorbell(input int ring);
    write_prod(ring, posted_count[ring]);
  endtask

  // Post once the ring has room, and ring at once
  task automatic post_wait(input int ring, input logic [511:0] d, input bit fetch_fault,
                           input int declared = -1);
    int waited = 0;
    while (!ring_has_room(
        ring
    ) && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    post(ring, d, fetch_fault, declared);
    doorbell(ring);
  endtask

  always @* begin
    for (int q = 0; q < RINGS; q++) ring_prod[q*16+:16] = prod[q];
  end

  function automatic bit length_burst_faulty(input longint unsigned len_address, input int count,
                                             input int beat_index);
    int total = (count + 15) / 16;
    int first = 0;
    longint unsigned address = len_address;
    while (first < total) begin
      int room = (4096 - (address % 4096)) / 32;
      int beats = 16;
      if (room < beats) beats = room;
      if (total - first < beats) beats = total - first;
      if (beat_index >= first && beat_index < first + beats) begin
        for (int b = 0; b < beats; b++) if (read_fault.exists((address >> 5) + b)) return 1'b1;
        return 1'b0;
      end
      first += beats;
      address += 32 * beats;
    end
    return 1'b0;
  endfunction

  function automatic bit descriptor_faulty(input int ring, input logic [511:0] d);
    int job = d[`KN_DESC_TYPE];
    int minlen = d[`KN_DESC_MINLEN];
    int count = d[`KN_DESC_COUNT];
    int cap = d[`KN_DESC_CAP];
    int reseed_len = d[`KN_DESC_RESEED_LEN];
    int reseed_width = d[`KN_DESC_RESEED_WIDTH];
    logic [64:0] res_end;
    if (d[`KN_DESC_RSVD0] != 0 || d[`KN_DESC_RSVD2] != 0) return 1;
    if ((reseed_len == 0) != (reseed_width == 0) || reseed_len > 320) return 1;
    if (job == 0 && reseed_len != 0) return 1;
    if (job > 2) return 1;
    if (count == 0 || count > 4096) return 1;
    if (job != 0 && (minlen < 1 || minlen > 320)) return 1;
    if (job == 2 && (cap < 1 || cap > 1023)) return 1;
    if (job == 0 && (minlen != 0 || cap != 0)) return 1;
    if (job == 1 && cap != 0) return 1;
    if (d[`KN_DESC_READ_ADDR] % 32 != 0 || d[`KN_DESC_LEN_ADDR] % 32 != 0 ||
        d[`KN_DESC_RES_ADDR] % 32 != 0)
      return 1;
    if (d[`KN_DESC_RES_SIZE] % 32 != 0 || d[`KN_DESC_RES_SIZE] < 16 * count) return 1;
    res_end = {1'b0, d[`KN_DESC_RES_ADDR]} + d[`KN_DESC_RES_SIZE];
    if (d[`KN_DESC_RES_ADDR] < win_base[ring*64+:64] || res_end > {1'b0, win_limit[ring*64+:64]})
      return 1;
    return 0;
  endfunction

  // Epoch setup: compare with the descriptor, then list what each read must do
  task automatic take_setup();
    int ring = ep_ring;
    int seq = setup_count[ring];
    posted_t p;
    logic [511:0] d;
    int count;
    int job;
    bit faulty;
    if (!posted[ring].exists(seq)) begin
      fail($sformatf("setup for ring %0d seq %0d that was never posted", ring, seq));
      return;
    end
    p = posted[ring][seq];
    d = p.data;
    setup_count[ring]++;
    if (ep_seq != seq[15:0])
      fail($sformatf("ring %0d setup seq %0d, expected %0d", ring, ep_seq, seq));
    if (p.fetch_fault || ring_faulted[ring]) begin
      if (ep_status != `KN_ST_RING_FAULT || ep_count != 0)
        fail($sformatf(
             "ring %0d seq %0d: fetch fault set up as %h/%0d", ring, seq, ep_status, ep_count));
      if (p.fetch_fault) ring_fault_expected[ring] = 1'b1;
      ring_fault_batches[ring]++;
      epoch_pool.push_back(ep_epoch);
      return;
    end
    faulty = descriptor_faulty(ring, d);
    if (p.declared >= 0 && p.declared != faulty)
      fail($sformatf(
           "ring %0d seq %0d: case written as %s, model says %s",
           ring,
           seq,
           p.declared ? "faulty" : "good",
           faulty ? "faulty" : "good"
           ));
    if (ep_tag != d[`KN_DESC_TAG] || ep_res_addr != d[`KN_DESC_RES_ADDR] ||
        ep_res_size != d[`KN_DESC_RES_SIZE] || ep_job != d[`KN_DESC_TYPE])
      fail($sformatf("ring %0d seq %0d: setup fields differ from the descriptor", ring, seq));
    if (faulty) begin
      if (ep_status != `KN_ST_DESC_FAULT || ep_count != 0)
        fail($sformatf(
             "ring %0d seq %0d: faulty descriptor set up as %h/%0d", ring, seq, ep_status, ep_count
             ));
      desc_faults_expected[ring]++;
      epoch_pool.push_back(ep_epoch);
      return;
    end
    count = d[`KN_DESC_COUNT];
    job   = d[`KN_DESC_TYPE];
    if (ep_status != `KN_ST_OK || ep_count != count) begin
      fail($sformatf(
           "ring %0d seq %0d: good descriptor set up as %h/%0d", ring, seq, ep_status, ep_count));
      return;
    end
    if (epoch_open[ep_epoch] != 0) fail($sformatf("epoch %0d set up while open", ep_epoch));
    epoch_open[ep_epoch] = count;
    for (int b = 0; b < (count + 15) / 16; b++) begin
      longint unsigned beat = (d[`KN_DESC_LEN_ADDR] >> 5) + b;
      allowed_beats[beat] = allowed_beats.exists(beat) ? allowed_beats[beat] + 1 : 1;
    end
    for (int i = 0; i < count; i++) begin
      expect_t e;
      longint unsigned len_address = d[`KN_DESC_LEN_ADDR] + 2 * i;
      longint unsigned read_address = d[`KN_DESC_READ_ADDR] + 320 * i;
      int len = {peek(len_address + 1), peek(len_address)};
      int words = (len + 31) / 32;
      bit data_fault = 0;
      bit has_n = 0;
      e.ring = ring;
      e.job = job;
      e.len = len;
      e.minlen = d[`KN_DESC_MINLEN];
      e.cap = d[`KN_DESC_CAP];
      e.reseed_len = d[`KN_DESC_RESEED_LEN];
      e.reseed_width = d[`KN_DESC_RESEED_WIDTH];
      for (int w = 0; w < 10; w++) begin
        e.bases[w] = '0;
        e.nmask[w] = '0;
      end
      if (ring_drop[ring] && !abort_tolerant[ring]) begin
        e.status = `KN_ST_ABORTED;
      end else if (length_burst_faulty(d[`KN_DESC_LEN_ADDR], count, i / 16)) begin
        e.status = `KN_ST_HOST_ERROR;
      end else if (len < 1 || len > 320) begin
        e.status = `KN_ST_LENGTH_ERROR;
      end else begin
        for (int w = 0; w < words; w++) begin
          longint unsigned beat = (read_address >> 5) + w;
          // Bases of a ring that may be aborted need not be fetched
          if (abort_tolerant[ring])
            optional_beats[beat] = optional_beats.exists(beat) ? optional_beats[beat] + 1 : 1;
          else allowed_beats[beat] = allowed_beats.exists(beat) ? allowed_beats[beat] + 1 : 1;
          if (read_fault.exists(beat)) data_fault = 1;
          for (int b = 0; b < 32 && 32 * w + b < len; b++) begin
            case (peek(
                read_address + 32 * w + b
            ))
              "A", "a": e.bases[w][2*b+:2] = 2'd0;
              "C", "c": e.bases[w][2*b+:2] = 2'd1;
              "G", "g": e.bases[w][2*b+:2] = 2'd2;
              "T", "t": e.bases[w][2*b+:2] = 2'd3;
              default: begin
                e.nmask[w][b] = 1'b1;
                has_n = 1;
              end
            endcase
          end
        end
        if (data_fault) e.status = `KN_ST_HOST_ERROR;
        else if (job == 0 && has_n) e.status = `KN_ST_N_IN_PATTERN;
        else e.status = `KN_ST_OK;
      end
      expected[key(ep_epoch, i)] = e;
    end
  endtask

  // One read's outcome, from a start stream or a summary
  task automatic take_outcome(input int epoch, input int read, input int status);
    longint k = key(epoch, read);
    if (!expected.exists(k)) begin
      fail($sformatf("outcome %h for epoch %0d read %0d that is not expected", status, epoch, read
           ));
      return;
    end
    if (expected[k].status != status &&
        !(abort_tolerant[expected[k].ring] && status == `KN_ST_ABORTED))
      fail($sformatf(
           "epoch %0d read %0d (len %0d) finished %h, expected %h",
           epoch,
           read,
           expected[k].len,
           status,
           expected[k].status
           ));
    if (status == `KN_ST_LENGTH_ERROR) length_errors[expected[k].ring]++;
    if (status == `KN_ST_HOST_ERROR) host_errors[expected[k].ring]++;
    status_count[status]++;
    expected.delete(k);
    epoch_open[epoch]--;
    if (epoch_open[epoch] == 0) epoch_pool.push_back(epoch);
  endtask

  // ---------------------------------------------------------------------
  // Neighbour stubs: epoch allocator, setup and summary sinks, clusters, errors
  logic [6:0] pool_head;
  assign alloc_epoch = pool_head;

  logic [FREE_W-1:0] free_value[CLUSTERS];
  always @* begin
    for (int c = 0; c < CLUSTERS; c++) cluster_free[c*FREE_W+:FREE_W] = free_value[c];
  end

  logic [63:0] stream_bases[10];
  logic [31:0] stream_nmask[10];
  int stream_words;
  int stream_cluster;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ready <= 1'b0;
      ep_ready <= 1'b0;
      sum_ready <= 1'b0;
      start_ready <= '0;
      stream_words = 0;
    end else begin
      if (alloc_valid && alloc_ready) begin
        alloc_log.push_back(alloc_ring);
        void'(epoch_pool.pop_front());
      end
      if (ep_valid && ep_ready) take_setup();
      if (sum_valid && sum_ready) begin
        if (sum_flags != 0 || sum_payload != 0) fail("summary with flags or payload");
        take_outcome(sum_epoch, sum_read, sum_status);
      end

      // Start stream: header constant, words in order, one cluster per read
      if (|(start_valid & start_ready)) begin
        int c;
        c = 0;
        for (int i = 0; i < CLUSTERS; i++) if (start_valid[i]) c = i;
        if (stream_words == 0) stream_cluster = c;
        else if (c != stream_cluster) fail("read moved between clusters");
        if (start_word != stream_words)
          fail($sformatf("start word %0d, expected %0d", start_word, stream_words));
        if (stream_words < 10) begin
          stream_bases[stream_words] = start_bases;
          stream_nmask[stream_words] = start_nmask;
        end
        stream_words++;
        if (start_last) begin
          longint k;
          k = key(start_epoch, start_read);
          if (fixed_cluster >= 0 && c != fixed_cluster)
            fail($sformatf("read went to cluster %0d, not the freest %0d", c, fixed_cluster));
          starts_per_cluster[c]++;
          if (expected.exists(k)) begin
            expect_t e;
            e = expected[k];
            if (e.status == `KN_ST_OK) begin
              if (start_len != e.len || start_job != e.job || start_ring != e.ring ||
                  start_minlen != e.minlen || start_cap != e.cap)
                fail($sformatf("epoch %0d read %0d: start header differs", start_epoch, start_read
                     ));
              if (start_reseed_len != e.reseed_len || start_reseed_width != e.reseed_width)
                fail($sformatf(
                     "epoch %0d read %0d: re-seed %0d/%0d, expected %0d/%0d",
                     start_epoch,
                     start_read,
                     start_reseed_len,
                     start_reseed_width,
                     e.reseed_len,
                     e.reseed_width
                     ));
              begin
                int pair;
                pair = e.reseed_len * 65536 + e.reseed_width;
                reseed_starts[pair] = reseed_starts.exists(pair) ? reseed_starts[pair] + 1 : 1;
              end
              if (stream_words != (e.len + 31) / 32)
                fail($sformatf(
                     "epoch %0d read %0d: %0d words for length %0d",
                     start_epoch,
                     start_read,
                     stream_words,
                     e.len
                     ));
              for (int w = 0; w < stream_words && w < 10; w++) begin
                if (stream_bases[w] !== e.bases[w] || stream_nmask[w] !== e.nmask[w])
                  fail($sformatf(
                       "epoch %0d read %0d word %0d: bases %h/%h, expected %h/%h",
                       start_epoch,
                       start_read,
                       w,
                       stream_bases[w],
                       stream_nmask[w],
                       e.bases[w],
                       e.nmask[w]
                       ));
              end
            end
          end
          take_outcome(start_epoch, start_read, `KN_ST_OK);
          stream_words = 0;
        end
      end

      if (dma_err_valid) begin
        if (dma_err_code != `KN_ST_RING_FAULT) fail("DMA error event that is not RING_FAULT");
        ring_faults_seen[dma_err_ring]++;
        ring_faulted[dma_err_ring] = 1'b1;
      end
      if (rdec_err_valid) begin
        case (rdec_err_code)
          `KN_ST_DESC_FAULT: desc_faults_seen[rdec_err_ring]++;
          `KN_ST_RING_FAULT: ring_fault_batch_events[rdec_err_ring]++;
          `KN_ST_LENGTH_ERROR: length_events[rdec_err_ring]++;
          `KN_ST_HOST_ERROR: host_events[rdec_err_ring]++;
          default: fail($sformatf("read decoder error event %h", rdec_err_code));
        endcase
      end

      alloc_ready <= (epoch_pool.size() > 1) && ($urandom_range(99) < alloc_ready_pct);
      ep_ready <= ($urandom_range(99) < ep_ready_pct);
      sum_ready <= ($urandom_range(99) < sum_ready_pct);
      for (int c = 0; c < CLUSTERS; c++)
      start_ready[c] <= (free_value[c] != 0) && ($urandom_range(99) < start_ready_pct);
    end
    pool_head <= (epoch_pool.size() != 0) ? epoch_pool[0][6:0] : 7'd0;
  end

  // Most descriptors of ring 12 in flight at once
  int ring12_in_flight = 0;
  always @(posedge clk) begin
    int held;
    held = 0;
    for (int i = 0; i < 4; i++)
    if (dma.slot_state_reg[i] != 0 && dma.slot_ring_reg[i] == 12) held++;
    if (held > ring12_in_flight) ring12_in_flight = held;
  end

  // The error unit stops a ring on a ring fault
  always @(posedge clk) begin
    if (!rst_n) ring_stop <= '0;
    else if (dma_err_valid) ring_stop[dma_err_ring] <= 1'b1;
  end

  // ---------------------------------------------------------------------
  // Set-up, scenarios and the final checks
  task automatic reset_models();
    heap_next = 64'h0000_0001_0000_0000 + 64'h1000 * $urandom_range(255);
    expected.delete();
    allowed_beats.delete();
    optional_beats.delete();
    fetched_beats.delete();
    epoch_pool.delete();
    alloc_log.delete();
    for (int e = 0; e < EPOCHS; e++) begin
      epoch_open[e] = 0;
      acks_expected[e] = 0;
      ack_errors_expected[e] = 0;
      acks_seen[e] = 0;
      ack_errors_seen[e] = 0;
    end
    for (int e = 0; e < EPOCHS; e++) epoch_pool.push_back((e * 37) % EPOCHS);
    write_shadow.delete();
    writes_sent   = 0;
    writes_wanted = 0;
    for (int q = 0; q < RINGS; q++) begin
      posted[q].delete();
      posted_count[q] = 0;
      setup_count[q] = 0;
      prod[q] = 0;
      abort_tolerant[q] = 0;
      desc_faults_expected[q] = 0;
      desc_faults_seen[q] = 0;
      ring_fault_expected[q] = 0;
      ring_faults_seen[q] = 0;
      ring_faulted[q] = 0;
      ring_fault_batches[q] = 0;
      ring_fault_batch_events[q] = 0;
      desc_fetches[q] = 0;
      fetch_faults[q] = 0;
      overflows[q] = 0;
      doorbells_made[q] = 0;
      doorbells_seen[q] = 0;
      dma_event_owed[q] = 0;
      length_errors[q] = 0;
      host_errors[q] = 0;
      length_events[q] = 0;
      host_events[q] = 0;
      ring_entries[q] = 1 << (2 + q % 4);
      ring_address[q] = heap_take(64 * ring_entries[q], 64);
      ring_size_log2[q*4+:4] = 2 + q % 4;
      ring_base[q*64+:64] = ring_address[q];
      win_base[q*64+:64] = WINDOW_BASE + WINDOW_SPAN * q;
      win_limit[q*64+:64] = WINDOW_BASE + WINDOW_SPAN * q + 64'h10_0000;
    end
    ring_enable   = '0;
    ring_clear    = '0;
    ring_doorbell = '0;
    ring_credit   = '1;
    ring_drop     = '0;
    read_hold.delete();
    for (int c = 0; c < CLUSTERS; c++) starts_per_cluster[c] = 0;
    for (int s = 0; s < 16; s++) status_count[s] = 0;
    fixed_cluster = -1;
    reseed_starts.delete();
  endtask

  initial begin
    for (int c = 0; c < CLUSTERS; c++) free_value[c] = CONTEXTS;
    errors = 0;
    reset_models();
  end

  // Posts one batch if the ring has room; lengths drawn from a mix
  function automatic int random_length();
    int pick = $urandom_range(99);
    if (pick < 4) return 0;
    if (pick < 8) return 321 + $urandom_range(200);
    if (pick < 20) return 320;
    if (pick < 30) return $urandom_range(12, 1);
    return $urandom_range(320, 1);
  endfunction

  task automatic post_random(input int ring);
    int lengths[$];
    int count;
    int job = $urandom_range(2);
    int pick = $urandom_range(99);
    logic [511:0] d;
    // A few batches outgrow the 512-length buffer
    if (pick < 3) count = $urandom_range(1500, 480);
    else if (pick < 12) count = $urandom_range(300, 33);
    else count = $urandom_range(32, 1);
    for (int i = 0; i < count; i++) lengths.push_back(random_length());
    d = make_batch(ring, job, lengths, (job == 0) ? 1 : 3, $urandom_range(3) == 0);
    if (reseed_draws && $urandom_range(99) < reseed_fault_pct) d = break_reseed(d);
    post(ring, d, 1'b0);
  endtask

  function automatic bit ring_has_room(input int ring);
    return ((posted_count[ring] - ring_cons[ring*16+:16]) & 16'hffff) < ring_entries[ring];
  endfunction

  // Everything posted has been set up, every read has finished, nothing moves
  task automatic drain(input int limit);
    int quiet = 0;
    int waited = 0;
    // Contexts free up in the end, as they would in a cluster
    for (int c = 0; c < CLUSTERS; c++) if (free_value[c] == 0) free_value[c] = 1;
    while (quiet < 200 && waited < limit) begin
      bit settled = 1;
      @(posedge clk);
      waited++;
      for (int q = 0; q < RINGS; q++) begin
        if (ring_enable[q] && !ring_stop[q] && ring_credit[q] && setup_count[q] != prod[q])
          settled = 0;
      end
      if (expected.size() != 0 || dma_busy || rdec_busy || writes_sent < writes_wanted) settled = 0;
      quiet = settled ? quiet + 1 : 0;
    end
    if (quiet < 200) begin
      fail($sformatf(
           "no drain within %0d cycles: %0d reads open, dma busy %0d, rdec busy %0d",
           limit,
           expected.size(),
           dma_busy,
           rdec_busy
           ));
      $display("  dma: alloc %0d ar %0d r %0d reads %0d writes %0d errors %h; setups %p prod %p",
               dma.alloc_valid_reg, dma.ar_valid_reg, dma.r_valid, dma.read_count_reg,
               dma.write_count_reg, dma.error_pending_reg, setup_count, prod);
      for (int s = 0; s < 4; s++)
      $display("  slot %0d state %0d ring %0d", s, dma.slot_state_reg[s], dma.slot_ring_reg[s]);
      $display("  r beat id %0d last %0d ready %0d; rdec track %0d", dma.r_id, dma.r_last,
               dma.r_ready, rdec.fetch.track_count);
      begin
        int shown = 0;
        foreach (expected[k]) begin
          if (shown < 10)
            $display(
                "  open: epoch %0d read %0d status %h len %0d",
                k / 8192,
                k % 8192,
                expected[k].status,
                expected[k].len
            );
          shown++;
        end
      end
    end
  endtask

  function automatic int reseed_started();
    int total = 0;
    foreach (reseed_starts[pair]) if (pair != 0) total += reseed_starts[pair];
    return total;
  endfunction

  task automatic final_checks();
    for (int q = 0; q < RINGS; q++) begin
      if (desc_faults_seen[q] != desc_faults_expected[q])
        fail($sformatf(
             "ring %0d: %0d DESC_FAULT events for %0d faulty descriptors",
             q,
             desc_faults_seen[q],
             desc_faults_expected[q]
             ));
      if ((ring_faults_seen[q] != 0) != ring_fault_expected[q])
        fail($sformatf(
             "ring %0d: %0d RING_FAULT events, expected %0s",
             q,
             ring_faults_seen[q],
             ring_fault_expected[q] ? "some" : "none"
             ));
      if (dma_event_owed[q])
        fail($sformatf("ring %0d: last fetch error or overflow has no RING_FAULT event after it", q
             ));
      if (doorbells_seen[q] != doorbells_made[q])
        fail($sformatf(
             "ring %0d: %0d doorbell pulses at the clock for %0d PROD writes",
             q,
             doorbells_seen[q],
             doorbells_made[q]
             ));
      if (ring_faults_seen[q] > fetch_faults[q] + overflows[q])
        fail($sformatf(
             "ring %0d: %0d RING_FAULT events for %0d fetch errors and %0d overflows",
             q,
             ring_faults_seen[q],
             fetch_faults[q],
             overflows[q]
             ));
      if (ring_fault_batch_events[q] != ring_fault_batches[q])
        fail($sformatf(
             "ring %0d: %0d RING_FAULT events from the decoder for %0d RING_FAULT batches",
             q,
             ring_fault_batch_events[q],
             ring_fault_batches[q]
             ));
      if ((length_errors[q] != 0) != (length_events[q] != 0))
        fail(
            $sformatf(
            "ring %0d: %0d LENGTH_ERROR reads but %0d events", q, length_errors[q], length_events[q]
            ));
      if ((host_errors[q] != 0) != (host_events[q] != 0))
        fail($sformatf(
             "ring %0d: %0d HOST_ERROR reads but %0d events", q, host_errors[q], host_events[q]));
    end
    foreach (allowed_beats[beat]) begin
      if (allowed_beats[beat] != 0) fail($sformatf("beat %h was never fetched", beat << 5));
    end
    for (int e = 0; e < EPOCHS; e++) begin
      if (acks_seen[e] != acks_expected[e] || ack_errors_seen[e] != ack_errors_expected[e])
        fail($sformatf(
             "epoch %0d: %0d acks (%0d errors), expected %0d (%0d)",
             e,
             acks_seen[e],
             ack_errors_seen[e],
             acks_expected[e],
             ack_errors_expected[e]
             ));
    end
    foreach (write_shadow[address]) begin
      if (peek(address) != write_shadow[address]) begin
        fail($sformatf(
             "host byte %h is %h, written %h", address, peek(address), write_shadow[address]));
        break;
      end
    end
    $display("outcomes: OK %0d, N_IN_PATTERN %0d, LENGTH_ERROR %0d, HOST_ERROR %0d, ABORTED %0d",
             status_count[0], status_count[1], status_count[2], status_count[5], status_count[6]);
    $display("starts per cluster: %0d %0d %0d %0d; writes %0d", starts_per_cluster[0],
             starts_per_cluster[1], starts_per_cluster[2], starts_per_cluster[3], writes_sent);
    begin
      int faults = 0;
      for (int q = 0; q < RINGS; q++) faults += desc_faults_seen[q];
      $display("descriptor faults %0d; reads started with re-seeding on %0d", faults,
               reseed_started());
    end
  endtask

  task automatic leave_reset();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Fetch order, cluster choice and every directed corner
  task automatic run_directed();
    int aborted_before;
    int lengths[$];
    logic [511:0] d;
    logic [511:0] good;
    logic [`KN_JOB_BYTE_W-1:0] high_jobs[5] = '{8'h8C, 8'hFF, 8'h9F, 8'hB9, 8'h8E};

    // Round-robin over four rings, reads to the freest cluster
    latency_min = 60;
    latency_max = 90;
    free_value[0] = 3;
    free_value[1] = 9;
    free_value[2] = 2;
    free_value[3] = 5;
    fixed_cluster = 1;
    start_ready_pct = 100;
    for (int q = 0; q < 4; q++) begin
      for (int n = 0; n < 2; n++) begin
        lengths = {12, 40, 1};
        post(q, make_batch(q, 0, lengths, 0, 0), 1'b0);
      end
      doorbell(q);
    end
    ring_enable[3:0] = '1;
    drain(20000);
    if (alloc_log.size() < 4 || alloc_log[0] != 0 || alloc_log[1] != 1 || alloc_log[2] != 2 ||
        alloc_log[3] != 3)
      fail($sformatf("first allocations went to rings %p, expected 0 1 2 3", alloc_log));
    for (int q = 0; q < 4; q++) begin
      int seen = 0;
      foreach (alloc_log[i]) if (alloc_log[i] == q) seen++;
      if (seen != 2) fail($sformatf("ring %0d allocated %0d times", q, seen));
    end
    fixed_cluster = -1;
    latency_min = 20;
    latency_max = 300;

    // A batch of 4,096 reads on ring 4. Its 8 KB length table starts just
    // before a page end, so it crosses two 4 KB boundaries, and it holds
    // eight times as many lengths as the length buffer.
    lengths = {};
    for (int i = 0; i < `KN_MAX_READS; i++) lengths.push_back(random_length());
    post(4, make_batch(4, 0, lengths, 1, 1), 1'b0);
    doorbell(4);
    ring_enable[4] = 1'b1;
    drain(200000);
    if (setup_count[4] != 1) fail($sformatf("ring 4 set up %0d descriptors", setup_count[4]));

    // Every kind of bad descriptor on ring 5 (32 entries)
    lengths = {10, 20};
    ring_enable[11:5] = '1;
    start_ready_pct = 5;
    good = make_batch(5, 1, lengths, 0, 0);
    good[`KN_DESC_RESEED_LEN] = 0;
    good[`KN_DESC_RESEED_WIDTH] = 0;
    // Ring 5's window starts off a 4 GB line, so that both halves of the
    // base compare matter
    win_base[5*64+:64] = WINDOW_BASE + WINDOW_SPAN * 5 + 64'h8000;
    good[`KN_DESC_RES_ADDR] = win_base[5*64+:64] + 64'h100;
    d = good;
    d[`KN_DESC_RSVD0] = 8'h01;
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_RESEED_WIDTH] = 16'h8000;
    post_wait(5, d, 0);
    d = good;
    d[511:504] = 8'h01;
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_TYPE] = 3;
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_TYPE] = 8'h81;
    post_wait(5, d, 0);
    // Job bytes above 2, with every pattern of low bits
    foreach (high_jobs[i]) begin
      d = good;
      d[`KN_DESC_TYPE] = high_jobs[i];
      post_wait(5, d, 0);
    end
    d = good;
    d[`KN_DESC_COUNT] = 0;
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_COUNT] = 4097;
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_MINLEN] = 0;
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_MINLEN] = 321;
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_CAP] = 5;
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_TYPE] = 2;
    d[`KN_DESC_CAP] = 0;
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_TYPE] = 2;
    d[`KN_DESC_CAP] = 1024;
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_TYPE] = 0;
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_TYPE] = 0;
    d[`KN_DESC_MINLEN] = 0;
    d[`KN_DESC_CAP] = 1;
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_READ_ADDR] = d[`KN_DESC_READ_ADDR] + 16;
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_LEN_ADDR] = d[`KN_DESC_LEN_ADDR] + 2;
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_RES_ADDR] = d[`KN_DESC_RES_ADDR] + 8;
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_RES_SIZE] = d[`KN_DESC_RES_SIZE] + 16;
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_RES_SIZE] = 0;
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_COUNT] = 5;
    d[`KN_DESC_RES_SIZE] = 64;
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_RES_ADDR] = win_base[5*64+:64] - 32;
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_RES_ADDR] = win_base[5*64+:64];
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_RES_ADDR] = win_limit[5*64+:64] - 32;
    d[`KN_DESC_RES_SIZE] = 64;
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_RES_ADDR] = 64'hffff_ffff_ffff_ffe0;
    d[`KN_DESC_RES_SIZE] = 64;
    post_wait(5, d, 0);
    // Limits that are still legal
    d = good;
    d[`KN_DESC_RES_ADDR] = win_limit[5*64+:64] - 32;
    d[`KN_DESC_RES_SIZE] = 32;
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_MINLEN] = 320;
    post_wait(5, d, 0);
    d = good;
    d[`KN_DESC_TYPE] = 2;
    d[`KN_DESC_CAP] = 1023;
    post_wait(5, d, 0);
    doorbell(5);

    // Lengths 0, 1, 12, 320, 321 and 400 in one SMEM batch
    lengths = {0, 1, 12, 320, 321, 400, 33, 64, 65, 319, 0, 2};
    post(6, make_batch(6, 1, lengths, 5, 0), 0);
    // Count patterns with N, and lowercase only
    lengths = {12, 20, 32, 100, 320, 5};
    d = make_batch(6, 0, lengths, 0, 0);
    memory[d[`KN_DESC_READ_ADDR]+320*1+7] = "N";
    memory[d[`KN_DESC_READ_ADDR]+320*3+99] = "n";
    memory[d[`KN_DESC_READ_ADDR]+320*4+100] = "N";
    memory[d[`KN_DESC_READ_ADDR]+320*2+32] = "N";
    memory[d[`KN_DESC_READ_ADDR]+320*5+0] = "a";
    memory[d[`KN_DESC_READ_ADDR]+320*5+1] = "c";
    memory[d[`KN_DESC_READ_ADDR]+320*5+2] = "g";
    memory[d[`KN_DESC_READ_ADDR]+320*5+3] = "t";
    memory[d[`KN_DESC_READ_ADDR]+320*5+4] = "g";
    post(6, d, 0);
    // A long batch whose length table crosses a page
    lengths = {};
    for (int i = 0; i < 300; i++) lengths.push_back(random_length());
    post(6, make_batch(6, 2, lengths, 2, 1), 0);
    // Reads and a length table that cross a 64 GB boundary, where the page
    // number carries out of its low part
    heap_next = 64'h0000_000f_ffff_e000;
    lengths   = {};
    for (int i = 0; i < 40; i++) lengths.push_back(random_length());
    post(6, make_batch(6, 1, lengths, 0, 0), 0);
    heap_next = 64'h0000_0020_0000_0000;
    post(6, make_batch(6, 1, lengths, 0, 0, 64'h0000_000f_ffff_ffc0), 0);
    doorbell(6);

    // Host errors: a whole length table, one beat of a long table, one read's data
    lengths = {50, 60, 70};
    d = make_batch(7, 0, lengths, 0, 0);
    read_fault[d[`KN_DESC_LEN_ADDR]>>5] = 1;
    post(7, d, 0);
    lengths = {};
    for (int i = 0; i < 40; i++) lengths.push_back(1 + i * 7);
    d = make_batch(7, 1, lengths, 0, 0);
    read_fault[(d[`KN_DESC_LEN_ADDR]>>5)+1] = 1;
    post(7, d, 0);
    lengths = {100, 300, 200, 64};
    d = make_batch(7, 1, lengths, 0, 0);
    read_fault[((d[`KN_DESC_READ_ADDR]+320*1)>>5)+8] = 1;
    read_fault[((d[`KN_DESC_READ_ADDR]+320*2)>>5)+7] = 1;
    read_fault[((d[`KN_DESC_READ_ADDR]+320*3)>>5)+1] = 1;
    post(7, d, 0);
    doorbell(7);

    // Descriptor fetch error on ring 8: the ring faults and fetches nothing more
    lengths = {10};
    post(8, make_batch(8, 0, lengths, 0, 0), 1);
    post(8, make_batch(8, 0, lengths, 0, 0), 0);
    doorbell(8);

    // Two fetch errors on ring 14. The second is fetched only if it was
    // already in flight when the first failed.
    lengths = {10};
    post(14, make_batch(14, 0, lengths, 0, 0), 1);
    post(14, make_batch(14, 0, lengths, 0, 0), 1);
    doorbell(14);
    ring_enable[14] = 1'b1;

    // Doorbell past the ring size on ring 9
    write_prod(9, ring_entries[9] + 1);
    ring_fault_expected[9] = 1;

    // Abort: ring 10 dropped before its batch arrives
    ring_drop[10] = 1'b1;
    lengths = {10, 0, 320, 400, 77};
    post(10, make_batch(10, 1, lengths, 0, 0), 0);
    doorbell(10);

    // No completion credit on ring 11: nothing is fetched
    ring_credit[11] = 1'b0;
    lengths = {10};
    post(11, make_batch(11, 0, lengths, 0, 0), 0);
    doorbell(11);

    // One ring alone keeps several descriptors in flight, handed on in order
    lengths = {16, 16};
    for (int n = 0; n < 4; n++) post(12, make_batch(12, 0, lengths, 0, 0), 0);
    doorbell(12);
    ring_enable[12] = 1'b1;
    for (int n = 0; n < 4; n++) post_wait(12, make_batch(12, 0, lengths, 0, 0), 0);

    // Writes beside the reads, a few of them failing
    for (int i = 0; i < 8; i++) write_fault[(WRITE_AREA>>5)+16*i] = 1;
    writes_wanted = 300;

    // Start backpressure for a while
    repeat (3000) @(posedge clk);
    start_ready_pct = 80;
    drain(200000);

    if (setup_count[8] != 1 && setup_count[8] != 2)
      fail($sformatf("ring 8 set up %0d descriptors", setup_count[8]));
    if (setup_count[9] != 0) fail("ring 9 fetched past a doorbell overflow");
    if (setup_count[14] != 1 && setup_count[14] != 2)
      fail($sformatf("ring 14 set up %0d descriptors", setup_count[14]));
    if (setup_count[11] != 0) fail("ring 11 fetched without credit");
    if (ring_fetching[9] || ring_fetching[11]) fail("ring shown fetching while idle");
    if (ring_cons[6*16+:16] != 5) fail($sformatf("ring 6 consumer index %0d", ring_cons[6*16+:16]));
    if (ring12_in_flight < 3)
      fail($sformatf("ring 12 had at most %0d descriptors in flight", ring12_in_flight));

    // Clearing ring 9 brings its consumer index and fault back
    ring_enable[9] = 1'b0;
    ring_stop[9] <= 1'b0;
    prod[9] = 0;
    posted_count[9] = 0;
    @(posedge clk);
    ring_clear[9]   = 1'b1;
    ring_faulted[9] = 1'b0;
    @(posedge clk);
    ring_clear[9] = 1'b0;
    lengths = {5, 6};
    post(9, make_batch(9, 0, lengths, 0, 0), 0);
    doorbell(9);
    ring_enable[9]  = 1'b1;
    ring_credit[11] = 1'b1;
    drain(50000);
    if (setup_count[9] != 1 || setup_count[11] != 1) fail("ring 9 or 11 did not resume");

    // Abort of ring 13 while its reads wait for a context, some fetched and
    // decoded, some not yet
    start_ready_pct = 0;
    abort_tolerant[13] = 1'b1;
    lengths = {};
    for (int i = 0; i < 60; i++) lengths.push_back(64 + i);
    post(13, make_batch(13, 1, lengths, 0, 0), 0);
    doorbell(13);
    ring_enable[13] = 1'b1;
    repeat (4000) @(posedge clk);
    aborted_before  = status_count[`KN_ST_ABORTED];
    ring_drop[13]   = 1'b1;
    start_ready_pct = 80;
    drain(50000);
    if (status_count[`KN_ST_ABORTED] - aborted_before < 10)
      fail($sformatf(
           "only %0d reads of ring 13 aborted", status_count[`KN_ST_ABORTED] - aborted_before));

    // Summaries held while ring 15's 528 zero lengths are walked, so the walk
    // stops at its third summary. The table's 33 beats come as bursts of 16,
    // 16 and 1, and the last one fits the credit of the beat that the walk
    // holds, so the length buffer fills behind it.
    sum_ready_pct = 0;
    lengths = {};
    for (int i = 0; i < 528; i++) lengths.push_back(0);
    post(15, make_batch(15, 0, lengths, 0, 0), 0);
    doorbell(15);
    ring_enable[15] = 1'b1;
    repeat (3000) @(posedge clk);
    sum_ready_pct = 80;
    drain(100000);
    if (setup_count[15] != 1) fail($sformatf("ring 15 set up %0d descriptors", setup_count[15]));
    final_checks();
  endtask

  // Waits for the next RING_FAULT event of a ring from the DMA
  task automatic expect_dma_event(input int ring, input string cause);
    int earlier = ring_faults_seen[ring];
    int waited = 0;
    while (ring_faults_seen[ring] == earlier && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (ring_faults_seen[ring] == earlier)
      fail($sformatf("ring %0d: no RING_FAULT event from the DMA for %s", ring, cause));
  endtask

  task automatic expect_no_dma_event(input int ring, input int cycles, input string cause);
    int earlier = ring_faults_seen[ring];
    repeat (cycles) @(posedge clk);
    if (ring_faults_seen[ring] != earlier)
      fail($sformatf(
           "ring %0d: %0d RING_FAULT events from the DMA for %s",
           ring,
           ring_faults_seen[ring] - earlier,
           cause
           ));
  endtask

  // Error events of a ring that has already faulted (a second fetch error,
  // doorbells past the size, batches that complete RING_FAULT), and the fault
  // of a ring enabled with PROD past its size
  task automatic run_fault_events();
    int lengths[$];
    longint unsigned second;
    latency_min = 40;
    latency_max = 40;
    lengths = {10};

    // Three descriptors in flight. The first and second fail, and the second
    // is held back until the first has been reported.
    post(0, make_batch(0, 0, lengths, 0, 0), 1);
    post(0, make_batch(0, 0, lengths, 0, 0), 1);
    post(0, make_batch(0, 0, lengths, 0, 0), 0);
    second = (ring_address[0] + 64) >> 5;
    read_hold[second] = 1'b1;
    doorbell(0);
    ring_enable[0] = 1'b1;
    expect_dma_event(0, "the first fetch error");
    if (desc_fetches[0] != 3)
      fail($sformatf("ring 0 had %0d descriptor reads issued when it faulted", desc_fetches[0]));
    repeat (20) @(posedge clk);
    read_hold.delete(second);
    expect_dma_event(0, "a second fetch error after the fault");
    drain(20000);
    if (setup_count[0] != 3) fail($sformatf("ring 0 set up %0d descriptors", setup_count[0]));
    if (ring_fault_batch_events[0] != 3)
      fail($sformatf(
           "ring 0: %0d RING_FAULT events from the decoder for 3 RING_FAULT batches",
           ring_fault_batch_events[0]
           ));

    // Doorbell overflow on the faulted ring, which then stays high with no
    // doorbell for 100 cycles
    write_prod(0, ring_cons[0+:16] + ring_entries[0] + 1);
    expect_dma_event(0, "a doorbell overflow after the fault");
    expect_no_dma_event(0, 100, "an overflow that stays high");

    // Later doorbells that leave the count past the size
    write_prod(0, ring_cons[0+:16] + ring_entries[0] + 2);
    expect_dma_event(0, "a second PROD past the size");
    write_prod(0, prod[0]);
    expect_dma_event(0, "the same PROD written again");

    // Back within the size, at exactly the ring size
    write_prod(0, ring_cons[0+:16] + ring_entries[0]);
    expect_no_dma_event(0, 100, "a doorbell within the size");

    // The level comes back with a doorbell
    write_prod(0, ring_cons[0+:16] + ring_entries[0] + 3);
    expect_dma_event(0, "a doorbell overflow after one within the size");
    write_prod(0, ring_cons[0+:16]);

    // Ring 1 takes PROD past its size while disabled, and faults when enabled
    write_prod(1, ring_entries[1] + 1);
    expect_no_dma_event(1, 100, "a doorbell past the size on a disabled ring");
    ring_enable[1] = 1'b1;
    ring_fault_expected[1] = 1'b1;
    expect_dma_event(1, "the enable of a ring with PROD past its size");

    drain(20000);
    if (ring_faults_seen[0] != 6)
      fail($sformatf("ring 0: %0d RING_FAULT events from the DMA, expected 6", ring_faults_seen[0]
           ));
    if (ring_faults_seen[1] != 1)
      fail($sformatf("ring 1: %0d RING_FAULT events from the DMA, expected 1", ring_faults_seen[1]
           ));
    final_checks();
  endtask

  // RING_FAULT events of one ring from the DMA over the next 60 cycles
  task automatic count_dma_events(input int ring, input int low, input int high,
                                  input string cause);
    int earlier = ring_faults_seen[ring];
    int seen;
    repeat (60) @(posedge clk);
    seen = ring_faults_seen[ring] - earlier;
    if (seen < low || seen > high)
      fail($sformatf(
           "ring %0d: %0d RING_FAULT events from the DMA for %s, expected %0d%s",
           ring,
           seen,
           cause,
           low,
           (high > low) ? $sformatf(" to %0d", high) : ""
           ));
  endtask

  task automatic doorbell_events(input int ring, input int value, input int events,
                                 input string cause);
    write_prod(ring, value);
    count_dma_events(ring, events, events, cause);
  endtask

  // The register file takes SIZE only while the ring is disabled
  task automatic write_size(input int ring, input int size_log2);
    if (ring_enable[ring]) fail($sformatf("ring %0d: SIZE written while enabled", ring));
    ring_size_log2[ring*4+:4] = size_log2;
    ring_entries[ring] = 1 << size_log2;
  endtask

  // Doorbells that leave PROD - CONS past the ring size, on a ring that has
  // already faulted too, against doorbells in range, a full ring, a disabled
  // ring and other rings' doorbells
  task automatic run_doorbell_events();
    int lengths[$];
    int earlier[RINGS];
    latency_min = 20;
    latency_max = 40;
    lengths = {10};

    // Ring 4 (4 entries) with CONS at 2
    post(4, make_batch(4, 0, lengths, 0, 0), 0);
    post(4, make_batch(4, 0, lengths, 0, 0), 0);
    doorbell(4);
    ring_enable[4] = 1'b1;
    drain(20000);
    if (setup_count[4] != 2 || ring_cons[4*16+:16] != 2)
      fail($sformatf(
           "ring 4 set up %0d descriptors, CONS %0d", setup_count[4], ring_cons[4*16+:16]));

    // Past the size, then further past while the level is already high
    ring_fault_expected[4] = 1'b1;
    doorbell_events(4, 156, 1, "PROD 156, past the size");
    count_dma_events(4, 0, 0, "no doorbell while past the size");
    doorbell_events(4, 348, 1, "PROD 348 after PROD 156");
    doorbell_events(4, 348, 1, "PROD 348 written again");

    // In range, a full ring, one past it, and a wrap below CONS
    doorbell_events(4, 3, 0, "PROD 3, in range");
    doorbell_events(4, 6, 0, "PROD 6, a full ring");
    doorbell_events(4, 7, 1, "PROD 7, one past a full ring");
    doorbell_events(4, 1, 1, "PROD 1, below CONS");

    // Two doorbells in consecutive cycles may leave as one event
    write_prod(4, 400);
    @(posedge clk);
    write_prod(4, 401);
    count_dma_events(4, 1, 2, "PROD 400 and 401 in consecutive cycles");

    // Disabled ring, then its enable
    ring_enable[4] = 1'b0;
    @(posedge clk);
    doorbell_events(4, 500, 0, "PROD 500 on the disabled ring");
    ring_enable[4] = 1'b1;
    count_dma_events(4, 1, 1, "the enable of a ring past its size");
    doorbell_events(4, 500, 1, "PROD 500 after the enable");

    // The faulted ring fetched nothing after its first two descriptors
    if (setup_count[4] != 2 || desc_fetches[4] != 2 || ring_cons[4*16+:16] != 2 ||
        ring_fetching[4])
      fail($sformatf(
           "faulted ring 4: %0d descriptor reads, %0d set up, CONS %0d, fetching %0d",
           desc_fetches[4],
           setup_count[4],
           ring_cons[4*16+:16],
           ring_fetching[4]
           ));

    // Size writes on ring 1 (8 entries), which has no credit to fetch. Each
    // one is made while the ring is disabled and is checked at the enable.
    ring_credit[1] = 1'b0;
    ring_enable[1] = 1'b1;
    doorbell_events(1, 6, 0, "PROD 6 in 8 entries");
    ring_enable[1] = 1'b0;
    @(posedge clk);
    write_size(1, 2);
    count_dma_events(1, 0, 0, "a size write to 4 entries on the disabled ring");
    ring_fault_expected[1] = 1'b1;
    ring_enable[1] = 1'b1;
    count_dma_events(1, 1, 1, "the enable with PROD 6 in 4 entries");
    doorbell_events(1, 6, 1, "PROD 6 again in 4 entries");
    ring_enable[1] = 1'b0;
    @(posedge clk);
    write_size(1, 3);
    @(posedge clk);
    ring_enable[1] = 1'b1;
    count_dma_events(1, 0, 0, "the enable with PROD 6 in 8 entries");
    doorbell_events(1, 6, 0, "PROD 6 again in 8 entries");
    doorbell_events(1, 9, 1, "PROD 9 in 8 entries");

    // Rings 2, 3 and 5 past their sizes
    ring_enable[3:2] = '1;
    ring_enable[5] = 1'b1;
    ring_fault_expected[2] = 1'b1;
    ring_fault_expected[3] = 1'b1;
    ring_fault_expected[5] = 1'b1;
    doorbell_events(2, 17, 1, "PROD 17 in 16 entries");
    doorbell_events(3, 40, 1, "PROD 40 in 32 entries");
    doorbell_events(5, 9, 1, "PROD 9 in 8 entries");

    // Doorbells on all three and on disabled ring 6 in one cycle
    for (int q = 0; q < RINGS; q++) earlier[q] = ring_faults_seen[q];
    write_prod(2, 17);
    write_prod(3, 41);
    write_prod(5, 16'hffff);
    write_prod(6, 100);
    repeat (60) @(posedge clk);
    for (int q = 0; q < RINGS; q++) begin
      int wanted = (q == 2 || q == 3 || q == 5) ? 1 : 0;
      if (ring_faults_seen[q] - earlier[q] != wanted)
        fail($sformatf(
             "ring %0d: %0d RING_FAULT events from the DMA for one cycle's doorbells, expected %0d",
             q,
             ring_faults_seen[q] - earlier[q],
             wanted
             ));
    end

    // A doorbell of ring 3 alone
    write_prod(3, 41);
    count_dma_events(2, 0, 0, "a doorbell of ring 3");
    drain(20000);

    // Totals, with one or two events for the doorbells in consecutive cycles
    for (int q = 0; q < RINGS; q++) begin
      int low;
      int high;
      case (q)
        1: low = 3;
        2: low = 2;
        3: low = 3;
        4: low = 8;
        5: low = 2;
        default: low = 0;
      endcase
      high = (q == 4) ? low + 1 : low;
      if (ring_faults_seen[q] < low || ring_faults_seen[q] > high)
        fail($sformatf(
             "ring %0d: %0d RING_FAULT events from the DMA, expected %0d%s",
             q,
             ring_faults_seen[q],
             low,
             (high > low) ? $sformatf(" to %0d", high) : ""
             ));
    end
    final_checks();
  endtask

  // One batch of three reads with the given re-seed fields, posted with the
  // outcome the case was written for
  int reseed_reads_expected[int];

  task automatic post_reseed(input int ring, input int job, input int reseed_len,
                             input int reseed_width, input bit faulty);
    int lengths[$];
    logic [511:0] d;
    lengths = {40, 320, 7};
    d = make_batch(ring, job, lengths, 0, 0);
    d[`KN_DESC_RESEED_LEN] = reseed_len;
    d[`KN_DESC_RESEED_WIDTH] = reseed_width;
    if (!faulty) begin
      int pair = reseed_len * 65536 + reseed_width;
      reseed_reads_expected[pair] = (reseed_reads_expected.exists(pair) ?
                                     reseed_reads_expected[pair] : 0) + lengths.size();
    end
    post_wait(ring, d, 0, faulty);
  endtask

  // Re-seed fields: every bad combination, the limits, and the start headers
  // of the good ones
  task automatic run_reseed();
    int faults_seen;
    reseed_reads_expected.delete();
    ring_enable[3:0] = '1;

    // Bad pairs on SMEM (ring 0) and locate (ring 1)
    post_reseed(0, 1, 321, 10, 1);
    post_reseed(1, 2, 321, 10, 1);
    post_reseed(0, 1, 16'hffff, 10, 1);
    post_reseed(1, 2, 16'hffff, 16'hffff, 1);
    post_reseed(0, 1, 512, 10, 1);
    post_reseed(1, 2, 16'h0214, 28, 1);
    post_reseed(0, 1, 28, 0, 1);
    post_reseed(1, 2, 320, 0, 1);
    post_reseed(0, 1, 0, 10, 1);
    post_reseed(1, 2, 0, 16'hffff, 1);

    // Count jobs (ring 2) take no re-seed fields at all
    post_reseed(2, 0, 28, 10, 1);
    post_reseed(2, 0, 1, 0, 1);
    post_reseed(2, 0, 0, 1, 1);
    post_reseed(2, 0, 320, 16'hffff, 1);
    post_reseed(2, 0, 0, 0, 0);

    // Good pairs, the defaults and the limits
    post_reseed(0, 1, 28, 10, 0);
    post_reseed(1, 2, 28, 10, 0);
    post_reseed(0, 1, 1, 65535, 0);
    post_reseed(1, 2, 1, 65535, 0);
    post_reseed(0, 1, 320, 1, 0);
    post_reseed(1, 2, 320, 1, 0);
    post_reseed(3, 1, 320, 65535, 0);
    post_reseed(3, 2, 1, 1, 0);
    post_reseed(3, 1, 256, 256, 0);
    post_reseed(3, 1, 0, 0, 0);
    post_reseed(3, 2, 0, 0, 0);
    drain(200000);

    faults_seen = 0;
    for (int q = 0; q < 4; q++) faults_seen += desc_faults_seen[q];
    if (faults_seen != 14)
      fail($sformatf("%0d DESC_FAULT events for the 14 bad re-seed pairs", faults_seen));
    foreach (reseed_reads_expected[pair]) begin
      int seen = reseed_starts.exists(pair) ? reseed_starts[pair] : 0;
      if (seen != reseed_reads_expected[pair])
        fail($sformatf(
             "re-seed %0d/%0d: %0d reads started, expected %0d",
             pair / 65536,
             pair % 65536,
             seen,
             reseed_reads_expected[pair]
             ));
    end
    foreach (reseed_starts[pair]) begin
      if (!reseed_reads_expected.exists(pair))
        fail($sformatf("reads started with re-seed %0d/%0d", pair / 65536, pair % 65536));
    end
    final_checks();
  endtask

  // Random traffic on all rings with random stalls
  task automatic run_random(input int batches, input int reset_after);
    int sent = 0;
    ar_ready_pct = $urandom_range(95, 30);
    r_offer_pct = $urandom_range(95, 30);
    latency_min = $urandom_range(100, 5);
    latency_max = latency_min + $urandom_range(300);
    aw_ready_pct = $urandom_range(90, 20);
    w_ready_pct = $urandom_range(90, 20);
    alloc_ready_pct = $urandom_range(100, 40);
    ep_ready_pct = $urandom_range(100, 40);
    sum_ready_pct = $urandom_range(100, 20);
    start_ready_pct = $urandom_range(100, 20);
    interleave = $urandom_range(1);
    writes_wanted = 400;
    for (int i = 0; i < 6; i++) write_fault[(WRITE_AREA>>5)+$urandom_range(255)] = 1;
    ring_enable = '1;
    while (sent < batches) begin
      int q = $urandom_range(RINGS - 1);
      if ($urandom_range(99) < 20) begin
        for (int c = 0; c < CLUSTERS; c++) free_value[c] = $urandom_range(CONTEXTS);
      end
      if (ring_has_room(q) && posted_count[q] < prod[q] + 2) begin
        post_random(q);
        if ($urandom_range(99) < 8) begin
          // Host error somewhere in the new batch's tables
          logic [511:0] d = posted[q][posted_count[q]-1].data;
          if ($urandom_range(1)) read_fault[d[`KN_DESC_LEN_ADDR]>>5] = 1;
          else read_fault[(d[`KN_DESC_READ_ADDR]>>5)+$urandom_range(9)] = 1;
        end
        sent++;
      end
      if ($urandom_range(3) == 0) doorbell(q);
      repeat ($urandom_range(40)) @(posedge clk);
      if (reset_after > 0 && sent == reset_after) return;
    end
    for (int q = 0; q < RINGS; q++) doorbell(q);
    drain(400000);
    final_checks();
  endtask

  initial begin
    $display("dmardec test start");
    leave_reset();
    reseed_draws = $test$plusargs("reseed_cases") || $test$plusargs("bad_reseed");
    if ($test$plusargs("reseed_cases")) begin
      run_reseed();
    end else if ($test$plusargs("fault_events")) begin
      run_fault_events();
    end else if ($test$plusargs("doorbell_events")) begin
      run_doorbell_events();
    end else if ($test$plusargs("random")) begin
      if ($test$plusargs("bad_reseed")) reseed_fault_pct = 30;
      run_random(60, 0);
    end else if ($test$plusargs("reset")) begin
      int lengths[$];
      // Reset in mid-traffic, then a descriptor in the first cycle after reset
      run_random(30, 20);
      repeat ($urandom_range(200, 50)) @(posedge clk);
      rst_n <= 1'b0;
      @(posedge clk);
      reset_models();
      repeat (3) @(posedge clk);
      lengths = {30, 0, 100};
      post(2, make_batch(2, 0, lengths, 0, 0), 0);
      doorbell(2);
      ring_enable[2] = 1'b1;
      rst_n <= 1'b1;
      drain(50000);
      if (setup_count[2] != 1) fail("batch posted at reset exit was not set up");
      run_random(30, 0);
    end else begin
      run_directed();
    end
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("dmardec test failed");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    wait (cycle > MAX_CYCLES);
    $display("TEST FAILED: watchdog at cycle %0d", cycle);
    $error("watchdog");
    $finish;
  end

  // Fetch errors and doorbell overflows, and the RING_FAULT events of the DMA
  // that answer them. This block stands after every other process so that
  // their random seeds, and with them the stimulus of the mutant rows, stay
  // as they were.
  //
  // We time a cause at the edge where the DMA takes it in. An overflow shows
  // at the edge of its PROD, CONS, enable or size, and a fetch error where
  // its last beat leaves the DMA's read-data skid buffer, since a descriptor
  // beat can wait there behind a read beat that the decoder holds. The DMA
  // registers the cause and then the event, so an event needs a cause at
  // least EVENT_DELAY cycles earlier. A report waits one more cycle for each
  // lower ring that reports first.
  localparam EVENT_DELAY = 2;
  localparam OWED_CYCLES = EVENT_DELAY + RINGS - 1;
  int burst_ring[256];
  bit burst_failed[256];
  bit overflow_level[RINGS];
  longint owed_since[RINGS];
  longint last_cause[RINGS];
  longint taken_along[RINGS];
  longint cleared_at[RINGS];
  bit owed_at_clear[RINGS];

  function automatic int ring_at(input longint unsigned address);
    for (int q = 0; q < RINGS; q++)
    if (address >= ring_address[q] && address < ring_address[q] + 64 * ring_entries[q]) return q;
    return -1;
  endfunction

  task automatic owe_event(input int ring);
    if (!dma_event_owed[ring]) owed_since[ring] = cycle;
    dma_event_owed[ring] = 1'b1;
    last_cause[ring] = cycle;
  endtask

  // An event also takes along a cause of the cycle before it, because the
  // DMA's clear of the pending report wins over a new one. A second event for
  // that cause is still accepted.
  function automatic bit event_has_cause(input int ring);
    if (dma_event_owed[ring] && owed_since[ring] <= cycle - EVENT_DELAY) return 1;
    if (cycle - taken_along[ring] <= OWED_CYCLES) return 1;
    // A report that left at the edge of CLEAR is seen in the next cycle
    return owed_at_clear[ring] && cycle == cleared_at[ring] + 1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 256; i++) burst_failed[i] = 1'b0;
      for (int q = 0; q < RINGS; q++) begin
        overflow_level[q] = 1'b0;
        last_cause[q] = -1000;
        taken_along[q] = -1000;
        cleared_at[q] = -1000;
        owed_at_clear[q] = 1'b0;
      end
    end else begin
      if (dma_err_valid) begin
        if (!event_has_cause(dma_err_ring))
          fail($sformatf(
               "ring %0d: RING_FAULT event from the DMA with no fetch error or overflow before it",
               dma_err_ring
               ));
        taken_along[dma_err_ring] = (last_cause[dma_err_ring] == cycle - 1) ? cycle - 1 : -1000;
        dma_event_owed[dma_err_ring] = 1'b0;
      end

      // CLEAR drops what the DMA has not yet reported
      for (int q = 0; q < RINGS; q++) begin
        if (ring_clear[q]) begin
          owed_at_clear[q] = dma_event_owed[q];
          dma_event_owed[q] = 1'b0;
          taken_along[q] = -1000;
          cleared_at[q] = cycle;
        end
      end

      if (arvalid && arready && arid != 0) begin
        burst_ring[arid]   = ring_at(araddr);
        burst_failed[arid] = 1'b0;
        if (burst_ring[arid] < 0)
          fail($sformatf("descriptor read at %h outside every ring", araddr));
        else desc_fetches[burst_ring[arid]]++;
      end
      if (rvalid && rready && rid != 0) begin
        if (rresp[1]) burst_failed[rid] = 1'b1;
        if (rlast && burst_failed[rid] && burst_ring[rid] >= 0) fetch_faults[burst_ring[rid]]++;
      end
      if (dma.r_valid && dma.r_ready && dma.r_last && dma.r_id != 0 && burst_failed[dma.r_id] &&
          burst_ring[dma.r_id] >= 0 && !ring_clear[burst_ring[dma.r_id]])
        owe_event(burst_ring[dma.r_id]);

      // Overflow owed where the level rises and at every doorbell while it
      // is high, faulted or not. CLEAR zeroes the DMA's level with CONS.
      for (int q = 0; q < RINGS; q++) begin
        logic [15:0] waiting;
        bit level;
        if (dma.overflow_reg[q] !== overflow_level[q])
          fail($sformatf(
               "ring %0d: the DMA's overflow level is %0d, the bench's %0d",
               q,
               dma.overflow_reg[q],
               overflow_level[q]
               ));
        waiting = prod[q] - ring_cons[q*16+:16];
        level   = ring_enable[q] && (waiting > ring_entries[q]) && !ring_clear[q];
        if (level && (!overflow_level[q] || ring_doorbell[q])) begin
          overflows[q]++;
          owe_event(q);
        end
        overflow_level[q] = level;
        if (ring_doorbell[q]) doorbells_seen[q]++;

        if (dma_event_owed[q] && cycle - owed_since[q] > OWED_CYCLES) begin
          fail($sformatf(
               "ring %0d: no RING_FAULT event from the DMA within %0d cycles of its cause",
               q,
               OWED_CYCLES
               ));
          dma_event_owed[q] = 1'b0;
        end
      end
    end
  end

  // The design samples a PROD write at the rising edge it is made on, so
  // the pulse falls at the falling edge after it and is seen exactly once.
  always @(negedge clk) ring_doorbell <= '0;

endmodule

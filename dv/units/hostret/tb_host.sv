// kn_host register test: map, SLVERR rules, W1C, counters, resets
`include "kn_defs.vh"

module tb_host;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  int errors = 0;

  // AXI4-Lite
  logic awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready;
  logic [15:0] awaddr, araddr;
  logic [31:0] wdata, rdata;
  logic [3:0] wstrb;
  logic [1:0] bresp, rresp;

  // Unit inputs
  logic [16*16-1:0] ring_cons;
  logic [16*16-1:0] cpl_prod;
  logic [15:0] ring_busy, ring_abort_active, ring_abort_done, ring_fault;
  logic [16*8-1:0] ring_error;
  logic [15:0] irq_cpl_event, irq_err_event;
  logic engine_idle;
  logic [8*4-1:0] count_inc;

  // Unit outputs
  wire [39:0] cfg_bucket_base, cfg_sample_base, cfg_kmer_base, cfg_primary, cfg_text_len,
      cfg_fwd_len;
  wire [159:0] cfg_c_count;
  wire [  2:0] cfg_sample_shift;
  wire [ 14:0] cfg_contig_count;
  wire cfg_invalidate, contig_wr_valid;
  wire [13:0] contig_wr_index;
  wire [39:0] contig_wr_start;
  wire [15:0] ring_enable, ring_abort_req, ring_clear, ring_doorbell;
  wire [16*64-1:0] ring_base, cpl_base, win_base, win_limit;
  wire [16*4-1:0] ring_size_log2, cpl_size_log2;
  wire [16*16-1:0] ring_prod, cpl_cons;
  wire irq, counter_clear;

  kn_host dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awvalid   (awvalid),
      .s_axil_awready   (awready),
      .s_axil_awaddr    (awaddr),
      .s_axil_awprot    (3'd0),
      .s_axil_wvalid    (wvalid),
      .s_axil_wready    (wready),
      .s_axil_wdata     (wdata),
      .s_axil_wstrb     (wstrb),
      .s_axil_bvalid    (bvalid),
      .s_axil_bready    (bready),
      .s_axil_bresp     (bresp),
      .s_axil_arvalid   (arvalid),
      .s_axil_arready   (arready),
      .s_axil_araddr    (araddr),
      .s_axil_arprot    (3'd0),
      .s_axil_rvalid    (rvalid),
      .s_axil_rready    (rready),
      .s_axil_rdata     (rdata),
      .s_axil_rresp     (rresp),
      .cfg_bucket_base  (cfg_bucket_base),
      .cfg_sample_base  (cfg_sample_base),
      .cfg_kmer_base    (cfg_kmer_base),
      .cfg_primary      (cfg_primary),
      .cfg_c_count      (cfg_c_count),
      .cfg_text_len     (cfg_text_len),
      .cfg_fwd_len      (cfg_fwd_len),
      .cfg_sample_shift (cfg_sample_shift),
      .cfg_contig_count (cfg_contig_count),
      .cfg_invalidate   (cfg_invalidate),
      .contig_wr_valid  (contig_wr_valid),
      .contig_wr_index  (contig_wr_index),
      .contig_wr_start  (contig_wr_start),
      .ring_enable      (ring_enable),
      .ring_base        (ring_base),
      .ring_size_log2   (ring_size_log2),
      .ring_prod        (ring_prod),
      .ring_doorbell    (ring_doorbell),
      .cpl_base         (cpl_base),
      .cpl_size_log2    (cpl_size_log2),
      .cpl_cons         (cpl_cons),
      .win_base         (win_base),
      .win_limit        (win_limit),
      .ring_abort_req   (ring_abort_req),
      .ring_clear       (ring_clear),
      .ring_cons        (ring_cons),
      .cpl_prod         (cpl_prod),
      .ring_busy        (ring_busy),
      .ring_abort_active(ring_abort_active),
      .ring_abort_done  (ring_abort_done),
      .ring_fault       (ring_fault),
      .ring_error       (ring_error),
      .irq_cpl_event    (irq_cpl_event),
      .irq_err_event    (irq_err_event),
      .irq              (irq),
      .engine_idle      (engine_idle),
      .count_inc        (count_inc),
      .counter_clear    (counter_clear)
  );

  // Pulse counters for outputs that must pulse on exactly the right writes
  int invalidate_count = 0;
  int clear_count[16];
  int abort_count[16];
  int doorbell_count[16];
  logic [15:0] doorbell_prod[16];
  logic [15:0] last_doorbell = 16'h0;
  logic [16*16-1:0] last_prod;
  int contig_count = 0;
  logic [13:0] last_contig_index;
  logic [39:0] last_contig_start;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cfg_invalidate) invalidate_count++;
      for (int q = 0; q < 16; q++) begin
        if (ring_clear[q]) clear_count[q]++;
        if (ring_abort_req[q]) abort_count[q]++;
        if (ring_doorbell[q]) begin
          doorbell_count[q]++;
          doorbell_prod[q] = ring_prod[q*16+:16];
        end

        // Only a doorbell, a CLEAR or a reset moves PROD, so a pulse a cycle
        // late or early shows here
        if (ring_prod[q*16+:16] !== last_prod[q*16+:16] && !ring_doorbell[q] && !ring_clear[q])
        begin
          errors++;
          $display("ERROR ring %0d: ring_prod moved to %h without a doorbell", q,
                   ring_prod[q*16+:16]);
        end
      end
      if ((ring_doorbell & last_doorbell) !== 16'h0) begin
        errors++;
        $display("ERROR ring_doorbell %h high for two cycles", ring_doorbell & last_doorbell);
      end
      if (contig_wr_valid) begin
        contig_count++;
        last_contig_index = contig_wr_index;
        last_contig_start = contig_wr_start;
      end
    end
    last_doorbell = rst_n ? ring_doorbell : 16'h0;
    last_prod = ring_prod;
  end

  task automatic check(input string what, input logic [63:0] got, input logic [63:0] expected);
    if (got !== expected) begin
      errors++;
      $display("ERROR %s: got %h, expected %h", what, got, expected);
    end
  endtask

  // Bus-functional model. order: 0 together, 1 address first, 2 data first
  task automatic write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [1:0] resp, input int order = 0);
    if (order == 2) begin
      wvalid <= 1'b1;
      wdata  <= data;
      wstrb  <= strb;
      do @(posedge clk); while (!wready);
      wvalid <= 1'b0;
      repeat (2) @(posedge clk);
    end
    awvalid <= 1'b1;
    awaddr  <= addr;
    if (order == 0) begin
      wvalid <= 1'b1;
      wdata  <= data;
      wstrb  <= strb;
    end
    fork
      begin
        do @(posedge clk); while (!awready);
        awvalid <= 1'b0;
      end
      begin
        if (order == 0) begin
          do @(posedge clk); while (!wready);
          wvalid <= 1'b0;
        end
      end
    join
    if (order == 1) begin
      repeat (2) @(posedge clk);
      wvalid <= 1'b1;
      wdata  <= data;
      wstrb  <= strb;
      do @(posedge clk); while (!wready);
      wvalid <= 1'b0;
    end
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    bready <= 1'b0;
    @(posedge clk);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data);
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    check("read response", rresp, 2'b00);
    rready <= 1'b0;
  endtask

  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    write(addr, data, 4'hf, resp);
    check($sformatf("write %h response", addr), resp, `KN_RESP_OKAY);
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] value;
    read(addr, value);
    check($sformatf("read %h", addr), value, expected);
  endtask

  function automatic logic [15:0] ring_reg(input int q, input logic [5:0] offset);
    return 16'h1000 + 16'h40 * q + offset;
  endfunction

  // Doorbells: every PROD write that strobes byte 0 or 1 adds one on its own
  // ring, and the count is checked on all 16 rings
  int doorbell_expected[16];

  task automatic check_doorbells(input string what);
    for (int q = 0; q < 16; q++)
      check($sformatf("%s, ring %0d doorbells", what, q), doorbell_count[q], doorbell_expected[q]);
  endtask

  task automatic write_prod(input int q, input logic [15:0] data, input logic [3:0] strb,
                            input int order = 0);
    logic [1:0] resp;
    logic [15:0] prod = ring_prod[q*16+:16];
    if (strb[0]) prod[7:0] = data[7:0];
    if (strb[1]) prod[15:8] = data[15:8];
    if (strb[1:0] != 2'b00) doorbell_expected[q]++;
    write(ring_reg(q, `KN_RREG_PROD), {~data, data}, strb, resp, order);
    check($sformatf("ring %0d PROD write response", q), resp, `KN_RESP_OKAY);
    check_doorbells($sformatf("PROD write %h strobes %b to ring %0d", data, strb, q));
    check($sformatf("ring %0d ring_prod out", q), ring_prod[q*16+:16], prod);
    if (strb[1:0] != 2'b00)
      check($sformatf("ring %0d ring_prod at the doorbell", q), doorbell_prod[q], prod);
  endtask

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      #0;
      if (awready || wready || arready || bvalid || rvalid) begin
        errors++;
        $display("ERROR: a ready or valid is high in reset");
      end
    end
    rst_n <= 1'b1;
  endtask

  // Counter model: every cycle adds the increment on the port, and a cycle
  // with counter_clear high drops it and restarts from zero
  longint cycle = 0;
  logic [63:0] total[8];
  logic [63:0] history[8][longint];
  logic incrementing = 1'b0;
  int big_percent = 50;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int i = 0; i < 8; i++) begin
      if (!rst_n || counter_clear) total[i] = 64'd0;
      else total[i] = total[i] + 64'(count_inc[i*4+:4]);
      history[i][cycle] = total[i];
      if (history[i].exists(cycle - 64)) history[i].delete(cycle - 64);
    end
  end

  // Increments of 0 to 15 on every counter, 15 half of the time
  always @(negedge clk) begin
    for (int i = 0; i < 8; i++) begin
      if (!incrementing) count_inc[i*4+:4] <= 4'd0;
      else if ($urandom_range(99) < big_percent) count_inc[i*4+:4] <= 4'd15;
      else count_inc[i*4+:4] <= 4'($urandom_range(15));
    end
  end

  // LO then HI; the pair must equal the count of one cycle of the LO read
  task automatic read_counter_pair(input int number, output logic [63:0] value, input bit exact);
    logic [31:0] low, high;
    longint first = cycle;
    longint last;
    bit found = 0;
    read(16'h0200 + 16'(8 * number), low);
    last = cycle;
    read(16'h0204 + 16'(8 * number), high);
    value = {high, low};
    for (longint c = first - 4; c <= last; c++) begin
      if (history[number].exists(c) && history[number][c] == value) found = 1;
    end
    if (!found) begin
      errors++;
      $display("ERROR counter %0d read %h, not a count of cycles %0d to %0d", number, value,
               first - 4, last);
    end
    if (exact) check($sformatf("counter %0d", number), value, total[number]);
  endtask

  // Presets every counter to a value just below a carry out of the low word.
  // The unit test forces the counter registers through the hierarchy, since
  // counting up to 2^32 takes too long; the increments must be off.
  logic [31:0] preset_low, preset_high;

  task automatic preset_counters(input logic [31:0] high, input logic [31:0] low);
    preset_low  = low;
    preset_high = high;
    @(negedge clk);
    force dut.counter_low_reg[0] = preset_low;
    force dut.counter_low_reg[1] = preset_low;
    force dut.counter_low_reg[2] = preset_low;
    force dut.counter_low_reg[3] = preset_low;
    force dut.counter_low_reg[4] = preset_low;
    force dut.counter_low_reg[5] = preset_low;
    force dut.counter_low_reg[6] = preset_low;
    force dut.counter_low_reg[7] = preset_low;
    force dut.counter_high_reg[0] = preset_high;
    force dut.counter_high_reg[1] = preset_high;
    force dut.counter_high_reg[2] = preset_high;
    force dut.counter_high_reg[3] = preset_high;
    force dut.counter_high_reg[4] = preset_high;
    force dut.counter_high_reg[5] = preset_high;
    force dut.counter_high_reg[6] = preset_high;
    force dut.counter_high_reg[7] = preset_high;
    @(negedge clk);
    release dut.counter_low_reg[0];
    release dut.counter_low_reg[1];
    release dut.counter_low_reg[2];
    release dut.counter_low_reg[3];
    release dut.counter_low_reg[4];
    release dut.counter_low_reg[5];
    release dut.counter_low_reg[6];
    release dut.counter_low_reg[7];
    release dut.counter_high_reg[0];
    release dut.counter_high_reg[1];
    release dut.counter_high_reg[2];
    release dut.counter_high_reg[3];
    release dut.counter_high_reg[4];
    release dut.counter_high_reg[5];
    release dut.counter_high_reg[6];
    release dut.counter_high_reg[7];
    for (int i = 0; i < 8; i++) total[i] = {high, low};

    // Return at a rising edge, so that the history holds the preset for one
    // cycle and the caller's next change of incrementing does not race the
    // falling-edge increment process
    @(posedge clk);
  endtask

  task automatic stop_increments();
    incrementing = 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // Expected values
  localparam logic [31:0] PARAM0 = (4 << 24) | (7 << 20) | (9 << 16) | (8 << 12) | (6 << 8) |
      (6 << 4) | 9;
  localparam logic [31:0] PARAM1 = (14 << 4) | 10;

  logic [ 1:0] resp;
  logic [31:0] value;
  logic [63:0] wide;

  initial begin
    awvalid = 0;
    wvalid = 0;
    bready = 0;
    arvalid = 0;
    rready = 0;
    awaddr = 0;
    araddr = 0;
    wdata = 0;
    wstrb = 0;
    ring_cons = '0;
    cpl_prod = '0;
    ring_busy = '0;
    ring_abort_active = '0;
    ring_abort_done = '0;
    ring_fault = '0;
    ring_error = '0;
    irq_cpl_event = '0;
    irq_err_event = '0;
    engine_idle = 1'b1;
    foreach (clear_count[q]) begin
      clear_count[q] = 0;
      abort_count[q] = 0;
      doorbell_count[q] = 0;
      doorbell_expected[q] = 0;
    end
    apply_reset(5);

    // Access in the first cycle after reset
    write_ok(`KN_REG_IRQ_ENABLE, 32'h0001_0003);
    expect_read(`KN_REG_IRQ_ENABLE, 32'h0001_0003);
    $display("first-cycle access done");

    // Fixed registers
    expect_read(`KN_REG_ID, 32'h4B464D49);
    // Release 1.1, with re-seeding; the literal catches a define that drifts
    expect_read(`KN_REG_VERSION, 32'h0001_0100);
    expect_read(`KN_REG_PARAM0, PARAM0);
    expect_read(`KN_REG_PARAM1, PARAM1);
    expect_read(`KN_REG_STATUS, 32'd1);
    expect_read(16'h0004 + 16'h0ff0, 32'd0);
    write_ok(`KN_REG_ID, 32'hdead_beef);
    expect_read(`KN_REG_ID, 32'h4B464D49);

    // Index registers: 40-bit values, HI keeps bits 39:32
    for (int i = 0; i < 10; i++) begin
      automatic logic [15:0] addr = 16'h0100 + 16'h8 * i;
      wide = {$urandom(), $urandom()};
      write_ok(addr, wide[31:0]);
      write_ok(addr + 4, wide[63:32]);
      expect_read(addr, wide[31:0]);
      expect_read(addr + 4, {24'd0, wide[39:32]});
    end
    check("invalidate pulses", invalidate_count, 20);
    write_ok(`KN_REG_PRIMARY_LO, 32'h1234_5678);
    write_ok(`KN_REG_PRIMARY_HI, 32'h0000_00ab);
    check("cfg_primary", cfg_primary, 40'hab_1234_5678);
    write_ok(`KN_REG_COUNT_G_LO, 32'h0000_0777);
    check("cfg_c_count G", cfg_c_count[80+:40], {cfg_c_count[112+:8], 32'h0000_0777});
    write_ok(`KN_REG_SAMPLE_SHIFT, 32'hffff_fff5);
    expect_read(`KN_REG_SAMPLE_SHIFT, 32'd5);
    check("cfg_sample_shift", cfg_sample_shift, 3'd5);

    // Partial strobe writes only the enabled bytes
    write_ok(`KN_REG_BUCKET_BASE_LO, 32'h1122_3344);
    write(`KN_REG_BUCKET_BASE_LO, 32'haabb_ccdd, 4'b0101, resp);
    check("partial write response", resp, `KN_RESP_OKAY);
    expect_read(`KN_REG_BUCKET_BASE_LO, 32'h11bb_33dd);

    // Index writes while busy are refused and change nothing
    invalidate_count = 0;
    engine_idle = 1'b0;
    write(`KN_REG_BUCKET_BASE_LO, 32'h0bad_0bad, 4'hf, resp);
    check("index write while busy", resp, `KN_RESP_SLVERR);
    write(`KN_REG_CONTIG_START_HI, 32'h1, 4'hf, resp);
    check("contig write while busy", resp, `KN_RESP_SLVERR);
    expect_read(`KN_REG_STATUS, 32'd0);
    engine_idle = 1'b1;
    expect_read(`KN_REG_BUCKET_BASE_LO, 32'h11bb_33dd);
    check("invalidate while busy", invalidate_count, 0);
    check("contig write while busy", contig_count, 0);

    // Contig table writes
    write_ok(`KN_REG_CONTIG_COUNT, 32'd3);
    write_ok(`KN_REG_CONTIG_INDEX, 32'd1);
    write_ok(`KN_REG_CONTIG_START_LO, 32'h8000_0001);
    write_ok(`KN_REG_CONTIG_START_HI, 32'h0000_0002);
    check("contig writes", contig_count, 1);
    check("contig index", last_contig_index, 14'd1);
    check("contig start", last_contig_start, 40'h02_8000_0001);
    expect_read(`KN_REG_CONTIG_INDEX, 32'd2);
    expect_read(`KN_REG_CONTIG_COUNT, 32'd3);

    // Ring registers, with AW and W in both orders
    for (int q = 0; q < 16; q += 5) begin
      write(ring_reg(q, 6'h00), 32'h1000_0040 + q, 4'hf, resp, 1);
      check("ring base response", resp, `KN_RESP_OKAY);
      write(ring_reg(q, 6'h04), 32'h0000_0007, 4'hf, resp, 2);
      check("ring base response", resp, `KN_RESP_OKAY);
      write_ok(ring_reg(q, 6'h08), 32'd6);
      write_ok(ring_reg(q, 6'h14), 32'h2000_0020);
      write_ok(ring_reg(q, 6'h18), 32'h0000_0009);
      write_ok(ring_reg(q, 6'h1C), 32'd4);
      write_ok(ring_reg(q, 6'h28), 32'h3000_0000);
      write_ok(ring_reg(q, 6'h2C), 32'h1);
      write_ok(ring_reg(q, 6'h30), 32'h4000_0000);
      write_ok(ring_reg(q, 6'h34), 32'h2);
      expect_read(ring_reg(q, 6'h00), 32'h1000_0040 + q);
      expect_read(ring_reg(q, 6'h04), 32'h0000_0007);
      expect_read(ring_reg(q, 6'h08), 32'd6);
      expect_read(ring_reg(q, 6'h14), 32'h2000_0020);
      expect_read(ring_reg(q, 6'h18), 32'h0000_0009);
      expect_read(ring_reg(q, 6'h1C), 32'd4);
      expect_read(ring_reg(q, 6'h2C), 32'h1);
      expect_read(ring_reg(q, 6'h34), 32'h2);
      check("ring_base out", ring_base[q*64+:64], 64'h7_1000_0040 + q);
      check("cpl_base out", cpl_base[q*64+:64], 64'h9_2000_0020);
      check("win_limit out", win_limit[q*64+:64], 64'h2_4000_0000);
      check("cpl_size out", cpl_size_log2[q*4+:4], 4'd4);
    end

    // Read-only ring values come from the units
    ring_cons[5*16+:16] = 16'h0123;
    cpl_prod[5*16+:16] = 16'h0456;
    ring_error[5*8+:8] = 8'h09;
    ring_fault[5] = 1'b1;
    ring_busy[5] = 1'b1;
    ring_abort_active[5] = 1'b1;
    expect_read(ring_reg(5, 6'h10), 32'h0123);
    expect_read(ring_reg(5, 6'h20), 32'h0456);
    expect_read(ring_reg(5, 6'h3C), 32'h0000_0906);
    expect_read(ring_reg(5, 6'h38), 32'h2);
    write_ok(ring_reg(5, 6'h10), 32'hffff);
    expect_read(ring_reg(5, 6'h10), 32'h0123);

    // Configuration of a busy or enabled ring is refused
    write(ring_reg(5, 6'h08), 32'd2, 4'hf, resp);
    check("size write while busy", resp, `KN_RESP_SLVERR);
    expect_read(ring_reg(5, 6'h08), 32'd6);
    ring_busy[5] = 1'b0;
    ring_fault[5] = 1'b0;
    ring_abort_active[5] = 1'b0;
    write_ok(ring_reg(5, 6'h38), 32'h1);
    check("ring enable out", ring_enable[5], 1'b1);
    write(ring_reg(5, 6'h00), 32'h0, 4'hf, resp);
    check("base write while enabled", resp, `KN_RESP_SLVERR);
    write(ring_reg(5, 6'h1C), 32'h1, 4'hf, resp);
    check("cpl size write while enabled", resp, `KN_RESP_SLVERR);
    write(ring_reg(5, 6'h30), 32'h0, 4'hf, resp);
    check("window write while enabled", resp, `KN_RESP_SLVERR);
    write(ring_reg(5, 6'h3C), 32'h8000_0000, 4'hf, resp);
    check("clear while enabled", resp, `KN_RESP_SLVERR);
    check("clear pulses while enabled", clear_count[5], 0);
    expect_read(ring_reg(5, 6'h00), 32'h1000_0045);

    // Doorbell and completion consumer stay writable
    write_prod(5, 16'h0033, 4'hf);
    write_ok(ring_reg(5, 6'h24), 32'h0000_0011);
    check("ring_prod out", ring_prod[5*16+:16], 16'h0033);
    check("cpl_cons out", cpl_cons[5*16+:16], 16'h0011);

    // Abort pulses once and reads back while it runs
    write_ok(ring_reg(5, 6'h38), 32'h3);
    check("abort pulses", abort_count[5], 1);
    repeat (3) @(posedge clk);
    check("abort pulses after", abort_count[5], 1);

    // CLEAR on a disabled, idle ring
    write_ok(ring_reg(5, 6'h38), 32'h0);
    ring_busy[5] = 1'b1;
    write(ring_reg(5, 6'h3C), 32'h8000_0000, 4'hf, resp);
    check("clear while busy", resp, `KN_RESP_SLVERR);
    ring_busy[5] = 1'b0;
    write_ok(ring_reg(5, 6'h3C), 32'h8000_0000);
    check("clear pulses", clear_count[5], 1);
    expect_read(ring_reg(5, 6'h0C), 32'h0);
    expect_read(ring_reg(5, 6'h24), 32'h0);
    write_ok(ring_reg(5, 6'h08), 32'd3);
    expect_read(ring_reg(5, 6'h08), 32'd3);
    check_doorbells("after setup and CLEAR");

    // Doorbells, a repeated value included, and none without byte 0 or 1
    write_prod(5, 16'h0040, 4'hf);
    write_prod(5, 16'h0040, 4'hf);
    write_prod(5, 16'h1234, 4'b0001);
    write_prod(5, 16'h5678, 4'b0010);
    write_prod(5, 16'h9abc, 4'b1100);
    write_prod(5, 16'h9abc, 4'b0000);
    write_prod(0, 16'hffff, 4'hf, 1);
    write_prod(15, 16'h0001, 4'b0011, 2);
    for (int n = 0; n < 40; n++)
      write_prod($urandom_range(15), 16'($urandom()), 4'($urandom()), $urandom_range(2));

    // Other ring registers give none, and CLEAR zeroes PROD without one
    write_prod(5, 16'h0077, 4'hf);
    write_ok(ring_reg(5, `KN_RREG_BASE_LO), 32'h1000_0045);
    write_ok(ring_reg(5, `KN_RREG_SIZE), 32'd3);
    write_ok(ring_reg(5, `KN_RREG_CONS), 32'h0000_0077);
    write_ok(ring_reg(5, `KN_RREG_CPL_CONS), 32'h0000_0012);
    write_ok(ring_reg(5, `KN_RREG_CONTROL), 32'h0);
    write_ok(ring_reg(5, `KN_RREG_STATUS), 32'h8000_0000);
    check("second clear pulse", clear_count[5], 2);
    check("ring_prod after CLEAR", ring_prod[5*16+:16], 16'h0);
    repeat (3) @(posedge clk);
    check_doorbells("after other ring register writes");

    // Interrupt status: set by events, W1C, level output
    write_ok(`KN_REG_IRQ_ENABLE, 32'h0004_0002);
    @(negedge clk);
    irq_cpl_event = 16'h0003;
    irq_err_event = 16'h0004;
    @(negedge clk);
    irq_cpl_event = 16'h0;
    irq_err_event = 16'h0;
    @(posedge clk);
    check("irq raised", irq, 1'b1);
    expect_read(`KN_REG_IRQ_STATUS, 32'h0004_0003);
    write_ok(`KN_REG_IRQ_STATUS, 32'h0000_0002);
    expect_read(`KN_REG_IRQ_STATUS, 32'h0004_0001);
    check("irq still raised", irq, 1'b1);
    write_ok(`KN_REG_IRQ_STATUS, 32'h0004_0000);
    check("irq low", irq, 1'b0);
    expect_read(`KN_REG_IRQ_STATUS, 32'h0000_0001);

    // An event in the cycle of its clear stays set
    fork
      write_ok(`KN_REG_IRQ_STATUS, 32'h0000_0001);
      begin
        while (!(dut.write_go)) @(negedge clk);
        irq_cpl_event = 16'h0001;
        @(negedge clk);
        irq_cpl_event = 16'h0;
      end
    join
    expect_read(`KN_REG_IRQ_STATUS, 32'h0000_0001);

    // Counters: exact after increments of 0 to 15 a cycle
    incrementing = 1'b1;
    repeat (300) @(posedge clk);
    stop_increments();
    for (int i = 0; i < 8; i++) read_counter_pair(i, wide, 1);
    check("counter 0 moved", wide != 64'd0, 1'b1);

    // LO then HI across carries out of the low word, read while counting
    for (int round = 0; round < 3; round++) begin
      stop_increments();
      preset_counters(32'h0000_0004 + 32'(round) * 32'h7fff_0000, 32'hffff_fe00);
      big_percent  = 90;
      incrementing = 1'b1;
      for (int n = 0; n < 24; n++) read_counter_pair($urandom_range(7), wide, 0);
      stop_increments();
      for (int i = 0; i < 8; i++) read_counter_pair(i, wide, 1);
      check("carried into the high word", wide[63:32], 32'h0000_0005 + 32'(round) * 32'h7fff_0000);
    end

    // The whole count wraps at 2^64
    stop_increments();
    preset_counters(32'hffff_ffff, 32'hffff_ffc0);
    incrementing = 1'b1;
    repeat (40) @(posedge clk);
    stop_increments();
    for (int i = 0; i < 8; i++) read_counter_pair(i, wide, 1);

    // A HI read returns the word latched by its counter's last LO read
    read(16'h0204, value);
    check("HI of counter 0 after other reads", value, total[0][63:32]);

    // COUNTER_CLEAR while counting: the increment of the clear cycle is dropped
    big_percent  = 100;
    incrementing = 1'b1;
    repeat (20) @(posedge clk);
    write_ok(`KN_REG_CONTROL, 32'h1);
    repeat (7) @(posedge clk);
    stop_increments();
    for (int i = 0; i < 8; i++) read_counter_pair(i, wide, 1);
    check("counter 0 after clear", wide[31:0] < 32'd200, 1'b1);
    write_ok(`KN_REG_CONTROL, 32'h1);
    for (int i = 0; i < 8; i++) read_counter_pair(i, wide, 1);
    check("counter 7 cleared", wide, 64'd0);

    // A clear right after the low word wraps drops the carry in flight too.
    // The low words are set to all ones in the cycle of the CONTROL write, so
    // they wrap at its end, the cycle before the clear acts.
    incrementing = 1'b1;
    repeat (3) @(posedge clk);
    fork
      write_ok(`KN_REG_CONTROL, 32'h1);
      begin
        while (!(dut.write_go)) @(negedge clk);
        preset_low = 32'hffff_ffff;
        force dut.counter_low_reg[0] = preset_low;
        force dut.counter_low_reg[5] = preset_low;
        #0 release dut.counter_low_reg[0];
        release dut.counter_low_reg[5];
        @(negedge clk);
        check("carry pending at the clear", {dut.counter_carry_reg[0], counter_clear}, 2'b11);
      end
    join
    stop_increments();
    for (int i = 0; i < 8; i++) read_counter_pair(i, wide, 1);
    big_percent = 50;

    // Reset in mid-write, then an access in the first cycle after it
    fork
      begin
        awvalid <= 1'b1;
        awaddr  <= `KN_REG_IRQ_ENABLE;
        @(posedge clk);
      end
    join
    apply_reset(3);
    awvalid <= 1'b0;
    expect_read(`KN_REG_IRQ_ENABLE, 32'h0);
    write_ok(ring_reg(1, 6'h08), 32'd9);
    expect_read(ring_reg(1, 6'h08), 32'd9);
    check("enable after reset", ring_enable, 16'h0);
    check_doorbells("after reset");

    // Byte 0 unstrobed: SIZE, CPL_SIZE and CONTROL keep their fields, and a
    // STATUS write without CLEAR changes nothing
    if ($test$plusargs("strobes")) begin
      write_ok(ring_reg(2, 6'h08), 32'd5);
      write_ok(ring_reg(2, 6'h1C), 32'd6);
      write_prod(2, 16'h0022, 4'hf);
      write(ring_reg(2, 6'h08), 32'h0000_0909, 4'b1110, resp);
      check("size write without byte 0", resp, `KN_RESP_OKAY);
      write(ring_reg(2, 6'h1C), 32'h0000_0909, 4'b1110, resp);
      check("cpl size write without byte 0", resp, `KN_RESP_OKAY);
      write(ring_reg(2, 6'h38), 32'h0000_0303, 4'b1110, resp);
      check("control write without byte 0", resp, `KN_RESP_OKAY);
      expect_read(ring_reg(2, 6'h08), 32'd5);
      expect_read(ring_reg(2, 6'h1C), 32'd6);
      check("enable after a control write without byte 0", ring_enable[2], 1'b0);
      check("abort pulses after a control write without byte 0", abort_count[2], 0);
      write_ok(ring_reg(2, 6'h3C), 32'h7fff_ffff);
      check("clear pulses after a status write without CLEAR", clear_count[2], 0);
      expect_read(ring_reg(2, 6'h0C), 32'h0000_0022);
      check_doorbells("after writes without byte 0");

      // The contig start registers read back
      write_ok(`KN_REG_CONTIG_START_LO, 32'h1357_9bdf);
      write_ok(`KN_REG_CONTIG_START_HI, 32'h0000_00a5);
      expect_read(`KN_REG_CONTIG_START_LO, 32'h1357_9bdf);
      expect_read(`KN_REG_CONTIG_START_HI, 32'h0000_00a5);
      $display("byte strobes done");
    end

    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("tb_host failed");
    end
    $finish;
  end

  initial begin
    #200000;
    $display("TEST FAILED: watchdog");
    $error("watchdog");
    $finish;
  end

endmodule

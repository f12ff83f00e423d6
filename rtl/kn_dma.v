// Host AXI4 master: descriptor fetch, read-data fetch, result writes
//
// Rings are picked round-robin into one of a few descriptor slots. A slot first
// takes an epoch from the result writer, then reads its 64-byte descriptor as a
// two-beat burst with its own ARID, so several descriptors (of one ring or of
// several) are in flight at once and their beats may interleave. Descriptors
// of one ring are handed on in ring order. The read decoder's bursts all use ARID 0 and
// therefore come back in request order. Writes are split into independent AW
// and W queues, and B responses are never stalled.
`include "kn_defs.vh"

module kn_dma #(
    parameter EPOCHS = 128
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    // host memory
    output wire                                 m_axi_host_awvalid,
    input  wire                                 m_axi_host_awready,
    output wire [          `KN_HOST_ADDR_W-1:0] m_axi_host_awaddr,
    output wire [            `KN_HOST_ID_W-1:0] m_axi_host_awid,
    output wire [                          7:0] m_axi_host_awlen,
    output wire [                          2:0] m_axi_host_awsize,
    output wire [                          1:0] m_axi_host_awburst,
    output wire [                          3:0] m_axi_host_awcache,
    output wire [                          2:0] m_axi_host_awprot,
    output wire                                 m_axi_host_wvalid,
    input  wire                                 m_axi_host_wready,
    output wire [          `KN_HOST_DATA_W-1:0] m_axi_host_wdata,
    output wire [          `KN_HOST_STRB_W-1:0] m_axi_host_wstrb,
    output wire                                 m_axi_host_wlast,
    input  wire                                 m_axi_host_bvalid,
    output wire                                 m_axi_host_bready,
    input  wire [            `KN_HOST_ID_W-1:0] m_axi_host_bid,
    input  wire [                          1:0] m_axi_host_bresp,
    output wire                                 m_axi_host_arvalid,
    input  wire                                 m_axi_host_arready,
    output wire [          `KN_HOST_ADDR_W-1:0] m_axi_host_araddr,
    output wire [            `KN_HOST_ID_W-1:0] m_axi_host_arid,
    output wire [                          7:0] m_axi_host_arlen,
    output wire [                          2:0] m_axi_host_arsize,
    output wire [                          1:0] m_axi_host_arburst,
    output wire [                          3:0] m_axi_host_arcache,
    output wire [                          2:0] m_axi_host_arprot,
    input  wire                                 m_axi_host_rvalid,
    output wire                                 m_axi_host_rready,
    input  wire [          `KN_HOST_DATA_W-1:0] m_axi_host_rdata,
    input  wire [            `KN_HOST_ID_W-1:0] m_axi_host_rid,
    input  wire [                          1:0] m_axi_host_rresp,
    input  wire                                 m_axi_host_rlast,
    // ring state
    input  wire [                `KN_RINGS-1:0] ring_enable,
    input  wire [`KN_RINGS*`KN_HOST_ADDR_W-1:0] ring_base,
    input  wire [`KN_RINGS*`KN_SIZE_LOG2_W-1:0] ring_size_log2,
    input  wire [     `KN_RINGS*`KN_RIDX_W-1:0] ring_prod,
    input  wire [                `KN_RINGS-1:0] ring_doorbell,
    input  wire [                `KN_RINGS-1:0] ring_stop,
    input  wire [                `KN_RINGS-1:0] ring_clear,
    output wire [     `KN_RINGS*`KN_RIDX_W-1:0] ring_cons,
    output wire [                `KN_RINGS-1:0] ring_fetching,
    // epoch allocation before each descriptor fetch
    input  wire [                `KN_RINGS-1:0] ring_credit,
    output wire                                 m_alloc_valid,
    input  wire                                 m_alloc_ready,
    output wire [               `KN_RING_W-1:0] m_alloc_ring,
    input  wire [              `KN_EPOCH_W-1:0] m_alloc_epoch,
    // fetched descriptors
    output wire                                 m_desc_valid,
    input  wire                                 m_desc_ready,
    output wire [               `KN_RING_W-1:0] m_desc_ring,
    output wire [               `KN_RIDX_W-1:0] m_desc_seq,
    output wire [              `KN_EPOCH_W-1:0] m_desc_epoch,
    output wire [               `KN_DESC_W-1:0] m_desc_data,
    output wire                                 m_desc_error,
    // length-table and read-data fetch, returned in request order
    input  wire                                 s_rd_valid,
    output wire                                 s_rd_ready,
    input  wire [          `KN_HOST_ADDR_W-1:0] s_rd_addr,
    input  wire [                          4:0] s_rd_beats,
    output wire                                 m_rdata_valid,
    input  wire                                 m_rdata_ready,
    output wire [          `KN_HOST_DATA_W-1:0] m_rdata_data,
    output wire                                 m_rdata_last,
    output wire                                 m_rdata_error,
    // single-beat result writes, AWID carries the epoch
    input  wire                                 s_wr_valid,
    output wire                                 s_wr_ready,
    input  wire [          `KN_HOST_ADDR_W-1:0] s_wr_addr,
    input  wire [          `KN_HOST_DATA_W-1:0] s_wr_data,
    input  wire [          `KN_HOST_STRB_W-1:0] s_wr_strb,
    input  wire [              `KN_EPOCH_W-1:0] s_wr_epoch,
    output wire                                 m_ack_valid,
    output wire [              `KN_EPOCH_W-1:0] m_ack_epoch,
    output wire                                 m_ack_error,
    // ring faults (descriptor fetch error, doorbell past the ring size)
    output wire                                 m_err_valid,
    output wire [               `KN_RING_W-1:0] m_err_ring,
    output wire [             `KN_STATUS_W-1:0] m_err_code,
    output wire                                 busy
);

  localparam RINGS = `KN_RINGS;
  localparam RING_W = `KN_RING_W;
  localparam RIDX_W = `KN_RIDX_W;
  localparam ADDR_W = `KN_HOST_ADDR_W;
  localparam DATA_W = `KN_HOST_DATA_W;
  localparam STRB_W = `KN_HOST_STRB_W;
  localparam ID_W = `KN_HOST_ID_W;
  localparam EPOCH_W = `KN_EPOCH_W;
  localparam SIZE_W = `KN_SIZE_LOG2_W;

  // Descriptor slots; slot s reads with ARID s + 1, the read decoder with ARID 0
  localparam SLOTS = 4;
  localparam SLOT_W = 2;
  localparam [ID_W-1:0] READ_ID = {ID_W{1'b0}};

  // Slot states
  localparam [2:0] SLOT_FREE = 3'd0;
  localparam [2:0] SLOT_ALLOC = 3'd1;
  localparam [2:0] SLOT_CARRY = 3'd2;
  localparam [2:0] SLOT_ADDR = 3'd3;
  localparam [2:0] SLOT_DATA = 3'd4;
  localparam [2:0] SLOT_DONE = 3'd5;

  // Outstanding counters
  localparam WRITE_COUNT_W = 10;
  localparam READ_COUNT_W = 8;
  localparam [WRITE_COUNT_W-1:0] WRITE_COUNT_MAX = {WRITE_COUNT_W{1'b1}};

  // Descriptor address pieces: ring slot offset lands in bits 21:6
  localparam LOW_LSB = 6;
  localparam LOW_W = 16;
  localparam HIGH_LSB = LOW_LSB + LOW_W;
  localparam HIGH_W = ADDR_W - HIGH_LSB;

  genvar q;
  genvar s;
  integer i;

  function [ID_W-1:0] slot_id;
    input [SLOT_W-1:0] slot;
    begin
      slot_id = {{(ID_W - SLOT_W) {1'b0}}, slot} + 1'b1;
    end
  endfunction

  // Ring fields
  wire [RIDX_W-1:0] prod_of[0:RINGS-1];
  wire [SIZE_W-1:0] size_of[0:RINGS-1];
  wire [ADDR_W-1:0] base_of[0:RINGS-1];
  reg [RIDX_W-1:0] cons_reg[0:RINGS-1];
  reg [RIDX_W-1:0] fetch_reg[0:RINGS-1];
  reg [RINGS-1:0] fault_reg;
  reg [RINGS-1:0] error_pending_reg;
  reg [RINGS-1:0] overflow_reg;
  reg [RINGS-1:0] eligible_reg;

  // Slot fields
  reg [2:0] slot_state_reg[0:SLOTS-1];
  reg [RING_W-1:0] slot_ring_reg[0:SLOTS-1];
  reg [RIDX_W-1:0] slot_seq_reg[0:SLOTS-1];
  reg [EPOCH_W-1:0] slot_epoch_reg[0:SLOTS-1];
  reg [HIGH_W-1:0] slot_high_reg[0:SLOTS-1];
  reg [LOW_W:0] slot_low_reg[0:SLOTS-1];
  reg slot_beat_reg[0:SLOTS-1];
  reg slot_error_reg[0:SLOTS-1];
  reg [`KN_DESC_W-1:0] slot_data_reg[0:SLOTS-1];

  // Ring selection
  wire [RINGS-1:0] ring_wanted;
  wire [RINGS-1:0] ring_overflow;
  wire [RINGS-1:0] ring_grant;
  wire [RING_W-1:0] ring_grant_index;
  reg [SLOTS-1:0] slot_free;
  reg [SLOT_W-1:0] free_index;
  reg free_found;
  wire claim;

  // Epoch allocation
  reg alloc_valid_reg;
  reg [SLOT_W-1:0] alloc_slot_reg;
  wire alloc_done = alloc_valid_reg && m_alloc_ready;

  // Read address channel
  reg ar_valid_reg;
  reg [ADDR_W-1:0] ar_addr_reg;
  reg [ID_W-1:0] ar_id_reg;
  reg [7:0] ar_len_reg;
  reg ar_prefer_read_reg;
  wire ar_free = !ar_valid_reg || m_axi_host_arready;
  reg [SLOTS-1:0] slot_addr_ready;
  reg [SLOT_W-1:0] addr_index;
  reg addr_found;
  wire read_grant;
  wire desc_grant;

  // Read data channel
  wire r_valid;
  wire r_ready;
  wire [ID_W+DATA_W+2:0] r_entry;
  wire [ID_W-1:0] r_id;
  wire [DATA_W-1:0] r_data;
  wire [1:0] r_resp;
  wire r_last;
  wire r_for_read;
  reg [READ_COUNT_W-1:0] read_count_reg;

  // Descriptor hand-off
  reg desc_valid_reg;
  reg [SLOT_W-1:0] desc_slot_reg;
  reg desc_error_reg;
  reg [SLOTS-1:0] slot_done;
  reg [SLOT_W-1:0] done_index;
  reg done_found;
  wire desc_taken = desc_valid_reg && m_desc_ready;

  // Error events
  reg err_valid_reg;
  reg [RING_W-1:0] err_ring_reg;
  reg [RING_W-1:0] err_index;
  reg err_found;
  reg [RINGS-1:0] fetch_error_set;
  wire [RINGS-1:0] overflow_event = ring_overflow & (~overflow_reg | ring_doorbell);

  // Writes
  wire aw_in_ready;
  wire w_in_ready;
  wire aw_queued_valid;
  wire aw_queued_ready;
  wire [ADDR_W+EPOCH_W-1:0] aw_queued_entry;
  wire w_queued_valid;
  wire w_queued_ready;
  wire [DATA_W+STRB_W-1:0] w_queued_entry;
  wire aw_out_valid;
  wire w_out_valid;
  wire [ADDR_W+EPOCH_W-1:0] aw_out_entry;
  wire [DATA_W+STRB_W-1:0] w_out_entry;
  reg [WRITE_COUNT_W-1:0] write_count_reg;
  reg bready_reg;
  reg ack_valid_reg;
  reg [EPOCH_W-1:0] ack_epoch_reg;
  reg ack_error_reg;
  wire write_accept;
  wire [1:0] aw_count;
  wire [1:0] w_count;
  wire write_done = m_axi_host_bvalid && bready_reg;

  // Unpack ring fields
  generate
    for (q = 0; q < RINGS; q = q + 1) begin : g_ring
      assign prod_of[q] = ring_prod[q*RIDX_W+:RIDX_W];
      assign size_of[q] = ring_size_log2[q*SIZE_W+:SIZE_W];
      assign base_of[q] = ring_base[q*ADDR_W+:ADDR_W];
      assign ring_cons[q*RIDX_W+:RIDX_W] = cons_reg[q];

      // Posted count past the ring size is a doorbell overflow
      wire [RIDX_W-1:0] posted = prod_of[q] - cons_reg[q];
      wire [  RIDX_W:0] ring_entries = {{RIDX_W{1'b0}}, 1'b1} << size_of[q];
      assign ring_overflow[q] = ring_enable[q] && ({1'b0, posted} > ring_entries);

      reg fetching;
      integer slot;
      always @* begin
        fetching = 1'b0;
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          if ((slot_state_reg[slot] != SLOT_FREE) && (slot_ring_reg[slot] == q)) fetching = 1'b1;
        end
      end
      assign ring_fetching[q] = fetching;

      assign ring_wanted[q] = ring_enable[q] && !ring_stop[q] && !fault_reg[q] &&
          !ring_overflow[q] && ring_credit[q] && (prod_of[q] != fetch_reg[q]);
    end
  endgenerate

  wire [RINGS-1:0] ring_alloc_hot = {{(RINGS - 1) {1'b0}}, 1'b1} << m_alloc_ring;

  // Ring pick. Eligibility is registered and lags by a cycle, so the ring
  // allocated this cycle is masked until its credit shows the new epoch. A
  // claim waits for the allocation stage to empty, by which time the claimed
  // ring's fetch index has moved.
  kn_rr_arb #(
      .N(RINGS)
  ) ring_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (eligible_reg),
      .grant      (ring_grant),
      .grant_index(ring_grant_index),
      .advance    (claim)
  );

  always @* begin
    free_found = 1'b0;
    free_index = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      slot_free[i] = (slot_state_reg[i] == SLOT_FREE);
      if (slot_free[i]) begin
        free_found = 1'b1;
        free_index = i[SLOT_W-1:0];
      end
    end
  end

  assign claim = (eligible_reg != {RINGS{1'b0}}) && free_found && !alloc_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      eligible_reg <= {RINGS{1'b0}};
    end else begin
      eligible_reg <= ring_wanted & ~(alloc_done ? ring_alloc_hot : {RINGS{1'b0}});
    end
  end

  // The consumer index moves as a descriptor is handed on, in ring order and
  // after its data has been read, because the host may reuse the slot as soon
  // as it sees the new index
  wire [RING_W-1:0] handed_ring = slot_ring_reg[desc_slot_reg];

  // Consumer indices, faults and pending fault reports
  always @* begin
    fetch_error_set = {RINGS{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if ((slot_state_reg[i] == SLOT_DATA) && r_valid && r_ready && (r_id == slot_id(
              i[SLOT_W-1:0]
          )) && r_last && (slot_error_reg[i] || r_resp[1]))
        fetch_error_set[slot_ring_reg[i]] = 1'b1;
    end
  end

  always @* begin
    err_found = 1'b0;
    err_index = {RING_W{1'b0}};
    for (i = RINGS - 1; i >= 0; i = i - 1) begin
      if (error_pending_reg[i]) begin
        err_found = 1'b1;
        err_index = i[RING_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < RINGS; i = i + 1) begin
        cons_reg[i]  <= {RIDX_W{1'b0}};
        fetch_reg[i] <= {RIDX_W{1'b0}};
      end
      fault_reg         <= {RINGS{1'b0}};
      error_pending_reg <= {RINGS{1'b0}};
      overflow_reg      <= {RINGS{1'b0}};
      err_valid_reg     <= 1'b0;
      err_ring_reg      <= {RING_W{1'b0}};
    end else begin
      for (i = 0; i < RINGS; i = i + 1) begin
        if (ring_clear[i]) begin
          cons_reg[i]  <= {RIDX_W{1'b0}};
          fetch_reg[i] <= {RIDX_W{1'b0}};
        end else begin
          if (desc_taken && (handed_ring == i[RING_W-1:0])) cons_reg[i] <= cons_reg[i] + 1'b1;
          if (claim && ring_grant[i]) fetch_reg[i] <= fetch_reg[i] + 1'b1;
        end
      end

      // The ring stops at its first fault, but every fetch error is
      // reported, and so is the posted count passing the ring size (at a
      // doorbell or an enable) and every later doorbell that leaves it past.
      // Reports of one ring that wait together leave as one event.
      for (i = 0; i < RINGS; i = i + 1) begin
        if (ring_clear[i]) begin
          fault_reg[i]         <= 1'b0;
          error_pending_reg[i] <= 1'b0;
          overflow_reg[i]      <= 1'b0;
        end else begin
          if ((ring_overflow[i] && !fault_reg[i]) || fetch_error_set[i]) begin
            fault_reg[i] <= 1'b1;
          end
          if (overflow_event[i] || fetch_error_set[i]) error_pending_reg[i] <= 1'b1;
          if (err_found && (err_index == i[RING_W-1:0])) error_pending_reg[i] <= 1'b0;
          overflow_reg[i] <= ring_overflow[i];
        end
      end

      err_valid_reg <= err_found;
      if (err_found) err_ring_reg <= err_index;
    end
  end

  assign m_err_valid = err_valid_reg;
  assign m_err_ring  = err_ring_reg;
  assign m_err_code  = `KN_ST_RING_FAULT;

  // Read address arbitration: descriptors and decoder reads alternate
  always @* begin
    addr_found = 1'b0;
    addr_index = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      slot_addr_ready[i] = (slot_state_reg[i] == SLOT_ADDR);
      if (slot_addr_ready[i]) begin
        addr_found = 1'b1;
        addr_index = i[SLOT_W-1:0];
      end
    end
  end

  assign read_grant = ar_free && s_rd_valid && (ar_prefer_read_reg || !addr_found);
  assign desc_grant = ar_free && addr_found && !read_grant;
  assign s_rd_ready = read_grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg       <= 1'b0;
      ar_prefer_read_reg <= 1'b0;
    end else begin
      if (read_grant || desc_grant) ar_valid_reg <= 1'b1;
      else if (m_axi_host_arready) ar_valid_reg <= 1'b0;
      if (read_grant) ar_prefer_read_reg <= 1'b0;
      else if (desc_grant) ar_prefer_read_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (read_grant) begin
      ar_addr_reg <= s_rd_addr;
      ar_id_reg   <= READ_ID;
      ar_len_reg  <= {3'd0, s_rd_beats} - 8'd1;
    end else if (desc_grant) begin
      ar_addr_reg <= {slot_high_reg[addr_index], slot_low_reg[addr_index][LOW_W-1:0], 6'd0};
      ar_id_reg   <= slot_id(addr_index);
      ar_len_reg  <= 8'd1;
    end
  end

  assign m_axi_host_arvalid = rst_n && ar_valid_reg;
  assign m_axi_host_araddr  = ar_addr_reg;
  assign m_axi_host_arid    = ar_id_reg;
  assign m_axi_host_arlen   = ar_len_reg;
  assign m_axi_host_arsize  = 3'd5;
  assign m_axi_host_arburst = 2'b01;
  assign m_axi_host_arcache = 4'b0011;
  assign m_axi_host_arprot  = 3'b000;

  // Read data: a skid buffer takes every beat, descriptor beats never wait
  wire r_skid_ready;

  assign m_axi_host_rready = rst_n && r_skid_ready;

  kn_skid #(
      .WIDTH(ID_W + DATA_W + 3)
  ) r_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(m_axi_host_rvalid),
      .s_ready(r_skid_ready),
      .s_data ({m_axi_host_rid, m_axi_host_rdata, m_axi_host_rresp, m_axi_host_rlast}),
      .m_valid(r_valid),
      .m_ready(r_ready),
      .m_data (r_entry)
  );

  assign {r_id, r_data, r_resp, r_last} = r_entry;
  assign r_for_read = (r_id == READ_ID);
  assign r_ready = r_for_read ? m_rdata_ready : 1'b1;

  assign m_rdata_valid = r_valid && r_for_read;
  assign m_rdata_data = r_data;
  assign m_rdata_last = r_last;
  assign m_rdata_error = r_resp[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_count_reg <= {READ_COUNT_W{1'b0}};
    end else begin
      read_count_reg <= read_count_reg +
          {{(READ_COUNT_W - 1) {1'b0}}, m_axi_host_arvalid && m_axi_host_arready &&
          (ar_id_reg == READ_ID)} -
          {{(READ_COUNT_W - 1) {1'b0}}, m_rdata_valid && m_rdata_ready && r_last};
    end
  end

  // Descriptor hand-off picks a finished slot that is next in its ring, other
  // than the one leaving
  always @* begin
    done_found = 1'b0;
    done_index = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      slot_done[i] = (slot_state_reg[i] == SLOT_DONE) &&
          (slot_seq_reg[i] == cons_reg[slot_ring_reg[i]]) &&
          !(desc_valid_reg && (desc_slot_reg == i[SLOT_W-1:0]));
      if (slot_done[i]) begin
        done_found = 1'b1;
        done_index = i[SLOT_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_valid_reg <= 1'b0;
      desc_slot_reg  <= {SLOT_W{1'b0}};
    end else if (!desc_valid_reg || m_desc_ready) begin
      desc_valid_reg <= done_found;
      desc_slot_reg  <= done_index;
    end
  end

  // A descriptor still in flight when its ring faults is passed on as failed
  always @(posedge clk) begin
    if (!desc_valid_reg || m_desc_ready) begin
      desc_error_reg <= slot_error_reg[done_index] || fault_reg[slot_ring_reg[done_index]];
    end
  end

  assign m_desc_valid = desc_valid_reg;
  assign m_desc_ring  = slot_ring_reg[desc_slot_reg];
  assign m_desc_seq   = slot_seq_reg[desc_slot_reg];
  assign m_desc_epoch = slot_epoch_reg[desc_slot_reg];
  assign m_desc_data  = slot_data_reg[desc_slot_reg];
  assign m_desc_error = desc_error_reg;

  // Epoch allocation, one slot at a time
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid_reg <= 1'b0;
      alloc_slot_reg  <= {SLOT_W{1'b0}};
    end else if (claim) begin
      alloc_valid_reg <= 1'b1;
      alloc_slot_reg  <= free_index;
    end else if (alloc_done) begin
      alloc_valid_reg <= 1'b0;
    end
  end

  assign m_alloc_valid = alloc_valid_reg;
  assign m_alloc_ring  = slot_ring_reg[alloc_slot_reg];

  wire [RIDX_W-1:0] claim_seq = fetch_reg[ring_grant_index];

  // Slot life: claim, epoch, address, data, hand-off
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      wire claimed = claim && (free_index == s);
      wire allocated = alloc_done && (alloc_slot_reg == s);
      wire issued = desc_grant && (addr_index == s);
      wire beat = r_valid && r_ready && (r_id == slot_id(
          s[SLOT_W-1:0]
      )) && (slot_state_reg[s] == SLOT_DATA);
      wire handed = desc_taken && (desc_slot_reg == s);
      wire [ADDR_W-1:LOW_LSB] base = base_of[slot_ring_reg[s]][ADDR_W-1:LOW_LSB];
      wire [LOW_W-1:0] slot_mask = ~({LOW_W{1'b1}} << size_of[slot_ring_reg[s]]);

      always @(posedge clk) begin
        if (!rst_n) begin
          slot_state_reg[s] <= SLOT_FREE;
          slot_ring_reg[s]  <= {RING_W{1'b0}};
          slot_beat_reg[s]  <= 1'b0;
          slot_error_reg[s] <= 1'b0;
        end else begin
          if (claimed) begin
            slot_state_reg[s] <= SLOT_ALLOC;
            slot_ring_reg[s]  <= ring_grant_index;
            slot_beat_reg[s]  <= 1'b0;
            slot_error_reg[s] <= 1'b0;
          end
          if (allocated) slot_state_reg[s] <= SLOT_CARRY;
          if (slot_state_reg[s] == SLOT_CARRY) slot_state_reg[s] <= SLOT_ADDR;
          if (issued) slot_state_reg[s] <= SLOT_DATA;
          if (beat) begin
            slot_beat_reg[s]  <= 1'b1;
            slot_error_reg[s] <= slot_error_reg[s] || r_resp[1];
            if (r_last) slot_state_reg[s] <= SLOT_DONE;
          end
          if (handed) slot_state_reg[s] <= SLOT_FREE;
        end
      end

      // The descriptor address is summed while the epoch is allocated and its
      // carry folded in one cycle later, to keep a 64-bit add out of any cycle
      // that also selects a ring
      always @(posedge clk) begin
        if (claimed) slot_seq_reg[s] <= claim_seq;
        if (slot_state_reg[s] == SLOT_ALLOC) begin
          slot_high_reg[s] <= base[ADDR_W-1:HIGH_LSB];
          slot_low_reg[s] <= {1'b0, base[HIGH_LSB-1:LOW_LSB]} + {1'b0, slot_seq_reg[s] & slot_mask};
        end
        if (allocated) slot_epoch_reg[s] <= m_alloc_epoch;
        if (slot_state_reg[s] == SLOT_CARRY) begin
          slot_high_reg[s] <= slot_high_reg[s] + {{(HIGH_W - 1) {1'b0}}, slot_low_reg[s][LOW_W]};
          slot_low_reg[s][LOW_W] <= 1'b0;
        end
        if (beat) begin
          if (slot_beat_reg[s]) slot_data_reg[s][`KN_DESC_W-1:DATA_W] <= r_data;
          else slot_data_reg[s][DATA_W-1:0] <= r_data;
        end
      end
    end
  endgenerate

  // Writes: AW and W queue separately so neither waits on the other. Each
  // queue ends in a skid buffer, so the AW and W outputs come straight from
  // flops and not through the queue's read multiplexer.
  assign write_accept = s_wr_valid && s_wr_ready;
  assign s_wr_ready   = aw_in_ready && w_in_ready && (write_count_reg != WRITE_COUNT_MAX);

  kn_fifo #(
      .WIDTH(ADDR_W + EPOCH_W),
      .DEPTH(2)
  ) aw_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(write_accept),
      .s_ready(aw_in_ready),
      .s_data ({s_wr_addr, s_wr_epoch}),
      .m_valid(aw_queued_valid),
      .m_ready(aw_queued_ready),
      .m_data (aw_queued_entry),
      .count  (aw_count)
  );

  kn_skid #(
      .WIDTH(ADDR_W + EPOCH_W)
  ) aw_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_queued_valid),
      .s_ready(aw_queued_ready),
      .s_data (aw_queued_entry),
      .m_valid(aw_out_valid),
      .m_ready(m_axi_host_awready),
      .m_data (aw_out_entry)
  );

  kn_fifo #(
      .WIDTH(DATA_W + STRB_W),
      .DEPTH(2)
  ) w_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(write_accept),
      .s_ready(w_in_ready),
      .s_data ({s_wr_data, s_wr_strb}),
      .m_valid(w_queued_valid),
      .m_ready(w_queued_ready),
      .m_data (w_queued_entry),
      .count  (w_count)
  );

  kn_skid #(
      .WIDTH(DATA_W + STRB_W)
  ) w_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(w_queued_valid),
      .s_ready(w_queued_ready),
      .s_data (w_queued_entry),
      .m_valid(w_out_valid),
      .m_ready(m_axi_host_wready),
      .m_data (w_out_entry)
  );

  assign m_axi_host_awvalid = rst_n && aw_out_valid;
  assign m_axi_host_awaddr = aw_out_entry[ADDR_W+EPOCH_W-1:EPOCH_W];
  assign m_axi_host_awid = {{(ID_W - EPOCH_W) {1'b0}}, aw_out_entry[EPOCH_W-1:0]};
  assign m_axi_host_awlen = 8'd0;
  assign m_axi_host_awsize = 3'd5;
  assign m_axi_host_awburst = 2'b01;
  assign m_axi_host_awcache = 4'b0011;
  assign m_axi_host_awprot = 3'b000;
  assign m_axi_host_wvalid = rst_n && w_out_valid;
  assign m_axi_host_wdata = w_out_entry[DATA_W+STRB_W-1:STRB_W];
  assign m_axi_host_wstrb = w_out_entry[STRB_W-1:0];
  assign m_axi_host_wlast = 1'b1;

  // Write responses
  always @(posedge clk) begin
    if (!rst_n) begin
      bready_reg      <= 1'b0;
      ack_valid_reg   <= 1'b0;
      ack_epoch_reg   <= {EPOCH_W{1'b0}};
      ack_error_reg   <= 1'b0;
      write_count_reg <= {WRITE_COUNT_W{1'b0}};
    end else begin
      bready_reg <= 1'b1;
      ack_valid_reg <= write_done;
      ack_epoch_reg <= m_axi_host_bid[EPOCH_W-1:0];
      ack_error_reg <= m_axi_host_bresp[1];
      write_count_reg <= write_count_reg + {{(WRITE_COUNT_W - 1) {1'b0}}, write_accept} -
          {{(WRITE_COUNT_W - 1) {1'b0}}, write_done};
    end
  end

  assign m_axi_host_bready = rst_n && bready_reg;
  assign m_ack_valid = ack_valid_reg;
  assign m_ack_epoch = ack_epoch_reg;
  assign m_ack_error = ack_error_reg;

  // Busy while anything is queued or outstanding
  reg slots_busy;
  always @* begin
    slots_busy = 1'b0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (slot_state_reg[i] != SLOT_FREE) slots_busy = 1'b1;
    end
  end

  // Busy, one cycle late. A ring with a descriptor to fetch counts as busy,
  // so that ENGINE_IDLE falls in the third cycle after the doorbell, before
  // the fetch can take its epoch.
  wire busy_next = (|ring_wanted) || slots_busy || alloc_valid_reg || ar_valid_reg || r_valid ||
      (read_count_reg != {READ_COUNT_W{1'b0}}) || (write_count_reg != {WRITE_COUNT_W{1'b0}}) ||
      (error_pending_reg != {RINGS{1'b0}}) || err_valid_reg || (aw_count != 2'd0) ||
      (w_count != 2'd0) || aw_out_valid || w_out_valid;
  reg busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else busy_reg <= busy_next;
  end

  assign busy = busy_reg;

  // Epochs fit the low bits of the ID; OKAY and EXOKAY differ only in bit 0
  wire unused_inputs = &{1'b0, m_axi_host_bid[ID_W-1:EPOCH_W], m_axi_host_bresp[0], r_resp[0], EPOCHS[0]};

endmodule

// Sample reads of the walk engine: address, line reads, and the join of returned bytes
`include "kn_defs.vh"

// A walk at a sampled row r needs the five bytes at SAMPLE_BASE + 5 * (r >> s).
// The issue side finds the address in three stages, records the entry's byte
// offset per walk, and stores one line read, or two when the entry straddles
// a line, on the list of the line's port, so each port sends its reads alone.
// The return side takes one line a cycle and never stalls: it picks the walk's
// bytes out of the line, keeps whichever half of a straddling entry comes
// first until the other arrives, and hands each finished sample to its bank.
module kn_loc_walk_sample #(
    parameter WALKS  = 512,
    parameter WALK_W = $clog2(WALKS)
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [      `KN_MEM_ADDR_W-1:0] cfg_sample_base,
    input  wire [        `KN_SSHIFT_W-1:0] cfg_sample_shift,
    // sample reads wanted, one stream per bank
    input  wire [                     1:0] s_req_valid,
    output wire [                     1:0] s_req_ready,
    input  wire [        2*(WALK_W-1)-1:0] s_req_walk,
    input  wire [         2*`KN_ROW_W-1:0] s_req_row,
    // line reads, one stream per port
    output wire [           `KN_PORTS-1:0] m_mem_valid,
    input  wire [           `KN_PORTS-1:0] m_mem_ready,
    output wire [`KN_PORTS*`KN_LINE_W-1:0] m_mem_line,
    output wire [`KN_PORTS*`KN_MTAG_W-1:0] m_mem_tag,
    // returned lines, never stalled
    input  wire                            s_fill_valid,
    input  wire [          `KN_MTAG_W-1:0] s_fill_tag,
    input  wire [      `KN_MEM_DATA_W-1:0] s_fill_data,
    input  wire [          `KN_MERR_W-1:0] s_fill_err,
    // finished samples
    output wire                            m_cmp_valid,
    output wire [              WALK_W-1:0] m_cmp_walk,
    output wire [        `KN_SAMPLE_W-1:0] m_cmp_value,
    output wire [        `KN_STATUS_W-1:0] m_cmp_status,
    output wire                            busy
);

  localparam ROW_W = `KN_ROW_W;
  localparam ADDR_W = `KN_MEM_ADDR_W;
  localparam LINE_W = `KN_LINE_W;
  localparam BANK_W = WALK_W - 1;
  localparam LOW_W = ADDR_W / 2;
  localparam HIGH_W = ADDR_W - LOW_W;
  localparam OFS_W = 6;
  localparam SAMPLE_W = `KN_SAMPLE_W;
  localparam ERR_W = `KN_MERR_W;
  localparam DATA_W = `KN_MEM_DATA_W;
  localparam WINDOW_W = 96;
  localparam INDEX_PAD = `KN_MTAG_W - 2 - WALK_W - 1;

  // An entry at byte offset 60 to 63 runs into the next line
  localparam [OFS_W-1:0] STRADDLE_OFS = 6'd60;

  reg [ADDR_W-1:0] base_reg;
  reg [`KN_SSHIFT_W-1:0] shift_reg;

  always @(posedge clk) begin
    base_reg  <= cfg_sample_base;
    shift_reg <= cfg_sample_shift;
  end

  // Issue: pick a bank
  //
  // The four address stages stall only for the second half of a straddling
  // entry, and every walk has at most one sample read in the unit, so the
  // store behind them always has room and the ports' ready never reaches the
  // banks' queues.
  localparam PORTS = `KN_PORTS;
  localparam PORT_W = 2;
  localparam TAG_W = `KN_MTAG_W;
  localparam HALF_ID_W = WALK_W + 1;

  // The bank with the turn is a register, so the ready needs no valid. The
  // turn passes after a take, or at once when only the other bank waits.
  // The ready has registers of its own, because the stall and the turn also
  // load every stage.
  reg turn_reg;
  reg stall_reg;
  reg [1:0] ready_reg;
  wire advance = !stall_reg;
  wire [1:0] turn = {turn_reg, !turn_reg};
  wire take = |(s_req_valid & ready_reg);
  wire other_waits = turn_reg ? s_req_valid[0] : s_req_valid[1];
  wire turn_next = (other_waits && (take || !(|(s_req_valid & turn)))) ? !turn_reg : turn_reg;

  // I1: sample index r >> s
  reg i1_valid_reg;
  reg [WALK_W-1:0] i1_walk_reg;
  reg [ROW_W-1:0] i1_row_reg;

  // I2: low half of base + 4x + x
  reg i2_valid_reg;
  reg [WALK_W-1:0] i2_walk_reg;
  reg [ROW_W-1:0] i2_index_reg;

  // I3: high half
  reg i3_valid_reg;
  reg [WALK_W-1:0] i3_walk_reg;
  reg [LOW_W+1:0] i3_low_reg;
  reg [HIGH_W-1:0] i3_times_four_reg;
  reg [HIGH_W-1:0] i3_index_high_reg;

  // I4: one line read a cycle, two cycles for a straddle
  reg i4_valid_reg;
  reg [WALK_W-1:0] i4_walk_reg;
  reg [LINE_W-1:0] i4_line_reg;
  reg i4_half_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      i1_valid_reg <= 1'b0;
      i2_valid_reg <= 1'b0;
      i3_valid_reg <= 1'b0;
      i4_valid_reg <= 1'b0;
    end else if (advance) begin
      i1_valid_reg <= take;
      i2_valid_reg <= i1_valid_reg;
      i3_valid_reg <= i2_valid_reg;
      i4_valid_reg <= i3_valid_reg;
    end
  end

  wire [ROW_W-1:0] index = i1_row_reg >> shift_reg;
  wire [ADDR_W-1:0] index_times_four = {i2_index_reg[ADDR_W-3:0], 2'b00};
  wire [LOW_W+1:0] low_sum = {2'b00, base_reg[LOW_W-1:0]} + {2'b00, index_times_four[LOW_W-1:0]} +
      {2'b00, i2_index_reg[LOW_W-1:0]};
  wire [HIGH_W-1:0] high_sum = base_reg[ADDR_W-1:LOW_W] + i3_times_four_reg + i3_index_high_reg +
      {{(HIGH_W - 2) {1'b0}}, i3_low_reg[LOW_W+1:LOW_W]};
  wire [ADDR_W-1:0] address = {high_sum, i3_low_reg[LOW_W-1:0]};
  wire [OFS_W-1:0] offset = address[OFS_W-1:0];
  wire i3_straddle = (offset >= STRADDLE_OFS);

  // A straddling entry in I4 holds the stages for one cycle, in which its
  // second half (line L + 1) goes on
  wire stall_next = advance && i3_valid_reg && i3_straddle;

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_reg  <= 1'b0;
      stall_reg <= 1'b0;
      ready_reg <= 2'b00;
    end else begin
      turn_reg  <= turn_next;
      stall_reg <= stall_next;
      ready_reg <= {turn_next, !turn_next} & {2{!stall_next}};
    end
  end

  assign s_req_ready = ready_reg;

  // Addresses wrap at 2^40, so the index bits above 40 do not matter
  wire unused_index = &{1'b0, i2_index_reg[ADDR_W-1:ADDR_W-2]};

  always @(posedge clk) begin
    if (advance) begin
      i1_walk_reg <= {turn_reg ? s_req_walk[BANK_W+:BANK_W] : s_req_walk[0+:BANK_W], turn_reg};
      i1_row_reg <= turn_reg ? s_req_row[ROW_W+:ROW_W] : s_req_row[0+:ROW_W];
      i2_walk_reg <= i1_walk_reg;
      i2_index_reg <= index;
      i3_walk_reg <= i2_walk_reg;
      i3_low_reg <= low_sum;
      i3_times_four_reg <= index_times_four[ADDR_W-1:LOW_W];
      i3_index_high_reg <= i2_index_reg[ADDR_W-1:LOW_W];
      i4_walk_reg <= i3_walk_reg;
      i4_line_reg <= address[ADDR_W-1:OFS_W];
    end else begin
      i4_line_reg <= i4_line_reg + {{(LINE_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) i4_half_reg <= 1'b0;
    else i4_half_reg <= stall_reg;
  end

  // I5: port of the line
  reg i5_valid_reg;
  reg [HALF_ID_W-1:0] i5_id_reg;
  reg [LINE_W-1:0] i5_line_reg;
  reg [PORT_W-1:0] i5_port_reg;

  always @(posedge clk) begin
    if (!rst_n) i5_valid_reg <= 1'b0;
    else i5_valid_reg <= i4_valid_reg;
  end

  always @(posedge clk) begin
    i5_id_reg   <= {i4_walk_reg, i4_half_reg};
    i5_line_reg <= i4_line_reg;
    i5_port_reg <= `KN_PORT_FOLD(i4_line_reg);
  end

  // Waiting line reads, one list per port, by walk and half
  wire [PORTS-1:0] head_valid;
  wire [PORTS*HALF_ID_W-1:0] head_id;
  wire [PORTS*LINE_W-1:0] head_line;
  wire [PORTS-1:0] head_take;
  wire [HALF_ID_W:0] store_count;
  wire store_busy;

  kn_ready_lists #(
      .ENTRIES(2 * WALKS),
      .LISTS  (PORTS),
      .WIDTH  (LINE_W)
  ) u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (i5_valid_reg),
      .push_id     (i5_id_reg),
      .push_list   (i5_port_reg),
      .push_data   (i5_line_reg),
      .head_valid  (head_valid),
      .head_id     (head_id),
      .head_data   (head_line),
      .head_take   (head_take),
      .head_move   ({PORTS{1'b0}}),
      .head_move_to({(PORTS * PORT_W) {1'b0}}),
      .count       (store_count),
      .busy        (store_busy)
  );

  // The store's busy stands for its count
  wire unused_store = &{1'b0, store_count};

  // Line reads, a skid buffer per port keeps the ports' ready off the store
  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      wire send_ready;
      wire send = head_valid[port] && send_ready;

      assign head_take[port] = send;

      kn_skid #(
          .WIDTH(LINE_W + TAG_W)
      ) u_read (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(send),
          .s_ready(send_ready),
          .s_data({
            head_line[port*LINE_W+:LINE_W],
            `KN_MTAG_SAMPLE,
            {INDEX_PAD{1'b0}},
            head_id[port*HALF_ID_W+:HALF_ID_W]
          }),
          .m_valid(m_mem_valid[port]),
          .m_ready(m_mem_ready[port]),
          .m_data({m_mem_line[port*LINE_W+:LINE_W], m_mem_tag[port*TAG_W+:TAG_W]})
      );
    end
  endgenerate

  // R0: the returned line is registered before the offset lookup, to keep
  // the fill queues' routing off the offset table's read mux
  reg r0_valid_reg;
  reg [WALK_W-1:0] r0_walk_reg;
  reg r0_half_reg;
  reg [ERR_W-1:0] r0_err_reg;
  reg [DATA_W-1:0] r0_data_reg;

  always @(posedge clk) begin
    if (!rst_n) r0_valid_reg <= 1'b0;
    else r0_valid_reg <= s_fill_valid;
  end

  always @(posedge clk) begin
    r0_walk_reg <= s_fill_tag[1+:WALK_W];
    r0_half_reg <= s_fill_tag[0];
    r0_err_reg  <= s_fill_err;
    r0_data_reg <= s_fill_data;
  end

  // The kind bits are SAMPLE and the pad is zero
  wire unused_tag = &{1'b0, s_fill_tag[`KN_MTAG_W-1:1+WALK_W]};

  // Byte offset of each walk's entry, written as its address is found
  wire [OFS_W-1:0] fill_offset;

  kn_ram_1r1w #(
      .WIDTH(OFS_W),
      .DEPTH(WALKS)
  ) u_offsets (
      .clk  (clk),
      .wen  (i3_valid_reg && advance),
      .waddr(i3_walk_reg),
      .wdata(offset),
      .ren  (r0_valid_reg),
      .raddr(r0_walk_reg),
      .rdata(fill_offset)
  );

  // R1: the line and its walk's offset
  reg r1_valid_reg;
  reg [WALK_W-1:0] r1_walk_reg;
  reg r1_half_reg;
  reg [ERR_W-1:0] r1_err_reg;
  reg [DATA_W-1:0] r1_data_reg;

  always @(posedge clk) begin
    if (!rst_n) r1_valid_reg <= 1'b0;
    else r1_valid_reg <= r0_valid_reg;
  end

  always @(posedge clk) begin
    r1_walk_reg <= r0_walk_reg;
    r1_half_reg <= r0_half_reg;
    r1_err_reg  <= r0_err_reg;
    r1_data_reg <= r0_data_reg;
  end

  // Twelve bytes from the entry's 8-byte group, and the high bytes of a
  // straddling entry from the start of its second line
  wire [DATA_W+WINDOW_W-1:0] padded = {{WINDOW_W{1'b0}}, r1_data_reg};
  wire [WINDOW_W-1:0] window = padded[{1'b0, fill_offset[OFS_W-1:3], 6'd0}+:WINDOW_W];
  reg [SAMPLE_W-1:0] high_bytes;

  always @* begin
    case (fill_offset[1:0])
      2'd0: high_bytes = {r1_data_reg[7:0], 32'd0};
      2'd1: high_bytes = {r1_data_reg[15:0], 24'd0};
      2'd2: high_bytes = {r1_data_reg[23:0], 16'd0};
      default: high_bytes = {r1_data_reg[31:0], 8'd0};
    endcase
  end

  // R2: pick the bytes of this half
  reg r2_valid_reg;
  reg [WALK_W-1:0] r2_walk_reg;
  reg r2_half_reg;
  reg [ERR_W-1:0] r2_err_reg;
  reg [OFS_W-1:0] r2_offset_reg;
  reg [WINDOW_W-1:0] r2_window_reg;
  reg [SAMPLE_W-1:0] r2_high_reg;

  always @(posedge clk) begin
    if (!rst_n) r2_valid_reg <= 1'b0;
    else r2_valid_reg <= r1_valid_reg;
  end

  always @(posedge clk) begin
    r2_walk_reg   <= r1_walk_reg;
    r2_half_reg   <= r1_half_reg;
    r2_err_reg    <= r1_err_reg;
    r2_offset_reg <= fill_offset;
    r2_window_reg <= window;
    r2_high_reg   <= high_bytes;
  end

  wire [SAMPLE_W-1:0] low_bytes = r2_window_reg[{1'b0, r2_offset_reg[2:0], 3'd0}+:SAMPLE_W];
  wire [SAMPLE_W-1:0] part = r2_half_reg ? r2_high_reg : low_bytes;

  // R3: join the halves of a straddling entry
  localparam PART_W = SAMPLE_W + ERR_W;

  reg r3_valid_reg;
  reg [WALK_W-1:0] r3_walk_reg;
  reg r3_straddle_reg;
  reg [PART_W-1:0] r3_part_reg;
  reg [WALKS-1:0] pending_reg;
  reg bypass_valid_reg;
  reg [PART_W-1:0] bypass_reg;
  wire [PART_W-1:0] stored;

  wire first_half = r3_valid_reg && r3_straddle_reg && !pending_reg[r3_walk_reg];
  wire complete = r3_valid_reg && !first_half;
  wire [PART_W-1:0] other = bypass_valid_reg ? bypass_reg : stored;
  wire [PART_W-1:0] joined = r3_straddle_reg ? (r3_part_reg | other) : r3_part_reg;

  always @(posedge clk) begin
    if (!rst_n) r3_valid_reg <= 1'b0;
    else r3_valid_reg <= r2_valid_reg;
  end

  always @(posedge clk) begin
    r3_walk_reg     <= r2_walk_reg;
    r3_straddle_reg <= (r2_offset_reg >= STRADDLE_OFS);
    r3_part_reg     <= {part, r2_err_reg};
  end

  // A first half stored in this cycle is read back by the next line of the
  // same walk, which the RAM would still show as old data
  always @(posedge clk) begin
    if (!rst_n) bypass_valid_reg <= 1'b0;
    else bypass_valid_reg <= first_half && r2_valid_reg && (r2_walk_reg == r3_walk_reg);
  end

  always @(posedge clk) begin
    bypass_reg <= r3_part_reg;
  end

  kn_ram_1r1w #(
      .WIDTH(PART_W),
      .DEPTH(WALKS)
  ) u_partial (
      .clk  (clk),
      .wen  (first_half),
      .waddr(r3_walk_reg),
      .wdata(r3_part_reg),
      .ren  (r2_valid_reg),
      .raddr(r2_walk_reg),
      .rdata(stored)
  );

  always @(posedge clk) begin
    if (!rst_n) pending_reg <= {WALKS{1'b0}};
    else if (r3_valid_reg && r3_straddle_reg) pending_reg[r3_walk_reg] <= first_half;
  end

  // Finished sample
  reg cmp_valid_reg;
  reg [WALK_W-1:0] cmp_walk_reg;
  reg [SAMPLE_W-1:0] cmp_value_reg;
  reg cmp_failed_reg;

  always @(posedge clk) begin
    if (!rst_n) cmp_valid_reg <= 1'b0;
    else cmp_valid_reg <= complete;
  end

  always @(posedge clk) begin
    cmp_walk_reg   <= r3_walk_reg;
    cmp_value_reg  <= joined[ERR_W+:SAMPLE_W];
    cmp_failed_reg <= (joined[ERR_W-1:0] != {ERR_W{1'b0}});
  end

  assign m_cmp_valid  = cmp_valid_reg;
  assign m_cmp_walk   = cmp_walk_reg;
  assign m_cmp_value  = cmp_value_reg;
  assign m_cmp_status = cmp_failed_reg ? `KN_ST_MEM_ERROR : `KN_ST_OK;

  // Busy, one cycle late
  wire busy_next = i1_valid_reg || i2_valid_reg || i3_valid_reg || i4_valid_reg ||
      i5_valid_reg || store_busy ||
      (|m_mem_valid) || r0_valid_reg || r1_valid_reg || r2_valid_reg || r3_valid_reg || cmp_valid_reg;
  reg busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else busy_reg <= busy_next;
  end

  assign busy = busy_reg;

endmodule

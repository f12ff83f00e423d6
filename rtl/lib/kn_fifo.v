// Synchronous first-word-fall-through FIFO
//
// Small FIFOs keep their entries in flops. Past 4,096 bits the entries go to a
// 1R1W RAM, and a two-entry head buffer in flops hides the RAM's read latency,
// so m_data always comes from a register and a push and a pop can both happen
// every cycle. s_ready is a register, and s_ready and m_valid stay low in reset.
module kn_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input                        clk,
    input                        rst_n,
    input                        s_valid,
    output                       s_ready,
    input  [          WIDTH-1:0] s_data,
    output                       m_valid,
    input                        m_ready,
    output [          WIDTH-1:0] m_data,
    output [$clog2(DEPTH+1)-1:0] count
);

  localparam COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam USE_RAM = (WIDTH * DEPTH > 4096);
  localparam [COUNT_WIDTH-1:0] FULL_COUNT = DEPTH[COUNT_WIDTH-1:0];
  localparam LAST_ENTRY = DEPTH - 1;
  localparam [POINTER_WIDTH-1:0] LAST_POINTER = LAST_ENTRY[POINTER_WIDTH-1:0];

  wire                   push = s_valid && s_ready;
  wire                   pop = m_valid && m_ready;

  // Occupancy and ready
  reg  [COUNT_WIDTH-1:0] count_reg;
  reg  [COUNT_WIDTH-1:0] count_next;
  reg                    ready_reg;

  always @* begin
    count_next = count_reg;
    if (push && !pop) count_next = count_reg + 1'b1;
    else if (pop && !push) count_next = count_reg - 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_WIDTH{1'b0}};
      ready_reg <= 1'b0;
    end else begin
      count_reg <= count_next;
      ready_reg <= (count_next != FULL_COUNT);
    end
  end

  assign s_ready = ready_reg;
  assign count   = count_reg;

  generate
    if (!USE_RAM) begin : g_flops

      reg [WIDTH-1:0] entries[0:DEPTH-1];
      reg [POINTER_WIDTH-1:0] write_pointer_reg;
      reg [POINTER_WIDTH-1:0] read_pointer_reg;
      reg valid_reg;

      always @(posedge clk) begin
        if (push) entries[write_pointer_reg] <= s_data;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          write_pointer_reg <= {POINTER_WIDTH{1'b0}};
          read_pointer_reg  <= {POINTER_WIDTH{1'b0}};
          valid_reg         <= 1'b0;
        end else begin
          if (push) begin
            if (write_pointer_reg == LAST_POINTER) write_pointer_reg <= {POINTER_WIDTH{1'b0}};
            else write_pointer_reg <= write_pointer_reg + 1'b1;
          end
          if (pop) begin
            if (read_pointer_reg == LAST_POINTER) read_pointer_reg <= {POINTER_WIDTH{1'b0}};
            else read_pointer_reg <= read_pointer_reg + 1'b1;
          end
          valid_reg <= (count_next != {COUNT_WIDTH{1'b0}});
        end
      end

      assign m_valid = valid_reg;
      assign m_data  = entries[read_pointer_reg];

    end else begin : g_ram

      // RAM part: entries not yet fetched into the head buffer
      reg  [POINTER_WIDTH-1:0] write_pointer_reg;
      reg  [POINTER_WIDTH-1:0] read_pointer_reg;
      reg  [  COUNT_WIDTH-1:0] stored_reg;
      reg                      fetch_pending_reg;
      wire [        WIDTH-1:0] ram_rdata;

      // Head buffer: two entries in flops
      reg  [        WIDTH-1:0] head_data_reg       [0:1];
      reg                      head_read_slot_reg;
      reg                      head_write_slot_reg;
      reg  [              1:0] head_count_reg;

      // A push goes straight to the head when nothing is stored and the head
      // has room after the entry in flight. It may land in the same cycle as
      // that entry, one slot behind it, so the head never runs dry while the
      // RAM still holds an entry.
      wire                     head_after_pop_full;
      wire                     bypass;
      wire                     ram_write;
      wire                     fetch;
      wire [              1:0] head_after_pop;

      assign head_after_pop = head_count_reg - {1'b0, pop};
      assign head_after_pop_full = (head_after_pop + {1'b0, fetch_pending_reg}) >= 2'd2;
      assign bypass = push && (stored_reg == {COUNT_WIDTH{1'b0}}) && !head_after_pop_full;
      assign ram_write = push && !bypass;
      assign fetch = (stored_reg != {COUNT_WIDTH{1'b0}}) && !head_after_pop_full;

      kn_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) ram (
          .clk  (clk),
          .wen  (ram_write),
          .waddr(write_pointer_reg),
          .wdata(s_data),
          .ren  (fetch),
          .raddr(read_pointer_reg),
          .rdata(ram_rdata)
      );

      // Head writes: the fetched entry takes the write slot, and a bypass takes
      // the slot after it when both land together
      wire [1:0] head_writes = {1'b0, fetch_pending_reg} + {1'b0, bypass};
      wire bypass_slot = head_write_slot_reg ^ fetch_pending_reg;

      always @(posedge clk) begin
        if (fetch_pending_reg) head_data_reg[head_write_slot_reg] <= ram_rdata;
        if (bypass) head_data_reg[bypass_slot] <= s_data;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          write_pointer_reg   <= {POINTER_WIDTH{1'b0}};
          read_pointer_reg    <= {POINTER_WIDTH{1'b0}};
          stored_reg          <= {COUNT_WIDTH{1'b0}};
          fetch_pending_reg   <= 1'b0;
          head_read_slot_reg  <= 1'b0;
          head_write_slot_reg <= 1'b0;
          head_count_reg      <= 2'd0;
        end else begin
          if (ram_write) begin
            if (write_pointer_reg == LAST_POINTER) write_pointer_reg <= {POINTER_WIDTH{1'b0}};
            else write_pointer_reg <= write_pointer_reg + 1'b1;
          end
          if (fetch) begin
            if (read_pointer_reg == LAST_POINTER) read_pointer_reg <= {POINTER_WIDTH{1'b0}};
            else read_pointer_reg <= read_pointer_reg + 1'b1;
          end
          stored_reg <= stored_reg + {{(COUNT_WIDTH - 1) {1'b0}}, ram_write} -
              {{(COUNT_WIDTH - 1) {1'b0}}, fetch};
          fetch_pending_reg <= fetch;
          head_write_slot_reg <= head_write_slot_reg ^ head_writes[0];
          if (pop) head_read_slot_reg <= !head_read_slot_reg;
          head_count_reg <= head_after_pop + head_writes;
        end
      end

      assign m_valid = (head_count_reg != 2'd0);
      assign m_data  = head_data_reg[head_read_slot_reg];

    end
  endgenerate

endmodule

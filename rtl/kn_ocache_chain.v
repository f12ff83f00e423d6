// Target chains and the walk wait list of one bank, linked through one pointer RAM
//
// A merge links its slot to the previous head of its MSHR, and the walker
// answers a closed MSHR's chain from head to tail, one target a cycle. A walk
// miss that finds no MSHR for its line and none free waits in a list linked
// through the same RAM, where the row of a waiting slot holds the next slot
// and that slot's line, so the bank can offer the head again as a lookup.
// A slot is never in a chain and in the wait list at once.
`include "kn_defs.vh"

module kn_ocache_chain #(
    parameter SLOT_W = 11,
    parameter KEY_W  = 33,
    parameter FILL_W = 2,
    parameter ERR_W  = 2
) (
    input  wire              clk,
    input  wire              rst_n,
    // merge links
    input  wire              link_valid,
    input  wire [SLOT_W-1:0] link_slot,
    input  wire [SLOT_W-1:0] link_next,
    // closed chains
    input  wire              s_chain_valid,
    output wire              s_chain_ready,
    input  wire [SLOT_W-1:0] s_chain_head,
    input  wire [SLOT_W-1:0] s_chain_tail,
    input  wire [FILL_W-1:0] s_chain_fill_index,
    input  wire [ ERR_W-1:0] s_chain_err,
    // fill targets
    output wire              m_target_valid,
    input  wire              m_target_ready,
    output wire [SLOT_W-1:0] m_target_slot,
    output wire [FILL_W-1:0] m_target_fill_index,
    output wire [ ERR_W-1:0] m_target_err,
    output wire              m_target_last,
    // wait list
    input  wire              wait_push,
    input  wire [SLOT_W-1:0] wait_push_slot,
    input  wire [ KEY_W-1:0] wait_push_key,
    input  wire              wait_pop,
    output wire              wait_valid,
    output wire [SLOT_W-1:0] wait_slot,
    output wire [ KEY_W-1:0] wait_key,
    output wire              wait_any
);

  localparam SLOTS = 1 << SLOT_W;
  localparam ROW_W = SLOT_W + KEY_W;
  localparam COUNT_W = SLOT_W + 1;

  // Rows are stored 64 bits wide at full size so that the array maps to
  // sixteen 128x64 tiles rather than many narrow ones, which cuts the write
  // fanout and the macro area.
  localparam RAM_W = (SLOTS * ROW_W > 4096) ? 64 : ROW_W;

  wire [RAM_W-1:0] row;
  wire [SLOT_W-1:0] row_slot = row[SLOT_W-1:0];
  wire [KEY_W-1:0] row_key = row[SLOT_W+:KEY_W];

  // Target walker. The row of the target on offer is read while it waits, so
  // the RAM's output is the following target.
  reg walk_valid_reg;
  reg [SLOT_W-1:0] walk_slot_reg;
  reg [SLOT_W-1:0] walk_tail_reg;
  reg [FILL_W-1:0] walk_fill_index_reg;
  reg [ERR_W-1:0] walk_err_reg;
  wire target_in_ready;

  wire walk_advance = !walk_valid_reg || target_in_ready;
  wire walk_last = walk_slot_reg == walk_tail_reg;
  wire walk_follow = walk_advance && walk_valid_reg && !walk_last;
  assign s_chain_ready = walk_advance && !walk_follow;
  wire chain_pop = s_chain_ready && s_chain_valid;
  wire walk_load = walk_follow || chain_pop;
  wire [SLOT_W-1:0] walk_slot_next = walk_follow ? row_slot : s_chain_head;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_valid_reg <= 1'b0;
    end else if (walk_advance) begin
      walk_valid_reg <= walk_load;
    end
    if (walk_load) walk_slot_reg <= walk_slot_next;
    if (chain_pop) begin
      walk_tail_reg       <= s_chain_tail;
      walk_fill_index_reg <= s_chain_fill_index;
      walk_err_reg        <= s_chain_err;
    end
  end

  // Targets leave through a skid buffer, so that the lane switch's grant
  // never reaches the walker and the pointer RAM in the same cycle
  kn_skid #(
      .WIDTH(SLOT_W + FILL_W + ERR_W + 1)
  ) target_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(walk_valid_reg),
      .s_ready(target_in_ready),
      .s_data ({walk_slot_reg, walk_fill_index_reg, walk_err_reg, walk_last}),
      .m_valid(m_target_valid),
      .m_ready(m_target_ready),
      .m_data ({m_target_slot, m_target_fill_index, m_target_err, m_target_last})
  );

  // Wait list: head and tail in registers, and the head's row (the second
  // slot and its line) in registers once read, so that a pop needs no read
  reg [COUNT_W-1:0] wait_count_reg;
  reg [SLOT_W-1:0] wait_head_reg;
  reg [KEY_W-1:0] wait_head_key_reg;
  reg [SLOT_W-1:0] wait_tail_reg;
  reg second_valid_reg;
  reg second_read_reg;
  reg [SLOT_W-1:0] second_slot_reg;
  reg [KEY_W-1:0] second_key_reg;

  wire wait_empty = wait_count_reg == {COUNT_W{1'b0}};
  wire wait_one = wait_count_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1};
  wire wait_two = wait_count_reg == {{(COUNT_W - 2) {1'b0}}, 2'b10};
  wire wait_many = !wait_empty && !wait_one;

  assign wait_valid = wait_one || (wait_many && second_valid_reg);
  assign wait_slot  = wait_head_reg;
  assign wait_key   = wait_head_key_reg;
  assign wait_any   = !wait_empty;

  wire pop = wait_pop && wait_valid;
  wire head_from_push = wait_push && (wait_empty || (wait_one && pop));
  wire head_from_second = pop && wait_many;
  wire push_links = wait_push && !wait_empty && !(wait_one && pop);

  // The pushed slot becomes the head's second when it lands right behind the head
  wire second_from_push = wait_push && ((wait_one && !pop) || (wait_two && pop));

  // The walker keeps the RAM's output while it holds a target with a
  // follower, so the head's row is read only while the walker does not need
  // the port or the output.
  wire second_read = wait_many && !second_valid_reg && !second_read_reg && !walk_load &&
      (!walk_valid_reg || walk_last);

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_count_reg   <= {COUNT_W{1'b0}};
      second_valid_reg <= 1'b0;
      second_read_reg  <= 1'b0;
    end else begin
      wait_count_reg  <= wait_count_reg + {{(COUNT_W - 1) {1'b0}}, wait_push} -
          {{(COUNT_W - 1) {1'b0}}, pop};
      second_read_reg <= second_read;
      if (second_from_push || second_read_reg) second_valid_reg <= 1'b1;
      else if (pop) second_valid_reg <= 1'b0;
    end
    if (head_from_push) begin
      wait_head_reg     <= wait_push_slot;
      wait_head_key_reg <= wait_push_key;
    end else if (head_from_second) begin
      wait_head_reg     <= second_slot_reg;
      wait_head_key_reg <= second_key_reg;
    end
    if (wait_push) wait_tail_reg <= wait_push_slot;
    if (second_from_push) begin
      second_slot_reg <= wait_push_slot;
      second_key_reg  <= wait_push_key;
    end else if (second_read_reg) begin
      second_slot_reg <= row_slot;
      second_key_reg  <= row_key;
    end
  end

  // Row writes. A merge's link is written a cycle late to keep the MSHR
  // search off the RAM's input, and the walker reads it no earlier than two
  // cycles after the merge, once the fill behind it has closed the MSHR. A
  // merge and a push never meet, as both come from the data stage.
  reg row_wen_reg;
  reg [SLOT_W-1:0] row_waddr_reg;
  reg [ROW_W-1:0] row_wdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      row_wen_reg <= 1'b0;
    end else begin
      row_wen_reg <= link_valid || push_links;
    end
    row_waddr_reg <= link_valid ? link_slot : wait_tail_reg;
    row_wdata_reg <= link_valid ? {{KEY_W{1'b0}}, link_next} : {wait_push_key, wait_push_slot};
  end

  kn_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(SLOTS)
  ) rows (
      .clk  (clk),
      .wen  (row_wen_reg),
      .waddr(row_waddr_reg),
      .wdata({{(RAM_W - ROW_W) {1'b0}}, row_wdata_reg}),
      .ren  (walk_load || second_read),
      .raddr(walk_load ? walk_slot_next : wait_head_reg),
      .rdata(row)
  );

  wire unused_row = &{1'b0, row};

endmodule

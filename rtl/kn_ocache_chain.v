// Target chains of one bucket-cache bank, linked through the pointer RAM
//
// A merge links its slot to the previous head of its MSHR, and the walker
// answers a closed MSHR's chain from head to tail, one target a cycle, with
// the data of the fill-buffer entry that the chain names.
`include "kn_defs.vh"

module kn_ocache_chain #(
    parameter SLOT_W = 11,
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
    output wire              m_target_last
);

  localparam SLOTS = 1 << SLOT_W;

  // The pointers are stored 64 bits wide at full size so that the array maps
  // to sixteen 128x64 tiles rather than 64 narrow ones, which cuts the write
  // fanout and the macro area.
  localparam RAM_W = (SLOTS * SLOT_W > 4096) ? 64 : SLOT_W;

  wire [RAM_W-1:0] row;
  wire [SLOT_W-1:0] row_slot = row[SLOT_W-1:0];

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

  // The pointer of a merge is written a cycle late to keep the MSHR search
  // off the RAM's input. The walker reads it no earlier than two cycles
  // after the merge, when the fill behind it has closed the MSHR.
  reg link_wen_reg;
  reg [SLOT_W-1:0] link_waddr_reg;
  reg [SLOT_W-1:0] link_wdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      link_wen_reg <= 1'b0;
    end else begin
      link_wen_reg <= link_valid;
    end
    link_waddr_reg <= link_slot;
    link_wdata_reg <= link_next;
  end

  kn_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(SLOTS)
  ) pointers (
      .clk  (clk),
      .wen  (link_wen_reg),
      .waddr(link_waddr_reg),
      .wdata({{(RAM_W - SLOT_W) {1'b0}}, link_wdata_reg}),
      .ren  (walk_load),
      .raddr(walk_slot_next),
      .rdata(row)
  );

  wire unused_row = &{1'b0, row};

endmodule

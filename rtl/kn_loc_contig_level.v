// One level of the contig search: decides one bit of the contig index
//
// Level b reads the start of candidate {index[LEVELS-1 -: b], 1, 0...} from
// its own RAM of 2^b entries and keeps the bit when that start is at or below
// the key and the candidate is below the contig count. A lookup spends one
// cycle on the read and one on the compare, and the start of the best
// candidate so far rides along for the offset. A level in macros registers
// the start before the compare, which adds a cycle.
`include "kn_defs.vh"

module kn_loc_contig_level #(
    parameter LEVEL   = 0,
    parameter LEVELS  = 14,
    parameter COUNT_W = 15,
    parameter TAG_W   = 1
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [  COUNT_W-1:0] count,
    // table write, index LEVELS bits wide
    input  wire                 wr_valid,
    input  wire [   LEVELS-1:0] wr_index,
    input  wire [`KN_ROW_W-1:0] wr_start,
    // lookup in
    input  wire                 s_valid,
    input  wire [    TAG_W-1:0] s_tag,
    input  wire [`KN_ROW_W-1:0] s_key,
    input  wire [`KN_ROW_W-1:0] s_best,
    input  wire [   LEVELS-1:0] s_index,
    // lookup out, two cycles later
    output wire                 m_valid,
    output wire [    TAG_W-1:0] m_tag,
    output wire [`KN_ROW_W-1:0] m_key,
    output wire [`KN_ROW_W-1:0] m_best,
    output wire [   LEVELS-1:0] m_index
);

  localparam ENTRIES = 1 << LEVEL;
  localparam HALF = `KN_ROW_W / 2;
  localparam HOLD = (ENTRIES * `KN_ROW_W > 4096);
  localparam [LEVELS-1:0] ONE = 1;
  localparam [LEVELS-1:0] BIT = ONE << (LEVELS - 1 - LEVEL);
  localparam [LEVELS-1:0] LOW_MASK = BIT | (BIT - ONE);

  // Entry of this level: the index bits above this level's bit
  wire write_here = wr_valid && ((wr_index & LOW_MASK) == BIT);
  wire [LEVELS-1:0] candidate = s_index | BIT;
  wire [COUNT_W-1:0] candidate_wide = {{(COUNT_W - LEVELS) {1'b0}}, candidate};
  wire [`KN_ROW_W-1:0] start;

  // The first level holds one start, a plain register that is only written
  // while the engine is idle
  generate
    if (LEVEL == 0) begin : g_single
      reg [`KN_ROW_W-1:0] start_reg;

      always @(posedge clk) begin
        if (write_here) start_reg <= wr_start;
      end

      assign start = start_reg;
    end else begin : g_many
      kn_ram_1r1w #(
          .WIDTH(`KN_ROW_W),
          .DEPTH(ENTRIES)
      ) starts (
          .clk  (clk),
          .wen  (write_here),
          .waddr(wr_index[LEVELS-1-:LEVEL]),
          .wdata(wr_start),
          .ren  (s_valid),
          .raddr(s_index[LEVELS-1-:LEVEL]),
          .rdata(start)
      );
    end
  endgenerate

  // Read stage
  reg                 read_valid_reg;
  reg [    TAG_W-1:0] read_tag_reg;
  reg                 read_in_range_reg;
  reg [`KN_ROW_W-1:0] read_key_reg;
  reg [`KN_ROW_W-1:0] read_best_reg;
  reg [   LEVELS-1:0] read_index_reg;

  always @(posedge clk) begin
    if (!rst_n) read_valid_reg <= 1'b0;
    else read_valid_reg <= s_valid;
  end

  always @(posedge clk) begin
    read_tag_reg      <= s_tag;
    read_in_range_reg <= (candidate_wide < count);
    read_key_reg      <= s_key;
    read_best_reg     <= s_best;
    read_index_reg    <= s_index;
  end

  // Start held in a register when it comes from macros, whose output mux is slow
  wire                 held_valid;
  wire [    TAG_W-1:0] held_tag;
  wire                 held_in_range;
  wire [`KN_ROW_W-1:0] held_key;
  wire [`KN_ROW_W-1:0] held_best;
  wire [   LEVELS-1:0] held_index;
  wire [`KN_ROW_W-1:0] held_start;

  generate
    if (HOLD) begin : g_hold
      reg                 hold_valid_reg;
      reg [    TAG_W-1:0] hold_tag_reg;
      reg                 hold_in_range_reg;
      reg [`KN_ROW_W-1:0] hold_key_reg;
      reg [`KN_ROW_W-1:0] hold_best_reg;
      reg [   LEVELS-1:0] hold_index_reg;
      reg [`KN_ROW_W-1:0] hold_start_reg;

      always @(posedge clk) begin
        if (!rst_n) hold_valid_reg <= 1'b0;
        else hold_valid_reg <= read_valid_reg;
      end

      always @(posedge clk) begin
        hold_tag_reg      <= read_tag_reg;
        hold_in_range_reg <= read_in_range_reg;
        hold_key_reg      <= read_key_reg;
        hold_best_reg     <= read_best_reg;
        hold_index_reg    <= read_index_reg;
        hold_start_reg    <= start;
      end

      assign held_valid    = hold_valid_reg;
      assign held_tag      = hold_tag_reg;
      assign held_in_range = hold_in_range_reg;
      assign held_key      = hold_key_reg;
      assign held_best     = hold_best_reg;
      assign held_index    = hold_index_reg;
      assign held_start    = hold_start_reg;
    end else begin : g_direct
      assign held_valid    = read_valid_reg;
      assign held_tag      = read_tag_reg;
      assign held_in_range = read_in_range_reg;
      assign held_key      = read_key_reg;
      assign held_best     = read_best_reg;
      assign held_index    = read_index_reg;
      assign held_start    = start;
    end
  endgenerate

  // Compare stage, in halves so that no carry chain is longer than 20 bits
  wire                 high_below = (held_start[`KN_ROW_W-1:HALF] < held_key[`KN_ROW_W-1:HALF]);
  wire                 high_equal = (held_start[`KN_ROW_W-1:HALF] == held_key[`KN_ROW_W-1:HALF]);
  wire                 low_at_or_below = (held_start[HALF-1:0] <= held_key[HALF-1:0]);
  wire                 take = held_in_range && (high_below || (high_equal && low_at_or_below));

  reg                  compare_valid_reg;
  reg  [    TAG_W-1:0] compare_tag_reg;
  reg  [`KN_ROW_W-1:0] compare_key_reg;
  reg  [`KN_ROW_W-1:0] compare_best_reg;
  reg  [   LEVELS-1:0] compare_index_reg;

  always @(posedge clk) begin
    if (!rst_n) compare_valid_reg <= 1'b0;
    else compare_valid_reg <= held_valid;
  end

  always @(posedge clk) begin
    compare_tag_reg   <= held_tag;
    compare_key_reg   <= held_key;
    compare_best_reg  <= take ? held_start : held_best;
    compare_index_reg <= take ? (held_index | BIT) : held_index;
  end

  assign m_valid = compare_valid_reg;
  assign m_tag   = compare_tag_reg;
  assign m_key   = compare_key_reg;
  assign m_best  = compare_best_reg;
  assign m_index = compare_index_reg;

endmodule

// Read store of the contexts: every read's words and N masks
//
// Even and odd words sit in two banks, so an event gets the word of its
// position and the word after it together, a 64-base window. Start beats
// write the store. For an event we form the address of each word pair while
// the context's state is read, pick the pair at stage 1, read at stage 2 and
// hand the window out at stage 3.
`include "kn_defs.vh"

module kn_ctx_read #(
    parameter CONTEXTS = 512,
    parameter CTX_W    = $clog2(CONTEXTS)
) (
    input  wire                        clk,
    // start beats
    input  wire                        write,
    input  wire [           CTX_W-1:0] write_ctx,
    input  wire [  `KN_WORD_IDX_W-1:0] write_word,
    input  wire [      `KN_WORD_W-1:0] write_bases,
    input  wire [  `KN_WORD_BASES-1:0] write_nmask,
    // events
    input  wire                        pick_valid,
    input  wire [           CTX_W-1:0] pick_ctx,
    input  wire                        s1_valid,
    input  wire [  `KN_WORD_IDX_W-1:0] s1_word_index,
    input  wire                        s2_valid,
    output wire [    2*`KN_WORD_W-1:0] s3_window_bases,
    output wire [2*`KN_WORD_BASES-1:0] s3_window_nmask
);

  localparam READ_BANK_WORDS = `KN_READ_WORDS / 2;
  localparam READ_DEPTH = CONTEXTS * READ_BANK_WORDS;
  localparam READ_PAIRS = 1 << (`KN_WORD_IDX_W - 1);
  localparam READ_ADDR_W = $clog2(READ_DEPTH);
  localparam READ_ENTRY_W = `KN_WORD_BASES + `KN_WORD_W;
  localparam [`KN_WORD_IDX_W-1:0] LAST_WORD = `KN_READ_WORDS - 1;

  function [READ_ADDR_W-1:0] read_address;
    input [CTX_W-1:0] ctx;
    input [`KN_WORD_IDX_W-2:0] pair;
    reg [READ_ADDR_W-1:0] wide;
    begin
      wide = {{(READ_ADDR_W - CTX_W) {1'b0}}, ctx};
      read_address = (wide << 2) + wide + {{(READ_ADDR_W - `KN_WORD_IDX_W + 1) {1'b0}}, pair};
    end
  endfunction

  wire [READ_ENTRY_W-1:0] even_word;
  wire [READ_ENTRY_W-1:0] odd_word;
  wire [READ_ADDR_W-1:0] write_address = read_address(write_ctx, write_word[`KN_WORD_IDX_W-1:1]);
  reg [READ_ADDR_W-1:0] s1_address_reg[0:READ_PAIRS-1];
  reg [READ_ADDR_W-1:0] s2_even_address_reg;
  reg [READ_ADDR_W-1:0] s2_odd_address_reg;
  reg s2_odd_reg;
  reg s3_odd_reg;
  integer word_pair;

  kn_ram_1r1w #(
      .WIDTH(READ_ENTRY_W),
      .DEPTH(READ_DEPTH)
  ) even_read_store (
      .clk  (clk),
      .wen  (write && !write_word[0]),
      .waddr(write_address),
      .wdata({write_nmask, write_bases}),
      .ren  (s2_valid),
      .raddr(s2_even_address_reg),
      .rdata(even_word)
  );

  kn_ram_1r1w #(
      .WIDTH(READ_ENTRY_W),
      .DEPTH(READ_DEPTH)
  ) odd_read_store (
      .clk  (clk),
      .wen  (write && write_word[0]),
      .waddr(write_address),
      .wdata({write_nmask, write_bases}),
      .ren  (s2_valid),
      .raddr(s2_odd_address_reg),
      .rdata(odd_word)
  );

  // The address of each word pair of the context, ready before the state
  // tells which pair the event needs
  always @(posedge clk) begin
    if (pick_valid) begin
      for (word_pair = 0; word_pair < READ_PAIRS; word_pair = word_pair + 1) begin
        s1_address_reg[word_pair] <= read_address(pick_ctx, word_pair[`KN_WORD_IDX_W-2:0]);
      end
    end
  end

  // Stage 1: the word of the position and the next one. The addresses are
  // registered because they fan out to every read tile.
  wire [`KN_WORD_IDX_W-1:0] s1_word_clamped = (s1_word_index > LAST_WORD) ?
      {`KN_WORD_IDX_W{1'b0}} : s1_word_index;
  wire [`KN_WORD_IDX_W-1:0] s1_next_word = (s1_word_clamped == LAST_WORD) ?
      s1_word_clamped : s1_word_clamped + 1'b1;

  always @(posedge clk) begin
    if (s1_valid) begin
      s2_odd_reg <= s1_word_clamped[0];
      s2_even_address_reg <= s1_address_reg[s1_next_word[`KN_WORD_IDX_W-1:1]];
      s2_odd_address_reg <= s1_address_reg[s1_word_clamped[`KN_WORD_IDX_W-1:1]];
    end
  end

  always @(posedge clk) begin
    if (s2_valid) s3_odd_reg <= s2_odd_reg;
  end

  // Stage 3: the window, the word of the position first
  wire [READ_ENTRY_W-1:0] low_word = s3_odd_reg ? odd_word : even_word;
  wire [READ_ENTRY_W-1:0] high_word = s3_odd_reg ? even_word : odd_word;

  assign s3_window_bases = {high_word[`KN_WORD_W-1:0], low_word[`KN_WORD_W-1:0]};
  assign s3_window_nmask = {
    high_word[READ_ENTRY_W-1:`KN_WORD_W], low_word[READ_ENTRY_W-1:`KN_WORD_W]
  };

  // Only the pair of the next word is needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = &{1'b0, s1_next_word[0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

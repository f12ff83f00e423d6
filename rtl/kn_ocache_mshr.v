// MSHRs of one bucket-cache bank: line search, allocation, merge and close
//
// The line of the operation in the compare stage is compared with every
// MSHR and the match is registered, so the data stage only decides. A miss
// merges into the MSHR of its line, else allocates a free one if the reserve
// allows, else it is read directly. A search miss leaves the last RESERVE
// free MSHRs to walk misses.
module kn_ocache_mshr #(
    parameter BANK_MSHRS = 32,
    parameter KEY_W      = 33,
    parameter SLOT_W     = 11,
    parameter RESERVE    = 8,
    parameter MSHR_W     = 5,
    parameter FREE_W     = 6
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // line of a returning MSHR read
    input  wire [          MSHR_W-1:0] fill_mshr,
    output wire [           KEY_W-1:0] fill_key,
    // compare stage, and the fill of the same slot
    input  wire [           KEY_W-1:0] p1_key,
    input  wire                        p1_close,
    input  wire [          MSHR_W-1:0] p1_close_index,
    // data stage
    input  wire                        p2_miss,
    input  wire                        p2_walk,
    input  wire [           KEY_W-1:0] p2_key,
    input  wire [          SLOT_W-1:0] p2_slot,
    input  wire                        p2_close,
    input  wire [          MSHR_W-1:0] p2_close_index,
    output wire                        p2_merge,
    output wire                        p2_allocate,
    output wire                        p2_direct,
    output reg  [          MSHR_W-1:0] free_index,
    output reg  [          SLOT_W-1:0] match_head,
    output wire [          SLOT_W-1:0] close_head,
    output wire [          SLOT_W-1:0] close_tail,
    // state, for the checker
    output wire [          FREE_W-1:0] free_count,
    output wire [      BANK_MSHRS-1:0] valid,
    output wire [BANK_MSHRS*KEY_W-1:0] keys,
    output wire [      BANK_MSHRS-1:0] match
);

  localparam integer FREE_ALL = BANK_MSHRS;
  localparam integer FREE_KEEP = (RESERVE < BANK_MSHRS) ? RESERVE : BANK_MSHRS;

  integer i;
  genvar m;

  reg [BANK_MSHRS-1:0] valid_reg;
  reg [KEY_W-1:0] key_reg[0:BANK_MSHRS-1];
  reg [SLOT_W-1:0] head_reg[0:BANK_MSHRS-1];
  reg [SLOT_W-1:0] tail_reg[0:BANK_MSHRS-1];
  reg [BANK_MSHRS-1:0] match_reg;
  reg [FREE_W-1:0] free_count_reg;
  reg search_room_reg;

  assign fill_key   = key_reg[fill_mshr];
  assign close_head = head_reg[p2_close_index];
  assign close_tail = tail_reg[p2_close_index];
  assign free_count = free_count_reg;
  assign valid      = valid_reg;
  assign match      = match_reg;

  generate
    for (m = 0; m < BANK_MSHRS; m = m + 1) begin : g_key
      assign keys[m*KEY_W+:KEY_W] = key_reg[m];
    end
  endgenerate

  // Decision
  always @* begin
    match_head = {SLOT_W{1'b0}};
    free_index = {MSHR_W{1'b0}};
    for (i = 0; i < BANK_MSHRS; i = i + 1) begin
      if (match_reg[i]) match_head = match_head | head_reg[i];
    end
    for (i = BANK_MSHRS - 1; i >= 0; i = i - 1) begin
      if (!valid_reg[i]) free_index = i[MSHR_W-1:0];
    end
  end

  wire any_match = |match_reg;
  wire any_free = !(&valid_reg);
  wire may_allocate = any_free && (p2_walk || search_room_reg);
  assign p2_merge    = p2_miss && any_match;
  assign p2_allocate = p2_miss && !any_match && may_allocate;
  assign p2_direct   = p2_miss && !any_match && !may_allocate;

  // Entries
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {BANK_MSHRS{1'b0}};
    end else begin
      if (p2_allocate) valid_reg[free_index] <= 1'b1;
      if (p2_close) valid_reg[p2_close_index] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (p2_allocate) begin
      key_reg[free_index]  <= p2_key;
      head_reg[free_index] <= p2_slot;
      tail_reg[free_index] <= p2_slot;
    end
    for (i = 0; i < BANK_MSHRS; i = i + 1) begin
      if (p2_merge && match_reg[i]) head_reg[i] <= p2_slot;
    end
  end

  // Free MSHRs, counted so that the reserve test is one registered compare
  wire [FREE_W-1:0] free_count_next = (p2_close && !p2_allocate) ? free_count_reg + 1'b1 :
      (p2_allocate && !p2_close) ? free_count_reg - 1'b1 : free_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_count_reg  <= FREE_ALL[FREE_W-1:0];
      search_room_reg <= FREE_ALL > FREE_KEEP;
    end else begin
      free_count_reg  <= free_count_next;
      search_room_reg <= {1'b0, free_count_next} > FREE_KEEP[FREE_W:0];
    end
  end

  // The compare for the lookup in the compare stage. The slot ahead of it
  // updates the MSHRs in this cycle, so its allocation of the same line and
  // its closing of an MSHR are folded in, and the registered match equals a
  // search of the MSHRs as they stand one cycle later. The fill of the
  // lookup's own slot closes its MSHR ahead of the lookup, so that MSHR never
  // matches either.
  wire same_line_ahead = p2_allocate && (p2_key == p1_key);
  reg [BANK_MSHRS-1:0] p1_match;

  always @* begin
    for (i = 0; i < BANK_MSHRS; i = i + 1) begin
      p1_match[i] = (valid_reg[i] && (key_reg[i] == p1_key) &&
                     !(p2_close && (p2_close_index == i[MSHR_W-1:0])) &&
                     !(p1_close && (p1_close_index == i[MSHR_W-1:0]))) ||
          (same_line_ahead && (free_index == i[MSHR_W-1:0]));
    end
  end

  always @(posedge clk) begin
    match_reg <= p1_match;
  end

endmodule

// Counter increments: every unit's event pulses added into one increment per counter
//
// The pulses pass two registers, one meant to sit near the unit and one near
// the adders, so a pulse from the far side of the die has a cycle of wire to
// itself. They are then added in groups of four, and the group sums added into
// one increment per counter, four cycles after the event. A counter clear
// empties the tree behind the first register for two cycles, which drops the
// events of its own cycle and every earlier one still in flight, as the
// counters themselves are cleared.
`include "kn_defs.vh"

module kn_count_sum #(
    parameter CLUSTERS = 4,
    parameter SOURCES  = CLUSTERS + 1
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  counter_clear,
    // events, one bit per unit or lane
    input  wire                                  event_desc,
    input  wire [                   SOURCES-1:0] event_summary,
    input  wire [                2*CLUSTERS-1:0] event_step,
    input  wire [                2*CLUSTERS-1:0] event_lookup,
    input  wire [                2*CLUSTERS-1:0] event_hit,
    input  wire [                 `KN_PORTS-1:0] event_dram,
    input  wire [                  CLUSTERS-1:0] event_direct,
    input  wire                                  event_position,
    // one increment per counter
    output wire [`KN_COUNTERS*`KN_CNT_INC_W-1:0] count_inc,
    output wire                                  busy
);

  localparam COUNTERS = `KN_COUNTERS;
  localparam INC_W = `KN_CNT_INC_W;
  localparam GROUP = 4;
  localparam GROUP_SUM_W = 3;
  localparam EVENTS = 1 + SOURCES + 6 * CLUSTERS + `KN_PORTS + CLUSTERS + 1;

  // Events of one counter
  function integer counter_width;
    input integer counter;
    begin
      case (counter)
        `KN_CNT_DESC: counter_width = 1;
        `KN_CNT_READS: counter_width = SOURCES;
        `KN_CNT_STEPS: counter_width = 2 * CLUSTERS;
        `KN_CNT_LOOKUPS: counter_width = 2 * CLUSTERS;
        `KN_CNT_HITS: counter_width = 2 * CLUSTERS;
        `KN_CNT_DRAM: counter_width = `KN_PORTS;
        `KN_CNT_DIRECT: counter_width = CLUSTERS;
        default: counter_width = 1;
      endcase
    end
  endfunction

  function integer counter_first;
    input integer counter;
    integer below;
    begin
      counter_first = 0;
      for (below = 0; below < counter; below = below + 1)
      counter_first = counter_first + counter_width(below);
    end
  endfunction

  // Counter order, lowest first
  wire [EVENTS-1:0] events = {
    event_position,
    event_direct,
    event_dram,
    event_hit,
    event_lookup,
    event_step,
    event_summary,
    event_desc
  };

  wire [COUNTERS-1:0] counter_busy;

  // The first register is not cleared, so the clear has no long wires. The
  // stage behind it is cleared once more a cycle later instead.
  reg clear_again_reg;

  always @(posedge clk) begin
    if (!rst_n) clear_again_reg <= 1'b0;
    else clear_again_reg <= counter_clear;
  end

  genvar c;
  genvar g;
  generate
    for (c = 0; c < COUNTERS; c = c + 1) begin : g_counter
      localparam FIRST = counter_first(c);
      localparam WIDTH = counter_width(c);
      localparam GROUPS = (WIDTH + GROUP - 1) / GROUP;
      localparam PADDED = GROUPS * GROUP;

      reg  [             WIDTH-1:0] launch_reg;
      reg  [             WIDTH-1:0] event_reg;
      reg  [GROUPS*GROUP_SUM_W-1:0] group_sum_reg;
      reg  [             INC_W-1:0] inc_reg;
      wire [            PADDED-1:0] padded;
      reg  [             INC_W-1:0] total;

      // Event registers
      always @(posedge clk) begin
        if (!rst_n) launch_reg <= {WIDTH{1'b0}};
        else launch_reg <= events[FIRST+:WIDTH];
      end

      always @(posedge clk) begin
        if (!rst_n || counter_clear || clear_again_reg) event_reg <= {WIDTH{1'b0}};
        else event_reg <= launch_reg;
      end

      assign padded[WIDTH-1:0] = event_reg;
      if (PADDED > WIDTH) begin : g_pad
        assign padded[PADDED-1:WIDTH] = {(PADDED - WIDTH) {1'b0}};
      end

      // Group sums
      for (g = 0; g < GROUPS; g = g + 1) begin : g_group
        wire [GROUP_SUM_W-1:0] sum = {2'b00, padded[GROUP*g]} + {2'b00, padded[GROUP*g+1]} +
            {2'b00, padded[GROUP*g+2]} + {2'b00, padded[GROUP*g+3]};

        always @(posedge clk) begin
          if (!rst_n || counter_clear)
            group_sum_reg[g*GROUP_SUM_W+:GROUP_SUM_W] <= {GROUP_SUM_W{1'b0}};
          else group_sum_reg[g*GROUP_SUM_W+:GROUP_SUM_W] <= sum;
        end
      end

      // Counter increment
      integer group;
      always @(*) begin
        total = {INC_W{1'b0}};
        for (group = 0; group < GROUPS; group = group + 1) begin
          total = total + {{(INC_W - GROUP_SUM_W) {1'b0}},
                           group_sum_reg[group*GROUP_SUM_W+:GROUP_SUM_W]};
        end
      end

      always @(posedge clk) begin
        if (!rst_n || counter_clear) inc_reg <= {INC_W{1'b0}};
        else inc_reg <= total;
      end

      assign count_inc[c*INC_W+:INC_W] = inc_reg;
      assign counter_busy[c] = (|launch_reg) | (|event_reg) | (|group_sum_reg) | (|inc_reg);
    end
  endgenerate

  // Busy, one cycle late
  wire busy_next = |counter_busy;
  reg  busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else busy_reg <= busy_next;
  end

  assign busy = busy_reg;

endmodule

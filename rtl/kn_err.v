// Error capture, per-ring fault state and abort sequencing
//
// Each ring keeps the first nonzero code reported for it and a FAULT bit for
// RING_FAULT; every report, first or later, raises its error interrupt. A
// fault or an abort stops the ring's descriptor fetch and has the decoder and
// the result writer drop its work; an abort reports done once the ring has no
// open epoch and no fetch in flight. All is held until the host clears it.
`include "kn_defs.vh"

module kn_err #(
    parameter SOURCES = 3
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [             `KN_RINGS-1:0] ring_enable,
    input  wire [             `KN_RINGS-1:0] ring_abort_req,
    input  wire [             `KN_RINGS-1:0] ring_clear,
    input  wire [             `KN_RINGS-1:0] ring_open,
    input  wire [             `KN_RINGS-1:0] ring_fetching,
    // error events: the DMA, the read decoder, the result writer
    input  wire [               SOURCES-1:0] s_err_valid,
    input  wire [    SOURCES*`KN_RING_W-1:0] s_err_ring,
    input  wire [  SOURCES*`KN_STATUS_W-1:0] s_err_code,
    // ring state
    output wire [             `KN_RINGS-1:0] ring_stop,
    output wire [             `KN_RINGS-1:0] ring_drop,
    output wire [             `KN_RINGS-1:0] ring_abort_active,
    output wire [             `KN_RINGS-1:0] ring_abort_done,
    output wire [             `KN_RINGS-1:0] ring_fault,
    output wire [`KN_RINGS*`KN_STATUS_W-1:0] ring_error,
    output wire [             `KN_RINGS-1:0] irq_err_event
);

  localparam RINGS = `KN_RINGS;

  // Input stage
  reg [             SOURCES-1:0] event_valid_reg;
  reg [  SOURCES*`KN_RING_W-1:0] event_ring_reg;
  reg [SOURCES*`KN_STATUS_W-1:0] event_code_reg;
  reg [               RINGS-1:0] abort_req_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_valid_reg <= {SOURCES{1'b0}};
      abort_req_reg   <= {RINGS{1'b0}};
    end else begin
      event_valid_reg <= s_err_valid;
      abort_req_reg   <= ring_abort_req;
    end
  end

  always @(posedge clk) begin
    event_ring_reg <= s_err_ring;
    event_code_reg <= s_err_code;
  end

  // Per-ring state
  reg     [`KN_STATUS_W-1:0] error_reg   [0:RINGS-1];
  reg     [       RINGS-1:0] fault_reg;
  reg     [       RINGS-1:0] active_reg;
  reg     [       RINGS-1:0] settled_reg;
  reg     [       RINGS-1:0] done_reg;
  reg     [       RINGS-1:0] irq_reg;

  // Lowest-numbered source wins when two report one ring in a cycle
  reg     [`KN_STATUS_W-1:0] event_code  [0:RINGS-1];
  reg     [       RINGS-1:0] event_hit;
  reg     [       RINGS-1:0] event_fault;

  integer                    ring;
  integer                    source;
  always @* begin
    for (ring = 0; ring < RINGS; ring = ring + 1) begin
      event_hit[ring]   = 1'b0;
      event_fault[ring] = 1'b0;
      event_code[ring]  = `KN_ST_OK;
      for (source = SOURCES - 1; source >= 0; source = source - 1) begin
        if (event_valid_reg[source] &&
            (event_ring_reg[source*`KN_RING_W+:`KN_RING_W] == ring[`KN_RING_W-1:0]) &&
            (event_code_reg[source*`KN_STATUS_W+:`KN_STATUS_W] != `KN_ST_OK)) begin
          event_hit[ring]  = 1'b1;
          event_code[ring] = event_code_reg[source*`KN_STATUS_W+:`KN_STATUS_W];
        end
        if (event_valid_reg[source] &&
            (event_ring_reg[source*`KN_RING_W+:`KN_RING_W] == ring[`KN_RING_W-1:0]) &&
            (event_code_reg[source*`KN_STATUS_W+:`KN_STATUS_W] == `KN_ST_RING_FAULT)) begin
          event_fault[ring] = 1'b1;
        end
      end
    end
  end

  // Abort done waits one cycle after the stop so that a fetch the DMA started
  // in the cycle of the request shows up in ring_fetching or ring_open.
  wire [RINGS-1:0] quiet = ~ring_open & ~ring_fetching;
  wire [RINGS-1:0] abort_finish = active_reg & settled_reg & quiet;
  wire [RINGS-1:0] error_event = event_hit & ~ring_clear;
  wire [RINGS-1:0] new_fault = event_fault & ~fault_reg & ~ring_clear;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (ring = 0; ring < RINGS; ring = ring + 1) error_reg[ring] <= `KN_ST_OK;
      fault_reg   <= {RINGS{1'b0}};
      active_reg  <= {RINGS{1'b0}};
      settled_reg <= {RINGS{1'b0}};
      done_reg    <= {RINGS{1'b0}};
      irq_reg     <= {RINGS{1'b0}};
    end else begin
      for (ring = 0; ring < RINGS; ring = ring + 1) begin
        irq_reg[ring] <= 1'b0;
        if (ring_clear[ring]) begin
          error_reg[ring]   <= `KN_ST_OK;
          fault_reg[ring]   <= 1'b0;
          active_reg[ring]  <= 1'b0;
          settled_reg[ring] <= 1'b0;
          done_reg[ring]    <= 1'b0;
        end else begin
          if (error_event[ring]) irq_reg[ring] <= 1'b1;
          if (error_event[ring] && (error_reg[ring] == `KN_ST_OK)) begin
            error_reg[ring] <= event_code[ring];
          end
          if (new_fault[ring]) begin
            fault_reg[ring] <= 1'b1;
            irq_reg[ring]   <= 1'b1;
          end
          if (abort_req_reg[ring] && !active_reg[ring]) begin
            active_reg[ring]  <= 1'b1;
            settled_reg[ring] <= 1'b0;
          end else if (abort_finish[ring]) begin
            active_reg[ring]  <= 1'b0;
            settled_reg[ring] <= 1'b0;
            done_reg[ring]    <= 1'b1;
            irq_reg[ring]     <= 1'b1;
          end else if (active_reg[ring]) begin
            settled_reg[ring] <= 1'b1;
          end
        end
      end
    end
  end

  // An abort request is seen by the DMA in the cycle it arrives, before the
  // state above has registered it.
  wire [RINGS-1:0] stopped = fault_reg | active_reg | done_reg;

  assign ring_stop         = stopped | abort_req_reg | ring_abort_req;
  assign ring_drop         = stopped | abort_req_reg;
  assign ring_abort_active = active_reg | abort_req_reg;
  assign ring_abort_done   = done_reg;
  assign ring_fault        = fault_reg;
  assign irq_err_event     = irq_reg;

  genvar q;
  generate
    for (q = 0; q < RINGS; q = q + 1) begin : g_error_out
      assign ring_error[q*`KN_STATUS_W+:`KN_STATUS_W] = error_reg[q];
    end
  endgenerate

  // The enables are not needed: a disabled ring still drains and aborts
  wire unused_enable = |ring_enable;

endmodule

`include "kn_defs.vh"

// Proof properties of kn_cluster_req, as concurrent assertions: each port's
// count of entries plus reservations stays within the depth and matches the
// picks reported, given back and used, no queue overflows, the open and room
// registers follow the count, and the lemmas of the picks' wait hold
module kn_cluster_req_props #(
    parameter DEPTH = 20
) (
    input                                   clk,
    input                                   rst_n,
    input [                  `KN_PORTS-1:0] port_open,
    input [`KN_PICK_PLACES_W*`KN_PORTS-1:0] rsv_count,
    input [                8*`KN_PORTS-1:0] side_room,
    input [                            1:0] rel_valid,
    input [                            3:0] rel_port,
    input [                            1:0] s_cache_valid,
    input [                            1:0] s_cache_ready,
    input [               2*`KN_LINE_W-1:0] s_cache_line,
    input [                2*`KN_PORTS-1:0] side_go,
    input [                  `KN_PORTS-1:0] head_take,
    input [  `KN_PORTS*$clog2(DEPTH+1)-1:0] used_flat,
    input [                  `KN_PORTS-1:0] picks_waiting,
    input [                  `KN_PORTS-1:0] wait_bits,
    input [                  `KN_PORTS-1:0] gate,
    input [                `KN_PORTS*4-1:0] credit_flat
);

  localparam PORTS = `KN_PORTS;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam PICK_W = `KN_PICK_PLACES_W;

  wire  [`KN_LINE_W-1:0] cache_line0 = s_cache_line[0+:`KN_LINE_W];
  wire  [`KN_LINE_W-1:0] cache_line1 = s_cache_line[`KN_LINE_W+:`KN_LINE_W];
  wire  [           3:0] cache_port = {`KN_PORT_FOLD(cache_line1), `KN_PORT_FOLD(cache_line0)};
  wire  [           1:0] cache_take = s_cache_valid & s_cache_ready;

  // A cache read that waits has already spent its pick
  logic [           1:0] cache_waiting;
  logic [           1:0] warm;

  // The open and room registers are valid from the second cycle after reset
  always @(posedge clk) begin
    cache_waiting <= {2{rst_n}} & s_cache_valid & ~s_cache_ready;
    warm          <= rst_n ? {warm[0], 1'b1} : 2'b00;
  end

  function automatic int on_port(input logic [1:0] valid, input logic [3:0] ports, input int p);
    return int'(valid[0] && ports[1:0] == p) + int'(valid[1] && ports[3:2] == p);
  endfunction

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    wire [COUNT_W-1:0] used = used_flat[p*COUNT_W+:COUNT_W];
    int held;
    int queued;

    always @(posedge clk) begin
      if (!rst_n) begin
        held   <= 0;
        queued <= 0;
      end else begin
        held <= held + int'(rsv_count[PICK_W*p+:PICK_W]) - on_port(
            rel_valid, rel_port, p
        ) - on_port(
            s_cache_valid & ~cache_waiting, cache_port, p
        );
        queued <= queued + on_port(
            cache_take, cache_port, p
        ) + int'(side_go[p]) + int'(side_go[PORTS+p]) - int'(head_take[p]);
      end
    end

    // Within 0 and the depth, so no queue overflows
    assert property (@(posedge clk) disable iff (!rst_n) used <= DEPTH)
    else $error("kn_cluster_req_props: port %0d holds %0d places of %0d", p, used, DEPTH);

    // Every pick given back or used once, and counted until then
    assert property (@(posedge clk) disable iff (!rst_n) held >= 0)
    else $error("kn_cluster_req_props: port %0d gave back or used more places than it picked", p);

    assert property (@(posedge clk) disable iff (!rst_n) int'(used) == held + on_port(
        s_cache_valid & cache_waiting, cache_port, p
    ) + queued)
    else
      $error(
          "kn_cluster_req_props: port %0d counts %0d places, expected %0d",
          p,
          used,
          held + on_port(
              s_cache_valid & cache_waiting, cache_port, p
          ) + queued
      );

    // Open: two cycles of picks fit below the last place
    assert property (@(posedge clk) disable iff (!rst_n || !warm[1])
                     port_open[p] == (int'(used) + 2 * `KN_PICK_PLACES <= DEPTH - 1))
    else $error("kn_cluster_req_props: port %0d open bit wrong at %0d places", p, used);

    // Room bit m: the count plus m places stays within the depth less one
    for (genvar level = 0; level < 8; level++) begin : g_level
      assert property (@(posedge clk) disable iff (!rst_n || !warm[1])
                       side_room[8*p+level] == (int'(used) + level + 1 <= DEPTH))
      else $error("kn_cluster_req_props: port %0d room bit %0d wrong", p, level);
    end

    // Credit and gate
    wire [3:0] credit = credit_flat[4*p+:4];

    assert property (@(posedge clk) disable iff (!rst_n) credit <= 2 * `KN_PICK_PLACES)
    else $error("kn_cluster_req_props: port %0d credit %0d", p, credit);

    assert property (@(posedge clk) disable iff (!rst_n) gate[p] == (wait_bits[p] && credit == 0))
    else $error("kn_cluster_req_props: port %0d gate does not follow its credit", p);

    // Picks' wait: reads since the port closed on waiting picks, plus the
    // count, twice the places reported and the credit, stay within the
    // depth plus two cycles of picks
    logic held_wait;
    int   wait_reads;
    wire  picks_wait = !port_open[p] && (held_wait || picks_waiting[p]);

    always @(posedge clk) begin
      if (!rst_n) begin
        held_wait  <= 1'b0;
        wait_reads <= 0;
      end else begin
        held_wait  <= picks_wait;
        wait_reads <= picks_wait ? wait_reads + int'(head_take[p]) : 0;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) held_wait |->
                     wait_reads + int'(used) + 2 * int'(rsv_count[PICK_W*p+:PICK_W]) +
                     int'(credit) <= DEPTH + 2 * `KN_PICK_PLACES)
    else
      $error(
          "kn_cluster_req_props: port %0d picks waited %0d reads at %0d places", p, wait_reads, used
      );
  end

endmodule

bind kn_cluster_req kn_cluster_req_props #(
    .DEPTH(DEPTH)
) req_props (
    .clk(clk),
    .rst_n(rst_n),
    .port_open(port_open),
    .rsv_count(rsv_count),
    .side_room(room_reg),
    .rel_valid(rel_valid),
    .rel_port(rel_port),
    .s_cache_valid(s_cache_valid),
    .s_cache_ready(s_cache_ready),
    .s_cache_line(s_cache_line),
    .side_go(side_go),
    .head_take(head_take),
    .used_flat(used_flat),
    .picks_waiting(picks_waiting),
    .wait_bits({g_port[3].wait_reg, g_port[2].wait_reg, g_port[1].wait_reg, g_port[0].wait_reg}),
    .gate(gate_reg),
    .credit_flat({
      g_port[3].credit_reg, g_port[2].credit_reg, g_port[1].credit_reg, g_port[0].credit_reg
    })
);

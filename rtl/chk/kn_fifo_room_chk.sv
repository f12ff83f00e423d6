// FIFOs that their producers keep from filling
module kn_fifo_room_chk #(
    parameter DEPTH = 4
) (
    input                       clk,
    input                       rst_n,
    input [$clog2(DEPTH+1)-1:0] count
);

  localparam COUNT_WIDTH = $clog2(DEPTH + 1);

  never_full: assert property (@(posedge clk) disable iff (!rst_n) count < COUNT_WIDTH'(DEPTH))
  else $error("kn_fifo_room_chk: %m is full, though its producer should leave it room");

endmodule

// Free contexts. A freed context waits in the free queue only until the spare
// register is empty, and the spare register takes the head whenever it is, so
// one context at least is in use or in the spare register.
bind kn_ctx kn_fifo_room_chk #(
    .DEPTH(CONTEXTS)
) free_queue_room (
    .clk  (clk),
    .rst_n(rst_n),
    .count(free_queue_count)
);

// Returned read IDs. The two-entry token buffer takes the list's head
// whenever it has room, so it holds two of the TOKENS IDs before the list can
// hold the rest.
bind kn_mport kn_fifo_room_chk #(
    .DEPTH(TOKENS)
) free_list_room (
    .clk  (clk),
    .rst_n(rst_n),
    .count(returned_count)
);

// Fills of a cache bank. The tag stage takes a waiting fill in every cycle,
// so the inject FIFO holds one fill at most.
bind kn_ocache_bank kn_fifo_room_chk #(
    .DEPTH(FILLS)
) inject_fifo_room (
    .clk  (clk),
    .rst_n(rst_n),
    .count(inject_count)
);

// Closed MSHRs of a cache bank. Each closed chain holds one of the FILLS
// fill-buffer entries until its last target leaves the bank, and the walker
// takes the head chain whenever it holds none, so the chain it walks is
// never in the FIFO.
bind kn_ocache_bank kn_fifo_room_chk #(
    .DEPTH(FILLS)
) chain_fifo_room (
    .clk  (clk),
    .rst_n(rst_n),
    .count(chain_count)
);

// Free epochs of the result writer. The two waiting registers take the
// list's head whenever one of them is empty, so the list never holds every
// epoch.
bind kn_ret_cpl kn_fifo_room_chk #(
    .DEPTH(EPOCHS)
) free_list_room (
    .clk  (clk),
    .rst_n(rst_n),
    .count(free_list_count)
);

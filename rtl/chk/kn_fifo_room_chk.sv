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

// Fills of a cache bank. Every fill holds one of the FILLS fill-buffer
// entries, and the tag stage takes a waiting fill in every cycle with room in
// the line-write queue, so while fills wait here the queue's claims hold at
// least four entries and the FIFO never holds all FILLS.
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

// Retries of the context pipeline, one queue per parity. The contexts of a
// parity are picked only in every other cycle and retry a fixed number of
// cycles after their pick, so their retries arrive in every other cycle at
// most. While all but one of them wait in the queue, the last is in the
// pipeline and no other event of the parity is pending, so the head leaves
// at the parity's next cycle and the queue never holds every context.
bind kn_ctx_event kn_fifo_room_chk #(
    .DEPTH(CONTEXTS / 2)
) retry_queue_0_room (
    .clk  (clk),
    .rst_n(rst_n),
    .count(g_queue[0].retry_queue_count)
);

bind kn_ctx_event kn_fifo_room_chk #(
    .DEPTH(CONTEXTS / 2)
) retry_queue_1_room (
    .clk  (clk),
    .rst_n(rst_n),
    .count(g_queue[1].retry_queue_count)
);

// Finished sample reads of a walk bank. A walk with its sample in the FIFO
// has no LF step open, so while every slot's walk is there no LF answer
// comes and the head leaves at once. The FIFO never holds all SLOTS walks.
bind kn_loc_walk_bank kn_fifo_room_chk #(
    .DEPTH(SLOTS)
) finished_samples_room (
    .clk  (clk),
    .rst_n(rst_n),
    .count(cmp_count)
);

// Walk fields of the contig stage. A walk is admitted in every other cycle
// at most and leaves the FIFO a fixed 42 cycles later at 16,384 contigs (48
// at 65,536), so the FIFO holds 24 walks at most, fewer than its DEPTH of 32.
bind kn_loc_contig kn_fifo_room_chk #(
    .DEPTH(DEPTH)
) meta_fifo_room (
    .clk  (clk),
    .rst_n(rst_n),
    .count(meta_count)
);

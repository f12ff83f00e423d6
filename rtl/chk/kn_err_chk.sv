// Checker bound to kn_err: abort completion and ring stop
module kn_err_chk (
    input        clk,
    input        rst_n,
    input [15:0] ring_open,
    input [15:0] ring_fetching,
    input [15:0] ring_clear,
    input [15:0] ring_stop,
    input [15:0] ring_drop,
    input [15:0] ring_abort_active,
    input [15:0] ring_abort_done,
    input [15:0] ring_fault
);

  for (genvar q = 0; q < 16; q++) begin : g_ring
    // Done is reported only once the ring has drained
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        ring_abort_done[q]
    ) |-> $past(
        !ring_open[q] && !ring_fetching[q]
    ))
    else $error("kn_err_chk: ring %0d abort done while epochs are open", q);

    // A faulted or aborting ring fetches nothing and drops its work
    assert property (@(posedge clk) disable iff (!rst_n)
                     (ring_fault[q] || ring_abort_active[q] || ring_abort_done[q]) |->
                     ring_stop[q] && ring_drop[q])
    else $error("kn_err_chk: ring %0d is stopped without stop and drop", q);

    // State holds until the ring is cleared
    assert property (@(posedge clk) disable iff (!rst_n) ring_fault[q] && !ring_clear[q] |=>
                     ring_fault[q])
    else $error("kn_err_chk: ring %0d fault dropped without a clear", q);

    assert property (@(posedge clk) disable iff (!rst_n) ring_abort_done[q] && !ring_clear[q] |=>
                     ring_abort_done[q])
    else $error("kn_err_chk: ring %0d abort done dropped without a clear", q);
  end

endmodule

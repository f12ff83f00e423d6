// Cover point of every FIFO instance: full at least once
module kn_fifo_cover #(
    parameter DEPTH = 4
) (
    input                       clk,
    input                       rst_n,
    input [$clog2(DEPTH+1)-1:0] count
);

  localparam COUNT_WIDTH = $clog2(DEPTH + 1);

  fifo_full_each: cover property (@(posedge clk) disable iff (!rst_n) count == COUNT_WIDTH'(DEPTH));

endmodule

bind kn_fifo kn_fifo_cover #(
    .DEPTH(DEPTH)
) fifo_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .count(count)
);

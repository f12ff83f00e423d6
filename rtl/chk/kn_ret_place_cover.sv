// Cover points of record placement
module kn_ret_place_cover (
    input clk,
    input rst_n,
    input overflow
);

  result_area_overflow: cover property (@(posedge clk) disable iff (!rst_n) overflow);

endmodule

bind kn_ret_place kn_ret_place_cover ret_place_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .overflow(b_overflow)
);

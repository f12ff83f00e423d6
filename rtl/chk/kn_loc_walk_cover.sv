// Cover point of the walk engine's two LF lanes
module kn_loc_walk_cover (
    input       clk,
    input       rst_n,
    input [1:0] lf_valid,
    input [1:0] lf_ready
);

  walk_two_lf_steps: cover property (@(posedge clk) disable iff (!rst_n) &(lf_valid & lf_ready));

endmodule

bind kn_loc_walk kn_loc_walk_cover loc_walk_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .lf_valid(m_lf_valid),
    .lf_ready(m_lf_ready)
);

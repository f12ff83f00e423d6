// Cover points of the sample reads
module kn_loc_walk_sample_cover #(
    parameter LINE_W = 34
) (
    input              clk,
    input              rst_n,
    input              first_beat,
    input              straddle,
    input [LINE_W-1:0] line
);

  // 64 lines of 64 bytes make a 4 KB page
  sample_straddles_line: cover property (@(posedge clk) disable iff (!rst_n) first_beat && straddle);
  sample_straddles_page: cover property (@(posedge clk) disable iff (!rst_n)
    first_beat && straddle && (&line[5:0]));

endmodule

bind kn_loc_walk_sample kn_loc_walk_sample_cover #(
    .LINE_W(LINE_W)
) walk_sample_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .first_beat(out_valid_reg && out_ready && !out_half_reg),
    .straddle  (out_straddle_reg),
    .line      (out_line_reg)
);

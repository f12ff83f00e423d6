// Cover points of the sample reads
module kn_loc_walk_sample_cover #(
    parameter LINE_W = 34,
    parameter PORTS  = 4
) (
    input              clk,
    input              rst_n,
    input              first_half,
    input [LINE_W-1:0] line,
    input              second_half_first,
    input [ PORTS-1:0] valid,
    input [ PORTS-1:0] ready
);

  // 64 lines of 64 bytes make a 4 KB page
  sample_straddles_line :
  cover property (@(posedge clk) disable iff (!rst_n) first_half);
  sample_straddles_page :
  cover property (@(posedge clk) disable iff (!rst_n) first_half && (&line[5:0]));

  // The line of half 1 back before that of half 0
  sample_second_half_first :
  cover property (@(posedge clk) disable iff (!rst_n) second_half_first);

  // A read left on one port while another port's read waited
  sample_port_passes_held :
  cover property (@(posedge clk) disable iff (!rst_n) (|(valid & ~ready)) && (|(valid & ready)));

endmodule

bind kn_loc_walk_sample kn_loc_walk_sample_cover #(
    .LINE_W(LINE_W),
    .PORTS (PORTS)
) walk_sample_cover (
    .clk(clk),
    .rst_n(rst_n),
    .first_half(stall_reg),
    .line(i4_line_reg),
    .second_half_first(r2_valid_reg && r2_half_reg && !pending_reg[r2_walk_reg] &&
                       !(r3_valid_reg && r3_walk_reg == r2_walk_reg)),
    .valid(m_mem_valid),
    .ready(m_mem_ready)
);

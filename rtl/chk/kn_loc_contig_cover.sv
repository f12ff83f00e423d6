// Cover points of the contig search
module kn_loc_contig_cover (
    input clk,
    input rst_n,
    input done,
    input crosses_contig,
    input crosses_strand
);

  seed_crosses_contig_start: cover property (@(posedge clk) disable iff (!rst_n) done && crosses_contig);
  seed_crosses_strand_end: cover property (@(posedge clk) disable iff (!rst_n) done && crosses_strand);

endmodule

bind kn_loc_contig kn_loc_contig_cover loc_contig_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .done          (done_valid && done_last),
    .crosses_contig(first_index_reg != done_index),
    .crosses_strand(done_tag[0])
);

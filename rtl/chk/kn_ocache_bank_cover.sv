// Cover points of a cache bank
module kn_ocache_bank_cover (
    input clk,
    input rst_n,
    input all_taken
);

  all_mshrs_taken: cover property (@(posedge clk) disable iff (!rst_n) all_taken);

endmodule

bind kn_ocache_bank kn_ocache_bank_cover ocache_bank_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .all_taken(&mshr_valid_reg)
);

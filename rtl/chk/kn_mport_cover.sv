// Cover points of a DRAM port
module kn_mport_cover (
    input clk,
    input rst_n,
    input tokens_left,
    input waiting
);

  // Every ID of the port carries its two reads while a request waits
  all_ids_taken: cover property (@(posedge clk) disable iff (!rst_n) !tokens_left && waiting);

endmodule

bind kn_mport kn_mport_cover mport_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .tokens_left(token_valid),
    .waiting    (|s_req_valid)
);

// Checker bound to every kn_rr_arb
module kn_rr_arb_chk #(
    parameter N = 4
) (
    input                                 clk,
    input                                 rst_n,
    input [                        N-1:0] req,
    input [                        N-1:0] grant,
    input [((N > 1) ? $clog2(N) : 1)-1:0] grant_index,
    input                                 advance
);

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("kn_rr_arb_chk: grant %b is not one-hot", grant);

  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("kn_rr_arb_chk: grant %b without request %b", grant, req);

  assert property (@(posedge clk) disable iff (!rst_n) req != '0 |-> grant != '0)
  else $error("kn_rr_arb_chk: requests %b but no grant", req);

  assert property (@(posedge clk) disable iff (!rst_n) grant != '0 |-> grant[grant_index])
  else $error("kn_rr_arb_chk: grant_index %0d does not match grant %b", grant_index, grant);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(advance))
  else $error("kn_rr_arb_chk: advance is unknown");

endmodule

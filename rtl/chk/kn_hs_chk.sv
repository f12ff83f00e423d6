// Valid/ready handshake rules for one interface
module kn_hs_chk #(
    parameter WIDTH = 8
) (
    input             clk,
    input             rst_n,
    input             valid,
    input             ready,
    input [WIDTH-1:0] data
);

  // Valid is known out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("kn_hs_chk: valid is unknown");

  // A transfer offered must be held until it is taken
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("kn_hs_chk: valid dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(data))
  else $error("kn_hs_chk: data changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(data))
  else $error("kn_hs_chk: data unknown while valid");

endmodule

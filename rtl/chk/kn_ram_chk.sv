// Checker bound to every RAM wrapper
//
// The wrappers have no reset, so the checks hold only where an enable is
// known and high. An enable that is unknown before reset is not flagged.
module kn_ram_chk #(
    parameter DEPTH = 256
) (
    input                                         clk,
    input                                         write_enable,
    input [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] write_address,
    input                                         read_enable,
    input [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] read_address
);

  assert property (@(posedge clk) write_enable === 1'b1 |-> !$isunknown(write_address))
  else $error("kn_ram_chk: write with unknown address");

  assert property (@(posedge clk) read_enable === 1'b1 |-> !$isunknown(read_address))
  else $error("kn_ram_chk: read with unknown address");

endmodule

// Behaviour shared by the macro simulation models; the output goes unknown
// on every cycle without a read, so the wrappers never rely on a held output
module kn_fakeram_model #(
    parameter BITS  = 32,
    parameter DEPTH = 256
) (
    input                          clk,
    input                          ce_in,
    input                          we_in,
    input      [$clog2(DEPTH)-1:0] addr_in,
    input      [         BITS-1:0] wd_in,
    output reg [         BITS-1:0] rd_out
);

  reg [BITS-1:0] memory[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in && we_in) memory[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= memory[addr_in];
    else rd_out <= {BITS{1'bx}};
  end

endmodule

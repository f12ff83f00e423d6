// Round-robin arbiter with a pointer that moves only when the grant is taken
module kn_rr_arb #(
    parameter N = 4
) (
    input                                  clk,
    input                                  rst_n,
    input  [                        N-1:0] req,
    output [                        N-1:0] grant,
    output [((N > 1) ? $clog2(N) : 1)-1:0] grant_index,
    input                                  advance
);

  localparam INDEX_WIDTH = (N > 1) ? $clog2(N) : 1;

  // Requests at or above the pointer win first
  reg  [N-1:0] priority_mask_reg;
  wire [N-1:0] masked_req = req & priority_mask_reg;
  wire [N-1:0] masked_grant = masked_req & (~masked_req + 1'b1);
  wire [N-1:0] plain_grant = req & (~req + 1'b1);
  wire [N-1:0] grant_onehot = (masked_req != {N{1'b0}}) ? masked_grant : plain_grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      priority_mask_reg <= {N{1'b1}};
    end else if (advance && (grant_onehot != {N{1'b0}})) begin
      // Everything strictly above the grant
      priority_mask_reg <= ~(grant_onehot | (grant_onehot - 1'b1));
    end
  end

  // One-hot to index
  reg [INDEX_WIDTH-1:0] index_value;
  integer i;

  always @* begin
    index_value = {INDEX_WIDTH{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant_onehot[i]) index_value = index_value | i[INDEX_WIDTH-1:0];
    end
  end

  assign grant       = grant_onehot;
  assign grant_index = index_value;

endmodule

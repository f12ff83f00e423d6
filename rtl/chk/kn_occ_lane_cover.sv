// Cover points of the occurrence lanes
module kn_occ_lane_cover #(
    parameter ROW_W = 40,
    parameter OFS_W = 7
) (
    input             clk,
    input             rst_n,
    input             look_valid,
    input             look_walk,
    input             here0,
    input             here1,
    input             here_primary,
    input [OFS_W-1:0] offset0,
    input [OFS_W-1:0] offset1,
    input             count_valid,
    input             count_here0,
    input [4*ROW_W-1:0] counts,
    input [4*ROW_W-1:0] occ0
);

  localparam [OFS_W-1:0] LAST_OFFSET = {OFS_W{1'b1}};

  wire step_look = look_valid && !look_walk;

  // A count whose bucket base and popcount sum carries into bit 32
  reg carry_32;
  integer symbol;

  always @* begin
    carry_32 = 1'b0;
    for (symbol = 0; symbol < 4; symbol = symbol + 1)
      if (counts[symbol*ROW_W+32+:ROW_W-32] != occ0[symbol*ROW_W+32+:ROW_W-32]) carry_32 = 1'b1;
  end

  sentinel_row: cover property (@(posedge clk) disable iff (!rst_n)
    step_look && here_primary && (here0 || here1));
  bucket_offset_0: cover property (@(posedge clk) disable iff (!rst_n)
    step_look && ((here0 && offset0 == 0) || (here1 && offset1 == 0)));
  bucket_offset_127: cover property (@(posedge clk) disable iff (!rst_n)
    step_look && ((here0 && offset0 == LAST_OFFSET) || (here1 && offset1 == LAST_OFFSET)));
  occ_count_carry_32: cover property (@(posedge clk) disable iff (!rst_n)
    count_valid && count_here0 && carry_32);

endmodule

bind kn_occ_lane kn_occ_lane_cover #(
    .ROW_W(ROW_W),
    .OFS_W(OFS_W)
) occ_lane_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .look_valid  (look_valid_reg),
    .look_walk   (look_walk),
    .here0       (here0),
    .here1       (here1),
    .here_primary(here_primary),
    .offset0     (offset0),
    .offset1     (offset1),
    .count_valid (count_valid_reg),
    .count_here0 (count_here0_reg),
    .counts      (count_counts_reg),
    .occ0        (occ0)
);

// Two-entry register slice for a cluster's output stream at the top
//
// It behaves as kn_skid, but its data registers load whenever they are free
// and the consumer's ready allows, whether or not the input is valid. The
// input valid then drives only the two valid registers, which leaves the
// cluster's output port most of the cycle.
module kn_cluster_slice #(
    parameter WIDTH = 8
) (
    input              clk,
    input              rst_n,
    input              s_valid,
    output             s_ready,
    input  [WIDTH-1:0] s_data,
    output             m_valid,
    input              m_ready,
    output [WIDTH-1:0] m_data
);

  reg main_valid_reg;
  reg skid_valid_reg;
  reg ready_reg;
  reg [WIDTH-1:0] main_data_reg;
  reg [WIDTH-1:0] skid_data_reg;

  wire push = s_valid && ready_reg;
  wire pop = main_valid_reg && m_ready;
  wire main_free = !main_valid_reg || pop;

  // Loads that do not look at s_valid
  wire main_load_input = !skid_valid_reg && main_free;
  wire main_load_skid = skid_valid_reg && pop;
  wire skid_load = !skid_valid_reg && !main_free;

  wire main_valid_next = skid_valid_reg || (main_free ? push : 1'b1);
  wire skid_valid_next = skid_valid_reg ? !pop : (push && !main_free);

  always @(posedge clk) begin
    if (!rst_n) begin
      main_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
      ready_reg      <= 1'b0;
    end else begin
      main_valid_reg <= main_valid_next;
      skid_valid_reg <= skid_valid_next;
      ready_reg      <= !skid_valid_next;
    end
  end

  always @(posedge clk) begin
    if (main_load_input) main_data_reg <= s_data;
    else if (main_load_skid) main_data_reg <= skid_data_reg;
    if (skid_load) skid_data_reg <= s_data;
  end

  assign s_ready = ready_reg;
  assign m_valid = main_valid_reg;
  assign m_data  = main_data_reg;

endmodule

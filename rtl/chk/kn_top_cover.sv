// Cover point of reset in mid traffic with a register access in the first cycle after it
module kn_top_cover (
    input clk,
    input rst_n,
    input traffic,
    input access
);

  // No reset here: these registers must see through reset
  reg rst_n_last = 1'b0;
  reg traffic_last = 1'b0;
  reg reset_in_traffic = 1'b0;

  always @(posedge clk) begin
    rst_n_last   <= rst_n;
    traffic_last <= traffic;
    if (rst_n_last && !rst_n) reset_in_traffic <= traffic_last;
  end

  reset_traffic_then_access: cover property (@(posedge clk)
    rst_n && !rst_n_last && reset_in_traffic && access);

endmodule

bind kn_top kn_top_cover top_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .traffic(m_axi_host_arvalid || m_axi_host_awvalid || m_axi_host_wvalid ||
             m_axi_host_rvalid || m_axi_host_bvalid || m_axi_mem0_arvalid ||
             m_axi_mem1_arvalid || m_axi_mem2_arvalid || m_axi_mem3_arvalid ||
             m_axi_mem0_rvalid || m_axi_mem1_rvalid || m_axi_mem2_rvalid || m_axi_mem3_rvalid),
    .access (s_axil_awvalid || s_axil_arvalid)
);

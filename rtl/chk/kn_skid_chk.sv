// Checker bound to every kn_skid
module kn_skid_chk #(
    parameter WIDTH = 8
) (
    input             clk,
    input             rst_n,
    input             s_valid,
    input             s_ready,
    input [WIDTH-1:0] s_data,
    input             m_valid,
    input             m_ready,
    input [WIDTH-1:0] m_data
);

  kn_hs_chk #(
      .WIDTH(WIDTH)
  ) input_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_valid),
      .ready(s_ready),
      .data (s_data)
  );

  kn_hs_chk #(
      .WIDTH(WIDTH)
  ) output_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_valid),
      .ready(m_ready),
      .data (m_data)
  );

endmodule

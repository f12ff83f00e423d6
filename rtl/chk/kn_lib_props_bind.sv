// Proof properties on every instance of the library modules
bind kn_fifo kn_fifo_props #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) fifo_props (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);

bind kn_skid kn_skid_props #(
    .WIDTH(WIDTH)
) skid_props (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);

bind kn_rr_arb kn_rr_arb_props #(
    .N(N)
) arb_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .grant      (grant),
    .grant_index(grant_index),
    .advance    (advance)
);

// Checkers on kn_host, kn_err and kn_ret
bind kn_host kn_host_chk host_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .ring_enable   (ring_enable),
    .ring_busy     (ring_busy),
    .ring_clear    (ring_clear),
    .engine_idle   (engine_idle),
    .cfg_invalidate(cfg_invalidate)
);

bind kn_err kn_err_chk err_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ring_open        (ring_open),
    .ring_fetching    (ring_fetching),
    .ring_clear       (ring_clear),
    .ring_stop        (ring_stop),
    .ring_drop        (ring_drop),
    .ring_abort_active(ring_abort_active),
    .ring_abort_done  (ring_abort_done),
    .ring_fault       (ring_fault)
);

bind kn_ret kn_ret_chk #(
    .EPOCHS(EPOCHS),
    .EW    (EW)
) ret_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .alloc_fire      (alloc_fire),
    .alloc_ring      (s_alloc_ring),
    .alloc_epoch     (alloc_epoch),
    .retire_fire     (retire_fire),
    .retire_ring     (retire_ring),
    .retire_epoch    (retire_epoch),
    .allocated       (allocated),
    .ring_credit     (ring_credit),
    .s_alloc_valid   (s_alloc_valid),
    .s_alloc_ready   (s_alloc_ready),
    .s_alloc_ring    (s_alloc_ring),
    .cpl_prod        (cpl_prod),
    .cpl_cons        (cpl_cons),
    .cpl_size_log2   (cpl_size_log2),
    .ring_clear      (ring_clear),
    .m_wr_valid      (m_wr_valid),
    .m_wr_ready      (m_wr_ready),
    .m_wr_payload    ({m_wr_addr, m_wr_data, m_wr_strb}),
    .cpl_issue       (cpl_fire),
    .cpl_issue_ring  (issue_ring),
    .cpl_ack         (ack1_completion),
    .cpl_ack_ring    (ack1_ring)
);

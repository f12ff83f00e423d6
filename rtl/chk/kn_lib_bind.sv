// Checkers on every instance of the library modules
bind kn_fifo kn_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) fifo_chk (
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

bind kn_skid kn_skid_chk #(
    .WIDTH(WIDTH)
) skid_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);

bind kn_rr_arb kn_rr_arb_chk #(
    .N(N)
) arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .grant      (grant),
    .grant_index(grant_index),
    .advance    (advance)
);

bind kn_ram_1rw kn_ram_chk #(
    .DEPTH(DEPTH)
) ram_chk (
    .clk          (clk),
    .write_enable (en && we),
    .write_address(addr),
    .read_enable  (en && !we),
    .read_address (addr)
);

bind kn_ram_1r1w kn_ram_chk #(
    .DEPTH(DEPTH)
) ram_chk (
    .clk          (clk),
    .write_enable (wen),
    .write_address(waddr),
    .read_enable  (ren),
    .read_address (raddr)
);

bind kn_ready_lists kn_ready_lists_chk #(
    .ENTRIES(ENTRIES),
    .LISTS  (LISTS),
    .WIDTH  (WIDTH),
    .ID_W   (ID_W),
    .LIST_W (LIST_W)
) lists_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid  (push_valid),
    .push_id     (push_id),
    .push_list   (push_list),
    .push_data   (push_data),
    .head_valid  (head_valid),
    .head_id     (head_id),
    .head_data   (head_data),
    .head_take   (head_take),
    .head_move   (head_move),
    .head_move_to(head_move_to),
    .count       (count),
    .busy        (busy)
);

// Checker bound to kn_loc_contig
module kn_loc_contig_chk #(
    parameter CLUSTERS = 4,
    parameter DEPTH    = 16
) (
    input                       clk,
    input                       rst_n,
    input [       CLUSTERS-1:0] s_walk_valid,
    input [       CLUSTERS-1:0] s_walk_ready,
    input [     CLUSTERS*7-1:0] s_walk_epoch,
    input [    CLUSTERS*12-1:0] s_walk_read,
    input [    CLUSTERS*27-1:0] s_walk_slot,
    input [    CLUSTERS*10-1:0] s_walk_occ,
    input [     CLUSTERS*9-1:0] s_walk_len,
    input [    CLUSTERS*40-1:0] s_walk_sa,
    input [     CLUSTERS*8-1:0] s_walk_status,
    input                       m_pos_valid,
    input                       m_pos_ready,
    input [                6:0] m_pos_epoch,
    input [               26:0] m_pos_slot,
    input [              255:0] m_pos_data,
    input                       contig_wr_valid,
    input                       busy,
    input [$clog2(DEPTH+1)-1:0] in_flight,
    input                       admit,
    input                       meta_push,
    input                       meta_push_ready,
    input                       meta_pop,
    input                       meta_valid,
    input                       result_push_ready,
    input                       search_done_valid,
    input                       search_done_last
);

  // Nothing offered or accepted in reset
  assert property (@(posedge clk) !rst_n |-> s_walk_ready == '0 && !m_pos_valid)
  else $error("kn_loc_contig_chk: valid or ready high in reset");

  // Handshakes on both sides
  for (genvar cluster = 0; cluster < CLUSTERS; cluster++) begin : g_walk
    kn_hs_chk #(
        .WIDTH(113)
    ) walk_handshake (
        .clk(clk),
        .rst_n(rst_n),
        .valid(s_walk_valid[cluster]),
        .ready(s_walk_ready[cluster]),
        .data({
          s_walk_epoch[cluster*7+:7],
          s_walk_read[cluster*12+:12],
          s_walk_slot[cluster*27+:27],
          s_walk_occ[cluster*10+:10],
          s_walk_len[cluster*9+:9],
          s_walk_sa[cluster*40+:40],
          s_walk_status[cluster*8+:8]
        })
    );
  end

  kn_hs_chk #(
      .WIDTH(290)
  ) position_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_pos_valid),
      .ready(m_pos_ready),
      .data ({m_pos_epoch, m_pos_slot, m_pos_data})
  );

  // Credits bound the walks inside, so neither FIFO ever refuses
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= DEPTH)
  else $error("kn_loc_contig_chk: more walks inside than output places");

  assert property (@(posedge clk) disable iff (!rst_n) meta_push |-> meta_push_ready)
  else $error("kn_loc_contig_chk: walk fields pushed into a full FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) meta_pop |-> result_push_ready)
  else $error("kn_loc_contig_chk: record pushed into a full output FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) meta_pop |-> meta_valid)
  else $error("kn_loc_contig_chk: search result with no walk fields waiting");

  // Admission leaves a free issue slot for the second lookup
  assert property (@(posedge clk) disable iff (!rst_n) admit |=> !admit)
  else $error("kn_loc_contig_chk: walks admitted in consecutive cycles");

  // The two lookups of a walk leave the search back to back
  assert property (@(posedge clk) disable iff (!rst_n) search_done_valid && !search_done_last |=>
                   search_done_valid && search_done_last)
  else $error("kn_loc_contig_chk: first-base result not followed by the last-base result");

  assert property (@(posedge clk) disable iff (!rst_n) search_done_valid && search_done_last |->
                   $past(
      search_done_valid && !search_done_last
  ))
  else $error("kn_loc_contig_chk: last-base result without its first-base result");

  // The table is written only while the stage is empty
  assert property (@(posedge clk) disable iff (!rst_n) contig_wr_valid |-> !busy)
  else $error("kn_loc_contig_chk: contig table written while walks are inside");

  // Record shape: type 2, and the fields that BOUNDARY and a failed walk clear
  wire [7:0] status = m_pos_data[103:96];
  wire boundary = m_pos_data[88];

  assert property (@(posedge clk) disable iff (!rst_n) m_pos_valid |-> m_pos_data[127:120] == 8'h02 &&
                   m_pos_data[63:40] == '0 && m_pos_data[255:184] == '0 &&
                   m_pos_data[95:89] == '0 && m_pos_data[87:81] == '0)
  else $error("kn_loc_contig_chk: position record with a wrong type or reserved bits set");

  assert property (@(posedge clk) disable iff (!rst_n) m_pos_valid && boundary |->
                   m_pos_data[39:0] == '0 && m_pos_data[79:64] == '0)
  else $error("kn_loc_contig_chk: BOUNDARY record with a coordinate");

  assert property (@(posedge clk) disable iff (!rst_n) m_pos_valid && status != 8'h00 |->
                   m_pos_data[95:0] == '0 && m_pos_data[183:144] == '0)
  else $error("kn_loc_contig_chk: failed walk with fields besides status, occurrence and read");

endmodule

bind kn_loc_contig kn_loc_contig_chk #(
    .CLUSTERS(CLUSTERS),
    .DEPTH   (DEPTH)
) contig_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_walk_valid     (s_walk_valid),
    .s_walk_ready     (s_walk_ready),
    .s_walk_epoch     (s_walk_epoch),
    .s_walk_read      (s_walk_read),
    .s_walk_slot      (s_walk_slot),
    .s_walk_occ       (s_walk_occ),
    .s_walk_len       (s_walk_len),
    .s_walk_sa        (s_walk_sa),
    .s_walk_status    (s_walk_status),
    .m_pos_valid      (m_pos_valid),
    .m_pos_ready      (m_pos_ready),
    .m_pos_epoch      (m_pos_epoch),
    .m_pos_slot       (m_pos_slot),
    .m_pos_data       (m_pos_data),
    .contig_wr_valid  (contig_wr_valid),
    .busy             (busy),
    .in_flight        (in_flight_reg),
    .admit            (admit),
    .meta_push        (a_valid_reg),
    .meta_push_ready  (meta_push_ready),
    .meta_pop         (result_valid_reg),
    .meta_valid       (meta_valid),
    .result_push_ready(result_push_ready),
    .search_done_valid(done_valid),
    .search_done_last (done_last)
);

// Checkers bound to every kn_loc_walk and kn_loc_walk_bank
`include "kn_defs.vh"

module kn_loc_walk_chk #(
    parameter CONTEXTS = 512,
    parameter WALKS    = 512,
    parameter ID_W     = $clog2(CONTEXTS)
) (
    input                    clk,
    input                    rst_n,
    input                    s_loc_ready,
    input [             1:0] m_lf_valid,
    input [             1:0] m_lf_ready,
    input [      2*ID_W-1:0] m_lf_walk,
    input [ 2*`KN_ROW_W-1:0] m_lf_row,
    input [   `KN_ROW_W-1:0] cfg_primary,
    input [             1:0] s_lfret_valid,
    input [      2*ID_W-1:0] s_lfret_walk,
    input                    m_mem_valid,
    input                    m_mem_ready,
    input [  `KN_LINE_W-1:0] m_mem_line,
    input [  `KN_MTAG_W-1:0] m_mem_tag,
    input                    s_fill_valid,
    input [  `KN_MTAG_W-1:0] s_fill_tag,
    input                    m_walk_valid,
    input                    m_walk_ready,
    input                    out_valid,
    input [           104:0] m_walk_data,
    input [`KN_STATUS_W-1:0] m_walk_status,
    input                    busy
);

  localparam WALK_W = $clog2(WALKS);

  // LF lanes: lane b carries only walks of bank b, never PRIMARY
  for (genvar lane = 0; lane < 2; lane++) begin : g_lf_lane
    wire [ID_W-1:0] walk = m_lf_walk[lane*ID_W+:ID_W];
    wire [`KN_ROW_W-1:0] row = m_lf_row[lane*`KN_ROW_W+:`KN_ROW_W];

    kn_hs_chk #(
        .WIDTH(ID_W + `KN_ROW_W)
    ) lf_handshake (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(m_lf_valid[lane]),
        .ready(m_lf_ready[lane]),
        .data ({walk, row})
    );

    assert property (@(posedge clk) disable iff (!rst_n) m_lf_valid[lane] |->
        walk[0] == lane && int'(walk) < WALKS)
    else $error("kn_loc_walk_chk: LF step for walk %0d on lane %0d", walk, lane);

    assert property (@(posedge clk) disable iff (!rst_n) m_lf_valid[lane] |-> row != cfg_primary)
    else $error("kn_loc_walk_chk: LF step of PRIMARY on lane %0d", lane);
  end

  kn_hs_chk #(
      .WIDTH(`KN_LINE_W + `KN_MTAG_W)
  ) memory_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_mem_valid),
      .ready(m_mem_ready),
      .data ({m_mem_line, m_mem_tag})
  );

  kn_hs_chk #(
      .WIDTH(105 + `KN_STATUS_W)
  ) walk_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_walk_valid),
      .ready(m_walk_ready),
      .data ({m_walk_data, m_walk_status})
  );

  // The port's valid register is a copy of the output buffer's
  assert property (@(posedge clk) disable iff (!rst_n) m_walk_valid == out_valid)
  else $error("kn_loc_walk_chk: output valid copy differs from the output buffer");

  logic reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) && reset_seen |-> !s_loc_ready && !m_lf_valid && !m_mem_valid && !m_walk_valid)
  else $error("kn_loc_walk_chk: valid or ready high in reset");

  assert property (@(posedge clk) disable iff (!rst_n) m_mem_valid |->
      m_mem_tag[`KN_MTAG_KIND] == `KN_MTAG_SAMPLE)
  else $error("kn_loc_walk_chk: line read with a tag kind other than SAMPLE");

  assert property (@(posedge clk) disable iff (!rst_n) s_fill_valid |->
      s_fill_tag[`KN_MTAG_KIND] == `KN_MTAG_SAMPLE)
  else $error("kn_loc_walk_chk: line return with a tag kind other than SAMPLE");

  // One read outstanding per walk (two for the halves of a straddling sample)
  bit lf_open[WALKS];
  int sample_open[WALKS];
  int open_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (lf_open[walk]) begin
        lf_open[walk] <= 1'b0;
        sample_open[walk] <= 0;
      end
      open_count <= 0;
    end else begin
      automatic int opened = 0;
      automatic int closed = 0;
      for (int lane = 0; lane < 2; lane++) begin
        if (m_lf_valid[lane] && m_lf_ready[lane]) begin
          automatic int walk = int'(m_lf_walk[lane*ID_W+:ID_W]);
          assert (walk < WALKS && !lf_open[walk] && sample_open[walk] == 0)
          else $error("kn_loc_walk_chk: LF step for walk %0d with a read outstanding", walk);
          lf_open[walk] <= 1'b1;
          opened++;
        end
      end
      if (m_mem_valid && m_mem_ready) begin
        automatic int walk = int'(m_mem_tag[1+:WALK_W]);
        assert (!lf_open[walk] && (m_mem_tag[0] || sample_open[walk] == 0))
        else $error("kn_loc_walk_chk: sample read for walk %0d with a read outstanding", walk);
        opened++;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (s_lfret_valid[lane]) begin
          automatic int walk = int'(s_lfret_walk[lane*ID_W+:ID_W]);
          assert (walk % 2 == lane && walk < WALKS && lf_open[walk])
          else $error("kn_loc_walk_chk: LF answer for walk %0d on lane %0d", walk, lane);
          lf_open[walk] <= 1'b0;
          closed++;
        end
      end
      if (s_fill_valid) begin
        automatic int walk = int'(s_fill_tag[1+:WALK_W]);
        assert (sample_open[walk] > 0 || (m_mem_valid && m_mem_ready &&
                                          m_mem_tag[1+:WALK_W] == s_fill_tag[1+:WALK_W]))
        else $error("kn_loc_walk_chk: sample line for walk %0d with no read", walk);
        closed++;
      end
      for (int walk = 0; walk < WALKS; walk++) begin
        automatic int change = 0;
        if (m_mem_valid && m_mem_ready && int'(m_mem_tag[1+:WALK_W]) == walk) change++;
        if (s_fill_valid && int'(s_fill_tag[1+:WALK_W]) == walk) change--;
        if (change != 0) sample_open[walk] <= sample_open[walk] + change;
      end
      open_count <= open_count + opened - closed;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> open_count == 0)
  else $error("kn_loc_walk_chk: not busy with %0d reads outstanding", open_count);

endmodule

module kn_loc_walk_bank_chk #(
    parameter SLOTS  = 256,
    parameter SLOT_W = $clog2(SLOTS)
) (
    input              clk,
    input              rst_n,
    input              e0_valid,
    input [SLOT_W-1:0] e0_walk,
    input              e1_valid,
    input [SLOT_W-1:0] e1_walk,
    input              e2_valid,
    input [SLOT_W-1:0] e2_walk,
    input              e3_valid,
    input [SLOT_W-1:0] e3_walk,
    input              sample_push,
    input              sample_push_ready,
    input              lf_push,
    input              lf_push_ready,
    input              smp_push,
    input              smp_push_ready,
    input              done_push,
    input              done_push_ready,
    input              free_push,
    input              free_push_ready,
    input              start_ready
);

  // No new walk is taken while the bank is held in reset. The first clock
  // edge of the simulation has no past reset value, so the check starts
  // from the second.
  bit past_valid = 1'b0;
  always_ff @(posedge clk) past_valid <= 1'b1;

  assert property (@(posedge clk) past_valid && !rst_n && $past(!rst_n) |-> !start_ready)
  else $error("kn_loc_walk_bank_chk: new walk offered ready in reset");

  // The slot word is written three cycles after it is read, with no forwarding
  assert property (@(posedge clk) disable iff (!rst_n) e0_valid |->
      !(e1_valid && e1_walk == e0_walk) && !(e2_valid && e2_walk == e0_walk) &&
      !(e3_valid && e3_walk == e0_walk))
  else $error("kn_loc_walk_bank_chk: event for walk %0d while one is in the pipeline", e0_walk);

  // Queues sized by the slot count never refuse an entry
  assert property (@(posedge clk) disable iff (!rst_n) sample_push |-> sample_push_ready)
  else $error("kn_loc_walk_bank_chk: finished sample queue full");

  assert property (@(posedge clk) disable iff (!rst_n) lf_push |-> lf_push_ready)
  else $error("kn_loc_walk_bank_chk: LF queue full");

  assert property (@(posedge clk) disable iff (!rst_n) smp_push |-> smp_push_ready)
  else $error("kn_loc_walk_bank_chk: sample request queue full");

  assert property (@(posedge clk) disable iff (!rst_n) done_push |-> done_push_ready)
  else $error("kn_loc_walk_bank_chk: done queue full");

  assert property (@(posedge clk) disable iff (!rst_n) free_push |-> free_push_ready)
  else $error("kn_loc_walk_bank_chk: free list full");

endmodule

bind kn_loc_walk kn_loc_walk_chk #(
    .CONTEXTS(CONTEXTS),
    .WALKS   (WALKS),
    .ID_W    (ID_W)
) walk_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_loc_ready  (s_loc_ready),
    .m_lf_valid   (m_lf_valid),
    .m_lf_ready   (m_lf_ready),
    .m_lf_walk    (m_lf_walk),
    .m_lf_row     (m_lf_row),
    .cfg_primary  (cfg_primary),
    .s_lfret_valid(s_lfret_valid),
    .s_lfret_walk (s_lfret_walk),
    .m_mem_valid  (m_mem_valid),
    .m_mem_ready  (m_mem_ready),
    .m_mem_line   (m_mem_line),
    .m_mem_tag    (m_mem_tag),
    .s_fill_valid (s_fill_valid),
    .s_fill_tag   (s_fill_tag),
    .m_walk_valid (m_walk_valid),
    .m_walk_ready (m_walk_ready),
    .out_valid    (out_valid),
    .m_walk_data  ({m_walk_epoch, m_walk_read, m_walk_slot, m_walk_occ, m_walk_len, m_walk_sa}),
    .m_walk_status(m_walk_status),
    .busy         (busy)
);

bind kn_loc_walk_bank kn_loc_walk_bank_chk #(
    .SLOTS (SLOTS),
    .SLOT_W(SLOT_W)
) bank_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .e0_valid         (e0_valid),
    .e0_walk          (e0_walk),
    .e1_valid         (e1_valid_reg),
    .e1_walk          (e1_walk_reg),
    .e2_valid         (e2_valid_reg),
    .e2_walk          (e2_walk_reg),
    .e3_valid         (e3_valid_reg),
    .e3_walk          (e3_walk_reg),
    .sample_push      (s_smp_valid),
    .sample_push_ready(cmp_push_ready),
    .lf_push          (e3_valid_reg && e3_lf_reg),
    .lf_push_ready    (lf_push_ready),
    .smp_push         (e3_valid_reg && e3_sample_reg),
    .smp_push_ready   (smp_push_ready),
    .done_push        (e3_valid_reg && e3_finish_reg),
    .done_push_ready  (done_push_ready),
    .free_push        (free_push),
    .free_push_ready  (free_push_ready),
    .start_ready      (s_start_ready)
);

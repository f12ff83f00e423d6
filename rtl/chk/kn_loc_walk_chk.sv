// Checkers bound to every kn_loc_walk, kn_loc_walk_bank and kn_loc_walk_sample
`include "kn_defs.vh"

module kn_loc_walk_chk #(
    parameter CONTEXTS = 512,
    parameter WALKS    = 512,
    parameter ID_W     = $clog2(CONTEXTS)
) (
    input                            clk,
    input                            rst_n,
    input                            s_loc_ready,
    input [                     1:0] m_lf_valid,
    input [                     1:0] m_lf_ready,
    input [              2*ID_W-1:0] m_lf_walk,
    input [         2*`KN_ROW_W-1:0] m_lf_row,
    input [           `KN_ROW_W-1:0] cfg_primary,
    input [                     1:0] s_lfret_valid,
    input [              2*ID_W-1:0] s_lfret_walk,
    input [           `KN_PORTS-1:0] m_mem_valid,
    input [           `KN_PORTS-1:0] m_mem_ready,
    input [`KN_PORTS*`KN_LINE_W-1:0] m_mem_line,
    input [`KN_PORTS*`KN_MTAG_W-1:0] m_mem_tag,
    input                            s_fill_valid,
    input [          `KN_MTAG_W-1:0] s_fill_tag,
    input                            m_walk_valid,
    input                            m_walk_ready,
    input                            out_valid,
    input [                   104:0] m_walk_data,
    input [        `KN_STATUS_W-1:0] m_walk_status,
    input                            busy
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

  // Sample reads: one stream per port, each line on its own port
  for (genvar port = 0; port < `KN_PORTS; port++) begin : g_port
    wire [`KN_LINE_W-1:0] line = m_mem_line[port*`KN_LINE_W+:`KN_LINE_W];
    wire [`KN_MTAG_W-1:0] tag = m_mem_tag[port*`KN_MTAG_W+:`KN_MTAG_W];

    kn_hs_chk #(
        .WIDTH(`KN_LINE_W + `KN_MTAG_W)
    ) memory_handshake (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(m_mem_valid[port]),
        .ready(m_mem_ready[port]),
        .data ({line, tag})
    );

    assert property (@(posedge clk) disable iff (!rst_n) m_mem_valid[port] |->
    `KN_PORT_FOLD(line)
    == port)
    else $error("kn_loc_walk_chk: sample line %h on the stream of port %0d", line, port);

    assert property (@(posedge clk) disable iff (!rst_n) m_mem_valid[port] |->
        tag[`KN_MTAG_KIND] == `KN_MTAG_SAMPLE)
    else $error("kn_loc_walk_chk: line read on port %0d with a tag kind other than SAMPLE", port);
  end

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
      for (int port = 0; port < `KN_PORTS; port++) begin
        if (m_mem_valid[port] && m_mem_ready[port]) begin
          automatic int walk = int'(m_mem_tag[port*`KN_MTAG_W+1+:WALK_W]);
          assert (!lf_open[walk] && sample_open[walk] < 2)
          else $error("kn_loc_walk_chk: sample read for walk %0d with a read outstanding", walk);
          opened++;
        end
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
        assert (sample_open[walk] > 0)
        else $error("kn_loc_walk_chk: sample line for walk %0d with no read", walk);
        closed++;
      end
      // Only the walks of this cycle's reads and line change their count.
      // Each is given its whole change, so a walk named twice gets the same
      // value twice.
      for (int port = 0; port <= `KN_PORTS; port++) begin
        automatic bit named = (port == `KN_PORTS) ? s_fill_valid :
            m_mem_valid[port] && m_mem_ready[port];
        automatic int walk = (port == `KN_PORTS) ? int'(s_fill_tag[1+:WALK_W]) :
            int'(m_mem_tag[port*`KN_MTAG_W+1+:WALK_W]);
        if (named) begin
          automatic int change = 0;
          for (int other = 0; other < `KN_PORTS; other++) begin
            if (m_mem_valid[other] && m_mem_ready[other] &&
                int'(m_mem_tag[other*`KN_MTAG_W+1+:WALK_W]) == walk)
              change++;
          end
          if (s_fill_valid && int'(s_fill_tag[1+:WALK_W]) == walk) change--;
          if (change != 0) sample_open[walk] <= sample_open[walk] + change;
        end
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

module kn_loc_walk_sample_chk #(
    parameter WALKS  = 512,
    parameter WALK_W = $clog2(WALKS)
) (
    input                            clk,
    input                            rst_n,
    input [      `KN_MEM_ADDR_W-1:0] base,
    input [        `KN_SSHIFT_W-1:0] shift,
    input [                     1:0] s_req_valid,
    input [                     1:0] s_req_ready,
    input [        2*(WALK_W-1)-1:0] s_req_walk,
    input [         2*`KN_ROW_W-1:0] s_req_row,
    input [           `KN_PORTS-1:0] m_mem_valid,
    input [           `KN_PORTS-1:0] m_mem_ready,
    input [`KN_PORTS*`KN_LINE_W-1:0] m_mem_line,
    input [`KN_PORTS*`KN_MTAG_W-1:0] m_mem_tag,
    input                            s_fill_valid,
    input [          `KN_MTAG_W-1:0] s_fill_tag,
    input                            m_cmp_valid,
    input [              WALK_W-1:0] m_cmp_walk,
    input                            push_valid,
    input [                WALK_W:0] push_id,
    input [           `KN_PORTS-1:0] head_take,
    input [`KN_PORTS*(WALK_W+1)-1:0] head_id,
    input                            stall,
    input                            busy
);

  localparam BANK_W = WALK_W - 1;
  localparam PORTS = `KN_PORTS;
  localparam LINE_W = `KN_LINE_W;
  localparam TAG_W = `KN_MTAG_W;
  localparam longint unsigned ADDR_MASK = (64'd1 << `KN_MEM_ADDR_W) - 1;
  localparam longint unsigned LINE_MASK = (64'd1 << LINE_W) - 1;

  // One request a cycle, and the stall only for a straddle's second half
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(s_req_valid & s_req_ready))
  else $error("kn_loc_walk_sample_chk: two sample requests taken in one cycle");

  // A second half goes into the store right behind its first, two cycles
  // after the stall it caused
  assert property (@(posedge clk) disable iff (!rst_n) push_valid && push_id[0] |-> $past(
      push_valid
  ) && $past(
      push_id
  ) == {push_id[WALK_W:1], 1'b0} && $past(
      stall, 2
  ))
  else $error("kn_loc_walk_sample_chk: second half %0h not right behind its first", push_id);

  assert property (@(posedge clk) disable iff (!rst_n) stall |-> ##2 push_valid && push_id[0])
  else $error("kn_loc_walk_sample_chk: stall without a second half");

  // Each request from its take to its finished sample: the reads it needs
  // (half 0 at line L, half 1 at L + 1 for a straddle) each leave exactly
  // once, each line comes back once, and the sample goes back once
  bit open[WALKS];
  bit [1:0] wanted[WALKS];
  bit [1:0] returned[WALKS];
  bit [1:0] needed[WALKS];
  longint unsigned line_of[WALKS];
  bit stored[2*WALKS];
  int unsigned unsent;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (open[walk]) begin
        open[walk] <= 1'b0;
        wanted[walk] <= 2'b00;
        returned[walk] <= 2'b00;
      end
      foreach (stored[id]) stored[id] <= 1'b0;
      unsent <= 0;
    end else begin
      automatic int unsigned added = 0;
      automatic int unsigned sent = 0;

      for (int bank = 0; bank < 2; bank++) begin
        if (s_req_valid[bank] && s_req_ready[bank]) begin
          automatic int walk = int'({s_req_walk[bank*BANK_W+:BANK_W], bank[0]});
          automatic longint unsigned row = 64'(s_req_row[bank*`KN_ROW_W+:`KN_ROW_W]);
          automatic longint unsigned address = (base + 5 * (row >> shift)) & ADDR_MASK;
          assert (!open[walk])
          else $error("kn_loc_walk_sample_chk: second sample request for walk %0d", walk);
          open[walk] <= 1'b1;
          wanted[walk] <= ((address & 63) >= 60) ? 2'b11 : 2'b01;
          needed[walk] <= ((address & 63) >= 60) ? 2'b11 : 2'b01;
          returned[walk] <= 2'b00;
          line_of[walk] <= address >> 6;
          added += ((address & 63) >= 60) ? 2 : 1;
        end
      end

      if (push_valid) begin
        assert (!stored[push_id])
        else $error("kn_loc_walk_sample_chk: id %0h pushed while held in the store", push_id);
        stored[push_id] <= 1'b1;
      end
      for (int port = 0; port < PORTS; port++) begin
        if (head_take[port]) stored[head_id[port*(WALK_W+1)+:WALK_W+1]] <= 1'b0;
      end

      for (int port = 0; port < PORTS; port++) begin
        if (m_mem_valid[port] && m_mem_ready[port]) begin
          automatic logic [TAG_W-1:0] tag = m_mem_tag[port*TAG_W+:TAG_W];
          automatic int walk = int'(tag[1+:WALK_W]);
          automatic int unsigned half = 32'(tag[0]);
          automatic longint unsigned line = 64'(m_mem_line[port*LINE_W+:LINE_W]);
          assert (open[walk] && wanted[walk][half])
          else
            $error(
                "kn_loc_walk_sample_chk: sample read of half %0d for walk %0d unasked", half, walk
            );
          assert (line == ((line_of[walk] + half) & LINE_MASK))
          else
            $error(
                "kn_loc_walk_sample_chk: half %0d of walk %0d reads line %h, not %h",
                half,
                walk,
                line,
                (line_of[walk] + half) & LINE_MASK
            );
          wanted[walk][half] <= 1'b0;
          sent++;
        end
      end

      if (s_fill_valid) begin
        automatic int walk = int'(s_fill_tag[1+:WALK_W]);
        automatic int half = int'(s_fill_tag[0]);
        assert (open[walk] && !wanted[walk][half] && !returned[walk][half])
        else
          $error(
              "kn_loc_walk_sample_chk: line of half %0d for walk %0d with no read out", half, walk
          );
        returned[walk][half] <= 1'b1;
      end

      if (m_cmp_valid) begin
        assert (open[m_cmp_walk] && wanted[m_cmp_walk] == 2'b00 &&
                returned[m_cmp_walk] == needed[m_cmp_walk])
        else $error("kn_loc_walk_sample_chk: sample of walk %0d without its lines", m_cmp_walk);
        open[m_cmp_walk] <= 1'b0;
      end

      unsent <= unsent + added - sent;
    end
  end

  // Busy follows the issue side one cycle late
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && !busy |-> $past(unsent) == 0)
  else $error("kn_loc_walk_sample_chk: not busy with sample reads to send");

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

bind kn_loc_walk_sample kn_loc_walk_sample_chk #(
    .WALKS (WALKS),
    .WALK_W(WALK_W)
) sample_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .base        (base_reg),
    .shift       (shift_reg),
    .s_req_valid (s_req_valid),
    .s_req_ready (s_req_ready),
    .s_req_walk  (s_req_walk),
    .s_req_row   (s_req_row),
    .m_mem_valid (m_mem_valid),
    .m_mem_ready (m_mem_ready),
    .m_mem_line  (m_mem_line),
    .m_mem_tag   (m_mem_tag),
    .s_fill_valid(s_fill_valid),
    .s_fill_tag  (s_fill_tag),
    .m_cmp_valid (m_cmp_valid),
    .m_cmp_walk  (m_cmp_walk),
    .push_valid  (i5_valid_reg),
    .push_id     (i5_id_reg),
    .head_take   (head_take),
    .head_id     (head_id),
    .stall       (stall_reg),
    .busy        (busy)
);

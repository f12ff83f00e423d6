`include "kn_defs.vh"

// Checkers of the result writer: epoch ownership, release order, completion
// slots, the context table and the write queues
module kn_ret_chk #(
    parameter EPOCHS = 128,
    parameter EW     = 7
) (
    input                            clk,
    input                            rst_n,
    input                            alloc_fire,
    input [                     3:0] alloc_ring,
    input [                  EW-1:0] alloc_epoch,
    input                            retire_fire,
    input [                     3:0] retire_ring,
    input [                  EW-1:0] retire_epoch,
    input [              EPOCHS-1:0] allocated,
    input [                    15:0] ring_credit,
    input                            s_alloc_valid,
    input                            s_alloc_ready,
    input [                     3:0] s_alloc_ring,
    input [               16*16-1:0] cpl_prod,
    input [               16*16-1:0] cpl_cons,
    input [                16*4-1:0] cpl_size_log2,
    input [                    15:0] ring_clear,
    input                            m_wr_valid,
    input                            m_wr_ready,
    input [                   351:0] m_wr_payload,
    input                            cpl_issue,
    input [                     3:0] cpl_issue_ring,
    input                            cpl_ack,
    input [                     3:0] cpl_ack_ring
);

  // Allocation takes a free epoch and only with credit
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> !allocated[alloc_epoch])
  else $error("kn_ret_chk: epoch %0d allocated twice", alloc_epoch);

  assert property (@(posedge clk) disable iff (!rst_n) s_alloc_ready && s_alloc_valid |->
                   ring_credit[s_alloc_ring])
  else $error("kn_ret_chk: allocation without completion credit");

  // An epoch is released once
  assert property (@(posedge clk) disable iff (!rst_n) retire_fire |-> allocated[retire_epoch])
  else $error("kn_ret_chk: epoch %0d released while free", retire_epoch);


  // Release order per ring equals allocation order
  logic [EW-1:0] order[16][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (order[q]) order[q].delete();
    end else begin
      if (retire_fire) begin
        assert (order[retire_ring].size() != 0 && order[retire_ring][0] == retire_epoch)
        else
          $error("kn_ret_chk: ring %0d released epoch %0d out of order", retire_ring, retire_epoch);
        if (order[retire_ring].size() != 0) void'(order[retire_ring].pop_front());
      end
      if (alloc_fire) order[alloc_ring].push_back(alloc_epoch);
    end
  end

  // One completion record in flight per ring
  logic [15:0] record_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      record_open <= '0;
    end else begin
      if (cpl_ack) begin
        assert (record_open[cpl_ack_ring])
        else
          $error("kn_ret_chk: ring %0d completion response with no record in flight", cpl_ack_ring);
        record_open[cpl_ack_ring] <= 1'b0;
      end
      if (cpl_issue) begin
        assert (!record_open[cpl_issue_ring] || (cpl_ack && cpl_ack_ring == cpl_issue_ring))
        else
          $error(
              "kn_ret_chk: ring %0d issued a completion record before the previous response",
              cpl_issue_ring
          );
        record_open[cpl_issue_ring] <= 1'b1;
      end
    end
  end

  // CPL_PROD never passes CPL_CONS plus the completion ring size
  for (genvar q = 0; q < 16; q++) begin : g_ring
    wire [15:0] unread = cpl_prod[q*16+:16] - cpl_cons[q*16+:16];
    assert property (@(posedge clk) disable iff (!rst_n || ring_clear[q])
                     {1'b0, unread} <= (17'd1 << cpl_size_log2[q*4+:4]))
    else $error("kn_ret_chk: ring %0d CPL_PROD passed CPL_CONS plus the ring size", q);
  end

  // The write port keeps its offer
  kn_hs_chk #(
      .WIDTH(352)
  ) write_port (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_wr_valid),
      .ready(m_wr_ready),
      .data (m_wr_payload)
  );

endmodule

// Context table against a shadow copy, queue space and setup order
module kn_ret_place_chk #(
    parameter TABLE_AW  = 11,
    parameter ENTRY_W   = 44,
    parameter EW        = 7,
    parameter SUM_DEPTH = 8,
    parameter REC_DEPTH = 8,
    parameter LOC_DEPTH = 8
) (
    input                                    clk,
    input                                    rst_n,
    input                                    table_wen,
    input [                    TABLE_AW-1:0] table_waddr,
    input [                     ENTRY_W-1:0] table_wdata,
    input                                    b_valid,
    input                                    b_table,
    input [                    TABLE_AW-1:0] b_row,
    input                                    b_failed,
    input                                    c_valid,
    input                                    c_table,
    input [                    TABLE_AW-1:0] c_row,
    input [                     ENTRY_W-2:0] c_counts,
    input [                            15:0] c_own_positions,
    input                                    c_own_write,
    input                                    a_fire,
    input [                          EW-1:0] a_epoch,
    input                                    area_valid,
    input [                          EW-1:0] area_epoch,
    input                                    sum_push,
    input [         $clog2(SUM_DEPTH+1)-1:0] sum_queued,
    input                                    rec_push,
    input [         $clog2(REC_DEPTH+1)-1:0] rec_queued,
    input                                    loc_push,
    input [         $clog2(LOC_DEPTH+1)-1:0] loc_queued,
    input                                    select_rec,
    input                                    select_work,
    input                                    select_locate,
    input [                            15:0] select_positions
);

  // The failed bit seen in stage B equals the last one written before it; a
  // write in the same cycle comes first, because stage B forwards it. The
  // counts left in stage C are the last ones written plus the item's own. A
  // row not written since reset reads as zero.
  logic [ENTRY_W-1:0] shadow[logic [TABLE_AW-1:0]];
  localparam SMEMS_W = 16;
  localparam RESERVED_W = ENTRY_W - 1 - SMEMS_W;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      if (b_valid && b_table) begin
        automatic logic expected = 1'b0;
        if (table_wen && (table_waddr == b_row)) expected = table_wdata[ENTRY_W-1];
        else if (shadow.exists(b_row)) expected = shadow[b_row][ENTRY_W-1];
        assert (b_failed == expected)
        else
          $error(
              "kn_ret_place_chk: row %0d read failed bit %b, last written %b",
              b_row,
              b_failed,
              expected
          );
      end
      if (c_valid && c_table) begin
        automatic logic [ENTRY_W-1:0] last = shadow.exists(c_row) ? shadow[c_row] : '0;
        automatic
        logic [RESERVED_W-1:0]
        reserved = last[SMEMS_W+:RESERVED_W] + RESERVED_W'(c_own_positions);
        automatic logic [SMEMS_W-1:0] smems = last[SMEMS_W-1:0] + SMEMS_W'(c_own_write);
        assert (c_counts == {reserved, smems})
        else
          $error(
              "kn_ret_place_chk: row %0d counts %h after the item, expected %h",
              c_row,
              c_counts,
              {
                reserved, smems
              }
          );
      end
      if (table_wen) shadow[table_waddr] = table_wdata;
    end
  end

  // No item of an epoch enters in the cycle of the epoch's setup
  assert property (@(posedge clk) disable iff (!rst_n) area_valid |-> !($past(
      a_fire, 2
  ) && ($past(
      a_epoch, 2
  ) == area_epoch)))
  else $error("kn_ret_place_chk: epoch %0d had an item in the cycle of its setup", area_epoch);

  // The space checks leave room for every push
  assert property (@(posedge clk) disable iff (!rst_n) sum_push |-> sum_queued < SUM_DEPTH)
  else $error("kn_ret_place_chk: summary pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) rec_push |-> rec_queued < REC_DEPTH)
  else $error("kn_ret_place_chk: record pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) loc_push |-> loc_queued < LOC_DEPTH)
  else $error("kn_ret_place_chk: locate work pushed into a full queue");
  // A record's locate work flag, found as its slot was loaded, still holds
  // when it is selected
  assert property (@(posedge clk) disable iff (!rst_n)
                   select_rec |-> select_work == (select_locate && select_positions != 0))
  else $error("kn_ret_place_chk: record selected with a stale locate work flag");
endmodule

// Locate work balance: outstanding counts stay in range, pushes find room,
// and every cluster's stream keeps its offer
module kn_ret_loc_chk #(
    parameter CLUSTERS      = 4,
    parameter WORK_W        = 150,
    parameter OUTSTANDING_W = 20
) (
    input                              clk,
    input                              rst_n,
    input [              CLUSTERS-1:0] hand,
    input [              CLUSTERS-1:0] room,
    input [              CLUSTERS-1:0] done,
    input [       `KN_LOC_COUNT_W-1:0] head_count,
    input [CLUSTERS*`KN_LOC_COUNT_W-1:0] adding,
    input [CLUSTERS*OUTSTANDING_W-1:0] outstanding,
    input [              CLUSTERS-1:0] m_valid,
    input [              CLUSTERS-1:0] m_ready,
    input [       CLUSTERS*WORK_W-1:0] m_work
);
  for (genvar c = 0; c < CLUSTERS; c++) begin : g_cluster
    wire [OUTSTANDING_W-1:0] count = outstanding[c*OUTSTANDING_W+:OUTSTANDING_W];
    wire [`KN_LOC_COUNT_W-1:0] add = adding[c*`KN_LOC_COUNT_W+:`KN_LOC_COUNT_W];
    // A finished walk never takes a count below zero
    assert property (@(posedge clk) disable iff (!rst_n) done[c] |-> {1'b0, count} + add != 0)
    else $error("kn_ret_loc_chk: cluster %0d finished a walk with none outstanding", c);
    // A handoff never wraps the count
    assert property (@(posedge clk) disable iff (!rst_n)
                     ({1'b0, count} + add) < (1 << OUTSTANDING_W))
    else $error("kn_ret_loc_chk: cluster %0d outstanding count overflows", c);
    // Work goes only to a queue with room, and has at least one walk
    assert property (@(posedge clk) disable iff (!rst_n) hand[c] |-> room[c] && head_count != 0)
    else $error("kn_ret_loc_chk: cluster %0d handed work without room or walks", c);
    kn_hs_chk #(
        .WIDTH(WORK_W)
    ) locate_work (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(m_valid[c]),
        .ready(m_ready[c]),
        .data (m_work[c*WORK_W+:WORK_W])
    );
  end
  // One cluster at most takes the head
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hand))
  else $error("kn_ret_loc_chk: locate work handed to two clusters");
endmodule
// Epoch pending sums never go below zero, a response or a dropped position
// always finds something pending, and responses come only for set-up epochs.
// The sums are kept here as the flop table of the design once held them:
// slots taken as stage C writes them, and responses and dropped positions a
// cycle after their events, from minus the reads at setup. The settled bits
// must agree with them.
module kn_ret_epoch_chk #(
    parameter EPOCHS    = 128,
    parameter EW        = 7,
    parameter PENDING_W = 28,
    parameter DROP_W    = 4
) (
    input                   clk,
    input                   rst_n,
    input [     EPOCHS-1:0] allocated,
    input [     EPOCHS-1:0] settled,
    input                   alloc_fire,
    input [         EW-1:0] alloc_epoch,
    input                   setup_valid,
    input [         EW-1:0] setup_epoch,
    input [           12:0] setup_reads,
    input                   record_write,
    input [         EW-1:0] record_epoch,
    input [PENDING_W-2:0] record_taken,
    input                   drop_valid,
    input [         EW-1:0] drop_epoch,
    input                   ack_valid,
    input [         EW-1:0] ack_epoch,
    input [     DROP_W-1:0] drops_queued
);
  logic [EPOCHS-1:0] setup_seen;
  logic [PENDING_W-1:0] records[EPOCHS];
  logic [PENDING_W-1:0] done[EPOCHS];
  logic [EPOCHS-1:0] drop_hot;
  logic [EPOCHS-1:0] ack_hot;
  wire [EPOCHS-1:0] open = allocated & setup_seen;
  wire [EPOCHS-1:0] hold = setup_valid ? (EPOCHS'(1) << setup_epoch) : '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      setup_seen <= '0;
      drop_hot <= '0;
      ack_hot <= '0;
      for (int e = 0; e < EPOCHS; e++) begin
        records[e] <= '0;
        done[e] <= '0;
      end
    end else begin
      drop_hot <= drop_valid ? (EPOCHS'(1) << drop_epoch) : '0;
      ack_hot <= ack_valid ? (EPOCHS'(1) << ack_epoch) : '0;
      if (alloc_fire) setup_seen[alloc_epoch] <= 1'b0;
      if (setup_valid) setup_seen[setup_epoch] <= 1'b1;
      if (record_write) records[record_epoch] <= {1'b0, record_taken};
      for (int e = 0; e < EPOCHS; e++) begin
        if (hold[e]) begin
          records[e] <= '0;
          done[e] <= '0 - PENDING_W'(setup_reads);
        end else begin
          done[e] <= done[e] + PENDING_W'(drop_hot[e]) + PENDING_W'(ack_hot[e]);
        end
      end
    end
  end

  // A response before the setup would be counted after the setup loads the
  // count, and the epoch could complete a read early
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid |-> open[ack_epoch])
  else $error("kn_ret_epoch_chk: write response for an epoch not set up");

  // Every data write acknowledged was counted
  assert property (@(posedge clk) disable iff (!rst_n)
                   ack_valid |-> records[ack_epoch] != done[ack_epoch])
  else $error("kn_ret_chk: write acknowledged for epoch %0d with none pending", ack_epoch);

  for (genvar e = 0; e < EPOCHS; e++) begin : g_epoch
    wire [PENDING_W-1:0] count = records[e] - done[e];
    assert property (@(posedge clk) disable iff (!rst_n) open[e] |-> !count[PENDING_W-1])
    else $error("kn_ret_epoch_chk: epoch %0d pending sum below zero", e);
    assert property (@(posedge clk) disable iff (!rst_n)
                     open[e] && !hold[e] |-> count >= drop_hot[e] + ack_hot[e])
    else $error("kn_ret_epoch_chk: epoch %0d response or drop with nothing pending", e);
    assert property (@(posedge clk) disable iff (!rst_n) settled[e] && open[e] |-> count == 0)
    else $error("kn_ret_epoch_chk: epoch %0d settled with work pending", e);
    assert property (@(posedge clk) disable iff (!rst_n)
                     (open[e] && count == 0 && drops_queued == 0) [* 6] |-> settled[e])
    else $error("kn_ret_epoch_chk: epoch %0d not settled with nothing pending", e);
  end
endmodule
// Position channel: the sender holds its offer, the write queue has room
module kn_ret_pos_chk #(
    parameter POS_DEPTH = 8
) (
    input                           clk,
    input                           rst_n,
    input                           s_pos_valid,
    input                           s_pos_ready,
    input [                  289:0] s_pos_payload,
    input                           pos_push,
    input [$clog2(POS_DEPTH+1)-1:0] pos_queued
);

  kn_hs_chk #(
      .WIDTH(290)
  ) positions (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_pos_valid),
      .ready(s_pos_ready),
      .data (s_pos_payload)
  );

  assert property (@(posedge clk) disable iff (!rst_n) pos_push |-> pos_queued < POS_DEPTH)
  else $error("kn_ret_pos_chk: position pushed into a full queue");

endmodule

bind kn_ret_place kn_ret_place_chk #(
    .TABLE_AW (TABLE_AW),
    .ENTRY_W  (ENTRY_W),
    .EW       (EW),
    .SUM_DEPTH(SUM_DEPTH),
    .REC_DEPTH(REC_DEPTH),
    .LOC_DEPTH(LOC_DEPTH)
) place_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .table_wen      (table_wen),
    .table_waddr    (table_waddr),
    .table_wdata    (table_wdata),
    .b_valid        (b_valid_reg),
    .b_table        (b_table_reg),
    .b_row          (b_row_reg),
    .b_failed       (b_failed),
    .c_valid        (c_valid_reg),
    .c_table        (c_table_reg),
    .c_row          (c_row_reg),
    .c_counts       (c_counts_next),
    .c_own_positions(c_rec_valid_reg ? c_positions_reg : 16'd0),
    .c_own_write    (c_rec_valid_reg),
    .a_fire         (select_fire),
    .a_epoch        (select_epoch[EW-1:0]),
    .area_valid     (area_valid),
    .area_epoch     (area_epoch),
    .sum_push       (m_sum_valid),
    .sum_queued     (sum_queued),
    .rec_push       (m_rec_valid),
    .rec_queued     (rec_queued),
    .loc_push       (c_loc_valid_reg),
    .loc_queued     (loc_queued),
    .select_rec     (select_rec),
    .select_work    (select_work),
    .select_locate  (locate_reg[select_epoch[EW-1:0]]),
    .select_positions(select_data[`KN_SREC_POSITIONS])
);

bind kn_ret_pos kn_ret_pos_chk #(
    .POS_DEPTH(POS_DEPTH)
) pos_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_pos_valid  (s_pos_valid),
    .s_pos_ready  (s_pos_ready),
    .s_pos_payload({s_pos_epoch, s_pos_slot, s_pos_data}),
    .pos_push     (m_pos_valid),
    .pos_queued   (pos_queued)
);
bind kn_ret_loc kn_ret_loc_chk #(
    .CLUSTERS     (CLUSTERS),
    .WORK_W       (WORK_W),
    .OUTSTANDING_W(OUTSTANDING_W)
) loc_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .hand       (hand),
    .room       (room),
    .done       (done_reg),
    .head_count (head_count),
    .adding     (adding),
    .outstanding(outstanding),
    .m_valid    (m_valid),
    .m_ready    (m_ready),
    .m_work     (m_work)
);
bind kn_ret kn_ret_epoch_chk #(
    .EPOCHS   (EPOCHS),
    .EW       (EW),
    .PENDING_W(REC_W + 1),
    .DROP_W   ($clog2(POS_DEPTH + 1))
) epoch_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .allocated   (allocated),
    .settled     (settled),
    .alloc_fire  (alloc_fire),
    .alloc_epoch (alloc_epoch),
    .setup_valid (ep_fire),
    .setup_epoch (ep_epoch),
    .setup_reads (ep_reads),
    .record_write(place.c_rec_valid_reg),
    .record_epoch(place.c_room_epoch_reg),
    .record_taken(place.c_taken_reg),
    .drop_valid  (pos_event_valid && pos_event_dropped),
    .drop_epoch  (pos_event_epoch),
    .ack_valid   (ack1_data),
    .ack_epoch   (ack1_epoch_reg),
    .drops_queued(drops_queued)
);

// Room rows take one write a cycle, and dropped positions always find room
module kn_ret_room_chk (
    input clk,
    input rst_n,
    input start_valid,
    input write_valid
);
  assert property (@(posedge clk) disable iff (!rst_n) !(start_valid && write_valid))
  else $error("kn_ret_room_chk: room row setup in the cycle of a record write");
endmodule

bind kn_ret_room kn_ret_room_chk room_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .start_valid(start_valid),
    .write_valid(write_valid)
);

module kn_ret_drop_chk (
    input clk,
    input rst_n,
    input push,
    input ready
);
  assert property (@(posedge clk) disable iff (!rst_n) push |-> ready)
  else $error("kn_ret_drop_chk: dropped position pushed into a full queue");
endmodule

bind kn_ret_epoch kn_ret_drop_chk drop_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (pos_valid && pos_dropped),
    .ready(drop_ready)
);

// Count updates against the epochs they belong to. A setup of an epoch finds
// no update or dropped position of the epoch's previous batch still on its
// way, since the new batch's count would start from it. An update that
// settles its epoch did not read the epoch's room row in a cycle when stage C
// wrote it, because that read returns the row before the reservation.
module kn_ret_count_chk #(
    parameter EPOCHS = 128,
    parameter EW     = 7
) (
    input          clk,
    input          rst_n,
    input          setup_valid,
    input [EW-1:0] setup_epoch,
    input          count_valid,
    input [EW-1:0] count_epoch,
    input          c1_valid,
    input [EW-1:0] c1_epoch,
    input          c2_valid,
    input [EW-1:0] c2_epoch,
    input          c2_settles,
    input          drop_push,
    input [EW-1:0] drop_push_epoch,
    input          drop_take,
    input [EW-1:0] drop_take_epoch,
    input          row_write,
    input [EW-1:0] row_epoch
);
  int queued[EPOCHS];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (queued[e]) queued[e] <= 0;
    end else begin
      for (int e = 0; e < EPOCHS; e++) begin
        queued[e] <= queued[e] + int'(drop_push && drop_push_epoch == EW'(e)) -
            int'(drop_take && drop_take_epoch == EW'(e));
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) setup_valid |->
                   !(count_valid && count_epoch == setup_epoch) &&
                   !(c1_valid && c1_epoch == setup_epoch) && !(c2_valid && c2_epoch == setup_epoch)
                   && queued[setup_epoch] == 0)
  else $error("kn_ret_count_chk: epoch %0d set up with a count update of its last batch in flight",
              setup_epoch);

  assert property (@(posedge clk) disable iff (!rst_n) c2_valid && c2_settles |->
                   !($past(row_write, 2) && $past(row_epoch, 2) == c2_epoch))
  else $error("kn_ret_count_chk: epoch %0d settled on a room row read as stage C wrote it",
              c2_epoch);
endmodule

bind kn_ret kn_ret_count_chk #(
    .EPOCHS(EPOCHS),
    .EW    (EW)
) count_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .setup_valid    (ep_fire),
    .setup_epoch    (ep_epoch),
    .count_valid    (count_valid),
    .count_epoch    (count_epoch),
    .c1_valid       (epochs.c1_valid_reg),
    .c1_epoch       (epochs.c1_epoch_reg),
    .c2_valid       (epochs.c2_valid_reg),
    .c2_epoch       (epochs.c2_epoch_reg),
    .c2_settles     (epochs.c2_done_reg == epochs.c2_owed_reg),
    .drop_push      (pos_event_valid && pos_event_dropped),
    .drop_push_epoch(pos_event_epoch),
    .drop_take      (epochs.take_drop),
    .drop_take_epoch(epochs.drop_epoch),
    .row_write      (place.c_rec_valid_reg),
    .row_epoch      (place.c_room_epoch_reg)
);

// Checker bound to kn_ret: epoch ownership, release order and completion slots
module kn_ret_chk #(
    parameter EPOCHS = 128,
    parameter EW     = 7
) (
    input              clk,
    input              rst_n,
    input              alloc_fire,
    input [       3:0] alloc_ring,
    input [    EW-1:0] alloc_epoch,
    input              retire_fire,
    input [       3:0] retire_ring,
    input [    EW-1:0] retire_epoch,
    input [EPOCHS-1:0] allocated,
    input [      15:0] ring_credit,
    input              s_alloc_valid,
    input              s_alloc_ready,
    input [       3:0] s_alloc_ring,
    input [ 16*16-1:0] cpl_prod,
    input [ 16*16-1:0] cpl_cons,
    input [  16*4-1:0] cpl_size_log2,
    input [      15:0] ring_clear,
    input              m_wr_valid,
    input              m_wr_ready,
    input [     351:0] m_wr_payload,
    input              ack_data,
    input [    EW-1:0] ack_epoch,
    input              ack_pending_zero,
    input              cpl_issue,
    input [       3:0] cpl_issue_ring,
    input              cpl_ack,
    input [       3:0] cpl_ack_ring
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

  // Every data write acknowledged was counted
  assert property (@(posedge clk) disable iff (!rst_n) ack_data |-> !ack_pending_zero)
  else $error("kn_ret_chk: write acknowledged for epoch %0d with none pending", ack_epoch);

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

// AXI protocol checkers for the five engine interfaces

// VALID held and payload stable until READY
module tb_chk_stable #(
    parameter int W = 1,
    parameter string NAME = "channel"
) (
    input logic         clk,
    input logic         rst_n,
    input logic         valid,
    input logic         ready,
    input logic [W-1:0] payload
);
  import tb_pkg::*;

  hold_valid: assert property (@(posedge clk) disable iff (!rst_n)
      valid && !ready |=> valid)
    else fail($sformatf("%s: VALID dropped before READY", NAME));

  hold_payload: assert property (@(posedge clk) disable iff (!rst_n)
      valid && !ready |=> $stable(payload))
    else fail($sformatf("%s: payload changed before READY", NAME));
endmodule

// No VALID or READY output high while rst_n is low. The strict form also
// checks the first cycle of reset, which a plain synchronous reset misses.
module tb_chk_reset_quiet #(
    parameter int N = 1,
    parameter string NAME = "outputs"
) (
    input logic         clk,
    input logic         rst_n,
    input logic         strict,
    input logic [N-1:0] signals
);
  import tb_pkg::*;
  logic rst_n_past = 1'b1;
  always @(posedge clk) rst_n_past <= rst_n;

  always @(posedge clk) begin
    if (!rst_n && (strict || !rst_n_past) && signals != '0)
      fail($sformatf("%s: VALID or READY high in reset (0x%0h)", NAME, signals));
  end
endmodule

// Host AXI4 master rules
module tb_chk_host (
    input logic        clk,
    input logic        rst_n,
    input logic        awvalid,
    input logic        awready,
    input logic [63:0] awaddr,
    input logic [7:0]  awid,
    input logic [7:0]  awlen,
    input logic [2:0]  awsize,
    input logic [1:0]  awburst,
    input logic [3:0]  awcache,
    input logic [2:0]  awprot,
    input logic        wvalid,
    input logic        wready,
    input logic        wlast,
    input logic        bvalid,
    input logic        bready,
    input logic [7:0]  bid,
    input logic        arvalid,
    input logic        arready,
    input logic [63:0] araddr,
    input logic [7:0]  arid,
    input logic [7:0]  arlen,
    input logic [2:0]  arsize,
    input logic [1:0]  arburst,
    input logic [3:0]  arcache,
    input logic [2:0]  arprot,
    input logic        rvalid,
    input logic        rready,
    input logic [7:0]  rid,
    input logic        rlast
);
  import tb_pkg::*;

  int writes_open[256];
  int reads_open[256];
  int w_lengths[$];
  bit w_last_q[$];
  int w_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (writes_open[i]) writes_open[i] = 0;
      foreach (reads_open[i]) reads_open[i] = 0;
      w_lengths.delete();
      w_last_q.delete();
      w_beat = 0;
    end else begin
      // Address channels
      if (arvalid && arready) begin
        if (arsize != 3'd5 || arburst != 2'b01 || arcache != 4'b0011 || arprot != 3'b000)
          fail($sformatf("host AR attributes size %0d burst %0d cache %0h prot %0h", arsize,
                         arburst, arcache, arprot));
        if (arlen > 8'd15) fail($sformatf("host AR burst of %0d beats", arlen + 1));
        if (araddr[4:0] != 0) fail($sformatf("host AR address 0x%016h not beat aligned", araddr));
        if ({20'd0, araddr[11:0]} + 32 * (arlen + 1) > 4096)
          fail($sformatf("host AR burst at 0x%016h of %0d beats crosses 4 KB", araddr,
                         arlen + 1));
        if ({20'd0, araddr[11:0]} + 32 * (arlen + 1) == 4096) cover_host_burst_to_4k++;
        reads_open[arid]++;
      end
      if (awvalid && awready) begin
        if (awsize != 3'd5 || awburst != 2'b01 || awcache != 4'b0011 || awprot != 3'b000)
          fail($sformatf("host AW attributes size %0d burst %0d cache %0h prot %0h", awsize,
                         awburst, awcache, awprot));
        if (awlen != 0) fail($sformatf("host AW burst of %0d beats, writes are single beats",
                                       awlen + 1));
        if (awaddr[4:0] != 0) fail($sformatf("host AW address 0x%016h not beat aligned", awaddr));
        if ({20'd0, awaddr[11:0]} + 32 * (awlen + 1) > 4096)
          fail($sformatf("host AW burst at 0x%016h crosses 4 KB", awaddr));
        w_lengths.push_back(awlen + 1);
        writes_open[awid]++;
      end

      // WLAST on the last beat of each burst; data may lead its address
      if (wvalid && wready) w_last_q.push_back(wlast);
      while (w_lengths.size() > 0 && w_last_q.size() > 0) begin
        bit last;
        last = w_last_q.pop_front();
        w_beat++;
        if (last != (w_beat == w_lengths[0]))
          fail($sformatf("host WLAST %0d on beat %0d of %0d", last, w_beat, w_lengths[0]));
        if (w_beat == w_lengths[0]) begin
          void'(w_lengths.pop_front());
          w_beat = 0;
        end
      end

      if (rvalid && !rready) cover_host_rready_low++;
      if (bvalid && !bready) cover_host_bready_low++;

      // Responses only for IDs with something outstanding
      if (bvalid && bready) begin
        if (writes_open[bid] == 0) fail($sformatf("host B for ID %0d with no write open", bid));
        else writes_open[bid]--;
      end
      if (rvalid && rready && rlast) begin
        if (reads_open[rid] == 0) fail($sformatf("host R for ID %0d with no read open", rid));
        else reads_open[rid]--;
      end
    end
  end
endmodule

// DRAM port rules
module tb_chk_dram #(
    parameter int PORT = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        arvalid,
    input logic        arready,
    input logic [39:0] araddr,
    input logic [7:0]  arid,
    input logic [7:0]  arlen,
    input logic [2:0]  arsize,
    input logic [1:0]  arburst,
    input logic        rvalid,
    input logic        rready,
    input logic [7:0]  rid,
    input logic        rlast
);
  import tb_pkg::*;

  int open_by_id[256];
  int open_total;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (open_by_id[i]) open_by_id[i] = 0;
      open_total = 0;
    end else begin
      if (rvalid && !rready) cover_dram_rready_low++;
      if (rvalid && rready) begin
        if (!rlast) fail($sformatf("DRAM port %0d R without RLAST", PORT));
        if (open_by_id[rid] == 0)
          fail($sformatf("DRAM port %0d R for ID %0d with no read open", PORT, rid));
        else begin
          open_by_id[rid]--;
          open_total--;
        end
      end
      if (arvalid && arready) begin
        if (arlen != 0 || arsize != 3'd6 || arburst != 2'b01)
          fail($sformatf("DRAM port %0d AR len %0d size %0d burst %0d", PORT, arlen, arsize,
                         arburst));
        if (araddr[5:0] != 0)
          fail($sformatf("DRAM port %0d AR address 0x%010h not line aligned", PORT, araddr));
        open_by_id[arid]++;
        open_total++;
        if (open_by_id[arid] == 2) cover_dram_two_open++;
        if (open_by_id[arid] > 2)
          fail($sformatf("DRAM port %0d ID %0d has %0d reads open", PORT, arid,
                         open_by_id[arid]));
        if (open_total > 512)
          fail($sformatf("DRAM port %0d has %0d reads open", PORT, open_total));
        if (open_total > cover_dram_max_open) cover_dram_max_open = open_total;
      end
    end
  end
endmodule

// AXI4-Lite slave responses only for accepted requests
module tb_chk_axil (
    input logic clk,
    input logic rst_n,
    input logic awvalid,
    input logic awready,
    input logic wvalid,
    input logic wready,
    input logic bvalid,
    input logic bready,
    input logic arvalid,
    input logic arready,
    input logic rvalid,
    input logic rready
);
  import tb_pkg::*;

  int aw_open;
  int w_open;
  int ar_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_open = 0;
      w_open = 0;
      ar_open = 0;
    end else begin
      if (awvalid && awready) aw_open++;
      if (wvalid && wready) w_open++;
      if (arvalid && arready) ar_open++;
      if (bvalid && bready) begin
        if (aw_open == 0 || w_open == 0) fail("AXI-Lite B with no write accepted");
        else begin
          aw_open--;
          w_open--;
        end
      end
      if (rvalid && rready) begin
        if (ar_open == 0) fail("AXI-Lite R with no read accepted");
        else ar_open--;
      end
    end
  end
endmodule

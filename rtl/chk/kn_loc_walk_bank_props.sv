`include "kn_defs.vh"

// Proof properties of kn_loc_walk_bank, as concurrent assertions: one
// request out per walk, and every walk started ends exactly once
module kn_loc_walk_bank_props #(
    parameter SLOTS  = 256,
    parameter SLOT_W = $clog2(SLOTS)
) (
    input                      clk,
    input                      rst_n,
    input                      s_ans_valid,
    input [        SLOT_W-1:0] s_ans_walk,
    input                      s_smp_valid,
    input [        SLOT_W-1:0] s_smp_walk,
    input                      s_start_valid,
    input                      s_start_ready,
    input [   `KN_EPOCH_W-1:0] s_start_epoch,
    input [`KN_READ_IDX_W-1:0] s_start_read,
    input [ `KN_REC_IDX_W-1:0] s_start_slot,
    input                      m_lf_valid,
    input                      m_lf_ready,
    input [        SLOT_W-1:0] m_lf_walk,
    input                      m_smp_valid,
    input                      m_smp_ready,
    input [        SLOT_W-1:0] m_smp_walk,
    input                      m_done_valid,
    input                      m_done_ready,
    input [   `KN_EPOCH_W-1:0] m_done_epoch,
    input [`KN_READ_IDX_W-1:0] m_done_read,
    input [ `KN_REC_IDX_W-1:0] m_done_slot,
    input                      busy
);

  localparam KEY_W = `KN_EPOCH_W + `KN_READ_IDX_W + `KN_REC_IDX_W;

  wire lf_fire = m_lf_valid && m_lf_ready;
  wire smp_fire = m_smp_valid && m_smp_ready;
  wire start_fire = s_start_valid && s_start_ready;
  wire done_fire = m_done_valid && m_done_ready;
  wire [KEY_W-1:0] start_key = {s_start_epoch, s_start_read, s_start_slot};
  wire [KEY_W-1:0] done_key = {m_done_epoch, m_done_read, m_done_slot};

  logic [SLOTS-1:0] lf_out;
  logic [SLOTS-1:0] smp_out;
  int unsigned open_walks;
  int unsigned open_count[logic [KEY_W-1:0]];
  logic done_owed;

  always @* done_owed = open_count.exists(done_key) && open_count[done_key] != 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      lf_out     <= '0;
      smp_out    <= '0;
      open_walks <= 0;
      open_count.delete();
    end else begin
      if (lf_fire) lf_out[m_lf_walk] <= 1'b1;
      if (s_ans_valid && !(lf_fire && m_lf_walk == s_ans_walk)) lf_out[s_ans_walk] <= 1'b0;
      if (smp_fire) smp_out[m_smp_walk] <= 1'b1;
      if (s_smp_valid && !(smp_fire && m_smp_walk == s_smp_walk)) smp_out[s_smp_walk] <= 1'b0;
      open_walks <= open_walks + 32'(start_fire) - 32'(done_fire);
      if (done_fire && done_owed) open_count[done_key] = open_count[done_key] - 1;
      if (start_fire) begin
        if (open_count.exists(start_key)) open_count[start_key] = open_count[start_key] + 1;
        else open_count[start_key] = 1;
      end
    end
  end

  // One request out per walk
  assert property (@(posedge clk) disable iff (!rst_n) lf_fire |->
                   !lf_out[m_lf_walk] && !smp_out[m_lf_walk])
  else $error("kn_loc_walk_bank_props: LF step of walk %0d with a request out", m_lf_walk);

  assert property (@(posedge clk) disable iff (!rst_n) smp_fire |->
                   !lf_out[m_smp_walk] && !smp_out[m_smp_walk] &&
                   !(lf_fire && m_lf_walk == m_smp_walk))
  else $error("kn_loc_walk_bank_props: sample read of walk %0d with a request out", m_smp_walk);

  // Answers only for requests out
  assert property (@(posedge clk) disable iff (!rst_n) s_ans_valid |-> lf_out[s_ans_walk])
  else $error("kn_loc_walk_bank_props: LF answer for walk %0d with none out", s_ans_walk);

  assert property (@(posedge clk) disable iff (!rst_n) s_smp_valid |-> smp_out[s_smp_walk])
  else $error("kn_loc_walk_bank_props: sample for walk %0d with none out", s_smp_walk);

  // Every walk ends once, with the fields it started with
  assert property (@(posedge clk) disable iff (!rst_n) done_fire |-> done_owed)
  else $error("kn_loc_walk_bank_props: finished walk %h was not started or ended twice", done_key);

  assert property (@(posedge clk) disable iff (!rst_n) open_walks <= SLOTS)
  else $error("kn_loc_walk_bank_props: %0d walks open in %0d slots", open_walks, SLOTS);

  assert property (@(posedge clk) disable iff (!rst_n) !busy |->
                   open_walks == 0 && lf_out == '0 && smp_out == '0)
  else $error("kn_loc_walk_bank_props: busy low with a walk open");

endmodule

bind kn_loc_walk_bank kn_loc_walk_bank_props #(
    .SLOTS (SLOTS),
    .SLOT_W(SLOT_W)
) walk_bank_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_ans_valid  (s_ans_valid),
    .s_ans_walk   (s_ans_walk),
    .s_smp_valid  (s_smp_valid),
    .s_smp_walk   (s_smp_walk),
    .s_start_valid(s_start_valid),
    .s_start_ready(s_start_ready),
    .s_start_epoch(s_start_epoch),
    .s_start_read (s_start_read),
    .s_start_slot (s_start_slot),
    .m_lf_valid   (m_lf_valid),
    .m_lf_ready   (m_lf_ready),
    .m_lf_walk    (m_lf_walk),
    .m_smp_valid  (m_smp_valid),
    .m_smp_ready  (m_smp_ready),
    .m_smp_walk   (m_smp_walk),
    .m_done_valid (m_done_valid),
    .m_done_ready (m_done_ready),
    .m_done_epoch (m_done_epoch),
    .m_done_read  (m_done_read),
    .m_done_slot  (m_done_slot),
    .busy         (busy)
);

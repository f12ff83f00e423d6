// Read decoder, descriptor stage: field and window checks, epoch setup
`include "kn_defs.vh"

module kn_rdec_check #(
    parameter INFO_W  = `KN_EPOCH_W + `KN_RING_W + `KN_JOB_W + `KN_MINLEN_W + `KN_CAP_W +
        `KN_RESEED_LEN_W + `KN_RESEED_WIDTH_W,
    parameter BATCH_W = INFO_W + `KN_READ_CNT_W + 2 * `KN_HOST_ADDR_W
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [`KN_RINGS*`KN_HOST_ADDR_W-1:0] win_base,
    input  wire [`KN_RINGS*`KN_HOST_ADDR_W-1:0] win_limit,
    // descriptors
    input  wire                                 s_desc_valid,
    output wire                                 s_desc_ready,
    input  wire [               `KN_RING_W-1:0] s_desc_ring,
    input  wire [               `KN_RIDX_W-1:0] s_desc_seq,
    input  wire [              `KN_EPOCH_W-1:0] s_desc_epoch,
    input  wire [               `KN_DESC_W-1:0] s_desc_data,
    input  wire                                 s_desc_error,
    // epoch setup
    output wire                                 m_ep_valid,
    input  wire                                 m_ep_ready,
    output wire [              `KN_EPOCH_W-1:0] m_ep_epoch,
    output wire [               `KN_RING_W-1:0] m_ep_ring,
    output wire [               `KN_RIDX_W-1:0] m_ep_seq,
    output wire [                `KN_TAG_W-1:0] m_ep_tag,
    output wire [           `KN_JOB_BYTE_W-1:0] m_ep_job,
    output wire [           `KN_READ_CNT_W-1:0] m_ep_count,
    output wire [          `KN_HOST_ADDR_W-1:0] m_ep_res_addr,
    output wire [                         31:0] m_ep_res_size,
    output wire [             `KN_STATUS_W-1:0] m_ep_status,
    // good batches: {epoch, ring, job, minlen, cap, re-seed length, re-seed width, count,
    // read address, length address}
    output wire                                 m_batch_valid,
    input  wire                                 m_batch_ready,
    output wire [                  BATCH_W-1:0] m_batch_data,
    // a batch set up with DESC_FAULT or RING_FAULT
    output wire                                 fault_valid,
    output wire [               `KN_RING_W-1:0] fault_ring,
    output wire [             `KN_STATUS_W-1:0] fault_code,
    output wire                                 busy
);

  localparam RING_W = `KN_RING_W;
  localparam ADDR_W = `KN_HOST_ADDR_W;
  localparam EPOCH_W = `KN_EPOCH_W;
  localparam JOB_W = `KN_JOB_W;
  localparam MINLEN_W = `KN_MINLEN_W;
  localparam CAP_W = `KN_CAP_W;
  localparam RESEED_LEN_W = `KN_RESEED_LEN_W;
  localparam RESEED_WIDTH_W = `KN_RESEED_WIDTH_W;
  localparam COUNT_W = `KN_READ_CNT_W;
  localparam BATCH_DEPTH = 4;

  localparam [15:0] MAX_LEN = `KN_MAX_LEN;
  localparam [15:0] MAX_READS = `KN_MAX_READS;
  localparam [15:0] MAX_CAP = 16'd1023;

  // Descriptor check stage
  localparam [2:0] DESC_IDLE = 3'd0;
  localparam [2:0] DESC_FIELDS = 3'd1;
  localparam [2:0] DESC_END = 3'd2;
  localparam [2:0] DESC_WINDOW = 3'd3;
  localparam [2:0] DESC_LIMIT = 3'd4;
  localparam [2:0] DESC_SETUP = 3'd5;
  localparam [2:0] DESC_CARRY = 3'd6;

  reg [2:0] desc_state_reg;
  reg [RING_W-1:0] desc_ring_reg;
  reg [`KN_RIDX_W-1:0] desc_seq_reg;
  reg [EPOCH_W-1:0] desc_epoch_reg;
  reg desc_error_reg;
  reg desc_reserved_reg;
  reg [`KN_JOB_BYTE_W-1:0] desc_type_reg;
  reg [15:0] desc_minlen_reg;
  reg [15:0] desc_count_reg;
  reg [15:0] desc_cap_reg;
  reg [15:0] desc_reseed_len_reg;
  reg [15:0] desc_reseed_width_reg;
  reg [ADDR_W-1:0] desc_read_addr_reg;
  reg [ADDR_W-1:0] desc_len_addr_reg;
  reg [ADDR_W-1:0] desc_res_addr_reg;
  reg [31:0] desc_res_size_reg;
  reg [`KN_TAG_W-1:0] desc_tag_reg;
  reg desc_fault_reg;
  reg [ADDR_W-1:0] desc_win_base_reg;
  reg [ADDR_W-1:0] desc_win_limit_reg;
  reg [32:0] desc_res_low_reg;
  reg desc_high_less_reg;
  reg desc_high_same_reg;
  reg desc_low_less_reg;
  reg [ADDR_W:0] desc_res_end_reg;

  wire desc_accept = s_desc_valid && s_desc_ready;
  wire batch_in_ready;
  wire ep_done = m_ep_valid && m_ep_ready;
  wire ep_fault = desc_fault_reg || desc_error_reg;
  wire ep_error_event = ep_done && ep_fault;

  // Take no descriptor in the reset cycle itself
  reg live_reg;
  always @(posedge clk) begin
    if (!rst_n) live_reg <= 1'b0;
    else live_reg <= 1'b1;
  end

  assign s_desc_ready = live_reg && (desc_state_reg == DESC_IDLE);

  // Re-seeding is off with both fields zero, else both must be in range
  wire reseed_on = (desc_reseed_len_reg != 16'd0);
  wire reseed_bad = (reseed_on != (desc_reseed_width_reg != 16'd0)) ||
      (desc_reseed_len_reg > MAX_LEN);

  // Field rules per job type
  reg fields_bad;
  always @* begin
    fields_bad = desc_reserved_reg || reseed_bad || (desc_type_reg > 8'd2) ||
        (desc_count_reg == 16'd0) || (desc_count_reg > MAX_READS) ||
        (desc_read_addr_reg[4:0] != 5'd0) || (desc_len_addr_reg[4:0] != 5'd0) ||
        (desc_res_addr_reg[4:0] != 5'd0) || (desc_res_size_reg[4:0] != 5'd0) ||
        ({4'd0, desc_res_size_reg[31:4]} < {16'd0, desc_count_reg});
    case (desc_type_reg)
      8'd0:
      if ((desc_minlen_reg != 16'd0) || (desc_cap_reg != 16'd0) || reseed_on) fields_bad = 1'b1;
      8'd1:
      if ((desc_minlen_reg == 16'd0) || (desc_minlen_reg > MAX_LEN) || (desc_cap_reg != 16'd0))
        fields_bad = 1'b1;
      8'd2:
      if ((desc_minlen_reg == 16'd0) || (desc_minlen_reg > MAX_LEN) ||
          (desc_cap_reg == 16'd0) || (desc_cap_reg > MAX_CAP))
        fields_bad = 1'b1;
      default: fields_bad = 1'b1;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_state_reg <= DESC_IDLE;
    end else begin
      case (desc_state_reg)
        DESC_IDLE: if (desc_accept) desc_state_reg <= DESC_FIELDS;
        DESC_FIELDS: desc_state_reg <= DESC_CARRY;
        DESC_CARRY: desc_state_reg <= DESC_END;
        DESC_END: desc_state_reg <= DESC_WINDOW;
        DESC_WINDOW: desc_state_reg <= DESC_LIMIT;
        DESC_LIMIT: desc_state_reg <= DESC_SETUP;
        default: if (ep_done) desc_state_reg <= DESC_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (desc_accept) begin
      desc_ring_reg <= s_desc_ring;
      desc_seq_reg <= s_desc_seq;
      desc_epoch_reg <= s_desc_epoch;
      desc_error_reg <= s_desc_error;
      desc_reserved_reg <= (s_desc_data[`KN_DESC_RSVD0] != 0) || (s_desc_data[`KN_DESC_RSVD2] != 0);
      desc_type_reg <= s_desc_data[`KN_DESC_TYPE];
      desc_minlen_reg <= s_desc_data[`KN_DESC_MINLEN];
      desc_count_reg <= s_desc_data[`KN_DESC_COUNT];
      desc_cap_reg <= s_desc_data[`KN_DESC_CAP];
      desc_reseed_len_reg <= s_desc_data[`KN_DESC_RESEED_LEN];
      desc_reseed_width_reg <= s_desc_data[`KN_DESC_RESEED_WIDTH];
      desc_read_addr_reg <= s_desc_data[`KN_DESC_READ_ADDR];
      desc_len_addr_reg <= s_desc_data[`KN_DESC_LEN_ADDR];
      desc_res_addr_reg <= s_desc_data[`KN_DESC_RES_ADDR];
      desc_res_size_reg <= s_desc_data[`KN_DESC_RES_SIZE];
      desc_tag_reg <= s_desc_data[`KN_DESC_TAG];
    end
    if (desc_state_reg == DESC_FIELDS) begin
      desc_fault_reg         <= fields_bad;
      desc_win_base_reg      <= win_base[desc_ring_reg*ADDR_W+:ADDR_W];
      desc_win_limit_reg     <= win_limit[desc_ring_reg*ADDR_W+:ADDR_W];
      desc_res_low_reg[16:0] <= {1'b0, desc_res_addr_reg[15:0]} + {1'b0, desc_res_size_reg[15:0]};
    end

    // The low word of the area end takes two cycles, a half in each
    if (desc_state_reg == DESC_CARRY) begin
      desc_res_low_reg[32:16] <= {1'b0, desc_res_addr_reg[31:16]} +
          {1'b0, desc_res_size_reg[31:16]} + {16'd0, desc_res_low_reg[16]};
    end

    // Area end and the window compares, each 64-bit operation in two halves
    if (desc_state_reg == DESC_END) begin
      desc_res_end_reg <= {
        {1'b0, desc_res_addr_reg[ADDR_W-1:32]} + {{(ADDR_W - 32) {1'b0}}, desc_res_low_reg[32]},
        desc_res_low_reg[31:0]
      };
      desc_high_less_reg <= (desc_res_addr_reg[ADDR_W-1:32] < desc_win_base_reg[ADDR_W-1:32]);
      desc_high_same_reg <= (desc_res_addr_reg[ADDR_W-1:32] == desc_win_base_reg[ADDR_W-1:32]);
      desc_low_less_reg <= (desc_res_addr_reg[31:0] < desc_win_base_reg[31:0]);
    end
    if (desc_state_reg == DESC_WINDOW) begin
      if (desc_high_less_reg || (desc_high_same_reg && desc_low_less_reg)) desc_fault_reg <= 1'b1;
      desc_high_less_reg <= ({1'b0, desc_win_limit_reg[ADDR_W-1:32]} < desc_res_end_reg[ADDR_W:32]);
      desc_high_same_reg <= ({1'b0, desc_win_limit_reg[ADDR_W-1:32]} == desc_res_end_reg[ADDR_W:32]);
      desc_low_less_reg <= (desc_win_limit_reg[31:0] < desc_res_end_reg[31:0]);
    end
    if (desc_state_reg == DESC_LIMIT) begin
      if (desc_high_less_reg || (desc_high_same_reg && desc_low_less_reg)) desc_fault_reg <= 1'b1;
    end
  end

  // Epoch setup, with a good batch queued for its length fetch at the same handshake
  assign m_ep_valid = (desc_state_reg == DESC_SETUP) && (ep_fault || batch_in_ready);
  assign m_ep_epoch = desc_epoch_reg;
  assign m_ep_ring = desc_ring_reg;
  assign m_ep_seq = desc_seq_reg;
  assign m_ep_tag = desc_tag_reg;
  assign m_ep_job = desc_type_reg;
  assign m_ep_count = ep_fault ? {COUNT_W{1'b0}} : desc_count_reg[COUNT_W-1:0];
  assign m_ep_res_addr = desc_res_addr_reg;
  assign m_ep_res_size = desc_res_size_reg;
  assign m_ep_status = desc_error_reg ? `KN_ST_RING_FAULT :
      desc_fault_reg ? `KN_ST_DESC_FAULT : `KN_ST_OK;

  wire [INFO_W-1:0] desc_info = {
    desc_epoch_reg,
    desc_ring_reg,
    desc_type_reg[JOB_W-1:0],
    desc_minlen_reg[MINLEN_W-1:0],
    desc_cap_reg[CAP_W-1:0],
    desc_reseed_len_reg[RESEED_LEN_W-1:0],
    desc_reseed_width_reg[RESEED_WIDTH_W-1:0]
  };

  // Batches waiting for their length fetch
  wire [$clog2(BATCH_DEPTH+1)-1:0] batch_count;

  kn_fifo #(
      .WIDTH(BATCH_W),
      .DEPTH(BATCH_DEPTH)
  ) batch_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ep_done && !ep_fault),
      .s_ready(batch_in_ready),
      .s_data ({desc_info, desc_count_reg[COUNT_W-1:0], desc_read_addr_reg, desc_len_addr_reg}),
      .m_valid(m_batch_valid),
      .m_ready(m_batch_ready),
      .m_data (m_batch_data),
      .count  (batch_count)
  );

  assign fault_valid = ep_error_event;
  assign fault_ring  = desc_ring_reg;
  assign fault_code  = m_ep_status;

  // Busy, one cycle late
  wire busy_next = (desc_state_reg != DESC_IDLE) || (batch_count != 0);
  reg  busy_reg;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else busy_reg <= busy_next;
  end

  assign busy = busy_reg;

endmodule


// Cover points of the result writer: status codes and errors with many epochs open
`include "kn_defs.vh"

module kn_ret_cover #(
    parameter SOURCES = 5,
    parameter EPOCHS  = 128
) (
    input                                 clk,
    input                                 rst_n,
    input [                SOURCES-1:0] sum_fire,
    input [SOURCES*`KN_STATUS_W-1:0]    sum_status,
    input                               ep_fire,
    input [        `KN_STATUS_W-1:0]    ep_status,
    input                               err_valid,
    input [        `KN_STATUS_W-1:0]    err_code,
    input                               rerr_valid,
    input [        `KN_STATUS_W-1:0]    rerr_code,
    input [         `KN_RINGS-1:0]      ring_drop,
    input [                   31:0]     open_epochs
);

  // Every code seen in a read summary, an epoch setup or an error report
  reg [`KN_STATUS_W-1:0] status_code;

  covergroup status_cg;
    code: coverpoint status_code {
      bins ok = {`KN_ST_OK};
      bins n_in_pattern = {`KN_ST_N_IN_PATTERN};
      bins length_error = {`KN_ST_LENGTH_ERROR};
      bins mem_error = {`KN_ST_MEM_ERROR};
      bins format_error = {`KN_ST_FORMAT_ERROR};
      bins host_error = {`KN_ST_HOST_ERROR};
      bins aborted = {`KN_ST_ABORTED};
      bins desc_fault = {`KN_ST_DESC_FAULT};
      bins write_error = {`KN_ST_WRITE_ERROR};
      bins ring_fault = {`KN_ST_RING_FAULT};
    }
  endgroup

  status_cg status_cover = new;
  integer source;

  always @(posedge clk) begin
    if (rst_n) begin
      for (source = 0; source < SOURCES; source = source + 1)
        if (sum_fire[source]) begin
          status_code = sum_status[source*`KN_STATUS_W+:`KN_STATUS_W];
          status_cover.sample();
        end
      if (ep_fire) begin
        status_code = ep_status;
        status_cover.sample();
      end
      if (err_valid) begin
        status_code = err_code;
        status_cover.sample();
      end
      if (rerr_valid) begin
        status_code = rerr_code;
        status_cover.sample();
      end
    end
  end

  // Many epochs: more than half of them open
  wire many_open = open_epochs > EPOCHS / 2;
  reg [`KN_RINGS-1:0] drop_last;

  always @(posedge clk) drop_last <= rst_n ? ring_drop : {`KN_RINGS{1'b0}};

  wire abort_start = |(ring_drop & ~drop_last);
  reg mem_error_sum;

  always @* begin
    mem_error_sum = 1'b0;
    for (source = 0; source < SOURCES; source = source + 1)
      if (sum_fire[source] && sum_status[source*`KN_STATUS_W+:`KN_STATUS_W] == `KN_ST_MEM_ERROR)
        mem_error_sum = 1'b1;
  end

  abort_many_epochs: cover property (@(posedge clk) disable iff (!rst_n) abort_start && many_open);
  dram_error_many_epochs: cover property (@(posedge clk) disable iff (!rst_n) mem_error_sum && many_open);

endmodule

bind kn_ret kn_ret_cover #(
    .SOURCES(SOURCES),
    .EPOCHS (EPOCHS)
) ret_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .sum_fire   (s_sum_valid & s_sum_ready),
    .sum_status (s_sum_status),
    .ep_fire    (s_ep_valid && s_ep_ready),
    .ep_status  (s_ep_status),
    .err_valid  (m_err_valid),
    .err_code   (m_err_code),
    .rerr_valid (m_rerr_valid),
    .rerr_code  (m_rerr_code),
    .ring_drop  (ring_drop),
    .open_epochs(32'(completion.open_count_reg[0]) + 32'(completion.open_count_reg[1]) +
                 32'(completion.open_count_reg[2]) + 32'(completion.open_count_reg[3]) +
                 32'(completion.open_count_reg[4]) + 32'(completion.open_count_reg[5]) +
                 32'(completion.open_count_reg[6]) + 32'(completion.open_count_reg[7]) +
                 32'(completion.open_count_reg[8]) + 32'(completion.open_count_reg[9]) +
                 32'(completion.open_count_reg[10]) + 32'(completion.open_count_reg[11]) +
                 32'(completion.open_count_reg[12]) + 32'(completion.open_count_reg[13]) +
                 32'(completion.open_count_reg[14]) + 32'(completion.open_count_reg[15]))
);

// Skid buffer test: random offers and random ready, checked against a queue
module tb_lib_skid;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  localparam WIDTH = 24;
  localparam CYCLES = 6000;

  logic [0:0] done;
  int errors[1];

  logic s_valid;
  logic s_ready;
  logic [WIDTH-1:0] s_data;
  logic m_valid;
  logic m_ready;
  logic [WIDTH-1:0] m_data;

  kn_skid #(
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

  logic [WIDTH-1:0] model[$];
  int transfers;
  int offer_percent;
  int ready_percent;

  initial begin
    done = 1'b0;
    errors[0] = 0;
    transfers = 0;
    s_valid = 1'b0;
    s_data = '0;
    m_ready = 1'b0;
    @(posedge clk);
    while (!rst_n) @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 1000 < 700) begin
        offer_percent = 50 + (cycle / 1000) * 8;
        ready_percent = 70 - (cycle / 1000) * 8;
      end else begin
        offer_percent = 100;
        ready_percent = 100;
      end
      if (!s_valid || s_ready) begin
        s_valid <= ($urandom_range(99) < offer_percent);
        s_data  <= $urandom();
      end
      m_ready <= ($urandom_range(99) < ready_percent);
      @(posedge clk);

      if (m_valid && m_ready) begin
        if (model.size() == 0 || m_data !== model[0]) begin
          errors[0]++;
          $display("skid: popped %h, expected %h", m_data, model.size() ? model[0] : 'x);
        end
        if (model.size() != 0) void'(model.pop_front());
        if (cycle % 1000 >= 750) transfers++;
      end
      if (s_valid && s_ready) model.push_back(s_data);
      if (model.size() > 2) begin
        errors[0]++;
        $display("skid: holds %0d entries", model.size());
      end
    end

    if (transfers < (CYCLES / 1000) * 240) begin
      errors[0]++;
      $display("skid: %0d transfers in the always-on phases", transfers);
    end
    done[0] = 1'b1;
  end

  `include "lib_finish.svh"

endmodule

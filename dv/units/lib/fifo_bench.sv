// One FIFO under random push and pop, checked against a queue
module fifo_bench #(
    parameter WIDTH  = 8,
    parameter DEPTH  = 4,
    parameter CYCLES = 4000
) (
    input clk,
    input rst_n,
    output logic done,
    output int errors
);

  logic s_valid;
  logic s_ready;
  logic [WIDTH-1:0] s_data;
  logic m_valid;
  logic m_ready;
  logic [WIDTH-1:0] m_data;
  logic [$clog2(DEPTH+1)-1:0] count;

  kn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  logic [WIDTH-1:0] model[$];
  int cycle;
  int push_percent;
  int pop_percent;
  int transfers;

  // Draw whole words and cut them to WIDTH. Verilator keeps the bits of a
  // part-select write that fall past the top of the vector, and they later
  // spoil its comparisons.
  function automatic logic [WIDTH-1:0] random_word();
    logic [((WIDTH + 31) / 32) * 32 - 1:0] words;
    for (int i = 0; i < WIDTH; i += 32) words[i+:32] = $urandom();
    return words[WIDTH-1:0];
  endfunction

  initial begin
    done = 1'b0;
    errors = 0;
    s_valid = 1'b0;
    m_ready = 1'b0;
    s_data = '0;
    transfers = 0;
    @(posedge clk);
    while (!rst_n) @(posedge clk);

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      // Phases: random mix, fill, drain, then both sides always on
      if (cycle % 1000 < 400) begin
        push_percent = 60;
        pop_percent  = 50;
      end else if (cycle % 1000 < 550) begin
        push_percent = 90;
        pop_percent  = 10;
      end else if (cycle % 1000 < 700) begin
        push_percent = 10;
        pop_percent  = 90;
      end else begin
        push_percent = 100;
        pop_percent  = 100;
      end

      if (!s_valid || s_ready) begin
        s_valid <= ($urandom_range(99) < push_percent);
        s_data  <= random_word();
      end
      m_ready <= ($urandom_range(99) < pop_percent);
      @(posedge clk);

      // Sampled at the edge just taken
      if (count != model.size()) begin
        errors++;
        $display("fifo_bench W=%0d D=%0d: count %0d, model %0d", WIDTH, DEPTH, count, model.size());
      end
      if (s_ready != (model.size() < DEPTH)) begin
        errors++;
        $display("fifo_bench W=%0d D=%0d: s_ready %0d with %0d held", WIDTH, DEPTH, s_ready,
                 model.size());
      end
      if (m_valid && m_ready) begin
        if (model.size() == 0 || m_data !== model[0]) begin
          errors++;
          $display("fifo_bench W=%0d D=%0d: popped %h, expected %h", WIDTH, DEPTH, m_data,
                   model.size() ? model[0] : 'x);
        end
        if (model.size() != 0) void'(model.pop_front());
        if (cycle % 1000 >= 750) transfers++;
      end
      if (s_valid && s_ready) model.push_back(s_data);
    end

    // Full throughput for DEPTH of two or more: one pop a cycle once running
    if (DEPTH >= 2 && transfers < (CYCLES / 1000) * 240) begin
      errors++;
      $display("fifo_bench W=%0d D=%0d: %0d transfers in the always-on phases", WIDTH, DEPTH,
               transfers);
    end
    $display("fifo_bench W=%0d D=%0d: %0d errors", WIDTH, DEPTH, errors);
    done = 1'b1;
  end

endmodule

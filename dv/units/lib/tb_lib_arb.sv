// Arbiter test: grants against a pointer model, and fairness under full load
module arb_bench #(
    parameter N = 4,
    parameter CYCLES = 3000
) (
    input clk,
    input rst_n,
    output logic done,
    output int errors
);

  localparam INDEX_WIDTH = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0] req;
  logic [N-1:0] grant;
  logic [INDEX_WIDTH-1:0] grant_index;
  logic advance;

  kn_rr_arb #(
      .N(N)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .grant      (grant),
      .grant_index(grant_index),
      .advance    (advance)
  );

  int pointer;
  int expected;
  int wait_cycles[N];

  initial begin
    done = 1'b0;
    errors = 0;
    req = '0;
    advance = 1'b0;
    pointer = 0;
    foreach (wait_cycles[i]) wait_cycles[i] = 0;
    @(posedge clk);
    while (!rst_n) @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle < CYCLES / 2) req <= $urandom();
      else req <= '1;
      advance <= (cycle < CYCLES / 2) ? ($urandom_range(3) != 0) : 1'b1;
      @(posedge clk);
      if (cycle == CYCLES / 2) foreach (wait_cycles[i]) wait_cycles[i] = 0;

      // Model: first request at or after the pointer
      expected = -1;
      for (int step = 0; step < N; step++) begin
        if (expected < 0 && req[(pointer+step)%N]) expected = (pointer + step) % N;
      end
      if (expected < 0 ? (grant != '0) : (grant != (1 << expected) || grant_index != expected)) begin
        errors++;
        $display("arb N=%0d: req %b grant %b index %0d, expected %0d", N, req, grant, grant_index,
                 expected);
      end
      if (advance && expected >= 0) pointer = (expected + 1) % N;

      // Fairness: no waiting requester is passed over N times
      for (int i = 0; i < N; i++) begin
        if (req[i] && !(advance && grant[i])) wait_cycles[i]++;
        else wait_cycles[i] = 0;
        if (cycle >= CYCLES / 2 && wait_cycles[i] >= N) begin
          errors++;
          $display("arb N=%0d: requester %0d waited %0d cycles", N, i, wait_cycles[i]);
        end
      end
    end
    $display("arb_bench N=%0d: %0d errors", N, errors);
    done = 1'b1;
  end

endmodule

module tb_lib_arb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic [3:0] done;
  int errors[4];

  arb_bench #(
      .N(1)
  ) arb1 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[0]),
      .errors(errors[0])
  );
  arb_bench #(
      .N(3)
  ) arb3 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[1]),
      .errors(errors[1])
  );
  arb_bench #(
      .N(4)
  ) arb4 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[2]),
      .errors(errors[2])
  );
  arb_bench #(
      .N(9)
  ) arb9 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[3]),
      .errors(errors[3])
  );

  `include "lib_finish.svh"

endmodule

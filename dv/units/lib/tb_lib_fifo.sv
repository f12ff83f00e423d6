// FIFO test: flop and RAM-backed FIFOs of several shapes
module tb_lib_fifo;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  localparam BENCHES = 7;
  logic [BENCHES-1:0] done;
  int errors[BENCHES];

  fifo_bench #(
      .WIDTH(8),
      .DEPTH(1)
  ) depth1 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[0]),
      .errors(errors[0])
  );
  fifo_bench #(
      .WIDTH(13),
      .DEPTH(2)
  ) depth2 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[1]),
      .errors(errors[1])
  );
  fifo_bench #(
      .WIDTH(8),
      .DEPTH(3)
  ) depth3 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[2]),
      .errors(errors[2])
  );
  fifo_bench #(
      .WIDTH(32),
      .DEPTH(4)
  ) depth4 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[3]),
      .errors(errors[3])
  );
  fifo_bench #(
      .WIDTH(70),
      .DEPTH(17)
  ) depth17 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[4]),
      .errors(errors[4])
  );
  fifo_bench #(
      .WIDTH(64),
      .DEPTH(100)
  ) ram100 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[5]),
      .errors(errors[5])
  );
  fifo_bench #(
      .WIDTH(40),
      .DEPTH(128)
  ) ram128 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[6]),
      .errors(errors[6])
  );

  `include "lib_finish.svh"

endmodule

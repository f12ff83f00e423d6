// RAM test: both wrappers at several shapes, with and without the macro tiling
module tb_lib_ram;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  localparam BENCHES = 10;
  logic [BENCHES-1:0] done;
  int errors[BENCHES];

  ram_bench #(
      .WIDTH(8),
      .DEPTH(1)
  ) depth1 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[0]),
      .errors(errors[0])
  );
  ram_bench #(
      .WIDTH(17),
      .DEPTH(12)
  ) depth12 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[1]),
      .errors(errors[1])
  );
  ram_bench #(
      .WIDTH(32),
      .DEPTH(128)
  ) depth128 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[2]),
      .errors(errors[2])
  );
  ram_bench #(
      .WIDTH(100),
      .DEPTH(100)
  ) odd100 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[3]),
      .errors(errors[3])
  );
  ram_bench #(
      .WIDTH(300),
      .DEPTH(20)
  ) wide300 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[4]),
      .errors(errors[4])
  );
  ram_bench #(
      .WIDTH(512),
      .DEPTH(512)
  ) square512 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[5]),
      .errors(errors[5])
  );
  ram_bench #(
      .WIDTH(40),
      .DEPTH(3000)
  ) deep3000 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[6]),
      .errors(errors[6])
  );

  ram_bench #(
      .WIDTH(39),
      .DEPTH(4096)
  ) tall4096 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[7]),
      .errors(errors[7])
  );
  ram_bench #(
      .WIDTH(128),
      .DEPTH(64)
  ) wide128 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[8]),
      .errors(errors[8])
  );
  ram_bench #(
      .WIDTH(34),
      .DEPTH(256)
  ) odd34 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[9]),
      .errors(errors[9])
  );

  `include "lib_finish.svh"

endmodule

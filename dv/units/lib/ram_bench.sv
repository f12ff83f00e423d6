// One RAM wrapper of each kind under random traffic, checked against arrays
module ram_bench #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter CYCLES = 5000
) (
    input clk,
    input rst_n,
    output logic done,
    output int errors
);

  localparam ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // One-port wrapper
  logic en;
  logic we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  kn_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) one_port (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // Two-port wrapper
  logic wen;
  logic [ADDR_WIDTH-1:0] waddr;
  logic [WIDTH-1:0] two_wdata;
  logic ren;
  logic [ADDR_WIDTH-1:0] raddr;
  logic [WIDTH-1:0] two_rdata;

  kn_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) two_port (
      .clk  (clk),
      .wen  (wen),
      .waddr(waddr),
      .wdata(two_wdata),
      .ren  (ren),
      .raddr(raddr),
      .rdata(two_rdata)
  );

  logic [WIDTH-1:0] one_model[DEPTH];
  logic [WIDTH-1:0] two_model[DEPTH];
  logic [WIDTH-1:0] one_expected;
  logic [WIDTH-1:0] two_expected;
  bit one_known;
  bit two_known;
  bit one_written[DEPTH];
  bit two_written[DEPTH];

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
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    wen = 1'b0;
    ren = 1'b0;
    waddr = '0;
    raddr = '0;
    two_wdata = '0;
    one_known = 1'b0;
    two_known = 1'b0;
    foreach (one_written[i]) one_written[i] = 1'b0;
    foreach (two_written[i]) two_written[i] = 1'b0;
    @(posedge clk);
    while (!rst_n) @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Writes dominate early so that reads find data
      en <= ($urandom_range(99) < 70);
      we <= ($urandom_range(99) < ((cycle < CYCLES / 4) ? 80 : 35));
      addr <= $urandom_range(DEPTH - 1);
      wdata <= random_word();
      wen <= ($urandom_range(99) < ((cycle < CYCLES / 4) ? 80 : 40));
      ren <= ($urandom_range(99) < 60);
      waddr <= $urandom_range(DEPTH - 1);
      raddr <= ($urandom_range(3) == 0) ? waddr : $urandom_range(DEPTH - 1);
      two_wdata <= random_word();
      @(posedge clk);

      // rdata shows the last read and holds through writes and idle cycles
      if (one_known && rdata !== one_expected) begin
        errors++;
        $display("ram_bench W=%0d D=%0d: one-port rdata %h, expected %h", WIDTH, DEPTH, rdata,
                 one_expected);
      end
      if (two_known && two_rdata !== two_expected) begin
        errors++;
        $display("ram_bench W=%0d D=%0d: two-port rdata %h, expected %h", WIDTH, DEPTH, two_rdata,
                 two_expected);
      end

      // Update the models with what the edge just taken did
      if (en && !we) begin
        one_expected = one_model[addr];
        one_known = one_written[addr];
      end
      if (en && we) begin
        one_model[addr]   = wdata;
        one_written[addr] = 1'b1;
      end
      if (ren) begin
        two_expected = two_model[raddr];
        two_known = two_written[raddr];
      end
      if (wen) begin
        two_model[waddr]   = two_wdata;
        two_written[waddr] = 1'b1;
      end

    end
    $display("ram_bench W=%0d D=%0d: %0d errors", WIDTH, DEPTH, errors);
    done = 1'b1;
  end

endmodule

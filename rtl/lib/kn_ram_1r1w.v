// Two-port RAM, read latency 1, a read and a write of one address in a cycle return the old data
//
// Simulation and small arrays use a plain register array. With KN_MACROS
// defined, an array over 4,096 bits is built from the PDK's 1R1W fakeregfile
// tiles, tiled in depth and width, in the shape that gives the least macro
// area. The macro's output is not held between reads, so the wrapper keeps
// the last read word in its own register.
module kn_ram_1r1w #(
    parameter WIDTH = 32,
    parameter DEPTH = 256
) (
    input                                          clk,
    input                                          wen,
    input  [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] waddr,
    input  [                            WIDTH-1:0] wdata,
    input                                          ren,
    input  [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] raddr,
    output [                            WIDTH-1:0] rdata
);

  localparam ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

`ifdef KN_MACROS
  localparam USE_MACROS = (WIDTH * DEPTH > 4096);
`else
  localparam USE_MACROS = 0;
`endif

  // Tile shapes of the 1R1W macros. The PDK's 128x64 tile is left out: the
  // router cannot reach its signal pins without spacing faults against its
  // own M4 power pins, so every layout that held one failed DRC.
  localparam SHAPES = 2;

  function integer shape_depth;
    input integer shape;
    begin
      case (shape)
        0: shape_depth = 64;
        default: shape_depth = 32;
      endcase
    end
  endfunction

  function integer shape_width;
    input integer shape;
    begin
      case (shape)
        0: shape_width = 64;
        default: shape_width = 46;
      endcase
    end
  endfunction

  // Macro areas in square microns, rounded, from the PDK's Liberty files
  function integer shape_area;
    input integer shape;
    begin
      case (shape)
        0: shape_area = 229;
        default: shape_area = 82;
      endcase
    end
  endfunction

  function integer tiled_area;
    input integer shape;
    input integer depth;
    input integer width;
    begin
      tiled_area = ((depth + shape_depth(shape) - 1) / shape_depth(shape)) *
          ((width + shape_width(shape) - 1) / shape_width(shape)) * shape_area(shape);
    end
  endfunction

  function integer best_shape;
    input integer depth;
    input integer width;
    integer shape;
    begin
      best_shape = 0;
      for (shape = 1; shape < SHAPES; shape = shape + 1) begin
        if (tiled_area(shape, depth, width) < tiled_area(best_shape, depth, width))
          best_shape = shape;
      end
    end
  endfunction

  generate
    if (!USE_MACROS) begin : g_array

      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (wen) memory[waddr] <= wdata;
        if (ren) rdata_reg <= memory[raddr];
      end

      assign rdata = rdata_reg;

    end else begin : g_macros

      localparam SHAPE = best_shape(DEPTH, WIDTH);
      localparam TILE_DEPTH = shape_depth(SHAPE);
      localparam TILE_WIDTH = shape_width(SHAPE);
      localparam TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
      localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam ROW_WIDTH = COLUMNS * TILE_WIDTH;
      localparam ROW_SELECT_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;

      wire [ROW_WIDTH-1:0] padded_wdata;

      if (ROW_WIDTH > WIDTH) begin : g_pad_data
        assign padded_wdata = {{(ROW_WIDTH - WIDTH) {1'b0}}, wdata};
      end else begin : g_full_data
        assign padded_wdata = wdata;
      end
      wire [  ROW_WIDTH*ROWS-1:0] row_rdata;
      wire [  ROW_WIDTH*ROWS-1:0] masked_rdata;
      reg  [ROW_SELECT_WIDTH-1:0] read_row_reg;
      wire [ROW_SELECT_WIDTH-1:0] write_row;
      wire [ROW_SELECT_WIDTH-1:0] read_row;
      wire [ TILE_ADDR_WIDTH-1:0] tile_waddr;
      wire [ TILE_ADDR_WIDTH-1:0] tile_raddr;

      // Arrays shallower than one tile pad the address
      if (ROWS > 1) begin : g_row_select
        assign tile_waddr = waddr[TILE_ADDR_WIDTH-1:0];
        assign tile_raddr = raddr[TILE_ADDR_WIDTH-1:0];
        assign write_row  = waddr[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
        assign read_row   = raddr[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
      end else if (TILE_ADDR_WIDTH > ADDR_WIDTH) begin : g_short_row
        assign tile_waddr = {{(TILE_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, waddr};
        assign tile_raddr = {{(TILE_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, raddr};
        assign write_row  = 1'b0;
        assign read_row   = 1'b0;
      end else begin : g_one_row
        assign tile_waddr = waddr;
        assign tile_raddr = raddr;
        assign write_row  = 1'b0;
        assign read_row   = 1'b0;
      end

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_SELECT_WIDTH-1:0] ROW_INDEX = row;
        assign masked_rdata[row*ROW_WIDTH+:ROW_WIDTH] =
            (read_row_reg == ROW_INDEX) ? row_rdata[row*ROW_WIDTH+:ROW_WIDTH] : {ROW_WIDTH{1'b0}};
        wire row_write = wen && (write_row == ROW_INDEX);
        wire row_read = ren && (read_row == ROW_INDEX);
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          kn_ram_1r1w_tile #(
              .SHAPE(SHAPE)
          ) tile (
              .clk  (clk),
              .wen  (row_write),
              .waddr(tile_waddr),
              .wdata(padded_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
              .ren  (row_read),
              .raddr(tile_raddr),
              .rdata(row_rdata[row*ROW_WIDTH+column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end

      // Output select and hold
      reg read_done_reg;
      reg [WIDTH-1:0] hold_reg;
      reg [ROW_WIDTH-1:0] selected_row;
      integer read_row_index;

      always @* begin
        selected_row = {ROW_WIDTH{1'b0}};
        for (read_row_index = 0; read_row_index < ROWS; read_row_index = read_row_index + 1) begin
          selected_row = selected_row | masked_rdata[read_row_index*ROW_WIDTH+:ROW_WIDTH];
        end
      end
      wire [WIDTH-1:0] current_rdata = read_done_reg ? selected_row[WIDTH-1:0] : hold_reg;

      always @(posedge clk) begin
        read_done_reg <= ren;
        if (ren) read_row_reg <= read_row;
        hold_reg <= current_rdata;
      end

      assign rdata = current_rdata;

    end
  endgenerate

endmodule

module grl_ram_macro_1r1w #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 128,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  // platform register files: depth, width and area in square microns
  localparam int unsigned SHAPES = 3;
  localparam int unsigned SHAPE_W = $clog2(SHAPES);
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{128, 64, 32};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{64, 64, 46};
  localparam int unsigned SHAPE_AREA[SHAPES] = '{275, 229, 82};

  function automatic int unsigned tile_count(input logic [SHAPE_W-1:0] shape);
    return ((DEPTH + SHAPE_DEPTH[shape] - 1) / SHAPE_DEPTH[shape])
        * ((WIDTH + SHAPE_WIDTH[shape] - 1) / SHAPE_WIDTH[shape]);
  endfunction

  // fewest macros, then least area
  function automatic int unsigned pick_shape();
    int unsigned best = 0;
    for (int unsigned shape = 1; shape < SHAPES; shape++) begin
      int unsigned count = tile_count(SHAPE_W'(shape));
      int unsigned best_count = tile_count(SHAPE_W'(best));
      if (count < best_count || (count == best_count && SHAPE_AREA[shape] < SHAPE_AREA[best])) begin
        best = shape;
      end
    end
    return best;
  endfunction

  localparam int unsigned SHAPE = pick_shape();
  localparam int unsigned TILE_DEPTH = SHAPE_DEPTH[SHAPE];
  localparam int unsigned TILE_WIDTH = SHAPE_WIDTH[SHAPE];
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? ADDR_W - TILE_ADDR_W : 1;
  localparam int unsigned PADDED_W = COLUMNS * TILE_WIDTH;

  logic [      ROW_W-1:0]               write_row;
  logic [TILE_ADDR_W-1:0]               write_tile_addr;
  logic [   PADDED_W-1:0]               write_word;
  logic [      ROW_W-1:0]               read_row;
  logic [TILE_ADDR_W-1:0]               read_tile_addr;
  logic [      ROW_W-1:0]               read_row_s1;
  logic [       ROWS-1:0][PADDED_W-1:0] row_read_data;

  if (ROWS > 1) begin : g_rows
    assign write_row = write_addr[ADDR_W-1:TILE_ADDR_W];
    assign read_row  = read_addr[ADDR_W-1:TILE_ADDR_W];
  end else begin : g_one_row
    assign write_row = '0;
    assign read_row  = '0;
  end

  assign write_tile_addr = TILE_ADDR_W'(write_addr);
  assign read_tile_addr = TILE_ADDR_W'(read_addr);
  assign write_word = PADDED_W'(write_data);

  // macro grid, only the addressed row is enabled
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic row_write;
    logic row_read;

    assign row_write = write_enable && (write_row == ROW_W'(row));
    assign row_read  = read_enable && (read_row == ROW_W'(row));

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      if (SHAPE == 0) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .wen_in   (row_write),
            .waddr_in (write_tile_addr),
            .wdata_in (write_word[column*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ('1),
            .rclk     (clk),
            .ren_in   (row_read),
            .raddr_in (read_tile_addr),
            .rdata_out(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else if (SHAPE == 1) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .wen_in   (row_write),
            .waddr_in (write_tile_addr),
            .wdata_in (write_word[column*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ('1),
            .rclk     (clk),
            .ren_in   (row_read),
            .raddr_in (read_tile_addr),
            .rdata_out(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else begin : g_32x46
        fakeregfile_32x46 u_macro (
            .wclk     (clk),
            .wen_in   (row_write),
            .waddr_in (write_tile_addr),
            .wdata_in (write_word[column*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ('1),
            .rclk     (clk),
            .ren_in   (row_read),
            .raddr_in (read_tile_addr),
            .rdata_out(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  end

  // read row select, kept like the macro outputs until the next read
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_row_s1 <= read_row;
    end
  end

  assign read_data = row_read_data[read_row_s1][WIDTH-1:0];

endmodule

module grl_ram_macro_1rw #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

  // platform single-port rams: depth, width and area in square microns
  localparam int unsigned SHAPES = 3;
  localparam int unsigned SHAPE_W = $clog2(SHAPES);
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{2048, 256, 256};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{39, 32, 256};
  localparam int unsigned SHAPE_AREA[SHAPES] = '{3354, 344, 2752};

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

  logic [      ROW_W-1:0]               row_sel;
  logic [TILE_ADDR_W-1:0]               tile_addr;
  logic [   PADDED_W-1:0]               write_word;
  logic [      ROW_W-1:0]               read_row_s1;
  logic [       ROWS-1:0][PADDED_W-1:0] row_read_data;

  if (ROWS > 1) begin : g_rows
    assign row_sel = addr[ADDR_W-1:TILE_ADDR_W];
  end else begin : g_one_row
    assign row_sel = '0;
  end

  assign tile_addr  = TILE_ADDR_W'(addr);
  assign write_word = PADDED_W'(write_data);

  // macro grid, only the addressed row is enabled
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic row_enable;

    assign row_enable = enable && (row_sel == ROW_W'(row));

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      if (SHAPE == 0) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (write),
            .addr_in(tile_addr),
            .wd_in  (write_word[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else if (SHAPE == 1) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (write),
            .addr_in(tile_addr),
            .wd_in  (write_word[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end else begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (write),
            .addr_in(tile_addr),
            .wd_in  (write_word[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  end

  // read row select, kept until the next read
  always_ff @(posedge clk) begin
    if (enable && !write) begin
      read_row_s1 <= row_sel;
    end
  end

  assign read_data = row_read_data[read_row_s1][WIDTH-1:0];

endmodule

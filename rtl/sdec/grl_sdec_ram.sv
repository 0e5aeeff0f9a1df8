module grl_sdec_ram #(
    parameter  int unsigned WIDTH     = 64,
    parameter  int unsigned DEPTH     = 64,
    parameter  int unsigned SLICE_W   = 64,
    parameter  bit          HOLD_READ = 1'b0,
    localparam int unsigned SLICES    = (WIDTH + SLICE_W - 1) / SLICE_W,
    localparam int unsigned ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          write_enable,
    input  logic [ADDR_W-1:0]             write_addr,
    input  logic [ WIDTH-1:0]             write_data,
    input  logic [SLICES-1:0]             read_enable,
    input  logic [SLICES-1:0][ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0]             read_data
);

  // the write lands one cycle late, from a copy of its enable and address per slice
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    localparam int unsigned BASE = slice * SLICE_W;
    localparam int unsigned BITS = (WIDTH - BASE < SLICE_W) ? WIDTH - BASE : SLICE_W;

    logic              write_enable_s1;
    logic [ADDR_W-1:0] write_addr_s1;
    logic [  BITS-1:0] write_data_s1;

    grl_keep_reg #(
        .WIDTH(1 + ADDR_W)
    ) u_write_port (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(1'b1),
        .d     ({write_enable, write_addr}),
        .q     ({write_enable_s1, write_addr_s1})
    );

    always_ff @(posedge clk) begin
      write_data_s1 <= write_data[BASE+:BITS];
    end

    grl_ram_1r1w #(
        .WIDTH    (BITS),
        .DEPTH    (DEPTH),
        .HOLD_READ(HOLD_READ)
    ) u_ram (
        .clk         (clk),
        .write_enable(write_enable_s1),
        .write_addr  (write_addr_s1),
        .write_data  (write_data_s1),
        .read_enable (read_enable[slice]),
        .read_addr   (read_addr[slice]),
        .read_data   (read_data[BASE+:BITS])
    );
  end

endmodule

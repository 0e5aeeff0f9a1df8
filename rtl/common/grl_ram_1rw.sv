module grl_ram_1rw #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              enable,
  input  logic              write,
  input  logic [ADDR_W-1:0] addr,
  input  logic [ WIDTH-1:0] write_data,
  output logic [ WIDTH-1:0] read_data
);

`ifdef GRL_RAM_MACROS
  // layout builds put arrays past the flow's memory limit in platform macros
  localparam int unsigned FLOP_BITS_MAX = 4096;

  if (WIDTH * DEPTH > FLOP_BITS_MAX) begin : g_macro
    grl_ram_macro_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
    ) u_macro (
      .clk       (clk),
      .enable    (enable),
      .write     (write),
      .addr      (addr),
      .write_data(write_data),
      .read_data (read_data)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (enable && write) begin
        mem[addr] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (enable && !write) begin
        read_data <= mem[addr];
      end
    end
  end
`else
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (enable && write) begin
      mem[addr] <= write_data;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && !write) begin
      read_data <= mem[addr];
    end
  end
`endif

endmodule

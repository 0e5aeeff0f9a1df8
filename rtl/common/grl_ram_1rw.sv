module grl_ram_1rw #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter bit HOLD_READ = 1'b0,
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
    logic [WIDTH-1:0] macro_read_data;

    grl_ram_macro_1rw #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macro (
        .clk       (clk),
        .enable    (enable),
        .write     (write),
        .addr      (addr),
        .write_data(write_data),
        .read_data (macro_read_data)
    );

    // macro outputs are valid only in the cycle after a read
    if (HOLD_READ) begin : g_hold
      logic             read_s1;
      logic [WIDTH-1:0] held_read_data;

      always_ff @(posedge clk) begin
        read_s1 <= enable && !write;
      end

      always_ff @(posedge clk) begin
        if (read_s1) begin
          held_read_data <= macro_read_data;
        end
      end

      assign read_data = read_s1 ? macro_read_data : held_read_data;
    end else begin : g_pass
      assign read_data = macro_read_data;
    end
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

  if (HOLD_READ) begin : g_hold
    always_ff @(posedge clk) begin
      if (enable && !write) begin
        read_data <= mem[addr];
      end
    end
  end else begin : g_no_hold
    // return X wherever the macros do, so a user that relies on held data fails its tests
    always_ff @(posedge clk) begin
      if (enable && !write) begin
        read_data <= mem[addr];
      end else begin
        // an x fill of a word over 8,192 bits exceeds verilator's replication limit
        // verilator lint_off WIDTHCONCAT
        read_data <= 'x;
        // verilator lint_on WIDTHCONCAT
      end
    end
  end
`endif

endmodule

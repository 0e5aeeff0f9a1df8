module grl_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter bit HOLD_READ = 1'b0,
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

`ifdef GRL_RAM_MACROS
  // layout builds put arrays past the flow's memory limit in platform macros
  localparam int unsigned FLOP_BITS_MAX = 4096;

  if (WIDTH * DEPTH > FLOP_BITS_MAX) begin : g_macro
    logic [WIDTH-1:0] macro_read_data;

    grl_ram_macro_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macro (
        .clk         (clk),
        .write_enable(write_enable),
        .write_addr  (write_addr),
        .write_data  (write_data),
        .read_enable (read_enable),
        .read_addr   (read_addr),
        .read_data   (macro_read_data)
    );

    // macro outputs are valid only in the cycle after a read
    if (HOLD_READ) begin : g_hold
      logic             read_enable_s1;
      logic [WIDTH-1:0] held_read_data;

      always_ff @(posedge clk) begin
        read_enable_s1 <= read_enable;
      end

      always_ff @(posedge clk) begin
        if (read_enable_s1) begin
          held_read_data <= macro_read_data;
        end
      end

      assign read_data = read_enable_s1 ? macro_read_data : held_read_data;
    end else begin : g_pass
      assign read_data = macro_read_data;
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        mem[write_addr] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= mem[read_addr];
      end
    end
  end
`else
  logic [WIDTH-1:0] mem            [DEPTH];
  logic             read_collision;

  always_ff @(posedge clk) begin
    if (write_enable) begin
      mem[write_addr] <= write_data;
    end
  end

  // the macros leave a read of the word written at the same edge undefined in either mode
  assign read_collision = write_enable && (write_addr == read_addr);

  if (HOLD_READ) begin : g_hold
    always_ff @(posedge clk) begin
      if (read_enable) begin
        // an x fill of a word over 8,192 bits (the row state) exceeds verilator's replication limit
        // verilator lint_off WIDTHCONCAT
        read_data <= read_collision ? 'x : mem[read_addr];
        // verilator lint_on WIDTHCONCAT
      end
    end
  end else begin : g_no_hold
    // return X wherever the macros do, so a user that relies on held data fails its tests
    always_ff @(posedge clk) begin
      if (read_enable && !read_collision) begin
        read_data <= mem[read_addr];
      end else begin
        // an x fill of a word over 8,192 bits (the row state) exceeds verilator's replication limit
        // verilator lint_off WIDTHCONCAT
        read_data <= 'x;
        // verilator lint_on WIDTHCONCAT
      end
    end
  end
`endif

endmodule

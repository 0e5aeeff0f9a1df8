module grl_sdec_ram_sva #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 64,
    parameter  int unsigned SLICE_W = 64,
    localparam int unsigned SLICES  = (WIDTH + SLICE_W - 1) / SLICE_W,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              write_enable,
    input logic [ADDR_W-1:0] write_addr
);

  // the write a cycle late, reset like the copies
  logic              write_enable_q;
  logic [ADDR_W-1:0] write_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_enable_q <= 1'b0;
      write_addr_q   <= '0;
    end else begin
      write_enable_q <= write_enable;
      write_addr_q   <= write_addr;
    end
  end

  // the copies sit in the generate blocks of the slices, so they are named from the bound module
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    write_enable_copy_is_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      grl_sdec_ram.g_slice[slice].write_enable_s1 == write_enable_q);

    write_addr_copy_is_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      write_enable_q |-> grl_sdec_ram.g_slice[slice].write_addr_s1 == write_addr_q);
  end

endmodule

module grl_fifo_sva #(
  parameter int unsigned DEPTH = 4,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input logic               clk,
  input logic               rst_n,
  input logic               push_valid,
  input logic               push_ready,
  input logic               pop_valid,
  input logic               pop_ready,
  input logic [COUNT_W-1:0] count
);

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  count_tracks_transfers :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##1 count == $past(count) + COUNT_W'($past(push_valid && push_ready))
                 - COUNT_W'($past(pop_valid && pop_ready)));

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !pop_valid);

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) count == COUNT_W'(DEPTH) |-> !push_ready);

endmodule

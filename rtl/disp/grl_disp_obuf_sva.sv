module grl_disp_obuf_sva (
    input logic clk,
    input logic rst_n,
    input logic read_valid,
    input logic beat_push_ready
);

  read_data_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> beat_push_ready);

endmodule

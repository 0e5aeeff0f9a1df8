module grl_common_bind;

  bind grl_fifo grl_fifo_sva #(
    .DEPTH(DEPTH)
  ) u_fifo_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .count     (count)
  );

endmodule

module grl_common_bind;

  bind grl_fifo grl_fifo_sva #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo_sva (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

endmodule

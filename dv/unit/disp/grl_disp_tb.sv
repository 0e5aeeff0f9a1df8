module grl_disp_tb;

  bit two_finished;
  bit one_finished;
  int two_errors;
  int one_errors;

  // both builds run side by side from one compile
  grl_disp_tb_env #(
      .STREAMS(2),
      .JOBS   (600)
  ) u_two (
      .finished   (two_finished),
      .error_count(two_errors)
  );

  grl_disp_tb_env #(
      .STREAMS(1),
      .JOBS   (600)
  ) u_one (
      .finished   (one_finished),
      .error_count(one_errors)
  );

  initial begin
    wait (two_finished && one_finished);
    if (two_errors == 0 && one_errors == 0) begin
      $display("PASS test-disp");
      $finish;
    end else begin
      $display("FAIL test-disp");
      $fatal(1, "%0d errors", two_errors + one_errors);
    end
  end

endmodule

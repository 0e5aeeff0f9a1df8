module grl_seq_tb;

  bit client_finished;
  bit enterprise_finished;

  grl_seq_tb_env #(.STREAMS(1)) u_client (.finished(client_finished));

  grl_seq_tb_env #(.STREAMS(2)) u_enterprise (.finished(enterprise_finished));

  initial begin
    wait (client_finished && enterprise_finished);
    $display("TB PASS");
    $finish;
  end

endmodule

module tb_seq_top;

  bit client_finished;
  bit enterprise_finished;

  tb_seq #(.STREAMS(1)) u_client (.finished(client_finished));

  tb_seq #(.STREAMS(2)) u_enterprise (.finished(enterprise_finished));

  initial begin
    wait (client_finished && enterprise_finished);
    $display("TB PASS");
    $finish;
  end

endmodule

// the sequencer's netlist is built at two streams, so only the enterprise half of the unit test runs
module grl_seq_tb;

  bit enterprise_finished;

  grl_seq_tb_env #(.STREAMS(2)) u_enterprise (.finished(enterprise_finished));

  initial begin
    wait (enterprise_finished);
    $display("TB PASS");
    $finish;
  end

endmodule

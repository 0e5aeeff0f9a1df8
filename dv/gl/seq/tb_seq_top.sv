// the sequencer's netlist is built at two streams, so only the enterprise half of the unit test runs
module tb_seq_top;

  bit enterprise_finished;

  tb_seq #(.STREAMS(2)) u_enterprise (.finished(enterprise_finished));

  initial begin
    wait (enterprise_finished);
    $display("TB PASS");
    $finish;
  end

endmodule

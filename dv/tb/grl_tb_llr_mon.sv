module grl_tb_llr_mon
  import grl_pkg::*;
  import grl_tb_pkg::*;
#(
    parameter int unsigned STREAMS = 1
) (
    input logic clk,
    input logic rst_n,

    input logic      [STREAMS-1:0] col_valid,
    input logic      [STREAMS-1:0] col_ready,
    input comb_col_t [STREAMS-1:0] col
);

  // the dump is large, so it is written only for scenarios that check the channel llrs
  bit enabled = 1'b0;
  int fd = 0;
  int columns = 0;

  initial begin
    string dir;
    if ($test$plusargs("llr_dump")) begin
      if (!$value$plusargs("dir=%s", dir)) dir = ".";
      fd = $fopen({dir, "/llr_seen.txt"}, "w");
      if (fd == 0) fail("cannot write llr_seen.txt");
      else enabled = 1'b1;
    end
  end

  // every accepted column of a soft group; the first edge comes before the reset edge has
  // cleared the flops' random power-up state, so it is no transfer
  always @(posedge clk) begin
    if (enabled && rst_n && cycle != 0) begin
      for (int s = 0; s < STREAMS; s++) begin
        if (col_valid[s] && col_ready[s] && col[s].is_soft) begin
          $fwrite(fd, "%0d %0d %0d %0d %0d %0d %0d %0d %h %h %0d\n", s, col[s].tag,
                  col[s].code.bank, col[s].code.code, col[s].col, col[s].first, col[s].last,
                  col[s].error, col[s].hard, col[s].llr, cycle);
          columns++;
          if (col[s].last) $fflush(fd);
        end
      end
    end
  end

  final begin
    if (enabled) begin
      $fclose(fd);
      $display("NOTE  llr monitor: %0d soft columns written", columns);
    end
  end

endmodule

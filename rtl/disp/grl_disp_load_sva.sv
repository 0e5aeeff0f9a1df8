module grl_disp_load_sva
  import grl_pkg::*;
  import grl_disp_pkg::*;
#(
    parameter int unsigned STREAMS = 1,
    parameter int unsigned DEC_W   = 1
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic        [STREAMS-1:0]                  active,
    // a single stream has no bank to share
    // verilator lint_off UNUSEDSIGNAL
    input logic        [STREAMS-1:0][      DEC_W-1:0] dec,
    input logic        [STREAMS-1:0][HDEC_BANK_W-1:0] bank,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [STREAMS-1:0]                  head_valid,
    // only the first flag of the head is checked
    // verilator lint_off UNUSEDSIGNAL
    input stream_col_t [STREAMS-1:0]                  head
    // verilator lint_on UNUSEDSIGNAL
);

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    for (genvar t = s + 1; t < STREAMS; t++) begin : g_other
      bank_has_one_stream :
      assert property (@(posedge clk) disable iff (!rst_n)
        active[s] && active[t] |-> dec[s] != dec[t] || bank[s] != bank[t]);
    end

    group_starts_with_first :
    assert property (@(posedge clk) disable iff (!rst_n)
      head_valid[s] && !active[s] |-> head[s].first);
  end

endmodule

module grl_hs_sva #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] payload
);

  valid_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid);

  payload_stable_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(payload));

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid));

  payload_known_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(payload));

endmodule

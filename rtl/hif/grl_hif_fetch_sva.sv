module grl_hif_fetch_sva
  import grl_pkg::*;
  import grl_hif_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 desc_push,
    input logic                 desc_push_ready,
    input logic [PENDING_W-1:0] pending,
    input logic [   JOBS_W-1:0] jobs,
    input logic [OUT_CNT_W-1:0] reads,
    input logic                 issue,
    input logic                 r_fire,
    input logic [ AXI_ID_W-1:0] r_id
);

  descriptor_room_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) desc_push |-> desc_push_ready);

  pending_within_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) pending <= PENDING_W'(DESC_DEPTH));

  slots_never_oversubscribed :
  assert property (@(posedge clk) disable iff (!rst_n)
    {1'b0, pending} + (PENDING_W + 1)'(jobs) <= (PENDING_W + 1)'(TAGS));

  reads_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) reads <= OUT_CNT_W'(AXI_OUTSTANDING));

  issue_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) issue |=> !issue);

  read_data_is_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> r_id == AXI_ID_DESC_FETCH);

endmodule

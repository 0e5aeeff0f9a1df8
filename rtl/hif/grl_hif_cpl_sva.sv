module grl_hif_cpl_sva
  import grl_pkg::*;
  import grl_hif_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  item_push,
    input logic                  item_push_ready,
    input logic                  issue,
    input logic                  data_push_ready,
    input logic                  track_push_ready,
    input logic                  b_valid,
    input logic                  track_valid,
    input logic [RING_IDX_W-1:0] issue_ptr,
    input logic [RING_IDX_W-1:0] tail,
    input logic [RING_IDX_W-1:0] cq_head,
    input logic [RING_IDX_W-1:0] cq_mask,
    input logic                  cq_clear,
    input logic                  write_error
);

  queue_room_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) item_push |-> item_push_ready);

  issue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> data_push_ready && track_push_ready);

  response_for_issued_entry :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> track_valid);

  issue_never_on_full_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue |-> (((issue_ptr + 1'b1) & cq_mask) != cq_head));

  // the tail stays on a failed entry, so the two pointers part after a write error
  issue_pointer_meets_tail_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !cq_clear && !track_valid && !write_error
    |-> issue_ptr == tail || $past(
      cq_clear
  ));

endmodule

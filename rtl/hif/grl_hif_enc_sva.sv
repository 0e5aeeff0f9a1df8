module grl_hif_enc_sva
  import grl_pkg::*;
  import grl_hif_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     [ TAGS-1:0] active,
    input logic                 abort_taken,
    input logic     [TAG_W-1:0] abort_tag,
    input logic                 offer_load,
    input logic     [TAG_W-1:0] done_tag,
    input logic                 ar_valid,
    input logic                 ar_ready,
    input logic                 ar_stop,
    input logic                 write_push,
    input logic                 write_room,
    input logic                 r_valid,
    input logic                 r_hold,
    input logic                 burst_valid,
    input logic                 burst_stop,
    input logic                 write_start,
    input logic     [TAG_W-1:0] write_tag,
    input logic                 out_valid,
    input enc_out_t             out,
    input logic                 b_valid,
    input logic                 track_valid
);

  abort_taken_only_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) abort_taken |-> active[abort_tag]);

  completion_offered_once :
  assert property (@(posedge clk) disable iff (!rst_n) offer_load |-> active[done_tag]);

  // the read request is held until taken unless its job stops
  read_request_held_or_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && !ar_ready |=>
    ar_valid || ar_stop);

  write_room_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) write_push |-> write_room);

  read_data_only_for_issued_burst :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> burst_valid && !burst_stop);

  read_data_held_at_stop :
  assert property (@(posedge clk) disable iff (!rst_n) r_hold |-> !r_valid);

  parity_in_reservation_order :
  assert property (@(posedge clk) disable iff (!rst_n) write_start |->
    out_valid && out.first && out.tag == write_tag);

  response_only_for_issued_write :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> track_valid);

endmodule

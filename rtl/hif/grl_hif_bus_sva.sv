module grl_hif_bus_sva
  import grl_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  fatal,
    input logic                  cq_clear,
    input logic                  cpl_aw_valid,
    input logic                  cpl_aw_ready,
    input logic [AXI_ADDR_W-1:0] cpl_aw_addr,
    input logic                  enc_ar_valid,
    input logic                  enc_ar_ready,
    input logic [AXI_ADDR_W-1:0] enc_ar_addr,
    input logic [ AXI_LEN_W-1:0] enc_ar_len,
    input logic                  w_valid,
    input logic                  w_free,
    input logic                  w_take,
    input logic                  skid_valid,
    input logic [AXI_DATA_W-1:0] skid_data,
    input logic [AXI_STRB_W-1:0] skid_strb,
    input logic                  skid_last,
    input logic [AXI_DATA_W-1:0] w_data,
    input logic [AXI_STRB_W-1:0] w_strb,
    input logic                  w_last,
    input logic                  order_push,
    input logic                  order_push_ready,
    input logic                  enc_admit_valid,
    input logic                  enc_admit_room,
    input logic                  enc_done_push,
    input logic                  enc_done_push_ready
);

  // completion entry address, withdrawn only by a fatal error or a ring clear
  cpl_aw_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_aw_valid && !cpl_aw_ready |=>
    cpl_aw_valid || fatal || $past(
      cq_clear
  ));

  cpl_aw_stable_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_aw_valid && !cpl_aw_ready |=>
    !cpl_aw_valid || $stable(
      cpl_aw_addr
  ));

  // encode read request, withdrawn only when its job stops
  enc_ar_stable_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n) enc_ar_valid && !enc_ar_ready |=>
    !enc_ar_valid || $stable(
      {enc_ar_addr, enc_ar_len}
  ));

  // write data skid entry
  skid_behind_held_beat :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> w_valid);

  no_beat_into_full_skid :
  assert property (@(posedge clk) disable iff (!rst_n) w_take |-> !skid_valid);

  skid_beat_sent_next :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid && w_free |=>
    w_valid && {w_data, w_strb, w_last} == $past(
      {skid_data, skid_strb, skid_last}
  ));

  // queues whose room is reserved before the push
  order_token_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_push_ready);

  encode_admit_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) enc_admit_valid |-> enc_admit_room);

  encode_done_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) enc_done_push |-> enc_done_push_ready);

  cover_skid_used :
  cover property (@(posedge clk) disable iff (!rst_n) skid_valid);

endmodule

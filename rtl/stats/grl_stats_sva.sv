module grl_stats_sva
  import grl_pkg::*;
#(
    parameter int unsigned STREAMS = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                  hif_stats_reg_valid,
    input logic                  hif_stats_reg_write,
    input logic [APB_ADDR_W-1:0] hif_stats_reg_addr,
    input logic                  stats_hif_reg_ready,
    input logic                  stats_hif_reg_error,

    input logic                     seq_stats_cpl_valid,
    input logic       [STREAMS-1:0] seq_stats_sense_valid,
    input sense_req_t [STREAMS-1:0] seq_stats_sense,
    input logic       [STREAMS-1:0] stream_groups_full,
    input logic                     snapshot,
    input logic                     clear
);

  // register window handshake
  reg_ready_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) stats_hif_reg_ready |-> $past(
      hif_stats_reg_valid, 2
  ));

  reg_ready_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    stats_hif_reg_ready |=> !stats_hif_reg_ready);

  reg_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) stats_hif_reg_error |-> stats_hif_reg_ready);

  reg_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    hif_stats_reg_valid && !stats_hif_reg_ready |=>
      hif_stats_reg_valid && $stable(
      hif_stats_reg_addr
  ) && $stable(
      hif_stats_reg_write
  ));

  control_only_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    (snapshot || clear) |-> hif_stats_reg_valid && hif_stats_reg_write);

  // a group record never overflows, since the combiner holds fewer senses than that
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    groups_never_full :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_stats_sense_valid[stream] |-> !stream_groups_full[stream]);

    // the record order relies on these group sizes
    group_size_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_stats_sense_valid[stream] |->
        seq_stats_sense[stream].req.group_size inside {4'd1, 4'd3, 4'd7, 4'd15});

    group_positions_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_stats_sense_valid[stream] |->
        seq_stats_sense[stream].req.position < seq_stats_sense[stream].req.group_size);
  end

  cover_snapshot :
  cover property (@(posedge clk) disable iff (!rst_n) snapshot && clear);

  // cover points
  cover_stats_snapshot_only :
  cover property (@(posedge clk) disable iff (!rst_n) snapshot && !clear);

  cover_stats_clear :
  cover property (@(posedge clk) disable iff (!rst_n) clear);

endmodule

// verilator lint_off SYNCASYNCNET
// disable iff reads rst_n outside a flop, the design itself only resets asynchronously
// verilator lint_off UNUSEDSIGNAL
// the checker takes whole structs and looks at a few fields
module grl_comb_sva
  import grl_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH   = 16,
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic        seq_comb_sense_valid,
    input sense_req_t  seq_comb_sense,
    input logic        comb_seq_sense_ready,
    input logic        comb_seq_done_valid,
    input sense_done_t comb_seq_done,
    input logic        nand_req_valid,
    input logic        nand_req_ready,
    input nand_req_t   nand_req,
    input logic        nand_data_valid,
    input logic        nand_data_ready,
    input nand_data_t  nand_data,
    input logic        comb_disp_col_valid,
    input comb_col_t   comb_disp_col,
    input logic        disp_comb_col_ready,

    input logic [QUEUE_COUNT_W-1:0] queue_count,
    input logic [        TAG_W-1:0] head_tag,
    input logic [  PAGE_BEAT_W-1:0] head_beats,
    input logic [  PAGE_BEAT_W-1:0] beat_count,
    input logic                     head_is_soft
);

  logic sense_take;
  logic beat_take;

  assign sense_take = seq_comb_sense_valid && comb_seq_sense_ready;
  assign beat_take  = nand_data_valid && nand_data_ready;

  // handshakes
  grl_hs_sva #(
      .WIDTH($bits(sense_req_t))
  ) u_sense_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (seq_comb_sense_valid),
      .ready  (comb_seq_sense_ready),
      .payload(seq_comb_sense)
  );

  grl_hs_sva #(
      .WIDTH($bits(nand_req_t))
  ) u_nand_req_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (nand_req_valid),
      .ready  (nand_req_ready),
      .payload(nand_req)
  );

  grl_hs_sva #(
      .WIDTH($bits(nand_data_t))
  ) u_nand_data_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (nand_data_valid),
      .ready  (nand_data_ready),
      .payload(nand_data)
  );

  grl_hs_sva #(
      .WIDTH($bits(comb_col_t))
  ) u_col_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (comb_disp_col_valid),
      .ready  (disp_comb_col_ready),
      .payload(comb_disp_col)
  );

  // sense requests
  soft_sense_not_built :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_comb_sense_valid |-> !seq_comb_sense.is_soft);

  hard_sense_alone_in_group :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_comb_sense_valid && !seq_comb_sense.is_soft
    |-> seq_comb_sense.req.group_size == SENSE_POS_W'(1)
        && seq_comb_sense.req.position == '0);

  sense_beats_match_geometry :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_comb_sense_valid
    |-> 32'(seq_comb_sense.req.beats)
        == 32'(seq_comb_sense.geom.n_cols) * (seq_comb_sense.geom.z512 ? 2 : 1)
           - 32'(seq_comb_sense.geom.shorten));

  queue_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n)
    sense_take |-> queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH));

  // page data
  data_only_when_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) nand_data_valid |-> queue_count != '0);

  data_for_hard_sense :
  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> !head_is_soft);

  data_tag_echoed :
  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> nand_data.tag == head_tag);

  data_last_on_final_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_take |-> nand_data.last == (beat_count == head_beats - PAGE_BEAT_W'(1)));

  done_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(comb_seq_done_valid));

  done_known :
  assert property (@(posedge clk) disable iff (!rst_n) comb_seq_done_valid |-> !$isunknown(
      comb_seq_done
  ));

  // columns
  column_is_hard :
  assert property (@(posedge clk) disable iff (!rst_n)
    comb_disp_col_valid |-> !comb_disp_col.is_soft);

endmodule
// verilator lint_on SYNCASYNCNET
// verilator lint_on UNUSEDSIGNAL

module grl_disp_obuf_own_sva
  import grl_pkg::*;
  import grl_disp_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input obuf_state_e [ OUT_BUFS-1:0]            state,
    input logic        [ OUT_BUFS-1:0][TAG_W-1:0] owner,
    input logic                                   alloc_valid,
    input logic        [OUT_BUF_W-1:0]            alloc_buf,
    input logic        [    TAG_W-1:0]            alloc_tag,
    input eng_state_e                             engine_state,
    input logic        [OUT_BUF_W-1:0]            engine_buf,
    input logic                                   read_issue,
    input logic                                   wr_cmd_valid,
    input logic        [    TAG_W-1:0]            wr_cmd_tag,
    input logic                                   write_valid,
    input logic        [OUT_BUF_W-1:0]            write_buf,
    input logic                                   wr_done_valid,
    input logic        [    TAG_W-1:0]            wr_done_tag
);

  obuf_state_e [OUT_BUFS-1:0] last_state_q;
  logic [OUT_BUFS-1:0][TAG_W-1:0] last_owner_q;
  logic [OUT_BUFS-1:0] alloc_q;
  logic [TAG_W-1:0] alloc_tag_q;
  logic engine_busy;
  logic [OUT_BUFS-1:0] done_match;

  // kept here rather than in $past, which Verilator 5.052 mixes across generate instances
  always_ff @(posedge clk) begin
    last_state_q <= state;
    last_owner_q <= owner;
    for (int i = 0; i < OUT_BUFS; i++) begin
      alloc_q[i] <= alloc_valid && alloc_buf == OUT_BUF_W'(i);
    end
    alloc_tag_q <= alloc_tag;
  end

  assign engine_busy = engine_state == ENG_CMD || engine_state == ENG_READ;

  for (genvar i = 0; i < OUT_BUFS; i++) begin : g_buf
    assign done_match[i] = state[i] == OBUF_WAIT && owner[i] == wr_done_tag;

    owner_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      last_state_q[i] != OBUF_FREE && state[i] != OBUF_FREE |-> owner[i] == last_owner_q[i]);

    owned_only_by_alloc :
    assert property (@(posedge clk) disable iff (!rst_n)
      last_state_q[i] == OBUF_FREE && state[i] != OBUF_FREE |-> alloc_q[i] && owner[i] == alloc_tag_q);
  end

  engine_on_writing_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) engine_busy |-> state[engine_buf] == OBUF_WRITE);

  read_of_writing_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> state[engine_buf] == OBUF_WRITE);

  command_names_owner :
  assert property (@(posedge clk) disable iff (!rst_n) wr_cmd_valid |-> wr_cmd_tag == owner[engine_buf]);

  fill_apart_from_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && read_issue |-> write_buf != engine_buf);

  done_frees_one :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done_valid |-> $onehot0(done_match));

endmodule

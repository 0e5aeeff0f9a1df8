module grl_disp_obuf_own_formal
  import grl_pkg::*;
  import grl_disp_pkg::*;
(
    input logic clk,

    input logic                 port_enable,
    input logic                 alloc_valid,
    input logic [OUT_BUF_W-1:0] alloc_buf,
    input logic [    TAG_W-1:0] alloc_tag,

    input logic                   write_valid,
    input logic [  OUT_BUF_W-1:0] write_buf,
    input logic [OBUF_ADDR_W-1:0] write_addr,
    input logic [OBUF_WORD_W-1:0] write_data,

    input logic                  beats_valid,
    input logic [ OUT_BUF_W-1:0] beats_buf,
    input logic [OUT_BEAT_W-1:0] beats,

    input logic                 checked_valid,
    input logic [OUT_BUF_W-1:0] checked_buf,

    input logic        outbuf_valid,
    input outbuf_cmd_t outbuf,
    input logic        wr_cmd_ready,
    input logic        wr_beat_ready,
    input logic        wr_done_valid,
    input wr_done_t    wr_done
);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  logic                                  outbuf_ready;
  logic                                  wr_cmd_valid;
  wr_cmd_t                               wr_cmd;
  logic                                  wr_beat_valid;
  wr_beat_t                              wr_beat;
  obuf_state_e [OUT_BUFS-1:0]            state;
  logic        [OUT_BUFS-1:0][TAG_W-1:0] owner;
  logic        [OUT_BUFS-1:0]            free;

  grl_disp_obuf u_obuf (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .port_enable           (port_enable),
      .alloc_valid           (alloc_valid),
      .alloc_buf             (alloc_buf),
      .alloc_tag             (alloc_tag),
      .obuf_write_valid      (write_valid),
      .obuf_write_buf        (write_buf),
      .obuf_write_addr       (write_addr),
      .obuf_write_data       (write_data),
      .obuf_beats_valid      (beats_valid),
      .obuf_beats_buf        (beats_buf),
      .obuf_beats            (beats),
      .obuf_checked_valid    (checked_valid),
      .obuf_checked_buf      (checked_buf),
      .seq_disp_outbuf_valid (outbuf_valid),
      .seq_disp_outbuf       (outbuf),
      .disp_seq_outbuf_ready (outbuf_ready),
      .disp_hif_wr_cmd_valid (wr_cmd_valid),
      .disp_hif_wr_cmd       (wr_cmd),
      .hif_disp_wr_cmd_ready (wr_cmd_ready),
      .disp_hif_wr_beat_valid(wr_beat_valid),
      .disp_hif_wr_beat      (wr_beat),
      .hif_disp_wr_beat_ready(wr_beat_ready),
      .hif_wr_done_valid     (wr_done_valid),
      .hif_wr_done           (wr_done),
      .obuf_state            (state),
      .obuf_tag              (owner),
      .obuf_free             (free)
  );

  // the drain, the sequencer and the host interface as the dispatcher's checker holds them;
  // a job holds at most one buffer, so no two held buffers share a tag
  logic [OUT_BUFS-1:0] done_match;
  logic [OUT_BUFS-1:0] tag_held;

  for (genvar i = 0; i < OUT_BUFS; i++) begin : g_match
    assign done_match[i] = state[i] == OBUF_WAIT && owner[i] == wr_done.tag;
    assign tag_held[i]   = state[i] != OBUF_FREE && owner[i] == alloc_tag;
  end

  always_comb begin
    if (rst_n) begin
      alloc_into_free : assume (!alloc_valid || (free[alloc_buf] && tag_held == '0));
      write_into_filling : assume (!write_valid || state[write_buf] == OBUF_FILL);
      beats_of_filling : assume (!beats_valid || state[beats_buf] == OBUF_FILL);
      checked_filling : assume (!checked_valid || state[checked_buf] == OBUF_FILL);
      command_on_checked :
      assume (!outbuf_valid || (state[outbuf.out_buf] == OBUF_CHECKED
          && owner[outbuf.out_buf] == outbuf.tag));
      done_of_written : assume (!wr_done_valid || done_match != '0);
    end
  end

  logic engine_busy;
  logic [OUT_BUF_W-1:0] engine_buf;

  assign engine_busy = u_obuf.eng_state_q == 2'd1 || u_obuf.eng_state_q == 2'd2;
  assign engine_buf  = u_obuf.eng_buf_q;

  for (genvar i = 0; i < OUT_BUFS; i++) begin : g_buf
    logic                    past_valid_q;
    obuf_state_e             past_state_q;
    logic        [TAG_W-1:0] past_owner_q;
    logic                    past_alloc_q;
    logic        [TAG_W-1:0] past_alloc_tag_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        past_valid_q <= 1'b0;
        past_state_q <= OBUF_FREE;
        past_owner_q <= '0;
        past_alloc_q <= 1'b0;
        past_alloc_tag_q <= '0;
      end else begin
        past_valid_q <= 1'b1;
        past_state_q <= state[i];
        past_owner_q <= owner[i];
        past_alloc_q <= alloc_valid && alloc_buf == OUT_BUF_W'(i);
        past_alloc_tag_q <= alloc_tag;
      end
    end

    always_comb begin
      if (rst_n) begin
        // one owner from allocation to free
        owner_kept :
        assert (!(past_valid_q && past_state_q != OBUF_FREE && state[i] != OBUF_FREE)
            || owner[i] == past_owner_q);
        owned_only_by_alloc :
        assert (!(past_valid_q && past_state_q == OBUF_FREE
            && state[i] != OBUF_FREE) || (past_alloc_q && owner[i] == past_alloc_tag_q));
      end
    end

    always_comb begin
      if (rst_n) begin
        reallocated :
        cover (past_alloc_q && past_owner_q != past_alloc_tag_q && state[1-i] == OBUF_WAIT);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // the write engine reads only the buffer it writes out, for that buffer's owner
      engine_on_writing_buffer : assert (!engine_busy || state[engine_buf] == OBUF_WRITE);
      read_of_writing_buffer : assert (!u_obuf.read_issue || state[engine_buf] == OBUF_WRITE);
      command_names_owner : assert (!wr_cmd_valid || wr_cmd.tag == owner[engine_buf]);
      fill_apart_from_read :
      assert (!(write_valid && u_obuf.read_issue && write_buf == engine_buf));
      done_frees_one : assert (!wr_done_valid || (done_match & (done_match - 1'b1)) == '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      fill_beside_write : cover (write_valid && u_obuf.read_issue);
      done_beside_fill : cover (wr_done_valid && state[0] == OBUF_FILL && state[1] == OBUF_WAIT);
    end
  end

endmodule

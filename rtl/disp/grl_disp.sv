module grl_disp
  import grl_pkg::*;
  import grl_disp_pkg::*;
#(
  parameter int unsigned STREAMS = 1
) (
  input logic clk,
  input logic rst_n,

  // column streams
  input  logic      [STREAMS-1:0] comb_disp_col_valid,
  input  comb_col_t [STREAMS-1:0] comb_disp_col,
  output logic      [STREAMS-1:0] disp_comb_col_ready,

  // hard decoder
  output logic                        disp_hdec_load_valid,
  output hdec_load_t                  disp_hdec_load,
  input  logic                        hdec_disp_load_ready,
  input  logic       [HDEC_BANKS-1:0] hdec_disp_bank_free,
  input  logic                        hdec_disp_done_valid,
  input  hdec_done_t                  hdec_disp_done,
  output logic                        disp_hdec_done_ready,
  output logic                        disp_hdec_cmd_valid,
  output hdec_cmd_t                   disp_hdec_cmd,
  input  logic                        hdec_disp_cmd_ready,
  input  logic                        hdec_disp_drain_valid,
  input  drain_col_t                  hdec_disp_drain,
  output logic                        disp_hdec_drain_ready,

  // checker
  output logic         disp_chk_col_valid,
  output drain_col_t   disp_chk_col,
  input  logic         chk_disp_col_ready,
  input  logic         chk_disp_verdict_valid,
  input  chk_verdict_t chk_disp_verdict,

  // sequencer
  output logic                    disp_seq_decode_valid,
  output decode_res_t             disp_seq_decode,
  output logic                    disp_seq_check_valid,
  output check_res_t              disp_seq_check,
  input  logic                    seq_disp_outbuf_valid,
  input  outbuf_cmd_t             seq_disp_outbuf,
  output logic                    disp_seq_outbuf_ready,
  input  logic                    seq_disp_abort_valid,
  input  logic        [TAG_W-1:0] seq_disp_abort_tag,
  output logic        [ TAGS-1:0] disp_seq_tag_busy,

  // payload writes
  output logic     disp_hif_wr_cmd_valid,
  output wr_cmd_t  disp_hif_wr_cmd,
  input  logic     hif_disp_wr_cmd_ready,
  output logic     disp_hif_wr_beat_valid,
  output wr_beat_t disp_hif_wr_beat,
  input  logic     hif_disp_wr_beat_ready,
  input  logic     hif_wr_done_valid,
  input  wr_done_t hif_wr_done
);

  logic port_enable_q;

  logic [HDEC_BANKS-1:0] bank_grantable;
  logic load_grant_valid;
  logic [HDEC_BANK_W-1:0] load_grant_bank;
  logic [TAG_W-1:0] load_grant_tag;
  logic load_grant_abort;
  logic load_sent_valid;
  logic [HDEC_BANK_W-1:0] load_sent_bank;
  logic load_sent_last;
  logic load_sent_error;

  logic [STREAMS-1:0] stream_head_valid;
  logic [STREAMS-1:0][TAG_W-1:0] stream_head_tag;
  logic [STREAMS-1:0] stream_tail_valid;
  logic [STREAMS-1:0][TAG_W-1:0] stream_tail_tag;

  bank_state_e [HDEC_BANKS-1:0] bank_state;
  logic [HDEC_BANKS-1:0][TAG_W-1:0] bank_tag;

  logic drain_busy;
  logic drain_end_valid;
  logic drain_start_valid;
  logic [OUT_BUF_W-1:0] drain_start_buf;
  logic [TAG_W-1:0] drain_start_tag;

  logic obuf_write_valid;
  logic [OUT_BUF_W-1:0] obuf_write_buf;
  logic [OBUF_ADDR_W-1:0] obuf_write_addr;
  logic [OBUF_WORD_W-1:0] obuf_write_data;
  logic obuf_beats_valid;
  logic [OUT_BUF_W-1:0] obuf_beats_buf;
  logic [OUT_BEAT_W-1:0] obuf_beats;
  logic obuf_checked_valid;
  logic [OUT_BUF_W-1:0] obuf_checked_buf;

  obuf_state_e [OUT_BUFS-1:0] obuf_state;
  logic [OUT_BUFS-1:0][TAG_W-1:0] obuf_tag;
  logic [OUT_BUFS-1:0] obuf_free;

  // no port takes or offers a transfer before the first cycle out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_enable_q <= 1'b0;
    end else begin
      port_enable_q <= 1'b1;
    end
  end

  grl_disp_load #(
      .STREAMS(STREAMS)
  ) u_load (
      .clk                 (clk),
      .rst_n               (rst_n),
      .port_enable         (port_enable_q),
      .comb_disp_col_valid (comb_disp_col_valid),
      .comb_disp_col       (comb_disp_col),
      .disp_comb_col_ready (disp_comb_col_ready),
      .disp_hdec_load_valid(disp_hdec_load_valid),
      .disp_hdec_load      (disp_hdec_load),
      .hdec_disp_load_ready(hdec_disp_load_ready),
      .seq_disp_abort_valid(seq_disp_abort_valid),
      .seq_disp_abort_tag  (seq_disp_abort_tag),
      .bank_grantable      (bank_grantable),
      .load_grant_valid    (load_grant_valid),
      .load_grant_bank     (load_grant_bank),
      .load_grant_tag      (load_grant_tag),
      .load_grant_abort    (load_grant_abort),
      .load_sent_valid     (load_sent_valid),
      .load_sent_bank      (load_sent_bank),
      .load_sent_last      (load_sent_last),
      .load_sent_error     (load_sent_error),
      .stream_head_valid   (stream_head_valid),
      .stream_head_tag     (stream_head_tag),
      .stream_tail_valid   (stream_tail_valid),
      .stream_tail_tag     (stream_tail_tag)
  );

  grl_disp_bank u_bank (
      .clk                  (clk),
      .rst_n                (rst_n),
      .port_enable          (port_enable_q),
      .hdec_disp_bank_free  (hdec_disp_bank_free),
      .bank_grantable       (bank_grantable),
      .load_grant_valid     (load_grant_valid),
      .load_grant_bank      (load_grant_bank),
      .load_grant_tag       (load_grant_tag),
      .load_grant_abort     (load_grant_abort),
      .load_sent_valid      (load_sent_valid),
      .load_sent_bank       (load_sent_bank),
      .load_sent_last       (load_sent_last),
      .load_sent_error      (load_sent_error),
      .seq_disp_abort_valid (seq_disp_abort_valid),
      .seq_disp_abort_tag   (seq_disp_abort_tag),
      .hdec_disp_done_valid (hdec_disp_done_valid),
      .hdec_disp_done       (hdec_disp_done),
      .disp_hdec_done_ready (disp_hdec_done_ready),
      .disp_hdec_cmd_valid  (disp_hdec_cmd_valid),
      .disp_hdec_cmd        (disp_hdec_cmd),
      .hdec_disp_cmd_ready  (hdec_disp_cmd_ready),
      .drain_busy           (drain_busy),
      .obuf_free            (obuf_free),
      .drain_end_valid      (drain_end_valid),
      .drain_start_valid    (drain_start_valid),
      .drain_start_buf      (drain_start_buf),
      .drain_start_tag      (drain_start_tag),
      .disp_seq_decode_valid(disp_seq_decode_valid),
      .disp_seq_decode      (disp_seq_decode),
      .bank_state           (bank_state),
      .bank_tag             (bank_tag)
  );

  grl_disp_drain u_drain (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .port_enable           (port_enable_q),
      .drain_start_valid     (drain_start_valid),
      .drain_start_buf       (drain_start_buf),
      .hdec_disp_drain_valid (hdec_disp_drain_valid),
      .hdec_disp_drain       (hdec_disp_drain),
      .disp_hdec_drain_ready (disp_hdec_drain_ready),
      .disp_chk_col_valid    (disp_chk_col_valid),
      .disp_chk_col          (disp_chk_col),
      .chk_disp_col_ready    (chk_disp_col_ready),
      .chk_disp_verdict_valid(chk_disp_verdict_valid),
      .chk_disp_verdict      (chk_disp_verdict),
      .disp_seq_check_valid  (disp_seq_check_valid),
      .disp_seq_check        (disp_seq_check),
      .drain_busy            (drain_busy),
      .drain_end_valid       (drain_end_valid),
      .obuf_write_valid      (obuf_write_valid),
      .obuf_write_buf        (obuf_write_buf),
      .obuf_write_addr       (obuf_write_addr),
      .obuf_write_data       (obuf_write_data),
      .obuf_beats_valid      (obuf_beats_valid),
      .obuf_beats_buf        (obuf_beats_buf),
      .obuf_beats            (obuf_beats),
      .obuf_checked_valid    (obuf_checked_valid),
      .obuf_checked_buf      (obuf_checked_buf)
  );

  grl_disp_obuf u_obuf (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .port_enable           (port_enable_q),
      .alloc_valid           (drain_start_valid),
      .alloc_buf             (drain_start_buf),
      .alloc_tag             (drain_start_tag),
      .obuf_write_valid      (obuf_write_valid),
      .obuf_write_buf        (obuf_write_buf),
      .obuf_write_addr       (obuf_write_addr),
      .obuf_write_data       (obuf_write_data),
      .obuf_beats_valid      (obuf_beats_valid),
      .obuf_beats_buf        (obuf_beats_buf),
      .obuf_beats            (obuf_beats),
      .obuf_checked_valid    (obuf_checked_valid),
      .obuf_checked_buf      (obuf_checked_buf),
      .seq_disp_outbuf_valid (seq_disp_outbuf_valid),
      .seq_disp_outbuf       (seq_disp_outbuf),
      .disp_seq_outbuf_ready (disp_seq_outbuf_ready),
      .disp_hif_wr_cmd_valid (disp_hif_wr_cmd_valid),
      .disp_hif_wr_cmd       (disp_hif_wr_cmd),
      .hif_disp_wr_cmd_ready (hif_disp_wr_cmd_ready),
      .disp_hif_wr_beat_valid(disp_hif_wr_beat_valid),
      .disp_hif_wr_beat      (disp_hif_wr_beat),
      .hif_disp_wr_beat_ready(hif_disp_wr_beat_ready),
      .hif_wr_done_valid     (hif_wr_done_valid),
      .hif_wr_done           (hif_wr_done),
      .obuf_state            (obuf_state),
      .obuf_tag              (obuf_tag),
      .obuf_free             (obuf_free)
  );

  // tags holding a bank, an output buffer or a column waiting here
  always_comb begin
    disp_seq_tag_busy = '0;
    for (int b = 0; b < HDEC_BANKS; b++) begin
      if (bank_state[b] != BANK_FREE) begin
        disp_seq_tag_busy[bank_tag[b]] = 1'b1;
      end
    end
    for (int i = 0; i < OUT_BUFS; i++) begin
      if (obuf_state[i] != OBUF_FREE) begin
        disp_seq_tag_busy[obuf_tag[i]] = 1'b1;
      end
    end
    for (int s = 0; s < STREAMS; s++) begin
      if (stream_head_valid[s]) begin
        disp_seq_tag_busy[stream_head_tag[s]] = 1'b1;
      end
      if (stream_tail_valid[s]) begin
        disp_seq_tag_busy[stream_tail_tag[s]] = 1'b1;
      end
    end
  end

endmodule

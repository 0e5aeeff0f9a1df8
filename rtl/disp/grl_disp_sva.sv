module grl_disp_sva
  import grl_pkg::*;
  import grl_disp_pkg::*;
#(
    parameter int unsigned STREAMS = 1,
    parameter int unsigned CORES = 1,
    localparam int unsigned DECODERS = 1 + CORES,
    localparam int unsigned DEC_W = $clog2(DECODERS)
) (
    input logic clk,
    input logic rst_n,

    input logic      [STREAMS-1:0] comb_disp_col_valid,
    input comb_col_t [STREAMS-1:0] comb_disp_col,
    input logic      [STREAMS-1:0] disp_comb_col_ready,

    input logic                        disp_hdec_load_valid,
    input hdec_load_t                  disp_hdec_load,
    input logic                        hdec_disp_load_ready,
    input logic       [HDEC_BANKS-1:0] hdec_disp_bank_free,
    input logic                        hdec_disp_done_valid,
    input hdec_done_t                  hdec_disp_done,
    input logic                        disp_hdec_done_ready,
    input logic                        disp_hdec_cmd_valid,
    input hdec_cmd_t                   disp_hdec_cmd,
    input logic                        hdec_disp_cmd_ready,
    input logic                        hdec_disp_drain_valid,
    input drain_col_t                  hdec_disp_drain,
    input logic                        disp_hdec_drain_ready,

    input logic       [CORES-1:0]                 disp_sdec_load_valid,
    input sdec_load_t [CORES-1:0]                 disp_sdec_load,
    input logic       [CORES-1:0]                 sdec_disp_load_ready,
    input logic       [CORES-1:0][SDEC_BANKS-1:0] sdec_disp_bank_free,
    input logic       [CORES-1:0]                 sdec_disp_done_valid,
    input sdec_done_t [CORES-1:0]                 sdec_disp_done,
    input logic       [CORES-1:0]                 disp_sdec_done_ready,
    input logic       [CORES-1:0]                 disp_sdec_cmd_valid,
    input sdec_cmd_t  [CORES-1:0]                 disp_sdec_cmd,
    input logic       [CORES-1:0]                 sdec_disp_cmd_ready,
    input logic       [CORES-1:0]                 sdec_disp_drain_valid,
    input drain_col_t [CORES-1:0]                 sdec_disp_drain,
    input logic       [CORES-1:0]                 disp_sdec_drain_ready,

    input logic         disp_chk_col_valid,
    input drain_col_t   disp_chk_col,
    input logic         chk_disp_col_ready,
    input logic         chk_disp_verdict_valid,
    // only the tags of the verdict and of the write done are checked here
    // verilator lint_off UNUSEDSIGNAL
    input chk_verdict_t chk_disp_verdict,

    input logic                   seq_disp_outbuf_valid,
    input outbuf_cmd_t            seq_disp_outbuf,
    input logic                   disp_seq_outbuf_ready,
    input logic        [TAGS-1:0] disp_seq_tag_busy,

    input logic     disp_hif_wr_cmd_valid,
    input wr_cmd_t  disp_hif_wr_cmd,
    input logic     hif_disp_wr_cmd_ready,
    input logic     disp_hif_wr_beat_valid,
    input wr_beat_t disp_hif_wr_beat,
    input logic     hif_disp_wr_beat_ready,
    input logic     hif_wr_done_valid,
    input wr_done_t hif_wr_done,
    // verilator lint_on UNUSEDSIGNAL

    input logic                                                    load_grant_valid,
    input logic        [      DEC_W-1:0]                           load_grant_dec,
    input logic        [ DEC_BANK_W-1:0]                           load_grant_bank,
    input logic        [      TAG_W-1:0]                           load_grant_tag,
    input bank_state_e [   DECODERS-1:0][DEC_BANKS-1:0]            bank_state,
    input logic        [   DECODERS-1:0][DEC_BANKS-1:0][TAG_W-1:0] bank_tag,
    input logic        [   DECODERS-1:0][DEC_BANKS-1:0]            dec_bank_free,
    input logic        [      DEC_W-1:0]                           drain_src,
    input obuf_state_e [   OUT_BUFS-1:0]                           obuf_state,
    input logic        [   OUT_BUFS-1:0][    TAG_W-1:0]            obuf_tag,
    input logic                                                    drain_busy,
    input logic                                                    drain_start_valid,
    input logic                                                    obuf_write_valid,
    input logic        [  OUT_BUF_W-1:0]                           obuf_write_buf,
    input logic        [OBUF_ADDR_W-1:0]                           obuf_write_addr,
    input logic                                                    obuf_beats_valid,
    input logic        [ OUT_BEAT_W-1:0]                           obuf_beats,
    input logic                                                    obuf_checked_valid,
    input logic        [  OUT_BUF_W-1:0]                           obuf_checked_buf
);

  // handshakes
  for (genvar s = 0; s < STREAMS; s++) begin : g_stream_hs
    grl_hs_sva #(
        .WIDTH($bits(comb_col_t))
    ) u_col_hs (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (comb_disp_col_valid[s]),
        .ready  (disp_comb_col_ready[s]),
        .payload(comb_disp_col[s])
    );

  end

  grl_hs_sva #(
      .WIDTH($bits(hdec_load_t))
  ) u_load_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (disp_hdec_load_valid),
      .ready  (hdec_disp_load_ready),
      .payload(disp_hdec_load)
  );

  grl_hs_sva #(
      .WIDTH($bits(hdec_done_t))
  ) u_done_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (hdec_disp_done_valid),
      .ready  (disp_hdec_done_ready),
      .payload(hdec_disp_done)
  );

  grl_hs_sva #(
      .WIDTH($bits(hdec_cmd_t))
  ) u_cmd_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (disp_hdec_cmd_valid),
      .ready  (hdec_disp_cmd_ready),
      .payload(disp_hdec_cmd)
  );

  grl_hs_sva #(
      .WIDTH($bits(drain_col_t))
  ) u_drain_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (hdec_disp_drain_valid),
      .ready  (disp_hdec_drain_ready),
      .payload(hdec_disp_drain)
  );

  grl_hs_sva #(
      .WIDTH($bits(drain_col_t))
  ) u_chk_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (disp_chk_col_valid),
      .ready  (chk_disp_col_ready),
      .payload(disp_chk_col)
  );

  grl_hs_sva #(
      .WIDTH($bits(outbuf_cmd_t))
  ) u_outbuf_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (seq_disp_outbuf_valid),
      .ready  (disp_seq_outbuf_ready),
      .payload(seq_disp_outbuf)
  );

  grl_hs_sva #(
      .WIDTH($bits(wr_cmd_t))
  ) u_wr_cmd_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (disp_hif_wr_cmd_valid),
      .ready  (hif_disp_wr_cmd_ready),
      .payload(disp_hif_wr_cmd)
  );

  grl_hs_sva #(
      .WIDTH($bits(wr_beat_t))
  ) u_wr_beat_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (disp_hif_wr_beat_valid),
      .ready  (hif_disp_wr_beat_ready),
      .payload(disp_hif_wr_beat)
  );

  for (genvar k = 0; k < CORES; k++) begin : g_core_hs
    grl_hs_sva #(
        .WIDTH($bits(sdec_load_t))
    ) u_load_hs (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (disp_sdec_load_valid[k]),
        .ready  (sdec_disp_load_ready[k]),
        .payload(disp_sdec_load[k])
    );

    grl_hs_sva #(
        .WIDTH($bits(sdec_done_t))
    ) u_done_hs (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (sdec_disp_done_valid[k]),
        .ready  (disp_sdec_done_ready[k]),
        .payload(sdec_disp_done[k])
    );

    grl_hs_sva #(
        .WIDTH($bits(sdec_cmd_t))
    ) u_cmd_hs (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (disp_sdec_cmd_valid[k]),
        .ready  (sdec_disp_cmd_ready[k]),
        .payload(disp_sdec_cmd[k])
    );

    grl_hs_sva #(
        .WIDTH($bits(drain_col_t))
    ) u_drain_hs (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (sdec_disp_drain_valid[k]),
        .ready  (disp_sdec_drain_ready[k]),
        .payload(sdec_disp_drain[k])
    );
  end

  // every decoder's ports seen alike, the hard decoder first
  logic [DECODERS-1:0] load_valid;
  logic [DECODERS-1:0][DEC_BANK_W-1:0] load_bank;
  logic [DECODERS-1:0][TAG_W-1:0] load_tag;
  logic [DECODERS-1:0] done_valid;
  logic [DECODERS-1:0][DEC_BANK_W-1:0] done_bank;
  logic [DECODERS-1:0][TAG_W-1:0] done_tag;
  logic [DECODERS-1:0] cmd_valid;
  logic [DECODERS-1:0][DEC_BANK_W-1:0] cmd_bank;
  bank_cmd_e [DECODERS-1:0] cmd_kind;
  logic [DECODERS-1:0] drain_valid;

  assign load_valid[0] = disp_hdec_load_valid;
  assign load_bank[0] = disp_hdec_load.bank;
  assign load_tag[0] = disp_hdec_load.tag;
  assign done_valid[0] = hdec_disp_done_valid;
  assign done_bank[0] = hdec_disp_done.bank;
  assign done_tag[0] = hdec_disp_done.tag;
  assign cmd_valid[0] = disp_hdec_cmd_valid;
  assign cmd_bank[0] = disp_hdec_cmd.bank;
  assign cmd_kind[0] = disp_hdec_cmd.cmd;
  assign drain_valid[0] = hdec_disp_drain_valid;

  for (genvar k = 0; k < CORES; k++) begin : g_core_view
    assign load_valid[1+k] = disp_sdec_load_valid[k];
    assign load_bank[1+k] = disp_sdec_load[k].bank;
    assign load_tag[1+k] = disp_sdec_load[k].tag;
    assign done_valid[1+k] = sdec_disp_done_valid[k];
    assign done_bank[1+k] = sdec_disp_done[k].bank;
    assign done_tag[1+k] = sdec_disp_done[k].tag;
    assign cmd_valid[1+k] = disp_sdec_cmd_valid[k];
    assign cmd_bank[1+k] = disp_sdec_cmd[k].bank;
    assign cmd_kind[1+k] = disp_sdec_cmd[k].cmd;
    assign drain_valid[1+k] = sdec_disp_drain_valid[k];
  end

  // bank ownership
  grant_to_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_grant_valid |-> 32'(load_grant_dec) < DECODERS &&
                         bank_state[load_grant_dec][load_grant_bank] == BANK_FREE &&
                         dec_bank_free[load_grant_dec][load_grant_bank]);

  for (genvar d = 0; d < DECODERS; d++) begin : g_dec
    load_to_granted_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      load_valid[d] |-> bank_state[d][load_bank[d]] == BANK_FILL &&
                        bank_tag[d][load_bank[d]] == load_tag[d]);

    done_for_decoding_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      done_valid[d] |-> bank_state[d][done_bank[d]] == BANK_BUSY &&
                        bank_tag[d][done_bank[d]] == done_tag[d]);

    stop_for_decoding_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid[d] && cmd_kind[d] == BANK_CMD_STOP |->
        bank_state[d][cmd_bank[d]] inside {BANK_BUSY, BANK_RELEASE});

    release_for_released_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid[d] && cmd_kind[d] == BANK_CMD_RELEASE |->
        bank_state[d][cmd_bank[d]] == BANK_RELEASE);

    drain_for_draining_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid[d] && cmd_kind[d] == BANK_CMD_DRAIN |->
        bank_state[d][cmd_bank[d]] == BANK_DRAIN && drain_busy && drain_src == DEC_W'(d));

    cmd_known :
    assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid[d] |-> cmd_kind[d] inside {BANK_CMD_DRAIN, BANK_CMD_RELEASE, BANK_CMD_STOP});

    drain_only_when_started :
    assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid[d] |-> drain_busy && drain_src == DEC_W'(d));

    for (genvar b = 0; b < DEC_BANKS; b++) begin : g_bank
      tag_busy_covers_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
        bank_state[d][b] != BANK_FREE |-> disp_seq_tag_busy[bank_tag[d][b]]);
    end
  end

  // bank owner and release time, also proved by make formal on grl_disp_bank
  localparam int unsigned RELEASE_BOUND = 6;

  logic [DECODERS-1:0] done_taken;
  logic [DECODERS-1:0] done_stopped;

  assign done_taken[0]   = hdec_disp_done_valid && disp_hdec_done_ready;
  assign done_stopped[0] = hdec_disp_done.stopped;

  for (genvar k = 0; k < CORES; k++) begin : g_core_done
    assign done_taken[1+k]   = sdec_disp_done_valid[k] && disp_sdec_done_ready[k];
    assign done_stopped[1+k] = sdec_disp_done[k].stopped;
  end

  // decoder release lag
  // the decoders take at most one cycle, and the bound is looser for the dispatcher unit test's
  // decoder models, which free a bank after a random delay
  localparam int unsigned FREE_BOUND = 4;

  // cycles in which a decoder holds off a command do not count toward the release bound
  logic [DECODERS-1:0] cmd_held_off;

  assign cmd_held_off[0] = disp_hdec_cmd_valid && !hdec_disp_cmd_ready;

  for (genvar k = 0; k < CORES; k++) begin : g_core_cmd
    assign cmd_held_off[1+k] = disp_sdec_cmd_valid[k] && !sdec_disp_cmd_ready[k];
  end

  logic [DECODERS-1:0][DEC_BANKS-1:0] grant_hit;
  logic [TAG_W-1:0] grant_tag_q;

  always_comb begin
    grant_hit = '0;
    if (load_grant_valid) begin
      grant_hit[load_grant_dec][load_grant_bank] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    grant_tag_q <= load_grant_tag;
  end

  for (genvar d = 0; d < DECODERS; d++) begin : g_owner
    for (genvar b = 0; b < DEC_BANKS; b++) begin : g_bank
      logic [3:0] release_age_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          release_age_q <= '0;
        end else if (bank_state[d][b] != BANK_RELEASE) begin
          release_age_q <= '0;
        end else if (!cmd_held_off[d] && release_age_q != '1) begin
          release_age_q <= release_age_q + 1'b1;
        end
      end

      logic free_wait;
      logic [3:0] free_wait_q;

      assign free_wait = bank_state[d][b] == BANK_FREE && !dec_bank_free[d][b];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          free_wait_q <= '0;
        end else if (!free_wait) begin
          free_wait_q <= '0;
        end else if (free_wait_q != '1) begin
          free_wait_q <= free_wait_q + 1'b1;
        end
      end

      bank_state_legal :
      assert property (@(posedge clk) disable iff (!rst_n)
        bank_state[d][b] inside {BANK_FREE, BANK_FILL, BANK_BUSY, BANK_RELEASE, BANK_DRAIN});

      owner_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
        bank_state[d][b] != BANK_FREE |=>
          bank_state[d][b] == BANK_FREE || $stable(
          bank_tag[d][b]
      ));

      owned_only_by_grant :
      assert property (@(posedge clk) disable iff (!rst_n)
        bank_state[d][b] == BANK_FREE && !grant_hit[d][b] |=> bank_state[d][b] == BANK_FREE);

      grant_taken :
      assert property (@(posedge clk) disable iff (!rst_n)
        grant_hit[d][b] |=> bank_state[d][b] == BANK_FILL && bank_tag[d][b] == grant_tag_q);

      stopped_released :
      assert property (@(posedge clk) disable iff (!rst_n)
        done_taken[d] && done_bank[d] == DEC_BANK_W'(b) && done_stopped[d] |=>
          bank_state[d][b] == BANK_RELEASE);

      release_bounded :
      assert property (@(posedge clk) disable iff (!rst_n) 32'(release_age_q) < RELEASE_BOUND);

      // a bank the decoder never returns would never be granted again
      decoder_free_bounded :
      assert property (@(posedge clk) disable iff (!rst_n)
        free_wait |-> 32'(free_wait_q) < FREE_BOUND);

      cover_disp_free_wait :
      cover property (@(posedge clk) disable iff (!rst_n) free_wait);
    end
  end

  // one bank of all decoders drains at a time, so the end of a drain names it
  logic [DECODERS*DEC_BANKS-1:0] draining;
  for (genvar d = 0; d < DECODERS; d++) begin : g_draining
    for (genvar b = 0; b < DEC_BANKS; b++) begin : g_bank
      assign draining[d*DEC_BANKS+b] = bank_state[d][b] == BANK_DRAIN;
    end
  end

  one_bank_draining :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(draining));

  one_drain_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) drain_start_valid |-> !drain_busy);

  // output buffers
  outbuf_cmd_on_checked_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_disp_outbuf_valid |-> obuf_state[seq_disp_outbuf.out_buf] == OBUF_CHECKED &&
                              obuf_tag[seq_disp_outbuf.out_buf] == seq_disp_outbuf.tag);

  buffer_write_into_filling_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
    obuf_write_valid |-> obuf_state[obuf_write_buf] == OBUF_FILL &&
                         32'(obuf_write_addr) < OBUF_DEPTH);

  verdict_while_draining :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_disp_verdict_valid |-> drain_busy && obuf_state[obuf_checked_buf] == OBUF_FILL &&
                               obuf_tag[obuf_checked_buf] == chk_disp_verdict.tag);

  logic [OUT_BUFS-1:0] wr_done_match;
  for (genvar i = 0; i < OUT_BUFS; i++) begin : g_buf
    assign wr_done_match[i] = obuf_state[i] == OBUF_WAIT && obuf_tag[i] == hif_wr_done.tag;

    tag_busy_covers_buffer :
    assert property (@(posedge clk) disable iff (!rst_n)
      obuf_state[i] != OBUF_FREE |-> disp_seq_tag_busy[obuf_tag[i]]);
  end

  wr_done_frees_one_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) hif_wr_done_valid |-> $onehot(
      wr_done_match
  ));


  // words written per drain and beats sent per write
  logic [  OUT_BEAT_W:0] words_written_q;
  logic [OUT_BEAT_W-1:0] words_expected_q;
  logic [OUT_BEAT_W-1:0] beats_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_written_q  <= '0;
      words_expected_q <= '0;
    end else begin
      if (drain_start_valid) begin
        words_written_q <= '0;
      end else if (obuf_write_valid) begin
        words_written_q <= words_written_q + 1'b1;
      end
      if (obuf_beats_valid) begin
        words_expected_q <= obuf_beats;
      end
    end
  end

  words_written_match_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    obuf_checked_valid |-> words_written_q == (OUT_BEAT_W + 1)'(words_expected_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_left_q <= '0;
    end else if (disp_hif_wr_cmd_valid && hif_disp_wr_cmd_ready) begin
      beats_left_q <= disp_hif_wr_cmd.beats;
    end else if (disp_hif_wr_beat_valid && hif_disp_wr_beat_ready) begin
      beats_left_q <= beats_left_q - 1'b1;
    end
  end

  beat_within_command :
  assert property (@(posedge clk) disable iff (!rst_n)
    disp_hif_wr_beat_valid |-> beats_left_q != '0 &&
                               disp_hif_wr_beat.last == (beats_left_q == OUT_BEAT_W'(1)));

  wr_cmd_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    disp_hif_wr_cmd_valid |-> beats_left_q == '0);

  // cover points
  cover_disp_hdec_stop :
  cover property (@(posedge clk) disable iff (!rst_n)
    disp_hdec_cmd_valid && hdec_disp_cmd_ready && disp_hdec_cmd.cmd == BANK_CMD_STOP);

  cover_disp_sdec_stop :
  cover property (@(posedge clk) disable iff (!rst_n)
    |(disp_sdec_cmd_valid & sdec_disp_cmd_ready) && disp_sdec_cmd[0].cmd == BANK_CMD_STOP);

  cover_disp_write_stall :
  cover property (@(posedge clk) disable iff (!rst_n) disp_hif_wr_beat_valid && !hif_disp_wr_beat_ready);

endmodule

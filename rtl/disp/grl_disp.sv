module grl_disp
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

    // soft decoder cores
    output logic       [CORES-1:0]                 disp_sdec_load_valid,
    output sdec_load_t [CORES-1:0]                 disp_sdec_load,
    input  logic       [CORES-1:0]                 sdec_disp_load_ready,
    input  logic       [CORES-1:0][SDEC_BANKS-1:0] sdec_disp_bank_free,
    input  logic       [CORES-1:0]                 sdec_disp_done_valid,
    input  sdec_done_t [CORES-1:0]                 sdec_disp_done,
    output logic       [CORES-1:0]                 disp_sdec_done_ready,
    output logic       [CORES-1:0]                 disp_sdec_cmd_valid,
    output sdec_cmd_t  [CORES-1:0]                 disp_sdec_cmd,
    input  logic       [CORES-1:0]                 sdec_disp_cmd_ready,
    input  logic       [CORES-1:0]                 sdec_disp_drain_valid,
    input  drain_col_t [CORES-1:0]                 sdec_disp_drain,
    output logic       [CORES-1:0]                 disp_sdec_drain_ready,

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

  logic [DECODERS-1:0][DEC_BANKS-1:0] bank_grantable;
  logic load_grant_valid;
  logic [DEC_W-1:0] load_grant_dec;
  logic [DEC_BANK_W-1:0] load_grant_bank;
  logic [TAG_W-1:0] load_grant_tag;
  logic load_grant_abort;
  logic [DECODERS-1:0] load_sent_valid;
  logic [DECODERS-1:0][DEC_BANK_W-1:0] load_sent_bank;
  logic [DECODERS-1:0] load_sent_last;
  logic [DECODERS-1:0] load_sent_error;

  logic [STREAMS-1:0] stream_head_valid;
  logic [STREAMS-1:0][TAG_W-1:0] stream_head_tag;
  logic [STREAMS-1:0] stream_tail_valid;
  logic [STREAMS-1:0][TAG_W-1:0] stream_tail_tag;

  // every decoder's ports in one set of arrays, the hard decoder first
  logic [DECODERS-1:0][DEC_BANKS-1:0] dec_bank_free;
  logic [DECODERS-1:0] dec_done_valid;
  dec_done_t [DECODERS-1:0] dec_done;
  logic [DECODERS-1:0] dec_done_ready;
  logic [DECODERS-1:0] dec_cmd_valid;
  dec_cmd_t [DECODERS-1:0] dec_cmd;
  logic [DECODERS-1:0] dec_cmd_ready;
  logic [DECODERS-1:0] dec_drain_valid;
  drain_col_t [DECODERS-1:0] dec_drain;
  logic [DECODERS-1:0] dec_drain_ready;

  bank_state_e [DECODERS-1:0][DEC_BANKS-1:0] bank_state;
  logic [DECODERS-1:0][DEC_BANKS-1:0][TAG_W-1:0] bank_tag;
  logic [DECODERS-1:0] done_drain;
  decode_res_t [DECODERS-1:0] done_report;

  logic [DECODERS-1:0] done_candidate;
  logic done_any;
  logic [DEC_W-1:0] done_pick;
  logic [DEC_W-1:0] done_ptr_q;
  logic done_take;
  logic obuf_any;
  logic [OUT_BUF_W-1:0] obuf_pick;
  logic [DEC_W-1:0] drain_src_q;
  logic drain_valid;
  drain_col_t drain_col;
  logic drain_ready;
  logic decode_valid_q;
  decode_res_t decode_q;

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

  function automatic logic [DEC_W-1:0] next_dec(input logic [DEC_W-1:0] index);
    return (index == DEC_W'(DECODERS - 1)) ? '0 : index + 1'b1;
  endfunction

  // no port takes or offers a transfer before the first cycle out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_enable_q <= 1'b0;
    end else begin
      port_enable_q <= 1'b1;
    end
  end

  // hard decoder ports
  assign dec_bank_free[DEC_HARD] = hdec_disp_bank_free;
  assign dec_done_valid[DEC_HARD] = hdec_disp_done_valid;
  assign dec_done[DEC_HARD] = '{
          bank: hdec_disp_done.bank,
          tag: hdec_disp_done.tag,
          converged: hdec_disp_done.converged,
          stopped: hdec_disp_done.stopped,
          iterations: hdec_disp_done.iterations,
          initial_weight: hdec_disp_done.initial_weight,
          final_weight: hdec_disp_done.final_weight
      };
  assign disp_hdec_done_ready = dec_done_ready[DEC_HARD];
  assign disp_hdec_cmd_valid = dec_cmd_valid[DEC_HARD];
  assign disp_hdec_cmd = '{bank: dec_cmd[DEC_HARD].bank, cmd: dec_cmd[DEC_HARD].cmd};
  assign dec_cmd_ready[DEC_HARD] = hdec_disp_cmd_ready;
  assign dec_drain_valid[DEC_HARD] = hdec_disp_drain_valid;
  assign dec_drain[DEC_HARD] = hdec_disp_drain;
  assign disp_hdec_drain_ready = dec_drain_ready[DEC_HARD];

  // soft core ports
  for (genvar k = 0; k < CORES; k++) begin : g_core
    localparam int unsigned D = DEC_SOFT + k;

    assign dec_bank_free[D] = sdec_disp_bank_free[k];
    assign dec_done_valid[D] = sdec_disp_done_valid[k];
    assign dec_done[D] = '{
            bank: sdec_disp_done[k].bank,
            tag: sdec_disp_done[k].tag,
            converged: sdec_disp_done[k].converged,
            stopped: sdec_disp_done[k].stopped,
            iterations: sdec_disp_done[k].iterations,
            initial_weight: '0,
            final_weight: sdec_disp_done[k].final_weight
        };
    assign disp_sdec_done_ready[k] = dec_done_ready[D];
    assign disp_sdec_cmd_valid[k] = dec_cmd_valid[D];
    assign disp_sdec_cmd[k] = '{bank: dec_cmd[D].bank, cmd: dec_cmd[D].cmd};
    assign dec_cmd_ready[D] = sdec_disp_cmd_ready[k];
    assign dec_drain_valid[D] = sdec_disp_drain_valid[k];
    assign dec_drain[D] = sdec_disp_drain[k];
    assign disp_sdec_drain_ready[k] = dec_drain_ready[D];
  end

  grl_disp_load #(
      .STREAMS(STREAMS),
      .CORES  (CORES)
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
      .disp_sdec_load_valid(disp_sdec_load_valid),
      .disp_sdec_load      (disp_sdec_load),
      .sdec_disp_load_ready(sdec_disp_load_ready),
      .seq_disp_abort_valid(seq_disp_abort_valid),
      .seq_disp_abort_tag  (seq_disp_abort_tag),
      .bank_grantable      (bank_grantable),
      .load_grant_valid    (load_grant_valid),
      .load_grant_dec      (load_grant_dec),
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

  for (genvar d = 0; d < DECODERS; d++) begin : g_dec
    grl_disp_bank #(
        .SOFT(d != DEC_HARD)
    ) u_bank (
        .clk                 (clk),
        .rst_n               (rst_n),
        .dec_bank_free       (dec_bank_free[d]),
        .bank_grantable      (bank_grantable[d]),
        .load_grant_valid    (load_grant_valid && load_grant_dec == DEC_W'(d)),
        .load_grant_bank     (load_grant_bank),
        .load_grant_tag      (load_grant_tag),
        .load_grant_abort    (load_grant_abort),
        .load_sent_valid     (load_sent_valid[d]),
        .load_sent_bank      (load_sent_bank[d]),
        .load_sent_last      (load_sent_last[d]),
        .load_sent_error     (load_sent_error[d]),
        .seq_disp_abort_valid(seq_disp_abort_valid),
        .seq_disp_abort_tag  (seq_disp_abort_tag),
        .dec_done_valid      (dec_done_valid[d]),
        .dec_done            (dec_done[d]),
        .done_drain          (done_drain[d]),
        .done_take           (done_take && done_pick == DEC_W'(d)),
        .done_report         (done_report[d]),
        .dec_cmd_valid       (dec_cmd_valid[d]),
        .dec_cmd             (dec_cmd[d]),
        .dec_cmd_ready       (dec_cmd_ready[d]),
        .drain_end_valid     (drain_end_valid),
        .bank_state          (bank_state[d]),
        .bank_tag            (bank_tag[d])
    );

    // a result that needs a drain waits for the drain path and a buffer
    assign done_candidate[d] = port_enable_q && dec_done_valid[d] &&
        (!done_drain[d] || (!drain_busy && obuf_any));
    assign dec_done_ready[d] = done_take && done_pick == DEC_W'(d);
    assign dec_drain_ready[d] = drain_ready && drain_src_q == DEC_W'(d);
  end

  always_comb begin
    obuf_any  = 1'b0;
    obuf_pick = '0;
    for (int i = OUT_BUFS - 1; i >= 0; i--) begin
      if (obuf_free[i]) begin
        obuf_any  = 1'b1;
        obuf_pick = OUT_BUF_W'(i);
      end
    end
  end

  // one result taken per cycle, decoders in turn
  // a converged result stays in its decoder until a drain can start, so the
  // decode report and the drain start together
  always_comb begin
    logic [DEC_W-1:0] index;
    done_any = 1'b0;
    done_pick = done_ptr_q;
    index = done_ptr_q;
    for (int k = 0; k < DECODERS; k++) begin
      if (!done_any && done_candidate[index]) begin
        done_any  = 1'b1;
        done_pick = index;
      end
      index = next_dec(index);
    end
  end

  assign done_take = done_any;
  assign drain_start_valid = done_take && done_drain[done_pick];
  assign drain_start_buf = obuf_pick;
  assign drain_start_tag = done_report[done_pick].tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_ptr_q  <= '0;
      drain_src_q <= '0;
    end else begin
      if (done_take) begin
        done_ptr_q <= next_dec(done_pick);
      end
      if (drain_start_valid) begin
        drain_src_q <= done_pick;
      end
    end
  end

  // decode report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_valid_q <= 1'b0;
    end else begin
      decode_valid_q <= done_take;
    end
  end

  always_ff @(posedge clk) begin
    if (done_take) begin
      decode_q <= done_report[done_pick];
    end
  end

  assign disp_seq_decode_valid = decode_valid_q;
  assign disp_seq_decode = decode_q;

  // drain source, fixed from the drain start to the verdict
  assign drain_valid = dec_drain_valid[drain_src_q];
  assign drain_col = dec_drain[drain_src_q];

  grl_disp_drain u_drain (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .port_enable           (port_enable_q),
      .drain_start_valid     (drain_start_valid),
      .drain_start_buf       (drain_start_buf),
      .dec_drain_valid       (drain_valid),
      .dec_drain             (drain_col),
      .dec_drain_ready       (drain_ready),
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

  // tags holding a bank of any decoder, an output buffer or a column waiting here
  always_comb begin
    disp_seq_tag_busy = '0;
    for (int d = 0; d < DECODERS; d++) begin
      for (int b = 0; b < DEC_BANKS; b++) begin
        if (bank_state[d][b] != BANK_FREE) begin
          disp_seq_tag_busy[bank_tag[d][b]] = 1'b1;
        end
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

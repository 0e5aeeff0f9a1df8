module grl_disp_bank
  import grl_pkg::*;
  import grl_disp_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic port_enable,

  input  logic [HDEC_BANKS-1:0] hdec_disp_bank_free,
  output logic [HDEC_BANKS-1:0] bank_grantable,

  input logic                   load_grant_valid,
  input logic [HDEC_BANK_W-1:0] load_grant_bank,
  input logic [      TAG_W-1:0] load_grant_tag,
  input logic                   load_grant_abort,

  input logic                   load_sent_valid,
  input logic [HDEC_BANK_W-1:0] load_sent_bank,
  input logic                   load_sent_last,
  input logic                   load_sent_error,

  input logic             seq_disp_abort_valid,
  input logic [TAG_W-1:0] seq_disp_abort_tag,

  input  logic       hdec_disp_done_valid,
  // the echoed tag is compared with the bank's own record by assertion only
  // verilator lint_off UNUSEDSIGNAL
  input  hdec_done_t hdec_disp_done,
  // verilator lint_on UNUSEDSIGNAL
  output logic       disp_hdec_done_ready,

  output logic      disp_hdec_cmd_valid,
  output hdec_cmd_t disp_hdec_cmd,
  input  logic      hdec_disp_cmd_ready,

  input logic                drain_busy,
  input logic [OUT_BUFS-1:0] obuf_free,
  input logic                drain_end_valid,

  output logic                 drain_start_valid,
  output logic [OUT_BUF_W-1:0] drain_start_buf,
  output logic [    TAG_W-1:0] drain_start_tag,

  output logic        disp_seq_decode_valid,
  output decode_res_t disp_seq_decode,

  output bank_state_e [HDEC_BANKS-1:0]            bank_state,
  output logic        [HDEC_BANKS-1:0][TAG_W-1:0] bank_tag
);

  bank_state_e [HDEC_BANKS-1:0] state_q;
  logic [HDEC_BANKS-1:0][TAG_W-1:0] tag_q;
  logic [HDEC_BANKS-1:0] abort_q;
  logic [HDEC_BANKS-1:0] error_q;
  logic [HDEC_BANKS-1:0] stop_pend_q;
  logic [HDEC_BANKS-1:0] release_pend_q;
  logic [HDEC_BANKS-1:0] drain_pend_q;

  logic [HDEC_BANKS-1:0] abort_hit;
  logic [HDEC_BANKS-1:0] grant_hit;
  logic [HDEC_BANKS-1:0] sent_hit;
  logic [HDEC_BANKS-1:0] done_shown;
  logic [HDEC_BANKS-1:0] done_hit;
  logic [HDEC_BANKS-1:0] cmd_load_hit;
  logic [HDEC_BANKS-1:0] cmd_release_hit;

  logic [HDEC_BANK_W-1:0] done_bank;
  logic done_abort_now;
  logic done_discard;
  logic done_drain;
  logic done_take;
  logic obuf_any;
  logic [OUT_BUF_W-1:0] obuf_pick;

  logic cmd_valid_q;
  hdec_cmd_t cmd_q;
  logic cmd_sel_valid;
  hdec_cmd_t cmd_sel;
  logic cmd_load;

  logic decode_valid_q;
  decode_res_t decode_q;

  assign bank_state = state_q;
  assign bank_tag = tag_q;

  // done decision
  assign done_bank = hdec_disp_done.bank;
  assign done_abort_now = seq_disp_abort_valid && tag_q[done_bank] == seq_disp_abort_tag;
  assign done_discard = hdec_disp_done.stopped || abort_q[done_bank] || error_q[done_bank] ||
      done_abort_now;
  assign done_drain = hdec_disp_done.converged && !done_discard;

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

  // A converged result stays in the decoder until a drain can start, so the
  // decode report and the drain start together.
  assign disp_hdec_done_ready = port_enable && (!done_drain || (!drain_busy && obuf_any));
  assign done_take = hdec_disp_done_valid && disp_hdec_done_ready;

  assign drain_start_valid = done_take && done_drain;
  assign drain_start_buf = obuf_pick;
  assign drain_start_tag = tag_q[done_bank];

  // command select
  always_comb begin
    cmd_sel_valid = 1'b0;
    cmd_sel = '{bank: '0, cmd: BANK_CMD_STOP};
    for (int b = HDEC_BANKS - 1; b >= 0; b--) begin
      if (stop_pend_q[b]) begin
        cmd_sel_valid = 1'b1;
        cmd_sel = '{bank: HDEC_BANK_W'(b), cmd: BANK_CMD_STOP};
      end
    end
    for (int b = HDEC_BANKS - 1; b >= 0; b--) begin
      if (drain_pend_q[b]) begin
        cmd_sel_valid = 1'b1;
        cmd_sel = '{bank: HDEC_BANK_W'(b), cmd: BANK_CMD_DRAIN};
      end
    end
    for (int b = HDEC_BANKS - 1; b >= 0; b--) begin
      if (release_pend_q[b]) begin
        cmd_sel_valid = 1'b1;
        cmd_sel = '{bank: HDEC_BANK_W'(b), cmd: BANK_CMD_RELEASE};
      end
    end
  end

  assign cmd_load = !cmd_valid_q && cmd_sel_valid && port_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
      cmd_q <= '{bank: '0, cmd: BANK_CMD_STOP};
    end else if (cmd_load) begin
      cmd_valid_q <= 1'b1;
      cmd_q <= cmd_sel;
    end else if (cmd_valid_q && hdec_disp_cmd_ready) begin
      cmd_valid_q <= 1'b0;
    end
  end

  assign disp_hdec_cmd_valid = cmd_valid_q;
  assign disp_hdec_cmd = cmd_q;

  // bank table
  for (genvar b = 0; b < HDEC_BANKS; b++) begin : g_bank
    assign abort_hit[b] = seq_disp_abort_valid && state_q[b] != BANK_FREE &&
        tag_q[b] == seq_disp_abort_tag;
    assign grant_hit[b] = load_grant_valid && load_grant_bank == HDEC_BANK_W'(b);
    assign sent_hit[b] = load_sent_valid && load_sent_bank == HDEC_BANK_W'(b);
    assign done_shown[b] = hdec_disp_done_valid && done_bank == HDEC_BANK_W'(b);
    assign done_hit[b] = done_take && done_bank == HDEC_BANK_W'(b);
    assign cmd_load_hit[b] = cmd_load && cmd_sel.bank == HDEC_BANK_W'(b);
    assign cmd_release_hit[b] = cmd_valid_q && hdec_disp_cmd_ready &&
        cmd_q.cmd == BANK_CMD_RELEASE && cmd_q.bank == HDEC_BANK_W'(b);
    assign bank_grantable[b] = state_q[b] == BANK_FREE && hdec_disp_bank_free[b];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[b] <= BANK_FREE;
        tag_q[b] <= '0;
        abort_q[b] <= 1'b0;
        error_q[b] <= 1'b0;
        stop_pend_q[b] <= 1'b0;
        release_pend_q[b] <= 1'b0;
        drain_pend_q[b] <= 1'b0;
      end else begin
        unique case (state_q[b])
          BANK_FREE: begin
            if (grant_hit[b]) begin
              state_q[b] <= BANK_FILL;
              tag_q[b] <= load_grant_tag;
              abort_q[b] <= load_grant_abort ||
                  (seq_disp_abort_valid && seq_disp_abort_tag == load_grant_tag);
              error_q[b] <= 1'b0;
            end
          end
          BANK_FILL: begin
            if (abort_hit[b]) begin
              abort_q[b] <= 1'b1;
            end
            if (sent_hit[b] && load_sent_error) begin
              error_q[b] <= 1'b1;
            end
            // a marked group is stopped once its last column is in the bank
            if (sent_hit[b] && load_sent_last) begin
              state_q[b] <= BANK_BUSY;
              stop_pend_q[b] <= abort_q[b] || abort_hit[b] || error_q[b] || load_sent_error;
            end
          end
          BANK_BUSY: begin
            if (done_hit[b]) begin
              stop_pend_q[b] <= 1'b0;
              if (done_drain) begin
                state_q[b] <= BANK_DRAIN;
                drain_pend_q[b] <= 1'b1;
              end else begin
                state_q[b] <= BANK_RELEASE;
                release_pend_q[b] <= 1'b1;
              end
            end else begin
              if (abort_hit[b]) begin
                abort_q[b] <= 1'b1;
              end
              // a result already offered makes the stop useless
              if (abort_hit[b] && !abort_q[b] && !error_q[b] && !done_shown[b]) begin
                stop_pend_q[b] <= 1'b1;
              end else if (cmd_load_hit[b]) begin
                stop_pend_q[b] <= 1'b0;
              end
            end
          end
          BANK_RELEASE: begin
            if (cmd_load_hit[b]) begin
              release_pend_q[b] <= 1'b0;
            end
            if (cmd_release_hit[b]) begin
              state_q[b] <= BANK_FREE;
            end
          end
          BANK_DRAIN: begin
            if (cmd_load_hit[b]) begin
              drain_pend_q[b] <= 1'b0;
            end
            if (drain_end_valid) begin
              state_q[b] <= BANK_FREE;
            end
          end
          default: begin
            state_q[b] <= BANK_FREE;
          end
        endcase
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
      decode_q <= '{
          tag: tag_q[done_bank],
          is_soft: 1'b0,
          converged: done_drain,
          discarded: done_discard,
          iterations: hdec_disp_done.iterations,
          initial_weight: hdec_disp_done.initial_weight,
          final_weight: hdec_disp_done.final_weight
      };
    end
  end

  assign disp_seq_decode_valid = decode_valid_q;
  assign disp_seq_decode = decode_q;

endmodule

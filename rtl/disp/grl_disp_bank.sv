module grl_disp_bank
  import grl_pkg::*;
  import grl_disp_pkg::*;
#(
    parameter bit SOFT = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input  logic [DEC_BANKS-1:0] dec_bank_free,
    output logic [DEC_BANKS-1:0] bank_grantable,

    input logic                  load_grant_valid,
    input logic [DEC_BANK_W-1:0] load_grant_bank,
    input logic [     TAG_W-1:0] load_grant_tag,
    input logic                  load_grant_abort,

    input logic                  load_sent_valid,
    input logic [DEC_BANK_W-1:0] load_sent_bank,
    input logic                  load_sent_last,
    input logic                  load_sent_error,

    input logic             seq_disp_abort_valid,
    input logic [TAG_W-1:0] seq_disp_abort_tag,

    // the echoed tag is compared with the bank's own record by assertion only
    input  logic        dec_done_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  dec_done_t   dec_done,
    // verilator lint_on UNUSEDSIGNAL
    output logic        done_drain,
    input  logic        done_take,
    output decode_res_t done_report,

    output logic     dec_cmd_valid,
    output dec_cmd_t dec_cmd,
    input  logic     dec_cmd_ready,

    input logic drain_end_valid,

    output bank_state_e [DEC_BANKS-1:0]            bank_state,
    output logic        [DEC_BANKS-1:0][TAG_W-1:0] bank_tag
);

  bank_state_e [DEC_BANKS-1:0] state_q;
  logic [DEC_BANKS-1:0][TAG_W-1:0] tag_q;
  logic [DEC_BANKS-1:0] abort_q;
  logic [DEC_BANKS-1:0] error_q;
  logic [DEC_BANKS-1:0] stop_pending_q;
  logic [DEC_BANKS-1:0] release_pending_q;
  logic [DEC_BANKS-1:0] drain_pending_q;

  logic [DEC_BANKS-1:0] abort_hit;
  logic [DEC_BANKS-1:0] grant_hit;
  logic [DEC_BANKS-1:0] sent_hit;
  logic [DEC_BANKS-1:0] done_shown;
  logic [DEC_BANKS-1:0] done_hit;
  logic [DEC_BANKS-1:0] cmd_load_hit;
  logic [DEC_BANKS-1:0] cmd_release_hit;

  logic [DEC_BANK_W-1:0] done_bank;
  logic done_abort_now;
  logic done_discard;

  logic cmd_valid_q;
  dec_cmd_t cmd_q;
  logic cmd_sel_valid;
  dec_cmd_t cmd_sel;
  logic cmd_load;

  assign bank_state = state_q;
  assign bank_tag = tag_q;

  // done decision
  // a soft decode is drained whether it converged or reached its limit
  assign done_bank = dec_done.bank;
  assign done_abort_now = seq_disp_abort_valid && tag_q[done_bank] == seq_disp_abort_tag;
  assign done_discard = dec_done.stopped || abort_q[done_bank] || error_q[done_bank] ||
      done_abort_now;
  assign done_drain = (SOFT || dec_done.converged) && !done_discard;

  assign done_report = '{
          tag: tag_q[done_bank],
          is_soft: SOFT,
          converged: dec_done.converged && !done_discard,
          discarded: done_discard,
          iterations: dec_done.iterations,
          initial_weight: dec_done.initial_weight,
          final_weight: dec_done.final_weight
      };

  // command select
  always_comb begin
    cmd_sel_valid = 1'b0;
    cmd_sel = '{bank: '0, cmd: BANK_CMD_STOP};
    for (int b = DEC_BANKS - 1; b >= 0; b--) begin
      if (stop_pending_q[b]) begin
        cmd_sel_valid = 1'b1;
        cmd_sel = '{bank: DEC_BANK_W'(b), cmd: BANK_CMD_STOP};
      end
    end
    for (int b = DEC_BANKS - 1; b >= 0; b--) begin
      if (drain_pending_q[b]) begin
        cmd_sel_valid = 1'b1;
        cmd_sel = '{bank: DEC_BANK_W'(b), cmd: BANK_CMD_DRAIN};
      end
    end
    for (int b = DEC_BANKS - 1; b >= 0; b--) begin
      if (release_pending_q[b]) begin
        cmd_sel_valid = 1'b1;
        cmd_sel = '{bank: DEC_BANK_W'(b), cmd: BANK_CMD_RELEASE};
      end
    end
  end

  assign cmd_load = !cmd_valid_q && cmd_sel_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
      cmd_q <= '{bank: '0, cmd: BANK_CMD_STOP};
    end else if (cmd_load) begin
      cmd_valid_q <= 1'b1;
      cmd_q <= cmd_sel;
    end else if (cmd_valid_q && dec_cmd_ready) begin
      cmd_valid_q <= 1'b0;
    end
  end

  assign dec_cmd_valid = cmd_valid_q;
  assign dec_cmd = cmd_q;

  // bank table
  for (genvar b = 0; b < DEC_BANKS; b++) begin : g_bank
    assign abort_hit[b] = seq_disp_abort_valid && state_q[b] != BANK_FREE &&
        tag_q[b] == seq_disp_abort_tag;
    assign grant_hit[b] = load_grant_valid && load_grant_bank == DEC_BANK_W'(b);
    assign sent_hit[b] = load_sent_valid && load_sent_bank == DEC_BANK_W'(b);
    assign done_shown[b] = dec_done_valid && done_bank == DEC_BANK_W'(b);
    assign done_hit[b] = done_take && done_bank == DEC_BANK_W'(b);
    assign cmd_load_hit[b] = cmd_load && cmd_sel.bank == DEC_BANK_W'(b);
    assign cmd_release_hit[b] = cmd_valid_q && dec_cmd_ready &&
        cmd_q.cmd == BANK_CMD_RELEASE && cmd_q.bank == DEC_BANK_W'(b);
    assign bank_grantable[b] = state_q[b] == BANK_FREE && dec_bank_free[b];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[b] <= BANK_FREE;
        tag_q[b] <= '0;
        abort_q[b] <= 1'b0;
        error_q[b] <= 1'b0;
        stop_pending_q[b] <= 1'b0;
        release_pending_q[b] <= 1'b0;
        drain_pending_q[b] <= 1'b0;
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
              stop_pending_q[b] <= abort_q[b] || abort_hit[b] || error_q[b] || load_sent_error;
            end
          end
          BANK_BUSY: begin
            if (done_hit[b]) begin
              stop_pending_q[b] <= 1'b0;
              if (done_drain) begin
                state_q[b] <= BANK_DRAIN;
                drain_pending_q[b] <= 1'b1;
              end else begin
                state_q[b] <= BANK_RELEASE;
                release_pending_q[b] <= 1'b1;
              end
            end else begin
              if (abort_hit[b]) begin
                abort_q[b] <= 1'b1;
              end
              // a result already offered makes the stop useless
              if (abort_hit[b] && !abort_q[b] && !error_q[b] && !done_shown[b]) begin
                stop_pending_q[b] <= 1'b1;
              end else if (cmd_load_hit[b]) begin
                stop_pending_q[b] <= 1'b0;
              end
            end
          end
          BANK_RELEASE: begin
            if (cmd_load_hit[b]) begin
              release_pending_q[b] <= 1'b0;
            end
            if (cmd_release_hit[b]) begin
              state_q[b] <= BANK_FREE;
            end
          end
          BANK_DRAIN: begin
            if (cmd_load_hit[b]) begin
              drain_pending_q[b] <= 1'b0;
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

endmodule

module grl_bank_table
  import grl_pkg::*;
  import grl_bank_pkg::*;
#(
    parameter int unsigned BANKS = 2,
    parameter type report_t = logic,
    localparam int unsigned BANK_W = $clog2(BANKS)
) (
    input logic clk,
    input logic rst_n,

    // loads and commands
    input  logic                   load_fire,
    input  logic      [BANK_W-1:0] load_bank,
    input  logic                   load_first,
    input  logic                   load_last,
    input  logic      [ TAG_W-1:0] load_tag,
    input  code_ref_t              load_code,
    output logic      [ BANKS-1:0] load_hit,
    output logic      [ BANKS-1:0] load_claim,
    output logic      [ BANKS-1:0] bank_free,
    input  logic                   cmd_fire,
    input  logic      [BANK_W-1:0] cmd_bank,
    input  bank_cmd_e              cmd_op,

    // bank records
    output logic      [BANKS-1:0][TAG_W-1:0] bank_tag_q,
    output code_ref_t [BANKS-1:0]            bank_code_q,
    output geom_t     [BANKS-1:0]            bank_geom_q,

    // code copies
    output logic [BANKS-1:0] bank_active,
    input  logic [BANKS-1:0] bank_copy_ready,

    // core
    output logic                 start_valid,
    output logic    [BANK_W-1:0] start_bank,
    input  geom_t                start_geom,
    output logic                 core_stop,
    input  logic                 core_idle,
    input  logic    [BANK_W-1:0] core_bank,
    input  logic                 core_finish_valid,
    input  report_t              finish_report,
    input  report_t [ BANKS-1:0] stop_report,

    // drain
    output logic              drain_start_valid,
    output logic [BANK_W-1:0] drain_start_bank,
    input  logic              drain_active,
    input  logic [BANK_W-1:0] drain_bank,
    input  logic              drain_finish_valid,

    // done reports
    output logic    done_valid,
    output report_t done,
    input  logic    done_ready,

    // state for the bound checkers
    output bank_state_e [BANKS-1:0] bank_state,
    output logic        [BANKS-1:0] done_pending
);

  // the start and done orders hold the other bank in one flop
  if (BANKS != 2) begin : g_banks_check
    $error("grl_bank_table orders exactly two banks");
  end

  // bank state
  bank_state_e [BANKS-1:0] bank_state_q;
  report_t [BANKS-1:0] bank_result_q;
  logic [BANKS-1:0] done_pending_q;
  logic [BANK_W-1:0] done_first_q;
  logic [BANK_W-1:0] queue_first_q;

  // commands
  logic [BANKS-1:0] cmd_hit;
  logic [BANKS-1:0] cmd_stop_queued;
  logic [BANKS-1:0] cmd_drain;
  logic [BANKS-1:0] cmd_release;

  // start, drain and done report
  logic [BANKS-1:0] bank_queued;
  logic [BANKS-1:0] bank_startable;
  logic [BANKS-1:0] drain_waiting;
  logic [BANK_W-1:0] done_bank;
  logic done_fire;
  logic [BANKS-1:0] done_new;

  assign bank_state   = bank_state_q;
  assign done_pending = done_pending_q;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      load_hit[b] = load_fire && (load_bank == BANK_W'(b));
      load_claim[b] = load_hit[b] && load_first;
      cmd_hit[b] = cmd_fire && (cmd_bank == BANK_W'(b));
      cmd_stop_queued[b] = cmd_hit[b] && (cmd_op == BANK_CMD_STOP) &&
          (bank_state_q[b] == BANK_QUEUED);
      cmd_drain[b] = cmd_hit[b] && (cmd_op == BANK_CMD_DRAIN) &&
          (bank_state_q[b] == BANK_DONE) && !done_pending_q[b];
      cmd_release[b] = cmd_hit[b] && (cmd_op == BANK_CMD_RELEASE) &&
          (bank_state_q[b] == BANK_DONE) && !done_pending_q[b];
      bank_active[b] = (bank_state_q[b] == BANK_LOADING) || (bank_state_q[b] == BANK_QUEUED) ||
          (bank_state_q[b] == BANK_DECODING);
      bank_queued[b] = (bank_state_q[b] == BANK_QUEUED);
      drain_waiting[b] = (bank_state_q[b] == BANK_DRAINING) &&
          !(drain_active && drain_bank == BANK_W'(b));
      bank_free[b] = (bank_state_q[b] == BANK_FREE);
    end
  end

  assign core_stop = cmd_fire && (cmd_op == BANK_CMD_STOP) &&
      (bank_state_q[cmd_bank] == BANK_DECODING) && (cmd_bank == core_bank);

  // decode start in load order, once the code copy is in place
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_startable[b] = bank_queued[b] && bank_copy_ready[b] && !cmd_stop_queued[b];
    end
    if (bank_queued[0] && bank_queued[1]) begin
      start_bank = queue_first_q;
    end else begin
      start_bank = bank_queued[1];
    end
    start_valid = core_idle && bank_startable[start_bank];
  end

  // drains run one at a time
  assign drain_start_valid = !drain_active && (drain_waiting != '0);
  assign drain_start_bank  = !drain_waiting[0];

  // done reports in order of completion
  always_comb begin
    done_new = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (cmd_stop_queued[b]) begin
        done_new[b] = 1'b1;
      end
      if (core_finish_valid && core_bank == BANK_W'(b)) begin
        done_new[b] = 1'b1;
      end
    end
    if (done_pending_q[0] && done_pending_q[1]) begin
      done_bank = done_first_q;
    end else begin
      done_bank = done_pending_q[1];
    end
  end

  assign done_valid = done_pending_q != '0;
  assign done = bank_result_q[done_bank];
  assign done_fire = done_valid && done_ready;

  // bank state machine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_state_q <= {BANKS{BANK_FREE}};
      bank_tag_q <= '0;
      bank_code_q <= '0;
      bank_geom_q <= '0;
      bank_result_q <= '0;
      done_pending_q <= '0;
      done_first_q <= '0;
      queue_first_q <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        unique case (bank_state_q[b])
          BANK_FREE: begin
            if (load_claim[b]) begin
              bank_state_q[b] <= load_last ? BANK_QUEUED : BANK_LOADING;
              bank_tag_q[b]   <= load_tag;
              bank_code_q[b]  <= load_code;
            end
          end
          BANK_LOADING: begin
            if (load_hit[b] && load_last) begin
              bank_state_q[b] <= BANK_QUEUED;
            end
          end
          BANK_QUEUED: begin
            if (cmd_stop_queued[b]) begin
              bank_state_q[b]  <= BANK_DONE;
              bank_result_q[b] <= stop_report[b];
            end else if (start_valid && start_bank == BANK_W'(b)) begin
              bank_state_q[b] <= BANK_DECODING;
              bank_geom_q[b]  <= start_geom;
            end
          end
          BANK_DECODING: begin
            if (core_finish_valid && core_bank == BANK_W'(b)) begin
              bank_state_q[b]  <= BANK_DONE;
              bank_result_q[b] <= finish_report;
            end
          end
          BANK_DONE: begin
            if (cmd_drain[b]) begin
              bank_state_q[b] <= BANK_DRAINING;
            end else if (cmd_release[b]) begin
              bank_state_q[b] <= BANK_FREE;
            end
          end
          BANK_DRAINING: begin
            if (drain_finish_valid && drain_bank == BANK_W'(b)) begin
              bank_state_q[b] <= BANK_FREE;
            end
          end
          default: bank_state_q[b] <= BANK_FREE;
        endcase
      end

      // load order of queued banks
      for (int b = 0; b < BANKS; b++) begin
        if (load_hit[b] && load_last && !bank_queued[1-b]) begin
          queue_first_q <= BANK_W'(b);
        end
      end

      // completion order of done reports
      // the report on show keeps first place until it is taken, because the other bank may
      // complete behind it while ready is low
      if (done_valid && !done_fire) begin
        done_first_q <= done_bank;
      end else begin
        for (int b = 0; b < BANKS; b++) begin
          if (done_new[b]) begin
            done_first_q <= BANK_W'(b);
          end
        end
      end
      for (int b = 0; b < BANKS; b++) begin
        if (done_new[b]) begin
          done_pending_q[b] <= 1'b1;
        end else if (done_fire && done_bank == BANK_W'(b)) begin
          done_pending_q[b] <= 1'b0;
        end
      end
    end
  end

endmodule

module grl_sdec_banks
  import grl_pkg::*;
#(
    localparam int unsigned BANK_STATE_W = 3
) (
    input logic clk,
    input logic rst_n,

    // loads and commands from the port registers
    input  logic                        load_fire,
    input  logic      [SDEC_BANK_W-1:0] load_bank,
    input  logic                        load_first,
    input  logic                        load_last,
    input  logic      [      TAG_W-1:0] load_tag,
    input  code_ref_t                   load_code,
    output logic      [ SDEC_BANKS-1:0] load_hit,
    output logic      [ SDEC_BANKS-1:0] load_claim,
    output logic      [ SDEC_BANKS-1:0] bank_free,
    input  logic                        cmd_fire,
    input  sdec_cmd_t                   cmd_q,

    // bank records
    output logic      [SDEC_BANKS-1:0][TAG_W-1:0] bank_tag_q,
    output code_ref_t [SDEC_BANKS-1:0]            bank_code_q,
    output geom_t     [SDEC_BANKS-1:0]            bank_geom_q,

    // code copies
    output logic [SDEC_BANKS-1:0] bank_active,
    input  logic [SDEC_BANKS-1:0] bank_copy_ready,

    // core
    output logic                     start_valid,
    output logic                     start_bank,
    input  geom_t                    start_geom,
    output logic                     core_stop,
    input  logic                     core_idle,
    input  logic  [ SDEC_BANK_W-1:0] core_bank,
    input  logic                     core_finish_valid,
    input  logic                     core_finish_converged,
    input  logic                     core_finish_stopped,
    input  logic  [      ITER_W-1:0] core_finish_iterations,
    input  logic  [SYN_WEIGHT_W-1:0] core_finish_final_weight,

    // drain
    output logic                   drain_start_valid,
    output logic                   drain_start_bank,
    input  logic                   drain_active,
    input  logic [SDEC_BANK_W-1:0] drain_bank,
    input  logic                   drain_finish_valid,

    // done reports
    output logic       done_valid,
    output sdec_done_t done,
    input  logic       done_ready,

    // state for the bound checker
    output logic [SDEC_BANKS-1:0][BANK_STATE_W-1:0] bank_state,
    output logic [SDEC_BANKS-1:0] done_pending
);

  typedef enum logic [BANK_STATE_W-1:0] {
    BANK_FREE,
    BANK_LOADING,
    BANK_QUEUED,
    BANK_DECODING,
    BANK_DONE,
    BANK_DRAINING
  } bank_state_e;

  // bank state
  bank_state_e [SDEC_BANKS-1:0] bank_state_q;
  sdec_done_t [SDEC_BANKS-1:0] bank_result_q;
  logic [SDEC_BANKS-1:0] done_pending_q;
  logic done_first_q;
  logic queue_first_q;

  // commands
  logic [SDEC_BANKS-1:0] cmd_hit;
  logic [SDEC_BANKS-1:0] cmd_stop_queued;
  logic [SDEC_BANKS-1:0] cmd_drain;
  logic [SDEC_BANKS-1:0] cmd_release;

  // start, drain and done report
  logic [SDEC_BANKS-1:0] bank_queued;
  logic [SDEC_BANKS-1:0] bank_startable;
  logic [SDEC_BANKS-1:0] drain_waiting;
  logic done_bank;
  logic done_fire;
  logic [SDEC_BANKS-1:0] done_new;

  assign bank_state   = bank_state_q;
  assign done_pending = done_pending_q;

  always_comb begin
    for (int b = 0; b < SDEC_BANKS; b++) begin
      load_hit[b] = load_fire && (load_bank == SDEC_BANK_W'(b));
      load_claim[b] = load_hit[b] && load_first;
      cmd_hit[b] = cmd_fire && (cmd_q.bank == SDEC_BANK_W'(b));
      cmd_stop_queued[b] = cmd_hit[b] && (cmd_q.cmd == BANK_CMD_STOP) &&
          (bank_state_q[b] == BANK_QUEUED);
      cmd_drain[b] = cmd_hit[b] && (cmd_q.cmd == BANK_CMD_DRAIN) &&
          (bank_state_q[b] == BANK_DONE) && !done_pending_q[b];
      cmd_release[b] = cmd_hit[b] && (cmd_q.cmd == BANK_CMD_RELEASE) &&
          (bank_state_q[b] == BANK_DONE) && !done_pending_q[b];
      bank_active[b] = (bank_state_q[b] == BANK_LOADING) || (bank_state_q[b] == BANK_QUEUED) ||
          (bank_state_q[b] == BANK_DECODING);
      bank_queued[b] = (bank_state_q[b] == BANK_QUEUED);
      drain_waiting[b] = (bank_state_q[b] == BANK_DRAINING) &&
          !(drain_active && drain_bank == SDEC_BANK_W'(b));
      bank_free[b] = (bank_state_q[b] == BANK_FREE) && !load_claim[b];
    end
  end

  assign core_stop = cmd_fire && (cmd_q.cmd == BANK_CMD_STOP) &&
      (bank_state_q[cmd_q.bank] == BANK_DECODING) && (cmd_q.bank == core_bank);

  // decode start in load order, once the code copy is in place
  always_comb begin
    for (int b = 0; b < SDEC_BANKS; b++) begin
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
    for (int b = 0; b < SDEC_BANKS; b++) begin
      if (cmd_stop_queued[b]) begin
        done_new[b] = 1'b1;
      end
      if (core_finish_valid && core_bank == SDEC_BANK_W'(b)) begin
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
      bank_state_q <= {SDEC_BANKS{BANK_FREE}};
      bank_tag_q <= '0;
      bank_code_q <= '0;
      bank_geom_q <= '0;
      bank_result_q <= '0;
      done_pending_q <= '0;
      done_first_q <= 1'b0;
      queue_first_q <= 1'b0;
    end else begin
      for (int b = 0; b < SDEC_BANKS; b++) begin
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
              bank_state_q[b] <= BANK_DONE;
              bank_result_q[b] <= '{
                  bank: SDEC_BANK_W'(b),
                  tag: bank_tag_q[b],
                  converged: 1'b0,
                  stopped: 1'b1,
                  iterations: '0,
                  final_weight: '0
              };
            end else if (start_valid && start_bank == 1'(b)) begin
              bank_state_q[b] <= BANK_DECODING;
              bank_geom_q[b]  <= start_geom;
            end
          end
          BANK_DECODING: begin
            if (core_finish_valid && core_bank == SDEC_BANK_W'(b)) begin
              bank_state_q[b] <= BANK_DONE;
              bank_result_q[b] <= '{
                  bank: SDEC_BANK_W'(b),
                  tag: bank_tag_q[b],
                  converged: core_finish_converged,
                  stopped: core_finish_stopped,
                  iterations: core_finish_iterations,
                  final_weight: core_finish_final_weight
              };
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
            if (drain_finish_valid && drain_bank == SDEC_BANK_W'(b)) begin
              bank_state_q[b] <= BANK_FREE;
            end
          end
          default: bank_state_q[b] <= BANK_FREE;
        endcase
      end

      // load order of queued banks
      for (int b = 0; b < SDEC_BANKS; b++) begin
        if (load_hit[b] && load_last && !bank_queued[1-b]) begin
          queue_first_q <= 1'(b);
        end
      end

      // completion order of done reports
      for (int b = 0; b < SDEC_BANKS; b++) begin
        if (done_new[b] && !(done_pending_q[1-b] && !(done_fire && done_bank == 1'(1 - b)))) begin
          done_first_q <= 1'(b);
        end
      end
      for (int b = 0; b < SDEC_BANKS; b++) begin
        if (done_new[b]) begin
          done_pending_q[b] <= 1'b1;
        end else if (done_fire && done_bank == 1'(b)) begin
          done_pending_q[b] <= 1'b0;
        end
      end
    end
  end

endmodule

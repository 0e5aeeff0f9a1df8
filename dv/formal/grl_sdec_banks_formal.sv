module grl_sdec_banks_formal
  import grl_pkg::*;
  import grl_bank_pkg::*;
(
    input logic clk,

    // dispatcher at the soft decoder's ports
    input logic                        port_load_valid,
    input logic      [SDEC_BANK_W-1:0] port_load_bank,
    input logic                        port_load_first,
    input logic                        port_load_last,
    input logic      [      TAG_W-1:0] port_load_tag,
    input code_ref_t                   port_load_code,
    input logic                        port_cmd_valid,
    input sdec_cmd_t                   port_cmd,
    input logic                        done_ready,

    // code copies, core and drain
    input logic  [  SDEC_BANKS-1:0] bank_copy_ready,
    input geom_t                    start_geom,
    input logic                     core_end,
    input logic                     core_converged,
    input logic                     core_stopped,
    input logic  [      ITER_W-1:0] core_iterations,
    input logic  [SYN_WEIGHT_W-1:0] core_final_weight,
    input logic                     drain_end
);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // port registers of grl_sdec
  logic                        load_fire_q;
  logic      [SDEC_BANK_W-1:0] load_bank_q;
  logic                        load_first_q;
  logic                        load_last_q;
  logic      [      TAG_W-1:0] load_tag_q;
  code_ref_t                   load_code_q;
  logic                        cmd_fire_q;
  sdec_cmd_t                   cmd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_fire_q <= 1'b0;
      cmd_fire_q  <= 1'b0;
    end else begin
      load_fire_q <= port_load_valid;
      cmd_fire_q  <= port_cmd_valid;
    end
  end

  always_ff @(posedge clk) begin
    load_bank_q  <= port_load_bank;
    load_first_q <= port_load_first;
    load_last_q  <= port_load_last;
    load_tag_q   <= port_load_tag;
    load_code_q  <= port_load_code;
    cmd_q        <= port_cmd;
  end

  logic       [ SDEC_BANKS-1:0]                   load_hit;
  logic       [ SDEC_BANKS-1:0]                   load_claim;
  logic       [ SDEC_BANKS-1:0]                   bank_free;
  logic       [ SDEC_BANKS-1:0][       TAG_W-1:0] bank_tag;
  code_ref_t  [ SDEC_BANKS-1:0]                   bank_code;
  geom_t      [ SDEC_BANKS-1:0]                   bank_geom;
  logic       [ SDEC_BANKS-1:0]                   bank_active;
  logic                                           start_valid;
  logic                                           start_bank;
  logic                                           core_stop;
  logic                                           drain_start_valid;
  logic                                           drain_start_bank;
  logic                                           done_valid;
  sdec_done_t                                     done;
  logic       [ SDEC_BANKS-1:0][BANK_STATE_W-1:0] bank_state;
  logic       [ SDEC_BANKS-1:0]                   done_pending;

  // core: busy from a start until its finish, which is reported a cycle after the end
  logic                                           core_busy_q;
  logic       [SDEC_BANK_W-1:0]                   core_bank_q;
  logic                                           core_finish_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_busy_q   <= 1'b0;
      core_bank_q   <= '0;
      core_finish_q <= 1'b0;
    end else begin
      core_finish_q <= core_busy_q && core_end;
      if (!core_busy_q && start_valid) begin
        core_busy_q <= 1'b1;
        core_bank_q <= start_bank;
      end else if (core_busy_q && core_end) begin
        core_busy_q <= 1'b0;
      end
    end
  end

  // drain: one bank at a time, its last column ends it
  logic                   drain_active_q;
  logic [SDEC_BANK_W-1:0] drain_bank_q;
  logic                   drain_finish;

  assign drain_finish = drain_active_q && drain_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_active_q <= 1'b0;
      drain_bank_q   <= '0;
    end else if (!drain_active_q && drain_start_valid) begin
      drain_active_q <= 1'b1;
      drain_bank_q   <= drain_start_bank;
    end else if (drain_finish) begin
      drain_active_q <= 1'b0;
    end
  end

  grl_sdec_banks u_banks (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .load_fire               (load_fire_q),
      .load_bank               (load_bank_q),
      .load_first              (load_first_q),
      .load_last               (load_last_q),
      .load_tag                (load_tag_q),
      .load_code               (load_code_q),
      .load_hit                (load_hit),
      .load_claim              (load_claim),
      .bank_free               (bank_free),
      .cmd_fire                (cmd_fire_q),
      .cmd_q                   (cmd_q),
      .bank_tag_q              (bank_tag),
      .bank_code_q             (bank_code),
      .bank_geom_q             (bank_geom),
      .bank_active             (bank_active),
      .bank_copy_ready         (bank_copy_ready),
      .start_valid             (start_valid),
      .start_bank              (start_bank),
      .start_geom              (start_geom),
      .core_stop               (core_stop),
      .core_idle               (!core_busy_q),
      .core_bank               (core_bank_q),
      .core_finish_valid       (core_finish_q),
      .core_finish_converged   (core_converged),
      .core_finish_stopped     (core_stopped),
      .core_finish_iterations  (core_iterations),
      .core_finish_final_weight(core_final_weight),
      .drain_start_valid       (drain_start_valid),
      .drain_start_bank        (drain_start_bank),
      .drain_active            (drain_active_q),
      .drain_bank              (drain_bank_q),
      .drain_finish_valid      (drain_finish),
      .done_valid              (done_valid),
      .done                    (done),
      .done_ready              (done_ready),
      .bank_state              (bank_state),
      .done_pending            (done_pending)
  );

  // the dispatcher loads a bank shown free from its first column to its last, and drains or
  // releases a bank only after taking its done report (the port rules of grl_sdec_sva)
  logic [SDEC_BANKS-1:0] sending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sending_q <= '0;
    end else if (port_load_valid) begin
      sending_q[port_load_bank] <= !port_load_last;
    end
  end

  always_comb begin
    if (rst_n) begin
      first_to_free_bank :
      assume (!(port_load_valid && port_load_first)
          || (bank_free[port_load_bank] && !sending_q[port_load_bank]));
      next_to_sending_bank :
      assume (!(port_load_valid && !port_load_first) || sending_q[port_load_bank]);
      command_known : assume (!port_cmd_valid || port_cmd.cmd != 2'd3);
      drain_after_report :
      assume (!(port_cmd_valid && port_cmd.cmd != BANK_CMD_STOP)
          || (bank_state[port_cmd.bank] == BANK_DONE && !done_pending[port_cmd.bank]));
    end
  end

  // per bank: what has happened since its load began
  logic [  SDEC_BANKS-1:0]                   owned_q;
  logic [  SDEC_BANKS-1:0]                   loaded_q;
  logic [  SDEC_BANKS-1:0]                   decoded_q;
  logic [  SDEC_BANKS-1:0]                   reported_q;
  logic [  SDEC_BANKS-1:0]                   drained_q;
  logic [  SDEC_BANKS-1:0]                   stopped_queued_q;
  logic [  SDEC_BANKS-1:0][BANK_STATE_W-1:0] last_state_q;
  logic                                      stop_landed_q;
  logic [ SDEC_BANK_W-1:0]                   stop_bank_q;
  logic [BANK_STATE_W-1:0]                   stop_state_q;
  logic                                      stop_core_q;
  logic                                      core_stop_q;

  for (genvar b = 0; b < SDEC_BANKS; b++) begin : g_bank
    logic start_hit;
    logic drain_hit;
    logic report_hit;
    logic freed;

    assign start_hit = start_valid && start_bank == 1'(b);
    assign drain_hit = !drain_active_q && drain_start_valid && drain_start_bank == 1'(b);
    assign report_hit = done_valid && done_ready && done.bank == 1'(b);
    assign freed = last_state_q[b] != BANK_FREE && bank_state[b] == BANK_FREE;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owned_q[b] <= 1'b0;
        loaded_q[b] <= 1'b0;
        decoded_q[b] <= 1'b0;
        reported_q[b] <= 1'b0;
        drained_q[b] <= 1'b0;
        stopped_queued_q[b] <= 1'b0;
        last_state_q[b] <= BANK_FREE;
      end else begin
        last_state_q[b] <= bank_state[b];
        if (load_claim[b]) begin
          owned_q[b] <= 1'b1;
          decoded_q[b] <= 1'b0;
          reported_q[b] <= 1'b0;
          drained_q[b] <= 1'b0;
        end else if (freed) begin
          owned_q[b] <= 1'b0;
        end
        if (load_hit[b] && load_last_q) begin
          loaded_q[b] <= 1'b1;
        end else if (start_hit || bank_state[b] != BANK_QUEUED) begin
          loaded_q[b] <= 1'b0;
        end
        if (start_hit) begin
          decoded_q[b] <= 1'b1;
        end
        if (report_hit) begin
          reported_q[b] <= 1'b1;
        end
        if (drain_hit) begin
          drained_q[b] <= 1'b1;
        end
        if (cmd_fire_q && cmd_q.bank == 1'(b) && cmd_q.cmd == BANK_CMD_STOP
            && bank_state[b] == BANK_QUEUED) begin
          stopped_queued_q[b] <= 1'b1;
        end else if (report_hit) begin
          stopped_queued_q[b] <= 1'b0;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        state_defined : assert (bank_state[b] <= BANK_DRAINING);
        pending_only_when_done : assert (!done_pending[b] || bank_state[b] == BANK_DONE);

        // loads land only in a free bank, then in the bank they began
        claim_into_free : assert (!load_claim[b] || bank_state[b] == BANK_FREE);
        load_into_loading :
        assert (!(load_hit[b] && !load_first_q) || bank_state[b] == BANK_LOADING);

        // one decode per load, started on a queued bank with its code copy in place
        start_once_per_load : assert (!start_hit || (loaded_q[b] && !decoded_q[b]));
        start_queued_with_copy :
        assert (!start_hit || (bank_state[b] == BANK_QUEUED && bank_copy_ready[b] && !core_busy_q));

        // one drain per load, after the done report
        drain_once_after_report :
        assert (!drain_hit || (reported_q[b] && !drained_q[b] && bank_state[b] == BANK_DRAINING));

        // freed once per load, after its done report
        claim_only_unowned : assert (!load_claim[b] || !owned_q[b]);
        freed_once_after_report : assert (!freed || (owned_q[b] && reported_q[b]));

        // a bank stopped while queued reports a stop with no iterations
        stopped_queued_reported :
        assert (!(done_valid && done.bank == 1'(b)
            && stopped_queued_q[b]) || (done.stopped && !done.converged
            && done.iterations == '0));
      end
    end
  end

  // a stop leaves each bank in a state it may reach by itself, and a stopped decode's bank is
  // told to the core
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_landed_q <= 1'b0;
      stop_bank_q   <= '0;
      stop_state_q  <= BANK_FREE;
      stop_core_q   <= 1'b0;
      core_stop_q   <= 1'b0;
    end else begin
      stop_landed_q <= cmd_fire_q && cmd_q.cmd == BANK_CMD_STOP;
      stop_bank_q   <= cmd_q.bank;
      stop_state_q  <= bank_state[cmd_q.bank];
      stop_core_q   <= core_busy_q && core_bank_q == cmd_q.bank;
      core_stop_q   <= core_stop;
    end
  end

  always_comb begin
    if (rst_n && stop_landed_q) begin
      stop_queued_done :
      assert (stop_state_q != BANK_QUEUED
          || (bank_state[stop_bank_q] == BANK_DONE && done_pending[stop_bank_q]));
      stop_reaches_core : assert (!(stop_state_q == BANK_DECODING && stop_core_q) || core_stop_q);
      stop_keeps_decoding :
      assert (stop_state_q != BANK_DECODING || bank_state[stop_bank_q] inside {BANK_DECODING, BANK_DONE});
      stop_keeps_others :
      assert (stop_state_q inside {BANK_QUEUED, BANK_DECODING}
          || bank_state[stop_bank_q] == stop_state_q
          || (stop_state_q == BANK_FREE && bank_state[stop_bank_q] inside {BANK_LOADING, BANK_QUEUED})
          || (stop_state_q == BANK_LOADING && bank_state[stop_bank_q] == BANK_QUEUED)
          || (stop_state_q == BANK_DONE && bank_state[stop_bank_q] inside {BANK_DRAINING, BANK_FREE})
          || (stop_state_q == BANK_DRAINING && bank_state[stop_bank_q] == BANK_FREE));
    end
  end

  // an offered done report stays until it is taken
  logic done_held_q;
  sdec_done_t done_held_report_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_held_q <= 1'b0;
      done_held_report_q <= '0;
    end else begin
      done_held_q <= done_valid && !done_ready;
      done_held_report_q <= done;
    end
  end

  always_comb begin
    if (rst_n && done_held_q) begin
      done_stable : assert (done_valid && done == done_held_report_q);
    end
  end

  // the antecedents are reachable
  always_comb begin
    if (rst_n) begin
      start_seen : cover (start_valid && start_bank == 1'b1);
      drain_seen : cover (!drain_active_q && drain_start_valid);
      freed_after_drain_seen :
      cover (last_state_q[0] == BANK_DRAINING && bank_state[0] == BANK_FREE);
      freed_by_release_seen : cover (last_state_q[1] == BANK_DONE && bank_state[1] == BANK_FREE);
      stop_queued_seen : cover (stop_landed_q && stop_state_q == BANK_QUEUED);
      stop_decoding_seen : cover (stop_landed_q && stop_state_q == BANK_DECODING && core_stop_q);
      both_queued_seen : cover (bank_state[0] == BANK_QUEUED && bank_state[1] == BANK_QUEUED);
      done_held_both_seen : cover (done_held_q && done_pending[0] && done_pending[1]);
    end
  end

endmodule

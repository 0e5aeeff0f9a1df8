module grl_hdec
  import grl_pkg::*;
#(
    localparam int unsigned SLOT_W = EDGE_IDX_W - 1
) (
    input logic clk,
    input logic rst_n,

    // column loads
    input  logic                        disp_hdec_load_valid,
    input  hdec_load_t                  disp_hdec_load,
    output logic                        hdec_disp_load_ready,
    output logic       [HDEC_BANKS-1:0] hdec_disp_bank_free,

    // results and commands
    output logic       hdec_disp_done_valid,
    output hdec_done_t hdec_disp_done,
    input  logic       disp_hdec_done_ready,
    input  logic       disp_hdec_cmd_valid,
    input  hdec_cmd_t  disp_hdec_cmd,
    output logic       hdec_disp_cmd_ready,

    // drained columns
    output logic       hdec_disp_drain_valid,
    output drain_col_t hdec_disp_drain,
    input  logic       disp_hdec_drain_ready,

    output logic       hdec_iter_valid,
    output hdec_iter_t hdec_iter,

    // code table
    output logic          hdec_ct_load_valid,
    output ct_load_req_t  hdec_ct_load_req,
    input  logic          ct_hdec_load_ready,
    input  logic          ct_hdec_beat_valid,
    input  ct_load_beat_t ct_hdec_beat,
    input  code_rec_t     ct_hdec_rec,
    input  logic          ct_hdec_inval_valid,
    input  logic          ct_hdec_inval_bank
);

  typedef enum logic [2:0] {
    BANK_FREE,
    BANK_LOADING,
    BANK_QUEUED,
    BANK_DECODING,
    BANK_DONE,
    BANK_DRAINING
  } bank_state_e;

  // bank state
  logic alive_q;
  bank_state_e [HDEC_BANKS-1:0] bank_state_q;
  logic [HDEC_BANKS-1:0][TAG_W-1:0] bank_tag_q;
  code_ref_t [HDEC_BANKS-1:0] bank_code_q;
  geom_t [HDEC_BANKS-1:0] bank_geom_q;
  hdec_done_t [HDEC_BANKS-1:0] bank_result_q;
  logic [HDEC_BANKS-1:0] done_pending_q;
  logic done_first_q;
  logic queue_first_q;

  // loads
  logic load_fire;
  logic [HDEC_BANKS-1:0] load_hit;
  logic [HDEC_BANKS-1:0] load_claim;

  // commands
  logic cmd_fire;
  logic [HDEC_BANKS-1:0] cmd_hit;
  logic [HDEC_BANKS-1:0] cmd_stop_queued;
  logic [HDEC_BANKS-1:0] cmd_drain;
  logic [HDEC_BANKS-1:0] cmd_release;
  logic core_stop;

  // done report
  logic done_bank;
  logic done_fire;
  logic [HDEC_BANKS-1:0] done_new;

  // code copies
  logic [HDEC_BANKS-1:0] bank_active;
  logic [HDEC_BANKS-1:0] bank_copy_ready;
  logic [HDEC_BANKS-1:0] bank_copy;
  code_rec_t [1:0] copy_rec;
  edge_t [1:0] core_edge_pair;

  // core
  logic [HDEC_BANKS-1:0] bank_queued;
  logic [HDEC_BANKS-1:0] bank_startable;
  logic start_valid;
  logic start_bank;
  code_rec_t start_rec;
  logic core_idle;
  logic [HDEC_BANK_W-1:0] core_bank;
  logic core_copy;
  logic core_finish_valid;
  logic core_finish_converged;
  logic core_finish_stopped;
  logic [ITER_W-1:0] core_finish_iterations;
  logic [SYN_WEIGHT_W-1:0] core_finish_initial_weight;
  logic [SYN_WEIGHT_W-1:0] core_finish_final_weight;
  logic core_edge_read;
  logic [SLOT_W-1:0] core_edge_slot;
  logic core_bank_read;
  logic [COL_W-1:0] core_bank_read_col;
  logic core_bank_write;
  logic [COL_W-1:0] core_bank_write_col;
  logic [Z_MAX-1:0] core_bank_write_decision;
  logic core_read_bank_q;

  // drain
  logic [HDEC_BANKS-1:0] drain_waiting;
  logic drain_start_valid;
  logic drain_start_bank;
  logic drain_active;
  logic [HDEC_BANK_W-1:0] drain_bank;
  logic drain_finish_valid;
  logic drain_bank_read;
  logic [COL_W-1:0] drain_bank_read_col;
  logic drain_read_bank_q;

  // bank arrays
  logic [HDEC_BANKS-1:0] ram_read_enable;
  logic [HDEC_BANKS-1:0][COL_W-1:0] ram_read_col;
  logic [HDEC_BANKS-1:0] ram_received_write;
  logic [HDEC_BANKS-1:0] ram_decision_write;
  logic [HDEC_BANKS-1:0][COL_W-1:0] ram_write_col;
  logic [HDEC_BANKS-1:0][Z_MAX-1:0] ram_decision_write_data;
  logic [HDEC_BANKS-1:0][Z_MAX-1:0] ram_received_read_data;
  logic [HDEC_BANKS-1:0][Z_MAX-1:0] ram_decision_read_data;

  // ports are closed during reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign hdec_disp_load_ready = alive_q;
  assign hdec_disp_cmd_ready = alive_q;
  assign load_fire = disp_hdec_load_valid && hdec_disp_load_ready;
  assign cmd_fire = disp_hdec_cmd_valid && hdec_disp_cmd_ready;

  always_comb begin
    for (int b = 0; b < HDEC_BANKS; b++) begin
      load_hit[b] = load_fire && (disp_hdec_load.bank == HDEC_BANK_W'(b));
      load_claim[b] = load_hit[b] && disp_hdec_load.first;
      cmd_hit[b] = cmd_fire && (disp_hdec_cmd.bank == HDEC_BANK_W'(b));
      cmd_stop_queued[b] = cmd_hit[b] && (disp_hdec_cmd.cmd == BANK_CMD_STOP) &&
          (bank_state_q[b] == BANK_QUEUED);
      cmd_drain[b] = cmd_hit[b] && (disp_hdec_cmd.cmd == BANK_CMD_DRAIN) &&
          (bank_state_q[b] == BANK_DONE) && !done_pending_q[b];
      cmd_release[b] = cmd_hit[b] && (disp_hdec_cmd.cmd == BANK_CMD_RELEASE) &&
          (bank_state_q[b] == BANK_DONE) && !done_pending_q[b];
      bank_active[b] = (bank_state_q[b] == BANK_LOADING) || (bank_state_q[b] == BANK_QUEUED) ||
          (bank_state_q[b] == BANK_DECODING);
      bank_queued[b] = (bank_state_q[b] == BANK_QUEUED);
      drain_waiting[b] = (bank_state_q[b] == BANK_DRAINING) &&
          !(drain_active && drain_bank == HDEC_BANK_W'(b));
      hdec_disp_bank_free[b] = (bank_state_q[b] == BANK_FREE);
    end
  end

  assign core_stop = cmd_fire && (disp_hdec_cmd.cmd == BANK_CMD_STOP) &&
      (bank_state_q[disp_hdec_cmd.bank] == BANK_DECODING) && (disp_hdec_cmd.bank == core_bank);

  // decode start in load order, once the code copy is in place
  always_comb begin
    for (int b = 0; b < HDEC_BANKS; b++) begin
      bank_startable[b] = bank_queued[b] && bank_copy_ready[b] && !cmd_stop_queued[b];
    end
    if (bank_queued[0] && bank_queued[1]) begin
      start_bank = queue_first_q;
    end else begin
      start_bank = bank_queued[1];
    end
    start_valid = core_idle && bank_startable[start_bank];
    start_rec   = copy_rec[bank_copy[start_bank]];
  end

  // drains run one at a time
  assign drain_start_valid = !drain_active && (drain_waiting != '0);
  assign drain_start_bank  = !drain_waiting[0];

  // done reports in order of completion
  always_comb begin
    done_new = '0;
    for (int b = 0; b < HDEC_BANKS; b++) begin
      if (cmd_stop_queued[b]) begin
        done_new[b] = 1'b1;
      end
      if (core_finish_valid && core_bank == HDEC_BANK_W'(b)) begin
        done_new[b] = 1'b1;
      end
    end
    if (done_pending_q[0] && done_pending_q[1]) begin
      done_bank = done_first_q;
    end else begin
      done_bank = done_pending_q[1];
    end
  end

  assign hdec_disp_done_valid = done_pending_q != '0;
  assign hdec_disp_done = bank_result_q[done_bank];
  assign done_fire = hdec_disp_done_valid && disp_hdec_done_ready;

  // bank state machine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_state_q <= {HDEC_BANKS{BANK_FREE}};
      bank_tag_q <= '0;
      bank_code_q <= '0;
      bank_geom_q <= '0;
      bank_result_q <= '0;
      done_pending_q <= '0;
      done_first_q <= 1'b0;
      queue_first_q <= 1'b0;
    end else begin
      for (int b = 0; b < HDEC_BANKS; b++) begin
        unique case (bank_state_q[b])
          BANK_FREE: begin
            if (load_claim[b]) begin
              bank_state_q[b] <= disp_hdec_load.last ? BANK_QUEUED : BANK_LOADING;
              bank_tag_q[b]   <= disp_hdec_load.tag;
              bank_code_q[b]  <= disp_hdec_load.code;
            end
          end
          BANK_LOADING: begin
            if (load_hit[b] && disp_hdec_load.last) begin
              bank_state_q[b] <= BANK_QUEUED;
            end
          end
          BANK_QUEUED: begin
            if (cmd_stop_queued[b]) begin
              bank_state_q[b] <= BANK_DONE;
              bank_result_q[b] <= '{
                  bank: HDEC_BANK_W'(b),
                  tag: bank_tag_q[b],
                  converged: 1'b0,
                  stopped: 1'b1,
                  iterations: '0,
                  initial_weight: '0,
                  final_weight: '0
              };
            end else if (start_valid && start_bank == 1'(b)) begin
              bank_state_q[b] <= BANK_DECODING;
              bank_geom_q[b] <= '{
                  z512: start_rec.z512,
                  n_cols: start_rec.n_cols,
                  m_rows: start_rec.m_rows,
                  shorten: start_rec.shorten
              };
            end
          end
          BANK_DECODING: begin
            if (core_finish_valid && core_bank == HDEC_BANK_W'(b)) begin
              bank_state_q[b] <= BANK_DONE;
              bank_result_q[b] <= '{
                  bank: HDEC_BANK_W'(b),
                  tag: bank_tag_q[b],
                  converged: core_finish_converged,
                  stopped: core_finish_stopped,
                  iterations: core_finish_iterations,
                  initial_weight: core_finish_initial_weight,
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
            if (drain_finish_valid && drain_bank == HDEC_BANK_W'(b)) begin
              bank_state_q[b] <= BANK_FREE;
            end
          end
          default: bank_state_q[b] <= BANK_FREE;
        endcase
      end

      // load order of queued banks
      for (int b = 0; b < HDEC_BANKS; b++) begin
        if (load_hit[b] && disp_hdec_load.last && !bank_queued[1-b]) begin
          queue_first_q <= 1'(b);
        end
      end

      // completion order of done reports
      for (int b = 0; b < HDEC_BANKS; b++) begin
        if (done_new[b] && !(done_pending_q[1-b] && !(done_fire && done_bank == 1'(1 - b)))) begin
          done_first_q <= 1'(b);
        end
      end
      for (int b = 0; b < HDEC_BANKS; b++) begin
        if (done_new[b]) begin
          done_pending_q[b] <= 1'b1;
        end else if (done_fire && done_bank == 1'(b)) begin
          done_pending_q[b] <= 1'b0;
        end
      end
    end
  end

  grl_hdec_copies u_copies (
      .clk                (clk),
      .rst_n              (rst_n),
      .bank_claim_valid   (load_claim),
      .bank_claim_code    (disp_hdec_load.code),
      .bank_active        (bank_active),
      .bank_copy_ready    (bank_copy_ready),
      .bank_copy          (bank_copy),
      .core_edge_read     (core_edge_read),
      .core_edge_copy     (core_copy),
      .core_edge_slot     (core_edge_slot),
      .core_edge_pair     (core_edge_pair),
      .copy_rec           (copy_rec),
      .hdec_ct_load_valid (hdec_ct_load_valid),
      .hdec_ct_load_req   (hdec_ct_load_req),
      .ct_hdec_load_ready (ct_hdec_load_ready),
      .ct_hdec_beat_valid (ct_hdec_beat_valid),
      .ct_hdec_beat       (ct_hdec_beat),
      .ct_hdec_rec        (ct_hdec_rec),
      .ct_hdec_inval_valid(ct_hdec_inval_valid),
      .ct_hdec_inval_bank (ct_hdec_inval_bank)
  );

  grl_hdec_core u_core (
      .clk                  (clk),
      .rst_n                (rst_n),
      .start_valid          (start_valid),
      .start_bank           (start_bank),
      .start_copy           (bank_copy[start_bank]),
      .start_rec            (start_rec),
      .stop                 (core_stop),
      .core_idle            (core_idle),
      .core_bank            (core_bank),
      .core_copy            (core_copy),
      .finish_valid         (core_finish_valid),
      .finish_converged     (core_finish_converged),
      .finish_stopped       (core_finish_stopped),
      .finish_iterations    (core_finish_iterations),
      .finish_initial_weight(core_finish_initial_weight),
      .finish_final_weight  (core_finish_final_weight),
      .hdec_iter_valid      (hdec_iter_valid),
      .hdec_iter            (hdec_iter),
      .edge_read            (core_edge_read),
      .edge_slot            (core_edge_slot),
      .edge_pair            (core_edge_pair),
      .bank_read            (core_bank_read),
      .bank_read_col        (core_bank_read_col),
      .bank_received        (ram_received_read_data[core_read_bank_q]),
      .bank_decision        (ram_decision_read_data[core_read_bank_q]),
      .bank_write           (core_bank_write),
      .bank_write_col       (core_bank_write_col),
      .bank_write_decision  (core_bank_write_decision)
  );

  grl_hdec_drain u_drain (
      .clk                  (clk),
      .rst_n                (rst_n),
      .start_valid          (drain_start_valid),
      .start_bank           (drain_start_bank),
      .start_tag            (bank_tag_q[drain_start_bank]),
      .start_code           (bank_code_q[drain_start_bank]),
      .start_geom           (bank_geom_q[drain_start_bank]),
      .drain_active         (drain_active),
      .drain_bank           (drain_bank),
      .finish_valid         (drain_finish_valid),
      .bank_read            (drain_bank_read),
      .bank_read_col        (drain_bank_read_col),
      .bank_received        (ram_received_read_data[drain_read_bank_q]),
      .bank_decision        (ram_decision_read_data[drain_read_bank_q]),
      .hdec_disp_drain_valid(hdec_disp_drain_valid),
      .hdec_disp_drain      (hdec_disp_drain),
      .disp_hdec_drain_ready(disp_hdec_drain_ready)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_read_bank_q  <= 1'b0;
      drain_read_bank_q <= 1'b0;
    end else begin
      if (core_bank_read) begin
        core_read_bank_q <= core_bank;
      end
      if (drain_bank_read) begin
        drain_read_bank_q <= drain_bank;
      end
    end
  end

  // bank arrays: loads write both, the core writes decisions, core or drain reads
  always_comb begin
    for (int b = 0; b < HDEC_BANKS; b++) begin
      ram_received_write[b] = load_hit[b];
      ram_decision_write[b] = load_hit[b] || (core_bank_write && core_bank == HDEC_BANK_W'(b));
      ram_write_col[b] = load_hit[b] ? disp_hdec_load.col : core_bank_write_col;
      ram_decision_write_data[b] = load_hit[b] ? disp_hdec_load.hard : core_bank_write_decision;
      if (drain_active && drain_bank == HDEC_BANK_W'(b)) begin
        ram_read_enable[b] = drain_bank_read;
        ram_read_col[b] = drain_bank_read_col;
      end else begin
        ram_read_enable[b] = core_bank_read && core_bank == HDEC_BANK_W'(b);
        ram_read_col[b] = core_bank_read_col;
      end
    end
  end

  for (genvar b = 0; b < HDEC_BANKS; b++) begin : g_bank
    grl_ram_1r1w #(
        .WIDTH    (Z_MAX),
        .DEPTH    (NB_MAX),
        .HOLD_READ(1'b1)
    ) u_received_ram (
        .clk         (clk),
        .write_enable(ram_received_write[b]),
        .write_addr  (ram_write_col[b]),
        .write_data  (disp_hdec_load.hard),
        .read_enable (ram_read_enable[b]),
        .read_addr   (ram_read_col[b]),
        .read_data   (ram_received_read_data[b])
    );

    grl_ram_1r1w #(
        .WIDTH    (Z_MAX),
        .DEPTH    (NB_MAX),
        .HOLD_READ(1'b1)
    ) u_decision_ram (
        .clk         (clk),
        .write_enable(ram_decision_write[b]),
        .write_addr  (ram_write_col[b]),
        .write_data  (ram_decision_write_data[b]),
        .read_enable (ram_read_enable[b]),
        .read_addr   (ram_read_col[b]),
        .read_data   (ram_decision_read_data[b])
    );
  end

endmodule

module grl_sdec
  import grl_pkg::*;
  import grl_bank_pkg::*;
#(
    parameter int unsigned CORE = 0
) (
    input logic clk,
    input logic rst_n,

    // column loads
    input  logic                        disp_sdec_load_valid,
    input  sdec_load_t                  disp_sdec_load,
    output logic                        sdec_disp_load_ready,
    output logic       [SDEC_BANKS-1:0] sdec_disp_bank_free,

    // results and commands
    output logic       sdec_disp_done_valid,
    output sdec_done_t sdec_disp_done,
    input  logic       disp_sdec_done_ready,
    input  logic       disp_sdec_cmd_valid,
    input  sdec_cmd_t  disp_sdec_cmd,
    output logic       sdec_disp_cmd_ready,

    // drained columns
    output logic       sdec_disp_drain_valid,
    output drain_col_t sdec_disp_drain,
    input  logic       disp_sdec_drain_ready,

    // per-iteration summaries (event, no ready)
    output logic       sdec_iter_valid,
    output sdec_iter_t sdec_iter,

    // code table
    output logic          sdec_ct_load_valid,
    output ct_load_req_t  sdec_ct_load_req,
    input  logic          ct_sdec_load_ready,
    input  logic          ct_sdec_beat_valid,
    input  ct_load_beat_t ct_sdec_beat,
    input  code_rec_t     ct_sdec_rec,
    input  logic          ct_sdec_inval_valid,
    input  logic          ct_sdec_inval_bank
);

  // bank array slices, each with its own copy of the write port
  localparam int unsigned POST_SLICES = grl_sdec_pkg::POST_READ_COPIES;
  localparam int unsigned POST_SLICE_W = Z_MAX * POST_W / POST_SLICES;
  localparam int unsigned POST_SLICE_LANES = POST_SLICE_W / POST_W;
  localparam int unsigned ROTATION_GROUP = 16;
  localparam int unsigned ROTATION_COPIES = (NB_MAX + ROTATION_GROUP - 1) / ROTATION_GROUP;

  localparam int unsigned COPIES = 2;

  // bank records
  logic alive_q;
  logic [SDEC_BANKS-1:0][TAG_W-1:0] bank_tag_q;
  code_ref_t [SDEC_BANKS-1:0] bank_code_q;
  geom_t [SDEC_BANKS-1:0] bank_geom_q;

  // port registers
  logic load_valid_q;
  sdec_load_t load_q;
  logic cmd_valid_q;
  sdec_cmd_t cmd_q;

  // loads
  logic [SDEC_BANKS-1:0] load_hit;
  logic [SDEC_BANKS-1:0] load_claim;
  logic [Z_MAX-1:0][POST_W-1:0] load_post;
  logic [Z_MAX-1:0] load_sign;
  logic [SDEC_BANKS-1:0] load_accept;
  logic [SDEC_BANKS-1:0][POST_SLICES-1:0] load_select_q;

  logic core_stop;

  // code copies
  logic [SDEC_BANKS-1:0] bank_active;
  logic [SDEC_BANKS-1:0] bank_copy_ready;
  logic [SDEC_BANKS-1:0] bank_copy;
  code_rec_t [COPIES-1:0] copy_rec;
  edge_t core_edge_entry;

  // core
  logic start_valid;
  logic start_bank;
  code_rec_t start_rec;
  geom_t start_geom;
  logic core_idle;
  logic [SDEC_BANK_W-1:0] core_bank;
  logic core_copy;
  logic core_finish_valid;
  logic core_finish_converged;
  logic core_finish_stopped;
  logic [ITER_W-1:0] core_finish_iterations;
  logic [SYN_WEIGHT_W-1:0] core_finish_final_weight;
  logic core_edge_read;
  logic [EDGE_IDX_W-1:0] core_edge_index;
  // verilator lint_off UNUSEDSIGNAL
  // seen only by bound checkers
  bank_state_e [SDEC_BANKS-1:0] bank_state;
  logic [SDEC_BANKS-1:0] done_pending;
  logic core_post_read;
  logic [COL_W-1:0] core_post_read_col;
  // verilator lint_on UNUSEDSIGNAL
  logic core_post_write;
  logic [COL_W-1:0] core_post_write_col;
  logic [SHIFT_W-1:0] core_post_write_shift;
  logic [Z_MAX-1:0][POST_W-1:0] core_post_write_data;
  logic [POST_SLICES-1:0] core_bank_read;
  logic [POST_SLICES-1:0][COL_W-1:0] core_bank_read_col;
  logic [POST_SLICES-1:0][SDEC_BANK_W-1:0] post_bank;
  logic [Z_MAX-1:0][POST_W-1:0] core_post_read_data;
  logic [ROTATION_COPIES-1:0][SDEC_BANK_W-1:0] rotation_bank;
  logic [NB_MAX-1:0][SHIFT_W-1:0] core_rotation;

  // drain
  logic drain_start_valid;
  logic drain_start_bank;
  logic drain_active;
  logic [SDEC_BANK_W-1:0] drain_bank;
  logic drain_finish_valid;
  logic drain_bank_read;
  logic [COL_W-1:0] drain_bank_read_col;
  logic drain_read_bank_q;

  // bank arrays and rotation files
  logic [SDEC_BANKS-1:0] drain_select;
  logic [SDEC_BANKS-1:0][POST_SLICES-1:0] ram_read_enable;
  logic [SDEC_BANKS-1:0][POST_SLICES-1:0][COL_W-1:0] ram_read_col;
  logic [SDEC_BANKS-1:0] ram_post_write;
  logic [SDEC_BANKS-1:0][COL_W-1:0] ram_write_col;
  logic [SDEC_BANKS-1:0][Z_MAX-1:0][POST_W-1:0] ram_post_write_data;
  logic [SDEC_BANKS-1:0][Z_MAX-1:0][POST_W-1:0] ram_post_read_data;
  logic [SDEC_BANKS-1:0][Z_MAX-1:0] ram_sign_read_data;
  logic [SDEC_BANKS-1:0][NB_MAX-1:0][SHIFT_W-1:0] rotation_q;
  logic [SDEC_BANKS-1:0] rotation_write_s1;
  logic [SDEC_BANKS-1:0][COL_W-1:0] rotation_col_s1;
  logic [SDEC_BANKS-1:0][SHIFT_W-1:0] rotation_shift_s1;

  // ports are closed during reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign sdec_disp_load_ready = alive_q;
  assign sdec_disp_cmd_ready  = alive_q;

  // loads and commands take effect a cycle after they are accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q <= 1'b0;
      cmd_valid_q  <= 1'b0;
    end else begin
      load_valid_q <= disp_sdec_load_valid && sdec_disp_load_ready;
      cmd_valid_q  <= disp_sdec_cmd_valid && sdec_disp_cmd_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (disp_sdec_load_valid) begin
      load_q <= disp_sdec_load;
    end
    if (disp_sdec_cmd_valid) begin
      cmd_q <= disp_sdec_cmd;
    end
  end

  grl_sdec_banks u_banks (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .load_fire               (load_valid_q),
      .load_bank               (load_q.bank),
      .load_first              (load_q.first),
      .load_last               (load_q.last),
      .load_tag                (load_q.tag),
      .load_code               (load_q.code),
      .load_hit                (load_hit),
      .load_claim              (load_claim),
      .bank_free               (sdec_disp_bank_free),
      .cmd_fire                (cmd_valid_q),
      .cmd_q                   (cmd_q),
      .bank_tag_q              (bank_tag_q),
      .bank_code_q             (bank_code_q),
      .bank_geom_q             (bank_geom_q),
      .bank_active             (bank_active),
      .bank_copy_ready         (bank_copy_ready),
      .start_valid             (start_valid),
      .start_bank              (start_bank),
      .start_geom              (start_geom),
      .core_stop               (core_stop),
      .core_idle               (core_idle),
      .core_bank               (core_bank),
      .core_finish_valid       (core_finish_valid),
      .core_finish_converged   (core_finish_converged),
      .core_finish_stopped     (core_finish_stopped),
      .core_finish_iterations  (core_finish_iterations),
      .core_finish_final_weight(core_finish_final_weight),
      .drain_start_valid       (drain_start_valid),
      .drain_start_bank        (drain_start_bank),
      .drain_active            (drain_active),
      .drain_bank              (drain_bank),
      .drain_finish_valid      (drain_finish_valid),
      .done_valid              (sdec_disp_done_valid),
      .done                    (sdec_disp_done),
      .done_ready              (disp_sdec_done_ready),
      .bank_state              (bank_state),
      .done_pending            (done_pending)
  );

  // next bank's decode setup
  assign start_rec = copy_rec[bank_copy[start_bank]];
  assign start_geom = '{
          z512: start_rec.z512,
          n_cols: start_rec.n_cols,
          m_rows: start_rec.m_rows,
          shorten: start_rec.shorten
      };

  grl_sdec_copies #(
      .CORE(CORE)
  ) u_copies (
      .clk                (clk),
      .rst_n              (rst_n),
      .bank_claim_valid   (load_claim),
      .bank_claim_code    (load_q.code),
      .bank_active        (bank_active),
      .bank_copy_ready    (bank_copy_ready),
      .bank_copy          (bank_copy),
      .core_edge_read     (core_edge_read),
      .core_edge_copy     (core_copy),
      .core_edge_index    (core_edge_index),
      .core_edge          (core_edge_entry),
      .copy_rec           (copy_rec),
      .sdec_ct_load_valid (sdec_ct_load_valid),
      .sdec_ct_load_req   (sdec_ct_load_req),
      .ct_sdec_load_ready (ct_sdec_load_ready),
      .ct_sdec_beat_valid (ct_sdec_beat_valid),
      .ct_sdec_beat       (ct_sdec_beat),
      .ct_sdec_rec        (ct_sdec_rec),
      .ct_sdec_inval_valid(ct_sdec_inval_valid),
      .ct_sdec_inval_bank (ct_sdec_inval_bank)
  );

  grl_sdec_core u_core (
      .clk                (clk),
      .rst_n              (rst_n),
      .start_valid        (start_valid),
      .start_bank         (start_bank),
      .start_copy         (bank_copy[start_bank]),
      .start_tag          (bank_tag_q[start_bank]),
      .start_rec          (start_rec),
      .stop               (core_stop),
      .core_idle          (core_idle),
      .core_bank          (core_bank),
      .core_copy          (core_copy),
      .finish_valid       (core_finish_valid),
      .finish_converged   (core_finish_converged),
      .finish_stopped     (core_finish_stopped),
      .finish_iterations  (core_finish_iterations),
      .finish_final_weight(core_finish_final_weight),
      .sdec_iter_valid    (sdec_iter_valid),
      .sdec_iter          (sdec_iter),
      .edge_read          (core_edge_read),
      .edge_index         (core_edge_index),
      .edge_entry         (core_edge_entry),
      .rotation           (core_rotation),
      .post_read          (core_post_read),
      .post_read_col      (core_post_read_col),
      .bank_read          (core_bank_read),
      .bank_read_col      (core_bank_read_col),
      .post_read_data     (core_post_read_data),
      .post_write         (core_post_write),
      .post_write_col     (core_post_write_col),
      .post_write_shift   (core_post_write_shift),
      .post_write_data    (core_post_write_data)
  );

  grl_sdec_drain u_drain (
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
      .rotation             (rotation_q[drain_bank]),
      .bank_read            (drain_bank_read),
      .bank_read_col        (drain_bank_read_col),
      .bank_post            (ram_post_read_data[drain_read_bank_q]),
      .bank_sign            (ram_sign_read_data[drain_read_bank_q]),
      .sdec_disp_drain_valid(sdec_disp_drain_valid),
      .sdec_disp_drain      (sdec_disp_drain),
      .disp_sdec_drain_ready(disp_sdec_drain_ready)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_read_bank_q <= 1'b0;
    end else begin
      if (drain_bank_read) begin
        drain_read_bank_q <= drain_bank;
      end
    end
  end

  // load write data
  for (genvar lane = 0; lane < Z_MAX; lane++) begin : g_load_lane
    assign load_post[lane] = POST_W'($signed(load_q.llr[lane]));
    assign load_sign[lane] = load_q.llr[lane][LLR_W-1];
  end

  // load select of the write data, one copy per array slice, equal to load_hit
  for (genvar b = 0; b < SDEC_BANKS; b++) begin : g_load_select
    assign load_accept[b] = disp_sdec_load_valid && sdec_disp_load_ready &&
        disp_sdec_load.bank == SDEC_BANK_W'(b);

    for (genvar slice = 0; slice < POST_SLICES; slice++) begin : g_slice
      grl_keep_reg #(
          .WIDTH(1)
      ) u_load_select (
          .clk   (clk),
          .rst_n (rst_n),
          .enable(1'b1),
          .d     (load_accept[b]),
          .q     (load_select_q[b][slice])
      );
    end
  end

  // bank of the rotations read by issue, one copy per group of columns, equal to core_bank
  for (genvar group = 0; group < ROTATION_COPIES; group++) begin : g_rotation_bank
    grl_keep_reg #(
        .WIDTH(SDEC_BANK_W)
    ) u_rotation_bank (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(core_idle && start_valid),
        .d     (start_bank),
        .q     (rotation_bank[group])
    );

    // the last group holds the columns left over when NB_MAX is not a whole number of groups
    for (
        genvar col = group * ROTATION_GROUP;
        col < (group + 1) * ROTATION_GROUP && col < NB_MAX;
        col++
    ) begin : g_col
      assign core_rotation[col] = rotation_q[rotation_bank[group]][col];
    end
  end

  // bank of the core's posterior reads, one copy per array slice, equal to core_bank
  for (genvar slice = 0; slice < POST_SLICES; slice++) begin : g_post_bank
    grl_keep_reg #(
        .WIDTH(SDEC_BANK_W)
    ) u_post_bank (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(core_idle && start_valid),
        .d     (start_bank),
        .q     (post_bank[slice])
    );

    assign core_post_read_data[slice*POST_SLICE_LANES+:POST_SLICE_LANES] =
        ram_post_read_data[post_bank[slice]][slice*POST_SLICE_LANES+:POST_SLICE_LANES];
  end

  // bank array ports
  // a load writes the free bank, the core writes the decoding one, and the core or the drain
  // reads
  always_comb begin
    for (int b = 0; b < SDEC_BANKS; b++) begin
      ram_post_write[b] = load_hit[b] || (core_post_write && core_bank == SDEC_BANK_W'(b));
      ram_write_col[b]  = load_hit[b] ? load_q.col : core_post_write_col;
      for (int slice = 0; slice < POST_SLICES; slice++) begin
        ram_post_write_data[b][slice*POST_SLICE_LANES+:POST_SLICE_LANES] =
            load_select_q[b][slice] ? load_post[slice*POST_SLICE_LANES+:POST_SLICE_LANES] :
            core_post_write_data[slice*POST_SLICE_LANES+:POST_SLICE_LANES];
      end
      drain_select[b] = drain_active && drain_bank == SDEC_BANK_W'(b);
      for (int slice = 0; slice < POST_SLICES; slice++) begin
        if (drain_select[b]) begin
          ram_read_enable[b][slice] = drain_bank_read;
          ram_read_col[b][slice] = drain_bank_read_col;
        end else begin
          ram_read_enable[b][slice] = core_bank_read[slice] && post_bank[slice] == SDEC_BANK_W'(b);
          ram_read_col[b][slice] = core_bank_read_col[slice];
        end
      end
    end
  end

  // a column's rotation is that of its last write, zero once loaded, updated with the array
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotation_write_s1 <= '0;
      rotation_col_s1 <= '0;
      rotation_shift_s1 <= '0;
      rotation_q <= '0;
    end else begin
      for (int b = 0; b < SDEC_BANKS; b++) begin
        rotation_write_s1[b] <= ram_post_write[b];
        rotation_col_s1[b]   <= ram_write_col[b];
        rotation_shift_s1[b] <= load_hit[b] ? '0 : core_post_write_shift;
        if (rotation_write_s1[b]) begin
          rotation_q[b][rotation_col_s1[b]] <= rotation_shift_s1[b];
        end
      end
    end
  end

  for (genvar b = 0; b < SDEC_BANKS; b++) begin : g_bank
    grl_sdec_ram #(
        .WIDTH    (Z_MAX * POST_W),
        .DEPTH    (NB_MAX),
        .SLICE_W  (POST_SLICE_W),
        .HOLD_READ(1'b1)
    ) u_post_ram (
        .clk         (clk),
        .rst_n       (rst_n),
        .write_enable(ram_post_write[b]),
        .write_addr  (ram_write_col[b]),
        .write_data  (ram_post_write_data[b]),
        .read_enable (ram_read_enable[b]),
        .read_addr   (ram_read_col[b]),
        .read_data   (ram_post_read_data[b])
    );

    grl_sdec_ram #(
        .WIDTH    (Z_MAX),
        .DEPTH    (NB_MAX),
        .SLICE_W  (Z_MAX),
        .HOLD_READ(1'b1)
    ) u_sign_ram (
        .clk         (clk),
        .rst_n       (rst_n),
        .write_enable(load_hit[b]),
        .write_addr  (load_q.col),
        .write_data  (load_sign),
        .read_enable (drain_select[b] && drain_bank_read),
        .read_addr   (drain_bank_read_col),
        .read_data   (ram_sign_read_data[b])
    );
  end

endmodule

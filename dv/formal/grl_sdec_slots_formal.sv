module grl_sdec_slots_formal
  import grl_pkg::*;
  import grl_sdec_pkg::*;
#(
    parameter int unsigned CHECK = 0,
    parameter int unsigned COLUMNS = 2,
    parameter int unsigned FIFO_DEPTH = 2,
    parameter int unsigned ROW_EDGES_MAX = 2,
    localparam int unsigned COLUMN_W = (COLUMNS > 1) ? $clog2(COLUMNS) : 1
) (
    input logic clk,

    // decode control of the core
    input logic start_request,
    input logic end_request,
    input logic idle_request,
    input logic go_on,
    input logic acc_check_any,

    // edges from issue, iterations one and two
    input logic                issue_request,
    input logic [COLUMN_W-1:0] issue_column,
    input logic                issue_last,
    input logic                issue_iter_first,
    input logic                issue_iter_two,
    input logic                watch_request
);

  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);

  // checks: 0 message fifo, 1 layers, 2 squash, 3 posterior writes
  localparam bit CHECK_FIFO = CHECK == 0;
  localparam bit CHECK_LAYERS = CHECK == 1;
  localparam bit CHECK_SQUASH = CHECK == 2;
  localparam bit CHECK_WRITES = CHECK == 3;

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // the core's decode state: idle, running, then ended with a squash until it reports
  logic running_q;
  logic ended_q;
  logic squash_q;
  logic start;

  assign start = !running_q && !ended_q && start_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      ended_q   <= 1'b0;
      squash_q  <= 1'b0;
    end else begin
      squash_q <= running_q && end_request;
      if (start) begin
        running_q <= 1'b1;
      end else if (running_q && end_request) begin
        running_q <= 1'b0;
        ended_q   <= 1'b1;
      end else if (ended_q && !squash_q && idle_request) begin
        ended_q <= 1'b0;
      end
    end
  end

  // issue: one edge a cycle while running, registered into a1 as in grl_sdec_issue
  logic             issue;
  logic       [3:0] position_q;
  sdec_edge_t       issued;
  logic             a1_valid;
  sdec_edge_t       a1_edge;

  assign issue = running_q && !squash_q && issue_request;

  always_comb begin
    issued = '0;
    issued.iter = issue_iter_two ? ITER_W'(2) : ITER_W'(1);
    issued.iter_first = issue_iter_first && position_q == '0;
    issued.col = COL_W'(issue_column);
    issued.k = K_W'(position_q);
    issued.first = position_q == '0;
    issued.last = issue_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
      a1_valid   <= 1'b0;
    end else begin
      a1_valid <= issue;
      if (start) begin
        position_q <= '0;
      end else if (issue) begin
        position_q <= issue_last ? '0 : position_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      a1_edge <= issued;
    end
  end

  logic                                         a2_valid;
  sdec_edge_t                                   a2_edge;
  logic                                         a3_valid;
  logic                                         a4_valid;
  sdec_edge_t                                   a4_edge;
  sdec_layer_t                                  acc_layer;
  logic                                         move;
  logic                                         fill_slot;
  logic        [FIFO_PTR_W-1:0]                 msg_write_ptr;
  logic        [           0:0][FIFO_PTR_W-1:0] msg_read_ptr;
  logic                                         commit;
  logic                                         next_slot;
  sdec_layer_t                                  next_layer;
  logic                                         pop;
  logic        [       K_W-1:0]                 pop_k;
  logic                                         b1_valid;
  logic                                         b1_slot;
  sdec_edge_t                                   b1_edge;
  logic                                         b2_valid;
  logic                                         b3_valid;
  sdec_edge_t                                   b3_edge;
  logic                                         layer_close;
  logic                                         pipe_empty;
  logic                                         post_write;

  grl_sdec_slots #(
      .FIFO_DEPTH(FIFO_DEPTH),
      .MSG_SLICES(1)
  ) u_slots (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (start),
      .run              (running_q),
      .squash           (squash_q),
      .go_on            (go_on),
      .a1_valid         (a1_valid),
      .a1_edge          (a1_edge),
      .a2_valid_q       (a2_valid),
      .a2_edge_q        (a2_edge),
      .a3_valid_q       (a3_valid),
      .a4_valid_q       (a4_valid),
      .a4_edge_q        (a4_edge),
      .acc_check_any    (acc_check_any),
      .acc_layer_q      (acc_layer),
      .move             (move),
      .fill_slot_q      (fill_slot),
      .msg_write_ptr_q  (msg_write_ptr),
      .msg_read_ptr_copy(msg_read_ptr),
      .commit           (commit),
      .next_slot_q      (next_slot),
      .next_layer       (next_layer),
      .pop              (pop),
      .pop_k            (pop_k),
      .b1_valid_q       (b1_valid),
      .b1_slot_q        (b1_slot),
      .b1_edge          (b1_edge),
      .b2_valid_q       (b2_valid),
      .b3_valid_q       (b3_valid),
      .b3_edge_q        (b3_edge),
      .layer_close      (layer_close),
      .pipe_empty       (pipe_empty)
  );

  assign post_write = b3_valid && !squash_q;

  // what issue has sent down the pipeline and the pipeline has not yet given back
  logic [COLUMNS-1:0][3:0] in_flight_q;
  logic [3:0] alloc_q;
  logic [2:0] open_q;
  logic clear;

  assign clear = squash_q || start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      alloc_q     <= '0;
      open_q      <= '0;
    end else if (clear) begin
      in_flight_q <= '0;
      alloc_q     <= '0;
      open_q      <= '0;
    end else begin
      for (int c = 0; c < COLUMNS; c++) begin
        in_flight_q[c] <= in_flight_q[c] + 4'(issue && issue_column == COLUMN_W'(c))
            - 4'(post_write && b3_edge.col == COL_W'(c));
      end
      alloc_q <= alloc_q + 4'(issue) - 4'(pop);
      open_q  <= open_q + 3'(issue && issued.first) - 3'(layer_close);
    end
  end

  // issue keeps to the fifo depth and the open layer limit, and sends whole rows in order,
  // as the issue proof shows
  always_comb begin
    if (rst_n) begin
      row_has_two_edges : assume (!(issue_request && position_q == '0) || !issue_last);
      row_within_weight :
      assume (!(issue_request && position_q == 4'(ROW_EDGES_MAX - 1)) || issue_last);
      column_in_range : assume (issue_column < COLUMN_W'(COLUMNS) || COLUMNS == 2 ** COLUMN_W);
      issue_within_fifo : assume (!issue || alloc_q < 4'(FIFO_DEPTH));
      issue_within_open_layers : assume (!(issue && issued.first) || open_q < 3'(OPEN_LAYERS_MAX));
    end
  end

  if (CHECK_FIFO) begin : g_fifo
    // words written at a4 and not yet popped
    logic [3:0] filled_q;
    logic write_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        filled_q <= '0;
        write_q  <= 1'b0;
      end else begin
        write_q <= a4_valid && !clear;
        if (clear) begin
          filled_q <= '0;
        end else begin
          filled_q <= filled_q + 4'(a4_valid) - 4'(pop);
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        fifo_within_depth : assert (filled_q <= 4'(FIFO_DEPTH));
        fifo_pops_landed_word : assert (!pop || filled_q > 4'(write_q));
        pop_of_held_word : assert (!pop || squash_q || alloc_q != '0);
        fifo_full_seen : cover (filled_q == 4'(FIFO_DEPTH));
        pop_of_last_landed_seen : cover (pop && filled_q == 4'(write_q) + 1'b1);
      end
    end
  end

  if (CHECK_LAYERS) begin : g_layers
    // a layer whose last edge passed a4 and that has not moved to a slot
    logic finished_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        finished_q <= 1'b0;
      end else if (clear) begin
        finished_q <= 1'b0;
      end else if (a4_valid && a4_edge.last) begin
        finished_q <= 1'b1;
      end else if (move) begin
        finished_q <= 1'b0;
      end
    end

    always_comb begin
      if (rst_n) begin
        close_of_open_layer : assert (!layer_close || squash_q || open_q != '0);
        finished_layer_kept : assert (!(a4_valid && a4_edge.first && finished_q) || move);
        close_seen : cover (layer_close && open_q == 3'd1);
      end
    end

    // a finished layer waits for a slot only with a deeper fifo
    if (FIFO_DEPTH >= 6) begin : g_deep
      always_comb begin
        if (rst_n) begin
          open_limit_seen : cover (open_q == 3'(OPEN_LAYERS_MAX));
          finished_layer_waits_seen : cover (finished_q && !move);
        end
      end
    end
  end

  if (CHECK_SQUASH) begin : g_squash
    // every edge carries the count of squashes at its issue, modulo two
    logic epoch_q;
    logic squashed_q;
    logic a1_epoch_q;
    logic a2_epoch_q;
    logic a3_epoch_q;
    logic a4_epoch_q;
    logic [FIFO_DEPTH-1:0] fifo_epoch_q;
    logic b1_epoch_q;
    logic b2_epoch_q;
    logic b3_epoch_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        epoch_q    <= 1'b0;
        squashed_q <= 1'b0;
      end else if (squash_q) begin
        epoch_q    <= !epoch_q;
        squashed_q <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (issue) begin
        a1_epoch_q <= epoch_q;
      end
      if (a1_valid) begin
        a2_epoch_q <= a1_epoch_q;
      end
      if (a2_valid) begin
        a3_epoch_q <= a2_epoch_q;
      end
      if (a3_valid) begin
        a4_epoch_q <= a3_epoch_q;
      end
      if (a4_valid) begin
        fifo_epoch_q[msg_write_ptr] <= a4_epoch_q;
      end
      if (pop) begin
        b1_epoch_q <= fifo_epoch_q[msg_read_ptr[0]];
      end
      if (b1_valid) begin
        b2_epoch_q <= b1_epoch_q;
      end
      if (b2_valid) begin
        b3_epoch_q <= b2_epoch_q;
      end
    end

    always_comb begin
      if (rst_n) begin
        no_write_in_squash : assert (!squash_q || (!post_write && !commit));
        write_of_live_edge : assert (!post_write || b3_epoch_q == epoch_q);
        sign_write_of_live_edge : assert (!b1_valid || b1_epoch_q == epoch_q);
        commit_of_live_layer : assert (!commit || fifo_epoch_q[msg_read_ptr[0]] == epoch_q);
        write_after_squash_seen : cover (squashed_q && post_write && b3_edge.iter_first);
      end
    end
  end

  if (CHECK_WRITES) begin : g_writes
    // one edge, picked freely at its issue, is followed to its write: the writes ahead of it
    // are counted down, and the next write must be its own
    logic [3:0] unwritten_q;
    logic watching_q;
    logic [COLUMN_W-1:0] watch_column_q;
    logic [3:0] ahead_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        unwritten_q <= '0;
        watching_q <= 1'b0;
        watch_column_q <= '0;
        ahead_q <= '0;
      end else if (clear) begin
        unwritten_q <= '0;
        watching_q  <= 1'b0;
      end else begin
        unwritten_q <= unwritten_q + 4'(issue) - 4'(post_write);
        if (issue && watch_request && !watching_q) begin
          watching_q <= 1'b1;
          watch_column_q <= issue_column;
          ahead_q <= unwritten_q - 4'(post_write);
        end else if (watching_q && post_write) begin
          if (ahead_q == '0) begin
            watching_q <= 1'b0;
          end else begin
            ahead_q <= ahead_q - 1'b1;
          end
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        watched_unwritten : assert (!watching_q || ahead_q < unwritten_q);
        unwritten_bounded : assert (unwritten_q <= 4'(FIFO_DEPTH + 7));
        write_in_issue_order :
        assert (!(watching_q && post_write && ahead_q == '0)
            || b3_edge.col == COL_W'(watch_column_q));
        write_of_held_column : assert (!post_write || in_flight_q[b3_edge.col] != '0);
        watched_write_seen :
        cover (watching_q && post_write && ahead_q == '0
            && in_flight_q[b3_edge.col] == 4'd1 && in_flight_q[~b3_edge.col[0]] != '0);
      end
    end
  end

endmodule

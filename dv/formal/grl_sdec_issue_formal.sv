module grl_sdec_issue_formal
  import grl_pkg::*;
  import grl_sdec_pkg::*;
#(
    parameter int unsigned CHECK = 0,
    parameter int unsigned COLUMNS = 2,
    parameter int unsigned FIFO_DEPTH = 2,
    parameter int unsigned ROW_EDGES_MAX = 2,
    parameter int unsigned EDGES_MAX = 4,
    parameter int unsigned PREFETCH = 4,
    localparam int unsigned COLUMN_W = (COLUMNS > 1) ? $clog2(COLUMNS) : 1
) (
    input logic clk,

    // decode control of the core
    input logic                  start_request,
    input logic [EDGE_CNT_W-1:0] start_edges,
    input logic [    ITER_W-1:0] start_iter_max,
    input logic                  end_request,
    input logic                  idle_request,
    input logic                  stop_request,

    // edge list of the running copy, rows and shifts left at zero
    input logic [COLUMN_W-1:0] entry_col,
    input logic                entry_last,

    // layer pipeline behind issue
    input logic                write_request,
    input logic [COLUMN_W-1:0] write_column,
    input logic                pop_request,
    input logic                close_request
);

  // checks: 0 column hazard, 1 fifo and layer limits, 2 rows as issued
  localparam bit CHECK_HAZARD = CHECK == 0;
  localparam bit CHECK_LIMITS = CHECK == 1;
  localparam bit CHECK_ROWS = CHECK == 2;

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
  logic stopping_q;
  logic start;

  assign start = !running_q && !ended_q && start_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q  <= 1'b0;
      ended_q    <= 1'b0;
      squash_q   <= 1'b0;
      stopping_q <= 1'b0;
    end else begin
      squash_q <= running_q && end_request;
      if (start) begin
        running_q  <= 1'b1;
        stopping_q <= 1'b0;
      end else if (running_q && end_request) begin
        running_q <= 1'b0;
        ended_q   <= 1'b1;
      end else if (ended_q && !squash_q && idle_request) begin
        ended_q <= 1'b0;
      end
      if (running_q && stop_request) begin
        stopping_q <= 1'b1;
      end
    end
  end

  edge_t                                        edge_entry;
  logic                                         issue_quiet;
  logic                                         edge_read;
  logic       [      EDGE_IDX_W-1:0]            edge_index;
  logic                                         post_read;
  logic       [           COL_W-1:0]            post_read_col;
  sdec_edge_t                                   post_read_edge;
  logic       [POST_READ_COPIES-1:0]            bank_read;
  logic       [POST_READ_COPIES-1:0][COL_W-1:0] bank_read_col;
  logic                                         a1_valid;
  sdec_edge_t                                   a1_edge;
  logic       [         SHIFT_W-1:0]            a1_delta;
  logic                                         a1_forward;
  logic                                         write_valid;
  logic       [           COL_W-1:0]            write_col;

  assign edge_entry  = '{last: entry_last, row: '0, col: COL_W'(entry_col), shift: '0};
  assign write_valid = write_request;
  assign write_col   = COL_W'(write_column);

  grl_sdec_issue #(
      .COLUMNS   (COLUMNS),
      .FIFO_DEPTH(FIFO_DEPTH),
      .PREFETCH  (PREFETCH)
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (start),
      .start_edges   (start_edges),
      .start_iter_max(start_iter_max),
      .start_z512    (1'b1),
      .start_shorten ('0),
      .squash        (squash_q),
      .stopping      (stopping_q),
      .issue_quiet   (issue_quiet),
      .edge_read     (edge_read),
      .edge_index    (edge_index),
      .edge_entry    (edge_entry),
      .rotation      ('0),
      .write_valid   (write_valid),
      .write_col     (write_col),
      .write_shift   ('0),
      .msg_pop       (pop_request),
      .layer_close   (close_request),
      .post_read     (post_read),
      .post_read_col (post_read_col),
      .post_read_edge(post_read_edge),
      .bank_read     (bank_read),
      .bank_read_col (bank_read_col),
      .a1_valid      (a1_valid),
      .a1_edge       (a1_edge),
      .a1_delta      (a1_delta),
      .a1_forward    (a1_forward)
  );

  // a code: rows of two to ROW_EDGES_MAX edges, the list's last edge closing a row
  logic                  entry_valid_q;
  logic [EDGE_IDX_W-1:0] entry_index_q;
  logic [EDGE_CNT_W-1:0] edges_q;
  logic [           3:0] row_position_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q  <= 1'b0;
      entry_index_q  <= '0;
      edges_q        <= '0;
      row_position_q <= '0;
    end else begin
      entry_valid_q <= edge_read;
      entry_index_q <= edge_index;
      if (start) begin
        edges_q        <= start_edges;
        row_position_q <= '0;
      end else if (entry_valid_q) begin
        row_position_q <= edge_entry.last ? '0 : row_position_q + 1'b1;
      end
    end
  end

  // what issue has sent down the pipeline and the pipeline has not yet given back
  logic [COLUMNS-1:0][3:0] in_flight_q;
  logic [COLUMNS-1:0] staged_q;
  logic [3:0] alloc_q;
  logic [2:0] open_q;
  logic clear;

  assign clear = squash_q || start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      staged_q    <= '0;
      alloc_q     <= '0;
      open_q      <= '0;
    end else begin
      for (int c = 0; c < COLUMNS; c++) begin
        staged_q[c] <= write_valid && write_col == COL_W'(c);
        if (clear) begin
          in_flight_q[c] <= '0;
        end else begin
          in_flight_q[c] <= in_flight_q[c] + 4'(post_read && post_read_col == COL_W'(c))
              - 4'(write_valid && write_col == COL_W'(c));
        end
      end
      if (clear) begin
        alloc_q <= '0;
        open_q  <= '0;
      end else begin
        alloc_q <= alloc_q + 4'(post_read) - 4'(pop_request);
        open_q  <= open_q + 3'(post_read && post_read_edge.first) - 3'(close_request);
      end
    end
  end

  // the pipeline writes only columns it holds, pops only words it holds and closes only open
  // layers, as the slot proof shows
  always_comb begin
    if (rst_n) begin
      row_has_two_edges : assume (!(entry_valid_q && row_position_q == '0) || !entry_last);
      row_within_weight :
      assume (!(entry_valid_q && row_position_q == 4'(ROW_EDGES_MAX - 1)) || entry_last);
      list_ends_a_row :
      assume (!(entry_valid_q && {1'b0, entry_index_q} == edges_q - 1'b1) || entry_last);
      edge_count_small :
      assume (!start || (start_edges >= 2 && start_edges <= EDGES_MAX && start_iter_max <= 2));
      column_in_range :
      assume ((entry_col < COLUMN_W'(COLUMNS) || COLUMNS == 2 ** COLUMN_W)
          && (write_column < COLUMN_W'(COLUMNS) || COLUMNS == 2 ** COLUMN_W));
      write_of_held_column :
      assume (!write_request || (!squash_q && in_flight_q[write_column] != '0));
      pop_of_held_word : assume (!pop_request || squash_q || alloc_q != '0);
      close_of_open_layer : assume (!close_request || squash_q || open_q != '0);
    end
  end

  if (CHECK_HAZARD) begin : g_hazard
    logic forward_due_q;
    logic read_hazard;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        forward_due_q <= 1'b0;
      end else begin
        forward_due_q <= post_read && write_valid && write_col == post_read_col;
      end
    end

    assign read_hazard = in_flight_q[post_read_col] != '0 || staged_q[post_read_col];

    always_comb begin
      if (rst_n) begin
        read_waits_for_write :
        assert (!(post_read && read_hazard) || (write_valid && write_col == post_read_col));
        forward_of_landing_write : assert (!a1_valid || a1_forward == forward_due_q);
        hazard_seen : cover (post_read && read_hazard);
      end
    end
  end

  if (CHECK_LIMITS) begin : g_limits
    always_comb begin
      if (rst_n) begin
        issue_within_fifo : assert (!post_read || alloc_q < 4'(FIFO_DEPTH));
        issue_within_open_layers :
        assert (!(post_read && post_read_edge.first) || open_q < 3'(OPEN_LAYERS_MAX));
        open_limit_seen :
        cover (post_read && post_read_edge.first && open_q == 3'(OPEN_LAYERS_MAX - 1));
        fifo_limit_seen : cover (post_read && alloc_q == 4'(FIFO_DEPTH - 1));
      end
    end
  end

  if (CHECK_ROWS) begin : g_rows
    // rows leave issue whole and in order, with their place in the row
    logic [3:0] issued_position_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issued_position_q <= '0;
      end else if (start) begin
        issued_position_q <= '0;
      end else if (post_read) begin
        issued_position_q <= post_read_edge.last ? '0 : issued_position_q + 1'b1;
      end
    end

    always_comb begin
      if (rst_n) begin
        issued_row_in_order :
        assert (!post_read
            || (post_read_edge.first == (issued_position_q == '0)
            && post_read_edge.k == K_W'(issued_position_q)
            && issued_position_q < 4'(ROW_EDGES_MAX)));
        row_end_seen :
        cover (post_read && post_read_edge.last && issued_position_q == 4'(ROW_EDGES_MAX - 1));
      end
    end
  end

endmodule

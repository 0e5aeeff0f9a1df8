module grl_sdec_layers_sva
  import grl_pkg::*;
  import grl_sdec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decode start and end
    input logic start,
    input logic squash,

    // issue
    input logic                   post_read,
    input logic       [COL_W-1:0] post_read_col,
    input sdec_edge_t             post_read_edge,
    input logic                   a1_valid,
    input logic                   a1_forward,

    // layer entry
    input sdec_edge_t                         a1_edge,
    input logic       [Z_MAX-1:0][POST_W-1:0] a1_post,
    input logic       [Z_MAX-1:0]             lanes_used,

    // layer pipeline and message fifo
    input logic                 a2_valid,
    input logic                 a3_valid,
    input logic                 a4_valid,
    input logic                 a4_first,
    input logic                 a4_last,
    input logic [MSG_PTR_W-1:0] msg_write_ptr,
    input logic                 move,
    input logic                 commit,
    input logic                 pop,
    input logic [MSG_PTR_W-1:0] msg_read_ptr,
    input logic                 b1_valid,
    input logic                 b2_valid,
    input logic                 b3_valid,
    input logic                 layer_close,
    input logic                 post_write,
    input logic [    COL_W-1:0] post_write_col
);

  localparam int unsigned COUNT_W = 8;

  logic clear;

  assign clear = squash || start;

  // edges issued and not yet written, per column, and the write of the last cycle
  logic [NB_MAX-1:0][COUNT_W-1:0] in_flight_q;
  logic [NB_MAX-1:0] staged_q;
  logic forward_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      staged_q <= '0;
      forward_due_q <= 1'b0;
    end else begin
      forward_due_q <= post_read && post_write && post_write_col == post_read_col;
      for (int c = 0; c < NB_MAX; c++) begin
        staged_q[c] <= post_write && post_write_col == COL_W'(c);
        if (clear) begin
          in_flight_q[c] <= '0;
        end else begin
          in_flight_q[c] <= in_flight_q[c] + COUNT_W'(post_read && post_read_col == COL_W'(c)) -
              COUNT_W'(post_write && post_write_col == COL_W'(c));
        end
      end
    end
  end

  read_waits_for_write_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    post_read && (in_flight_q[post_read_col] != '0 || staged_q[post_read_col])
    |-> post_write && post_write_col == post_read_col);

  forward_of_landing_write :
  assert property (@(posedge clk) disable iff (!rst_n) a1_valid |-> a1_forward == forward_due_q);

  // columns of the edges issued and not yet written, in issue order
  localparam int unsigned ORDER_DEPTH = 128;

  logic [ORDER_DEPTH-1:0][COL_W-1:0] order_q;
  logic [$clog2(ORDER_DEPTH)-1:0] order_head_q;
  logic [$clog2(ORDER_DEPTH)-1:0] order_tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_head_q <= '0;
      order_tail_q <= '0;
    end else if (clear) begin
      order_head_q <= '0;
      order_tail_q <= '0;
    end else begin
      if (post_read) begin
        order_q[order_tail_q] <= post_read_col;
        order_tail_q <= order_tail_q + 1'b1;
      end
      if (post_write) begin
        order_head_q <= order_head_q + 1'b1;
      end
    end
  end

  write_in_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    post_write |-> order_head_q != order_tail_q && post_write_col == order_q[order_head_q]);

  write_of_held_column :
  assert property (@(posedge clk) disable iff (!rst_n)
    post_write |-> in_flight_q[post_write_col] != '0);

  // words issued and not popped, layers issued and not closed, words written and not popped
  logic [COUNT_W-1:0] alloc_q;
  logic [COUNT_W-1:0] open_q;
  logic [COUNT_W-1:0] filled_q;
  logic write_q;
  logic finished_q;
  logic [K_W:0] position_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= '0;
      open_q <= '0;
      filled_q <= '0;
      write_q <= 1'b0;
      finished_q <= 1'b0;
      position_q <= '0;
    end else begin
      write_q <= a4_valid && !clear;
      if (start) begin
        position_q <= '0;
      end else if (post_read) begin
        position_q <= post_read_edge.last ? '0 : position_q + 1'b1;
      end
      if (clear) begin
        alloc_q <= '0;
        open_q <= '0;
        filled_q <= '0;
        finished_q <= 1'b0;
      end else begin
        alloc_q  <= alloc_q + COUNT_W'(post_read) - COUNT_W'(pop);
        open_q   <= open_q + COUNT_W'(post_read && post_read_edge.first) - COUNT_W'(layer_close);
        filled_q <= filled_q + COUNT_W'(a4_valid) - COUNT_W'(pop);
        if (a4_valid && a4_last) begin
          finished_q <= 1'b1;
        end else if (move) begin
          finished_q <= 1'b0;
        end
      end
    end
  end

  issue_within_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) post_read |-> alloc_q < COUNT_W'(MSG_DEPTH));

  // a word holds its column until the write, so the fifo never holds more words than columns
  logic [COUNT_W-1:0] columns_held;

  always_comb begin
    columns_held = '0;
    for (int c = 0; c < NB_MAX; c++) begin
      columns_held = columns_held + COUNT_W'(in_flight_q[c] != '0);
    end
  end

  fifo_words_within_held_columns :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_q <= columns_held);

  issue_within_open_layers :
  assert property (@(posedge clk) disable iff (!rst_n)
    post_read && post_read_edge.first |-> open_q < COUNT_W'(OPEN_LAYERS_MAX));

  issued_row_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    post_read |-> post_read_edge.first == (position_q == '0) &&
                  post_read_edge.k == K_W'(position_q));

  pop_of_held_word :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !squash |-> alloc_q != '0);

  close_of_open_layer :
  assert property (@(posedge clk) disable iff (!rst_n) layer_close && !squash |-> open_q != '0);

  fifo_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) filled_q <= COUNT_W'(MSG_DEPTH));

  fifo_pops_landed_word :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> filled_q > COUNT_W'(write_q));

  finished_layer_kept :
  assert property (@(posedge clk) disable iff (!rst_n) a4_valid && a4_first && finished_q |-> move);

  // every edge carries the count of squashes at its issue, modulo two
  logic epoch_q;
  logic a1_epoch_q;
  logic a2_epoch_q;
  logic a3_epoch_q;
  logic a4_epoch_q;
  logic [MSG_DEPTH-1:0] fifo_epoch_q;
  logic b1_epoch_q;
  logic b2_epoch_q;
  logic b3_epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= 1'b0;
      a1_epoch_q <= 1'b0;
      a2_epoch_q <= 1'b0;
      a3_epoch_q <= 1'b0;
      a4_epoch_q <= 1'b0;
      fifo_epoch_q <= '0;
      b1_epoch_q <= 1'b0;
      b2_epoch_q <= 1'b0;
      b3_epoch_q <= 1'b0;
    end else begin
      if (squash) begin
        epoch_q <= !epoch_q;
      end
      if (post_read) begin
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
        b1_epoch_q <= fifo_epoch_q[msg_read_ptr];
      end
      if (b1_valid) begin
        b2_epoch_q <= b1_epoch_q;
      end
      if (b2_valid) begin
        b3_epoch_q <= b2_epoch_q;
      end
    end
  end

  no_write_in_squash :
  assert property (@(posedge clk) disable iff (!rst_n) squash |-> !post_write && !commit);

  write_of_live_edge :
  assert property (@(posedge clk) disable iff (!rst_n) post_write |-> b3_epoch_q == epoch_q);

  sign_write_of_live_edge :
  assert property (@(posedge clk) disable iff (!rst_n) b1_valid |-> b1_epoch_q == epoch_q);

  commit_of_live_layer :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit |-> fifo_epoch_q[msg_read_ptr] == epoch_q);

  // first entry of each column into a layer, where the posterior is still the channel value
  localparam logic [POST_W-1:0] LLR_TOP = POST_W'((1 << (LLR_W - 1)) - 1);

  logic [NB_MAX-1:0] entered_q;
  logic channel_entry;
  logic [Z_MAX-1:0] lane_erased;
  logic [Z_MAX-1:0] lane_saturated;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entered_q <= '0;
    end else if (start) begin
      entered_q <= '0;
    end else if (a1_valid) begin
      entered_q[a1_edge.col] <= 1'b1;
    end
  end

  assign channel_entry = a1_valid && !entered_q[a1_edge.col] && (a1_edge.pin == PIN_NONE);

  always_comb begin
    for (int lane = 0; lane < Z_MAX; lane++) begin
      lane_erased[lane] = lanes_used[lane] && (a1_post[lane] == '0);
      lane_saturated[lane] = lanes_used[lane] &&
          ((a1_post[lane] == LLR_TOP) || (a1_post[lane] == -LLR_TOP) ||
           (a1_post[lane] == ~LLR_TOP));
    end
  end

  // cover points
  cover_sdec_erasure :
  cover property (@(posedge clk) disable iff (!rst_n) channel_entry && (lane_erased != '0));

  cover_sdec_saturated_llr :
  cover property (@(posedge clk) disable iff (!rst_n) channel_entry && (lane_saturated != '0));

  cover_sdec_shortened_column :
  cover property (@(posedge clk) disable iff (!rst_n) a1_valid && (a1_edge.pin != PIN_NONE));

  cover_sdec_shared_column :
  cover property (@(posedge clk) disable iff (!rst_n) a1_valid && a1_forward);

endmodule

module grl_fifo_formal #(
    parameter  int unsigned WIDTH   = 2,
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_ready,
    input logic             mark
);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  logic               push_ready;
  logic               pop_valid;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;

  grl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  logic push;
  logic pop;

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  // words held, counted from the handshakes
  logic [COUNT_W-1:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (push != pop) begin
      held_q <= push ? held_q + 1'b1 : held_q - 1'b1;
    end
  end

  // two marked words, each with the number of words ahead of it
  logic               first_in_q;
  logic               first_out_q;
  logic [COUNT_W-1:0] first_ahead_q;
  logic [  WIDTH-1:0] first_value_q;
  logic               second_in_q;
  logic               second_out_q;
  logic [COUNT_W-1:0] second_ahead_q;
  logic [  WIDTH-1:0] second_value_q;
  logic               first_mark;
  logic               second_mark;
  logic [COUNT_W-1:0] behind;

  assign first_mark = push && mark && !first_in_q && !first_out_q;
  assign second_mark = push && mark && (first_in_q || first_out_q) && !second_in_q && !second_out_q;
  assign behind = held_q - COUNT_W'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_in_q     <= 1'b0;
      first_out_q    <= 1'b0;
      first_ahead_q  <= '0;
      first_value_q  <= '0;
      second_in_q    <= 1'b0;
      second_out_q   <= 1'b0;
      second_ahead_q <= '0;
      second_value_q <= '0;
    end else begin
      if (first_mark) begin
        first_in_q    <= 1'b1;
        first_ahead_q <= behind;
        first_value_q <= push_data;
      end else if (first_in_q && pop) begin
        if (first_ahead_q == '0) begin
          first_in_q  <= 1'b0;
          first_out_q <= 1'b1;
        end else begin
          first_ahead_q <= first_ahead_q - 1'b1;
        end
      end
      if (second_mark) begin
        second_in_q    <= 1'b1;
        second_ahead_q <= behind;
        second_value_q <= push_data;
      end else if (second_in_q && pop) begin
        if (second_ahead_q == '0) begin
          second_in_q  <= 1'b0;
          second_out_q <= 1'b1;
        end else begin
          second_ahead_q <= second_ahead_q - 1'b1;
        end
      end
    end
  end

  // full and empty exact
  always_comb begin
    if (rst_n) begin
      count_exact : assert (count == held_q);
      full_exact : assert (push_ready == (held_q != COUNT_W'(DEPTH)));
      empty_exact : assert (pop_valid == (held_q != '0));
    end
  end

  // each marked word comes out once, in its place, in push order
  always_comb begin
    if (rst_n) begin
      first_inside : assert (!first_in_q || first_ahead_q < held_q);
      second_inside : assert (!second_in_q || second_ahead_q < held_q);
      first_at_head : assert (!(first_in_q && first_ahead_q == '0) || pop_data == first_value_q);
      second_at_head :
      assert (!(second_in_q && second_ahead_q == '0) || pop_data == second_value_q);
      second_behind_first : assert (!(first_in_q && second_in_q) || second_ahead_q > first_ahead_q);
      order_kept : assert (!second_out_q || first_out_q);
    end
  end

  // reachability of a full fifo with both marks inside
  always_comb begin
    if (rst_n) begin
      both_inside_full : cover (first_in_q && second_in_q && !push_ready);
      both_out : cover (second_out_q);
    end
  end

endmodule

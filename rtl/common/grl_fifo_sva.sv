module grl_fifo_sva #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic               push_ready,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [  WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] count
);

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  count_tracks_transfers :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 count == $past(
      count
  ) + COUNT_W'($past(
      push_valid && push_ready
  )) - COUNT_W'($past(
      pop_valid && pop_ready
  )));

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !pop_valid);

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) count == COUNT_W'(DEPTH) |-> !push_ready);

  // model queue, oldest word first, also proved by make formal
  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] held_q;
  logic [  WIDTH-1:0] model_q[DEPTH];

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (push != pop) begin
      held_q <= push ? held_q + 1'b1 : held_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (push && 32'(held_q) - 32'(pop) == slot) begin
        model_q[slot] <= push_data;
      end else if (pop && slot + 1 < DEPTH) begin
        model_q[slot] <= model_q[slot+1];
      end
    end
  end

  full_and_empty_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    count == held_q && push_ready == (held_q != COUNT_W'(DEPTH)) && pop_valid == (held_q != '0));

  // every word comes out once and in push order
  words_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> pop_data == model_q[0]);

endmodule
